// RAM cut out of the indirect-target prediction proof
// Each cycle it reads out the write data XOR the write mask given to it in the
// cycle before, whatever the addresses and enables. The harness drives both, so
// every entry compared in i2 is free and known to the harness.
module hc_ram_1r1w #(
    parameter integer DEPTH  = 64,
    parameter integer WIDTH  = 64,
    parameter integer ADDR_W = 6
) (
    input  logic              clk,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic [ WIDTH-1:0] wr_mask
);

  always_ff @(posedge clk) rd_data <= wr_data ^ wr_mask;

endmodule
