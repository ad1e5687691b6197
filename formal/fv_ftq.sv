// FTQ ownership, ring order and training, with the s1 to s3 pipeline under the credit rule
module fv_ftq (
    input logic clk,

    // s0 grant, filtered by the credit rule below
    input logic       grant_valid,
    input logic [1:0] grant_tid,
    input logic [1:0] alloc_slot_valid,
    input logic [7:0] alloc_slot_offset,

    input logic       ft_ready,
    input logic [3:0] ft_hold,

    input logic       rs_valid,
    input logic [1:0] rs_tid,
    input logic [5:0] rs_handle,
    input logic [3:0] rs_offset,
    input logic       rs_taken,
    input logic       fl_valid,
    input logic [1:0] fl_tid,
    input logic [1:0] fl_kind,
    input logic [5:0] fl_handle,
    input logic [3:0] fl_offset,
    input logic       rt_valid,
    input logic [1:0] rt_tid,
    input logic [5:0] rt_handle
);

  `include "hc_params.vh"

  logic rst_n = 1'b0;
  logic port_enable = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
    port_enable <= rst_n;
  end

  // Blocks in flight
  logic        valid_s1;
  logic        valid_s2;
  logic        valid_s3;
  logic [ 1:0] tid_s1;
  logic [ 1:0] tid_s2;
  logic [ 1:0] tid_s3;

  logic        repair_valid;
  logic [ 1:0] repair_tid;
  logic [27:0] thread_entries;
  logic [ 5:0] alloc_handle_s3;

  wire         kill_s1 = repair_valid && repair_tid == tid_s1;
  wire         kill_s2 = repair_valid && repair_tid == tid_s2;
  wire         kill_s3 = repair_valid && repair_tid == tid_s3;
  wire         alloc_valid_s3 = valid_s3 && !kill_s3;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
    end else begin
      valid_s1 <= grant_valid;
      valid_s2 <= valid_s1 && !kill_s1;
      valid_s3 <= valid_s2 && !kill_s2;
    end
    tid_s1 <= grant_tid;
    tid_s2 <= tid_s1;
    tid_s3 <= tid_s2;
  end

  // Credit rule
  logic [7:0] usage   [4];
  logic [7:0] reserved[4];
  logic [9:0] usage_total;
  logic [9:0] grant_total;

  always_comb begin
    usage_total = '0;
    for (int t = 0; t < 4; t++) begin
      usage[t] = 8'(thread_entries[7*t+:7]) + 8'(valid_s1 && tid_s1 == t) +
                 8'(valid_s2 && tid_s2 == t) + 8'(valid_s3 && tid_s3 == t);
      reserved[t] = usage[t] < 8'd8 ? 8'd8 : usage[t];
      usage_total = usage_total + 10'(usage[t]);
    end
    grant_total = 10'(usage[grant_tid] + 8'd1 < 8'd8 ? 8'd8 : usage[grant_tid] + 8'd1);
    for (int u = 0; u < 4; u++) begin
      if (u != grant_tid) grant_total = grant_total + 10'(reserved[u]);
    end
  end

  // Legal grants
  // No grant before the ports open, which the sweep ensures in the block, none for a
  // thread whose flush is being processed, none beyond the credit rule.
  always_comb begin
    if (grant_valid) begin
      assume (port_enable);
      assume (!(repair_valid && repair_tid == grant_tid));
      assume (usage[grant_tid] < 8'd32 && grant_total <= 10'd64);
    end
  end

  wire [143:0] alloc_ckpt = 144'({alloc_slot_offset, alloc_slot_valid}) << HC_CK_SVALID_LSB;

  hc_ftq u_ftq (
      .clk                (clk),
      .rst_n              (rst_n),
      .port_enable        (port_enable),
      .alloc_valid_s3     (alloc_valid_s3),
      .alloc_tid_s3       (tid_s3),
      .alloc_payload_s3   ('0),
      .alloc_ckpt_s3      (alloc_ckpt),
      .alloc_snap_s3      ('0),
      .alloc_handle_s3    (alloc_handle_s3),
      .thread_entries     (thread_entries),
      .ft_valid           (),
      .ft_ready           (ft_ready),
      .ft_hold            (ft_hold),
      .ft_tid             (),
      .ft_handle          (),
      .ft_start_pc        (),
      .ft_end_offset      (),
      .ft_taken           (),
      .ft_next_pc         (),
      .ft_slot_valid      (),
      .ft_slot_offset     (),
      .ft_slot_type       (),
      .ft_slot_taken      (),
      .rs_valid           (rs_valid),
      .rs_tid             (rs_tid),
      .rs_handle          (rs_handle),
      .rs_offset          (rs_offset),
      .rs_taken           (rs_taken),
      .fl_valid           (fl_valid),
      .fl_tid             (fl_tid),
      .fl_kind            (fl_kind),
      .fl_handle          (fl_handle),
      .fl_offset          (fl_offset),
      .fl_type            (3'd0),
      .fl_rvc             (1'b0),
      .fl_taken           (1'b0),
      .fl_pc              (48'd0),
      .rt_valid           (rt_valid),
      .rt_tid             (rt_tid),
      .rt_handle          (rt_handle),
      .rt_count           (5'd0),
      .repair_valid       (repair_valid),
      .repair_tid         (repair_tid),
      .repair_kind        (),
      .repair_offset      (),
      .repair_type        (),
      .repair_rvc         (),
      .repair_taken       (),
      .repair_pc          (),
      .repair_ckpt        (),
      .train_valid_u2     (),
      .train_tid_u2       (),
      .train_handle_u2    (),
      .train_count_u2     (),
      .train_snap_u2      (),
      .train_resolved_u2  (),
      .train_taken_u2     (),
      .train_cut_valid_u2 (),
      .train_cut_offset_u2(),
      .train_cut_incl_u2  (),
      .train_rec_valid_u2 (),
      .train_rec_u2       (),
      .err_handle_set     (),
      .err_order_set      (),
      .err_count          ()
  );

  // FTQ state
  wire [63:0] free = u_ftq.free_q;
  wire [127:0] entry_tid = u_ftq.entry_tid;
  wire [319:0] entry_pos = u_ftq.entry_pos;
  wire [63:0] entry_fetched = u_ftq.entry_fetched;
  wire [23:0] thread_head = u_ftq.thread_head;
  wire [23:0] thread_tail = u_ftq.thread_tail;
  wire [5:0] fetch_ptr[4];
  wire [5:0] ring[4][32];

  genvar t;
  genvar k;
  genvar e;
  generate
    for (t = 0; t < 4; t = t + 1) begin : g_copy
      assign fetch_ptr[t] = u_ftq.g_thread[t].fetch_q;
      for (k = 0; k < 32; k = k + 1) begin : g_position
        assign ring[t][k] = u_ftq.g_thread[t].ring_q[k];
      end
    end
  endgenerate

  // Credit
  // The rule keeps the summed usage at or below 64, so the block in s3 always finds a
  // free entry.
  always_comb begin
    if (rst_n) begin
      assert (usage_total <= 10'd64);
      for (int t = 0; t < 4; t++) assert (usage[t] <= 8'd32);
      if (alloc_valid_s3) assert (free != '0);
      if (alloc_valid_s3) assert (free[alloc_handle_s3]);
    end
  end

  // Rings against the free bitmap
  generate
    for (t = 0; t < 4; t = t + 1) begin : g_thread
      wire [5:0] head = thread_head[6*t+:6];
      wire [5:0] tail = thread_tail[6*t+:6];
      wire [6:0] count = thread_entries[7*t+:7];
      wire [5:0] fetched = fetch_ptr[t] - head;

      always_comb begin
        if (rst_n) begin
          assert (count <= 7'd32);
          assert (6'(tail - head) == count[5:0]);
          assert (fetched <= count[5:0]);
        end
      end

      for (k = 0; k < 32; k = k + 1) begin : g_position
        wire [4:0] position = 5'(head + k);
        wire [5:0] handle = ring[t][position];

        always_comb begin
          if (rst_n && k < count) begin
            assert (!free[handle]);
            assert (entry_tid[2*handle+:2] == t);
            assert (entry_pos[5*handle+:5] == position);
            assert (entry_fetched[handle] == (6'(k) < fetched));
          end
        end
      end
    end

    for (e = 0; e < 64; e = e + 1) begin : g_entry
      wire [1:0] owner = entry_tid[2*e+:2];
      wire [4:0] position = entry_pos[5*e+:5];
      wire [5:0] owner_head = thread_head[6*owner+:6];
      wire [4:0] age = position - owner_head[4:0];

      always_comb begin
        if (rst_n && !free[e]) begin
          assert (7'(age) < thread_entries[7*owner+:7]);
          assert (ring[owner][position] == 6'(e));
        end
      end
    end
  endgenerate

  // Presented block
  wire       presented = u_ftq.u_fetch.pres_valid_f1;
  wire [1:0] presented_tid = u_ftq.u_fetch.pres_tid_f1;
  wire [5:0] presented_handle = u_ftq.u_fetch.pres_handle_f1;
  wire [5:0] presented_fetch = fetch_ptr[presented_tid];
  wire [5:0] presented_tail = thread_tail[6*presented_tid+:6];

  always_comb begin
    if (rst_n && presented) begin
      assert (presented_fetch != presented_tail);
      assert (presented_handle == ring[presented_tid][presented_fetch[4:0]]);
    end
  end

  // Allocation appends to the thread's ring
  always_comb begin
    if (rst_n && alloc_valid_s3) assert (u_ftq.alloc_pos_s3 == thread_tail[6*tid_s3+:5]);
  end

  // Training
  // A retire that goes to training takes its thread's oldest block, after the
  // same cycle's flush, and a block trains once per allocation.
  wire        retire_ok = u_ftq.rt_ok_u1;
  wire [ 1:0] retire_tid = u_ftq.rt_tid_u1;
  wire [ 5:0] retire_handle = u_ftq.rt_handle_u1;
  wire [ 5:0] retire_head = thread_head[6*retire_tid+:6];
  wire [63:0] discard = u_ftq.entry_discard_u1;

  always_comb begin
    if (rst_n && retire_ok) begin
      assert (thread_entries[7*retire_tid+:7] != 7'd0);
      assert (retire_handle == ring[retire_tid][retire_head[4:0]]);
      assert (!discard[retire_handle]);
    end
  end

  wire         train_valid = u_ftq.train_valid_u2;
  wire  [ 5:0] train_handle = u_ftq.train_handle_u2;
  logic [63:0] trained;

  always_ff @(posedge clk) begin
    if (!rst_n) trained <= '0;
    else begin
      for (int h = 0; h < 64; h++) begin
        if (alloc_valid_s3 && alloc_handle_s3 == h) trained[h] <= 1'b0;
        else if (train_valid && train_handle == h) trained[h] <= 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int h = 0; h < 64; h++) begin
        if (trained[h]) assert (free[h]);
      end
      if (train_valid) assert (free[train_handle] && !trained[train_handle]);
    end
  end

  // Retire and flush of one thread next to an allocation
  always_comb begin
    if (rst_n) cover (retire_ok && repair_valid && repair_tid == retire_tid && alloc_valid_s3);
  end

endmodule
