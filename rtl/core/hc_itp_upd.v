// Retire-time training of the indirect-target tables. A retired block becomes
// a packet of whole-row writes in t3, which also go into each table's last
// four recent-write records, and the packet enters a four-packet write buffer
// in t4 unless it is full. The buffer shares each table's write port with the
// aging sweep, and after reset the initialization sweep owns every port.

`include "hc_widths.vh"

module hc_itp_upd (
    input wire clk,
    input wire rst_n,

    // control
    input wire       ctrl_age_en,
    input wire [4:0] age_period,

    // record of the retired block, in t3
    input wire                        train_valid_t3,
    input wire [                 1:0] train_tid_t3,
    input wire                        train_rec_valid_t3,
    input wire [`HC_ITP_RECORD_W-1:0] train_record_t3,

    // outcome, in t3
    input wire                   oc_valid,
    input wire                   oc_ind,
    input wire                   oc_misp,
    input wire [`HC_VADDR_W-1:1] oc_target,

    // table write ports
    output wire [     `HC_ITP_TABLES-1:0] wr_en,
    output wire [  `HC_ITP_IDX_ALL_W-1:0] wr_row,
    output wire [`HC_ITP_ENTRY_ALL_W-1:0] wr_data,
    output wire [`HC_ITP_ENTRY_ALL_W-1:0] wr_mask,
    output wire [     `HC_ITP_TABLES-1:0] wr_age,
    output wire                           wr_init,

    // sweeps
    output wire init_busy,
    output wire age_busy,

    output wire [15:0] lfsr,

    // statistics
    output wire       stat_valid_t3,
    output wire [1:0] stat_tid_t3,
    output wire       stat_ind_t3,
    output wire       stat_misp_t3,
    output wire       stat_no_record_t3,
    output wire       stat_alloc_t3,
    output wire       stat_alloc_fail_t3,
    output wire       pkt_enqueue_t4,
    output wire       pkt_drop_t4
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hc_params.vh"
  `include "hc_itp_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TABLES = HC_ITP_TABLES;
  localparam integer IDX_W = HC_ITP_IDX_W;
  localparam integer ENTRY_W = HC_ITP_ENTRY_W;
  localparam integer ROWS_W = TABLES * IDX_W;
  localparam integer ENTRIES_W = TABLES * ENTRY_W;

  // The outcome only counts together with the record read two cycles earlier.
  wire                 train_t3 = train_valid_t3 & oc_valid;

  // t3 packet
  reg  [         15:0] lfsr_q;
  wire [   TABLES-1:0] recent_hit_t3;
  wire [ENTRIES_W-1:0] recent_entry_t3;
  wire [   TABLES-1:0] pkt_write_t3;
  wire [   ROWS_W-1:0] pkt_row_t3;
  wire [ENTRIES_W-1:0] pkt_entry_t3;
  wire                 alloc_attempt_t3;
  wire                 alloc_found_t3;

  hc_itp_upd_train u_train (
      .train_valid_t3    (train_t3),
      .train_tid_t3      (train_tid_t3),
      .train_rec_valid_t3(train_rec_valid_t3),
      .train_record_t3   (train_record_t3),
      .oc_ind            (oc_ind),
      .oc_misp           (oc_misp),
      .oc_target         (oc_target),
      .lfsr_choice       (lfsr_q[0]),
      .recent_hit_t3     (recent_hit_t3),
      .recent_entry_t3   (recent_entry_t3),
      .pkt_write_t3      (pkt_write_t3),
      .pkt_row_t3        (pkt_row_t3),
      .pkt_entry_t3      (pkt_entry_t3),
      .alloc_attempt_t3  (alloc_attempt_t3),
      .alloc_found_t3    (alloc_found_t3)
  );

  // Statistics
  assign stat_valid_t3      = train_t3;
  assign stat_tid_t3        = train_tid_t3;
  assign stat_ind_t3        = train_t3 & oc_ind;
  assign stat_misp_t3       = train_t3 & oc_misp;
  assign stat_no_record_t3  = train_t3 & ~train_rec_valid_t3;
  assign stat_alloc_t3      = alloc_attempt_t3 & alloc_found_t3;
  assign stat_alloc_fail_t3 = alloc_attempt_t3 & ~alloc_found_t3;

  // Allocation LFSR
  // It steps for every attempt in t3, before the packet can be dropped.
  wire [15:0] lfsr_step = {1'b0, lfsr_q[15:1]} ^ (lfsr_q[0] ? HC_ITP_LFSR_TAPS : 16'h0000);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lfsr_q <= HC_ITP_LFSR_SEED;
    end else if (alloc_attempt_t3) begin
      lfsr_q <= lfsr_step;
    end
  end

  assign lfsr = lfsr_q;

  // t4 packet
  reg [   TABLES-1:0] pkt_write_t4;
  reg [   ROWS_W-1:0] pkt_row_t4;
  reg [ENTRIES_W-1:0] pkt_entry_t4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pkt_write_t4 <= {TABLES{1'b0}};
    end else begin
      pkt_write_t4 <= pkt_write_t3;
    end
  end

  always @(posedge clk) begin
    if (|pkt_write_t3) begin
      pkt_row_t4   <= pkt_row_t3;
      pkt_entry_t4 <= pkt_entry_t3;
    end
  end

  // Enqueue or drop
  wire wbuf_full;
  wire packet_t4 = |pkt_write_t4;

  assign pkt_enqueue_t4 = packet_t4 & ~wbuf_full;
  assign pkt_drop_t4    = packet_t4 & wbuf_full;

  // Initialization sweep
  reg             init_active;
  reg [IDX_W-1:0] init_row;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_active <= 1'b1;
      init_row    <= {IDX_W{1'b0}};
    end else if (init_active) begin
      init_row <= init_row + 1'b1;
      if (init_row == HC_ITP_SWEEP_ROWS[IDX_W-1:0] - 1'b1) begin
        init_active <= 1'b0;
      end
    end
  end

  assign init_busy = init_active;

  // The sweep flops reset to busy so that STATUS shows the sweep from reset,
  // but the RAMs must see no write until the internal reset is released.
  wire                 init_write = init_active & rst_n;

  // Write buffer and aging sweep
  wire [   TABLES-1:0] age_request;
  wire [   TABLES-1:0] age_grant;
  wire [   ROWS_W-1:0] age_row;
  wire [   TABLES-1:0] buffer_grant;
  wire [   ROWS_W-1:0] buffer_row;
  wire [ENTRIES_W-1:0] buffer_entry;

  hc_itp_upd_wbuf u_wbuf (
      .clk         (clk),
      .rst_n       (rst_n),
      .issue_enable(~init_active),
      .enq_valid   (pkt_enqueue_t4),
      .enq_write   (pkt_write_t4),
      .enq_row     (pkt_row_t4),
      .enq_entry   (pkt_entry_t4),
      .age_request (age_request),
      .full        (wbuf_full),
      .buffer_grant(buffer_grant),
      .buffer_row  (buffer_row),
      .buffer_entry(buffer_entry),
      .age_grant   (age_grant)
  );

  hc_itp_upd_age u_age (
      .clk        (clk),
      .rst_n      (rst_n),
      .ctrl_age_en(ctrl_age_en),
      .age_period (age_period),
      .count_valid(train_t3 & oc_ind),
      .init_busy  (init_active),
      .age_grant  (age_grant),
      .age_request(age_request),
      .age_row    (age_row),
      .age_busy   (age_busy)
  );

  // Recent-write records and table write ports
  genvar table_index;
  generate
    for (table_index = 0; table_index < TABLES; table_index = table_index + 1) begin : g_table
      wire [  IDX_W-1:0] row = pkt_row_t3[table_index*IDX_W+:IDX_W];
      wire [  IDX_W-1:0] sweep_row = age_row[table_index*IDX_W+:IDX_W];
      wire               buffer_write = buffer_grant[table_index];
      wire [ENTRY_W-1:0] age_mask = {{(ENTRY_W - 1) {1'b0}}, 1'b1} << HC_IE_U_BIT;

      hc_itp_upd_recent u_recent (
          .clk         (clk),
          .rst_n       (rst_n),
          .push_valid  (pkt_write_t3[table_index]),
          .push_row    (row),
          .push_entry  (pkt_entry_t3[table_index*ENTRY_W+:ENTRY_W]),
          .clear_valid (age_grant[table_index]),
          .clear_row   (sweep_row),
          .lookup_row  (row),
          .lookup_hit  (recent_hit_t3[table_index]),
          .lookup_entry(recent_entry_t3[table_index*ENTRY_W+:ENTRY_W])
      );

      assign wr_en[table_index] = init_active ? init_write : buffer_write | age_grant[table_index];
      assign wr_age[table_index] = age_grant[table_index];
      assign wr_row[table_index*IDX_W+:IDX_W] = init_active ? init_row
          : buffer_write ? buffer_row[table_index*IDX_W+:IDX_W] : sweep_row;
      assign wr_data[table_index*ENTRY_W+:ENTRY_W] = buffer_write
          ? buffer_entry[table_index*ENTRY_W+:ENTRY_W] : {ENTRY_W{1'b0}};
      assign wr_mask[table_index*ENTRY_W+:ENTRY_W] = (init_active | buffer_write)
          ? {ENTRY_W{1'b1}} : age_mask;
    end
  endgenerate

  assign wr_init = init_write;

endmodule
