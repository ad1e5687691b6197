// Useful-bit aging of the tagged tables. We count retired conditional
// branches, and every 2^AGE_PERIOD of them start a sweep that clears one u
// column (bit 7, then bit 6 on the next sweep) in every row of the seven
// tables. Each table walks its own row pointer and asks the write buffer for
// the table's port, which it shares with the buffered writes.

`include "hc_widths.vh"

module hc_upd_age (
    input wire clk,
    input wire rst_n,

    input wire       ctrl_age_en,
    input wire [4:0] age_period,
    input wire       stat_valid,
    input wire [1:0] stat_cond,

    input wire [6:0] age_grant,

    output wire [                   6:0] age_request,
    output wire [`HC_TAGE_ROW_ALL_W-1:0] age_wr_row,
    output wire [  `HC_TAGE_ENTRY_W-1:0] age_entry_mask,
    output wire                          age_busy
);

  // The shared include defines every field of the block, most unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "hc_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TABLES = HC_TAGE_TABLES;
  localparam integer ROW_W = HC_TAGE_ROW_W;
  localparam integer COUNT_W = 32;

  // Retired conditional branches
  // The count is compared against the period after this block's branches
  // are added, and only when the block adds to it.
  reg  [COUNT_W-1:0] branch_count;
  wire [COUNT_W-1:0] branch_count_next = branch_count + {{(COUNT_W - 2) {1'b0}}, stat_cond};
  wire [COUNT_W-1:0] period_limit = {{(COUNT_W - 1) {1'b0}}, 1'b1} << age_period;
  wire               counting = ctrl_age_en & stat_valid & (|stat_cond);
  wire               period_reached = counting & (branch_count_next >= period_limit);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      branch_count <= {COUNT_W{1'b0}};
    end else if (period_reached) begin
      branch_count <= {COUNT_W{1'b0}};
    end else if (counting) begin
      branch_count <= branch_count_next;
    end
  end

  // Sweep state
  reg                     sweep_active;
  reg                     column_low;
  reg  [      TABLES-1:0] table_done;
  reg  [TABLES*ROW_W-1:0] row_pointer;
  wire [      TABLES-1:0] row_go;
  wire [      TABLES-1:0] row_last;
  wire                    sweep_start = period_reached & ~sweep_active;
  wire                    sweep_end = sweep_active & (&(table_done | (row_go & row_last)));

  genvar table_index;
  generate
    for (table_index = 0; table_index < TABLES; table_index = table_index + 1) begin : g_table
      wire [ROW_W-1:0] pointer = row_pointer[table_index*ROW_W+:ROW_W];

      assign age_request[table_index] = sweep_active & ~table_done[table_index];
      assign row_go[table_index] = age_grant[table_index];
      assign row_last[table_index] = &pointer;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          row_pointer[table_index*ROW_W+:ROW_W] <= {ROW_W{1'b0}};
          table_done[table_index] <= 1'b0;
        end else if (sweep_start) begin
          row_pointer[table_index*ROW_W+:ROW_W] <= {ROW_W{1'b0}};
          table_done[table_index] <= 1'b0;
        end else if (row_go[table_index]) begin
          row_pointer[table_index*ROW_W+:ROW_W] <= pointer + 1'b1;
          table_done[table_index] <= row_last[table_index];
        end
      end
    end
  endgenerate

  // The first sweep after reset takes the high u bit.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_active <= 1'b0;
      column_low   <= 1'b0;
    end else if (sweep_start) begin
      sweep_active <= 1'b1;
    end else if (sweep_end) begin
      sweep_active <= 1'b0;
      column_low   <= ~column_low;
    end
  end

  // Write ports
  wire [HC_TAGE_ENTRY_W-1:0] column_mask = {{(HC_TAGE_ENTRY_W - HC_TAGE_U_W) {1'b0}}, ~column_low, column_low}
                                           << HC_TE_U_LSB;

  assign age_wr_row     = row_pointer;
  assign age_entry_mask = column_mask;
  assign age_busy       = sweep_active;

endmodule
