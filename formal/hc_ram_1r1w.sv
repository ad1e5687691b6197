// RAM cut out of the FTQ proof: writes are dropped and reads return zero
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

  assign rd_data = '0;

endmodule
