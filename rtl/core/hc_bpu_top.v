// Hogchoker-BPU top level

`include "hc_widths.vh"

module hc_bpu_top (
    input  wire clk,
    input  wire rst_n,
    output wire bpu_ready,

    // Fetch target
    output wire        ft_valid,
    input  wire        ft_ready,
    input  wire [ 3:0] ft_hold,
    output wire [ 1:0] ft_tid,
    output wire [ 5:0] ft_handle,
    output wire [47:0] ft_start_pc,
    output wire [ 3:0] ft_end_offset,
    output wire        ft_taken,
    output wire [47:0] ft_next_pc,
    output wire [ 1:0] ft_slot_valid,
    output wire [ 7:0] ft_slot_offset,
    output wire [ 5:0] ft_slot_type,
    output wire [ 1:0] ft_slot_taken,

    // Resolve
    input wire        rs_valid,
    input wire [ 1:0] rs_tid,
    input wire [ 5:0] rs_handle,
    input wire [ 3:0] rs_offset,
    input wire [ 2:0] rs_type,
    input wire        rs_rvc,
    input wire        rs_taken,
    input wire [47:0] rs_target,

    // Flush
    input wire        fl_valid,
    input wire [ 1:0] fl_tid,
    input wire [ 1:0] fl_kind,
    input wire [ 5:0] fl_handle,
    input wire [ 3:0] fl_offset,
    input wire [ 2:0] fl_type,
    input wire        fl_rvc,
    input wire        fl_taken,
    input wire [47:0] fl_pc,

    // Retire
    input wire       rt_valid,
    input wire [1:0] rt_tid,
    input wire [5:0] rt_handle,
    input wire [4:0] rt_count,

    // Indirect-target predictor
    output wire                   itp_lk_valid,
    output wire [            1:0] itp_lk_tid,
    output wire [           47:1] itp_lk_pc,
    output wire [`HC_FOLDS_W-1:0] itp_lk_fold,
    output wire [           15:0] itp_lk_path,
    input  wire                   itp_hit,
    input  wire [           47:1] itp_target,
    output wire                   itp_al_valid,
    output wire [            1:0] itp_al_tid,
    output wire [            5:0] itp_al_handle,
    output wire                   itp_al_ind,
    output wire                   itp_al_ovr,
    output wire [           47:1] itp_al_target,
    output wire                   itp_rt_valid,
    output wire [            1:0] itp_rt_tid,
    output wire [            5:0] itp_rt_handle,
    output wire                   itp_oc_valid,
    output wire                   itp_oc_ind,
    output wire                   itp_oc_misp,
    output wire [           47:1] itp_oc_target,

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

  localparam integer UseAltWidth = HC_THREADS * HC_USEALT_W;

  // Reset and ready
  wire                               rst_sync_n;
  reg                                ready;

  // Arbiter
  wire                               grant_valid_s0;
  wire [                        1:0] grant_tid_s0;
  wire [                       47:1] grant_pc_s0;

  // s1 block
  wire                               valid_s1;
  wire [                        1:0] tid_s1;
  wire [                       47:1] pc_s1;
  wire [                        3:0] end_offset_s1;
  wire                               taken_s1;
  wire [                       47:1] next_pc_s1;
  wire [                        5:0] slot_type_s1;
  wire [                        1:0] slot_rvc_s1;
  wire [                        1:0] slot_taken_s1;
  wire                               hit_s1;
  wire [                        1:0] hit_way_s1;
  wire [                        3:0] way_valid_s1;
  wire [         HC_BTB_ENTRY_W-1:0] hit_entry_s1;
  wire [                        1:0] bim_direction_s1;
  wire [                        1:0] push_count_s1;
  wire [                        1:0] push_bits_s1;
  wire                               path_shift_s1;
  wire [                        1:0] path_bits_s1;
  wire [           HC_GHR_PTR_W-1:0] head_s1;
  wire [              HC_PATH_W-1:0] path_s1;
  wire [           HC_RAS_PTR_W-1:0] ras_ptr_s1;
  wire [                       47:1] ras_top_s1;
  wire [             HC_FOLDS_W-1:0] fold_s1;

  // Window slots of the s1 block
  wire [                        1:0] win_valid_s1;
  wire [                        7:0] win_offset_s1;
  wire [                        5:0] win_type_s1;
  wire [                        1:0] win_rvc_s1;
  wire [                        1:0] win_phys_s1;
  wire [       `HC_WIN_TARGET_W-1:0] win_target_s1;

  // s2 and s3
  wire                               valid_s2;
  wire [                        1:0] tid_s2;
  wire                               valid_s3;
  wire [                        1:0] tid_s3;
  wire                               alloc_valid_s3;
  wire [                        1:0] alloc_tid_s3;
  wire [           HC_PAYLOAD_W-1:0] alloc_payload_s3;
  wire [              HC_CKPT_W-1:0] alloc_ckpt_s3;
  wire [              HC_SNAP_W-1:0] alloc_snap_s3;
  wire [           HC_FTQ_IDX_W-1:0] alloc_handle_s3;

  // Override
  wire                               ind_end_s3;
  wire                               ind_override_s3;
  wire                               ovr_valid_s3;
  wire [                        1:0] ovr_tid_s3;
  wire [                       47:1] ovr_next_pc_s3;
  wire [                        1:0] ovr_push_count_s3;
  wire [                        1:0] ovr_push_bits_s3;
  wire                               ovr_path_shift_s3;
  wire [                        1:0] ovr_path_bits_s3;

  // FTQ
  wire [HC_THREADS*HC_FTQ_CNT_W-1:0] thread_entries;
  wire                               repair_valid;
  wire [                        1:0] repair_tid;
  wire [                        1:0] repair_kind;
  wire [                        3:0] repair_offset;
  wire [                        2:0] repair_type;
  wire                               repair_taken;
  wire                               err_handle_set;
  wire                               err_order_set;
  wire [                        1:0] err_count;

  // Training
  wire                               retire_valid_u1;
  wire [                        1:0] retire_tid_u1;
  wire [           HC_FTQ_IDX_W-1:0] retire_handle_u1;
  wire                               train_valid_u2;
  wire [                        1:0] train_tid_u2;
  wire [                        4:0] train_count_u2;
  wire [              HC_SNAP_W-1:0] train_snap_u2;
  wire [                        1:0] train_resolved_u2;
  wire [                        1:0] train_taken_u2;
  wire                               train_cut_valid_u2;
  wire [                        3:0] train_cut_offset_u2;
  wire                               train_cut_incl_u2;
  wire                               train_rec_valid_u2;
  wire [               HC_REC_W-1:0] train_rec_u2;

  // Table ports
  wire                               btb_rd_en_s0;
  wire [           HC_BTB_SET_W-1:0] btb_rd_row_s0;
  wire                               bim_rd_en_s0;
  wire [           HC_BIM_ROW_W-1:0] bim_rd_row_s0;
  wire [            HC_BTB_WAYS-1:0] btb_wr_en;
  wire [           HC_BTB_SET_W-1:0] btb_wr_row;
  wire [         HC_BTB_ENTRY_W-1:0] btb_wr_data;
  wire [         HC_BTB_ENTRY_W-1:0] btb_wr_mask;
  wire                               bim_wr_en;
  wire [           HC_BIM_ROW_W-1:0] bim_wr_row;
  wire [          HC_BIM_DATA_W-1:0] bim_wr_data;
  wire [          HC_BIM_DATA_W-1:0] bim_wr_mask;
  wire                               sweep_busy;
  wire                               stat_valid;
  wire [                        1:0] stat_tid;
  wire [                        4:0] stat_instr;
  wire [                        1:0] stat_cond;
  wire                               stat_misp;
  wire                               pkt_enqueue;
  wire                               pkt_drop;

  // Tagged tables
  wire                               tage_rd_en_s1;
  wire [     `HC_TAGE_ROW_ALL_W-1:0] tage_rd_row_s1;
  wire [         HC_TAGE_TABLES-1:0] tage_wr_en;
  wire [     `HC_TAGE_ROW_ALL_W-1:0] tage_wr_row;
  wire [    `HC_TAGE_DATA_ALL_W-1:0] tage_wr_data;
  wire [    `HC_TAGE_DATA_ALL_W-1:0] tage_wr_mask;
  wire [         HC_TAGE_TABLES-1:0] tage_wr_age;
  wire                               age_busy;
  wire [            UseAltWidth-1:0] usealt_ctr;
  wire                               grant_stall;
  wire                               wait_blocked;

  // Controls
  wire                               ctrl_pred_en;
  wire                               ctrl_tage_en;
  wire                               ctrl_ras_en;
  wire                               ctrl_age_en;
  wire [                        4:0] age_period;

  wire                               repair_rvc;

  // Parts of the FTQ outputs have no reader. A repair needs neither the start
  // offset nor the slots' compressed flags from the checkpoint, bit 0 of a PC
  // is always zero, and the training handle is for the bound checkers.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                       47:0] repair_pc;
  wire [              HC_CKPT_W-1:0] repair_ckpt;
  wire [           HC_FTQ_IDX_W-1:0] train_handle_u2;
  /* verilator lint_on UNUSEDSIGNAL */

  // Resolve type, compressed flag and target reach training through the
  // flush record, so the FTQ does not take them.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                       51:0] resolve_unused = {rs_type, rs_rvc, rs_target};
  /* verilator lint_on UNUSEDSIGNAL */

  // Observation points
  // The testbench reads these by hierarchical name.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                               mon_grant_valid;
  wire [                        1:0] mon_grant_tid;
  wire [                       47:0] mon_grant_pc;
  wire                               mon_alloc_valid;
  wire [                        1:0] mon_alloc_tid;
  wire [                        5:0] mon_alloc_handle;
  wire                               mon_btb_rd_en;
  wire [           HC_BTB_SET_W-1:0] mon_btb_rd_row;
  wire                               mon_bim_rd_en;
  wire [           HC_BIM_ROW_W-1:0] mon_bim_rd_row;
  wire [                        3:0] mon_btb_wr_en;
  wire [           HC_BTB_SET_W-1:0] mon_btb_wr_row;
  wire [         HC_BTB_ENTRY_W-1:0] mon_btb_wr_data;
  wire [         HC_BTB_ENTRY_W-1:0] mon_btb_wr_mask;
  wire                               mon_bim_wr_en;
  wire [           HC_BIM_ROW_W-1:0] mon_bim_wr_row;
  wire [          HC_BIM_DATA_W-1:0] mon_bim_wr_data;
  wire [          HC_BIM_DATA_W-1:0] mon_bim_wr_mask;
  wire                               mon_pkt_enqueue;
  wire                               mon_pkt_drop;
  wire                               mon_sweep_busy;
  wire                               mon_tage_rd_en;
  wire [     `HC_TAGE_ROW_ALL_W-1:0] mon_tage_rd_row;
  wire [                        6:0] mon_tage_wr_en;
  wire [     `HC_TAGE_ROW_ALL_W-1:0] mon_tage_wr_row;
  wire [    `HC_TAGE_DATA_ALL_W-1:0] mon_tage_wr_data;
  wire [    `HC_TAGE_DATA_ALL_W-1:0] mon_tage_wr_mask;
  wire [                        6:0] mon_tage_wr_age;
  wire                               mon_age_busy;
  wire                               mon_override_valid;
  wire [                        1:0] mon_override_tid;
  wire                               mon_ind_override_valid;
  wire [                       15:0] mon_usealt;
  wire                               mon_grant_stall;
  wire                               mon_wait_blocked;
  /* verilator lint_on UNUSEDSIGNAL */

  // Reset and ready
  // Ready rises one cycle after the internal reset is released, so every
  // unit is already out of reset in the first ready cycle.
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

  assign bpu_ready = ready;

  // Arbiter
  hc_arb u_arb (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .sweep_busy    (sweep_busy),
      .thread_entries(thread_entries),
      .valid_s1      (valid_s1),
      .tid_s1        (tid_s1),
      .next_pc_s1    (next_pc_s1),
      .valid_s2      (valid_s2),
      .tid_s2        (tid_s2),
      .valid_s3      (valid_s3),
      .tid_s3        (tid_s3),
      .repair_valid  (repair_valid),
      .repair_tid    (repair_tid),
      .repair_kind   (repair_kind),
      .repair_pc     (repair_pc[47:1]),
      .ovr_valid_s3  (ovr_valid_s3),
      .ovr_tid_s3    (ovr_tid_s3),
      .ovr_next_pc_s3(ovr_next_pc_s3),
      .grant_stall   (grant_stall),
      .grant_valid_s0(grant_valid_s0),
      .grant_tid_s0  (grant_tid_s0),
      .grant_pc_s0   (grant_pc_s0)
  );

  // BTB
  hc_btb u_btb (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .ctrl_pred_en    (ctrl_pred_en),
      .ctrl_ras_en     (ctrl_ras_en),
      .grant_valid_s0  (grant_valid_s0),
      .grant_tid_s0    (grant_tid_s0),
      .grant_pc_s0     (grant_pc_s0),
      .btb_rd_en_s0    (btb_rd_en_s0),
      .btb_rd_row_s0   (btb_rd_row_s0),
      .btb_wr_en       (btb_wr_en),
      .btb_wr_row      (btb_wr_row),
      .btb_wr_data     (btb_wr_data),
      .btb_wr_mask     (btb_wr_mask),
      .bim_direction_s1(bim_direction_s1),
      .ras_top_s1      (ras_top_s1),
      .valid_s1        (valid_s1),
      .tid_s1          (tid_s1),
      .pc_s1           (pc_s1),
      .end_offset_s1   (end_offset_s1),
      .taken_s1        (taken_s1),
      .next_pc_s1      (next_pc_s1),
      .slot_type_s1    (slot_type_s1),
      .slot_rvc_s1     (slot_rvc_s1),
      .slot_taken_s1   (slot_taken_s1),
      .hit_s1          (hit_s1),
      .hit_way_s1      (hit_way_s1),
      .way_valid_s1    (way_valid_s1),
      .hit_entry_s1    (hit_entry_s1),
      .push_count_s1   (push_count_s1),
      .push_bits_s1    (push_bits_s1),
      .path_shift_s1   (path_shift_s1),
      .path_bits_s1    (path_bits_s1),
      .win_valid_s1    (win_valid_s1),
      .win_offset_s1   (win_offset_s1),
      .win_type_s1     (win_type_s1),
      .win_rvc_s1      (win_rvc_s1),
      .win_phys_s1     (win_phys_s1),
      .win_target_s1   (win_target_s1)
  );

  // Bimodal base, tagged tables and s2 to s3
  hc_tage u_tage (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .ctrl_tage_en     (ctrl_tage_en),
      .grant_valid_s0   (grant_valid_s0),
      .grant_tid_s0     (grant_tid_s0),
      .grant_pc_s0      (grant_pc_s0[26:5]),
      .bim_rd_en_s0     (bim_rd_en_s0),
      .bim_rd_row_s0    (bim_rd_row_s0),
      .bim_wr_en        (bim_wr_en),
      .bim_wr_row       (bim_wr_row),
      .bim_wr_data      (bim_wr_data),
      .bim_wr_mask      (bim_wr_mask),
      .valid_s1         (valid_s1),
      .tid_s1           (tid_s1),
      .pc_s1            (pc_s1),
      .end_offset_s1    (end_offset_s1),
      .taken_s1         (taken_s1),
      .hit_s1           (hit_s1),
      .hit_way_s1       (hit_way_s1),
      .way_valid_s1     (way_valid_s1),
      .hit_entry_s1     (hit_entry_s1),
      .bim_direction_s1 (bim_direction_s1),
      .head_s1          (head_s1),
      .path_s1          (path_s1),
      .ras_ptr_s1       (ras_ptr_s1),
      .ras_top_s1       (ras_top_s1),
      .fold_s1          (fold_s1),
      .win_valid_s1     (win_valid_s1),
      .win_offset_s1    (win_offset_s1),
      .win_type_s1      (win_type_s1),
      .win_rvc_s1       (win_rvc_s1),
      .win_phys_s1      (win_phys_s1),
      .win_target_s1    (win_target_s1),
      .tage_wr_en       (tage_wr_en),
      .tage_wr_row      (tage_wr_row),
      .tage_wr_data     (tage_wr_data),
      .tage_wr_mask     (tage_wr_mask),
      .tage_rd_en_s1    (tage_rd_en_s1),
      .tage_rd_row_s1   (tage_rd_row_s1),
      .usealt_ctr       (usealt_ctr),
      .repair_valid     (repair_valid),
      .repair_tid       (repair_tid),
      .itp_hit_s3       (itp_hit),
      .itp_target_s3    (itp_target),
      .valid_s2         (valid_s2),
      .tid_s2           (tid_s2),
      .valid_s3         (valid_s3),
      .tid_s3           (tid_s3),
      .alloc_valid_s3   (alloc_valid_s3),
      .alloc_tid_s3     (alloc_tid_s3),
      .alloc_payload_s3 (alloc_payload_s3),
      .alloc_ckpt_s3    (alloc_ckpt_s3),
      .alloc_snap_s3    (alloc_snap_s3),
      .ind_end_s3       (ind_end_s3),
      .ind_override_s3  (ind_override_s3),
      .ovr_valid_s3     (ovr_valid_s3),
      .ovr_tid_s3       (ovr_tid_s3),
      .ovr_next_pc_s3   (ovr_next_pc_s3),
      .ovr_push_count_s3(ovr_push_count_s3),
      .ovr_push_bits_s3 (ovr_push_bits_s3),
      .ovr_path_shift_s3(ovr_path_shift_s3),
      .ovr_path_bits_s3 (ovr_path_bits_s3)
  );

  // History
  hc_ghr u_ghr (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .valid_s1          (valid_s1),
      .tid_s1            (tid_s1),
      .push_count_s1     (push_count_s1),
      .push_bits_s1      (push_bits_s1),
      .path_shift_s1     (path_shift_s1),
      .path_bits_s1      (path_bits_s1),
      .head_s1           (head_s1),
      .path_s1           (path_s1),
      .fold_s1           (fold_s1),
      .repair_valid      (repair_valid),
      .repair_tid        (repair_tid),
      .repair_kind       (repair_kind),
      .repair_offset     (repair_offset),
      .repair_type       (repair_type),
      .repair_taken      (repair_taken),
      .repair_head       (repair_ckpt[HC_CK_HEAD_LSB+:HC_GHR_PTR_W]),
      .repair_path       (repair_ckpt[HC_CK_PATH_LSB+:HC_PATH_W]),
      .repair_window_bits(repair_ckpt[HC_CK_START_LSB+4+:2]),
      .repair_slot_valid (repair_ckpt[HC_CK_SVALID_LSB+:HC_SLOTS]),
      .repair_slot_offset(repair_ckpt[HC_CK_SOFF_LSB+:2*HC_OFFSET_W]),
      .repair_slot_type  (repair_ckpt[HC_CK_STYPE_LSB+:2*HC_TYPE_W]),
      .repair_slot_taken (repair_ckpt[HC_CK_STAKEN_LSB+:HC_SLOTS]),
      .ovr_valid_s3      (ovr_valid_s3),
      .ovr_tid_s3        (ovr_tid_s3),
      .ovr_head_s3       (alloc_ckpt_s3[HC_CK_HEAD_LSB+:HC_GHR_PTR_W]),
      .ovr_path_s3       (alloc_ckpt_s3[HC_CK_PATH_LSB+:HC_PATH_W]),
      .ovr_push_count_s3 (ovr_push_count_s3),
      .ovr_push_bits_s3  (ovr_push_bits_s3),
      .ovr_path_shift_s3 (ovr_path_shift_s3),
      .ovr_path_bits_s3  (ovr_path_bits_s3)
  );

  // Return stacks
  hc_ras u_ras (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .valid_s1         (valid_s1),
      .tid_s1           (tid_s1),
      .pc_s1            (pc_s1[47:5]),
      .end_offset_s1    (end_offset_s1),
      .slot_type_s1     (slot_type_s1),
      .slot_rvc_s1      (slot_rvc_s1),
      .slot_taken_s1    (slot_taken_s1),
      .ras_ptr_s1       (ras_ptr_s1),
      .ras_top_s1       (ras_top_s1),
      .repair_valid     (repair_valid),
      .repair_tid       (repair_tid),
      .repair_kind      (repair_kind),
      .repair_offset    (repair_offset),
      .repair_type      (repair_type),
      .repair_rvc       (repair_rvc),
      .repair_taken     (repair_taken),
      .repair_start_pc  (repair_ckpt[HC_CK_START_LSB+4+:HC_VADDR_W-HC_WINDOW_LSB]),
      .repair_ras_ptr   (repair_ckpt[HC_CK_RASPTR_LSB+:HC_RAS_PTR_W]),
      .repair_ras_top   (repair_ckpt[HC_CK_RASTOP_LSB+:HC_VADDR_W-1]),
      .ovr_valid_s3     (ovr_valid_s3),
      .ovr_tid_s3       (ovr_tid_s3),
      .ovr_pc_s3        (alloc_payload_s3[HC_PL_START_LSB+4+:HC_VADDR_W-HC_WINDOW_LSB]),
      .ovr_end_offset_s3(alloc_payload_s3[HC_PL_END_LSB+:HC_OFFSET_W]),
      .ovr_slot_type_s3 (alloc_payload_s3[HC_PL_STYPE_LSB+:2*HC_TYPE_W]),
      .ovr_slot_rvc_s3  (alloc_ckpt_s3[HC_CK_SRVC_LSB+:HC_SLOTS]),
      .ovr_slot_taken_s3(alloc_payload_s3[HC_PL_STAKEN_LSB+:HC_SLOTS]),
      .ovr_ras_ptr_s3   (alloc_ckpt_s3[HC_CK_RASPTR_LSB+:HC_RAS_PTR_W]),
      .ovr_ras_top_s3   (alloc_ckpt_s3[HC_CK_RASTOP_LSB+:HC_VADDR_W-1])
  );

  // Restart fields
  // A restart ignores the handle, offset and branch fields of a flush. We
  // pass zeros on in their place, because a four-state netlist simulation
  // carries unknown values on them through the history repair, in gates
  // whose other inputs would drop them.
  wire       fl_restart = fl_valid & (fl_kind == HC_FLUSH_RESTART);
  wire [5:0] fl_handle_kept = fl_restart ? 6'd0 : fl_handle;
  wire [3:0] fl_offset_kept = fl_restart ? 4'd0 : fl_offset;
  wire [2:0] fl_type_kept = fl_restart ? 3'd0 : fl_type;
  wire       fl_rvc_kept = fl_rvc & ~fl_restart;
  wire       fl_taken_kept = fl_taken & ~fl_restart;

  // Fetch-target queue
  hc_ftq #(
      .ENTRIES   (HC_FTQ_ENTRIES),
      .IDX_W     (HC_FTQ_IDX_W),
      .THREADS   (HC_THREADS),
      .TID_W     (HC_TID_W),
      .THREAD_MAX(HC_FTQ_THREAD_MAX),
      .CNT_W     (HC_FTQ_CNT_W)
  ) u_ftq (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .port_enable        (ready),
      .alloc_valid_s3     (alloc_valid_s3),
      .alloc_tid_s3       (alloc_tid_s3),
      .alloc_payload_s3   (alloc_payload_s3),
      .alloc_ckpt_s3      (alloc_ckpt_s3),
      .alloc_snap_s3      (alloc_snap_s3),
      .alloc_handle_s3    (alloc_handle_s3),
      .thread_entries     (thread_entries),
      .ft_valid           (ft_valid),
      .ft_ready           (ft_ready),
      .ft_hold            (ft_hold),
      .ft_tid             (ft_tid),
      .ft_handle          (ft_handle),
      .ft_start_pc        (ft_start_pc),
      .ft_end_offset      (ft_end_offset),
      .ft_taken           (ft_taken),
      .ft_next_pc         (ft_next_pc),
      .ft_slot_valid      (ft_slot_valid),
      .ft_slot_offset     (ft_slot_offset),
      .ft_slot_type       (ft_slot_type),
      .ft_slot_taken      (ft_slot_taken),
      .rs_valid           (rs_valid),
      .rs_tid             (rs_tid),
      .rs_handle          (rs_handle),
      .rs_offset          (rs_offset),
      .rs_taken           (rs_taken),
      .fl_valid           (fl_valid),
      .fl_tid             (fl_tid),
      .fl_kind            (fl_kind),
      .fl_handle          (fl_handle_kept),
      .fl_offset          (fl_offset_kept),
      .fl_type            (fl_type_kept),
      .fl_rvc             (fl_rvc_kept),
      .fl_taken           (fl_taken_kept),
      .fl_pc              (fl_pc),
      .rt_valid           (rt_valid),
      .rt_tid             (rt_tid),
      .rt_handle          (rt_handle),
      .rt_count           (rt_count),
      .repair_valid       (repair_valid),
      .repair_tid         (repair_tid),
      .repair_kind        (repair_kind),
      .repair_offset      (repair_offset),
      .repair_type        (repair_type),
      .repair_rvc         (repair_rvc),
      .repair_taken       (repair_taken),
      .repair_pc          (repair_pc),
      .repair_ckpt        (repair_ckpt),
      .retire_valid_u1    (retire_valid_u1),
      .retire_tid_u1      (retire_tid_u1),
      .retire_handle_u1   (retire_handle_u1),
      .train_valid_u2     (train_valid_u2),
      .train_tid_u2       (train_tid_u2),
      .train_handle_u2    (train_handle_u2),
      .train_count_u2     (train_count_u2),
      .train_snap_u2      (train_snap_u2),
      .train_resolved_u2  (train_resolved_u2),
      .train_taken_u2     (train_taken_u2),
      .train_cut_valid_u2 (train_cut_valid_u2),
      .train_cut_offset_u2(train_cut_offset_u2),
      .train_cut_incl_u2  (train_cut_incl_u2),
      .train_rec_valid_u2 (train_rec_valid_u2),
      .train_rec_u2       (train_rec_u2),
      .err_handle_set     (err_handle_set),
      .err_order_set      (err_order_set),
      .err_count          (err_count)
  );

  // Training and sweep
  hc_upd u_upd (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .ctrl_age_en        (ctrl_age_en),
      .age_period         (age_period),
      .train_valid_u2     (train_valid_u2),
      .train_tid_u2       (train_tid_u2),
      .train_count_u2     (train_count_u2),
      .train_snap_u2      (train_snap_u2),
      .train_resolved_u2  (train_resolved_u2),
      .train_taken_u2     (train_taken_u2),
      .train_cut_valid_u2 (train_cut_valid_u2),
      .train_cut_offset_u2(train_cut_offset_u2),
      .train_cut_incl_u2  (train_cut_incl_u2),
      .train_rec_valid_u2 (train_rec_valid_u2),
      .train_rec_u2       (train_rec_u2),
      .btb_rd_en_s0       (btb_rd_en_s0),
      .btb_rd_row_s0      (btb_rd_row_s0),
      .bim_rd_en_s0       (bim_rd_en_s0),
      .bim_rd_row_s0      (bim_rd_row_s0),
      .tage_rd_en_s1      (tage_rd_en_s1),
      .tage_rd_row_s1     (tage_rd_row_s1),
      .btb_wr_en          (btb_wr_en),
      .btb_wr_row         (btb_wr_row),
      .btb_wr_data        (btb_wr_data),
      .btb_wr_mask        (btb_wr_mask),
      .bim_wr_en          (bim_wr_en),
      .bim_wr_row         (bim_wr_row),
      .bim_wr_data        (bim_wr_data),
      .bim_wr_mask        (bim_wr_mask),
      .tage_wr_en         (tage_wr_en),
      .tage_wr_row        (tage_wr_row),
      .tage_wr_data       (tage_wr_data),
      .tage_wr_mask       (tage_wr_mask),
      .tage_wr_age        (tage_wr_age),
      .age_busy           (age_busy),
      .usealt_ctr         (usealt_ctr),
      .grant_stall        (grant_stall),
      .wait_blocked       (wait_blocked),
      .sweep_busy         (sweep_busy),
      .stat_valid         (stat_valid),
      .stat_tid           (stat_tid),
      .stat_instr         (stat_instr),
      .stat_cond          (stat_cond),
      .stat_misp          (stat_misp),
      .pkt_enqueue        (pkt_enqueue),
      .pkt_drop           (pkt_drop)
  );

  // Registers
  hc_regs u_regs (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .port_enable   (ready),
      .apb_psel      (apb_psel),
      .apb_penable   (apb_penable),
      .apb_pwrite    (apb_pwrite),
      .apb_paddr     (apb_paddr),
      .apb_pwdata    (apb_pwdata),
      .apb_pstrb     (apb_pstrb),
      .apb_pprot     (apb_pprot),
      .apb_prdata    (apb_prdata),
      .apb_pready    (apb_pready),
      .apb_pslverr   (apb_pslverr),
      .ctrl_pred_en  (ctrl_pred_en),
      .ctrl_tage_en  (ctrl_tage_en),
      .ctrl_ras_en   (ctrl_ras_en),
      .ctrl_age_en   (ctrl_age_en),
      .age_period    (age_period),
      .sweep_busy    (sweep_busy),
      .err_handle_set(err_handle_set),
      .err_order_set (err_order_set),
      .err_count     (err_count),
      .stat_valid    (stat_valid),
      .stat_tid      (stat_tid),
      .stat_instr    (stat_instr),
      .stat_cond     (stat_cond),
      .stat_misp     (stat_misp),
      .pkt_drop      (pkt_drop),
      .override_event(ovr_valid_s3)
  );

  // Indirect-target predictor port
  // The lookup is the s1 block that the tagged tables hash, and the allocation
  // is the s3 block as written into the FTQ.
  assign itp_lk_valid = tage_rd_en_s1;
  assign itp_lk_tid = tid_s1;
  assign itp_lk_pc = pc_s1;
  assign itp_lk_fold = fold_s1;
  assign itp_lk_path = path_s1;

  assign itp_al_valid = alloc_valid_s3;
  assign itp_al_tid = alloc_tid_s3;
  assign itp_al_handle = alloc_handle_s3;
  assign itp_al_ind = ind_end_s3;
  assign itp_al_ovr = ind_override_s3;
  assign itp_al_target = alloc_payload_s3[HC_PL_NEXT_LSB+:HC_VADDR_W-1];

  assign itp_rt_valid = retire_valid_u1;
  assign itp_rt_tid = retire_tid_u1;
  assign itp_rt_handle = retire_handle_u1;

  // Outcome of the retired block
  // The final block ended at an indirect slot when one of its block slots has
  // type 4 or 5, since such a slot is always taken and ends the block. The
  // slot types are those of the snapshot's hit entry, through the physical
  // slot map.
  wire [HC_FLUSH_KIND_W-1:0] oc_rec_kind_u2 = train_rec_u2[HC_RC_KIND_LSB+:HC_FLUSH_KIND_W];
  wire [HC_TYPE_W-1:0] oc_rec_type_u2 = train_rec_u2[HC_RC_TYPE_LSB+:HC_TYPE_W];
  wire [HC_SLOTS-1:0] oc_svalid_u2 = train_snap_u2[HC_SN_SVALID_LSB+:HC_SLOTS];
  wire [HC_SLOTS-1:0] oc_phys_u2 = train_snap_u2[HC_SN_PHYS_LSB+:HC_SLOTS];
  wire [HC_SLOTS-1:0] oc_slot_indirect_u2;

  genvar slot;
  generate
    for (slot = 0; slot < HC_SLOTS; slot = slot + 1) begin : g_oc_slot
      wire [HC_TYPE_W-1:0] slot_type = oc_phys_u2[slot] ?
          train_snap_u2[HC_SN_ENTRY_LSB+HC_BTB_SLOT1_LSB+HC_SLOT_TYPE_LSB+:HC_TYPE_W] :
          train_snap_u2[HC_SN_ENTRY_LSB+HC_BTB_SLOT0_LSB+HC_SLOT_TYPE_LSB+:HC_TYPE_W];

      assign oc_slot_indirect_u2[slot] = oc_svalid_u2[slot]
          && ((slot_type == HC_TYPE_IND) || (slot_type == HC_TYPE_INDCALL));
    end
  endgenerate

  wire oc_misp_u2 = train_valid_u2 && train_rec_valid_u2
                 && (oc_rec_kind_u2 == HC_FLUSH_MISPREDICT)
                 && ((oc_rec_type_u2 == HC_TYPE_IND) || (oc_rec_type_u2 == HC_TYPE_INDCALL));
  wire oc_ind_u2 = oc_misp_u2 || (train_valid_u2 && !train_rec_valid_u2 && (|oc_slot_indirect_u2));

  reg oc_valid_u3;
  reg oc_ind_u3;
  reg oc_misp_u3;
  reg [47:1] oc_target_u3;

  always @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      oc_valid_u3  <= 1'b0;
      oc_ind_u3    <= 1'b0;
      oc_misp_u3   <= 1'b0;
      oc_target_u3 <= {(HC_VADDR_W - 1) {1'b0}};
    end else begin
      oc_valid_u3 <= train_valid_u2;
      oc_ind_u3 <= oc_ind_u2;
      oc_misp_u3 <= oc_misp_u2;
      oc_target_u3 <= oc_misp_u2 ? train_rec_u2[HC_RC_PC_LSB+:HC_VADDR_W-1] : {(HC_VADDR_W - 1) {1'b0}};
    end
  end

  assign itp_oc_valid = oc_valid_u3;
  assign itp_oc_ind = oc_ind_u3;
  assign itp_oc_misp = oc_misp_u3;
  assign itp_oc_target = oc_target_u3;

  // Observation points
  assign mon_grant_valid = grant_valid_s0;
  assign mon_grant_tid = grant_tid_s0;
  assign mon_grant_pc = {grant_pc_s0, 1'b0};
  assign mon_alloc_valid = alloc_valid_s3;
  assign mon_alloc_tid = alloc_tid_s3;
  assign mon_alloc_handle = alloc_handle_s3;
  assign mon_btb_rd_en = btb_rd_en_s0;
  assign mon_btb_rd_row = btb_rd_row_s0;
  assign mon_bim_rd_en = bim_rd_en_s0;
  assign mon_bim_rd_row = bim_rd_row_s0;
  assign mon_btb_wr_en = btb_wr_en;
  assign mon_btb_wr_row = btb_wr_row;
  assign mon_btb_wr_data = btb_wr_data;
  assign mon_btb_wr_mask = btb_wr_mask;
  assign mon_bim_wr_en = bim_wr_en;
  assign mon_bim_wr_row = bim_wr_row;
  assign mon_bim_wr_data = bim_wr_data;
  assign mon_bim_wr_mask = bim_wr_mask;
  assign mon_pkt_enqueue = pkt_enqueue;
  assign mon_pkt_drop = pkt_drop;
  assign mon_sweep_busy = sweep_busy;
  assign mon_tage_rd_en = tage_rd_en_s1;
  assign mon_tage_rd_row = tage_rd_row_s1;
  assign mon_tage_wr_en = tage_wr_en;
  assign mon_tage_wr_row = tage_wr_row;
  assign mon_tage_wr_data = tage_wr_data;
  assign mon_tage_wr_mask = tage_wr_mask;
  assign mon_tage_wr_age = tage_wr_age;
  assign mon_age_busy = age_busy;
  assign mon_override_valid = ovr_valid_s3;
  assign mon_override_tid = ovr_tid_s3;
  assign mon_ind_override_valid = alloc_valid_s3 && ind_override_s3;
  assign mon_usealt = usealt_ctr;
  assign mon_grant_stall = grant_stall;
  assign mon_wait_blocked = wait_blocked;

endmodule
