// Retire-time training of the BTB, the bimodal base and the seven tagged
// tables. A retired block becomes a packet of at most one masked write per
// table in u2, starting from the newest of the last eight accepted writes to
// its rows, and enters a four-packet write buffer in u3 unless the buffer is
// full. The buffer shares each tagged port with the aging sweep, and after
// reset the initialization sweep owns every port.
module hc_upd (
    input wire clk,
    input wire rst_n,

    // retired block from the FTQ, in u2
    input wire         train_valid_u2,
    input wire [  1:0] train_tid_u2,
    input wire [  4:0] train_count_u2,
    input wire [475:0] train_snap_u2,
    input wire [  1:0] train_resolved_u2,
    input wire [  1:0] train_taken_u2,
    input wire         train_cut_valid_u2,
    input wire [  3:0] train_cut_offset_u2,
    input wire         train_cut_incl_u2,
    input wire         train_rec_valid_u2,
    input wire [ 57:0] train_rec_u2,

    // control
    input wire       ctrl_age_en,
    input wire [4:0] age_period,

    // rows read by the prediction this cycle
    input wire        btb_rd_en_s0,
    input wire [ 9:0] btb_rd_row_s0,
    input wire        bim_rd_en_s0,
    input wire [ 8:0] bim_rd_row_s0,
    input wire        tage_rd_en_s1,
    input wire [69:0] tage_rd_row_s1,

    // table write ports
    output wire [  3:0] btb_wr_en,
    output wire [  9:0] btb_wr_row,
    output wire [ 76:0] btb_wr_data,
    output wire [ 76:0] btb_wr_mask,
    output wire         bim_wr_en,
    output wire [  8:0] bim_wr_row,
    output wire [ 63:0] bim_wr_data,
    output wire [ 63:0] bim_wr_mask,
    output wire [  6:0] tage_wr_en,
    output wire [ 69:0] tage_wr_row,
    output wire [307:0] tage_wr_data,
    output wire [307:0] tage_wr_mask,
    output wire [  6:0] tage_wr_age,

    // sweeps
    output wire sweep_busy,
    output wire age_busy,

    // use-alternate counters, four bits per thread
    output wire [15:0] usealt_ctr,

    // write wait bound
    output wire grant_stall,
    output wire wait_blocked,

    // statistics, in u2
    output wire       stat_valid,
    output wire [1:0] stat_tid,
    output wire [4:0] stat_instr,
    output wire [1:0] stat_cond,
    output wire       stat_misp,

    // write buffer events, in u3
    output wire pkt_enqueue,
    output wire pkt_drop
);

  // The shared include defines every field of the block, most unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "hc_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TABLES = HC_TAGE_TABLES;
  localparam integer IDX_W = HC_TAGE_IDX_W;
  localparam integer ROW_W = HC_TAGE_ROW_W;
  localparam integer ENTRY_W = HC_TAGE_ENTRY_W;
  localparam integer DATA_W = HC_TAGE_DATA_W;

  // u2 packet
  wire [              HC_BTB_SET_W-1:0] btb_set_u2;
  wire [              HC_BIM_IDX_W-1:0] bim_idx_u2;
  wire [               HC_BTB_WAYS-1:0] recent_btb_hit_u2;
  wire [HC_BTB_WAYS*HC_BTB_ENTRY_W-1:0] recent_btb_entry_u2;
  wire                                  recent_bim_hit_u2;
  wire [            HC_BIM_ENTRY_W-1:0] recent_bim_entry_u2;

  reg  [                          15:0] lfsr;
  wire                                  btb_valid_u2;
  wire [                           1:0] btb_way_u2;
  wire [            HC_BTB_ENTRY_W-1:0] btb_entry_u2;
  wire [            HC_BTB_ENTRY_W-1:0] btb_mask_u2;
  wire                                  btb_alloc_u2;
  wire                                  bim_valid_u2;
  wire [            HC_BIM_ENTRY_W-1:0] bim_entry_u2;
  wire [                  HC_SLOTS-1:0] bim_changed_u2;
  wire [                           1:0] stat_cond_u2;
  wire                                  stat_misp_u2;
  wire                                  bim_step_en_u2;

  hc_upd_pkt u_pkt (
      .train_valid_u2     (train_valid_u2),
      .train_tid_u2       (train_tid_u2),
      .train_snap_u2      (train_snap_u2),
      .train_resolved_u2  (train_resolved_u2),
      .train_taken_u2     (train_taken_u2),
      .train_cut_valid_u2 (train_cut_valid_u2),
      .train_cut_offset_u2(train_cut_offset_u2),
      .train_cut_incl_u2  (train_cut_incl_u2),
      .train_rec_valid_u2 (train_rec_valid_u2),
      .train_rec_u2       (train_rec_u2),
      .lfsr_way_u2        (lfsr[1:0]),
      .bim_step_en_u2     (bim_step_en_u2),
      .btb_set_u2         (btb_set_u2),
      .bim_idx_u2         (bim_idx_u2),
      .recent_btb_hit_u2  (recent_btb_hit_u2),
      .recent_btb_entry_u2(recent_btb_entry_u2),
      .recent_bim_hit_u2  (recent_bim_hit_u2),
      .recent_bim_entry_u2(recent_bim_entry_u2),
      .btb_valid_u2       (btb_valid_u2),
      .btb_way_u2         (btb_way_u2),
      .btb_entry_u2       (btb_entry_u2),
      .btb_mask_u2        (btb_mask_u2),
      .btb_alloc_u2       (btb_alloc_u2),
      .bim_valid_u2       (bim_valid_u2),
      .bim_entry_u2       (bim_entry_u2),
      .bim_changed_u2     (bim_changed_u2),
      .stat_cond_u2       (stat_cond_u2),
      .stat_misp_u2       (stat_misp_u2)
  );

  // u2 tagged packet
  reg  [HC_THREADS*HC_USEALT_W-1:0] usealt;
  wire [          TABLES*IDX_W-1:0] tage_idx_u2;
  wire [                TABLES-1:0] recent_tage_hit_u2;
  wire [        TABLES*ENTRY_W-1:0] recent_tage_entry_u2;
  wire [                TABLES-1:0] tage_valid_u2;
  wire [        TABLES*ENTRY_W-1:0] tage_entry_u2;
  wire [        TABLES*ENTRY_W-1:0] tage_mask_u2;
  wire                              usealt_wr_u2;
  wire [           HC_USEALT_W-1:0] usealt_value_u2;
  wire                              alloc_attempt_u2;

  hc_upd_tage u_tage (
      .train_valid_u2     (train_valid_u2),
      .train_tid_u2       (train_tid_u2),
      .train_snap_u2      (train_snap_u2),
      .train_resolved_u2  (train_resolved_u2),
      .train_taken_u2     (train_taken_u2),
      .train_cut_valid_u2 (train_cut_valid_u2),
      .train_cut_offset_u2(train_cut_offset_u2),
      .train_cut_incl_u2  (train_cut_incl_u2),
      .lfsr_u2            (lfsr),
      .usealt_ctr         (usealt),
      .tage_idx_u2        (tage_idx_u2),
      .recent_hit_u2      (recent_tage_hit_u2),
      .recent_entry_u2    (recent_tage_entry_u2),
      .tage_wr_valid_u2   (tage_valid_u2),
      .tage_wr_entry_u2   (tage_entry_u2),
      .tage_wr_mask_u2    (tage_mask_u2),
      .usealt_wr_u2       (usealt_wr_u2),
      .usealt_value_u2    (usealt_value_u2),
      .alloc_attempt_u2   (alloc_attempt_u2),
      .bim_step_en_u2     (bim_step_en_u2)
  );

  // Statistics
  assign stat_valid = train_valid_u2;
  assign stat_tid   = train_tid_u2;
  assign stat_instr = train_count_u2;
  assign stat_cond  = stat_cond_u2;
  assign stat_misp  = stat_misp_u2;

  // Use-alternate counters
  // They change at the end of u2, so a block in s2 in the next cycle reads
  // the new value.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      usealt <= {HC_THREADS{HC_USEALT_RESET}};
    end else if (usealt_wr_u2) begin
      usealt[train_tid_u2*HC_USEALT_W+:HC_USEALT_W] <= usealt_value_u2;
    end
  end

  assign usealt_ctr = usealt;

  // u3 packet
  reg                      train_valid_u3;
  reg                      btb_valid_u3;
  reg                      bim_valid_u3;
  reg [        TABLES-1:0] tage_valid_u3;
  reg [  HC_BTB_SET_W-1:0] btb_set_u3;
  reg [               1:0] btb_way_u3;
  reg [HC_BTB_ENTRY_W-1:0] btb_entry_u3;
  reg [HC_BTB_ENTRY_W-1:0] btb_mask_u3;
  reg [  HC_BIM_IDX_W-1:0] bim_idx_u3;
  reg [HC_BIM_ENTRY_W-1:0] bim_entry_u3;
  reg [      HC_SLOTS-1:0] bim_changed_u3;
  reg [  TABLES*IDX_W-1:0] tage_idx_u3;
  reg [TABLES*ENTRY_W-1:0] tage_entry_u3;
  reg [TABLES*ENTRY_W-1:0] tage_mask_u3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      train_valid_u3 <= 1'b0;
      btb_valid_u3   <= 1'b0;
      bim_valid_u3   <= 1'b0;
      tage_valid_u3  <= {TABLES{1'b0}};
    end else begin
      train_valid_u3 <= train_valid_u2;
      btb_valid_u3   <= btb_valid_u2;
      bim_valid_u3   <= bim_valid_u2;
      tage_valid_u3  <= tage_valid_u2;
    end
  end

  always @(posedge clk) begin
    btb_set_u3     <= btb_set_u2;
    btb_way_u3     <= btb_way_u2;
    btb_entry_u3   <= btb_entry_u2;
    btb_mask_u3    <= btb_mask_u2;
    bim_idx_u3     <= bim_idx_u2;
    bim_entry_u3   <= bim_entry_u2;
    bim_changed_u3 <= bim_changed_u2;
    tage_idx_u3    <= tage_idx_u2;
    tage_entry_u3  <= tage_entry_u2;
    tage_mask_u3   <= tage_mask_u2;
  end

  // Enqueue or drop
  // We gate every push with a u3 flop of the train valid. The table valids
  // come from snapshot words that may not have been written since reset,
  // and synthesis can fold the u2 train valid into their compares, where a 0
  // no longer masks unknown read data in a gate-level run.
  wire [       2:0] wbuf_count;
  wire              wbuf_full = wbuf_count == HC_WBUF_PACKETS[2:0];
  wire              push_btb_u3 = train_valid_u3 & btb_valid_u3;
  wire              push_bim_u3 = train_valid_u3 & bim_valid_u3;
  wire [TABLES-1:0] push_tage_u3 = {TABLES{train_valid_u3}} & tage_valid_u3;
  wire              packet_u3 = push_btb_u3 | push_bim_u3 | (|push_tage_u3);

  assign pkt_enqueue = packet_u3 & ~wbuf_full;
  assign pkt_drop    = packet_u3 & wbuf_full;

  // Recent rows
  hc_upd_recent #(
      .KEY_W  (HC_BTB_SET_W + 2),
      .DATA_W (HC_BTB_ENTRY_W),
      .LOOKUPS(HC_BTB_WAYS)
  ) u_btb_recent (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_valid (pkt_enqueue & push_btb_u3),
      .push_key   ({btb_set_u3, btb_way_u3}),
      .push_data  (btb_entry_u3),
      .clear_valid(1'b0),
      .clear_row  ({(HC_BTB_SET_W + 1) {1'b0}}),
      .clear_mask ({HC_BTB_ENTRY_W{1'b0}}),
      .lookup_key ({btb_set_u2, 2'd3, btb_set_u2, 2'd2, btb_set_u2, 2'd1, btb_set_u2, 2'd0}),
      .lookup_hit (recent_btb_hit_u2),
      .lookup_data(recent_btb_entry_u2)
  );

  hc_upd_recent #(
      .KEY_W  (HC_BIM_IDX_W),
      .DATA_W (HC_BIM_ENTRY_W),
      .LOOKUPS(1)
  ) u_bim_recent (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_valid (pkt_enqueue & push_bim_u3),
      .push_key   (bim_idx_u3),
      .push_data  (bim_entry_u3),
      .clear_valid(1'b0),
      .clear_row  ({(HC_BIM_IDX_W - 1) {1'b0}}),
      .clear_mask ({HC_BIM_ENTRY_W{1'b0}}),
      .lookup_key (bim_idx_u2),
      .lookup_hit (recent_bim_hit_u2),
      .lookup_data(recent_bim_entry_u2)
  );

  wire [      TABLES-1:0] age_go;
  wire [TABLES*ROW_W-1:0] age_row;
  wire [     ENTRY_W-1:0] age_entry_mask;

  genvar table_index;
  generate
    for (table_index = 0; table_index < TABLES; table_index = table_index + 1) begin : g_recent
      hc_upd_recent #(
          .KEY_W  (IDX_W),
          .DATA_W (ENTRY_W),
          .LOOKUPS(1)
      ) u_tage_recent (
          .clk        (clk),
          .rst_n      (rst_n),
          .push_valid (pkt_enqueue & push_tage_u3[table_index]),
          .push_key   (tage_idx_u3[table_index*IDX_W+:IDX_W]),
          .push_data  (tage_entry_u3[table_index*ENTRY_W+:ENTRY_W]),
          .clear_valid(age_go[table_index]),
          .clear_row  (age_row[table_index*ROW_W+:ROW_W]),
          .clear_mask (age_entry_mask),
          .lookup_key (tage_idx_u2[table_index*IDX_W+:IDX_W]),
          .lookup_hit (recent_tage_hit_u2[table_index]),
          .lookup_data(recent_tage_entry_u2[table_index*ENTRY_W+:ENTRY_W])
      );
    end
  endgenerate

  // Allocation LFSR
  // It steps for every allocation computed in u2, so a packet dropped later
  // in u3 has still moved it.
  wire [15:0] lfsr_step = {1'b0, lfsr[15:1]} ^ (lfsr[0] ? HC_LFSR_TAPS : 16'h0000);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lfsr <= HC_LFSR_SEED;
    end else if (btb_alloc_u2 | alloc_attempt_u2) begin
      lfsr <= lfsr_step;
    end
  end

  // Initialization sweep
  reg                    sweep_active;
  reg [HC_BTB_SET_W-1:0] sweep_row;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_active <= 1'b1;
      sweep_row    <= {HC_BTB_SET_W{1'b0}};
    end else if (sweep_active) begin
      sweep_row <= sweep_row + 1'b1;
      if (sweep_row == HC_SWEEP_ROWS[HC_BTB_SET_W-1:0] - 1'b1) begin
        sweep_active <= 1'b0;
      end
    end
  end

  assign sweep_busy = sweep_active;

  // The sweep flops reset to busy so that STATUS shows the sweep from reset,
  // but the RAMs must see no write until the internal reset is released.
  wire                      sweep_write = sweep_active & rst_n;

  // Write buffer
  wire [   HC_BTB_WAYS-1:0] wbuf_btb_wr_en;
  wire [  HC_BTB_SET_W-1:0] wbuf_btb_wr_row;
  wire [HC_BTB_ENTRY_W-1:0] wbuf_btb_wr_data;
  wire [HC_BTB_ENTRY_W-1:0] wbuf_btb_wr_mask;
  wire                      wbuf_bim_wr_en;
  wire [  HC_BIM_ROW_W-1:0] wbuf_bim_wr_row;
  wire [ HC_BIM_DATA_W-1:0] wbuf_bim_wr_data;
  wire [ HC_BIM_DATA_W-1:0] wbuf_bim_wr_mask;
  wire [        TABLES-1:0] wbuf_tage_wr_en;
  wire [  TABLES*ROW_W-1:0] wbuf_tage_wr_row;
  wire [ TABLES*DATA_W-1:0] wbuf_tage_wr_data;
  wire [ TABLES*DATA_W-1:0] wbuf_tage_wr_mask;
  wire [        TABLES-1:0] age_request;

  hc_upd_wbuf u_wbuf (
      .clk            (clk),
      .rst_n          (rst_n),
      .issue_enable   (~sweep_active),
      .enq_valid      (pkt_enqueue),
      .enq_btb_valid  (push_btb_u3),
      .enq_btb_way    (btb_way_u3),
      .enq_btb_row    (btb_set_u3),
      .enq_btb_data   (btb_entry_u3),
      .enq_btb_mask   (btb_mask_u3),
      .enq_bim_valid  (push_bim_u3),
      .enq_bim_idx    (bim_idx_u3),
      .enq_bim_entry  (bim_entry_u3),
      .enq_bim_changed(bim_changed_u3),
      .enq_tage_valid (push_tage_u3),
      .enq_tage_idx   (tage_idx_u3),
      .enq_tage_entry (tage_entry_u3),
      .enq_tage_mask  (tage_mask_u3),
      .btb_rd_en_s0   (btb_rd_en_s0),
      .btb_rd_row_s0  (btb_rd_row_s0),
      .bim_rd_en_s0   (bim_rd_en_s0),
      .bim_rd_row_s0  (bim_rd_row_s0),
      .tage_rd_en_s1  (tage_rd_en_s1),
      .tage_rd_row_s1 (tage_rd_row_s1),
      .age_request    (age_request),
      .age_row        (age_row),
      .count          (wbuf_count),
      .btb_wr_en      (wbuf_btb_wr_en),
      .btb_wr_row     (wbuf_btb_wr_row),
      .btb_wr_data    (wbuf_btb_wr_data),
      .btb_wr_mask    (wbuf_btb_wr_mask),
      .bim_wr_en      (wbuf_bim_wr_en),
      .bim_wr_row     (wbuf_bim_wr_row),
      .bim_wr_data    (wbuf_bim_wr_data),
      .bim_wr_mask    (wbuf_bim_wr_mask),
      .tage_wr_en     (wbuf_tage_wr_en),
      .tage_wr_row    (wbuf_tage_wr_row),
      .tage_wr_data   (wbuf_tage_wr_data),
      .tage_wr_mask   (wbuf_tage_wr_mask),
      .age_grant      (age_go),
      .grant_stall    (grant_stall),
      .wait_blocked   (wait_blocked)
  );

  // Aging sweep
  hc_upd_age u_age (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctrl_age_en   (ctrl_age_en),
      .age_period    (age_period),
      .stat_valid    (train_valid_u2),
      .stat_cond     (stat_cond_u2),
      .age_grant     (age_go),
      .age_request   (age_request),
      .age_wr_row    (age_row),
      .age_entry_mask(age_entry_mask),
      .age_busy      (age_busy)
  );

  // Table write ports
  wire sweep_bim = sweep_write & (sweep_row < HC_BIM_ROWS[HC_BTB_SET_W-1:0]);

  assign btb_wr_en   = sweep_active ? {HC_BTB_WAYS{sweep_write}} : wbuf_btb_wr_en;
  assign btb_wr_row  = sweep_active ? sweep_row : wbuf_btb_wr_row;
  assign btb_wr_data = sweep_active ? {HC_BTB_ENTRY_W{1'b0}} : wbuf_btb_wr_data;
  assign btb_wr_mask = sweep_active ? {HC_BTB_ENTRY_W{1'b1}} : wbuf_btb_wr_mask;
  assign bim_wr_en   = sweep_active ? sweep_bim : wbuf_bim_wr_en;
  assign bim_wr_row  = sweep_active ? sweep_row[HC_BIM_ROW_W-1:0] : wbuf_bim_wr_row;
  assign bim_wr_data = sweep_active ? {(HC_BIM_DATA_W / 2) {HC_CTR2_INIT}} : wbuf_bim_wr_data;
  assign bim_wr_mask = sweep_active ? {HC_BIM_DATA_W{1'b1}} : wbuf_bim_wr_mask;

  // Tagged write ports
  // At most one of the buffer and the aging sweep has the port. Its grant
  // comes out of the s1 row compare, which therefore drives the row, data
  // and mask select here as well as the enables.
  generate
    for (table_index = 0; table_index < TABLES; table_index = table_index + 1) begin : g_port
      wire buffer = wbuf_tage_wr_en[table_index];
      wire [DATA_W-1:0] age_mask = {age_entry_mask, age_entry_mask};

      assign tage_wr_en[table_index] = sweep_active ? sweep_write : buffer | age_go[table_index];
      assign tage_wr_age[table_index] = age_go[table_index];
      assign tage_wr_row[table_index*ROW_W+:ROW_W] = sweep_active ? sweep_row
          : buffer ? wbuf_tage_wr_row[table_index*ROW_W+:ROW_W]
          : age_row[table_index*ROW_W+:ROW_W];
      assign tage_wr_data[table_index*DATA_W+:DATA_W] = sweep_active ? {HC_TE_INIT, HC_TE_INIT}
          : buffer ? wbuf_tage_wr_data[table_index*DATA_W+:DATA_W]
          : {DATA_W{1'b0}};
      assign tage_wr_mask[table_index*DATA_W+:DATA_W] = sweep_active ? {DATA_W{1'b1}}
          : buffer ? wbuf_tage_wr_mask[table_index*DATA_W+:DATA_W]
          : age_mask;
    end
  endgenerate

endmodule
