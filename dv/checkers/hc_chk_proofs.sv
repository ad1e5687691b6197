// Concurrent versions of the formal properties, bound into the units

`include "hc_widths.vh"

// rst_n both resets the checker state and disables the properties
/* verilator lint_off SYNCASYNCNET */

// History push and repair
module hc_chk_ghr (
    input logic clk,
    input logic rst_n,

    input logic       valid_s1,
    input logic [1:0] tid_s1,
    input logic [1:0] push_count_s1,
    input logic [1:0] push_bits_s1,
    input logic       path_shift_s1,
    input logic [1:0] path_bits_s1,

    input logic        repair_valid,
    input logic [ 1:0] repair_tid,
    input logic [ 1:0] repair_kind,
    input logic [ 3:0] repair_offset,
    input logic [ 2:0] repair_type,
    input logic        repair_taken,
    input logic [ 9:0] repair_head,
    input logic [15:0] repair_path,
    input logic [ 1:0] repair_window_bits,
    input logic [ 1:0] repair_slot_valid,
    input logic [ 7:0] repair_slot_offset,
    input logic [ 5:0] repair_slot_type,
    input logic [ 1:0] repair_slot_taken,

    input logic        ovr_valid_s3,
    input logic [ 1:0] ovr_tid_s3,
    input logic [ 9:0] ovr_head_s3,
    input logic [15:0] ovr_path_s3,
    input logic [ 1:0] ovr_push_count_s3,
    input logic [ 1:0] ovr_push_bits_s3,
    input logic        ovr_path_shift_s3,
    input logic [ 1:0] ovr_path_bits_s3,

    input logic [3:0][   9:0] head,
    input logic [3:0][  15:0] path,
    input logic [3:0][1023:0] history
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hc_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Repair pushes
  logic [1:0] repair_pushes;
  logic [2:0] repair_bits;

  always_comb begin
    repair_pushes = 2'd0;
    repair_bits   = 3'd0;
    for (int s = 0; s < 2; s++) begin
      if (repair_slot_valid[s] && repair_slot_type[3*s+:3] == HC_TYPE_COND &&
          repair_slot_offset[4*s+:4] < repair_offset) begin
        repair_bits[repair_pushes] = repair_slot_taken[s];
        repair_pushes = repair_pushes + 2'd1;
      end
    end
    if (repair_kind == HC_FLUSH_MISPREDICT && repair_type == HC_TYPE_COND) begin
      repair_bits[repair_pushes] = repair_taken;
      repair_pushes = repair_pushes + 2'd1;
    end
  end

  wire repair_newest = repair_bits[repair_pushes-2'd1];
  wire [15:0] repair_path_next = (repair_kind == HC_FLUSH_MISPREDICT && repair_taken) ?
      {repair_path[13:0], repair_offset[1:0] ^ repair_window_bits} : repair_path;

  genvar t;
  generate
    for (t = 0; t < 4; t = t + 1) begin : g_thread
      wire repair_hit = repair_valid && repair_tid == t;
      wire restart = repair_hit && repair_kind == HC_FLUSH_RESTART;
      wire override_hit = ovr_valid_s3 && ovr_tid_s3 == t;
      wire push_hit = valid_s1 && tid_s1 == t;

      logic [1023:0] history_next;
      logic [   9:0] head_next;
      logic [  15:0] path_next;

      always_comb begin
        history_next = history[t];
        head_next    = head[t];
        path_next    = path[t];
        if (restart) begin
          history_next = '0;
          head_next    = '0;
          path_next    = '0;
        end else if (repair_hit) begin
          for (int k = 0; k < 3; k++) begin
            if (k < repair_pushes) history_next[10'(repair_head+k)] = repair_bits[k];
          end
          head_next = repair_head + 10'(repair_pushes);
          path_next = repair_path_next;
        end else if (override_hit) begin
          for (int k = 0; k < 2; k++) begin
            if (k < ovr_push_count_s3) history_next[10'(ovr_head_s3+k)] = ovr_push_bits_s3[k];
          end
          head_next = ovr_head_s3 + 10'(ovr_push_count_s3);
          path_next = ovr_path_shift_s3 ? {ovr_path_s3[13:0], ovr_path_bits_s3} : ovr_path_s3;
        end else if (push_hit) begin
          for (int k = 0; k < 2; k++) begin
            if (k < push_count_s1) history_next[10'(head[t]+k)] = push_bits_s1[k];
          end
          head_next = head[t] + 10'(push_count_s1);
          path_next = path_shift_s1 ? {path[t][13:0], path_bits_s1} : path[t];
        end
      end

      // Expected state, one cycle on
      logic          armed;
      logic          newest_due;
      logic          newest_expected;
      logic [1023:0] history_expected;
      logic [   9:0] head_expected;
      logic [  15:0] path_expected;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          armed      <= 1'b0;
          newest_due <= 1'b0;
        end else begin
          armed      <= 1'b1;
          newest_due <= repair_hit && !restart && repair_pushes != 2'd0;
        end
      end

      always_ff @(posedge clk) begin
        history_expected <= history_next;
        head_expected    <= head_next;
        path_expected    <= path_next;
        newest_expected  <= repair_newest;
      end

      ghr_next_state :
      assert property (@(posedge clk) disable iff (!rst_n)
        armed |-> head[t] == head_expected && path[t] == path_expected &&
                  history[t] == history_expected)
      else $error("%m: thread %0d history differs from the push and repair rules", t);

      ghr_repair_newest :
      assert property (@(posedge clk) disable iff (!rst_n)
        newest_due |-> history[t][10'(head[t]-1)] == newest_expected)
      else $error("%m: thread %0d newest bit after a repair is not the last pushed bit", t);
    end
  endgenerate

endmodule

// Return-stack push, pop and repair
module hc_chk_ras (
    input logic clk,
    input logic rst_n,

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

    input logic [ 3:0][ 3:0] ptr,
    input logic [ 3:0][46:0] top,
    input logic [46:0]       stack[64]
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hc_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  wire s1_slot = !slot_taken_s1[0];
  wire [2:0] s1_type = slot_type_s1[3*s1_slot+:3];
  wire s1_taken = |slot_taken_s1;
  wire s1_push = valid_s1 && s1_taken && (s1_type == HC_TYPE_CALL || s1_type == HC_TYPE_INDCALL);
  wire s1_pop = valid_s1 && s1_taken && s1_type == HC_TYPE_RET;
  wire [47:0] s1_return = {pc_s1, end_offset_s1, 1'b0} + (slot_rvc_s1[s1_slot] ? 48'd2 : 48'd4);

  wire repair_branch = repair_kind == HC_FLUSH_MISPREDICT && repair_taken;
  wire        repair_push = repair_branch && (repair_type == HC_TYPE_CALL || repair_type == HC_TYPE_INDCALL);
  wire repair_pop = repair_branch && repair_type == HC_TYPE_RET;
  wire [47:0] repair_return = {repair_start_pc, repair_offset, 1'b0} + (repair_rvc ? 48'd2 : 48'd4);

  // An override restores the checkpoint and then applies the final block as in s1
  wire ovr_slot = !ovr_slot_taken_s3[0];
  wire [2:0] ovr_type = ovr_slot_type_s3[3*ovr_slot+:3];
  wire ovr_taken = |ovr_slot_taken_s3;
  wire ovr_push = ovr_taken && (ovr_type == HC_TYPE_CALL || ovr_type == HC_TYPE_INDCALL);
  wire ovr_pop = ovr_taken && ovr_type == HC_TYPE_RET;
  wire [47:0] ovr_return = {ovr_pc_s3, ovr_end_offset_s3, 1'b0} +
      (ovr_slot_rvc_s3[ovr_slot] ? 48'd2 : 48'd4);

  genvar t;
  generate
    for (t = 0; t < 4; t = t + 1) begin : g_thread
      wire               repair_hit = repair_valid && repair_tid == t;
      wire               override_hit = ovr_valid_s3 && ovr_tid_s3 == t && !repair_hit;
      wire               s1_hit = valid_s1 && tid_s1 == t && !repair_hit && !override_hit;

      logic [ 3:0]       ptr_next;
      logic [15:0][46:0] stack_now;
      logic [15:0][46:0] stack_next;

      always_comb begin
        for (int k = 0; k < 16; k++) stack_now[k] = stack[16*t+k];
        stack_next = stack_now;
        ptr_next   = ptr[t];
        if (repair_hit && repair_kind == HC_FLUSH_RESTART) begin
          stack_next = '0;
          ptr_next   = '0;
        end else if (repair_hit) begin
          stack_next[repair_ras_ptr] = repair_ras_top;
          ptr_next = repair_ras_ptr;
          if (repair_push) begin
            ptr_next = repair_ras_ptr + 4'd1;
            stack_next[ptr_next] = repair_return[47:1];
          end else if (repair_pop) begin
            ptr_next = repair_ras_ptr - 4'd1;
          end
        end else if (override_hit) begin
          stack_next[ovr_ras_ptr_s3] = ovr_ras_top_s3;
          ptr_next = ovr_ras_ptr_s3;
          if (ovr_push) begin
            ptr_next = ovr_ras_ptr_s3 + 4'd1;
            stack_next[ptr_next] = ovr_return[47:1];
          end else if (ovr_pop) begin
            ptr_next = ovr_ras_ptr_s3 - 4'd1;
          end
        end else if (s1_hit && s1_push) begin
          ptr_next = ptr[t] + 4'd1;
          stack_next[ptr_next] = s1_return[47:1];
        end else if (s1_hit && s1_pop) begin
          ptr_next = ptr[t] - 4'd1;
        end
      end

      wire  [46:0]       top_next = stack_next[ptr_next];

      // Expected state, one cycle on
      logic              armed;
      logic              repaired;
      logic [ 3:0]       ptr_expected;
      logic [15:0][46:0] stack_expected;
      logic [46:0]       top_expected;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          armed    <= 1'b0;
          repaired <= 1'b0;
        end else begin
          armed    <= 1'b1;
          repaired <= repair_hit || override_hit;
        end
      end

      always_ff @(posedge clk) begin
        ptr_expected   <= ptr_next;
        stack_expected <= stack_next;
        top_expected   <= top_next;
      end

      ras_top_is_entry :
      assert property (@(posedge clk) disable iff (!rst_n) top[t] == stack_now[ptr[t]])
      else $error("%m: thread %0d top register differs from entry %0d", t, ptr[t]);

      ras_next_state :
      assert property (@(posedge clk) disable iff (!rst_n)
        armed |-> ptr[t] == ptr_expected && stack_now == stack_expected)
      else $error("%m: thread %0d stack differs from the push, pop and repair rules", t);

      ras_repair_top :
      assert property (@(posedge clk) disable iff (!rst_n) repaired |-> top[t] == top_expected)
      else $error("%m: thread %0d top after a repair is wrong", t);
    end
  endgenerate

endmodule

// Training write buffer
module hc_chk_wbuf (
    input logic clk,
    input logic rst_n,
    input logic issue_enable,

    input logic        enq_valid,
    input logic        enq_btb_valid,
    input logic [ 1:0] enq_btb_way,
    input logic [ 9:0] enq_btb_row,
    input logic [76:0] enq_btb_data,
    input logic [76:0] enq_btb_mask,
    input logic        enq_bim_valid,
    input logic [12:0] enq_bim_idx,
    input logic [ 3:0] enq_bim_entry,
    input logic [ 1:0] enq_bim_changed,
    input logic [  6:0] enq_tage_valid,
    input logic [ 76:0] enq_tage_idx,
    input logic [153:0] enq_tage_entry,
    input logic [153:0] enq_tage_mask,

    input logic       btb_rd_en_s0,
    input logic [9:0] btb_rd_row_s0,
    input logic       bim_rd_en_s0,
    input logic [8:0] bim_rd_row_s0,
    input logic        tage_rd_en_s1,
    input logic [69:0] tage_rd_row_s1,

    input logic [ 2:0] count,
    input logic [ 3:0] btb_wr_en,
    input logic [ 9:0] btb_wr_row,
    input logic [76:0] btb_wr_data,
    input logic [76:0] btb_wr_mask,
    input logic        bim_wr_en,
    input logic [ 8:0] bim_wr_row,
    input logic [63:0] bim_wr_data,
    input logic [63:0] bim_wr_mask,
    input logic [  6:0] tage_wr_en,
    input logic [ 69:0] tage_wr_row,
    input logic [307:0] tage_wr_data,
    input logic [307:0] tage_wr_mask,
    input logic [  6:0] age_request,
    input logic [  6:0] age_grant
);

  // Reference queue
  logic [1:0] head;
  logic [1:0] tail;
  logic [2:0] held;
  logic [3:0] btb_pending;
  logic [3:0] bim_pending;
  logic [1:0] btb_way[4];
  logic [9:0] btb_row[4];
  logic [76:0] btb_data[4];
  logic [76:0] btb_mask[4];
  logic [12:0] bim_idx[4];
  logic [3:0] bim_entry[4];
  logic [1:0] bim_changed[4];
  logic [6:0] tage_pending[4];
  logic [76:0] tage_idx[4];
  logic [153:0] tage_entry[4];
  logic [153:0] tage_mask[4];

  wire btb_write = btb_wr_en != 4'd0;
  wire leave = held != 3'd0 && (!btb_pending[head] || btb_write) && (!bim_pending[head] || bim_wr_en) &&
               (tage_pending[head] & ~tage_wr_en) == 7'd0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head <= '0;
      tail <= '0;
      held <= '0;
      btb_pending <= '0;
      bim_pending <= '0;
    end else begin
      if (btb_write) btb_pending[head] <= 1'b0;
      if (bim_wr_en) bim_pending[head] <= 1'b0;
      tage_pending[head] <= tage_pending[head] & ~tage_wr_en;
      if (leave) head <= head + 2'd1;
      if (enq_valid) begin
        btb_pending[tail] <= enq_btb_valid;
        bim_pending[tail] <= enq_bim_valid;
        btb_way[tail] <= enq_btb_way;
        btb_row[tail] <= enq_btb_row;
        btb_data[tail] <= enq_btb_data;
        btb_mask[tail] <= enq_btb_mask;
        bim_idx[tail] <= enq_bim_idx;
        bim_entry[tail] <= enq_bim_entry;
        bim_changed[tail] <= enq_bim_changed;
        tage_pending[tail] <= enq_tage_valid;
        tage_idx[tail] <= enq_tage_idx;
        tage_entry[tail] <= enq_tage_entry;
        tage_mask[tail] <= enq_tage_mask;
        tail <= tail + 2'd1;
      end
      held <= held + 3'(enq_valid) - 3'(leave);
    end
  end

  wire [3:0] head_slot = bim_idx[head][3:0];
  wire [63:0] head_bim_data = 64'(bim_entry[head]) << (4 * head_slot);
  wire [63:0] head_bim_mask = 64'({{2{bim_changed[head][1]}}, {2{bim_changed[head][0]}}}) << (4 * head_slot);
  wire btb_free = !(btb_rd_en_s0 && btb_rd_row_s0 == btb_row[head]);
  wire bim_free = !(bim_rd_en_s0 && bim_rd_row_s0 == bim_idx[head][12:4]);
  wire quiet = issue_enable && !btb_rd_en_s0 && !bim_rd_en_s0 && !tage_rd_en_s1 && !enq_valid;
  wire quiet_alone = quiet && age_request == 7'd0;

  wbuf_count_limit :
  assert property (@(posedge clk) disable iff (!rst_n) count <= 3'd4 && count == held)
  else $error("%m: buffer count %0d, accepted and not yet written %0d", count, held);

  wbuf_enqueue_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) enq_valid |-> count != 3'd4)
  else $error("%m: enqueue into a full buffer");

  wbuf_btb_from_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
    btb_write |-> held != 3'd0 && btb_pending[head] && btb_wr_en == 4'd1 << btb_way[head] &&
                  btb_wr_row == btb_row[head] && btb_wr_data == btb_data[head] &&
                  btb_wr_mask == btb_mask[head])
  else $error("%m: BTB write is not the pending write of the oldest packet");

  wbuf_bim_from_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
    bim_wr_en |-> held != 3'd0 && bim_pending[head] && bim_wr_row == bim_idx[head][12:4] &&
                  bim_wr_data == head_bim_data && bim_wr_mask == head_bim_mask)
  else $error("%m: bimodal write is not the pending write of the oldest packet");

  wbuf_no_read_conflict :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(btb_write && btb_rd_en_s0 && btb_rd_row_s0 == btb_wr_row) &&
    !(bim_wr_en && bim_rd_en_s0 && bim_rd_row_s0 == bim_wr_row))
  else $error("%m: buffered write meets a read of its row");

  wbuf_issue_when_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    held != 3'd0 && issue_enable |-> (!btb_pending[head] || !btb_free || btb_write) &&
                                     (!bim_pending[head] || !bim_free || bim_wr_en))
  else $error("%m: oldest packet held back without a row conflict");

  // Tagged writes: row idx[10:1], entry in the half that idx[0] selects
  genvar i;
  generate
    for (i = 0; i < 7; i = i + 1) begin : g_table
      wire [10:0] idx = tage_idx[head][11*i+:11];
      wire [43:0] expected_mask = 44'(tage_mask[head][22*i+:22]) << (22 * idx[0]);
      wire [43:0] expected_data = 44'(tage_entry[head][22*i+:22]) << (22 * idx[0]);
      wire [ 9:0] write_row = tage_wr_row[10*i+:10];
      wire [43:0] write_mask = tage_wr_mask[44*i+:44];
      wire [43:0] write_data = tage_wr_data[44*i+:44];
      wire        row_read = tage_rd_en_s1 && tage_rd_row_s1[10*i+:10] == idx[10:1];

      wbuf_tage_from_oldest :
      assert property (@(posedge clk) disable iff (!rst_n)
        tage_wr_en[i] |-> held != 3'd0 && tage_pending[head][i] && write_row == idx[10:1] &&
                          write_mask == expected_mask &&
                          (write_data & write_mask) == (expected_data & expected_mask))
      else $error("%m: T%0d write is not the pending write of the oldest packet", i + 1);

      wbuf_tage_no_read_conflict :
      assert property (@(posedge clk) disable iff (!rst_n)
        !(tage_wr_en[i] && tage_rd_en_s1 && tage_rd_row_s1[10*i+:10] == write_row))
      else $error("%m: T%0d buffered write meets an s1 read of row %0d", i + 1, write_row);

      wbuf_tage_issue_when_free :
      assert property (@(posedge clk) disable iff (!rst_n)
        held != 3'd0 && issue_enable && tage_pending[head][i] |-> row_read || tage_wr_en[i] || age_grant[i])
      else $error("%m: T%0d write of the oldest packet held back without a row conflict", i + 1);
    end
  endgenerate

  // A running sweep can win every other meeting, so the buffer takes twice as long
  wbuf_drains :
  assert property (@(posedge clk) disable iff (!rst_n)
    quiet_alone ##1 quiet_alone ##1 quiet_alone ##1 quiet_alone |=> count == 3'd0)
  else $error("%m: buffer not empty after four quiet cycles without a sweep");

  wbuf_drains_with_sweep :
  assert property (@(posedge clk) disable iff (!rst_n)
    quiet [* 8] |=> count == 3'd0)
  else $error("%m: buffer not empty after eight quiet cycles");

endmodule

// Arbiter grants
module hc_chk_arb (
    input logic clk,
    input logic rst_n,

    input logic                            sweep_busy,
    input logic [`HC_THREAD_ENTRIES_W-1:0] thread_entries,
    input logic                            valid_s1,
    input logic [                     1:0] tid_s1,
    input logic                            valid_s2,
    input logic [                     1:0] tid_s2,
    input logic                            valid_s3,
    input logic [                     1:0] tid_s3,
    input logic                            repair_valid,
    input logic [                     1:0] repair_tid,
    input logic [                     1:0] repair_kind,
    input logic                            grant_stall,

    input logic       grant_valid_s0,
    input logic [1:0] grant_tid_s0
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hc_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  logic [3:0] active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) active <= '0;
    else if (repair_valid && repair_kind == HC_FLUSH_RESTART) active[repair_tid] <= 1'b1;
  end

  logic [7:0] usage   [4];
  logic [7:0] reserved[4];
  logic [3:0] eligible;

  always_comb begin
    for (int t = 0; t < 4; t++) begin
      usage[t] = 8'(thread_entries[HC_FTQ_CNT_W*t+:HC_FTQ_CNT_W]) + 8'(valid_s1 && tid_s1 == t) +
                 8'(valid_s2 && tid_s2 == t) + 8'(valid_s3 && tid_s3 == t);
      reserved[t] = usage[t] < 8'd8 ? 8'd8 : usage[t];
    end
    for (int t = 0; t < 4; t++) begin
      logic [9:0] total;
      total = 10'(usage[t] + 8'd1 < 8'd8 ? 8'd8 : usage[t] + 8'd1);
      for (int u = 0; u < 4; u++) begin
        if (u != t) total = total + 10'(reserved[u]);
      end
      eligible[t] = active[t] && !sweep_busy && !grant_stall && !(repair_valid && repair_tid == t) &&
                    usage[t] < 8'd32 && total <= 10'd64;
    end
  end

  arb_grant_eligible :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant_valid_s0 == |eligible && (!grant_valid_s0 || eligible[grant_tid_s0]))
  else $error("%m: grant of thread %0d against the credit or eligibility rule", grant_tid_s0);

  genvar t;
  generate
    for (t = 0; t < 4; t = t + 1) begin : g_thread
      wire waiting = eligible[t] && !(grant_valid_s0 && grant_tid_s0 == t);

      arb_within_four :
      assert property (@(posedge clk) disable iff (!rst_n)
        waiting ##1 waiting ##1 waiting |=> !waiting)
      else $error("%m: thread %0d eligible for four cycles without a grant", t);
    end
  endgenerate

endmodule

// FTQ rings against the free bitmap
module hc_chk_ftq_rings (
    input logic clk,
    input logic rst_n,

    input logic             alloc_valid_s3,
    input logic [ 5:0]      alloc_handle_s3,
    input logic [ 1:0]      alloc_tid_s3,
    input logic [ 4:0]      alloc_pos_s3,
    input logic             presented,
    input logic [ 1:0]      presented_tid,
    input logic [ 5:0]      presented_handle,
    input logic             retire_ok,
    input logic [ 1:0]      retire_tid,
    input logic [ 5:0]      retire_handle,
    input logic [63:0]      discard,
    input logic             train_valid,
    input logic [ 5:0]      train_handle,
    input logic [63:0]      free,
    input logic [63:0]      entry_fetched,
    input logic [63:0][1:0] entry_tid,
    input logic [63:0][4:0] entry_pos,
    input logic [ 3:0][5:0] head,
    input logic [ 3:0][5:0] fetch,
    input logic [ 3:0][5:0] tail,
    input logic [ 3:0][6:0] count,
    input logic [ 5:0]      ring_0          [32],
    input logic [ 5:0]      ring_1          [32],
    input logic [ 5:0]      ring_2          [32],
    input logic [ 5:0]      ring_3          [32]
);

  logic [3:0][31:0][5:0] ring;

  always_comb begin
    for (int k = 0; k < 32; k++) begin
      ring[0][k] = ring_0[k];
      ring[1][k] = ring_1[k];
      ring[2][k] = ring_2[k];
      ring[3][k] = ring_3[k];
    end
  end

  ftq_alloc_finds_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid_s3 |-> free != '0)
  else $error("%m: allocation with no free entry");

  ftq_alloc_at_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc_valid_s3 |-> alloc_pos_s3 == tail[alloc_tid_s3][4:0])
  else $error("%m: thread %0d allocation away from its ring tail", alloc_tid_s3);

  ftq_presented_at_fetch :
  assert property (@(posedge clk) disable iff (!rst_n)
    presented |-> fetch[presented_tid] != tail[presented_tid] &&
                  presented_handle == ring[presented_tid][fetch[presented_tid][4:0]])
  else $error("%m: presented handle %0d is not at its thread's fetch position", presented_handle);

  // Training
  logic [63:0] trained;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) trained <= '0;
    else begin
      if (train_valid) trained[train_handle] <= 1'b1;
      if (alloc_valid_s3) trained[alloc_handle_s3] <= 1'b0;
    end
  end

  ftq_retire_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
    retire_ok |-> count[retire_tid] != 7'd0 && !discard[retire_handle] &&
                  retire_handle == ring[retire_tid][head[retire_tid][4:0]])
  else
    $error(
        "%m: thread %0d retire of handle %0d is not its oldest block", retire_tid, retire_handle
    );

  ftq_train_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    train_valid |-> free[train_handle] && !trained[train_handle])
  else $error("%m: handle %0d trained twice in one allocation", train_handle);

  genvar t;
  genvar e;
  genvar k;
  generate
    for (t = 0; t < 4; t = t + 1) begin : g_thread
      ftq_ring_count :
      assert property (@(posedge clk) disable iff (!rst_n)
        count[t] <= 7'd32 && 6'(tail[t] - head[t]) == count[t][5:0] &&
        6'(fetch[t] - head[t]) <= count[t][5:0])
      else $error("%m: thread %0d ring pointers disagree with its count", t);

      for (k = 0; k < 32; k = k + 1) begin : g_position
        wire [4:0] position = 5'(head[t] + k);
        wire [5:0] handle = ring[t][position];

        ftq_ring_entry :
        assert property (@(posedge clk) disable iff (!rst_n)
          k < count[t] |-> !free[handle] && entry_tid[handle] == t && entry_pos[handle] == position &&
                           entry_fetched[handle] == (6'(k) < 6'(fetch[t] - head[t])))
        else
          $error("%m: thread %0d ring position %0d names handle %0d wrongly", t, position, handle);
      end
    end

    for (e = 0; e < 64; e = e + 1) begin : g_entry
      wire [1:0] owner = entry_tid[e];
      wire [4:0] age = entry_pos[e] - head[owner][4:0];

      ftq_entry_in_ring :
      assert property (@(posedge clk) disable iff (!rst_n)
        !free[e] |-> 7'(age) < count[owner] && ring[owner][entry_pos[e]] == 6'(e))
      else $error("%m: allocated handle %0d is not in its thread's ring", e);
    end
  endgenerate

endmodule

/* verilator lint_on SYNCASYNCNET */

bind hc_ghr hc_chk_ghr u_chk_ghr (
    .clk(clk),
    .rst_n(rst_n),
    .valid_s1(valid_s1),
    .tid_s1(tid_s1),
    .push_count_s1(push_count_s1),
    .push_bits_s1(push_bits_s1),
    .path_shift_s1(path_shift_s1),
    .path_bits_s1(path_bits_s1),
    .repair_valid(repair_valid),
    .repair_tid(repair_tid),
    .repair_kind(repair_kind),
    .repair_offset(repair_offset),
    .repair_type(repair_type),
    .repair_taken(repair_taken),
    .repair_head(repair_head),
    .repair_path(repair_path),
    .repair_window_bits(repair_window_bits),
    .repair_slot_valid(repair_slot_valid),
    .repair_slot_offset(repair_slot_offset),
    .repair_slot_type(repair_slot_type),
    .repair_slot_taken(repair_slot_taken),
    .ovr_valid_s3(ovr_valid_s3),
    .ovr_tid_s3(ovr_tid_s3),
    .ovr_head_s3(ovr_head_s3),
    .ovr_path_s3(ovr_path_s3),
    .ovr_push_count_s3(ovr_push_count_s3),
    .ovr_push_bits_s3(ovr_push_bits_s3),
    .ovr_path_shift_s3(ovr_path_shift_s3),
    .ovr_path_bits_s3(ovr_path_bits_s3),
    .head({g_thread[3].head_reg, g_thread[2].head_reg, g_thread[1].head_reg, g_thread[0].head_reg}),
    .path({g_thread[3].path_reg, g_thread[2].path_reg, g_thread[1].path_reg, g_thread[0].path_reg}),
    .history({g_thread[3].history, g_thread[2].history, g_thread[1].history, g_thread[0].history})
);

bind hc_ras hc_chk_ras u_chk_ras (
    .clk(clk),
    .rst_n(rst_n),
    .valid_s1(valid_s1),
    .tid_s1(tid_s1),
    .pc_s1(pc_s1),
    .end_offset_s1(end_offset_s1),
    .slot_type_s1(slot_type_s1),
    .slot_rvc_s1(slot_rvc_s1),
    .slot_taken_s1(slot_taken_s1),
    .repair_valid(repair_valid),
    .repair_tid(repair_tid),
    .repair_kind(repair_kind),
    .repair_offset(repair_offset),
    .repair_type(repair_type),
    .repair_rvc(repair_rvc),
    .repair_taken(repair_taken),
    .repair_start_pc(repair_start_pc),
    .repair_ras_ptr(repair_ras_ptr),
    .repair_ras_top(repair_ras_top),
    .ovr_valid_s3(ovr_valid_s3),
    .ovr_tid_s3(ovr_tid_s3),
    .ovr_pc_s3(ovr_pc_s3),
    .ovr_end_offset_s3(ovr_end_offset_s3),
    .ovr_slot_type_s3(ovr_slot_type_s3),
    .ovr_slot_rvc_s3(ovr_slot_rvc_s3),
    .ovr_slot_taken_s3(ovr_slot_taken_s3),
    .ovr_ras_ptr_s3(ovr_ras_ptr_s3),
    .ovr_ras_top_s3(ovr_ras_top_s3),
    .ptr({g_thread[3].ptr_reg, g_thread[2].ptr_reg, g_thread[1].ptr_reg, g_thread[0].ptr_reg}),
    .top({g_thread[3].top_reg, g_thread[2].top_reg, g_thread[1].top_reg, g_thread[0].top_reg}),
    .stack(entry_value)
);

bind hc_upd_wbuf hc_chk_wbuf u_chk_wbuf (.*);

bind hc_arb hc_chk_arb u_chk_arb (.*);

bind hc_ftq hc_chk_ftq_rings u_chk_ftq_rings (
    .clk(clk),
    .rst_n(rst_n),
    .alloc_valid_s3(alloc_valid_s3),
    .alloc_handle_s3(alloc_handle_s3),
    .alloc_tid_s3(alloc_tid_s3),
    .alloc_pos_s3(alloc_pos_s3),
    .presented(u_fetch.pres_valid_f1),
    .presented_tid(u_fetch.pres_tid_f1),
    .presented_handle(u_fetch.pres_handle_f1),
    .retire_ok(rt_ok_u1),
    .retire_tid(rt_tid_u1),
    .retire_handle(rt_handle_u1),
    .discard(entry_discard_u1),
    .train_valid(train_valid_u2),
    .train_handle(train_handle_u2),
    .free(free_q),
    .entry_fetched(entry_fetched),
    .entry_tid(entry_tid),
    .entry_pos(entry_pos),
    .head(thread_head),
    .fetch({g_thread[3].fetch_q, g_thread[2].fetch_q, g_thread[1].fetch_q, g_thread[0].fetch_q}),
    .tail(thread_tail),
    .count(thread_entries),
    .ring_0(g_thread[0].ring_q),
    .ring_1(g_thread[1].ring_q),
    .ring_2(g_thread[2].ring_q),
    .ring_3(g_thread[3].ring_q)
);
