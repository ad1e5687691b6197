// Reset synchronizer: asynchronous assert, synchronous deassert
module hc_rst_sync (
    input  wire clk,
    input  wire rst_n_in,
    output wire rst_n_out
);

endmodule
