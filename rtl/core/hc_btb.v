// Branch target buffer
//
// Four ways of 1,024 sets are read in s0 at the granted PC. In s1 we compare
// tag and thread on every way while each way's slots are worked out in
// parallel, then the lowest hitting way's result becomes the fast prediction.
// The next PC goes back to the arbiter in the same cycle, so only what decides
// it sits between the RAM outputs and the s0 index.
module hc_btb #(
    // Fewer sets than HC_BTB_SETS are for layout only. The index keeps the
    // thread ID in its top two bits at any size.
    parameter integer SETS  = 1024,
    parameter integer SET_W = 10
) (
    input wire clk,
    input wire rst_n,

    input wire ctrl_pred_en,
    input wire ctrl_ras_en,

    // s0 lookup
    input  wire             grant_valid_s0,
    input  wire [      1:0] grant_tid_s0,
    input  wire [     47:1] grant_pc_s0,
    output wire             btb_rd_en_s0,
    output wire [SET_W-1:0] btb_rd_row_s0,

    // training writes
    input wire [3:0] btb_wr_en,
    input wire [SET_W-1:0] btb_wr_row,
    input wire [76:0] btb_wr_data,
    input wire [76:0] btb_wr_mask,

    // bimodal directions of the s1 block, counter bit 1 per slot
    input wire [1:0] bim_direction_s1,

    // return stack top of the s1 thread
    input wire [47:1] ras_top_s1,

    // s1 block
    output reg         valid_s1,
    output reg  [ 1:0] tid_s1,
    output reg  [47:1] pc_s1,
    output wire [ 3:0] end_offset_s1,
    output wire        taken_s1,
    output wire [47:1] next_pc_s1,
    output wire [ 5:0] slot_type_s1,
    output wire [ 1:0] slot_rvc_s1,
    output wire [ 1:0] slot_taken_s1,

    // training snapshot
    output wire        hit_s1,
    output wire [ 1:0] hit_way_s1,
    output wire [ 3:0] way_valid_s1,
    output wire [76:0] hit_entry_s1,

    // history bits
    output wire [1:0] push_count_s1,
    output wire [1:0] push_bits_s1,
    output wire       path_shift_s1,
    output wire [1:0] path_bits_s1,

    // window slots of the s1 block, in offset order
    output wire [ 1:0] win_valid_s1,
    output wire [ 7:0] win_offset_s1,
    output wire [ 5:0] win_type_s1,
    output wire [ 1:0] win_rvc_s1,
    output wire [ 1:0] win_phys_s1,
    output wire [93:0] win_target_s1
);

  `include "hc_params.vh"

  localparam integer SlotsWidth = HC_SLOTS * HC_SLOT_W;
  localparam integer RegionWidth = HC_VADDR_W - HC_REGION_LSB;

  wire [HC_BTB_ENTRY_W-1:0] entry_s1          [0:HC_BTB_WAYS-1];
  wire [   HC_BTB_WAYS-1:0] hit_raw_s1;
  wire [   HC_BTB_WAYS-1:0] lookup_select_s1;
  wire                      predict_hit_s1;
  wire [   HC_BTB_WAYS-1:0] select_s1;
  wire [  HC_BTB_TAG_W-1:0] tag_s1;
  wire [              47:1] next_window_pc_s1;
  wire [             47:21] region_next_s1;
  wire [             47:21] region_prev_s1;

  // Per-way results
  wire [ 4*HC_BTB_WAYS-1:0] way_end;
  wire [   HC_BTB_WAYS-1:0] way_taken;
  wire [47*HC_BTB_WAYS-1:0] way_next_pc;
  wire [ 6*HC_BTB_WAYS-1:0] way_slot_type;
  wire [ 2*HC_BTB_WAYS-1:0] way_slot_rvc;
  wire [ 2*HC_BTB_WAYS-1:0] way_slot_taken;
  wire [ 2*HC_BTB_WAYS-1:0] way_push_count;
  wire [ 2*HC_BTB_WAYS-1:0] way_push_bits;
  wire [ 2*HC_BTB_WAYS-1:0] way_win_valid;
  wire [ 8*HC_BTB_WAYS-1:0] way_win_offset;
  wire [ 6*HC_BTB_WAYS-1:0] way_win_type;
  wire [ 2*HC_BTB_WAYS-1:0] way_win_rvc;
  wire [ 2*HC_BTB_WAYS-1:0] way_win_phys;
  wire [94*HC_BTB_WAYS-1:0] way_win_target;

  reg  [               3:0] end_offset_mux;
  reg                       taken_mux;
  reg  [              47:1] next_pc_mux;
  reg  [               5:0] slot_type_mux;
  reg  [               1:0] slot_rvc_mux;
  reg  [               1:0] slot_taken_mux;
  reg  [               1:0] push_count_mux;
  reg  [               1:0] push_bits_mux;
  reg  [HC_BTB_ENTRY_W-1:0] hit_entry_mux;
  reg  [               1:0] win_valid_mux;
  reg  [               7:0] win_offset_mux;
  reg  [               5:0] win_type_mux;
  reg  [               1:0] win_rvc_mux;
  reg  [               1:0] win_phys_mux;
  reg  [              93:0] win_target_mux;

  // s0 read
  assign btb_rd_en_s0  = grant_valid_s0;
  assign btb_rd_row_s0 = grant_pc_s0[SET_W+4:5] ^ {grant_tid_s0, {(SET_W - HC_TID_W) {1'b0}}};

  genvar w;
  generate
    for (w = 0; w < HC_BTB_WAYS; w = w + 1) begin : g_way
      hc_ram_1r1w #(
          .DEPTH (SETS),
          .WIDTH (HC_BTB_ENTRY_W),
          .ADDR_W(SET_W)
      ) u_ram (
          .clk    (clk),
          .rd_en  (btb_rd_en_s0),
          .rd_addr(btb_rd_row_s0),
          .rd_data(entry_s1[w]),
          .wr_en  (btb_wr_en[w]),
          .wr_addr(btb_wr_row),
          .wr_data(btb_wr_data),
          .wr_mask(btb_wr_mask)
      );
    end
  endgenerate

  // s1 block registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      tid_s1   <= 2'd0;
      pc_s1    <= {47{1'b0}};
    end else begin
      valid_s1 <= grant_valid_s0;
      tid_s1   <= grant_tid_s0;
      pc_s1    <= grant_pc_s0;
    end
  end

  // Values from the start PC alone
  // These only depend on s1 flops, so they settle while the RAMs are read.
  assign tag_s1 = pc_s1[26:15] ^ pc_s1[38:27];
  assign next_window_pc_s1 = {pc_s1[47:5] + 43'd1, 4'd0};
  assign region_next_s1 = pc_s1[47:21] + {{(RegionWidth - 1) {1'b0}}, 1'b1};
  assign region_prev_s1 = pc_s1[47:21] - {{(RegionWidth - 1) {1'b0}}, 1'b1};

  // Tag and thread compare
  generate
    for (w = 0; w < HC_BTB_WAYS; w = w + 1) begin : g_hit
      wire [HC_BTB_ENTRY_W-1:0] entry = entry_s1[w];

      assign hit_raw_s1[w] = entry[HC_BTB_VALID_BIT]
                          && (entry[HC_BTB_TID_LSB+:HC_TID_W] == tid_s1)
                          && (entry[HC_BTB_TAG_LSB+:HC_BTB_TAG_W] == tag_s1);
      assign way_valid_s1[w] = entry[HC_BTB_VALID_BIT];

      hc_btb_slots u_slots (
          .slots         (entry[SlotsWidth-1:0]),
          .start_offset  (pc_s1[4:1]),
          .bim_direction (bim_direction_s1),
          .next_window_pc(next_window_pc_s1),
          .region_same   (pc_s1[47:21]),
          .region_next   (region_next_s1),
          .region_prev   (region_prev_s1),
          .return_enable (ctrl_ras_en),
          .return_target (ras_top_s1),
          .end_offset    (way_end[4*w+:4]),
          .taken         (way_taken[w]),
          .next_pc       (way_next_pc[47*w+:47]),
          .slot_type     (way_slot_type[6*w+:6]),
          .slot_rvc      (way_slot_rvc[2*w+:2]),
          .slot_taken    (way_slot_taken[2*w+:2]),
          .push_count    (way_push_count[2*w+:2]),
          .push_bits     (way_push_bits[2*w+:2]),
          .window_valid  (way_win_valid[2*w+:2]),
          .window_offset (way_win_offset[8*w+:8]),
          .window_type   (way_win_type[6*w+:6]),
          .window_rvc    (way_win_rvc[2*w+:2]),
          .window_phys   (way_win_phys[2*w+:2]),
          .window_target (way_win_target[94*w+:94])
      );
    end
  endgenerate

  // Lowest hitting way
  // PRED_EN clear turns every lookup into a miss for the prediction only. The
  // snapshot keeps the true lookup, because training starts from it.
  assign lookup_select_s1[0] = hit_raw_s1[0];
  assign lookup_select_s1[1] = hit_raw_s1[1] && !hit_raw_s1[0];
  assign lookup_select_s1[2] = hit_raw_s1[2] && !(|hit_raw_s1[1:0]);
  assign lookup_select_s1[3] = hit_raw_s1[3] && !(|hit_raw_s1[2:0]);
  assign select_s1 = ctrl_pred_en ? lookup_select_s1 : {HC_BTB_WAYS{1'b0}};
  assign predict_hit_s1 = ctrl_pred_en && (|hit_raw_s1);

  assign hit_s1 = |hit_raw_s1;
  assign hit_way_s1 = {
    lookup_select_s1[3] || lookup_select_s1[2], lookup_select_s1[3] || lookup_select_s1[1]
  };

  // Way mux
  // The select is one-hot, so the AND-OR mux never merges two ways. A miss
  // leaves every field zero except the window fall-through.
  integer k;
  always @(*) begin
    end_offset_mux = predict_hit_s1 ? 4'd0 : 4'd15;
    taken_mux      = 1'b0;
    next_pc_mux    = predict_hit_s1 ? {47{1'b0}} : next_window_pc_s1;
    slot_type_mux  = 6'd0;
    slot_rvc_mux   = 2'd0;
    slot_taken_mux = 2'd0;
    push_count_mux = 2'd0;
    push_bits_mux  = 2'd0;
    hit_entry_mux  = {HC_BTB_ENTRY_W{1'b0}};
    for (k = 0; k < HC_BTB_WAYS; k = k + 1) begin
      end_offset_mux = end_offset_mux | ({4{select_s1[k]}} & way_end[4*k+:4]);
      taken_mux      = taken_mux | (select_s1[k] & way_taken[k]);
      next_pc_mux    = next_pc_mux | ({47{select_s1[k]}} & way_next_pc[47*k+:47]);
      slot_type_mux  = slot_type_mux | ({6{select_s1[k]}} & way_slot_type[6*k+:6]);
      slot_rvc_mux   = slot_rvc_mux | ({2{select_s1[k]}} & way_slot_rvc[2*k+:2]);
      slot_taken_mux = slot_taken_mux | ({2{select_s1[k]}} & way_slot_taken[2*k+:2]);
      push_count_mux = push_count_mux | ({2{select_s1[k]}} & way_push_count[2*k+:2]);
      push_bits_mux  = push_bits_mux | ({2{select_s1[k]}} & way_push_bits[2*k+:2]);
      hit_entry_mux  = hit_entry_mux | ({HC_BTB_ENTRY_W{lookup_select_s1[k]}} & entry_s1[k]);
    end
  end

  assign end_offset_s1 = end_offset_mux;
  assign taken_s1 = taken_mux;
  assign next_pc_s1 = next_pc_mux;
  assign slot_type_s1 = slot_type_mux;
  assign slot_rvc_s1 = slot_rvc_mux;
  assign slot_taken_s1 = slot_taken_mux;
  assign hit_entry_s1 = hit_entry_mux;

  // History bits of the block
  assign push_count_s1 = push_count_mux;
  assign push_bits_s1 = push_bits_mux;
  assign path_shift_s1 = taken_mux;
  assign path_bits_s1 = end_offset_mux[1:0] ^ pc_s1[6:5];

  // Window slot mux
  // Same one-hot select as the block, so a miss or PRED_EN clear leaves the
  // window empty.
  integer n;
  always @(*) begin
    win_valid_mux  = 2'd0;
    win_offset_mux = 8'd0;
    win_type_mux   = 6'd0;
    win_rvc_mux    = 2'd0;
    win_phys_mux   = 2'd0;
    win_target_mux = {94{1'b0}};
    for (n = 0; n < HC_BTB_WAYS; n = n + 1) begin
      win_valid_mux  = win_valid_mux | ({2{select_s1[n]}} & way_win_valid[2*n+:2]);
      win_offset_mux = win_offset_mux | ({8{select_s1[n]}} & way_win_offset[8*n+:8]);
      win_type_mux   = win_type_mux | ({6{select_s1[n]}} & way_win_type[6*n+:6]);
      win_rvc_mux    = win_rvc_mux | ({2{select_s1[n]}} & way_win_rvc[2*n+:2]);
      win_phys_mux   = win_phys_mux | ({2{select_s1[n]}} & way_win_phys[2*n+:2]);
      win_target_mux = win_target_mux | ({94{select_s1[n]}} & way_win_target[94*n+:94]);
    end
  end

  assign win_valid_s1  = win_valid_mux;
  assign win_offset_s1 = win_offset_mux;
  assign win_type_s1   = win_type_mux;
  assign win_rvc_s1    = win_rvc_mux;
  assign win_phys_s1   = win_phys_mux;
  assign win_target_s1 = win_target_mux;

endmodule
