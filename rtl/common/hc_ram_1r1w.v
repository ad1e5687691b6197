// One-read, one-write RAM with per-bit write mask and one cycle of read latency
//
// rd_data holds the word read at the last rd_en until the next read. With
// HC_ASAP7 defined, arrays over 4,096 bits are tiled onto fakeregfile_128x64 or
// fakeregfile_64x64 macros, and every other array is behavioral and powers up
// random in simulation. A read and a write of one address in the same cycle
// return undefined data. We spend no logic on it here, and a caller that lets
// the two meet bypasses the written data itself.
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

`ifdef HC_ASAP7
  localparam integer FLOP_MAX_BITS = 4096;
  localparam integer USE_MACRO = (DEPTH * WIDTH > FLOP_MAX_BITS) ? 1 : 0;
`else
  localparam integer USE_MACRO = 0;
`endif

  generate
    if (USE_MACRO != 0) begin : g_macro

      // Tiling
      localparam integer MACRO_DEPTH = (DEPTH <= 64) ? 64 : 128;
      localparam integer MACRO_ADDR_W = (DEPTH <= 64) ? 6 : 7;
      localparam integer MACRO_WIDTH = 64;
      localparam integer COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
      localparam integer ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam integer PADDED_W = COLUMNS * MACRO_WIDTH;
      localparam integer PAD_W = PADDED_W - WIDTH;
      localparam integer ROW_SEL_W = (ADDR_W > MACRO_ADDR_W) ? ADDR_W - MACRO_ADDR_W : 1;
      localparam integer FULL_ADDR_W = MACRO_ADDR_W + ROW_SEL_W;

      wire [FULL_ADDR_W-1:0] rd_addr_full;
      wire [FULL_ADDR_W-1:0] wr_addr_full;
      wire [MACRO_ADDR_W-1:0] rd_word;
      wire [MACRO_ADDR_W-1:0] wr_word;
      wire [ROW_SEL_W-1:0] rd_row;
      wire [ROW_SEL_W-1:0] wr_row;
      wire [PADDED_W-1:0] wr_data_pad;
      wire [PADDED_W-1:0] wr_mask_pad;
      wire [ROWS*PADDED_W-1:0] row_rdata;
      wire [(ROWS+1)*PADDED_W-1:0] row_select;
      wire [PADDED_W-1:0] rd_data_pad;
      reg [ROW_SEL_W-1:0] rd_row_q;
      genvar bit_index;
      genvar row;
      genvar col;

      // Address split
      for (bit_index = 0; bit_index < FULL_ADDR_W; bit_index = bit_index + 1) begin : g_addr
        if (bit_index < ADDR_W) begin : g_used
          assign rd_addr_full[bit_index] = rd_addr[bit_index];
          assign wr_addr_full[bit_index] = wr_addr[bit_index];
        end else begin : g_zero
          assign rd_addr_full[bit_index] = 1'b0;
          assign wr_addr_full[bit_index] = 1'b0;
        end
      end

      assign rd_word = rd_addr_full[MACRO_ADDR_W-1:0];
      assign wr_word = wr_addr_full[MACRO_ADDR_W-1:0];
      assign rd_row = rd_addr_full[FULL_ADDR_W-1:MACRO_ADDR_W];
      assign wr_row = wr_addr_full[FULL_ADDR_W-1:MACRO_ADDR_W];

      // Column padding
      assign wr_data_pad[WIDTH-1:0] = wr_data;
      assign wr_mask_pad[WIDTH-1:0] = wr_mask;
      if (PAD_W > 0) begin : g_pad
        assign wr_data_pad[PADDED_W-1:WIDTH] = {PAD_W{1'b0}};
        assign wr_mask_pad[PADDED_W-1:WIDTH] = {PAD_W{1'b0}};
      end

      // Macro array
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        localparam [ROW_SEL_W-1:0] ROW_ID = row;
        wire row_rd_en = rd_en && (rd_row == ROW_ID);
        wire row_wr_en = wr_en && (wr_row == ROW_ID);
        wire [PADDED_W-1:0] row_data = row_rdata[row*PADDED_W+:PADDED_W];

        assign row_select[(row+1)*PADDED_W+:PADDED_W] = row_select[row*PADDED_W+:PADDED_W] |
            ((rd_row_q == ROW_ID) ? row_data : {PADDED_W{1'b0}});

        for (col = 0; col < COLUMNS; col = col + 1) begin : g_col
          if (MACRO_DEPTH == 128) begin : g_128
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .ren_in   (row_rd_en),
                .raddr_in (rd_word),
                .rdata_out(row_rdata[row*PADDED_W+col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wclk     (clk),
                .wen_in   (row_wr_en),
                .waddr_in (wr_word),
                .wdata_in (wr_data_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in (wr_mask_pad[col*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end else begin : g_64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .ren_in   (row_rd_en),
                .raddr_in (rd_word),
                .rdata_out(row_rdata[row*PADDED_W+col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wclk     (clk),
                .wen_in   (row_wr_en),
                .waddr_in (wr_word),
                .wdata_in (wr_data_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in (wr_mask_pad[col*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
        end
      end

      // Output row select
      // rd_row_q is not reset. The wrapper has no reset, and rd_data carries
      // no meaning before the first read, like the macro output itself. Between
      // reads we rely on the macro keeping rdata_out while ren_in is low.
      always @(posedge clk) begin
        if (rd_en) begin
          rd_row_q <= rd_row;
        end
      end

      assign row_select[PADDED_W-1:0] = {PADDED_W{1'b0}};
      assign rd_data_pad = row_select[ROWS*PADDED_W+:PADDED_W];
      assign rd_data = rd_data_pad[WIDTH-1:0];

    end else begin : g_flops

      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_q;
      integer bit_index;

      always @(posedge clk) begin
        if (rd_en) begin
          rd_data_q <= mem[rd_addr];
        end
      end

      always @(posedge clk) begin
        if (wr_en) begin
          for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin
            if (wr_mask[bit_index]) begin
              mem[wr_addr][bit_index] <= wr_data[bit_index];
            end
          end
        end
      end

      assign rd_data = rd_data_q;

`ifndef SYNTHESIS
      // Random power-up contents
      // Each array draws its own seed from $urandom, so the simulator seed
      // changes every RAM. +ram_seed=N perturbs it on simulators without one.
      initial begin : power_up
        integer seed;
        integer ram_seed;
        integer word;
        integer fill_bit;
        reg [31:0] random_word;
        reg [WIDTH-1:0] value;

        seed = $signed($urandom);
        if ($value$plusargs("ram_seed=%d", ram_seed)) begin
          seed = seed ^ ram_seed;
        end

        // The extra word at the end seeds the output register
        for (word = 0; word <= DEPTH; word = word + 1) begin
          random_word = 32'd0;
          for (fill_bit = 0; fill_bit < WIDTH; fill_bit = fill_bit + 1) begin
            if (fill_bit % 32 == 0) begin
              random_word = $unsigned($random(seed));
            end
            value[fill_bit] = random_word[fill_bit%32];
          end
          if (word < DEPTH) begin
            mem[word] = value;
          end else begin
            rd_data_q = value;
          end
        end
      end
`endif

    end
  endgenerate

endmodule
