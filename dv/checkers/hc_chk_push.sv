// Training pushes and hc_upd control state against the train valids

// rst_n, the async reset of hc_upd, also disables the properties here
/* verilator lint_off SYNCASYNCNET */
module hc_chk_push (
    input logic clk,
    input logic rst_n,

    input logic train_valid_u2,
    input logic train_valid_u3,

    input logic       pkt_enqueue,
    input logic       pkt_drop,
    input logic       wbuf_enq_valid,
    input logic [8:0] wbuf_enq_tables,
    input logic [8:0] record_push,

    input logic [ 2:0] wbuf_count,
    input logic [15:0] usealt,
    input logic [15:0] lfsr,
    input logic [31:0] branch_count
);

  // Pushes
  packet_needs_train_valid :
  assert property (@(posedge clk) disable iff (!rst_n) pkt_enqueue || pkt_drop |-> train_valid_u3)
  else $error("%m: packet in u3 without the registered train valid");

  wbuf_push_needs_train_valid :
  assert property (@(posedge clk) disable iff (!rst_n) wbuf_enq_valid || |wbuf_enq_tables |-> train_valid_u3)
  else $error("%m: write buffer enqueue valids %b without the registered train valid", wbuf_enq_tables);

  record_push_needs_train_valid :
  assert property (@(posedge clk) disable iff (!rst_n) |record_push |-> train_valid_u3)
  else $error("%m: recent-row pushes %b without the registered train valid", record_push);

  // Control state
  // Read data of a snapshot word that was never written, or garbage on the
  // idle training inputs, must never move these.
  wbuf_grows_on_enqueue :
  assert property (@(posedge clk) disable iff (!rst_n) wbuf_count > $past(wbuf_count) |-> $past(pkt_enqueue))
  else $error("%m: write buffer count rose to %0d without an enqueue", wbuf_count);

  usealt_moves_on_retire :
  assert property (@(posedge clk) disable iff (!rst_n) usealt != $past(usealt) |-> $past(train_valid_u2))
  else $error("%m: use-alternate counters moved without a retired block");

  lfsr_moves_on_retire :
  assert property (@(posedge clk) disable iff (!rst_n) lfsr != $past(lfsr) |-> $past(train_valid_u2))
  else $error("%m: allocation LFSR stepped without a retired block");

  age_count_moves_on_retire :
  assert property (@(posedge clk) disable iff (!rst_n) branch_count != $past(branch_count) |-> $past(train_valid_u2))
  else $error("%m: aging branch count moved without a retired block");

endmodule
/* verilator lint_on SYNCASYNCNET */
