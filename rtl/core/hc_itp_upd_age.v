// Useful-bit aging of the indirect-target tables. We count trainings of
// executed indirect branches, and every 2^AGE_PERIOD of them start a sweep
// that clears u in every row of the five tables. Each table walks its own row
// pointer and asks the write buffer for the table's port.

`include "hc_widths.vh"

module hc_itp_upd_age (
    input wire clk,
    input wire rst_n,

    input wire       ctrl_age_en,
    input wire [4:0] age_period,
    input wire       count_valid,
    input wire       init_busy,

    input wire [`HC_ITP_TABLES-1:0] age_grant,

    output wire [   `HC_ITP_TABLES-1:0] age_request,
    output wire [`HC_ITP_IDX_ALL_W-1:0] age_row,
    output wire                         age_busy
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hc_params.vh"
  `include "hc_itp_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TABLES = HC_ITP_TABLES;
  localparam integer ROW_W = HC_ITP_IDX_W;
  localparam integer COUNT_W = 32;

  // Aging count
  // The limit can drop below the count when AGE_PERIOD is lowered, so the
  // next counted training then reaches it.
  reg  [COUNT_W-1:0] age_count;
  wire [COUNT_W-1:0] age_count_next = age_count + 1'b1;
  wire [COUNT_W-1:0] period_limit = {{(COUNT_W - 1) {1'b0}}, 1'b1} << age_period;
  wire               counting = ctrl_age_en & count_valid;
  wire               period_reached = counting & (age_count_next >= period_limit);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_count <= {COUNT_W{1'b0}};
    end else if (period_reached) begin
      age_count <= {COUNT_W{1'b0}};
    end else if (counting) begin
      age_count <= age_count_next;
    end
  end

  // Sweep state
  reg                     sweep_active;
  reg  [      TABLES-1:0] table_done;
  reg  [TABLES*ROW_W-1:0] row_pointer;
  wire [      TABLES-1:0] row_last;
  wire                    sweep_start = period_reached & ~sweep_active & ~init_busy;
  wire                    sweep_end = sweep_active & (&(table_done | (age_grant & row_last)));

  genvar table_index;
  generate
    for (table_index = 0; table_index < TABLES; table_index = table_index + 1) begin : g_table
      wire [ROW_W-1:0] pointer = row_pointer[table_index*ROW_W+:ROW_W];

      assign age_request[table_index] = sweep_active & ~table_done[table_index];
      assign row_last[table_index] = &pointer;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          row_pointer[table_index*ROW_W+:ROW_W] <= {ROW_W{1'b0}};
          table_done[table_index] <= 1'b0;
        end else if (sweep_start) begin
          row_pointer[table_index*ROW_W+:ROW_W] <= {ROW_W{1'b0}};
          table_done[table_index] <= 1'b0;
        end else if (age_grant[table_index]) begin
          row_pointer[table_index*ROW_W+:ROW_W] <= pointer + 1'b1;
          table_done[table_index] <= row_last[table_index];
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_active <= 1'b0;
    end else if (sweep_start) begin
      sweep_active <= 1'b1;
    end else if (sweep_end) begin
      sweep_active <= 1'b0;
    end
  end

  assign age_row  = row_pointer;
  assign age_busy = sweep_active;

endmodule
