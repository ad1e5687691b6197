// Lowest set bit of the FTQ free bitmap, in two levels of eight
module hc_ftq_first_free #(
    parameter integer ENTRIES = 64,
    parameter integer IDX_W   = 6
) (
    input  wire [ENTRIES-1:0] free,
    output wire               any,
    output wire [  IDX_W-1:0] index
);

  // ENTRIES is a multiple of eight, at most 64
  localparam integer GROUPS = ENTRIES / 8;

  function [2:0] lowest8;
    input [7:0] bits;
    begin
      casez (bits)
        8'b???????1: lowest8 = 3'd0;
        8'b??????10: lowest8 = 3'd1;
        8'b?????100: lowest8 = 3'd2;
        8'b????1000: lowest8 = 3'd3;
        8'b???10000: lowest8 = 3'd4;
        8'b??100000: lowest8 = 3'd5;
        8'b?1000000: lowest8 = 3'd6;
        default:     lowest8 = 3'd7;
      endcase
    end
  endfunction

  // Group summaries and per-group encodings
  wire [ 7:0] group_any;
  wire [23:0] group_low;

  genvar g;
  generate
    for (g = 0; g < 8; g = g + 1) begin : g_group
      if (g < GROUPS) begin : g_used
        assign group_any[g]      = |free[8*g+:8];
        assign group_low[3*g+:3] = lowest8(free[8*g+:8]);
      end else begin : g_unused
        assign group_any[g]      = 1'b0;
        assign group_low[3*g+:3] = 3'd0;
      end
    end
  endgenerate

  // Pick the group, then the bit inside it
  wire [2:0] group = lowest8(group_any);
  wire [5:0] lowest = {group, group_low[3*group+:3]};

  assign any   = |group_any;
  assign index = lowest[IDX_W-1:0];

endmodule
