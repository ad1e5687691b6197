// Table write ports against s0 reads, write-buffer events and the initialization sweep

// rst_n both resets the checker state and disables the properties
/* verilator lint_off SYNCASYNCNET */
module hc_chk_tables (
    input logic clk,
    input logic rst_n,
    input logic ports_open,

    input logic       btb_rd_en,
    input logic [9:0] btb_rd_row,
    input logic       bim_rd_en,
    input logic [8:0] bim_rd_row,

    input logic [ 3:0] btb_wr_en,
    input logic [ 9:0] btb_wr_row,
    input logic [76:0] btb_wr_data,
    input logic [76:0] btb_wr_mask,
    input logic        bim_wr_en,
    input logic [ 8:0] bim_wr_row,
    input logic [63:0] bim_wr_data,
    input logic [63:0] bim_wr_mask,

    input logic         tage_rd_en,
    input logic [ 69:0] tage_rd_row,
    input logic [  6:0] tage_wr_en,
    input logic [ 69:0] tage_wr_row,
    input logic [307:0] tage_wr_data,
    input logic [307:0] tage_wr_mask,
    input logic [  6:0] tage_wr_age,
    input logic         age_busy,

    input logic pkt_enqueue,
    input logic pkt_drop,
    input logic sweep_busy
);

  // Each checker reads only a few of the shared parameters
  /* verilator lint_off UNUSEDPARAM */
  `include "hc_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam logic [63:0] BIM_SWEEP_VALUE = {(HC_BIM_DATA_W / 2) {HC_CTR2_INIT}};
  localparam logic [43:0] TAGE_SWEEP_VALUE = {HC_TE_INIT, HC_TE_INIT};
  localparam integer U_HIGH_BIT = HC_TE_U_LSB + 1;

  // Sweep progress since the last reset
  logic [10:0] sweep_count;
  logic        sweep_before;
  logic        sweep_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_count  <= '0;
      sweep_before <= 1'b0;
      sweep_done   <= 1'b0;
    end else begin
      sweep_before <= sweep_busy;
      if (sweep_busy) sweep_count <= sweep_count + 11'd1;
      if (sweep_before && !sweep_busy) sweep_done <= 1'b1;
    end
  end

  // Reads against writes
  btb_write_not_read_row :
  assert property (@(posedge clk) disable iff (!rst_n)
    !sweep_busy && btb_rd_en && |btb_wr_en |-> btb_wr_row != btb_rd_row)
  else $error("%m: BTB set %0d written while s0 reads it", btb_wr_row);

  bim_write_not_read_row :
  assert property (@(posedge clk) disable iff (!rst_n)
    !sweep_busy && bim_rd_en && bim_wr_en |-> bim_wr_row != bim_rd_row)
  else $error("%m: bimodal row %0d written while s0 reads it", bim_wr_row);

  // Aging clears the high useful bit first, then the low one, in turn. A sweep ends with
  // row 1,023 of every table, which also covers a sweep that starts right after another.
  logic [6:0] age_done;
  logic [6:0] age_done_next;
  logic       age_high;

  always_comb begin
    age_done_next = age_done;
    for (int k = 0; k < 7; k++)
      if (tage_wr_en[k] && tage_wr_age[k] && &tage_wr_row[10*k+:10]) age_done_next[k] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_done <= '0;
      age_high <= 1'b1;
    end else if (&age_done_next) begin
      age_done <= '0;
      age_high <= !age_high;
    end else begin
      age_done <= age_done_next;
    end
  end

  wire [43:0] age_mask = 44'd1 << (age_high ? U_HIGH_BIT : HC_TE_U_LSB) |
                         44'd1 << ((age_high ? U_HIGH_BIT : HC_TE_U_LSB) + HC_TAGE_ENTRY_W);

  genvar i;
  generate
    for (i = 0; i < 7; i = i + 1) begin : g_table
      wire [ 9:0] rd_row = tage_rd_row[10*i+:10];
      wire [ 9:0] wr_row = tage_wr_row[10*i+:10];
      wire [43:0] wr_data = tage_wr_data[44*i+:44];
      wire [43:0] wr_mask = tage_wr_mask[44*i+:44];

      tage_write_not_read_row :
      assert property (@(posedge clk) disable iff (!rst_n)
        !sweep_busy && tage_rd_en && tage_wr_en[i] |-> wr_row != rd_row)
      else $error("%m: T%0d row %0d written while s1 reads it", i + 1, wr_row);

      sweep_tage_write :
      assert property (@(posedge clk) disable iff (!rst_n)
        sweep_busy |-> tage_wr_en[i] && !tage_wr_age[i] && wr_row == sweep_count[9:0] && &wr_mask &&
                       wr_data == TAGE_SWEEP_VALUE)
      else $error("%m: sweep cycle %0d T%0d write is not the sweep write", sweep_count, i + 1);

      aging_write_form :
      assert property (@(posedge clk) disable iff (!rst_n)
        tage_wr_en[i] && tage_wr_age[i] |-> age_busy && !sweep_busy && wr_data == '0 &&
                                             wr_mask == age_mask)
      else
        $error(
            "%m: T%0d aging write to row %0d with mask %h, expected %h", i + 1, wr_row, wr_mask, age_mask
        );
    end
  endgenerate

  // Write buffer
  packet_enqueue_or_drop :
  assert property (@(posedge clk) disable iff (!rst_n) !(pkt_enqueue && pkt_drop))
  else $error("%m: training packet enqueued and dropped in one cycle");

  no_packet_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_busy |-> !pkt_enqueue && !pkt_drop)
  else $error("%m: training packet during the initialization sweep");

  // Initialization sweep
  sweep_started :
  assert property (@(posedge clk) disable iff (!rst_n) ports_open |-> sweep_busy || sweep_count != '0)
  else $error("%m: ports open before the initialization sweep started");

  sweep_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
    sweep_busy |-> sweep_count < 11'(HC_SWEEP_ROWS))
  else $error("%m: initialization sweep busy for more than %0d cycles", HC_SWEEP_ROWS);

  sweep_length_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
    sweep_before && !sweep_busy |-> sweep_count == 11'(HC_SWEEP_ROWS))
  else $error("%m: initialization sweep ended after %0d cycles", sweep_count);

  sweep_once :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_done |-> !sweep_busy)
  else $error("%m: initialization sweep restarted without a reset");

  sweep_btb_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    sweep_busy |-> btb_wr_en == 4'hF && btb_wr_row == sweep_count[9:0] &&
                   &btb_wr_mask && btb_wr_data == '0)
  else
    $error(
        "%m: sweep cycle %0d BTB write en %h row %0d is not the sweep write",
        sweep_count,
        btb_wr_en,
        btb_wr_row
    );

  sweep_bim_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    sweep_busy |-> (sweep_count < 11'(HC_BIM_ROWS)) ?
        (bim_wr_en && bim_wr_row == sweep_count[8:0] && &bim_wr_mask &&
         bim_wr_data == BIM_SWEEP_VALUE) : !bim_wr_en)
  else
    $error(
        "%m: sweep cycle %0d bimodal write en %b row %0d is not the sweep write",
        sweep_count,
        bim_wr_en,
        bim_wr_row
    );

endmodule

/* verilator lint_on SYNCASYNCNET */
