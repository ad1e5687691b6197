// Reset, ready and APB response rules

// rst_n both resets the checker state and disables the properties
/* verilator lint_off SYNCASYNCNET */
module hc_chk_ready (
    input logic clk,
    input logic rst_n,
    input logic ready,

    input logic        apb_psel,
    input logic        apb_penable,
    input logic        apb_pwrite,
    input logic [31:0] apb_prdata,
    input logic        apb_pready
);

  // Cleared asynchronously, so a reset pulse between two edges still counts
  logic ready_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ready_before <= 1'b0;
    else ready_before <= ready;
  end

  ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !ready)
  else $error("%m: ready high while rst_n is asserted");

  ready_falls_only_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n) ready_before |-> ready)
  else $error("%m: ready fell without a reset");

  ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(ready))
  else $error("%m: ready is unknown after reset");

  // APB
  apb_idle_until_ready :
  assert property (@(posedge clk) !ready |-> !apb_pready)
  else $error("%m: apb_pready high while ready is low");

  apb_no_wait_states :
  assert property (@(posedge clk) disable iff (!rst_n)
    ready && apb_psel && apb_penable |-> apb_pready)
  else $error("%m: APB access phase not completed in its first cycle");

  apb_read_data_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_psel && apb_penable && apb_pready && !apb_pwrite |-> !$isunknown(
      apb_prdata
  ))
  else $error("%m: APB read data has unknown bits");

endmodule

/* verilator lint_on SYNCASYNCNET */
