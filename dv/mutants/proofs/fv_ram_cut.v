// RAM stand-in for equivalence proofs, a read register and no array
module hc_ram_1r1w #(
    parameter integer DEPTH  = 64,
    parameter integer WIDTH  = 64,
    parameter integer ADDR_W = 6
) (
    input  wire              clk,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire [ WIDTH-1:0] wr_mask
);

  // The proof cuts rd_data_q into an input shared by both copies, so every
  // read returns the same free word to both.
  reg [WIDTH-1:0] rd_data_q;

  always @(posedge clk) begin
    rd_data_q <= rd_data_q;
  end

  assign rd_data = rd_data_q;

endmodule
