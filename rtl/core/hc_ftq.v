// Fetch-target queue
// A block from s3 takes the lowest free entry and joins its thread's ring, which
// keeps tail, fetch and head positions in program order. The fetch side drains
// the rings round robin through the payload RAM. Resolve, flush and retire are
// applied in the cycle after the port, in that order, and a flush finds the
// younger entries by comparing every entry's ring position with the flushed one.

`include "hc_widths.vh"

module hc_ftq #(
    parameter integer ENTRIES    = 64,
    parameter integer IDX_W      = 6,
    parameter integer THREADS    = 4,
    parameter integer TID_W      = 2,
    parameter integer THREAD_MAX = 32,
    parameter integer CNT_W      = 7
) (
    input wire clk,
    input wire rst_n,       // synchronized internal reset
    input wire port_enable, // bpu_ready: port inputs are ignored while low

    // s3 allocation; handle is the lowest free entry, valid in the same cycle
    input  wire                     alloc_valid_s3,
    input  wire [        TID_W-1:0] alloc_tid_s3,
    input  wire [`HC_PAYLOAD_W-1:0] alloc_payload_s3,
    input  wire [   `HC_CKPT_W-1:0] alloc_ckpt_s3,
    input  wire [   `HC_SNAP_W-1:0] alloc_snap_s3,
    output wire [        IDX_W-1:0] alloc_handle_s3,

    // entries held per thread, registered, for the arbiter's credit
    output wire [THREADS*CNT_W-1:0] thread_entries,

    // fetch-target port
    output wire               ft_valid,
    input  wire               ft_ready,
    input  wire [THREADS-1:0] ft_hold,
    output wire [  TID_W-1:0] ft_tid,
    output wire [  IDX_W-1:0] ft_handle,
    output wire [       47:0] ft_start_pc,
    output wire [        3:0] ft_end_offset,
    output wire               ft_taken,
    output wire [       47:0] ft_next_pc,
    output wire [        1:0] ft_slot_valid,
    output wire [        7:0] ft_slot_offset,
    output wire [        5:0] ft_slot_type,
    output wire [        1:0] ft_slot_taken,

    // resolve, flush and retire ports, raw
    input wire             rs_valid,
    input wire [TID_W-1:0] rs_tid,
    input wire [IDX_W-1:0] rs_handle,
    input wire [      3:0] rs_offset,
    input wire             rs_taken,
    input wire             fl_valid,
    input wire [TID_W-1:0] fl_tid,
    input wire [      1:0] fl_kind,
    input wire [IDX_W-1:0] fl_handle,
    input wire [      3:0] fl_offset,
    input wire [      2:0] fl_type,
    input wire             fl_rvc,
    input wire             fl_taken,
    input wire [     47:0] fl_pc,
    input wire             rt_valid,
    input wire [TID_W-1:0] rt_tid,
    input wire [IDX_W-1:0] rt_handle,
    input wire [      4:0] rt_count,

    // repair, in the flush processing cycle (port cycle + 1), only for a flush without error
    output wire                  repair_valid,
    output wire [     TID_W-1:0] repair_tid,
    output wire [           1:0] repair_kind,
    output wire [           3:0] repair_offset,
    output wire [           2:0] repair_type,
    output wire                  repair_rvc,
    output wire                  repair_taken,
    output wire [          47:0] repair_pc,
    output wire [`HC_CKPT_W-1:0] repair_ckpt,

    // retire being processed, in u1 (retire port cycle + 1), only without error
    output wire             retire_valid_u1,
    output wire [TID_W-1:0] retire_tid_u1,
    output wire [IDX_W-1:0] retire_handle_u1,

    // training, in u2 (retire port cycle + 2)
    output wire                  train_valid_u2,
    output wire [     TID_W-1:0] train_tid_u2,
    output wire [     IDX_W-1:0] train_handle_u2,
    output wire [           4:0] train_count_u2,
    output wire [`HC_SNAP_W-1:0] train_snap_u2,
    output wire [           1:0] train_resolved_u2,
    output wire [           1:0] train_taken_u2,
    output wire                  train_cut_valid_u2,
    output wire [           3:0] train_cut_offset_u2,
    output wire                  train_cut_incl_u2,
    output wire                  train_rec_valid_u2,
    output wire [ `HC_REC_W-1:0] train_rec_u2,

    // protocol errors, in the processing cycle
    output wire       err_handle_set,
    output wire       err_order_set,
    output wire [1:0] err_count
);

  // Shared include, most of which this unit does not use
  /* verilator lint_off UNUSEDPARAM */
  `include "hc_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Ring positions, THREAD_MAX is a power of two
  localparam integer POS_W = $clog2(THREAD_MAX);
  localparam integer PTR_W = POS_W + 1;
  localparam integer SLOT_OFF_W = HC_SLOTS * HC_OFFSET_W;

  genvar e;
  genvar t;

  // Port transactions, applied in u1
  reg                       rs_valid_u1;
  reg [          TID_W-1:0] rs_tid_u1;
  reg [          IDX_W-1:0] rs_handle_u1;
  reg [    HC_OFFSET_W-1:0] rs_offset_u1;
  reg                       rs_taken_u1;
  reg                       fl_valid_u1;
  reg [          TID_W-1:0] fl_tid_u1;
  reg [HC_FLUSH_KIND_W-1:0] fl_kind_u1;
  reg [          IDX_W-1:0] fl_handle_u1;
  reg [    HC_OFFSET_W-1:0] fl_offset_u1;
  reg [      HC_TYPE_W-1:0] fl_type_u1;
  reg                       fl_rvc_u1;
  reg                       fl_taken_u1;
  reg [     HC_VADDR_W-1:0] fl_pc_u1;
  reg                       rt_valid_u1;
  reg [          TID_W-1:0] rt_tid_u1;
  reg [          IDX_W-1:0] rt_handle_u1;
  reg [HC_RETIRE_CNT_W-1:0] rt_count_u1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_valid_u1  <= 1'b0;
      rs_tid_u1    <= {TID_W{1'b0}};
      rs_handle_u1 <= {IDX_W{1'b0}};
      fl_valid_u1  <= 1'b0;
      fl_tid_u1    <= {TID_W{1'b0}};
      fl_kind_u1   <= {HC_FLUSH_KIND_W{1'b0}};
      fl_handle_u1 <= {IDX_W{1'b0}};
      rt_valid_u1  <= 1'b0;
      rt_tid_u1    <= {TID_W{1'b0}};
      rt_handle_u1 <= {IDX_W{1'b0}};
    end else begin
      rs_valid_u1  <= rs_valid & port_enable;
      rs_tid_u1    <= rs_tid;
      rs_handle_u1 <= rs_handle;
      fl_valid_u1  <= fl_valid & port_enable;
      fl_tid_u1    <= fl_tid;
      fl_kind_u1   <= fl_kind;
      fl_handle_u1 <= fl_handle;
      rt_valid_u1  <= rt_valid & port_enable;
      rt_tid_u1    <= rt_tid;
      rt_handle_u1 <= rt_handle;
    end
  end

  always @(posedge clk) begin
    rs_offset_u1 <= rs_offset;
    rs_taken_u1  <= rs_taken;
    fl_offset_u1 <= fl_offset;
    fl_type_u1   <= fl_type;
    fl_rvc_u1    <= fl_rvc;
    fl_taken_u1  <= fl_taken;
    fl_pc_u1     <= fl_pc;
    rt_count_u1  <= rt_count;
  end

  // Entry and thread state, packed for indexing
  reg  [            ENTRIES-1:0] free_q;
  wire [            ENTRIES-1:0] entry_valid = ~free_q;
  wire [      ENTRIES*TID_W-1:0] entry_tid;
  wire [            ENTRIES-1:0] entry_fetched;
  wire [      ENTRIES*POS_W-1:0] entry_pos;
  wire [            ENTRIES-1:0] entry_discard_u1;
  wire [      THREADS*PTR_W-1:0] thread_head;
  wire [      THREADS*PTR_W-1:0] thread_tail;

  // Values after this cycle's resolve and flush, for training
  wire [   ENTRIES*HC_SLOTS-1:0] entry_resolved_next;
  wire [   ENTRIES*HC_SLOTS-1:0] entry_taken_next;
  wire [            ENTRIES-1:0] entry_cut_valid_next;
  wire [ENTRIES*HC_OFFSET_W-1:0] entry_cut_offset_next;
  wire [            ENTRIES-1:0] entry_cut_incl_next;
  wire [            ENTRIES-1:0] entry_rec_valid_next;

  // Allocation
  wire                           free_any;
  wire [              IDX_W-1:0] free_index;

  hc_ftq_first_free #(
      .ENTRIES(ENTRIES),
      .IDX_W  (IDX_W)
  ) u_first_free (
      .free (free_q),
      .any  (free_any),
      .index(free_index)
  );

  wire               alloc_fire_s3 = alloc_valid_s3 & free_any;
  wire [  POS_W-1:0] alloc_pos_s3 = thread_tail[alloc_tid_s3*PTR_W+:POS_W];
  wire [ENTRIES-1:0] alloc_onehot_s3 = {{(ENTRIES - 1) {1'b0}}, alloc_fire_s3} << free_index;

  assign alloc_handle_s3 = free_index;

  // Liveness of each transaction
  wire rs_live_u1 = entry_valid[rs_handle_u1] & entry_fetched[rs_handle_u1] &
                    (entry_tid[rs_handle_u1*TID_W+:TID_W] == rs_tid_u1);
  wire fl_live_u1 = entry_valid[fl_handle_u1] & entry_fetched[fl_handle_u1] &
                    (entry_tid[fl_handle_u1*TID_W+:TID_W] == fl_tid_u1);
  wire rt_held_u1 = entry_valid[rt_handle_u1] & entry_fetched[rt_handle_u1] &
                    (entry_tid[rt_handle_u1*TID_W+:TID_W] == rt_tid_u1);

  wire fl_restart_u1 = fl_kind_u1 == HC_FLUSH_RESTART;
  wire fl_incl_u1 = fl_kind_u1 != HC_FLUSH_REPLAY;

  wire rs_ok_u1 = rs_valid_u1 & rs_live_u1;
  wire fl_ok_u1 = fl_valid_u1 & (fl_restart_u1 | fl_live_u1);
  wire fl_cut_u1 = fl_ok_u1 & ~fl_restart_u1;

  // Age of the flushed block in its thread's ring
  wire [PTR_W-1:0] fl_head_u1 = thread_head[fl_tid_u1*PTR_W+:PTR_W];
  wire [POS_W-1:0] fl_age_u1 = entry_pos[fl_handle_u1*POS_W+:POS_W] - fl_head_u1[POS_W-1:0];
  wire [PTR_W-1:0] fl_next_ptr_u1 = fl_head_u1 + {1'b0, fl_age_u1} + 1'b1;
  wire [PTR_W-1:0] fl_ptr_u1 = fl_restart_u1 ? fl_head_u1 : fl_next_ptr_u1;

  // Retire after the flush
  // We repeat the discard compare for the retired entry here, which keeps the
  // 64-entry discard vector out of the retire path.
  wire [POS_W-1:0] rt_head_u1 = thread_head[rt_tid_u1*PTR_W+:POS_W];
  wire [POS_W-1:0] rt_age_u1 = entry_pos[rt_handle_u1*POS_W+:POS_W] - rt_head_u1;
  wire rt_discard_u1 = fl_ok_u1 & (fl_tid_u1 == rt_tid_u1) & (fl_restart_u1 | (rt_age_u1 > fl_age_u1));
  wire rt_live_u1 = rt_held_u1 & ~rt_discard_u1;
  wire rt_oldest_u1 = rt_age_u1 == {POS_W{1'b0}};
  wire rt_ok_u1 = rt_valid_u1 & rt_live_u1 & rt_oldest_u1;

  // The handle is decoded first and the retire masks the result. A shift of
  // the retire bit by an unknown idle handle would be unknown in four-state
  // simulation even with the retire low.
  wire [ENTRIES-1:0] rt_onehot_u1 = {ENTRIES{rt_ok_u1}} & ({{(ENTRIES - 1) {1'b0}}, 1'b1} << rt_handle_u1);

  // Protocol errors
  wire rs_err_u1 = rs_valid_u1 & ~rs_live_u1;
  wire fl_err_u1 = fl_valid_u1 & ~fl_ok_u1;
  wire rt_err_handle_u1 = rt_valid_u1 & ~rt_live_u1;
  wire rt_err_order_u1 = rt_valid_u1 & rt_live_u1 & ~rt_oldest_u1;

  assign err_handle_set = rs_err_u1 | fl_err_u1 | rt_err_handle_u1;
  assign err_order_set = rt_err_order_u1;
  assign err_count = {1'b0, rs_err_u1} + {1'b0, fl_err_u1} + {1'b0, rt_err_handle_u1 | rt_err_order_u1};

  // Fetch side
  wire                     fetch_read_f0;
  wire [        IDX_W-1:0] fetch_handle_f0;
  wire [ HC_PAYLOAD_W-1:0] payload_f1;
  wire                     ft_xfer;
  wire [      THREADS-1:0] fetch_now_valid;
  wire [THREADS*IDX_W-1:0] fetch_now_handle;
  wire [      THREADS-1:0] fetch_after_valid;
  wire [THREADS*IDX_W-1:0] fetch_after_handle;
  wire [      THREADS-1:0] flush_hit_u1;

  hc_ftq_fetch #(
      .HC_THREADS  (THREADS),
      .HC_TID_W    (TID_W),
      .HC_FTQ_IDX_W(IDX_W)
  ) u_fetch (
      .clk           (clk),
      .rst_n         (rst_n),
      .port_enable   (port_enable),
      .now_valid     (fetch_now_valid),
      .now_handle    (fetch_now_handle),
      .after_valid   (fetch_after_valid),
      .after_handle  (fetch_after_handle),
      .flush_hit     (flush_hit_u1),
      .ft_ready      (ft_ready),
      .ft_hold       (ft_hold),
      .read_valid_f0 (fetch_read_f0),
      .read_handle_f0(fetch_handle_f0),
      .ft_valid      (ft_valid),
      .ft_xfer       (ft_xfer),
      .ft_tid        (ft_tid),
      .ft_handle     (ft_handle)
  );

  assign ft_start_pc    = {payload_f1[HC_PL_START_LSB+:HC_VADDR_W-1], 1'b0};
  assign ft_end_offset  = payload_f1[HC_PL_END_LSB+:HC_OFFSET_W];
  assign ft_taken       = payload_f1[HC_PL_TAKEN_BIT];
  assign ft_next_pc     = {payload_f1[HC_PL_NEXT_LSB+:HC_VADDR_W-1], 1'b0};
  assign ft_slot_valid  = payload_f1[HC_PL_SVALID_LSB+:HC_SLOTS];
  assign ft_slot_offset = payload_f1[HC_PL_SOFF_LSB+:SLOT_OFF_W];
  assign ft_slot_type   = payload_f1[HC_PL_STYPE_LSB+:HC_SLOTS*HC_TYPE_W];
  assign ft_slot_taken  = payload_f1[HC_PL_STAKEN_LSB+:HC_SLOTS];

  // Thread rings
  generate
    for (t = 0; t < THREADS; t = t + 1) begin : g_thread
      reg [PTR_W-1:0] head_q;
      reg [PTR_W-1:0] fetch_q;
      reg [PTR_W-1:0] tail_q;
      reg [CNT_W-1:0] count_q;
      reg [IDX_W-1:0] ring_q[0:THREAD_MAX-1];

      wire alloc_here = alloc_fire_s3 & (alloc_tid_s3 == t);
      wire flush_here = fl_ok_u1 & (fl_tid_u1 == t);
      wire retire_here = rt_ok_u1 & (rt_tid_u1 == t);
      wire xfer_here = ft_xfer & (ft_tid == t);

      // A flush owns the tail outright. The s3 block of a flushed thread is
      // killed upstream in the same cycle, so no allocation is lost here.
      wire [PTR_W-1:0] head_next = head_q + {{(PTR_W - 1) {1'b0}}, retire_here};
      wire [PTR_W-1:0] tail_next = flush_here ? fl_ptr_u1 : tail_q + {{(PTR_W - 1) {1'b0}}, alloc_here};
      wire [PTR_W-1:0] fetch_next = flush_here ? fl_ptr_u1 : fetch_q + {{(PTR_W - 1) {1'b0}}, xfer_here};
      wire [CNT_W-1:0] kept = fl_restart_u1 ? {CNT_W{1'b0}} : {{(CNT_W - POS_W) {1'b0}}, fl_age_u1} + 1'b1;
      wire [CNT_W-1:0] count_next = (flush_here ? kept : count_q + {{(CNT_W - 1) {1'b0}}, alloc_here}) -
                                           {{(CNT_W - 1) {1'b0}}, retire_here};
      wire [POS_W-1:0] fetch_after = fetch_q[POS_W-1:0] + 1'b1;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          head_q  <= {PTR_W{1'b0}};
          fetch_q <= {PTR_W{1'b0}};
          tail_q  <= {PTR_W{1'b0}};
          count_q <= {CNT_W{1'b0}};
        end else begin
          head_q  <= head_next;
          fetch_q <= fetch_next;
          tail_q  <= tail_next;
          count_q <= count_next;
        end
      end

      always @(posedge clk) begin
        if (alloc_here) ring_q[tail_q[POS_W-1:0]] <= alloc_handle_s3;
      end

      assign thread_head[t*PTR_W+:PTR_W] = head_q;
      assign thread_tail[t*PTR_W+:PTR_W] = tail_q;
      assign thread_entries[t*CNT_W+:CNT_W] = count_q;

      assign fetch_now_valid[t] = fetch_q != tail_q;
      assign fetch_after_valid[t] = (fetch_q + 1'b1) != tail_q;
      assign fetch_now_handle[t*IDX_W+:IDX_W] = ring_q[fetch_q[POS_W-1:0]];
      assign fetch_after_handle[t*IDX_W+:IDX_W] = ring_q[fetch_after];
      assign flush_hit_u1[t] = flush_here;
    end
  endgenerate

  // Entries
  generate
    for (e = 0; e < ENTRIES; e = e + 1) begin : g_entry
      reg  [      TID_W-1:0] tid_q;
      reg                    fetched_q;
      reg  [      POS_W-1:0] pos_q;
      reg  [   HC_SLOTS-1:0] slot_valid_q;
      reg  [ SLOT_OFF_W-1:0] slot_offset_q;
      reg  [   HC_SLOTS-1:0] resolved_q;
      reg  [   HC_SLOTS-1:0] taken_q;
      reg                    cut_valid_q;
      reg  [HC_OFFSET_W-1:0] cut_offset_q;
      reg                    cut_incl_q;
      reg                    rec_valid_q;

      wire                   alloc_here = alloc_onehot_s3[e];
      wire                   xfer_here = ft_xfer & (ft_handle == e);
      wire                   resolve_here = rs_ok_u1 & (rs_handle_u1 == e);
      wire                   flush_here = fl_cut_u1 & (fl_handle_u1 == e);

      // Younger than the flushed block
      wire [      POS_W-1:0] age = pos_q - fl_head_u1[POS_W-1:0];

      assign entry_discard_u1[e] = fl_ok_u1 & entry_valid[e] & (tid_q == fl_tid_u1) &
                                   (fl_restart_u1 | (age > fl_age_u1));

      // Resolve inside the current cut
      wire rs_inside = ~cut_valid_q | (cut_incl_q ? (rs_offset_u1 <= cut_offset_q) :
                                                     (rs_offset_u1 < cut_offset_q));
      wire [HC_SLOTS-1:0] rs_hit;
      wire [HC_SLOTS-1:0] fl_keep;

      genvar s;
      for (s = 0; s < HC_SLOTS; s = s + 1) begin : g_slot
        wire [HC_OFFSET_W-1:0] offset = slot_offset_q[s*HC_OFFSET_W+:HC_OFFSET_W];
        assign rs_hit[s]  = resolve_here & rs_inside & slot_valid_q[s] & (offset == rs_offset_u1);
        assign fl_keep[s] = fl_incl_u1 ? (offset <= fl_offset_u1) : (offset < fl_offset_u1);
      end

      wire [HC_SLOTS-1:0] resolved_mid = resolved_q | rs_hit;
      wire [HC_SLOTS-1:0] taken_mid = (taken_q & ~rs_hit) | ({HC_SLOTS{rs_taken_u1}} & rs_hit);

      // Flush cut and record
      assign entry_resolved_next[e*HC_SLOTS+:HC_SLOTS] = flush_here ? (resolved_mid & fl_keep) : resolved_mid;
      assign entry_taken_next[e*HC_SLOTS+:HC_SLOTS] = taken_mid;
      assign entry_cut_valid_next[e] = flush_here | cut_valid_q;
      assign entry_cut_offset_next[e*HC_OFFSET_W+:HC_OFFSET_W] = flush_here ? fl_offset_u1 : cut_offset_q;
      assign entry_cut_incl_next[e] = flush_here ? fl_incl_u1 : cut_incl_q;
      assign entry_rec_valid_next[e] = flush_here | rec_valid_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tid_q         <= {TID_W{1'b0}};
          fetched_q     <= 1'b0;
          pos_q         <= {POS_W{1'b0}};
          slot_valid_q  <= {HC_SLOTS{1'b0}};
          slot_offset_q <= {SLOT_OFF_W{1'b0}};
          resolved_q    <= {HC_SLOTS{1'b0}};
          taken_q       <= {HC_SLOTS{1'b0}};
          cut_valid_q   <= 1'b0;
          cut_offset_q  <= {HC_OFFSET_W{1'b0}};
          cut_incl_q    <= 1'b0;
          rec_valid_q   <= 1'b0;
        end else if (alloc_here) begin
          tid_q         <= alloc_tid_s3;
          fetched_q     <= 1'b0;
          pos_q         <= alloc_pos_s3;
          slot_valid_q  <= alloc_ckpt_s3[HC_CK_SVALID_LSB+:HC_SLOTS];
          slot_offset_q <= alloc_ckpt_s3[HC_CK_SOFF_LSB+:SLOT_OFF_W];
          resolved_q    <= {HC_SLOTS{1'b0}};
          taken_q       <= {HC_SLOTS{1'b0}};
          cut_valid_q   <= 1'b0;
          rec_valid_q   <= 1'b0;
        end else begin
          fetched_q    <= fetched_q | xfer_here;
          resolved_q   <= entry_resolved_next[e*HC_SLOTS+:HC_SLOTS];
          taken_q      <= taken_mid;
          cut_valid_q  <= entry_cut_valid_next[e];
          cut_offset_q <= entry_cut_offset_next[e*HC_OFFSET_W+:HC_OFFSET_W];
          cut_incl_q   <= entry_cut_incl_next[e];
          rec_valid_q  <= entry_rec_valid_next[e];
        end
      end

      assign entry_tid[e*TID_W+:TID_W] = tid_q;
      assign entry_fetched[e] = fetched_q;
      assign entry_pos[e*POS_W+:POS_W] = pos_q;
    end
  endgenerate

  // Free bitmap
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) free_q <= {ENTRIES{1'b1}};
    else free_q <= (free_q & ~alloc_onehot_s3) | entry_discard_u1 | rt_onehot_u1;
  end

  // Storage written at s3
  wire ckpt_read = fl_valid & port_enable & (fl_kind != HC_FLUSH_RESTART) & entry_valid[fl_handle];

  hc_ram_1r1w #(
      .DEPTH (ENTRIES),
      .WIDTH (HC_PAYLOAD_W),
      .ADDR_W(IDX_W)
  ) u_payload_ram (
      .clk    (clk),
      .rd_en  (fetch_read_f0),
      .rd_addr(fetch_handle_f0),
      .rd_data(payload_f1),
      .wr_en  (alloc_fire_s3),
      .wr_addr(alloc_handle_s3),
      .wr_data(alloc_payload_s3),
      .wr_mask({HC_PAYLOAD_W{1'b1}})
  );

  hc_ram_1r1w #(
      .DEPTH (ENTRIES),
      .WIDTH (HC_CKPT_W),
      .ADDR_W(IDX_W)
  ) u_ckpt_ram (
      .clk    (clk),
      .rd_en  (ckpt_read),
      .rd_addr(fl_handle),
      .rd_data(repair_ckpt),
      .wr_en  (alloc_fire_s3),
      .wr_addr(alloc_handle_s3),
      .wr_data(alloc_ckpt_s3),
      .wr_mask({HC_CKPT_W{1'b1}})
  );

  // Retire reads
  wire snap_read_u1 = rt_valid_u1 & entry_valid[rt_handle_u1];

  hc_ram_1r1w #(
      .DEPTH (ENTRIES),
      .WIDTH (HC_SNAP_W),
      .ADDR_W(IDX_W)
  ) u_snap_ram (
      .clk    (clk),
      .rd_en  (snap_read_u1),
      .rd_addr(rt_handle_u1),
      .rd_data(train_snap_u2),
      .wr_en  (alloc_fire_s3),
      .wr_addr(alloc_handle_s3),
      .wr_data(alloc_snap_s3),
      .wr_mask({HC_SNAP_W{1'b1}})
  );

  // Flush record
  // A retire of the block that this cycle's flush names must see the new
  // record. We skip the RAM read, which would collide with the write, and
  // forward the record through a register instead.
  wire [HC_REC_W-1:0] rec_write_u1;

  assign rec_write_u1[HC_RC_KIND_LSB+:HC_FLUSH_KIND_W] = fl_kind_u1;
  assign rec_write_u1[HC_RC_OFF_LSB+:HC_OFFSET_W] = fl_offset_u1;
  assign rec_write_u1[HC_RC_TYPE_LSB+:HC_TYPE_W] = fl_type_u1;
  assign rec_write_u1[HC_RC_RVC_BIT] = fl_rvc_u1;
  assign rec_write_u1[HC_RC_TAKEN_BIT] = fl_taken_u1;
  assign rec_write_u1[HC_RC_PC_LSB+:HC_VADDR_W-1] = fl_pc_u1[HC_VADDR_W-1:1];

  wire                rec_forward_u1 = fl_cut_u1 & (fl_handle_u1 == rt_handle_u1);
  wire                rec_read_u1 = snap_read_u1 & ~rec_forward_u1;
  wire [HC_REC_W-1:0] rec_ram_u2;
  reg                 rec_forward_u2;
  reg  [HC_REC_W-1:0] rec_forward_data_u2;

  hc_ram_1r1w #(
      .DEPTH (ENTRIES),
      .WIDTH (HC_REC_W),
      .ADDR_W(IDX_W)
  ) u_rec_ram (
      .clk    (clk),
      .rd_en  (rec_read_u1),
      .rd_addr(rt_handle_u1),
      .rd_data(rec_ram_u2),
      .wr_en  (fl_cut_u1),
      .wr_addr(fl_handle_u1),
      .wr_data(rec_write_u1),
      .wr_mask({HC_REC_W{1'b1}})
  );

  // Repair
  assign repair_valid     = fl_ok_u1;
  assign repair_tid       = fl_tid_u1;
  assign repair_kind      = fl_kind_u1;
  assign repair_offset    = fl_offset_u1;
  assign repair_type      = fl_type_u1;
  assign repair_rvc       = fl_rvc_u1;
  assign repair_taken     = fl_taken_u1;
  assign repair_pc        = fl_pc_u1;

  // Retire export
  assign retire_valid_u1  = rt_ok_u1;
  assign retire_tid_u1    = rt_tid_u1;
  assign retire_handle_u1 = rt_handle_u1;

  // Training packet
  reg                       train_valid_q;
  reg [          TID_W-1:0] train_tid_q;
  reg [          IDX_W-1:0] train_handle_q;
  reg [HC_RETIRE_CNT_W-1:0] train_count_q;
  reg [       HC_SLOTS-1:0] train_resolved_q;
  reg [       HC_SLOTS-1:0] train_taken_q;
  reg                       train_cut_valid_q;
  reg [    HC_OFFSET_W-1:0] train_cut_offset_q;
  reg                       train_cut_incl_q;
  reg                       train_rec_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      train_valid_q     <= 1'b0;
      train_tid_q       <= {TID_W{1'b0}};
      train_handle_q    <= {IDX_W{1'b0}};
      train_resolved_q  <= {HC_SLOTS{1'b0}};
      train_cut_valid_q <= 1'b0;
      train_rec_valid_q <= 1'b0;
      rec_forward_u2    <= 1'b0;
    end else begin
      train_valid_q     <= rt_ok_u1;
      train_tid_q       <= rt_tid_u1;
      train_handle_q    <= rt_handle_u1;
      train_resolved_q  <= entry_resolved_next[rt_handle_u1*HC_SLOTS+:HC_SLOTS];
      train_cut_valid_q <= entry_cut_valid_next[rt_handle_u1];
      train_rec_valid_q <= entry_rec_valid_next[rt_handle_u1];
      rec_forward_u2    <= rec_forward_u1;
    end
  end

  always @(posedge clk) begin
    train_count_q       <= rt_count_u1;
    train_taken_q       <= entry_taken_next[rt_handle_u1*HC_SLOTS+:HC_SLOTS];
    train_cut_offset_q  <= entry_cut_offset_next[rt_handle_u1*HC_OFFSET_W+:HC_OFFSET_W];
    train_cut_incl_q    <= entry_cut_incl_next[rt_handle_u1];
    rec_forward_data_u2 <= rec_write_u1;
  end

  assign train_valid_u2      = train_valid_q;
  assign train_tid_u2        = train_tid_q;
  assign train_handle_u2     = train_handle_q;
  assign train_count_u2      = train_count_q;
  assign train_resolved_u2   = train_resolved_q;
  assign train_taken_u2      = train_taken_q;
  assign train_cut_valid_u2  = train_cut_valid_q;
  assign train_cut_offset_u2 = train_cut_offset_q;
  assign train_cut_incl_u2   = train_cut_incl_q;
  assign train_rec_valid_u2  = train_rec_valid_q;
  assign train_rec_u2        = rec_forward_u2 ? rec_forward_data_u2 : rec_ram_u2;

endmodule
