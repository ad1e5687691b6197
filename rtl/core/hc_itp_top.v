// Hogchoker indirect-target predictor top level

`include "hc_widths.vh"

module hc_itp_top (
    input  wire clk,
    input  wire rst_n,
    output wire itp_ready,

    // Lookup, BPU s1
    input wire                   itp_lk_valid,
    input wire [            1:0] itp_lk_tid,
    input wire [           47:1] itp_lk_pc,
    input wire [`HC_FOLDS_W-1:0] itp_lk_fold,
    input wire [           15:0] itp_lk_path,

    // Prediction, BPU s3
    output wire        itp_hit,
    output wire [47:1] itp_target,

    // Allocation, BPU s3
    input wire        itp_al_valid,
    input wire [ 1:0] itp_al_tid,
    input wire [ 5:0] itp_al_handle,
    input wire        itp_al_ind,
    input wire        itp_al_ovr,
    input wire [47:1] itp_al_target,

    // Retire, BPU u1
    input wire       itp_rt_valid,
    input wire [1:0] itp_rt_tid,
    input wire [5:0] itp_rt_handle,

    // Outcome, BPU u3
    input wire        itp_oc_valid,
    input wire        itp_oc_ind,
    input wire        itp_oc_misp,
    input wire [47:1] itp_oc_target,

    // APB4 completer
    input  wire        apb_psel,
    input  wire        apb_penable,
    input  wire        apb_pwrite,
    input  wire [11:0] apb_paddr,
    input  wire [31:0] apb_pwdata,
    input  wire [ 3:0] apb_pstrb,
    input  wire [ 2:0] apb_pprot,
    output wire [31:0] apb_prdata,
    output wire        apb_pready,
    output wire        apb_pslverr
);

  `include "hc_params.vh"
  `include "hc_itp_params.vh"

  localparam integer TABLES = HC_ITP_TABLES;
  localparam integer TGT_W = HC_ITP_TGT_W;
  localparam integer META_W = HC_IR_USED_LSB;
  localparam integer SOURCE_W = 2;

  // Reset and ready
  wire rst_sync_n;
  reg ready;

  // Control
  wire ctrl_en;
  wire ctrl_age_en;
  wire [4:0] age_period;
  wire init_busy;
  wire age_busy;

  // Lookup
  wire lookup_valid_i1;
  wire [`HC_ITP_IDX_ALL_W-1:0] rd_row_i1;
  wire [TABLES*HC_ITP_TAG_W-1:0] rd_tag_i1;
  wire lookup_valid_i3;
  wire [META_W-1:0] lookup_meta_i3;

  // Allocation and training
  wire al_valid;
  wire rt_valid_t1;
  wire used_valid;
  wire override_valid;
  wire train_valid_t3;
  wire [HC_TID_W-1:0] train_tid_t3;
  wire train_rec_valid_t3;
  wire [HC_ITP_RECORD_W-1:0] train_record_t3;

  // Table writes
  wire [TABLES-1:0] wr_en;
  wire [`HC_ITP_IDX_ALL_W-1:0] wr_row;
  wire [`HC_ITP_ENTRY_ALL_W-1:0] wr_data;
  wire [`HC_ITP_ENTRY_ALL_W-1:0] wr_mask;
  wire [TABLES-1:0] wr_age;
  wire wr_init;
  wire [15:0] lfsr;

  // Training events
  wire stat_valid_t3;
  wire [HC_TID_W-1:0] stat_tid_t3;
  wire stat_ind_t3;
  wire stat_misp_t3;
  wire stat_no_record_t3;
  wire stat_alloc_t3;
  wire stat_alloc_fail_t3;
  wire pkt_enqueue_t4;
  wire pkt_drop_t4;

  // The training handle is for the bound checkers.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HC_FTQ_IDX_W-1:0] train_handle_t3;
  /* verilator lint_on UNUSEDSIGNAL */

  // Observation points
  // The testbench reads these by hierarchical name.
  /* verilator lint_off UNUSEDSIGNAL */
  wire mon_lookup_valid;
  wire [`HC_ITP_IDX_ALL_W-1:0] mon_lookup_rows;
  wire [TABLES*HC_ITP_TAG_W-1:0] mon_lookup_tags;
  wire mon_record_wr_en;
  wire [HC_FTQ_IDX_W-1:0] mon_record_wr_handle;
  wire mon_record_wr_valid;
  wire [HC_ITP_RECORD_W-1:0] mon_record_wr_data;
  wire mon_train_valid;
  wire mon_train_rec_valid;
  wire [TABLES-1:0] mon_wr_en;
  wire [`HC_ITP_IDX_ALL_W-1:0] mon_wr_row;
  wire [`HC_ITP_ENTRY_ALL_W-1:0] mon_wr_data;
  wire [`HC_ITP_ENTRY_ALL_W-1:0] mon_wr_mask;
  wire [TABLES*SOURCE_W-1:0] mon_wr_source;
  wire mon_pkt_enqueue;
  wire mon_pkt_drop;
  wire mon_init_busy;
  wire mon_age_busy;
  wire [15:0] mon_lfsr;
  /* verilator lint_on UNUSEDSIGNAL */

  // Reset and ready
  // The synchronizer matches the BPU's, so both internal resets end in the
  // same cycle and ready rises with bpu_ready.
  hc_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_sync_n)
  );

  always @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      ready <= 1'b0;
    end else begin
      ready <= 1'b1;
    end
  end

  assign itp_ready = ready;

  // Port gating
  assign lookup_valid_i1 = itp_lk_valid && ready && !init_busy;
  assign al_valid = itp_al_valid && ready;
  assign rt_valid_t1 = itp_rt_valid && ready;
  assign used_valid = al_valid && itp_al_ind && itp_hit;
  assign override_valid = al_valid && itp_al_ovr;

  // Lookup and prediction
  hc_itp_pred u_pred (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .lookup_valid_i1(lookup_valid_i1),
      .lookup_tid_i1  (itp_lk_tid),
      .lookup_pc_i1   (itp_lk_pc),
      .lookup_fold_i1 (itp_lk_fold),
      .lookup_path_i1 (itp_lk_path),
      .ctrl_en        (ctrl_en),
      .wr_en          (wr_en),
      .wr_row         (wr_row),
      .wr_data        (wr_data),
      .wr_mask        (wr_mask),
      .wr_age         (wr_age),
      .itp_hit        (itp_hit),
      .itp_target     (itp_target),
      .lookup_valid_i3(lookup_valid_i3),
      .lookup_meta_i3 (lookup_meta_i3),
      .rd_row_i1      (rd_row_i1),
      .rd_tag_i1      (rd_tag_i1)
  );

  // Records
  hc_itp_rec u_rec (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .al_valid          (al_valid),
      .al_tid            (itp_al_tid),
      .al_handle         (itp_al_handle),
      .al_ind            (itp_al_ind),
      .al_target         (itp_al_target),
      .lookup_valid_i3   (lookup_valid_i3),
      .lookup_meta_i3    (lookup_meta_i3),
      .rt_valid_t1       (rt_valid_t1),
      .rt_tid_t1         (itp_rt_tid),
      .rt_handle_t1      (itp_rt_handle),
      .train_valid_t3    (train_valid_t3),
      .train_tid_t3      (train_tid_t3),
      .train_handle_t3   (train_handle_t3),
      .train_rec_valid_t3(train_rec_valid_t3),
      .train_record_t3   (train_record_t3)
  );

  // Training
  hc_itp_upd u_upd (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .ctrl_age_en       (ctrl_age_en),
      .age_period        (age_period),
      .train_valid_t3    (train_valid_t3),
      .train_tid_t3      (train_tid_t3),
      .train_rec_valid_t3(train_rec_valid_t3),
      .train_record_t3   (train_record_t3),
      .oc_valid          (itp_oc_valid),
      .oc_ind            (itp_oc_ind),
      .oc_misp           (itp_oc_misp),
      .oc_target         (itp_oc_target),
      .wr_en             (wr_en),
      .wr_row            (wr_row),
      .wr_data           (wr_data),
      .wr_mask           (wr_mask),
      .wr_age            (wr_age),
      .wr_init           (wr_init),
      .init_busy         (init_busy),
      .age_busy          (age_busy),
      .lfsr              (lfsr),
      .stat_valid_t3     (stat_valid_t3),
      .stat_tid_t3       (stat_tid_t3),
      .stat_ind_t3       (stat_ind_t3),
      .stat_misp_t3      (stat_misp_t3),
      .stat_no_record_t3 (stat_no_record_t3),
      .stat_alloc_t3     (stat_alloc_t3),
      .stat_alloc_fail_t3(stat_alloc_fail_t3),
      .pkt_enqueue_t4    (pkt_enqueue_t4),
      .pkt_drop_t4       (pkt_drop_t4)
  );

  // Registers
  hc_itp_regs u_regs (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .port_enable       (ready),
      .apb_psel          (apb_psel),
      .apb_penable       (apb_penable),
      .apb_pwrite        (apb_pwrite),
      .apb_paddr         (apb_paddr),
      .apb_pwdata        (apb_pwdata),
      .apb_pstrb         (apb_pstrb),
      .apb_pprot         (apb_pprot),
      .apb_prdata        (apb_prdata),
      .apb_pready        (apb_pready),
      .apb_pslverr       (apb_pslverr),
      .ctrl_en           (ctrl_en),
      .ctrl_age_en       (ctrl_age_en),
      .age_period        (age_period),
      .init_busy         (init_busy),
      .age_busy          (age_busy),
      .stat_valid_t3     (stat_valid_t3),
      .stat_tid_t3       (stat_tid_t3),
      .stat_ind_t3       (stat_ind_t3),
      .stat_misp_t3      (stat_misp_t3),
      .stat_no_record_t3 (stat_no_record_t3),
      .stat_alloc_t3     (stat_alloc_t3),
      .stat_alloc_fail_t3(stat_alloc_fail_t3),
      .pkt_drop_t4       (pkt_drop_t4),
      .used_valid        (used_valid),
      .used_tid          (itp_al_tid),
      .override_valid    (override_valid)
  );

  // Observation points
  assign mon_lookup_valid = lookup_valid_i1;
  assign mon_lookup_rows = rd_row_i1;
  assign mon_lookup_tags = rd_tag_i1;
  assign mon_record_wr_en = al_valid;
  assign mon_record_wr_handle = itp_al_handle;
  assign mon_record_wr_valid = lookup_valid_i3;
  assign mon_record_wr_data[META_W-1:0] = lookup_meta_i3;
  assign mon_record_wr_data[HC_IR_USED_LSB+:TGT_W] = itp_al_target;
  assign mon_record_wr_data[HC_IR_IND_BIT] = itp_al_ind;
  assign mon_train_valid = train_valid_t3;
  assign mon_train_rec_valid = train_rec_valid_t3;
  assign mon_wr_en = wr_en;
  assign mon_wr_row = wr_row;
  assign mon_wr_data = wr_data;
  assign mon_wr_mask = wr_mask;
  assign mon_pkt_enqueue = pkt_enqueue_t4;
  assign mon_pkt_drop = pkt_drop_t4;
  assign mon_init_busy = init_busy;
  assign mon_age_busy = age_busy;
  assign mon_lfsr = lfsr;

  genvar t;
  generate
    for (t = 0; t < TABLES; t = t + 1) begin : g_source
      assign mon_wr_source[SOURCE_W*t+:SOURCE_W] = wr_init ? HC_ITP_SRC_INIT :
                                                   wr_age[t] ? HC_ITP_SRC_AGE : HC_ITP_SRC_BUFFER;
    end
  endgenerate

endmodule
