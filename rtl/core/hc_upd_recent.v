// Recent-row records of one training table, newest first
module hc_upd_recent #(
    parameter integer KEY_W   = 12,
    parameter integer DATA_W  = 77,
    parameter integer LOOKUPS = 4
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      push_valid,
    input  wire [         KEY_W-1:0] push_key,
    input  wire [        DATA_W-1:0] push_data,
    input  wire                      clear_valid,
    input  wire [         KEY_W-2:0] clear_row,
    input  wire [        DATA_W-1:0] clear_mask,
    input  wire [ LOOKUPS*KEY_W-1:0] lookup_key,
    output wire [       LOOKUPS-1:0] lookup_hit,
    output wire [LOOKUPS*DATA_W-1:0] lookup_data
);

  // The shared include defines every field of the block, most unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "hc_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DEPTH = HC_RECENT_ROWS;
  localparam integer CANDIDATES = DEPTH + 1;

  reg [       DEPTH-1:0] row_valid;
  reg [ DEPTH*KEY_W-1:0] row_key;
  reg [DEPTH*DATA_W-1:0] row_data;

  // Shift in accepted writes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_valid <= {DEPTH{1'b0}};
    end else if (push_valid) begin
      row_valid <= {row_valid[DEPTH-2:0], 1'b1};
    end
  end

  // Column clear
  // Only records held at the start of the cycle are cleared. The write pushed
  // in the same cycle keeps its bits, and the lookups below see the records
  // before the clear.
  wire [DEPTH*DATA_W-1:0] cleared_data;

  genvar held;
  generate
    for (held = 0; held < DEPTH; held = held + 1) begin : g_clear
      wire in_row = clear_valid & (row_key[held*KEY_W+1+:KEY_W-1] == clear_row);
      assign cleared_data[held*DATA_W+:DATA_W] = row_data[held*DATA_W+:DATA_W]
                                               & ~(clear_mask & {DATA_W{in_row}});
    end
  endgenerate

  always @(posedge clk) begin
    if (push_valid) begin
      row_key  <= {row_key[(DEPTH-1)*KEY_W-1:0], push_key};
      row_data <= {cleared_data[(DEPTH-1)*DATA_W-1:0], push_data};
    end else if (clear_valid) begin
      row_data <= cleared_data;
    end
  end

  // Lookups
  // The write being pushed this cycle is candidate 0, so a packet computed
  // now sees the packet accepted in the same cycle as the newest record.
  genvar port;
  genvar row;
  generate
    for (port = 0; port < LOOKUPS; port = port + 1) begin : g_lookup
      wire [            KEY_W-1:0] key = lookup_key[port*KEY_W+:KEY_W];
      wire [       CANDIDATES-1:0] match;
      wire [       CANDIDATES-1:0] newest;
      wire [CANDIDATES*DATA_W-1:0] masked;

      assign match[0] = push_valid & (push_key == key);
      assign masked[DATA_W-1:0] = push_data & {DATA_W{newest[0]}};

      // The oldest row is already shifted out when a push is in flight.
      for (row = 0; row < DEPTH; row = row + 1) begin : g_row
        wire visible = (row < DEPTH - 1) ? row_valid[row] : row_valid[row] & ~push_valid;
        assign match[row+1] = visible & (row_key[row*KEY_W+:KEY_W] == key);
        assign masked[(row+1)*DATA_W+:DATA_W] = row_data[row*DATA_W+:DATA_W] & {DATA_W{newest[row+1]}};
      end

      // Lowest set bit of the match vector
      assign newest = match & (~match + 1'b1);

      reg [DATA_W-1:0] selected;
      integer candidate;
      always @* begin
        selected = {DATA_W{1'b0}};
        for (candidate = 0; candidate < CANDIDATES; candidate = candidate + 1) begin
          selected = selected | masked[candidate*DATA_W+:DATA_W];
        end
      end

      assign lookup_hit[port] = |match;
      assign lookup_data[port*DATA_W+:DATA_W] = selected;
    end
  endgenerate

endmodule
