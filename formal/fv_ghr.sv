// History, path and folded histories against the push, override and repair rules, at a small size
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

    // final block of an overridden s3 block
    input logic       ovr_request,
    input logic [1:0] ovr_push_count,
    input logic [1:0] ovr_push_bits,
    input logic       ovr_path_shift,
    input logic [1:0] ovr_path_bits
);

  `include "hc_params.vh"

  // Small size
  // Every length stays at most HistBits - 4, as the override needs.
  localparam int HistBits = 32;
  localparam int Tables = 7;
  localparam int Lengths[Tables] = '{3, 5, 7, 11, 13, 17, 20};

  logic rst_n = 1'b0;
  always_ff @(posedge clk) rst_n <= 1'b1;

  // Legal inputs
  // An s1 block pushes at most two bits, and two checkpointed slots are
  // always in offset order with distinct offsets.
  always_comb begin
    assume (push_count_s1 <= 2'd2);
    assume (ovr_push_count <= 2'd2);
    if (&repair_slot_valid) assume (repair_slot_offset[3:0] < repair_slot_offset[7:4]);
  end

  // Blocks in flight
  // We track the s2 and s3 blocks with their pre-block head and path, with
  // the kills of a repair and of an override, so that an override only
  // comes from a live s3 block. It may also come from an s3 block that a
  // repair of its own thread kills in that cycle, and the repair must win.
  typedef struct packed {
    logic        valid;
    logic [1:0]  tid;
    logic [9:0]  head;
    logic [15:0] path;
  } stage_t;

  stage_t pipe_s2;
  stage_t pipe_s3;

  wire ovr_valid_s3 = ovr_request && pipe_s3.valid;
  wire override_hit = ovr_valid_s3 && !(repair_valid && repair_tid == pipe_s3.tid);
  wire push_live = valid_s1 && !(repair_valid && repair_tid == tid_s1) &&
      !(override_hit && pipe_s3.tid == tid_s1);

  logic [9:0] head_s1;
  logic [15:0] path_s1;
  logic [237:0] fold_s1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pipe_s2.valid <= 1'b0;
      pipe_s3.valid <= 1'b0;
    end else begin
      pipe_s2.valid <= push_live;
      pipe_s3.valid <= pipe_s2.valid && !(repair_valid && repair_tid == pipe_s2.tid) &&
          !(override_hit && pipe_s3.tid == pipe_s2.tid);
    end
    pipe_s2.tid  <= tid_s1;
    pipe_s2.head <= head_s1;
    pipe_s2.path <= path_s1;
    pipe_s3.tid  <= pipe_s2.tid;
    pipe_s3.head <= pipe_s2.head;
    pipe_s3.path <= pipe_s2.path;
  end

  // The thread repaired in the last cycle is refolded now and is not granted
  // in the cycle of the repair, so it has no s1 block now.
  logic       repaired_q;
  logic [1:0] repaired_tid_q;
  logic       restarted_q;

  always_ff @(posedge clk) begin
    repaired_q     <= rst_n && repair_valid;
    repaired_tid_q <= repair_tid;
    restarted_q    <= rst_n && repair_valid && repair_kind == HC_FLUSH_RESTART;
  end

  always_comb begin
    if (repaired_q) assume (!(valid_s1 && tid_s1 == repaired_tid_q));
  end

  hc_ghr #(
      .HIST_BITS(HistBits),
      .LEN_1    (Lengths[0]),
      .LEN_2    (Lengths[1]),
      .LEN_3    (Lengths[2]),
      .LEN_4    (Lengths[3]),
      .LEN_5    (Lengths[4]),
      .LEN_6    (Lengths[5]),
      .LEN_7    (Lengths[6])
  ) u_ghr (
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
      .fold_s1           (fold_s1),
      .ovr_valid_s3      (ovr_valid_s3),
      .ovr_tid_s3        (pipe_s3.tid),
      .ovr_head_s3       (pipe_s3.head),
      .ovr_path_s3       (pipe_s3.path),
      .ovr_push_count_s3 (ovr_push_count),
      .ovr_push_bits_s3  (ovr_push_bits),
      .ovr_path_shift_s3 (ovr_path_shift),
      .ovr_path_bits_s3  (ovr_path_bits),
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

  // Fresh folds of a history, h[j] = ghist[head-1-j], each h[j] placed at
  // bit j mod W of every fold whose length exceeds j
  function automatic logic [237:0] fresh_folds(input logic [HistBits-1:0] history,
                                               input logic [9:0] head);
    logic [237:0] folds;
    logic         bit_j;
    folds = '0;
    for (int i = 0; i < Tables; i++) begin
      for (int j = 0; j < Lengths[i]; j++) begin
        bit_j = history[5'(head-10'd1-10'(j))];
        folds[HC_FOLD_IDX_LSB+i*HC_FOLD_IDX_W+j%HC_FOLD_IDX_W] ^= bit_j;
        folds[HC_FOLD_TAG1_LSB+i*HC_FOLD_TAG1_W+j%HC_FOLD_TAG1_W] ^= bit_j;
        folds[HC_FOLD_TAG2_LSB+i*HC_FOLD_TAG2_W+j%HC_FOLD_TAG2_W] ^= bit_j;
      end
    end
    return folds;
  endfunction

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

  // Bits that leave each window on the first and second push, bit 2*(i-1)+k
  function automatic logic [13:0] outgoing_bits(input logic [HistBits-1:0] history,
                                                input logic [9:0] head);
    logic [13:0] bits;
    for (int i = 0; i < Tables; i++) begin
      for (int k = 0; k < 2; k++) begin
        bits[2*i+k] = history[5'(head-10'(Lengths[i])+10'(k))];
      end
    end
    return bits;
  endfunction

  // Checker and DUT agree on the refold
  always_comb begin
    if (rst_n) begin
      assert (u_ghr.refold_valid == repaired_q);
      if (repaired_q) assert (u_ghr.refold_tid == repaired_tid_q);
    end
  end

  // Expected state of every thread one cycle on
  logic armed = 1'b0;
  always_ff @(posedge clk) armed <= rst_n;

  logic [HistBits-1:0] history_of[4];
  logic [         9:0] head_of   [4];

  genvar t;
  generate
    for (t = 0; t < 4; t = t + 1) begin : g_thread
      wire [HistBits-1:0] history = u_ghr.g_thread[t].history;
      wire [9:0] head = u_ghr.g_thread[t].head_reg;
      assign history_of[t] = history;
      assign head_of[t] = head;
      wire [15:0] path = u_ghr.g_thread[t].path_reg;
      wire [237:0] folds = {
        u_ghr.g_thread[t].fold_tag2, u_ghr.g_thread[t].fold_tag1, u_ghr.g_thread[t].fold_idx
      };

      wire repair_hit = repair_valid && repair_tid == t;
      wire ovr_hit = override_hit && pipe_s3.tid == t;
      wire push_hit = push_live && tid_s1 == t;
      wire refolding = repaired_q && repaired_tid_q == t;

      logic [HistBits-1:0] history_next;
      logic [9:0] head_next;
      logic [15:0] path_next;
      logic [1:0] pushed;
      logic [2:0] pushed_bits;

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
            if (k < repair_pushes) history_next[5'(repair_head+k)] = repair_bits[k];
          end
          head_next   = repair_head + 10'(repair_pushes);
          path_next   = repair_path_expected;
          pushed      = repair_pushes;
          pushed_bits = repair_bits;
        end else if (ovr_hit) begin
          for (int k = 0; k < 2; k++) begin
            if (k < ovr_push_count) history_next[5'(pipe_s3.head+k)] = ovr_push_bits[k];
          end
          head_next = pipe_s3.head + 10'(ovr_push_count);
          path_next = ovr_path_shift ? {pipe_s3.path[13:0], ovr_path_bits} : pipe_s3.path;
        end else if (push_hit) begin
          for (int k = 0; k < 2; k++) begin
            if (k < push_count_s1) history_next[5'(head+k)] = push_bits_s1[k];
          end
          head_next = head + 10'(push_count_s1);
          path_next = path_shift_s1 ? {path[13:0], path_bits_s1} : path;
        end
      end

      logic [HistBits-1:0] history_expected;
      logic [         9:0] head_expected;
      logic [        15:0] path_expected;
      logic [         1:0] pushed_q;
      logic [         2:0] pushed_bits_q;
      logic                newest_due;

      always_ff @(posedge clk) begin
        history_expected <= history_next;
        head_expected    <= head_next;
        path_expected    <= path_next;
        pushed_q         <= pushed;
        pushed_bits_q    <= pushed_bits;
        newest_due       <= repair_hit && repair_kind != HC_FLUSH_RESTART;
      end

      // Next state
      always_comb begin
        if (armed) begin
          assert (head == head_expected);
          assert (path == path_expected);
          assert (history == history_expected);
        end
      end

      // Newest bits after a repair
      // The buffer just below head holds the pushed bits, newest at head-1.
      always_comb begin
        if (armed && newest_due) begin
          for (int k = 0; k < 3; k++) begin
            if (k < pushed_q) assert (history[5'(head-pushed_q+k)] == pushed_bits_q[k]);
          end
        end
      end

      // Every fold is a fresh fold of the history, except in the refold
      // cycle, and a restart leaves them all at zero
      always_comb begin
        if (rst_n && !refolding) assert (folds == fresh_folds(history, head));
        if (rst_n && restarted_q && repaired_tid_q == t) assert (folds == '0);
      end

      // Checkpoint and folds read for the s1 thread
      always_comb begin
        if (rst_n && tid_s1 == t) begin
          assert (head_s1 == head);
          assert (path_s1 == path);
          if (!refolding) assert (fold_s1 == folds);
        end
      end
    end
  endgenerate

  // Blocks in s2 and s3
  // These make the proof close in a couple of steps. A live block holds the
  // folds and outgoing bits of its pre-block head, and that still matches
  // the thread's buffer, because the thread has pushed at most four bits
  // since, all at or above that head. A thread in its refold cycle has no
  // live block in s2 or s3.
  wire [9:0] ahead_s2 = head_of[pipe_s2.tid] - pipe_s2.head;
  wire [9:0] ahead_s3 = head_of[pipe_s3.tid] - pipe_s3.head;

  always_comb begin
    if (rst_n && pipe_s2.valid) begin
      assert (ahead_s2 <= 10'd2);
      assert (u_ghr.fold_s2 == fresh_folds(history_of[pipe_s2.tid], pipe_s2.head));
      assert (u_ghr.outgoing_s2 == outgoing_bits(history_of[pipe_s2.tid], pipe_s2.head));
      if (repaired_q) assert (pipe_s2.tid != repaired_tid_q);
    end
    if (rst_n && pipe_s3.valid) begin
      assert (ahead_s3 <= 10'd4);
      assert (u_ghr.fold_s3 == fresh_folds(history_of[pipe_s3.tid], pipe_s3.head));
      assert (u_ghr.outgoing_s3 == outgoing_bits(history_of[pipe_s3.tid], pipe_s3.head));
      if (repaired_q) assert (pipe_s3.tid != repaired_tid_q);
    end
  end

  // Cases the proof must reach
  logic       refolded_q;
  logic [1:0] refolded_tid_q;

  always_ff @(posedge clk) begin
    refolded_q     <= rst_n && repaired_q && !restarted_q;
    refolded_tid_q <= repaired_tid_q;
  end

  wire repaired_twice = repaired_q && repair_valid && repair_tid == repaired_tid_q;

  always_comb begin
    if (rst_n) begin
      cover (repair_valid && valid_s1 && repair_tid == tid_s1 && push_count_s1 != 2'd0 &&
             repair_pushes == 2'd3);
      cover (override_hit && repair_valid && ovr_push_count == 2'd2);
      cover (override_hit && valid_s1 && tid_s1 == pipe_s3.tid && push_count_s1 == 2'd2);
      cover (ovr_valid_s3 && !override_hit);
      cover (override_hit && repair_valid && push_live);
      cover (repaired_twice && repair_pushes != 2'd0);
      cover (refolded_q && push_live && tid_s1 == refolded_tid_q && push_count_s1 == 2'd2);
    end
  end

endmodule
