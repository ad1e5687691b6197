// Simulation model of the ASAP7 fakeregfile_64x64 register file
module fakeregfile_64x64 (
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 5:0] raddr_in,
    output reg  [63:0] rdata_out,
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 5:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in
);

  localparam integer WORDS = 64;
  localparam integer BITS = 64;

  reg [BITS-1:0] mem[0:WORDS-1];
  integer bit_index;

  // Read port, output held between reads
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

  // Masked write port
  always @(posedge wclk) begin
    if (wen_in) begin
      for (bit_index = 0; bit_index < BITS; bit_index = bit_index + 1) begin
        if (wmask_in[bit_index]) begin
          mem[waddr_in][bit_index] <= wdata_in[bit_index];
        end
      end
    end
  end

`ifndef SYNTHESIS
  // Random power-up contents, seeded as in hc_ram_1r1w
  initial begin : power_up
    integer seed;
    integer ram_seed;
    integer word;

    seed = $signed($urandom);
    if ($value$plusargs("ram_seed=%d", ram_seed)) begin
      seed = seed ^ ram_seed;
    end

    for (word = 0; word < WORDS; word = word + 1) begin
      mem[word] = {$random(seed), $random(seed)};
    end
    rdata_out = {$random(seed), $random(seed)};
  end
`endif

endmodule
