// Recent-write records of one indirect-target table, newest first

`include "hc_widths.vh"

module hc_itp_upd_recent (
    input wire clk,
    input wire rst_n,

    input wire                       push_valid,
    input wire [  `HC_ITP_IDX_W-1:0] push_row,
    input wire [`HC_ITP_ENTRY_W-1:0] push_entry,

    input wire                     clear_valid,
    input wire [`HC_ITP_IDX_W-1:0] clear_row,

    input  wire [  `HC_ITP_IDX_W-1:0] lookup_row,
    output wire                       lookup_hit,
    output wire [`HC_ITP_ENTRY_W-1:0] lookup_entry
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hc_params.vh"
  `include "hc_itp_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DEPTH = HC_ITP_RECENT;
  localparam integer ROW_W = HC_ITP_IDX_W;
  localparam integer ENTRY_W = HC_ITP_ENTRY_W;

  reg  [        DEPTH-1:0] record_valid;
  reg  [  DEPTH*ROW_W-1:0] record_row;
  reg  [DEPTH*ENTRY_W-1:0] record_entry;

  // Sweep clear
  // Only records held at the start of the cycle lose their u bit. The record
  // pushed in the same cycle keeps it, and the lookup sees the held values.
  wire [DEPTH*ENTRY_W-1:0] cleared_entry;

  genvar held;
  generate
    for (held = 0; held < DEPTH; held = held + 1) begin : g_clear
      wire in_row = clear_valid & (record_row[held*ROW_W+:ROW_W] == clear_row);
      wire [ENTRY_W-1:0] entry = record_entry[held*ENTRY_W+:ENTRY_W];

      assign cleared_entry[held*ENTRY_W+:ENTRY_W] = {
        entry[HC_IE_U_BIT] & ~in_row, entry[HC_IE_U_BIT-1:0]
      };
    end
  endgenerate

  // Push
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_valid <= {DEPTH{1'b0}};
    end else if (push_valid) begin
      record_valid <= {record_valid[DEPTH-2:0], 1'b1};
    end
  end

  always @(posedge clk) begin
    if (push_valid) begin
      record_row   <= {record_row[(DEPTH-1)*ROW_W-1:0], push_row};
      record_entry <= {cleared_entry[(DEPTH-1)*ENTRY_W-1:0], push_entry};
    end else if (clear_valid) begin
      record_entry <= cleared_entry;
    end
  end

  // Newest record of the row
  wire [DEPTH-1:0] match;
  wire [DEPTH-1:0] newest;

  generate
    for (held = 0; held < DEPTH; held = held + 1) begin : g_match
      assign match[held] = record_valid[held] & (record_row[held*ROW_W+:ROW_W] == lookup_row);
    end
  endgenerate

  assign newest = match & (~match + 1'b1);

  reg [ENTRY_W-1:0] selected;
  integer candidate;

  always @* begin
    selected = {ENTRY_W{1'b0}};
    for (candidate = 0; candidate < DEPTH; candidate = candidate + 1) begin
      selected = selected | (record_entry[candidate*ENTRY_W+:ENTRY_W] & {ENTRY_W{newest[candidate]}});
    end
  end

  assign lookup_hit   = |match;
  assign lookup_entry = selected;

endmodule
