// Proof model of the RAM wrapper: the array is a black box behind enable-gated addresses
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

  // The RAM ignores the read address while rd_en is low and the write address,
  // data and mask while wr_en is low, so we zero them before the array. Both
  // designs then read the same words whenever they drive the same enabled
  // accesses, which is all that eqy has to show at the array's pins.
  hc_ram_array #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) u_array (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_en ? rd_addr : {ADDR_W{1'b0}}),
      .rd_data(rd_data),
      .wr_en  (wr_en),
      .wr_addr(wr_en ? wr_addr : {ADDR_W{1'b0}}),
      .wr_data(wr_en ? (wr_data & wr_mask) : {WIDTH{1'b0}}),
      .wr_mask(wr_en ? wr_mask : {WIDTH{1'b0}})
  );

endmodule

(* blackbox *)
module hc_ram_array #(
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
endmodule
