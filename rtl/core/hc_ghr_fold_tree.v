// One folded history computed from the newest bits, newest at bit 0
module hc_ghr_fold_tree #(
    parameter integer WIDTH  = 11,
    parameter integer LENGTH = 5
) (
    input  wire [LENGTH-1:0] recent,
    output wire [ WIDTH-1:0] fold
);

  localparam integer TAPS = (LENGTH + WIDTH - 1) / WIDTH;

  // Bit k of the fold is the parity of recent bits k, k+WIDTH, k+2*WIDTH and
  // so on. The taps are gathered into a vector so that the reduction maps to
  // a balanced tree instead of a chain.
  genvar k;
  genvar m;
  generate
    for (k = 0; k < WIDTH; k = k + 1) begin : g_bit
      wire [TAPS-1:0] taps;
      for (m = 0; m < TAPS; m = m + 1) begin : g_tap
        if (k + m * WIDTH < LENGTH) begin : g_used
          assign taps[m] = recent[k+m*WIDTH];
        end else begin : g_pad
          assign taps[m] = 1'b0;
        end
      end
      assign fold[k] = ^taps;
    end
  endgenerate

endmodule
