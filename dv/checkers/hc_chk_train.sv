// FTQ allocation, protocol errors and the train-once invariant at the hc_ftq ports

// rst_n both resets the checker state and disables the properties
/* verilator lint_off SYNCASYNCNET */
module hc_chk_train (
    input logic clk,
    input logic rst_n,
    input logic port_enable,

    input logic       alloc_valid_s3,
    input logic [1:0] alloc_tid_s3,
    input logic [5:0] alloc_handle_s3,

    input logic       ft_valid,
    input logic       ft_ready,
    input logic [1:0] ft_tid,
    input logic [5:0] ft_handle,

    input logic       rs_valid,
    input logic [1:0] rs_tid,
    input logic [5:0] rs_handle,
    input logic       fl_valid,
    input logic [1:0] fl_tid,
    input logic [1:0] fl_kind,
    input logic [5:0] fl_handle,
    input logic       rt_valid,
    input logic [1:0] rt_tid,
    input logic [5:0] rt_handle,

    input logic       train_valid_u2,
    input logic [1:0] train_tid_u2,
    input logic [5:0] train_handle_u2,

    input logic       err_handle_set,
    input logic       err_order_set,
    input logic [1:0] err_count
);

  // Not every checker reads every part of the shadow
  /* verilator lint_off UNUSEDSIGNAL */
  logic [63:0]      busy;
  logic [63:0][1:0] owner;
  logic [63:0]      fetched;
  logic [63:0]      discarded;
  logic [63:0][7:0] position;
  logic [ 3:0][7:0] head_position;
  logic [ 3:0]      next_fetch_valid;
  logic [ 3:0][5:0] next_fetch_handle;
  logic             lowest_free_valid;
  logic [ 5:0]      lowest_free;
  logic             proc_flush;
  logic [ 1:0]      proc_flush_tid;
  logic             proc_flush_ok;
  logic             proc_retire_ok;
  logic [ 1:0]      proc_retire_tid;
  logic [ 5:0]      proc_retire_handle;
  logic [63:0]      discard_now;
  logic             expect_err_handle;
  logic             expect_err_order;
  logic [ 1:0]      expect_err_count;
  /* verilator lint_on UNUSEDSIGNAL */

  hc_chk_ftq_shadow u_shadow (
      .clk               (clk),
      .rst_n             (rst_n),
      .port_enable       (port_enable),
      .alloc_valid       (alloc_valid_s3),
      .alloc_tid         (alloc_tid_s3),
      .alloc_handle      (alloc_handle_s3),
      .ft_valid          (ft_valid),
      .ft_ready          (ft_ready),
      .ft_tid            (ft_tid),
      .ft_handle         (ft_handle),
      .rs_valid          (rs_valid),
      .rs_tid            (rs_tid),
      .rs_handle         (rs_handle),
      .fl_valid          (fl_valid),
      .fl_tid            (fl_tid),
      .fl_kind           (fl_kind),
      .fl_handle         (fl_handle),
      .rt_valid          (rt_valid),
      .rt_tid            (rt_tid),
      .rt_handle         (rt_handle),
      .busy              (busy),
      .owner             (owner),
      .fetched           (fetched),
      .discarded         (discarded),
      .position          (position),
      .head_position     (head_position),
      .next_fetch_valid  (next_fetch_valid),
      .next_fetch_handle (next_fetch_handle),
      .lowest_free_valid (lowest_free_valid),
      .lowest_free       (lowest_free),
      .proc_flush        (proc_flush),
      .proc_flush_tid    (proc_flush_tid),
      .proc_flush_ok     (proc_flush_ok),
      .proc_retire_ok    (proc_retire_ok),
      .proc_retire_tid   (proc_retire_tid),
      .proc_retire_handle(proc_retire_handle),
      .discard_now       (discard_now),
      .expect_err_handle (expect_err_handle),
      .expect_err_order  (expect_err_order),
      .expect_err_count  (expect_err_count)
  );

  // Retires expected in u2, and what has trained
  logic             expect_train;
  logic [ 1:0]      expect_tid;
  logic [ 5:0]      expect_handle;
  logic [63:0]      trained;
  logic [ 3:0][7:0] train_next_position;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_train <= 1'b0;
      expect_tid <= '0;
      expect_handle <= '0;
      trained <= '0;
      train_next_position <= '0;
    end else begin
      expect_train <= proc_retire_ok;
      expect_tid <= proc_retire_tid;
      expect_handle <= proc_retire_handle;
      if (train_valid_u2) begin
        trained[train_handle_u2] <= 1'b1;
        train_next_position[train_tid_u2] <= position[train_handle_u2] + 8'd1;
      end
      if (alloc_valid_s3) trained[alloc_handle_s3] <= 1'b0;
    end
  end

  // Protocol errors
  error_handle_matches :
  assert property (@(posedge clk) disable iff (!rst_n) err_handle_set == expect_err_handle)
  else
    $error(
        "%m: err_handle_set %b, a handle error was %0sexpected",
        err_handle_set,
        expect_err_handle ? "" : "not "
    );

  error_order_matches :
  assert property (@(posedge clk) disable iff (!rst_n) err_order_set == expect_err_order)
  else
    $error(
        "%m: err_order_set %b, an order error was %0sexpected",
        err_order_set,
        expect_err_order ? "" : "not "
    );

  error_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n) err_count == expect_err_count)
  else $error("%m: err_count %0d, expected %0d", err_count, expect_err_count);

  // Allocation
  alloc_lowest_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc_valid_s3 |-> lowest_free_valid && alloc_handle_s3 == lowest_free)
  else
    $error("%m: allocation of handle %0d, lowest free entry is %0d", alloc_handle_s3, lowest_free);

  alloc_not_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc_valid_s3 && proc_flush_ok |-> alloc_tid_s3 != proc_flush_tid)
  else $error("%m: thread %0d allocated in its flush processing cycle", alloc_tid_s3);

  // Training
  train_follows_retire :
  assert property (@(posedge clk) disable iff (!rst_n) train_valid_u2 == expect_train)
  else
    $error(
        "%m: train_valid_u2 %b, a retired block was %0sexpected",
        train_valid_u2,
        expect_train ? "" : "not "
    );

  train_names_retired_block :
  assert property (@(posedge clk) disable iff (!rst_n)
    train_valid_u2 && expect_train |-> train_tid_u2 == expect_tid &&
                                        train_handle_u2 == expect_handle)
  else
    $error(
        "%m: trained thread %0d handle %0d, retired thread %0d handle %0d",
        train_tid_u2,
        train_handle_u2,
        expect_tid,
        expect_handle
    );

  train_once :
  assert property (@(posedge clk) disable iff (!rst_n) train_valid_u2 |-> !trained[train_handle_u2])
  else $error("%m: handle %0d trained twice", train_handle_u2);

  train_never_discarded :
  assert property (@(posedge clk) disable iff (!rst_n)
    train_valid_u2 |-> !discarded[train_handle_u2])
  else $error("%m: handle %0d trained after a flush discarded it", train_handle_u2);

  train_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    train_valid_u2 |-> owner[train_handle_u2] == train_tid_u2 &&
                       8'(position[train_handle_u2] - train_next_position[train_tid_u2]) < 8'd128)
  else
    $error(
        "%m: thread %0d handle %0d trained out of allocation order", train_tid_u2, train_handle_u2
    );

endmodule

/* verilator lint_on SYNCASYNCNET */
