// History buffer, head and path against the push and repair rules, every cycle
module fv_ghr (
    input logic clk,

    input logic valid_s1,
    input logic [1:0] tid_s1,
    input logic [1:0] push_count_s1,
    input logic [1:0] push_bits_s1,
    input logic path_shift_s1,
    input logic [1:0] path_bits_s1,
    input logic repair_valid,
    input logic [1:0] repair_tid,
    input logic [1:0] repair_kind,
    input logic [3:0] repair_offset,
    input logic [2:0] repair_type,
    input logic repair_taken,
    input logic [9:0] repair_head,
    input logic [15:0] repair_path,
    input logic [1:0] repair_window_bits,
    input logic [1:0] repair_slot_valid,
    input logic [7:0] repair_slot_offset,
    input logic [5:0] repair_slot_type,
    input logic [1:0] repair_slot_taken,

    // buffer bit compared one cycle on
    input logic [9:0] probe
);

  `include "hc_params.vh"

  logic rst_n = 1'b0;
  always_ff @(posedge clk) rst_n <= 1'b1;

  // Legal inputs
  // An s1 block pushes at most two bits, and two checkpointed slots are
  // always in offset order with distinct offsets.
  always_comb begin
    assume (push_count_s1 <= 2'd2);
    if (&repair_slot_valid) assume (repair_slot_offset[3:0] < repair_slot_offset[7:4]);
  end

  logic [ 9:0] head_s1;
  logic [15:0] path_s1;

  hc_ghr u_ghr (
      .clk               (clk),
      .rst_n             (rst_n),
      .valid_s1          (valid_s1),
      .tid_s1            (tid_s1),
      .push_count_s1     (push_count_s1),
      .push_bits_s1      (push_bits_s1),
      .path_shift_s1     (path_shift_s1),
      .path_bits_s1      (path_bits_s1),
      .head_s1           (head_s1),
      .path_s1           (path_s1),
      .repair_valid      (repair_valid),
      .repair_tid        (repair_tid),
      .repair_kind       (repair_kind),
      .repair_offset     (repair_offset),
      .repair_type       (repair_type),
      .repair_taken      (repair_taken),
      .repair_head       (repair_head),
      .repair_path       (repair_path),
      .repair_window_bits(repair_window_bits),
      .repair_slot_valid (repair_slot_valid),
      .repair_slot_offset(repair_slot_offset),
      .repair_slot_type  (repair_slot_type),
      .repair_slot_taken (repair_slot_taken)
  );

  // Repair pushes in offset order, then the flushed branch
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

  wire repair_shift = repair_kind == HC_FLUSH_MISPREDICT && repair_taken;
  wire [15:0] repair_path_expected = repair_shift ?
      {repair_path[13:0], repair_offset[1:0] ^ repair_window_bits} : repair_path;

  // Expected state of every thread one cycle on
  logic armed = 1'b0;
  always_ff @(posedge clk) armed <= rst_n;

  genvar t;
  generate
    for (t = 0; t < 4; t = t + 1) begin : g_thread
      wire [1023:0] history = u_ghr.g_thread[t].history;
      wire [   9:0] head = u_ghr.g_thread[t].head_reg;
      wire [  15:0] path = u_ghr.g_thread[t].path_reg;

      wire repair_hit = repair_valid && repair_tid == t;
      wire push_hit = valid_s1 && tid_s1 == t;

      logic [1023:0] history_next;
      logic [   9:0] head_next;
      logic [  15:0] path_next;
      logic [   1:0] pushed;
      logic [   2:0] pushed_bits;

      always_comb begin
        history_next = history;
        head_next    = head;
        path_next    = path;
        pushed       = 2'd0;
        pushed_bits  = 3'd0;
        if (repair_hit && repair_kind == HC_FLUSH_RESTART) begin
          history_next = '0;
          head_next    = '0;
          path_next    = '0;
        end else if (repair_hit) begin
          for (int k = 0; k < 3; k++) begin
            if (k < repair_pushes) history_next[10'(repair_head+k)] = repair_bits[k];
          end
          head_next   = repair_head + 10'(repair_pushes);
          path_next   = repair_path_expected;
          pushed      = repair_pushes;
          pushed_bits = repair_bits;
        end else if (push_hit) begin
          for (int k = 0; k < 2; k++) begin
            if (k < push_count_s1) history_next[10'(head+k)] = push_bits_s1[k];
          end
          head_next   = head + 10'(push_count_s1);
          path_next   = path_shift_s1 ? {path[13:0], path_bits_s1} : path;
          pushed      = push_count_s1;
          pushed_bits = {1'b0, push_bits_s1};
        end
      end

      // The buffer is compared at one free bit index per cycle, which covers
      // every bit and keeps the induction small.
      logic        probe_expected;
      logic [ 9:0] probe_q;
      logic [ 9:0] head_expected;
      logic [15:0] path_expected;
      logic [ 1:0] pushed_q;
      logic [ 2:0] pushed_bits_q;
      logic        repaired_q;

      always_ff @(posedge clk) begin
        probe_q        <= probe;
        probe_expected <= history_next[probe];
        head_expected  <= head_next;
        path_expected  <= path_next;
        pushed_q       <= pushed;
        pushed_bits_q  <= pushed_bits;
        repaired_q     <= repair_hit && repair_kind != HC_FLUSH_RESTART;
      end

      // Next state
      always_comb begin
        if (armed) begin
          assert (head == head_expected);
          assert (path == path_expected);
          assert (history[probe_q] == probe_expected);
        end
      end

      // Newest bits after a repair
      // The buffer just below head holds the pushed bits, newest at head-1.
      always_comb begin
        if (armed && repaired_q) begin
          for (int k = 0; k < 3; k++) begin
            if (k < pushed_q) assert (history[10'(head-pushed_q+k)] == pushed_bits_q[k]);
          end
        end
      end

      // Checkpoint read for the s1 thread
      always_comb begin
        if (rst_n && tid_s1 == t) begin
          assert (head_s1 == head);
          assert (path_s1 == path);
        end
      end
    end
  endgenerate

  // Repair and push of one thread in one cycle
  always_comb begin
    if (rst_n)
      cover (repair_valid && valid_s1 && repair_tid == tid_s1 && push_count_s1 != 2'd0 &&
                      repair_pushes == 2'd3);
  end

endmodule
