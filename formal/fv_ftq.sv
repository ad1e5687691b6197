// FTQ ownership, order and training at a small size, with the s1 to s3 pipeline under the credit rule
module fv_ftq #(
    parameter int ENTRIES    = 8,
    parameter int IDX_W      = 3,
    parameter int THREADS    = 2,
    parameter int TID_W      = 1,
    parameter int THREAD_MAX = 4,
    parameter int CNT_W      = 4,
    parameter int RESERVED   = 2
) (
    input logic clk,

    // s0 grant, filtered by the credit rule below
    input logic             grant_valid,
    input logic [TID_W-1:0] grant_tid,
    input logic [      1:0] alloc_slot_valid,
    input logic [      7:0] alloc_slot_offset,

    input logic               ft_ready,
    input logic [THREADS-1:0] ft_hold,

    input logic             rs_valid,
    input logic [TID_W-1:0] rs_tid,
    input logic [IDX_W-1:0] rs_handle,
    input logic [      3:0] rs_offset,
    input logic             rs_taken,
    input logic             fl_valid,
    input logic [TID_W-1:0] fl_tid,
    input logic [      1:0] fl_kind,
    input logic [IDX_W-1:0] fl_handle,
    input logic [      3:0] fl_offset,
    input logic             rt_valid,
    input logic [TID_W-1:0] rt_tid,
    input logic [IDX_W-1:0] rt_handle
);

  `include "hc_params.vh"

  localparam int POS_W = $clog2(THREAD_MAX);
  localparam int PTR_W = POS_W + 1;
  localparam int SUM_W = $clog2(ENTRIES * 4);

  logic rst_n = 1'b0;
  logic port_enable = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
    port_enable <= rst_n;
  end

  // Blocks in flight
  logic                     valid_s1;
  logic                     valid_s2;
  logic                     valid_s3;
  logic [        TID_W-1:0] tid_s1;
  logic [        TID_W-1:0] tid_s2;
  logic [        TID_W-1:0] tid_s3;

  logic                     repair_valid;
  logic [        TID_W-1:0] repair_tid;
  logic [THREADS*CNT_W-1:0] thread_entries;
  logic [        IDX_W-1:0] alloc_handle_s3;

  wire                      kill_s1 = repair_valid && repair_tid == tid_s1;
  wire                      kill_s2 = repair_valid && repair_tid == tid_s2;
  wire                      kill_s3 = repair_valid && repair_tid == tid_s3;
  wire                      alloc_valid_s3 = valid_s3 && !kill_s3;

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
  logic [SUM_W-1:0] usage       [THREADS];
  logic [SUM_W-1:0] reserved    [THREADS];
  logic [SUM_W-1:0] usage_total;
  logic [SUM_W-1:0] grant_total;

  always_comb begin
    usage_total = '0;
    for (int t = 0; t < THREADS; t++) begin
      usage[t] = SUM_W'(thread_entries[CNT_W*t+:CNT_W]) + SUM_W'(valid_s1 && tid_s1 == t) +
                 SUM_W'(valid_s2 && tid_s2 == t) + SUM_W'(valid_s3 && tid_s3 == t);
      reserved[t] = usage[t] < RESERVED ? SUM_W'(RESERVED) : usage[t];
      usage_total = usage_total + usage[t];
    end
    grant_total = usage[grant_tid] + 1'b1 < RESERVED ? SUM_W'(RESERVED) : usage[grant_tid] + 1'b1;
    for (int u = 0; u < THREADS; u++) begin
      if (u != grant_tid) grant_total = grant_total + reserved[u];
    end
  end

  // Legal grants
  // No grant before the ports open, none for a thread whose flush is being
  // processed, none beyond the credit rule.
  always_comb begin
    if (grant_valid) begin
      assume (port_enable);
      assume (!(repair_valid && repair_tid == grant_tid));
      assume (usage[grant_tid] < THREAD_MAX && grant_total <= ENTRIES);
    end
  end

  wire [143:0] alloc_ckpt = 144'({alloc_slot_offset, alloc_slot_valid}) << HC_CK_SVALID_LSB;

  hc_ftq #(
      .ENTRIES   (ENTRIES),
      .IDX_W     (IDX_W),
      .THREADS   (THREADS),
      .TID_W     (TID_W),
      .THREAD_MAX(THREAD_MAX),
      .CNT_W     (CNT_W)
  ) u_ftq (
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
      .retire_valid_u1    (),
      .retire_tid_u1      (),
      .retire_handle_u1   (),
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
  wire [      ENTRIES-1:0] free = u_ftq.free_q;
  wire [ENTRIES*TID_W-1:0] entry_tid = u_ftq.entry_tid;
  wire [ENTRIES*POS_W-1:0] entry_pos = u_ftq.entry_pos;
  wire [      ENTRIES-1:0] entry_fetched = u_ftq.entry_fetched;
  wire [THREADS*PTR_W-1:0] thread_head = u_ftq.thread_head;
  wire [THREADS*PTR_W-1:0] thread_tail = u_ftq.thread_tail;
  wire [        PTR_W-1:0] fetch_ptr                           [THREADS];
  wire [        IDX_W-1:0] ring                                [THREADS] [THREAD_MAX];

  genvar t;
  genvar k;
  genvar e;
  generate
    for (t = 0; t < THREADS; t = t + 1) begin : g_copy
      assign fetch_ptr[t] = u_ftq.g_thread[t].fetch_q;
      for (k = 0; k < THREAD_MAX; k = k + 1) begin : g_position
        assign ring[t][k] = u_ftq.g_thread[t].ring_q[k];
      end
    end
  endgenerate

  // Events of this cycle
  wire                flush_ok = u_ftq.fl_ok_u1;
  wire                flush_restart = u_ftq.fl_restart_u1;
  wire  [  TID_W-1:0] flush_tid = u_ftq.fl_tid_u1;
  wire  [  IDX_W-1:0] flush_handle = u_ftq.fl_handle_u1;
  wire  [ENTRIES-1:0] discard = u_ftq.entry_discard_u1;
  wire                retire_ok = u_ftq.rt_ok_u1;
  wire  [  TID_W-1:0] retire_tid = u_ftq.rt_tid_u1;
  wire  [  IDX_W-1:0] retire_handle = u_ftq.rt_handle_u1;
  wire                train_valid = u_ftq.train_valid_u2;
  wire  [  IDX_W-1:0] train_handle = u_ftq.train_handle_u2;

  // Reference queue
  // live: allocated and neither retired nor discarded. older[a][b]: a was
  // allocated before b by the same thread and both are live. wrong: discarded
  // by a flush since its last allocation.
  logic [ENTRIES-1:0] live;
  logic [ENTRIES-1:0] older                                [ENTRIES];
  logic [ENTRIES-1:0] wrong;
  logic [ENTRIES-1:0] trained;
  logic [  TID_W-1:0] owner                                [ENTRIES];
  logic               expect_train;
  logic [  IDX_W-1:0] expect_handle;
  logic [THREADS-1:0] wrapped;
  logic [ENTRIES-1:0] wrong_path;
  logic [ENTRIES-1:0] live_next;

  always_comb begin
    for (int b = 0; b < ENTRIES; b++) begin
      wrong_path[b] = flush_ok && live[b] && owner[b] == flush_tid &&
                      (flush_restart || older[flush_handle][b]);
    end
    live_next = live & ~wrong_path;
    if (retire_ok) live_next[retire_handle] = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live <= '0;
      wrong <= '0;
      trained <= '0;
      expect_train <= 1'b0;
      wrapped <= '0;
      for (int a = 0; a < ENTRIES; a++) older[a] <= '0;
    end else begin
      for (int a = 0; a < ENTRIES; a++) older[a] <= older[a] & live_next & {ENTRIES{live_next[a]}};
      live  <= live_next;
      wrong <= wrong | wrong_path;
      if (train_valid) trained[train_handle] <= 1'b1;
      if (alloc_valid_s3) begin
        live[alloc_handle_s3] <= 1'b1;
        wrong[alloc_handle_s3] <= 1'b0;
        trained[alloc_handle_s3] <= 1'b0;
        owner[alloc_handle_s3] <= tid_s3;
        older[alloc_handle_s3] <= '0;
        for (int a = 0; a < ENTRIES; a++) begin
          if (live_next[a] && owner[a] == tid_s3) older[a][alloc_handle_s3] <= 1'b1;
        end
        if (u_ftq.alloc_pos_s3 == POS_W'(THREAD_MAX - 1)) wrapped[tid_s3] <= 1'b1;
      end
      expect_train  <= retire_ok;
      expect_handle <= retire_handle;
    end
  end

  // Credit
  always_comb begin
    if (rst_n) begin
      assert (usage_total <= ENTRIES);
      for (int t = 0; t < THREADS; t++) assert (usage[t] <= THREAD_MAX);
      if (alloc_valid_s3) assert (free[alloc_handle_s3]);
    end
  end

  // Nothing lost or duplicated
  always_comb begin
    if (rst_n) begin
      assert (live == ~free);
      for (int b = 0; b < ENTRIES; b++) begin
        if (live[b]) assert (entry_tid[TID_W*b+:TID_W] == owner[b]);
        if (wrong[b] || trained[b]) assert (!live[b]);
      end
    end
  end

  // Wrong path
  // A flush discards exactly the live blocks of its thread that are younger
  // than the flushed one, and all of them on a restart.
  always_comb begin
    if (rst_n) assert (discard == wrong_path);
  end

  // Retire order and training
  always_comb begin
    if (rst_n && retire_ok) begin
      assert (live[retire_handle] && owner[retire_handle] == retire_tid);
      assert (!wrong_path[retire_handle]);
      for (int a = 0; a < ENTRIES; a++) assert (!older[a][retire_handle]);
    end
    if (rst_n) begin
      assert (train_valid == expect_train);
      if (expect_train) assert (train_handle == expect_handle);
      if (train_valid) assert (!trained[train_handle] && !wrong[train_handle]);
      if (expect_train)
        assert (!live[expect_handle] && !trained[expect_handle] && !wrong[expect_handle]);
    end
  end

  // Rings against the reference queue
  generate
    for (t = 0; t < THREADS; t = t + 1) begin : g_thread
      wire [PTR_W-1:0] head = thread_head[PTR_W*t+:PTR_W];
      wire [PTR_W-1:0] tail = thread_tail[PTR_W*t+:PTR_W];
      wire [CNT_W-1:0] count = thread_entries[CNT_W*t+:CNT_W];
      wire [PTR_W-1:0] fetched = fetch_ptr[t] - head;

      always_comb begin
        if (rst_n) begin
          assert (count <= THREAD_MAX);
          assert (PTR_W'(tail - head) == PTR_W'(count));
          assert (fetched <= PTR_W'(count));
        end
      end

      for (k = 0; k < THREAD_MAX; k = k + 1) begin : g_position
        wire [POS_W-1:0] position = POS_W'(head + k);
        wire [IDX_W-1:0] handle = ring[t][position];

        always_comb begin
          if (rst_n && k < count) begin
            assert (live[handle] && owner[handle] == t);
            assert (entry_pos[POS_W*handle+:POS_W] == position);
            assert (entry_fetched[handle] == (PTR_W'(k) < fetched));
          end
        end
      end
    end

    for (e = 0; e < ENTRIES; e = e + 1) begin : g_entry
      wire [TID_W-1:0] entry_owner = owner[e];
      wire [POS_W-1:0] position = entry_pos[POS_W*e+:POS_W];
      wire [PTR_W-1:0] owner_head = thread_head[PTR_W*entry_owner+:PTR_W];
      wire [POS_W-1:0] age = position - owner_head[POS_W-1:0];

      always_comb begin
        if (rst_n && live[e]) begin
          assert (CNT_W'(age) < thread_entries[CNT_W*entry_owner+:CNT_W]);
          assert (ring[entry_owner][position] == IDX_W'(e));
        end
      end

      // Program order is ring order
      for (k = 0; k < ENTRIES; k = k + 1) begin : g_other
        wire [TID_W-1:0] other_owner = owner[k];
        wire [POS_W-1:0] other_age = entry_pos[POS_W*k+:POS_W] - owner_head[POS_W-1:0];

        always_comb begin
          if (rst_n) begin
            assert (older[e][k] == (live[e] && live[k] && other_owner == entry_owner && age < other_age));
          end
        end
      end
    end
  endgenerate

  // Presented block
  wire             presented = u_ftq.u_fetch.pres_valid_f1;
  wire [TID_W-1:0] presented_tid = u_ftq.u_fetch.pres_tid_f1;
  wire [IDX_W-1:0] presented_handle = u_ftq.u_fetch.pres_handle_f1;
  wire [PTR_W-1:0] presented_fetch = fetch_ptr[presented_tid];
  wire [PTR_W-1:0] presented_tail = thread_tail[PTR_W*presented_tid+:PTR_W];

  always_comb begin
    if (rst_n && presented) begin
      assert (presented_fetch != presented_tail);
      assert (presented_handle == ring[presented_tid][presented_fetch[POS_W-1:0]]);
    end
    if (rst_n && alloc_valid_s3) assert (u_ftq.alloc_pos_s3 == thread_tail[PTR_W*tid_s3+:POS_W]);
  end

  // Reach
  always_comb begin
    if (rst_n) begin
      cover (free == '0);
      cover (&wrapped && retire_ok);
      cover (&wrapped && free == '0);
      cover (retire_ok && repair_valid && repair_tid == retire_tid && alloc_valid_s3);
    end
  end

endmodule
