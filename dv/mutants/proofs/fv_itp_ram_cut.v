// RAM stand-in for the hc_itp_pred equivalence proof
// Each read returns the write data XOR mask of the cycle before, so both copies
// read the same free word whatever their read addresses.
module hc_ram_1r1w #(
    parameter integer DEPTH  = 64,
    parameter integer WIDTH  = 64,
    parameter integer ADDR_W = 6
) (
    input  wire              clk,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output reg  [ WIDTH-1:0] rd_data,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire [ WIDTH-1:0] wr_mask
);

  always @(posedge clk) begin
    rd_data <= wr_data ^ wr_mask;
  end

endmodule
