// Folded histories of one thread advanced by up to two pushed bits

`include "hc_widths.vh"

module hc_ghr_fold_push (
    input wire [`HC_FOLDS_W-1:0] folds,
    input wire [13:0] outgoing,
    input wire [1:0] push_count,
    input wire [1:0] push_bits,
    output wire [`HC_FOLDS_W-1:0] folds_next
);

  `include "hc_params.vh"

  parameter integer LEN_1 = HC_HIST_LEN_1;
  parameter integer LEN_2 = HC_HIST_LEN_2;
  parameter integer LEN_3 = HC_HIST_LEN_3;
  parameter integer LEN_4 = HC_HIST_LEN_4;
  parameter integer LEN_5 = HC_HIST_LEN_5;
  parameter integer LEN_6 = HC_HIST_LEN_6;
  parameter integer LEN_7 = HC_HIST_LEN_7;

  genvar i;
  genvar kind;
  generate
    for (i = 1; i <= HC_TAGE_TABLES; i = i + 1) begin : g_table
      localparam integer LENGTH = (i == 1) ? LEN_1 : (i == 2) ? LEN_2 : (i == 3) ? LEN_3 :
                                  (i == 4) ? LEN_4 : (i == 5) ? LEN_5 : (i == 6) ? LEN_6 : LEN_7;

      wire out_first = outgoing[2*(i-1)];
      wire out_second = outgoing[2*(i-1)+1];

      for (kind = 0; kind < 3; kind = kind + 1) begin : g_kind
        localparam integer WIDTH = (kind == 1) ? HC_FOLD_TAG1_W :
                                   (kind == 2) ? HC_FOLD_TAG2_W : HC_FOLD_IDX_W;
        localparam integer BASE = (kind == 1) ? HC_FOLD_TAG1_LSB :
                                  (kind == 2) ? HC_FOLD_TAG2_LSB : HC_FOLD_IDX_LSB;
        localparam integer LSB = BASE + (i - 1) * WIDTH;
        localparam integer EXIT = LENGTH % WIDTH;

        wire [WIDTH-1:0] fold = folds[LSB+:WIDTH];
        wire [WIDTH-1:0] exit_first = {{(WIDTH - 1) {1'b0}}, out_first} << EXIT;
        wire [WIDTH-1:0] exit_second = {{(WIDTH - 1) {1'b0}}, out_second} << EXIT;

        // Outgoing bits first
        // Only the new bit at position 0 (and 1 after two pushes) waits for the
        // late push bits, the rest is ready from registers.
        wire [WIDTH-1:0] early_one = {fold[WIDTH-2:0], fold[WIDTH-1]} ^ exit_first;
        wire [WIDTH-1:0] early_two = {early_one[WIDTH-2:0], early_one[WIDTH-1]} ^ exit_second;

        wire [WIDTH-1:0] after_one = early_one ^ {{(WIDTH - 1) {1'b0}}, push_bits[0]};
        wire [WIDTH-1:0] after_two = early_two ^ {{(WIDTH - 2) {1'b0}}, push_bits[0], push_bits[1]};

        assign folds_next[LSB+:WIDTH] = push_count[1] ? after_two :
                                        push_count[0] ? after_one : fold;
      end
    end
  endgenerate

endmodule
