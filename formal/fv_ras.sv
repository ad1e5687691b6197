// Return stacks against the push, pop, repair and override rules, every cycle
module fv_ras (
    input logic clk,

    input logic        valid_s1,
    input logic [ 1:0] tid_s1,
    input logic [47:5] pc_s1,
    input logic [ 3:0] end_offset_s1,
    input logic [ 5:0] slot_type_s1,
    input logic [ 1:0] slot_rvc_s1,
    input logic [ 1:0] slot_taken_s1,

    input logic        repair_valid,
    input logic [ 1:0] repair_tid,
    input logic [ 1:0] repair_kind,
    input logic [ 3:0] repair_offset,
    input logic [ 2:0] repair_type,
    input logic        repair_rvc,
    input logic        repair_taken,
    input logic [47:5] repair_start_pc,
    input logic [ 3:0] repair_ras_ptr,
    input logic [47:1] repair_ras_top,

    input logic        ovr_valid_s3,
    input logic [ 1:0] ovr_tid_s3,
    input logic [47:5] ovr_pc_s3,
    input logic [ 3:0] ovr_end_offset_s3,
    input logic [ 5:0] ovr_slot_type_s3,
    input logic [ 1:0] ovr_slot_rvc_s3,
    input logic [ 1:0] ovr_slot_taken_s3,
    input logic [ 3:0] ovr_ras_ptr_s3,
    input logic [47:1] ovr_ras_top_s3,

    // stack entry compared one cycle on
    input logic [3:0] probe
);

  `include "hc_params.vh"

  logic rst_n = 1'b0;
  always_ff @(posedge clk) rst_n <= 1'b1;

  // Legal blocks
  // The first taken slot ends the block, so a taken slot 0 leaves no slot 1.
  always_comb begin
    assume (slot_taken_s1 != 2'b11);
    assume (ovr_slot_taken_s3 != 2'b11);
  end

  logic [ 3:0] ras_ptr_s1;
  logic [47:1] ras_top_s1;

  hc_ras u_ras (
      .clk              (clk),
      .rst_n            (rst_n),
      .valid_s1         (valid_s1),
      .tid_s1           (tid_s1),
      .pc_s1            (pc_s1),
      .end_offset_s1    (end_offset_s1),
      .slot_type_s1     (slot_type_s1),
      .slot_rvc_s1      (slot_rvc_s1),
      .slot_taken_s1    (slot_taken_s1),
      .ras_ptr_s1       (ras_ptr_s1),
      .ras_top_s1       (ras_top_s1),
      .repair_valid     (repair_valid),
      .repair_tid       (repair_tid),
      .repair_kind      (repair_kind),
      .repair_offset    (repair_offset),
      .repair_type      (repair_type),
      .repair_rvc       (repair_rvc),
      .repair_taken     (repair_taken),
      .repair_start_pc  (repair_start_pc),
      .repair_ras_ptr   (repair_ras_ptr),
      .repair_ras_top   (repair_ras_top),
      .ovr_valid_s3     (ovr_valid_s3),
      .ovr_tid_s3       (ovr_tid_s3),
      .ovr_pc_s3        (ovr_pc_s3),
      .ovr_end_offset_s3(ovr_end_offset_s3),
      .ovr_slot_type_s3 (ovr_slot_type_s3),
      .ovr_slot_rvc_s3  (ovr_slot_rvc_s3),
      .ovr_slot_taken_s3(ovr_slot_taken_s3),
      .ovr_ras_ptr_s3   (ovr_ras_ptr_s3),
      .ovr_ras_top_s3   (ovr_ras_top_s3)
  );

  // s1 stack operation
  wire s1_slot = slot_taken_s1[0] ? 1'b0 : 1'b1;
  wire [2:0] s1_type = slot_type_s1[3*s1_slot+:3];
  wire s1_taken = |slot_taken_s1;
  wire s1_push = valid_s1 && s1_taken && (s1_type == HC_TYPE_CALL || s1_type == HC_TYPE_INDCALL);
  wire s1_pop = valid_s1 && s1_taken && s1_type == HC_TYPE_RET;
  wire [47:0] s1_branch = {pc_s1, end_offset_s1, 1'b0};
  wire [47:0] s1_return = s1_branch + (slot_rvc_s1[s1_slot] ? 48'd2 : 48'd4);

  // Repair stack operation
  wire repair_restart = repair_kind == HC_FLUSH_RESTART;
  wire repair_branch = repair_kind == HC_FLUSH_MISPREDICT && repair_taken;
  wire        repair_push = repair_branch && (repair_type == HC_TYPE_CALL || repair_type == HC_TYPE_INDCALL);
  wire repair_pop = repair_branch && repair_type == HC_TYPE_RET;
  wire [47:0] repair_branch_pc = {repair_start_pc, repair_offset, 1'b0};
  wire [47:0] repair_return = repair_branch_pc + (repair_rvc ? 48'd2 : 48'd4);

  // Override stack operation, the s1 rule on the final block
  wire ovr_slot = ovr_slot_taken_s3[0] ? 1'b0 : 1'b1;
  wire [2:0] ovr_type = ovr_slot_type_s3[3*ovr_slot+:3];
  wire ovr_taken = |ovr_slot_taken_s3;
  wire ovr_push = ovr_taken && (ovr_type == HC_TYPE_CALL || ovr_type == HC_TYPE_INDCALL);
  wire ovr_pop = ovr_taken && ovr_type == HC_TYPE_RET;
  wire [47:0] ovr_branch = {ovr_pc_s3, ovr_end_offset_s3, 1'b0};
  wire [47:0] ovr_return = ovr_branch + (ovr_slot_rvc_s3[ovr_slot] ? 48'd2 : 48'd4);

  logic armed = 1'b0;
  always_ff @(posedge clk) armed <= rst_n;

  genvar t;
  genvar e;
  generate
    for (t = 0; t < 4; t = t + 1) begin : g_thread
      wire [3:0] ptr = u_ras.g_thread[t].ptr_reg;
      wire [47:1] top = u_ras.g_thread[t].top_reg;
      wire [47:1] stack[0:15];

      for (e = 0; e < 16; e = e + 1) begin : g_entry
        assign stack[e] = u_ras.g_thread[t].g_entry[e].value;
      end

      wire repair_hit = repair_valid && repair_tid == t;
      wire ovr_hit = ovr_valid_s3 && ovr_tid_s3 == t && !repair_hit;
      wire s1_hit = valid_s1 && tid_s1 == t && !repair_hit && !ovr_hit;

      // Expected state
      logic [3:0] ptr_next;
      logic [47:1] stack_next[0:15];

      always_comb begin
        for (int k = 0; k < 16; k++) stack_next[k] = stack[k];
        ptr_next = ptr;
        if (repair_hit && repair_restart) begin
          for (int k = 0; k < 16; k++) stack_next[k] = '0;
          ptr_next = '0;
        end else if (repair_hit) begin
          stack_next[repair_ras_ptr] = repair_ras_top;
          ptr_next = repair_ras_ptr;
          if (repair_push) begin
            ptr_next = repair_ras_ptr + 4'd1;
            stack_next[ptr_next] = repair_return[47:1];
          end else if (repair_pop) begin
            ptr_next = repair_ras_ptr - 4'd1;
          end
        end else if (ovr_hit) begin
          stack_next[ovr_ras_ptr_s3] = ovr_ras_top_s3;
          ptr_next = ovr_ras_ptr_s3;
          if (ovr_push) begin
            ptr_next = ovr_ras_ptr_s3 + 4'd1;
            stack_next[ptr_next] = ovr_return[47:1];
          end else if (ovr_pop) begin
            ptr_next = ovr_ras_ptr_s3 - 4'd1;
          end
        end else if (s1_hit && s1_push) begin
          ptr_next = ptr + 4'd1;
          stack_next[ptr_next] = s1_return[47:1];
        end else if (s1_hit && s1_pop) begin
          ptr_next = ptr - 4'd1;
        end
      end

      logic [ 3:0] ptr_expected;
      logic [ 3:0] probe_q;
      logic [47:1] probe_expected;
      logic [47:1] top_expected;
      logic        repaired_q;

      always_ff @(posedge clk) begin
        ptr_expected   <= ptr_next;
        probe_q        <= probe;
        probe_expected <= stack_next[probe];
        top_expected   <= stack_next[ptr_next];
        repaired_q     <= repair_hit || ovr_hit;
      end

      // Top register
      always_comb begin
        if (rst_n) assert (top == stack[ptr]);
      end

      // Next state
      always_comb begin
        if (armed) begin
          assert (ptr == ptr_expected);
          assert (stack[probe_q] == probe_expected);
        end
      end

      // Pre-block state for the s1 thread
      always_comb begin
        if (rst_n && tid_s1 == t) begin
          assert (ras_ptr_s1 == ptr);
          assert (ras_top_s1 == top);
        end
      end

      // Top after a repair or an override
      always_comb begin
        if (armed && repaired_q) assert (top == top_expected);
      end

      // Repair meeting an s1 call
      always_comb begin
        if (rst_n) cover (repair_hit && repair_push && valid_s1 && tid_s1 == t && s1_push);
      end

      // Override meeting an s1 call of its thread, and a repair of another
      always_comb begin
        if (rst_n) begin
          cover (ovr_hit && ovr_push && valid_s1 && tid_s1 == t && s1_push);
          cover (ovr_hit && ovr_pop && repair_valid && repair_tid != t);
        end
      end
    end
  endgenerate

endmodule
