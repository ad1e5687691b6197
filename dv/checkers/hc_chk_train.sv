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

// ---------------------------------------------------------------------------
// Tagged writes against s1 reads, the write wait bound and the aging sweep,
// at the hc_upd write ports and the oldest packet of its write buffer
// ---------------------------------------------------------------------------

/* verilator lint_off SYNCASYNCNET */
module hc_chk_wait (
    input logic clk,
    input logic rst_n,

    input logic         tage_rd_en_s1,
    input logic [ 69:0] tage_rd_row_s1,
    input logic [  6:0] tage_wr_en,
    input logic [ 69:0] tage_wr_row,
    input logic [307:0] tage_wr_data,
    input logic [307:0] tage_wr_mask,
    input logic [  6:0] tage_wr_age,
    input logic         age_busy,

    input logic       issue_enable,
    input logic [2:0] wbuf_count,
    input logic       head_btb_pending,
    input logic       head_bim_pending,
    input logic [6:0] head_tage_pending,
    input logic       btb_go,
    input logic       bim_go,

    input logic grant_stall,
    input logic grant_valid
);

  // No tagged write meets the s1 read of its row
  for (genvar t = 0; t < 7; t++) begin : g_row
    tage_write_read_apart :
    assert property (@(posedge clk) disable iff (!rst_n)
      tage_wr_en[t] && tage_rd_en_s1 |-> tage_wr_row[10*t+:10] != tage_rd_row_s1[10*t+:10])
    else $error("%m: table %0d written at row %0d while s1 reads it", t + 1, tage_wr_row[10*t+:10]);
  end

  // Cycles each write of the oldest packet has waited so far. A tagged write that waited
  // in a cycle of a running sweep may also lose one meeting, so its bound is twelve.
  logic [3:0] btb_waited;
  logic [3:0] bim_waited;
  logic [6:0][3:0] tage_waited;
  logic [6:0] tage_met_sweep;
  wire head_valid = issue_enable && wbuf_count != 3'd0;
  wire [6:0] buffer_write = tage_wr_en & ~tage_wr_age;
  wire [6:0] tage_waiting = {7{head_valid}} & head_tage_pending & ~buffer_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      btb_waited <= '0;
      bim_waited <= '0;
      tage_waited <= '0;
      tage_met_sweep <= '0;
    end else begin
      btb_waited <= head_valid && head_btb_pending && !btb_go ? btb_waited + 4'd1 : 4'd0;
      bim_waited <= head_valid && head_bim_pending && !bim_go ? bim_waited + 4'd1 : 4'd0;
      for (int t = 0; t < 7; t++) begin
        tage_waited[t] <= tage_waiting[t] && tage_waited[t] != 4'd15 ? tage_waited[t] + 4'd1 :
                          tage_waiting[t] ? tage_waited[t] : 4'd0;
        tage_met_sweep[t] <= tage_waiting[t] && (tage_met_sweep[t] || age_busy);
      end
    end
  end

  oldest_btb_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) btb_waited <= 4'd6)
  else $error("%m: BTB write of the oldest packet waited %0d cycles", btb_waited);

  oldest_bim_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) bim_waited <= 4'd6)
  else $error("%m: bimodal write of the oldest packet waited %0d cycles", bim_waited);

  for (genvar t = 0; t < 7; t++) begin : g_wait
    oldest_tage_wait_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      tage_waited[t] <= (tage_met_sweep[t] ? 4'd12 : 4'd6))
    else
      $error(
          "%m: table %0d write of the oldest packet waited %0d cycles%0s",
          t + 1,
          tage_waited[t],
          tage_met_sweep[t] ? "" : " with no sweep running"
      );

    // With no s1 read the buffer can go, so it writes unless the sweep took the port
    oldest_tage_goes_without_read :
    assert property (@(posedge clk) disable iff (!rst_n)
      head_valid && head_tage_pending[t] && !tage_rd_en_s1 && !tage_wr_age[t] |-> buffer_write[t])
    else $error("%m: table %0d write of the oldest packet held back with no s1 read", t + 1);
  end

  // Empty grant cycle
  no_grant_in_stall :
  assert property (@(posedge clk) disable iff (!rst_n) grant_stall |-> !grant_valid)
  else $error("%m: a thread was granted in a grant_stall cycle");

  // Aging sweep
  // We follow each table's row pointer from the sweep writes themselves. A sweep write
  // must go in every cycle in which the buffer leaves the port free and s1 reads another
  // row. Each row waits at most twelve cycles in all and six in a row for reads, and the
  // sweep runs for at most 12,288 cycles.
  logic             column_low;
  logic [6:0][10:0] age_rows;
  logic [6:0][ 3:0] age_read_waits;
  logic [6:0][ 3:0] age_row_waits;
  logic [13:0]      age_cycles;

  // Bits set by meetings that the buffer won and cleared by any sweep write while the
  // buffer has a write pending in the table. A set bit is a subset of the design's
  // priority bit, so the check below cannot fire on a correct design.
  logic [6:0]       buffer_won;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      column_low <= 1'b0;
      age_rows <= '0;
      age_read_waits <= '0;
      age_row_waits <= '0;
      age_cycles <= '0;
      buffer_won <= '0;
    end else begin
      if ($fell(age_busy)) column_low <= !column_low;
      age_cycles <= !age_busy ? 14'd0 : age_cycles != '1 ? age_cycles + 14'd1 : age_cycles;
      for (int t = 0; t < 7; t++) begin
        automatic logic pending = age_busy && age_rows[t] != 11'd1024;
        automatic logic read_here = tage_rd_en_s1 && tage_rd_row_s1[10*t+:10] == age_rows[t][9:0];
        if (!age_busy) age_rows[t] <= '0;
        else if (tage_wr_age[t]) age_rows[t] <= age_rows[t] + 11'd1;
        age_read_waits[t] <= pending && read_here && age_read_waits[t] != 4'd15 ?
                             age_read_waits[t] + 4'd1 : pending && read_here ? age_read_waits[t] : 4'd0;
        age_row_waits[t] <= pending && !tage_wr_age[t] && age_row_waits[t] != 4'd15 ?
                            age_row_waits[t] + 4'd1 : pending && !tage_wr_age[t] ? age_row_waits[t] : 4'd0;
        if (buffer_write[t] && pending && !read_here) buffer_won[t] <= 1'b1;
        else if (tage_wr_age[t] && head_valid && head_tage_pending[t]) buffer_won[t] <= 1'b0;
      end
    end
  end

  wire [21:0] column = column_low ? 22'h40 : 22'h80;

  for (genvar t = 0; t < 7; t++) begin : g_age
    wire pending = age_busy && age_rows[t] != 11'd1024;
    wire read_here = tage_rd_en_s1 && tage_rd_row_s1[10*t+:10] == age_rows[t][9:0];

    age_write_in_order :
    assert property (@(posedge clk) disable iff (!rst_n)
      tage_wr_age[t] |-> pending && tage_wr_en[t] && tage_wr_row[10*t+:10] == age_rows[t][9:0] &&
                         tage_wr_data[44*t+:44] == 44'd0 &&
                         tage_wr_mask[44*t+:44] == {column, column})
    else $error("%m: table %0d aging write out of order or with the wrong column", t + 1);

    age_write_when_free :
    assert property (@(posedge clk) disable iff (!rst_n)
      pending && !buffer_write[t] && !read_here |-> tage_wr_age[t])
    else $error("%m: table %0d aging write held back with a free port", t + 1);

    age_meeting_alternates :
    assert property (@(posedge clk) disable iff (!rst_n)
      buffer_write[t] && pending && !read_here |-> !buffer_won[t])
    else $error("%m: table %0d buffer won two meetings with the sweep in a row", t + 1);

    age_read_wait_bound :
    assert property (@(posedge clk) disable iff (!rst_n) age_read_waits[t] <= 4'd6)
    else $error("%m: table %0d aging row waited %0d cycles for reads", t + 1, age_read_waits[t]);

    age_row_wait_bound :
    assert property (@(posedge clk) disable iff (!rst_n) age_row_waits[t] <= 4'd12)
    else $error("%m: table %0d aging row %0d waited %0d cycles", t + 1, age_rows[t], age_row_waits[t]);
  end

  age_sweep_length :
  assert property (@(posedge clk) disable iff (!rst_n) age_busy |-> age_cycles < 14'd12288)
  else $error("%m: aging sweep still running after 12,288 cycles");

  age_sweep_complete :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      age_busy
  ) |-> age_rows == {7{11'd1024}})
  else $error("%m: aging sweep ended before every table was done");

  age_sweep_ends :
  assert property (@(posedge clk) disable iff (!rst_n) age_busy |-> age_rows != {7{11'd1024}})
  else $error("%m: aging sweep still busy after every table was done");

  // Longest waits and meetings, for the testbench report
  logic [6:0] row_read;
  logic [6:0] row_met_buffer;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_read <= '0;
      row_met_buffer <= '0;
    end else begin
      for (int t = 0; t < 7; t++) begin
        automatic logic pending = age_busy && age_rows[t] != 11'd1024;
        automatic logic read_here = tage_rd_en_s1 && tage_rd_row_s1[10*t+:10] == age_rows[t][9:0];
        automatic logic seen_read = row_read[t] || pending && read_here;
        automatic logic seen_buffer = row_met_buffer[t] || pending && buffer_write[t];
        if (tage_waited[t] > hc_chk_pkg::longest_buffer_wait)
          hc_chk_pkg::longest_buffer_wait = tage_waited[t];
        if (age_row_waits[t] > hc_chk_pkg::longest_row_wait)
          hc_chk_pkg::longest_row_wait = age_row_waits[t];
        if (buffer_write[t] && pending && !read_here) hc_chk_pkg::buffer_meetings++;
        if (tage_wr_age[t] && head_valid && head_tage_pending[t]) hc_chk_pkg::sweep_writes_over_buffer++;
        if (tage_wr_age[t] && seen_read && seen_buffer) hc_chk_pkg::rows_met_read_and_buffer++;
        row_read[t] <= tage_wr_age[t] || !pending ? 1'b0 : seen_read;
        row_met_buffer[t] <= tage_wr_age[t] || !pending ? 1'b0 : seen_buffer;
      end
      if (age_busy && longint'(age_cycles) + 1 > hc_chk_pkg::longest_sweep)
        hc_chk_pkg::longest_sweep = longint'(age_cycles) + 1;
    end
  end

endmodule
/* verilator lint_on SYNCASYNCNET */

bind hc_bpu_top hc_chk_wait u_chk_wait (
    .clk              (clk),
    .rst_n            (rst_sync_n),
    .tage_rd_en_s1    (u_upd.tage_rd_en_s1),
    .tage_rd_row_s1   (u_upd.tage_rd_row_s1),
    .tage_wr_en       (u_upd.tage_wr_en),
    .tage_wr_row      (u_upd.tage_wr_row),
    .tage_wr_data     (u_upd.tage_wr_data),
    .tage_wr_mask     (u_upd.tage_wr_mask),
    .tage_wr_age      (u_upd.tage_wr_age),
    .age_busy         (u_upd.age_busy),
    .issue_enable     (u_upd.u_wbuf.issue_enable),
    .wbuf_count       (u_upd.u_wbuf.count),
    .head_btb_pending (u_upd.u_wbuf.head_btb_pending),
    .head_bim_pending (u_upd.u_wbuf.head_bim_pending),
    .head_tage_pending(u_upd.u_wbuf.head_tage_pending),
    .btb_go           (u_upd.u_wbuf.btb_go),
    .bim_go           (u_upd.u_wbuf.bim_go),
    .grant_stall      (u_upd.grant_stall),
    .grant_valid      (mon_grant_valid)
);
