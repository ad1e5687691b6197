// FTQ order, ownership and training against a reference queue
module hc_chk_ftq_order #(
    parameter int ENTRIES = 64,
    parameter int IDX_W   = 6,
    parameter int TID_W   = 2
) (
    input logic clk,
    input logic rst_n,

    input logic                     alloc_valid_s3,
    input logic [        TID_W-1:0] alloc_tid_s3,
    input logic [        IDX_W-1:0] alloc_handle_s3,
    input logic                     flush_ok,
    input logic                     flush_restart,
    input logic [        TID_W-1:0] flush_tid,
    input logic [        IDX_W-1:0] flush_handle,
    input logic [      ENTRIES-1:0] discard,
    input logic                     retire_ok,
    input logic [        TID_W-1:0] retire_tid,
    input logic [        IDX_W-1:0] retire_handle,
    input logic                     train_valid,
    input logic [        IDX_W-1:0] train_handle,
    input logic [      ENTRIES-1:0] free,
    input logic [ENTRIES*TID_W-1:0] entry_tid
);

  // Reference queue
  // live: allocated and neither retired nor discarded. older[a][b]: a was
  // allocated before b by the same thread and both are live. wrong: discarded
  // by a flush since its last allocation.
  logic [ENTRIES-1:0] live;
  logic [ENTRIES-1:0] older        [ENTRIES];
  logic [ENTRIES-1:0] wrong;
  logic [ENTRIES-1:0] trained;
  logic [  TID_W-1:0] owner        [ENTRIES];
  logic               expect_train;
  logic [  IDX_W-1:0] expect_handle;
  logic [ENTRIES-1:0] wrong_path;
  logic [ENTRIES-1:0] live_next;
  logic               retire_oldest;

  always_comb begin
    for (int b = 0; b < ENTRIES; b++) begin
      wrong_path[b] = flush_ok && live[b] && owner[b] == flush_tid &&
                      (flush_restart || older[flush_handle][b]);
    end
    live_next = live & ~wrong_path;
    if (retire_ok) live_next[retire_handle] = 1'b0;
    retire_oldest = 1'b1;
    for (int a = 0; a < ENTRIES; a++) if (older[a][retire_handle]) retire_oldest = 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live <= '0;
      wrong <= '0;
      trained <= '0;
      expect_train <= 1'b0;
      expect_handle <= '0;
      for (int a = 0; a < ENTRIES; a++) begin
        older[a] <= '0;
        owner[a] <= '0;
      end
    end else begin
      for (int a = 0; a < ENTRIES; a++) older[a] <= older[a] & live_next & {ENTRIES{live_next[a]}};
      live <= live_next;
      wrong <= wrong | wrong_path;
      if (train_valid) trained[train_handle] <= 1'b1;
      if (alloc_valid_s3) begin
        live[alloc_handle_s3] <= 1'b1;
        wrong[alloc_handle_s3] <= 1'b0;
        trained[alloc_handle_s3] <= 1'b0;
        owner[alloc_handle_s3] <= alloc_tid_s3;
        older[alloc_handle_s3] <= '0;
        for (int a = 0; a < ENTRIES; a++) begin
          if (live_next[a] && owner[a] == alloc_tid_s3) older[a][alloc_handle_s3] <= 1'b1;
        end
      end
      expect_train  <= retire_ok;
      expect_handle <= retire_handle;
    end
  end

  ftq_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid_s3 |-> !live[alloc_handle_s3])
  else $error("%m: allocation of live handle %0d", alloc_handle_s3);

  ftq_nothing_lost :
  assert property (@(posedge clk) disable iff (!rst_n) live == ~free)
  else $error("%m: free bitmap %h disagrees with the reference queue %h", free, ~live);

  ftq_wrong_path :
  assert property (@(posedge clk) disable iff (!rst_n) discard == wrong_path)
  else $error("%m: flush of thread %0d discards %h, expected the younger blocks %h", flush_tid, discard,
              wrong_path);

  ftq_retire_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    retire_ok |-> live[retire_handle] && owner[retire_handle] == retire_tid &&
                  !wrong_path[retire_handle] && retire_oldest)
  else $error("%m: thread %0d retire of handle %0d is not its oldest live block", retire_tid, retire_handle);

  ftq_train_each_retire :
  assert property (@(posedge clk) disable iff (!rst_n)
    train_valid == expect_train && (!expect_train || train_handle == expect_handle))
  else $error("%m: training packet does not follow the retire of handle %0d", expect_handle);

  ftq_train_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    train_valid |-> !trained[train_handle] && !wrong[train_handle])
  else $error("%m: handle %0d trained twice or after a discard", train_handle);

  genvar e;
  generate
    for (e = 0; e < ENTRIES; e = e + 1) begin : g_entry
      ftq_single_owner :
      assert property (@(posedge clk) disable iff (!rst_n)
        live[e] |-> entry_tid[TID_W*e+:TID_W] == owner[e])
      else $error("%m: handle %0d changed owner while allocated", e);
    end
  endgenerate

endmodule

bind hc_ftq hc_chk_ftq_order #(
    .ENTRIES(ENTRIES),
    .IDX_W  (IDX_W),
    .TID_W  (TID_W)
) u_chk_ftq_order (
    .clk            (clk),
    .rst_n          (rst_n),
    .alloc_valid_s3 (alloc_fire_s3),
    .alloc_tid_s3   (alloc_tid_s3),
    .alloc_handle_s3(alloc_handle_s3),
    .flush_ok       (fl_ok_u1),
    .flush_restart  (fl_restart_u1),
    .flush_tid      (fl_tid_u1),
    .flush_handle   (fl_handle_u1),
    .discard        (entry_discard_u1),
    .retire_ok      (rt_ok_u1),
    .retire_tid     (rt_tid_u1),
    .retire_handle  (rt_handle_u1),
    .train_valid    (train_valid_u2),
    .train_handle   (train_handle_u2),
    .free           (free_q),
    .entry_tid      (entry_tid)
);
