// Write buffer, port sharing and sweep rules of hc_itp_upd

// rst_n, the async reset of hc_itp_upd, also disables the properties here
/* verilator lint_off SYNCASYNCNET */
module hc_chk_itp_upd (
    input logic clk,
    input logic rst_n,

    input logic train_valid_t3,
    input logic train_rec_valid_t3,
    input logic oc_valid,

    input logic       pkt_enqueue_t4,
    input logic       pkt_drop_t4,
    input logic [2:0] wbuf_count,
    input logic       wbuf_full,
    input logic       wbuf_leave,
    input logic       wbuf_issue,

    input logic [4:0] buffer_request,
    input logic [4:0] buffer_grant,
    input logic [4:0] age_request,
    input logic [4:0] age_grant,
    input logic [4:0] wr_en,
    input logic       wr_init,

    input logic init_busy,
    input logic age_busy,

    input logic        lfsr_step,
    input logic [15:0] lfsr
);

  // Enqueue and drop
  enqueue_or_drop :
  assert property (@(posedge clk) disable iff (!rst_n) !(pkt_enqueue_t4 && pkt_drop_t4))
  else $error("%m: packet enqueued and dropped in one cycle");

  drop_only_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) pkt_drop_t4 |-> wbuf_count == 3'd4)
  else $error("%m: packet dropped with %0d packets in the buffer", wbuf_count);

  enqueue_only_with_space :
  assert property (@(posedge clk) disable iff (!rst_n) pkt_enqueue_t4 |-> wbuf_count < 3'd4)
  else $error("%m: packet enqueued into a full buffer");

  buffer_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) wbuf_count <= 3'd4 && wbuf_full == (wbuf_count == 3'd4))
  else $error("%m: write buffer count %0d", wbuf_count);

  buffer_grows_on_enqueue :
  assert property (@(posedge clk) disable iff (!rst_n) wbuf_count > $past(
      wbuf_count
  ) |-> $past(
      pkt_enqueue_t4
  ))
  else $error("%m: write buffer count rose to %0d without an enqueue", wbuf_count);

  // Wait bounds
  // A side that loses the port wins the next cycle, so the oldest packet
  // leaves within two cycles of its first write cycle.
  genvar table_index;
  generate
    for (table_index = 0; table_index < 5; table_index = table_index + 1) begin : g_table
      buffer_waits_one_cycle :
      assert property (@(posedge clk) disable iff (!rst_n)
          buffer_request[table_index] && !buffer_grant[table_index] |=> buffer_grant[table_index])
      else $error("%m: buffered write to T%0d waited two cycles", table_index + 1);

      sweep_waits_one_cycle :
      assert property (@(posedge clk) disable iff (!rst_n)
          age_request[table_index] && !age_grant[table_index] |=> age_grant[table_index])
      else $error("%m: aging write to T%0d waited two cycles", table_index + 1);

      one_writer :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(buffer_grant[table_index] && age_grant[table_index]))
      else $error("%m: buffer and aging sweep both write T%0d", table_index + 1);

      buffer_grant_needs_request :
      assert property (@(posedge clk) disable iff (!rst_n)
          buffer_grant[table_index] |-> buffer_request[table_index])
      else $error("%m: T%0d port granted to the buffer without a request", table_index + 1);

      sweep_grant_needs_request :
      assert property (@(posedge clk) disable iff (!rst_n)
          age_grant[table_index] |-> age_request[table_index])
      else $error("%m: T%0d port granted to the sweep without a request", table_index + 1);
    end
  endgenerate

  head_leaves_in_two_cycles :
  assert property (@(posedge clk) disable iff (!rst_n)
      wbuf_count != 3'd0 && wbuf_issue && !wbuf_leave |=> wbuf_leave)
  else $error("%m: oldest packet still waiting after two write cycles");

  // Sweeps
  init_owns_ports :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_busy |-> wr_init && wr_en == 5'h1F && buffer_grant == 5'd0 && age_grant == 5'd0)
  else $error("%m: initialization sweep without every port");

  init_write_only_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) wr_init |-> init_busy)
  else $error("%m: initialization write outside the sweep");

  sweeps_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(init_busy && age_busy))
  else $error("%m: aging sweep during the initialization sweep");

  age_request_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) age_request != 5'd0 |-> age_busy)
  else $error("%m: aging request without a running sweep");

  // Every record is invalid until the initialization sweep ends, so a valid
  // record in t3 during the sweep means the environment broke that rule.
  no_training_during_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      train_valid_t3 && oc_valid && train_rec_valid_t3 |-> !init_busy)
  else $error("%m: valid record trained during the initialization sweep");

  // LFSR
  lfsr_never_zero :
  assert property (@(posedge clk) disable iff (!rst_n) lfsr != 16'd0)
  else $error("%m: allocation LFSR is zero");

  lfsr_moves_on_attempt :
  assert property (@(posedge clk) disable iff (!rst_n) lfsr != $past(lfsr) |-> $past(lfsr_step))
  else $error("%m: allocation LFSR stepped without an attempt");

  attempt_needs_training :
  assert property (@(posedge clk) disable iff (!rst_n) lfsr_step |-> train_valid_t3 && oc_valid)
  else $error("%m: allocation attempt without a training in t3");

endmodule
/* verilator lint_on SYNCASYNCNET */

bind hc_itp_upd hc_chk_itp_upd u_chk_itp_upd (
    .clk               (clk),
    .rst_n             (rst_n),
    .train_valid_t3    (train_valid_t3),
    .train_rec_valid_t3(train_rec_valid_t3),
    .oc_valid          (oc_valid),
    .pkt_enqueue_t4    (pkt_enqueue_t4),
    .pkt_drop_t4       (pkt_drop_t4),
    .wbuf_count        (u_wbuf.count_q),
    .wbuf_full         (u_wbuf.full),
    .wbuf_leave        (u_wbuf.leave),
    .wbuf_issue        (u_wbuf.issue_enable),
    .buffer_request    (u_wbuf.buffer_request),
    .buffer_grant      (u_wbuf.buffer_grant),
    .age_request       (u_wbuf.age_request),
    .age_grant         (u_wbuf.age_grant),
    .wr_en             (wr_en),
    .wr_init           (wr_init),
    .init_busy         (init_busy),
    .age_busy          (age_busy),
    .lfsr_step         (alloc_attempt_t3),
    .lfsr              (lfsr)
);
