// Two copies of hc_btb_slots on the same inputs, outputs compared as read
module fv_btb_slots_miter (
    input wire [ 61:0] slots,
    input wire [  3:0] start_offset,
    input wire [  1:0] bim_direction,
    input wire [ 47:1] next_window_pc,
    input wire [47:21] region_same,
    input wire [47:21] region_next,
    input wire [47:21] region_prev,
    input wire         return_enable,
    input wire [ 47:1] return_target
);

  wire [ 3:0] end_offset     [0:1];
  wire        taken          [0:1];
  wire [47:1] next_pc        [0:1];
  wire [ 5:0] slot_type      [0:1];
  wire [ 1:0] slot_rvc       [0:1];
  wire [ 1:0] slot_taken     [0:1];
  wire [ 1:0] push_count     [0:1];
  wire [ 1:0] push_bits      [0:1];
  wire [ 1:0] window_valid   [0:1];
  wire [ 7:0] window_offset  [0:1];
  wire [ 5:0] window_type    [0:1];
  wire [ 1:0] window_rvc     [0:1];
  wire [ 1:0] window_phys    [0:1];
  wire [93:0] window_target  [0:1];

  hc_btb_slots u_base (
      .slots         (slots),
      .start_offset  (start_offset),
      .bim_direction (bim_direction),
      .next_window_pc(next_window_pc),
      .region_same   (region_same),
      .region_next   (region_next),
      .region_prev   (region_prev),
      .return_enable (return_enable),
      .return_target (return_target),
      .end_offset    (end_offset[0]),
      .taken         (taken[0]),
      .next_pc       (next_pc[0]),
      .slot_type     (slot_type[0]),
      .slot_rvc      (slot_rvc[0]),
      .slot_taken    (slot_taken[0]),
      .push_count    (push_count[0]),
      .push_bits     (push_bits[0]),
      .window_valid  (window_valid[0]),
      .window_offset (window_offset[0]),
      .window_type   (window_type[0]),
      .window_rvc    (window_rvc[0]),
      .window_phys   (window_phys[0]),
      .window_target (window_target[0])
  );

  hc_btb_slots_mutant u_mutant (
      .slots         (slots),
      .start_offset  (start_offset),
      .bim_direction (bim_direction),
      .next_window_pc(next_window_pc),
      .region_same   (region_same),
      .region_next   (region_next),
      .region_prev   (region_prev),
      .return_enable (return_enable),
      .return_target (return_target),
      .end_offset    (end_offset[1]),
      .taken         (taken[1]),
      .next_pc       (next_pc[1]),
      .slot_type     (slot_type[1]),
      .slot_rvc      (slot_rvc[1]),
      .slot_taken    (slot_taken[1]),
      .push_count    (push_count[1]),
      .push_bits     (push_bits[1]),
      .window_valid  (window_valid[1]),
      .window_offset (window_offset[1]),
      .window_type   (window_type[1]),
      .window_rvc    (window_rvc[1]),
      .window_phys   (window_phys[1]),
      .window_target (window_target[1])
  );

  // Every output but the second slot type agrees always
  always @(*) begin
    assert (end_offset[0] == end_offset[1]);
    assert (taken[0] == taken[1]);
    assert (next_pc[0] == next_pc[1]);
    assert (slot_type[0][2:0] == slot_type[1][2:0]);
    assert (slot_rvc[0] == slot_rvc[1]);
    assert (slot_taken[0] == slot_taken[1]);
    assert (push_count[0] == push_count[1]);
    assert (push_bits[0] == push_bits[1]);
    assert (window_valid[0] == window_valid[1]);
    assert (window_offset[0] == window_offset[1]);
    assert (window_type[0] == window_type[1]);
    assert (window_rvc[0] == window_rvc[1]);
    assert (window_phys[0] == window_phys[1]);
    assert (window_target[0] == window_target[1]);
  end

  // Second slot type
  // The BTB passes slot_type on to hc_ras alone, which reads the second type
  // only for a taken second slot.
  always @(*) begin
    if (slot_taken[0][1]) begin
      assert (slot_type[0][5:3] == slot_type[1][5:3]);
    end
  end

endmodule
