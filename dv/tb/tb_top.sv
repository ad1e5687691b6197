// Hogchoker-BPU top-level testbench
`timescale 1ns / 1ps

module tb_top;
  import hc_tb_pkg::*;

  localparam realtime HalfPeriod = 1.5ns;
  localparam realtime DriveDelay = 0.2ns;
  localparam realtime SampleDelay = 2.5ns;

  // Counters in model index order
  function automatic bit [11:0] counter_address(int index);
    if (index < 12) return 12'h100 + 12'(32 * (index / 3) + 8 * (index % 3));
    return 12'h180 + 12'(8 * (index - 12));
  endfunction

  function automatic string counter_name(int index);
    string kinds[3] = '{"RETIRED", "COND", "MISP"};
    string totals[3] = '{"DROPPED", "OVERRIDES", "PROTO_ERR"};
    if (index < 12) return $sformatf("%s_T%0d", kinds[index % 3], index / 3);
    return totals[index - 12];
  endfunction

  logic        clk = 0;
  logic        rst_n = 1;
  wire         bpu_ready;
  wire         ft_valid;
  logic        ft_ready = 0;
  logic [ 3:0] ft_hold = 0;
  wire  [ 1:0] ft_tid;
  wire  [ 5:0] ft_handle;
  wire  [47:0] ft_start_pc;
  wire  [ 3:0] ft_end_offset;
  wire         ft_taken;
  wire  [47:0] ft_next_pc;
  wire  [ 1:0] ft_slot_valid;
  wire  [ 7:0] ft_slot_offset;
  wire  [ 5:0] ft_slot_type;
  wire  [ 1:0] ft_slot_taken;
  logic        rs_valid = 0;
  logic [ 1:0] rs_tid = 0;
  logic [ 5:0] rs_handle = 0;
  logic [ 3:0] rs_offset = 0;
  logic [ 2:0] rs_type = 0;
  logic        rs_rvc = 0;
  logic        rs_taken = 0;
  logic [47:0] rs_target = 0;
  logic        fl_valid = 0;
  logic [ 1:0] fl_tid = 0;
  logic [ 1:0] fl_kind = 0;
  logic [ 5:0] fl_handle = 0;
  logic [ 3:0] fl_offset = 0;
  logic [ 2:0] fl_type = 0;
  logic        fl_rvc = 0;
  logic        fl_taken = 0;
  logic [47:0] fl_pc = 0;
  logic        rt_valid = 0;
  logic [ 1:0] rt_tid = 0;
  logic [ 5:0] rt_handle = 0;
  logic [ 4:0] rt_count = 0;
  logic        apb_psel = 0;
  logic        apb_penable = 0;
  logic        apb_pwrite = 0;
  logic [11:0] apb_paddr = 0;
  logic [31:0] apb_pwdata = 0;
  logic [ 3:0] apb_pstrb = 0;
  logic [ 2:0] apb_pprot = 0;
  wire  [31:0] apb_prdata;
  wire         apb_pready;
  wire         apb_pslverr;

  // Predictor port group and APB
  wire          itp_ready;
  wire          bpu_lk_valid;
  wire  [  1:0] bpu_lk_tid;
  wire  [ 47:1] bpu_lk_pc;
  wire  [237:0] bpu_lk_fold;
  wire  [ 15:0] bpu_lk_path;
  wire          itp_hit;
  wire  [ 47:1] itp_target;
  wire          itp_al_valid;
  wire  [  1:0] itp_al_tid;
  wire  [  5:0] itp_al_handle;
  wire          itp_al_ind;
  wire          itp_al_ovr;
  wire  [ 47:1] itp_al_target;
  wire          itp_rt_valid;
  wire  [  1:0] itp_rt_tid;
  wire  [  5:0] itp_rt_handle;
  wire          itp_oc_valid;
  wire          itp_oc_ind;
  wire          itp_oc_misp;
  wire  [ 47:1] itp_oc_target;
  logic         itp_apb_psel = 0;
  logic         itp_apb_penable = 0;
  logic         itp_apb_pwrite = 0;
  logic [ 11:0] itp_apb_paddr = 0;
  logic [ 31:0] itp_apb_pwdata = 0;
  logic [  3:0] itp_apb_pstrb = 0;
  logic [  2:0] itp_apb_pprot = 0;
  wire  [ 31:0] itp_apb_prdata;
  wire          itp_apb_pready;
  wire          itp_apb_pslverr;

  // +no_itp holds the prediction inputs of the BPU low, with the predictor still attached
  bit           itp_off;
  wire          bpu_itp_hit = itp_hit && !itp_off;
  wire  [ 47:1] bpu_itp_target = itp_off ? 47'b0 : itp_target;

  // Lookups of the predictor, with the testbench's own in its initialization sweep
  logic         inject_valid = 0;
  logic [  1:0] inject_tid = 0;
  logic [ 47:1] inject_pc = 0;
  logic [237:0] inject_fold = 0;
  logic [ 15:0] inject_path = 0;
  wire          itp_lk_valid = inject_valid || bpu_lk_valid;
  wire  [  1:0] itp_lk_tid = inject_valid ? inject_tid : bpu_lk_tid;
  wire  [ 47:1] itp_lk_pc = inject_valid ? inject_pc : bpu_lk_pc;
  wire  [237:0] itp_lk_fold = inject_valid ? inject_fold : bpu_lk_fold;
  wire  [ 15:0] itp_lk_path = inject_valid ? inject_path : bpu_lk_path;

  // Retires and outcomes of the predictor, with the testbench's own in cycles without an export
  logic         meet_rt_valid = 0;
  logic [  1:0] meet_rt_tid = 0;
  logic [  5:0] meet_rt_handle = 0;
  logic         meet_oc_valid = 0;
  logic         meet_oc_ind = 0;
  logic         meet_oc_misp = 0;
  logic [ 47:1] meet_oc_target = 0;
  wire          itp_port_rt_valid = itp_rt_valid || meet_rt_valid;
  wire  [  1:0] itp_port_rt_tid = itp_rt_valid ? itp_rt_tid : meet_rt_tid;
  wire  [  5:0] itp_port_rt_handle = itp_rt_valid ? itp_rt_handle : meet_rt_handle;
  wire          itp_port_oc_valid = itp_oc_valid || meet_oc_valid;
  wire          itp_port_oc_ind = itp_oc_valid ? itp_oc_ind : meet_oc_ind;
  wire          itp_port_oc_misp = itp_oc_valid ? itp_oc_misp : meet_oc_misp;
  wire  [ 47:1] itp_port_oc_target = itp_oc_valid ? itp_oc_target : meet_oc_target;

  hc_bpu_top u_bpu (
      .clk           (clk),
      .rst_n         (rst_n),
      .bpu_ready     (bpu_ready),
      .ft_valid      (ft_valid),
      .ft_ready      (ft_ready),
      .ft_hold       (ft_hold),
      .ft_tid        (ft_tid),
      .ft_handle     (ft_handle),
      .ft_start_pc   (ft_start_pc),
      .ft_end_offset (ft_end_offset),
      .ft_taken      (ft_taken),
      .ft_next_pc    (ft_next_pc),
      .ft_slot_valid (ft_slot_valid),
      .ft_slot_offset(ft_slot_offset),
      .ft_slot_type  (ft_slot_type),
      .ft_slot_taken (ft_slot_taken),
      .rs_valid      (rs_valid),
      .rs_tid        (rs_tid),
      .rs_handle     (rs_handle),
      .rs_offset     (rs_offset),
      .rs_type       (rs_type),
      .rs_rvc        (rs_rvc),
      .rs_taken      (rs_taken),
      .rs_target     (rs_target),
      .fl_valid      (fl_valid),
      .fl_tid        (fl_tid),
      .fl_kind       (fl_kind),
      .fl_handle     (fl_handle),
      .fl_offset     (fl_offset),
      .fl_type       (fl_type),
      .fl_rvc        (fl_rvc),
      .fl_taken      (fl_taken),
      .fl_pc         (fl_pc),
      .rt_valid      (rt_valid),
      .rt_tid        (rt_tid),
      .rt_handle     (rt_handle),
      .rt_count      (rt_count),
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
      .itp_lk_valid  (bpu_lk_valid),
      .itp_lk_tid    (bpu_lk_tid),
      .itp_lk_pc     (bpu_lk_pc),
      .itp_lk_fold   (bpu_lk_fold),
      .itp_lk_path   (bpu_lk_path),
      .itp_hit       (bpu_itp_hit),
      .itp_target    (bpu_itp_target),
      .itp_al_valid  (itp_al_valid),
      .itp_al_tid    (itp_al_tid),
      .itp_al_handle (itp_al_handle),
      .itp_al_ind    (itp_al_ind),
      .itp_al_ovr    (itp_al_ovr),
      .itp_al_target (itp_al_target),
      .itp_rt_valid  (itp_rt_valid),
      .itp_rt_tid    (itp_rt_tid),
      .itp_rt_handle (itp_rt_handle),
      .itp_oc_valid  (itp_oc_valid),
      .itp_oc_ind    (itp_oc_ind),
      .itp_oc_misp   (itp_oc_misp),
      .itp_oc_target (itp_oc_target)
  );

  hc_itp_top u_itp (
      .clk          (clk),
      .rst_n        (rst_n),
      .itp_ready    (itp_ready),
      .itp_lk_valid (itp_lk_valid),
      .itp_lk_tid   (itp_lk_tid),
      .itp_lk_pc    (itp_lk_pc),
      .itp_lk_fold  (itp_lk_fold),
      .itp_lk_path  (itp_lk_path),
      .itp_hit      (itp_hit),
      .itp_target   (itp_target),
      .itp_al_valid (itp_al_valid),
      .itp_al_tid   (itp_al_tid),
      .itp_al_handle(itp_al_handle),
      .itp_al_ind   (itp_al_ind),
      .itp_al_ovr   (itp_al_ovr),
      .itp_al_target(itp_al_target),
      .itp_rt_valid (itp_port_rt_valid),
      .itp_rt_tid   (itp_port_rt_tid),
      .itp_rt_handle(itp_port_rt_handle),
      .itp_oc_valid (itp_port_oc_valid),
      .itp_oc_ind   (itp_port_oc_ind),
      .itp_oc_misp  (itp_port_oc_misp),
      .itp_oc_target(itp_port_oc_target),
      .apb_psel     (itp_apb_psel),
      .apb_penable  (itp_apb_penable),
      .apb_pwrite   (itp_apb_pwrite),
      .apb_paddr    (itp_apb_paddr),
      .apb_pwdata   (itp_apb_pwdata),
      .apb_pstrb    (itp_apb_pstrb),
      .apb_pprot    (itp_apb_pprot),
      .apb_prdata   (itp_apb_prdata),
      .apb_pready   (itp_apb_pready),
      .apb_pslverr  (itp_apb_pslverr)
  );

`ifdef HC_GATES_BPU
  // BPU netlist beside the RTL
  wire        gates_bpu_ready;
  wire        gates_ft_valid;
  wire [ 1:0] gates_ft_tid;
  wire [ 5:0] gates_ft_handle;
  wire [47:0] gates_ft_start_pc;
  wire [ 3:0] gates_ft_end_offset;
  wire        gates_ft_taken;
  wire [47:0] gates_ft_next_pc;
  wire [ 1:0] gates_ft_slot_valid;
  wire [ 7:0] gates_ft_slot_offset;
  wire [ 5:0] gates_ft_slot_type;
  wire [ 1:0] gates_ft_slot_taken;
  wire [31:0] gates_apb_prdata;
  wire        gates_apb_pready;
  wire        gates_apb_pslverr;
  wire          gates_itp_lk_valid;
  wire  [  1:0] gates_itp_lk_tid;
  wire  [ 47:1] gates_itp_lk_pc;
  wire  [237:0] gates_itp_lk_fold;
  wire  [ 15:0] gates_itp_lk_path;
  wire          gates_itp_al_valid;
  wire  [  1:0] gates_itp_al_tid;
  wire  [  5:0] gates_itp_al_handle;
  wire          gates_itp_al_ind;
  wire          gates_itp_al_ovr;
  wire  [ 47:1] gates_itp_al_target;
  wire          gates_itp_rt_valid;
  wire  [  1:0] gates_itp_rt_tid;
  wire  [  5:0] gates_itp_rt_handle;
  wire          gates_itp_oc_valid;
  wire          gates_itp_oc_ind;
  wire          gates_itp_oc_misp;
  wire  [ 47:1] gates_itp_oc_target;

  hc_bpu_top_netlist u_gates (
      .clk           (clk),
      .rst_n         (rst_n),
      .bpu_ready     (gates_bpu_ready),
      .ft_valid      (gates_ft_valid),
      .ft_ready      (ft_ready),
      .ft_hold       (ft_hold),
      .ft_tid        (gates_ft_tid),
      .ft_handle     (gates_ft_handle),
      .ft_start_pc   (gates_ft_start_pc),
      .ft_end_offset (gates_ft_end_offset),
      .ft_taken      (gates_ft_taken),
      .ft_next_pc    (gates_ft_next_pc),
      .ft_slot_valid (gates_ft_slot_valid),
      .ft_slot_offset(gates_ft_slot_offset),
      .ft_slot_type  (gates_ft_slot_type),
      .ft_slot_taken (gates_ft_slot_taken),
      .rs_valid      (rs_valid),
      .rs_tid        (rs_tid),
      .rs_handle     (rs_handle),
      .rs_offset     (rs_offset),
      .rs_type       (rs_type),
      .rs_rvc        (rs_rvc),
      .rs_taken      (rs_taken),
      .rs_target     (rs_target),
      .fl_valid      (fl_valid),
      .fl_tid        (fl_tid),
      .fl_kind       (fl_kind),
      .fl_handle     (fl_handle),
      .fl_offset     (fl_offset),
      .fl_type       (fl_type),
      .fl_rvc        (fl_rvc),
      .fl_taken      (fl_taken),
      .fl_pc         (fl_pc),
      .rt_valid      (rt_valid),
      .rt_tid        (rt_tid),
      .rt_handle     (rt_handle),
      .rt_count      (rt_count),
      .apb_psel      (apb_psel),
      .apb_penable   (apb_penable),
      .apb_pwrite    (apb_pwrite),
      .apb_paddr     (apb_paddr),
      .apb_pwdata    (apb_pwdata),
      .apb_pstrb     (apb_pstrb),
      .apb_pprot     (apb_pprot),
      .apb_prdata    (gates_apb_prdata),
      .apb_pready    (gates_apb_pready),
      .apb_pslverr   (gates_apb_pslverr),
      .itp_lk_valid  (gates_itp_lk_valid),
      .itp_lk_tid    (gates_itp_lk_tid),
      .itp_lk_pc     (gates_itp_lk_pc),
      .itp_lk_fold   (gates_itp_lk_fold),
      .itp_lk_path   (gates_itp_lk_path),
      .itp_hit       (bpu_itp_hit),
      .itp_target    (bpu_itp_target),
      .itp_al_valid  (gates_itp_al_valid),
      .itp_al_tid    (gates_itp_al_tid),
      .itp_al_handle (gates_itp_al_handle),
      .itp_al_ind    (gates_itp_al_ind),
      .itp_al_ovr    (gates_itp_al_ovr),
      .itp_al_target (gates_itp_al_target),
      .itp_rt_valid  (gates_itp_rt_valid),
      .itp_rt_tid    (gates_itp_rt_tid),
      .itp_rt_handle (gates_itp_rt_handle),
      .itp_oc_valid  (gates_itp_oc_valid),
      .itp_oc_ind    (gates_itp_oc_ind),
      .itp_oc_misp   (gates_itp_oc_misp),
      .itp_oc_target (gates_itp_oc_target)
  );
`endif

`ifdef HC_GATES_ITP
  // Predictor netlist beside the RTL, on the inputs of u_itp
  wire          gates_itp_ready;
  wire          gates_itp_hit;
  wire  [ 47:1] gates_itp_target;
  wire  [ 31:0] gates_itp_apb_prdata;
  wire          gates_itp_apb_pready;
  wire          gates_itp_apb_pslverr;

  hc_itp_top_netlist u_gates_itp (
      .clk          (clk),
      .rst_n        (rst_n),
      .itp_ready    (gates_itp_ready),
      .itp_lk_valid (itp_lk_valid),
      .itp_lk_tid   (itp_lk_tid),
      .itp_lk_pc    (itp_lk_pc),
      .itp_lk_fold  (itp_lk_fold),
      .itp_lk_path  (itp_lk_path),
      .itp_hit      (gates_itp_hit),
      .itp_target   (gates_itp_target),
      .itp_al_valid (itp_al_valid),
      .itp_al_tid   (itp_al_tid),
      .itp_al_handle(itp_al_handle),
      .itp_al_ind   (itp_al_ind),
      .itp_al_ovr   (itp_al_ovr),
      .itp_al_target(itp_al_target),
      .itp_rt_valid (itp_port_rt_valid),
      .itp_rt_tid   (itp_port_rt_tid),
      .itp_rt_handle(itp_port_rt_handle),
      .itp_oc_valid (itp_port_oc_valid),
      .itp_oc_ind   (itp_port_oc_ind),
      .itp_oc_misp  (itp_port_oc_misp),
      .itp_oc_target(itp_port_oc_target),
      .apb_psel     (itp_apb_psel),
      .apb_penable  (itp_apb_penable),
      .apb_pwrite   (itp_apb_pwrite),
      .apb_paddr    (itp_apb_paddr),
      .apb_pwdata   (itp_apb_pwdata),
      .apb_pstrb    (itp_apb_pstrb),
      .apb_pprot    (itp_apb_pprot),
      .apb_prdata   (gates_itp_apb_prdata),
      .apb_pready   (gates_itp_apb_pready),
      .apb_pslverr  (gates_itp_apb_pslverr)
  );
`endif

  // Observation points
  wire        mon_grant_valid = u_bpu.mon_grant_valid;
  wire [ 1:0] mon_grant_tid = u_bpu.mon_grant_tid;
  wire [47:0] mon_grant_pc = u_bpu.mon_grant_pc;
  wire        mon_alloc_valid = u_bpu.mon_alloc_valid;
  wire [ 1:0] mon_alloc_tid = u_bpu.mon_alloc_tid;
  wire [ 5:0] mon_alloc_handle = u_bpu.mon_alloc_handle;
  wire [ 3:0] mon_btb_wr_en = u_bpu.mon_btb_wr_en;
  wire [ 9:0] mon_btb_wr_row = u_bpu.mon_btb_wr_row;
  wire [76:0] mon_btb_wr_data = u_bpu.mon_btb_wr_data;
  wire [76:0] mon_btb_wr_mask = u_bpu.mon_btb_wr_mask;
  wire        mon_bim_wr_en = u_bpu.mon_bim_wr_en;
  wire [ 8:0] mon_bim_wr_row = u_bpu.mon_bim_wr_row;
  wire [63:0] mon_bim_wr_data = u_bpu.mon_bim_wr_data;
  wire [63:0] mon_bim_wr_mask = u_bpu.mon_bim_wr_mask;
  wire        mon_pkt_enqueue = u_bpu.mon_pkt_enqueue;
  wire        mon_pkt_drop = u_bpu.mon_pkt_drop;
  wire        mon_sweep_busy = u_bpu.mon_sweep_busy;
  wire         mon_tage_rd_en = u_bpu.mon_tage_rd_en;
  wire [ 69:0] mon_tage_rd_row = u_bpu.mon_tage_rd_row;
  wire [  6:0] mon_tage_wr_en = u_bpu.mon_tage_wr_en;
  wire [ 69:0] mon_tage_wr_row = u_bpu.mon_tage_wr_row;
  wire [307:0] mon_tage_wr_data = u_bpu.mon_tage_wr_data;
  wire [307:0] mon_tage_wr_mask = u_bpu.mon_tage_wr_mask;
  wire [  6:0] mon_tage_wr_age = u_bpu.mon_tage_wr_age;
  wire         mon_age_busy = u_bpu.mon_age_busy;
  wire         mon_override_valid = u_bpu.mon_override_valid;
  wire [  1:0] mon_override_tid = u_bpu.mon_override_tid;
  wire [ 15:0] mon_usealt = u_bpu.mon_usealt;
  wire         mon_grant_stall = u_bpu.mon_grant_stall;
  wire         mon_wait_blocked = u_bpu.mon_wait_blocked;
  wire         mon_ind_override_valid = u_bpu.mon_ind_override_valid;

  // Predictor observation points
  wire         itp_mon_lookup_valid = u_itp.mon_lookup_valid;
  wire [ 44:0] itp_mon_lookup_rows = u_itp.mon_lookup_rows;
  wire [ 59:0] itp_mon_lookup_tags = u_itp.mon_lookup_tags;
  wire         itp_mon_record_wr_en = u_itp.mon_record_wr_en;
  wire [  5:0] itp_mon_record_wr_handle = u_itp.mon_record_wr_handle;
  wire         itp_mon_record_wr_valid = u_itp.mon_record_wr_valid;
  wire [273:0] itp_mon_record_wr_data = u_itp.mon_record_wr_data;
  wire         itp_mon_train_valid = u_itp.mon_train_valid;
  wire         itp_mon_train_rec_valid = u_itp.mon_train_rec_valid;
  wire [  4:0] itp_mon_wr_en = u_itp.mon_wr_en;
  wire [ 44:0] itp_mon_wr_row = u_itp.mon_wr_row;
  wire [319:0] itp_mon_wr_data = u_itp.mon_wr_data;
  wire [319:0] itp_mon_wr_mask = u_itp.mon_wr_mask;
  wire [  9:0] itp_mon_wr_source = u_itp.mon_wr_source;
  wire         itp_mon_pkt_enqueue = u_itp.mon_pkt_enqueue;
  wire         itp_mon_pkt_drop = u_itp.mon_pkt_drop;
  wire         itp_mon_init_busy = u_itp.mon_init_busy;
  wire         itp_mon_age_busy = u_itp.mon_age_busy;
  wire [ 15:0] itp_mon_lfsr = u_itp.mon_lfsr;

  // BTB contents as written at the RAM wrappers, for the return targets seen with RAS_EN clear
  typedef struct packed {
    logic            valid;
    logic [1:0]      tid;
    logic [11:0]     tag;
    logic [1:0][30:0] slots;
  } btb_entry_t;

  typedef struct {
    bit         hit;
    int         way;
    btb_entry_t entry;
    bit         pred_en;
    bit         ras_en;
  } lookup_t;

  // Clock and the two points of every cycle
  event drive_ev;
  event sample_ev;

  always #HalfPeriod clk = ~clk;

  always @(posedge clk) begin
    #DriveDelay;
    ->drive_ev;
    #SampleDelay;
    ->sample_ev;
  end

  // Run state
  string  test_name;
  int     seed;
  longint cycle;
  longint max_cycles;
  longint stall_limit;
  Rng     rng;
  Rng     apb_rng;
  Rng     idle_rng;
  Rng     itp_idle_rng;
  Knobs   knobs;
  Backend backend;
  bit     traffic_on;
  bit     verbose;
  bit     drive_junk;
  bit     idle_zero;
  bit     apb_busy;
  bit     ready_seen;
  longint first_ready_cycle;
  bit     retire_error_first_ready;
  bit     toggle_stop;
  bit     toggle_done;
  int     retire_error_tid;
  longint retire_error_cycle = -1;
  bit [3:0] hold_register;
  bit [3:0] ctrl_shadow = 4'hF;
  bit [4:0] age_period_shadow = 5'd18;
  longint counter_adjust[15];

  // This cycle's port transactions
  flush_t        flush_now;
  resolve_port_t resolve_now;
  retire_port_t  retire_now;
  bit            transfer_blocked;

  // FTQ occupancy as seen from outside
  int     entry_owner[64];
  longint entry_free_from[64];
  int     alloc_order[4][$];
  int     occupancy_max;

  // Measurements
  localparam int Ring = 4096;
  longint grant_cycle_ring[Ring];
  lookup_t grant_lookup_ring[Ring];
  lookup_t handle_lookup[64];
  btb_entry_t btb_shadow[1024][4];
  int     grant_tid_ring[Ring];
  longint unsigned grant_pc_ring[Ring];
  longint alloc_grant_cycle[64];
  longint taken_blocks;
  longint taken_excused;
  bit     stall_ring[Ring];
  int     override_tid_ring[Ring];
  // Flush repair: cycle of the last good flush per thread, and what followed it
  longint repair_flush_cycle[4] = '{-1, -1, -1, -1};
  longint repair_grants;
  longint latency;
  longint repair_grants_at_two;
  longint repair_latency_max;
  longint repair_other_cycles;
  longint repair_other_grants;
  longint taken_next_cycle;
  longint flush_grant_same;
  longint transfers_dropped;
  longint transfers;
  longint grants;
  longint throughput_start = -1;
  longint throughput_cycles;
  longint throughput_allocs;
  longint throughput_flushes;
  longint returns_from_btb;
  longint returns_from_ras;
  longint returns_ras_differs;
  longint grants_by_way[4];
  longint btb_evictions;
  longint btb_kind_rewrites;
  int     proto_errors_sent;

  // Overrides: next grant of the thread after each, and its killed blocks
  localparam int OverrideBins = 8;
  longint override_cycle[4] = '{-1, -1, -1, -1};
  bit     override_disturbed[4];
  longint override_next_grant[OverrideBins + 1];
  longint overrides_seen;
  longint overrides_late;
  longint override_killed;

  // Write wait and aging sweeps
  int     blocked_run;
  int     blocked_run_max;
  longint blocked_cycles;
  longint stall_cycles;
  bit     sweep_running;
  longint sweep_first_cycle;
  longint sweep_last_cycle;
  longint sweep_buffer_cycles;
  longint sweep_blocked_cycles;
  int     sweep_next_row[7];
  longint sweeps_done;
  longint sweep_longest;
  longint sweep_slack_min = -1;

  // Tagged rows: last read per thread, last aging write and last allocation
  localparam int MeetWindow = 16;
  longint row_read_cycle[7][1024][4];
  longint row_age_cycle[7][1024];
  longint row_alloc_cycle[7][1024];
  longint age_alloc_meets;
  longint cross_thread_allocs;
  longint tage_allocations;

  // Training packets of each thread, for flushes of the oldest block
  int     retire_tid_ring[Ring];
  longint retire_cycle_ring[Ring];
  longint packet_cycle[4] = '{-1, -1, -1, -1};
  bit     flush_now_oldest;
  longint oldest_flush_buffered;

  // Idle port cycles whose payload differs from an idle cycle before
  bit   [ 4:0] idle_last;
  logic [66:0] idle_flush_last;
  logic [64:0] idle_resolve_last;
  logic [12:0] idle_retire_last;
  logic [51:0] idle_apb_last;
  logic [51:0] idle_itp_apb_last;
  longint idle_fresh;

  // Flush processing cycles without any grant while another thread was running
  longint repair_idle_cycles;
  longint counter_value[15];

  // Predictor control and counters. The mirror counts what the ports show (IND, MISP, USED,
  // OVERRIDES and DROPPED).
  localparam int ItpCounters = 17;
  bit [1:0] itp_ctrl_shadow = 2'b11;
  bit [4:0] itp_age_period_shadow = 5'd10;
  longint   itp_counter_adjust[ItpCounters];
  longint   itp_counter_value[ItpCounters];
  longint   itp_mirror[ItpCounters];
  longint   itp_increment[ItpCounters];
  bit       itp_apb_busy;
  longint   itp_en_clear_cycle = -1;

  // Predictor table shadow, expected predictions and s1 blocks
  typedef struct packed {
    logic        useful;
    logic [1:0]  conf;
    logic [1:0]  tid;
    logic [11:0] tag;
    logic [46:0] target;
  } itp_entry_t;

  typedef struct {
    longint    cycle;
    bit        valid;
    int        tid;
    bit        hit;
    bit [46:0] target;
  } itp_expect_t;

  typedef struct {
    bit        taken;
    int        end_offset;
    int        end_type;
    bit        far;
    bit        next_known;
    bit [47:0] next_pc;
  } s1_prediction_t;

  itp_entry_t     itp_table[5][512];
  itp_expect_t    itp_expect_ring[Ring];
  s1_prediction_t grant_s1_ring[Ring];
  bit [63:0]      bim_shadow[512];
  int             flush_tid_ring[Ring];
  bit             handle_itp_hit[64];
  bit [47:0]      handle_itp_target[64];
  bit             handle_ind_override[64];
  bit             handle_overridden[64];
  s1_prediction_t handle_s1[64];
  bit             rt_valid_delay[2];
  int             rt_tid_delay[2];
  int             rt_handle_delay;
  bit             retire_valid_last;
  int             retire_tid_last;
  int             retire_handle_last;

  // Predictor sweeps
  int     itp_init_next_row[5];
  bit     itp_sweep_running;
  longint itp_sweep_first_cycle;
  longint itp_sweep_last_cycle;
  int     itp_sweep_next_row[5];
  longint itp_sweeps_done;
  longint itp_sweep_longest;

  // Predictor corner cases
  longint itp_row_age_cycle[5][512];
  longint itp_row_alloc_cycle[5][512];
  longint itp_age_meets;
  longint itp_allocations;
  longint itp_row_meets;
  longint itp_age_row_meets;
  longint itp_zero_tag_lookups;
  longint itp_fast_reuse;
  longint itp_far_hits;
  longint itp_far_misses;
  longint itp_two_slot_ends[2];
  longint itp_end_moved;
  longint itp_flush_override_meets;
  longint itp_drops;
  longint itp_en_masked;
  longint itp_write_meets;
  longint itp_age_busy_reads;
  longint itp_hits_seen;
  int     itp_forced_left;
  longint itp_forced_last = -1000;

  // Allocations and retires of one handle in one cycle. A record is armed by an allocation with a
  // valid lookup and disarmed by a retire, and a met record waits for the next retire of its handle.
  int     itp_meet_permille;
  bit     meet_oc_due[2];
  int     meet_oc_tid;
  int     meet_tid_due[2];
  bit     handle_armed[64];
  bit     handle_met[64];
  longint meet_check_cycle[4];
  bit     meet_check_record[4];
  bit     meet_check_kept[4];
  int     meet_check_handle[4];
  longint itp_meets;
  longint itp_meet_stale;
  longint itp_meet_kept;

  // Reset in mid-traffic. Lookups that hit before the reset are kept, and after it the testbench
  // repeats the ones whose rows the initialization sweep has not cleared yet.
  typedef struct {
    bit [1:0]   tid;
    bit [47:1]  pc;
    bit [237:0] fold;
    bit [15:0]  path;
    bit [44:0]  rows;
    bit [59:0]  tags;
  } itp_context_t;
  itp_context_t itp_contexts[$];
  bit     itp_context_seen[bit [104:0]];
  bit     itp_collect;
  bit     itp_inject_armed;
  longint itp_stale_reads;
  longint itp_stale_last_reads;
  bit     ind_override_ring[Ring];
  longint itp_reset_overrides;
  bit     after_reset;
  bit     sweep_seen;
  longint first_grantable_cycle = -1;
  longint first_grant_cycle = -1;
  longint itp_first_lookups;

  // Indirect override cost
  longint ind_override_cycle[4] = '{-1, -1, -1, -1};
  bit     ind_override_disturbed[4];
  longint ind_override_next_grant[OverrideBins + 1];
  longint ind_overrides_seen;
  longint ind_overrides_late;
  longint ind_override_killed;

  function automatic void fail(string message);
    $display("FAIL %s seed %0d cycle %0d: %s", test_name, seed, cycle, message);
    $fatal(1, "test %s failed", test_name);
  endfunction

  bit oc_reset_seen;  // a reset has been applied since power-up

`ifdef HC_GATES_TOP
  // Netlist against RTL, from the first cycle under reset on
  bit gates_armed;

  function automatic void compare_port(string port, logic [63:0] rtl, logic [63:0] gates);
    if (rtl === gates) return;
    fail($sformatf("netlist differs from the RTL on %s: RTL %0h, netlist %0h", port, rtl, gates));
  endfunction

  function automatic void compare_netlist();
    if (!rst_n) gates_armed = 1;
    if (!gates_armed) return;

`ifdef HC_GATES_BPU
    compare_port("bpu_ready", 64'(bpu_ready), 64'(gates_bpu_ready));
    compare_port("ft_valid", 64'(ft_valid), 64'(gates_ft_valid));
    compare_port("apb_pready", 64'(apb_pready), 64'(gates_apb_pready));
    compare_port("apb_pslverr", 64'(apb_pslverr), 64'(gates_apb_pslverr));

    if (ft_valid) begin
      compare_port("ft_tid", 64'(ft_tid), 64'(gates_ft_tid));
      compare_port("ft_handle", 64'(ft_handle), 64'(gates_ft_handle));
      compare_port("ft_start_pc", 64'(ft_start_pc), 64'(gates_ft_start_pc));
      compare_port("ft_end_offset", 64'(ft_end_offset), 64'(gates_ft_end_offset));
      compare_port("ft_taken", 64'(ft_taken), 64'(gates_ft_taken));
      compare_port("ft_next_pc", 64'(ft_next_pc), 64'(gates_ft_next_pc));
      compare_port("ft_slot_valid", 64'(ft_slot_valid), 64'(gates_ft_slot_valid));
      compare_port("ft_slot_offset", 64'(ft_slot_offset), 64'(gates_ft_slot_offset));
      compare_port("ft_slot_type", 64'(ft_slot_type), 64'(gates_ft_slot_type));
      compare_port("ft_slot_taken", 64'(ft_slot_taken), 64'(gates_ft_slot_taken));
    end

    if (apb_psel && apb_penable && apb_pready && !apb_pwrite)
      compare_port("apb_prdata", 64'(apb_prdata), 64'(gates_apb_prdata));

    // Predictor port group, payloads while their valid is high
    compare_port("itp_lk_valid", 64'(bpu_lk_valid), 64'(gates_itp_lk_valid));
    compare_port("itp_al_valid", 64'(itp_al_valid), 64'(gates_itp_al_valid));
    compare_port("itp_rt_valid", 64'(itp_rt_valid), 64'(gates_itp_rt_valid));
    compare_port("itp_oc_valid", 64'(itp_oc_valid), 64'(gates_itp_oc_valid));
    if (bpu_lk_valid) begin
      compare_port("itp_lk_tid", 64'(bpu_lk_tid), 64'(gates_itp_lk_tid));
      compare_port("itp_lk_pc", 64'(bpu_lk_pc), 64'(gates_itp_lk_pc));
      compare_port("itp_lk_path", 64'(bpu_lk_path), 64'(gates_itp_lk_path));
      for (int i = 0; i < 238; i += 64)
        compare_port($sformatf("itp_lk_fold[%0d+:64]", i), 64'(bpu_lk_fold >> i), 64'(gates_itp_lk_fold >> i));
    end
    if (itp_al_valid) begin
      compare_port("itp_al_tid", 64'(itp_al_tid), 64'(gates_itp_al_tid));
      compare_port("itp_al_handle", 64'(itp_al_handle), 64'(gates_itp_al_handle));
      compare_port("itp_al_ind", 64'(itp_al_ind), 64'(gates_itp_al_ind));
      compare_port("itp_al_ovr", 64'(itp_al_ovr), 64'(gates_itp_al_ovr));
      compare_port("itp_al_target", 64'(itp_al_target), 64'(gates_itp_al_target));
    end
    if (itp_rt_valid) begin
      compare_port("itp_rt_tid", 64'(itp_rt_tid), 64'(gates_itp_rt_tid));
      compare_port("itp_rt_handle", 64'(itp_rt_handle), 64'(gates_itp_rt_handle));
    end
    if (itp_oc_valid) begin
      compare_port("itp_oc_ind", 64'(itp_oc_ind), 64'(gates_itp_oc_ind));
      compare_port("itp_oc_misp", 64'(itp_oc_misp), 64'(gates_itp_oc_misp));
      compare_port("itp_oc_target", 64'(itp_oc_target), 64'(gates_itp_oc_target));
    end
`endif

`ifdef HC_GATES_ITP
    // Every predictor output is defined in every cycle, the target and the
    // read data as zero where they carry nothing
    compare_port("itp_ready", 64'(itp_ready), 64'(gates_itp_ready));
    compare_port("itp_hit", 64'(itp_hit), 64'(gates_itp_hit));
    compare_port("itp_target", 64'(itp_target), 64'(gates_itp_target));
    compare_port("predictor apb_pready", 64'(itp_apb_pready), 64'(gates_itp_apb_pready));
    compare_port("predictor apb_pslverr", 64'(itp_apb_pslverr), 64'(gates_itp_apb_pslverr));
    compare_port("predictor apb_prdata", 64'(itp_apb_prdata), 64'(gates_itp_apb_prdata));
`endif
  endfunction
`endif

  // +keep_going lets a run continue past disagreements, to see what the design does next
  int model_mismatches;

  function automatic void check_model(int status, string event_name);
    if (status == 0) return;
    model_mismatches++;
    if (!$test$plusargs("keep_going") || model_mismatches >= 20)
      fail($sformatf("reference model disagrees at %s (see model message above)", event_name));
  endfunction

  function automatic int plusarg_int(string name, int fallback);
    int value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return fallback;
  endfunction

  // Setup
  function automatic void load_programs();
    string path;
    string message;
    Workload workload;
    longint unsigned place;
    int records = plusarg_int("records", 0);
    for (int t = 0; t < 4; t++) begin
      if (!$value$plusargs($sformatf("prog%0d=%%s", t), path)) continue;
      if (!$value$plusargs($sformatf("place%0d=%%h", t), place)) place = 0;
      workload = new(path);
      message = workload.load(path, records, place);
      if (message != "") fail(message);
      backend.threads[t].workload = workload;
      backend.threads[t].enabled = 1;
      backend.threads[t].stop_pos = (records != 0 && workload.trace.size() > records) ?
          records : workload.trace.size();
      if ($value$plusargs($sformatf("switch%0d=%%s", t), path)) begin
        workload = new(path);
        message = workload.load(path, records, place);
        if (message != "") fail(message);
        backend.threads[t].next_workload = workload;
        backend.threads[t].next_stop_pos = (records != 0 && workload.trace.size() > records) ?
            records : workload.trace.size();
      end
    end
    if (plusarg_int("idle", -1) >= 0) backend.threads[plusarg_int("idle", -1)].idle = 1;
  endfunction

  function automatic void read_knobs();
    knobs.ready_permille = plusarg_int("ready", knobs.ready_permille);
    knobs.hold_on_permille = plusarg_int("hold_on", knobs.hold_on_permille);
    knobs.hold_off_permille = plusarg_int("hold_off", knobs.hold_off_permille);
    knobs.resolve_min = plusarg_int("resolve_min", knobs.resolve_min);
    knobs.resolve_max = plusarg_int("resolve_max", knobs.resolve_max);
    knobs.flush_min = plusarg_int("flush_min", knobs.flush_min);
    knobs.flush_max = plusarg_int("flush_max", knobs.flush_max);
    knobs.retire_min = plusarg_int("retire_min", knobs.retire_min);
    knobs.retire_max = plusarg_int("retire_max", knobs.retire_max);
    knobs.retire_permille = plusarg_int("retire_rate", knobs.retire_permille);
    knobs.replay_permille = plusarg_int("replay", knobs.replay_permille);
    knobs.wrong_resolve_permille = plusarg_int("wrong_resolve", knobs.wrong_resolve_permille);
    knobs.error_permille = plusarg_int("errors", knobs.error_permille);
    knobs.outside_permille = plusarg_int("outside", knobs.outside_permille);
    knobs.restart_retires = plusarg_int("restart_retires", knobs.restart_retires);
    knobs.retire_gate = plusarg_int("retire_gate", knobs.retire_gate);
    knobs.retire_open = plusarg_int("retire_open", knobs.retire_open);
  endfunction

  function automatic void reset_bench_state();
    backend.reset_all();
    foreach (entry_owner[h]) begin
      entry_owner[h] = -1;
      entry_free_from[h] = 0;
    end
    foreach (alloc_order[t]) alloc_order[t].delete();
    foreach (counter_adjust[i]) counter_adjust[i] = 0;
    ctrl_shadow = 4'hF;
    age_period_shadow = 5'd18;
    hold_register = 0;
    foreach (btb_shadow[row, way]) btb_shadow[row][way] = '0;
    ready_seen = 0;
    sweep_running = 0;
    blocked_run = 0;
    foreach (row_age_cycle[i, row]) begin
      row_age_cycle[i][row] = -1000;
      row_alloc_cycle[i][row] = -1000;
      for (int t = 0; t < 4; t++) row_read_cycle[i][row][t] = -1000;
    end

    // Predictor
    itp_ctrl_shadow = 2'b11;
    itp_age_period_shadow = 5'd10;
    foreach (itp_mirror[i]) begin
      itp_mirror[i] = 0;
      itp_counter_adjust[i] = 0;
    end
    foreach (itp_init_next_row[j]) itp_init_next_row[j] = 0;
    itp_sweep_running = 0;
    foreach (itp_row_age_cycle[j, row]) begin
      itp_row_age_cycle[j][row] = -1000;
      itp_row_alloc_cycle[j][row] = -1000;
    end
    foreach (flush_tid_ring[i]) flush_tid_ring[i] = -1;
    rt_valid_delay = '{0, 0};
    retire_valid_last = 0;
    itp_en_clear_cycle = -1;
    meet_oc_due = '{0, 0};
    foreach (handle_armed[h]) begin
      handle_armed[h] = 0;
      handle_met[h] = 0;
    end
    foreach (meet_check_cycle[i]) meet_check_cycle[i] = -1;
  endfunction

  // The model starts from reset, with its predictor cut off from the BPU under +no_itp
  function automatic void model_reset();
    check_model(hcm_reset(seed), "reset");
    if (itp_off) check_model(hcm_itp_enable(0), "predictor disabled");
  endfunction

  // Drive point: fetch model and backend choices for this cycle
  function automatic void drive_ports();
    bit error_cycle;
    bit directed_error;
    int error_mask;
    int tid;
    int handle;

    flush_now = '{default: 0};
    flush_now_oldest = 0;
    resolve_now = '{default: 0};
    retire_now = '{default: 0};
    transfer_blocked = 0;

    for (int t = 0; t < 4; t++)
      if (hold_register[t] ? rng.chance(knobs.hold_off_permille) : rng.chance(knobs.hold_on_permille))
        hold_register[t] = ~hold_register[t];
    ft_hold = hold_register;
    ft_ready = rng.chance(knobs.ready_permille);

    if (rst_n && bpu_ready && !ready_seen) begin
      ready_seen = 1;
      first_ready_cycle = cycle + 1;
    end

    directed_error = rst_n && bpu_ready &&
        ((retire_error_first_ready && first_ready_cycle == cycle + 1) ||
         retire_error_cycle == cycle + 1);

    if (!bpu_ready && drive_junk) begin
      flush_now = '{1, rng.below(4), rng.below(4), rng.below(64), rng.below(16), rng.below(8),
                    rng.below(2), rng.below(2), rng.next() & 48'hFFFF_FFFF_FFFE, 1};
      resolve_now = '{1, rng.below(4), rng.below(64), rng.below(16), rng.below(8), rng.below(2),
                      rng.below(2), rng.next() & 48'hFFFF_FFFF_FFFE, 1};
      retire_now = '{1, rng.below(4), rng.below(64), rng.below(17), 1};
    end else if (rst_n && bpu_ready && traffic_on) begin
      error_cycle = knobs.error_permille > 0 && rng.chance(knobs.error_permille);
      error_mask = error_cycle ? rng.between(1, 7) : 0;
      if (error_cycle) ft_ready = 0;

      // Protocol errors replace the normal transaction of their port
      if (error_mask[0]) begin
        tid = rng.below(4);
        handle = backend.stale_handle(tid);
        if (handle >= 0) begin
          flush_now = '{1, tid, rng.below(2) == 0 ? KindMispredict :
                        (rng.below(2) == 0 ? KindReplay : KindNotBranch),
                        handle, rng.below(16), rng.below(8), rng.below(2), rng.below(2),
                        rng.next() & 48'hFFFF_FFFF_FFFE, 1};
          proto_errors_sent++;
        end
      end else if (!error_cycle) begin
        if (backend.repeat_block == null && knobs.outside_permille > 0 &&
            rng.chance(knobs.outside_permille))
          flush_now = backend.choose_outside_flush(cycle + 1);
        if (!flush_now.valid && itp_forced_left > 0) flush_now = forced_override_flush(cycle + 1);
        if (!flush_now.valid) flush_now = backend.choose_flush(cycle + 1);
        flush_now_oldest = backend.flush_named_oldest;
      end

      if (error_mask[1]) begin
        tid = rng.below(4);
        handle = backend.stale_handle(tid);
        if (handle >= 0) begin
          resolve_now = '{1, tid, handle, rng.below(16), rng.below(6), rng.below(2), rng.below(2),
                          rng.next() & 48'hFFFF_FFFF_FFFE, 1};
          proto_errors_sent++;
        end
      end else begin
        resolve_now = backend.choose_resolve(cycle + 1);
      end

      if (directed_error) begin
        retire_now = '{1, retire_error_tid, backend.stale_handle(retire_error_tid), 0, 1};
        proto_errors_sent++;
      end else if (error_mask[2]) begin
        tid = rng.below(4);
        if (backend.threads[tid].blocks.size() >= 2 && rng.below(2) == 0) begin
          handle = backend.threads[tid].blocks[rng.between(1, backend.threads[tid].blocks.size() - 1)].handle;
        end else begin
          handle = backend.stale_handle(tid);
        end
        if (handle >= 0) begin
          retire_now = '{1, tid, handle, rng.below(17), 1};
          proto_errors_sent++;
        end
      end else if (backend.restart_retires < knobs.restart_retires && backend.repeat_block == null &&
                   !flush_now.valid && rng.chance(2)) begin
        if (backend.choose_restart_retire(cycle + 1, flush_now, retire_now)) proto_errors_sent++;
      end else begin
        retire_now = backend.choose_retire(cycle + 1);
        if (backend.failure != "") fail(backend.failure);
      end
    end

    // Directed erroneous retire in the first cycle of bpu_ready, or at a chosen cycle
    if (directed_error && !traffic_on) begin
      retire_now = '{1, retire_error_tid, backend.stale_handle(retire_error_tid), 0, 1};
      proto_errors_sent++;
    end

    fl_valid = flush_now.valid;
    fl_tid = flush_now.tid[1:0];
    fl_kind = flush_now.kind[1:0];
    fl_handle = flush_now.handle[5:0];
    fl_offset = flush_now.offset[3:0];
    fl_type = flush_now.branch_type[2:0];
    fl_rvc = flush_now.rvc;
    fl_taken = flush_now.taken;
    fl_pc = flush_now.pc[47:0];
    rs_valid = resolve_now.valid;
    rs_tid = resolve_now.tid[1:0];
    rs_handle = resolve_now.handle[5:0];
    rs_offset = resolve_now.offset[3:0];
    rs_type = resolve_now.kind[2:0];
    rs_rvc = resolve_now.rvc;
    rs_taken = resolve_now.taken;
    rs_target = resolve_now.target[47:0];
    rt_valid = retire_now.valid;
    rt_tid = retire_now.tid[1:0];
    rt_handle = retire_now.handle[5:0];
    rt_count = retire_now.count[4:0];
    inject_sweep_lookup();
    drive_meet();
    if (!idle_zero) drive_idle_payloads();
    if (!idle_zero && !apb_busy && !apb_psel) apb_idle_payload();
    if (!idle_zero && !itp_apb_busy && !itp_apb_psel) apb_idle_payload(1);
  endfunction

  // A kept lookup with a row that the sweep has not cleared before this cycle, so that the RAM
  // still holds the entry that hit before the reset. Without one, a lookup is made up whose row and
  // tag in one table are those of an entry left from before the reset.
  function automatic void inject_sweep_lookup();
    int           swept = itp_init_next_row[0];
    int           first = itp_contexts.size() > 0 ? rng.below(itp_contexts.size()) : 0;
    itp_context_t kept;
    itp_entry_t   entry;
    int           row;
    inject_valid = 0;
    if (!itp_inject_armed || rst_n !== 1'b1 || !itp_mon_init_busy || swept > 511 || bpu_lk_valid) return;
    for (int k = 0; k < itp_contexts.size(); k++) begin
      kept = itp_contexts[(first + k) % itp_contexts.size()];
      for (int j = 0; j < 5; j++) begin
        row = int'(kept.rows[9*j+:9]);
        entry = itp_table[j][row];
        if (row < swept || entry.target == 0 || entry.tid != kept.tid || entry.tag != kept.tags[12*j+:12])
          continue;
        inject_valid = 1;
        inject_tid = kept.tid;
        inject_pc = kept.pc;
        inject_fold = kept.fold;
        inject_path = kept.path;
        itp_stale_reads++;
        if (swept >= 510) itp_stale_last_reads++;
        return;
      end
    end

    // Made-up lookup, from the index and tag formulas with the path and other folds zero
    for (int j = 0; j < 5; j++) begin
      for (row = 511; row >= swept; row--) begin
        entry = itp_table[j][row];
        if (entry.target == 0) continue;
        inject_valid = 1;
        inject_tid = entry.tid;
        inject_pc = 47'h8000;
        inject_path = 0;
        inject_fold = '0;
        inject_fold[11*(j+1)+:9] = 9'(row) ^ 9'(32'h10000 >> 5) ^ 9'(32'h10000 >> 14) ^ {entry.tid, 7'b0};
        inject_fold[77+12*(j+1)+:12] = entry.tag ^ 12'(32'h10000 >> 5) ^ 12'(32'h10000 >> 17);
        itp_stale_reads++;
        if (swept >= 510) itp_stale_last_reads++;
        return;
      end
    end
  endfunction

  // In a cycle in which the BPU allocates and exports no retire, the testbench can retire the
  // allocated handle at the predictor's ports itself, with an outcome two cycles later. The BPU
  // has no outcome export then, because it had no retire export. The outcome is an indirect
  // misprediction, so a training that found a record would attempt an allocation.
  function automatic void drive_meet();
    meet_oc_valid = meet_oc_due[1];
    meet_oc_tid = meet_tid_due[1];
    meet_oc_ind = meet_oc_valid;
    meet_oc_misp = meet_oc_valid;
    meet_oc_target = meet_oc_valid ? 47'(rng.next() | 64'h10) : 47'b0;
    meet_oc_due[1] = meet_oc_due[0];
    meet_tid_due[1] = meet_tid_due[0];

    meet_rt_valid = 0;
    if (itp_meet_permille > 0 && !itp_off && rst_n === 1'b1 && itp_ready && itp_al_valid && !itp_rt_valid &&
        rng.chance(itp_meet_permille)) begin
      meet_rt_valid = 1;
      meet_rt_tid = itp_al_tid;
      meet_rt_handle = itp_al_handle;
    end
    meet_oc_due[0] = meet_rt_valid;
    meet_tid_due[0] = int'(meet_rt_tid);
  endfunction

  // Idle payloads get fresh values in every cycle, from a generator of their own so that the
  // traffic of a seed does not change with them
  function automatic void drive_idle_payloads();
    if (!fl_valid) begin
      fl_tid = 2'(idle_rng.next());
      fl_kind = 2'(idle_rng.next());
      fl_handle = 6'(idle_rng.next());
      fl_offset = 4'(idle_rng.next());
      fl_type = 3'(idle_rng.next());
      fl_rvc = 1'(idle_rng.next());
      fl_taken = 1'(idle_rng.next());
      fl_pc = 48'(idle_rng.next());
    end
    if (!rs_valid) begin
      rs_tid = 2'(idle_rng.next());
      rs_handle = 6'(idle_rng.next());
      rs_offset = 4'(idle_rng.next());
      rs_type = 3'(idle_rng.next());
      rs_rvc = 1'(idle_rng.next());
      rs_taken = 1'(idle_rng.next());
      rs_target = 48'(idle_rng.next());
    end
    if (!rt_valid) begin
      rt_tid = 2'(idle_rng.next());
      rt_handle = 6'(idle_rng.next());
      rt_count = 5'(idle_rng.next());
    end
  endfunction

  function automatic void apb_idle_payload(bit itp = 0);
    if (itp) begin
      itp_apb_pwrite = 1'(itp_idle_rng.next());
      itp_apb_paddr = 12'(itp_idle_rng.next());
      itp_apb_pwdata = 32'(itp_idle_rng.next());
      itp_apb_pstrb = 4'(itp_idle_rng.next());
      itp_apb_pprot = 3'(itp_idle_rng.next());
      return;
    end
    apb_pwrite = 1'(idle_rng.next());
    apb_paddr = 12'(idle_rng.next());
    apb_pwdata = 32'(idle_rng.next());
    apb_pstrb = 4'(idle_rng.next());
    apb_pprot = 3'(idle_rng.next());
  endfunction

  // FTQ occupancy: entries held per thread, in allocation order
  function automatic void free_entry(int handle);
    entry_owner[handle] = -1;
    entry_free_from[handle] = cycle + 2;
  endfunction

  function automatic void track_ports();
    int tid;
    int index;
    int total;

    if (mon_alloc_valid) begin
      if (entry_owner[mon_alloc_handle] != -1 || cycle < entry_free_from[mon_alloc_handle])
        fail($sformatf("thread %0d allocated entry %0d, which is not free (owner %0d, free from cycle %0d)",
                       mon_alloc_tid, mon_alloc_handle, entry_owner[mon_alloc_handle],
                       entry_free_from[mon_alloc_handle]));
      entry_owner[mon_alloc_handle] = mon_alloc_tid;
      alloc_order[mon_alloc_tid].push_back(mon_alloc_handle);
      alloc_grant_cycle[mon_alloc_handle] = cycle - 3;
      backend.note_allocation(mon_alloc_handle);
    end

    if (flush_now.valid && !flush_now.erroneous) begin
      tid = flush_now.tid;
      if (flush_now.kind == KindRestart) begin
        foreach (alloc_order[tid][i]) free_entry(alloc_order[tid][i]);
        alloc_order[tid].delete();
      end else begin
        index = -1;
        foreach (alloc_order[tid][i]) if (alloc_order[tid][i] == flush_now.handle) index = i;
        if (index < 0) fail($sformatf("flush names entry %0d, which thread %0d does not hold",
                                      flush_now.handle, tid));
        while (alloc_order[tid].size() > index + 1) free_entry(alloc_order[tid].pop_back());
      end
    end

    if (retire_now.valid && !retire_now.erroneous) begin
      tid = retire_now.tid;
      if (alloc_order[tid].size() == 0 || alloc_order[tid][0] != retire_now.handle)
        fail($sformatf("retire of entry %0d is not the oldest of thread %0d", retire_now.handle, tid));
      free_entry(alloc_order[tid].pop_front());
    end

    total = 0;
    foreach (alloc_order[t]) begin
      if (alloc_order[t].size() > 32) fail($sformatf("thread %0d holds %0d entries", t,
                                                     alloc_order[t].size()));
      total += alloc_order[t].size();
    end
    if (total > 64) fail($sformatf("%0d entries held", total));
    if (total > occupancy_max) occupancy_max = total;
  endfunction

  // Return stack checks against the BTB shadow
  function automatic lookup_t btb_lookup(int tid, bit [47:0] pc);
    lookup_t    result;
    bit [9:0]   set;
    bit [11:0]  tag;
    btb_entry_t entry;
    set = pc[14:5] ^ {2'(tid), 8'b0};
    tag = pc[26:15] ^ pc[38:27];
    result.hit = 0;
    result.pred_en = ctrl_shadow[0];
    result.ras_en = ctrl_shadow[2];
    for (int way = 0; way < 4 && !result.hit; way++) begin
      entry = btb_shadow[set][way];
      if (entry.valid && entry.tid == 2'(tid) && entry.tag == tag) begin
        result.hit = 1;
        result.way = way;
        result.entry = entry;
      end
    end
    return result;
  endfunction

  function automatic void btb_shadow_write();
    btb_entry_t data = mon_btb_wr_data;
    btb_entry_t mask = mon_btb_wr_mask;
    bit         set_full = 1;
    for (int way = 0; way < 4; way++) set_full &= btb_shadow[mon_btb_wr_row][way].valid;

    // Training writes that replace a valid entry, or rewrite only a slot's type and RVC bits
    if (!mon_sweep_busy && $countones(mon_btb_wr_en) == 1) begin
      if (&mask && set_full) btb_evictions++;
      if (mask.slots[0] == 31'h03C0_0000 && mask.slots[1] == 0) btb_kind_rewrites++;
      if (mask.slots[1] == 31'h03C0_0000 && mask.slots[0] == 0) btb_kind_rewrites++;
    end

    for (int way = 0; way < 4; way++)
      if (mon_btb_wr_en[way])
        btb_shadow[mon_btb_wr_row][way] = (btb_shadow[mon_btb_wr_row][way] & ~mask) | (data & mask);
  endfunction

  function automatic bit [47:0] slot_target(bit [47:0] pc, bit [30:0] slot);
    bit [26:0] region = pc[47:21];
    case (slot[21:20])
      2'b01: region = region + 1;
      2'b11: region = region - 1;
      default: ;
    endcase
    return {region, slot[19:0], 1'b0};
  endfunction

  // A taken return predicted with RAS_EN clear must go to its BTB slot's target
  function automatic void check_return_target(int handle, bit [47:0] start_pc, int end_offset,
                                              bit [47:0] next_pc, int path);
    lookup_t   lookup = handle_lookup[handle];
    bit [30:0] slot;
    bit [47:0] target;
    int        found = -1;
    if (!lookup.hit)
      fail($sformatf("block %h of entry %0d ends in a return, but the BTB shadow had no hit at its grant",
                     start_pc, handle));
    for (int i = 0; i < 2 && found < 0; i++) begin
      slot = lookup.entry.slots[i];
      if (slot[30] && int'(slot[29:26]) == end_offset) found = i;
    end
    if (found < 0 || slot[25:23] != 3'(TypeReturn))
      fail($sformatf("block %h of entry %0d ends in a return at offset %0d, which no slot of the BTB shadow holds",
                     start_pc, handle, end_offset));
    target = slot_target(start_pc, lookup.entry.slots[found]);
    if (!lookup.ras_en) begin
      returns_from_btb++;
      if (next_pc != target)
        fail($sformatf("return in block %h predicted %h with RAS_EN clear, BTB slot %0d holds %h (path %0d)",
                       start_pc, next_pc, found, target, path));
    end else begin
      returns_from_ras++;
      if (next_pc != target) returns_ras_differs++;
    end
  endfunction

  function automatic bit other_thread_running(int tid);
    ThreadState thread;
    foreach (backend.threads[u]) begin
      thread = backend.threads[u];
      if (u == tid || !thread.enabled || thread.idle || !thread.started || thread.finished ||
          thread.restart_due || repair_flush_cycle[u] == cycle - 1)
        continue;
      return 1;
    end
    return 0;
  endfunction

  // An override in cycle x kills the thread's grants of x-1 and x-2, and the thread can be
  // granted again in x
  function automatic void measure_overrides();
    int tid;
    int bin;
    if (mon_override_valid) begin
      tid = mon_override_tid;
      overrides_seen++;
      for (int back = 1; back <= 2; back++) begin
        if (grant_cycle_ring[(cycle - back) % Ring] == cycle - back &&
            grant_tid_ring[(cycle - back) % Ring] == tid)
          override_killed++;
      end
      // Past the end of its trace a thread retires nothing, so its credit can run out
      override_cycle[tid] = cycle;
      override_disturbed[tid] = backend.threads[tid].stopped || backend.threads[tid].finished;
    end

    if (mon_grant_valid && override_cycle[mon_grant_tid] >= 0) begin
      tid = mon_grant_tid;
      bin = int'(cycle - override_cycle[tid]);
      override_next_grant[bin < OverrideBins ? bin : OverrideBins]++;
      if (bin != 0 && !override_disturbed[tid]) overrides_late++;
      override_cycle[tid] = -1;
    end

    // A flush or an empty grant cycle explains a later grant
    foreach (override_cycle[t]) begin
      if (override_cycle[t] < 0) continue;
      if (mon_grant_stall || (flush_now.valid && !flush_now.erroneous && flush_now.tid == t))
        override_disturbed[t] = 1;
    end
  endfunction

  // Blocked runs, empty grant cycles and the aging sweep bound
  function automatic void measure_write_wait();
    longint length;
    longint bound;
    bit     done;

    if (mon_wait_blocked) begin
      blocked_run++;
      blocked_cycles++;
      if (blocked_run > blocked_run_max) blocked_run_max = blocked_run;
    end else begin
      blocked_run = 0;
    end
    if (mon_grant_stall) stall_cycles++;
    if (mon_grant_stall && mon_grant_valid) fail("grant in an empty grant cycle");

    for (int i = 0; i < 7; i++) begin
      if (!(mon_tage_wr_en[i] && mon_tage_wr_age[i])) continue;
      if (!mon_age_busy) fail($sformatf("T%0d aging write while no sweep is running", i + 1));
      if (!sweep_running) begin
        sweep_running = 1;
        sweep_first_cycle = cycle;
        sweep_buffer_cycles = 0;
        sweep_blocked_cycles = 0;
        foreach (sweep_next_row[k]) sweep_next_row[k] = 0;
      end
      if (int'(mon_tage_wr_row[10*i+:10]) != sweep_next_row[i])
        fail($sformatf("T%0d aging write to row %0d, expected row %0d", i + 1,
                       mon_tage_wr_row[10*i+:10], sweep_next_row[i]));
      sweep_next_row[i]++;
      sweep_last_cycle = cycle;
    end

    if (sweep_running) begin
      if (|(mon_tage_wr_en & ~mon_tage_wr_age)) sweep_buffer_cycles++;
      if (mon_wait_blocked) sweep_blocked_cycles++;
      done = 1;
      foreach (sweep_next_row[k]) done &= sweep_next_row[k] == 1024;
      if (done) begin
        // Every table advances in each cycle in which it is neither written by the buffer
        // nor blocked by a read of its row
        length = sweep_last_cycle - sweep_first_cycle + 1;
        bound = 1024 + sweep_buffer_cycles + sweep_blocked_cycles;
        if (length > bound)
          fail($sformatf("aging sweep took %0d cycles, bound %0d (%0d buffer write and %0d blocked cycles)",
                         length, bound, sweep_buffer_cycles, sweep_blocked_cycles));
        if (length > sweep_longest) sweep_longest = length;
        if (sweep_slack_min < 0 || bound - length < sweep_slack_min) sweep_slack_min = bound - length;
        sweeps_done++;
        sweep_running = 0;
      end
    end
  endfunction

  // Aging writes near allocations on one row, and allocations into rows that another
  // thread has just read
  function automatic void measure_tagged_rows();
    int tid;
    int row;
    bit [43:0] mask;
    bit [21:0] entry;
    longint last_grant = cycle - 1;

    if (mon_tage_rd_en && grant_cycle_ring[last_grant % Ring] == last_grant) begin
      tid = grant_tid_ring[last_grant % Ring];
      for (int i = 0; i < 7; i++) row_read_cycle[i][mon_tage_rd_row[10*i+:10]][tid] = cycle;
    end

    if (mon_sweep_busy) return;
    for (int i = 0; i < 7; i++) begin
      if (!mon_tage_wr_en[i]) continue;
      row = int'(mon_tage_wr_row[10*i+:10]);
      mask = mon_tage_wr_mask[44*i+:44];
      if (mon_tage_wr_age[i]) begin
        if (cycle - row_alloc_cycle[i][row] <= MeetWindow) age_alloc_meets++;
        row_age_cycle[i][row] = cycle;
        continue;
      end
      for (int half = 0; half < 2; half++) begin
        if (mask[22*half+:22] != '1) continue;
        entry = mon_tage_wr_data[44*i+22*half+:22];
        tage_allocations++;
        row_alloc_cycle[i][row] = cycle;
        if (cycle - row_age_cycle[i][row] <= MeetWindow) age_alloc_meets++;
        for (int t = 0; t < 4; t++) begin
          if (t != int'(entry[21:20]) && cycle - row_read_cycle[i][row][t] <= MeetWindow) begin
            cross_thread_allocs++;
            break;
          end
        end
      end
    end
  endfunction

  function automatic void count_idle_payloads();
    logic [66:0] flush_payload = {fl_tid, fl_kind, fl_handle, fl_offset, fl_type, fl_rvc, fl_taken, fl_pc};
    logic [64:0] resolve_payload = {rs_tid, rs_handle, rs_offset, rs_type, rs_rvc, rs_taken, rs_target};
    logic [12:0] retire_payload = {rt_tid, rt_handle, rt_count};
    logic [51:0] apb_payload = {apb_pwrite, apb_paddr, apb_pwdata, apb_pstrb, apb_pprot};
    logic [51:0] itp_apb_payload = {itp_apb_pwrite, itp_apb_paddr, itp_apb_pwdata, itp_apb_pstrb, itp_apb_pprot};
    bit   [ 4:0] idle = {!itp_apb_psel, !fl_valid, !rs_valid, !rt_valid, !apb_psel};
    if (idle[3] && idle_last[3] && flush_payload != idle_flush_last) idle_fresh++;
    if (idle[2] && idle_last[2] && resolve_payload != idle_resolve_last) idle_fresh++;
    if (idle[1] && idle_last[1] && retire_payload != idle_retire_last) idle_fresh++;
    if (idle[0] && idle_last[0] && apb_payload != idle_apb_last) idle_fresh++;
    if (idle[4] && idle_last[4] && itp_apb_payload != idle_itp_apb_last) idle_fresh++;
    idle_last = idle;
    idle_flush_last = flush_payload;
    idle_resolve_last = resolve_payload;
    idle_retire_last = retire_payload;
    idle_apb_last = apb_payload;
    idle_itp_apb_last = itp_apb_payload;
  endfunction

  // Predictor index and tag hashes
  function automatic void itp_hash(bit [1:0] tid, bit [47:1] pc, bit [237:0] fold, bit [15:0] path,
                                   output bit [44:0] rows, output bit [59:0] tags);
    bit [47:0] address = {pc, 1'b0};
    bit [10:0] index_fold;
    bit [11:0] tag_fold1;
    bit [10:0] tag_fold2;
    bit [ 8:0] rotated;
    for (int j = 1; j <= 5; j++) begin
      index_fold = fold[11*j+:11];
      tag_fold1 = fold[77+12*j+:12];
      tag_fold2 = fold[161+11*j+:11];
      rotated = 9'((path[8:0] << j) | (path[8:0] >> (9 - j)));
      rows[9*(j-1)+:9] = index_fold[8:0] ^ {7'b0, index_fold[10:9]} ^ address[13:5] ^ address[22:14] ^
                         rotated ^ {tid, 7'b0};
      tags[12*(j-1)+:12] = address[16:5] ^ address[28:17] ^ tag_fold1 ^ {tag_fold2, 1'b0};
    end
  endfunction

  // i1 lookup and expected prediction
  function automatic void itp_expect_lookup(bit enable);
    itp_expect_t expected;
    itp_entry_t  entry;
    itp_entry_t  hits[6];
    bit [44:0]   rows;
    bit [59:0]   tags;
    bit [63:0]   mask;
    int          row;
    int          provider = 0;
    int          alternate = 0;
    bit          zero_tag = 0;

    expected.cycle = cycle;
    expected.valid = itp_mon_lookup_valid;
    expected.tid = int'(itp_lk_tid);
    expected.hit = 0;
    expected.target = 0;
    if (itp_ready && itp_mon_lookup_valid != (itp_lk_valid && !itp_mon_init_busy))
      fail($sformatf("predictor lookup valid %0d with itp_lk_valid %0d and initialization sweep %0d",
                     itp_mon_lookup_valid, itp_lk_valid, itp_mon_init_busy));

    if (itp_mon_lookup_valid) begin
      itp_hash(itp_lk_tid, itp_lk_pc, itp_lk_fold, itp_lk_path, rows, tags);
      if (rows != itp_mon_lookup_rows || tags != itp_mon_lookup_tags)
        fail($sformatf("predictor lookup of %h thread %0d reads rows %h tags %h, hashes give %h and %h",
                       {itp_lk_pc, 1'b0}, itp_lk_tid, itp_mon_lookup_rows, itp_mon_lookup_tags, rows, tags));
      for (int j = 1; j <= 5; j++) begin
        row = int'(rows[9*(j-1)+:9]);
        entry = itp_table[j-1][row];

        // A write to the row read in the same cycle goes ahead, and i2 takes the written entry
        if (itp_mon_wr_en[j-1] && int'(itp_mon_wr_row[9*(j-1)+:9]) == row) begin
          mask = itp_mon_wr_mask[64*(j-1)+:64];
          if (itp_mon_wr_source[2*(j-1)+:2] == 2'd1) begin
            entry = '0;
            itp_age_row_meets++;
          end else begin
            entry = (entry & ~mask) | (itp_mon_wr_data[64*(j-1)+:64] & mask);
            itp_row_meets++;
          end
        end

        if (entry.tag == tags[12*(j-1)+:12] && entry.tid == itp_lk_tid) begin
          if (entry.target != 0) begin
            alternate = provider;
            provider = j;
            hits[j] = entry;
          end else if (entry == '0) begin
            zero_tag = 1;
          end
        end
      end
      if (zero_tag) itp_zero_tag_lookups++;
      if (provider != 0 && itp_collect && itp_contexts.size() < 4096 &&
          !itp_context_seen.exists({rows, tags})) begin
        itp_context_seen[{rows, tags}] = 1;
        itp_contexts.push_back('{itp_lk_tid, itp_lk_pc, itp_lk_fold, itp_lk_path, rows, tags});
      end
      if (provider != 0 && !enable) itp_en_masked++;
      expected.hit = provider != 0 && enable;
      if (provider != 0)
        expected.target = hits[provider].conf == 0 && alternate != 0 ? hits[alternate].target :
                                                                      hits[provider].target;
    end
    itp_expect_ring[cycle % Ring] = expected;
  endfunction

  // i3 output check
  function automatic void itp_check_output();
    itp_expect_t expected = itp_expect_ring[(cycle - 2) % Ring];
    if (!itp_ready && itp_hit) fail("itp_hit high before itp_ready");
    if (expected.cycle != cycle - 2) return;
    if (itp_hit != expected.hit || (expected.hit && itp_target != expected.target))
      fail($sformatf("predictor output hit %0d target %h, the tables as written give hit %0d target %h for the lookup of thread %0d in cycle %0d",
                     itp_hit, {itp_target, 1'b0}, expected.hit, {expected.target, 1'b0}, expected.tid,
                     expected.cycle));
    if (itp_hit) itp_hits_seen++;
  endfunction

  // Predictor table writes
  function automatic void itp_table_writes();
    itp_entry_t old_entry;
    itp_entry_t new_entry;
    bit [63:0]  data;
    bit [63:0]  mask;
    int         row;
    bit         done;
    longint     length;

    for (int j = 0; j < 5; j++) begin
      if (!itp_mon_wr_en[j]) continue;
      row = int'(itp_mon_wr_row[9*j+:9]);
      data = itp_mon_wr_data[64*j+:64];
      mask = itp_mon_wr_mask[64*j+:64];
      old_entry = itp_table[j][row];
      new_entry = (old_entry & ~mask) | (data & mask);
      case (itp_mon_wr_source[2*j+:2])
        2'd2: begin
          if (!itp_mon_init_busy) fail($sformatf("predictor T%0d initialization write outside the sweep", j + 1));
          if (row != itp_init_next_row[j] || new_entry != '0)
            fail($sformatf("predictor T%0d initialization write to row %0d leaves %h, expected row %0d cleared",
                           j + 1, row, new_entry, itp_init_next_row[j]));
          itp_init_next_row[j]++;
        end
        2'd1: begin
          if (!itp_mon_age_busy) fail($sformatf("predictor T%0d aging write while no sweep runs", j + 1));
          if (data != 0 || mask != 64'h8000_0000_0000_0000)
            fail($sformatf("predictor T%0d aging write with data %h mask %h", j + 1, data, mask));
          if (!itp_sweep_running) begin
            itp_sweep_running = 1;
            itp_sweep_first_cycle = cycle;
            foreach (itp_sweep_next_row[k]) itp_sweep_next_row[k] = 0;
          end
          if (row != itp_sweep_next_row[j])
            fail($sformatf("predictor T%0d aging write to row %0d, expected row %0d", j + 1, row,
                           itp_sweep_next_row[j]));
          itp_sweep_next_row[j]++;
          itp_sweep_last_cycle = cycle;
          if (cycle - itp_row_alloc_cycle[j][row] <= MeetWindow) itp_age_meets++;
          itp_row_age_cycle[j][row] = cycle;
        end
        2'd0: begin
          if (itp_mon_init_busy) fail($sformatf("predictor T%0d buffered write during the initialization sweep", j + 1));
          if (mask != '1) fail($sformatf("predictor T%0d buffered write with mask %h", j + 1, mask));
          if (new_entry.conf == 0 && !new_entry.useful &&
              (old_entry.tag != new_entry.tag || old_entry.tid != new_entry.tid || old_entry.target == 0)) begin
            itp_allocations++;
            itp_row_alloc_cycle[j][row] = cycle;
            if (cycle - itp_row_age_cycle[j][row] <= MeetWindow) itp_age_meets++;
          end
        end
        default: fail($sformatf("predictor T%0d write with source 3", j + 1));
      endcase
      itp_table[j][row] = new_entry;
    end

    // A sweep ends when every table has written row 511, within 1,024 cycles of its first write
    if (itp_sweep_running) begin
      done = 1;
      foreach (itp_sweep_next_row[k]) done &= itp_sweep_next_row[k] == 512;
      if (done) begin
        length = itp_sweep_last_cycle - itp_sweep_first_cycle + 1;
        if (length > 1024) fail($sformatf("predictor aging sweep took %0d cycles, bound 1,024", length));
        if (length > itp_sweep_longest) itp_sweep_longest = length;
        itp_sweeps_done++;
        itp_sweep_running = 0;
      end
    end
  endfunction

  // Predictor counter at an address
  function automatic int itp_counter_index(bit [11:0] address);
    int offset = int'({address[11:3], 3'b0});
    if (offset >= 'h100 && offset < 'h180 && (offset - 'h100) % 32 < 24)
      return 3 * ((offset - 'h100) / 32) + ((offset - 'h100) % 32) / 8;
    if (offset >= 'h180 && offset <= 'h1A0) return 12 + (offset - 'h180) / 8;
    return -1;
  endfunction

  function automatic bit itp_mirrored(int index);
    return index <= 12 || index == 15;
  endfunction

  function automatic string itp_counter_name(int index);
    string kinds[3] = '{"IND", "MISP", "USED"};
    string totals[5] = '{"OVERRIDES", "ALLOCS", "ALLOC_FAIL", "DROPPED", "NO_RECORD"};
    if (index < 12) return $sformatf("%s_T%0d", kinds[index % 3], index / 3);
    return totals[index - 12];
  endfunction

  function automatic bit [11:0] itp_counter_address(int index);
    if (index < 12) return 12'h100 + 12'(32 * (index / 3) + 8 * (index % 3));
    return 12'h180 + 12'(8 * (index - 12));
  endfunction

  // An APB write to a predictor counter wins over that cycle's increment. The adjustment keeps
  // the model's count comparable.
  function automatic void itp_counter_write();
    int        index = itp_counter_index(itp_apb_paddr);
    longint    old_value;
    bit [63:0] value;
    if (index < 0) return;
    old_value = itp_mirrored(index) ? itp_mirror[index] : hcm_itp_counter(index) + itp_counter_adjust[index];
    value = 64'(old_value);
    for (int b = 0; b < 4; b++)
      if (itp_apb_pstrb[b]) value[32*itp_apb_paddr[2]+8*b+:8] = itp_apb_pwdata[8*b+:8];
    if (itp_mirrored(index)) begin
      if (itp_increment[index] != 0) itp_write_meets++;
      itp_counter_adjust[index] += longint'(value) - (old_value + itp_increment[index]);
      itp_mirror[index] = longint'(value);
      itp_increment[index] = 0;
    end else begin
      itp_counter_adjust[index] += longint'(value) - old_value;
    end
  endfunction

  // Port group and counter increments
  function automatic void itp_observe();
    int tid;
    foreach (itp_increment[i]) itp_increment[i] = 0;
    if (itp_ready !== bpu_ready) fail($sformatf("itp_ready %0d with bpu_ready %0d", itp_ready, bpu_ready));
    if (!itp_ready && itp_apb_pready) fail("predictor apb_pready high before itp_ready");

    if (itp_al_valid != mon_alloc_valid ||
        (itp_al_valid && (itp_al_tid != mon_alloc_tid || itp_al_handle != mon_alloc_handle)))
      fail($sformatf("allocation export %0d/t%0d/h%0d, FTQ allocation %0d/t%0d/h%0d", itp_al_valid,
                     itp_al_tid, itp_al_handle, mon_alloc_valid, mon_alloc_tid, mon_alloc_handle));
    if (itp_al_valid && itp_al_ind && bpu_itp_hit && itp_al_target != bpu_itp_target)
      fail($sformatf("block of entry %0d ends at an indirect slot with a predictor hit on %h, exports %h",
                     itp_al_handle, {bpu_itp_target, 1'b0}, {itp_al_target, 1'b0}));
    if (itp_al_valid && itp_al_ovr && !(itp_al_ind && bpu_itp_hit))
      fail($sformatf("indirect override flag on entry %0d without an indirect end and a hit", itp_al_handle));
    if (mon_ind_override_valid != (itp_al_valid && itp_al_ovr) ||
        (mon_ind_override_valid && (!mon_override_valid || mon_override_tid != itp_al_tid)))
      fail($sformatf("indirect override %0d/t%0d, override %0d, allocation export %0d with flag %0d",
                     mon_ind_override_valid, mon_override_tid, mon_override_valid, itp_al_valid, itp_al_ovr));

    // The retire export follows a good retire by one cycle and the outcome by two more
    if (itp_rt_valid != retire_valid_last ||
        (itp_rt_valid && (int'(itp_rt_tid) != retire_tid_last || int'(itp_rt_handle) != retire_handle_last)))
      fail($sformatf("retire export %0d/t%0d/h%0d after the retire %0d/t%0d/h%0d", itp_rt_valid, itp_rt_tid,
                     itp_rt_handle, retire_valid_last, retire_tid_last, retire_handle_last));
    if (itp_oc_valid != rt_valid_delay[1]) fail("outcome export not two cycles after its retire export");
    if (itp_oc_valid && !itp_oc_misp && itp_oc_target != 0) fail("outcome target without a mispredict");
    if (itp_oc_valid && itp_oc_misp && !itp_oc_ind) fail("outcome mispredict without an indirect end");

    // Counter increments of this cycle
    if (itp_oc_valid) begin
      tid = rt_tid_delay[1];
      itp_increment[3*tid] += itp_oc_ind;
      itp_increment[3*tid+1] += itp_oc_misp;
    end
    if (meet_oc_valid) begin
      itp_increment[3*meet_oc_tid] += meet_oc_ind;
      itp_increment[3*meet_oc_tid+1] += meet_oc_misp;
    end
    if (itp_al_valid && itp_al_ind && itp_hit) itp_increment[3*int'(itp_al_tid)+2]++;
    if (itp_al_valid && itp_al_ovr) itp_increment[12]++;
    if (itp_mon_pkt_drop) begin
      itp_increment[15]++;
      itp_drops++;
    end
    if (itp_apb_psel && itp_apb_penable && itp_apb_pready && itp_apb_pwrite && !itp_apb_pslverr)
      itp_counter_write();
    foreach (itp_mirror[i]) itp_mirror[i] += itp_increment[i];

    // Handle h retired and allocated again in the next cycle, the earliest the FTQ allows
    if (itp_al_valid && rt_valid_delay[0] && rt_handle_delay == int'(itp_al_handle)) itp_fast_reuse++;
    rt_handle_delay = int'(itp_rt_handle);
    rt_valid_delay[1] = rt_valid_delay[0];
    rt_tid_delay[1] = rt_tid_delay[0];
    rt_valid_delay[0] = itp_rt_valid;
    rt_tid_delay[0] = int'(itp_rt_tid);
    retire_valid_last = retire_now.valid && !retire_now.erroneous && bpu_ready;
    retire_tid_last = retire_now.tid;
    retire_handle_last = retire_now.handle;
  endfunction

  // Trainings at the predictor's ports against its model and the rule for an allocation and a
  // retire of one handle in one cycle: the record is written and stays valid, and the training
  // finds no record. The next retire of the handle then trains the met record.
  function automatic void itp_meet_observe();
    int          slot = int'(cycle % 4);
    int          due = int'((cycle + 2) % 4);
    int          training;
    int          handle;
    bit          met;
    itp_expect_t looked = itp_expect_ring[(cycle - 2) % Ring];

    if (!itp_off) begin
      training = hcm_itp_training();
      if (itp_mon_train_valid != training[0] || (training[0] && itp_mon_train_rec_valid != training[1]))
        fail($sformatf("predictor training %0d with record %0d, model has %0d with record %0d",
                       itp_mon_train_valid, itp_mon_train_rec_valid, training[0], training[1]));
    end

    if (meet_check_cycle[slot] == cycle) begin
      if (!itp_mon_train_valid || itp_mon_train_rec_valid != meet_check_record[slot])
        fail($sformatf("training of handle %0d %0s, expected %0s", meet_check_handle[slot],
                       !itp_mon_train_valid ? "missing" : itp_mon_train_rec_valid ? "with a record" : "without a record",
                       meet_check_record[slot] ? "the record of its met allocation" : "no record after the meeting"));
      if (meet_check_kept[slot]) itp_meet_kept++;
      meet_check_cycle[slot] = -1;
    end
    if (!itp_ready) return;

    met = itp_al_valid && itp_port_rt_valid && itp_al_handle == itp_port_rt_handle;
    if (itp_port_rt_valid) begin
      handle = int'(itp_port_rt_handle);
      if (met) begin
        itp_meets++;
        if (handle_armed[handle]) itp_meet_stale++;
      end
      if (met || handle_met[handle]) begin
        meet_check_cycle[due] = cycle + 2;
        meet_check_record[due] = !met && handle_armed[handle];
        meet_check_kept[due] = !met && handle_armed[handle];
        meet_check_handle[due] = handle;
      end
      handle_armed[handle] = 0;
      handle_met[handle] = 0;
    end
    if (itp_al_valid) begin
      handle_armed[itp_al_handle] = looked.cycle == cycle - 2 && looked.valid;
      handle_met[itp_al_handle] = met;
    end
  endfunction

  // s1 block of a grant from the BTB and bimodal shadows. A return predicted from the stack has no
  // known next PC here.
  function automatic s1_prediction_t s1_predict(int tid, bit [47:0] pc, lookup_t lookup);
    s1_prediction_t result;
    bit [12:0] index = {pc[15:5] ^ pc[26:16], 2'(tid)};
    bit [ 3:0] counters = 4'(bim_shadow[index[12:4]] >> (4 * index[3:0]));
    bit [30:0] slot;
    int        first;
    int        offset;
    int        kind;
    bit        slot_in[2];

    result.taken = 0;
    result.end_offset = 15;
    result.end_type = NoBranch;
    result.far = 0;
    result.next_known = 1;
    result.next_pc = {pc[47:5] + 43'd1, 5'b0};
    if (!lookup.hit || !lookup.pred_en) return result;

    for (int i = 0; i < 2; i++)
      slot_in[i] = lookup.entry.slots[i][30] && lookup.entry.slots[i][29:26] >= pc[4:1];
    if (slot_in[0] && slot_in[1] && lookup.entry.slots[0][29:26] == lookup.entry.slots[1][29:26])
      slot_in[1] = 0;
    first = slot_in[1] && (!slot_in[0] || lookup.entry.slots[1][29:26] < lookup.entry.slots[0][29:26]) ? 1 : 0;
    for (int k = 0; k < 2; k++) begin
      int i = k == 0 ? first : 1 - first;
      if (!slot_in[i]) continue;
      slot = lookup.entry.slots[i];
      offset = int'(slot[29:26]);
      kind = int'(slot[25:23]);
      if (kind == 0 && !counters[2*i+1]) continue;
      result.taken = 1;
      result.end_offset = offset;
      result.end_type = kind;
      if (slot[21:20] == 2'b10) result.far = 1;
      else if (kind == TypeReturn && lookup.ras_en) result.next_known = 0;
      else result.next_pc = slot_target(pc, slot);
      break;
    end
    return result;
  endfunction

  function automatic void bim_shadow_write();
    bim_shadow[mon_bim_wr_row] = (bim_shadow[mon_bim_wr_row] & ~mon_bim_wr_mask) |
                                 (mon_bim_wr_data & mon_bim_wr_mask);
  endfunction

  // Block in s3 of a thread at cycle x, granted in x-3 and not killed by a flush or an override
  function automatic bit s3_block_alive(int tid, longint at);
    longint granted = at - 3;
    if (granted < 0 || grant_cycle_ring[granted % Ring] != granted || grant_tid_ring[granted % Ring] != tid)
      return 0;
    return flush_tid_ring[(at - 3) % Ring] != tid && flush_tid_ring[(at - 2) % Ring] != tid &&
           override_tid_ring[(at - 2) % Ring] != tid && override_tid_ring[(at - 1) % Ring] != tid;
  endfunction

  // The s3 block at cycle x would take an indirect override, as far as the testbench can tell
  // from its s1 prediction and the predictor's expected output
  function automatic bit expect_ind_override(int tid, longint at);
    itp_expect_t    expected = itp_expect_ring[(at - 2) % Ring];
    s1_prediction_t s1 = grant_s1_ring[(at - 3) % Ring];
    if (itp_off || !s3_block_alive(tid, at)) return 0;
    if (expected.cycle != at - 2 || !expected.valid || expected.tid != tid || !expected.hit) return 0;
    return s1.taken && is_indirect(s1.end_type) &&
           (!s1.next_known || s1.next_pc != {expected.target, 1'b0});
  endfunction

  // A flush processed in the cycle of an indirect override wins, and the block is killed
  function automatic void itp_flush_meets();
    int tid;
    longint presented = cycle - 1;
    tid = flush_tid_ring[presented % Ring];
    if (tid < 0) return;
    if (mon_override_valid && int'(mon_override_tid) == tid)
      fail($sformatf("thread %0d overridden in the cycle that processes its flush", tid));
    if (itp_al_valid && int'(itp_al_tid) == tid)
      fail($sformatf("thread %0d allocated entry %0d in the cycle that processes its flush", tid, itp_al_handle));
    if (expect_ind_override(tid, cycle)) itp_flush_override_meets++;
  endfunction

  // An indirect override in cycle x kills the thread's grants of x-1 and x-2, and the thread can
  // be granted again in x
  function automatic void measure_ind_overrides();
    int tid;
    int bin;
    ind_override_ring[cycle % Ring] = mon_ind_override_valid;
    if (mon_ind_override_valid) begin
      tid = mon_override_tid;
      ind_overrides_seen++;
      for (int back = 1; back <= 2; back++)
        if (grant_cycle_ring[(cycle - back) % Ring] == cycle - back && grant_tid_ring[(cycle - back) % Ring] == tid)
          ind_override_killed++;
      ind_override_cycle[tid] = cycle;
      ind_override_disturbed[tid] = backend.threads[tid].stopped || backend.threads[tid].finished;
    end
    if (mon_grant_valid && ind_override_cycle[mon_grant_tid] >= 0) begin
      tid = mon_grant_tid;
      bin = int'(cycle - ind_override_cycle[tid]);
      ind_override_next_grant[bin < OverrideBins ? bin : OverrideBins]++;
      if (bin != 0 && !ind_override_disturbed[tid]) ind_overrides_late++;
      ind_override_cycle[tid] = -1;
    end
    foreach (ind_override_cycle[t]) begin
      if (ind_override_cycle[t] < 0) continue;
      if (mon_grant_stall || (flush_now.valid && !flush_now.erroneous && flush_now.tid == t))
        ind_override_disturbed[t] = 1;
    end
  endfunction

  // Predictor checks at the transfer
  function automatic void itp_transfer(Block block);
    lookup_t        lookup = handle_lookup[block.handle];
    s1_prediction_t s1 = handle_s1[block.handle];
    bit [30:0]      slot;
    bit [47:0]      next_window = {block.start_pc[47:5] + 43'd1, 5'b0};
    block.ind_override = handle_ind_override[block.handle];
    block.ras_en = lookup.ras_en;

    // A block without an override is its s1 block
    if (!handle_overridden[block.handle] &&
        (block.taken != s1.taken || block.end_offset != s1.end_offset ||
         (s1.next_known && block.next_pc != s1.next_pc)))
      fail($sformatf("block %s was not overridden, the BTB and bimodal contents give end %0d taken %0d next %h",
                     block.describe(), s1.end_offset, s1.taken, s1.next_pc));

    if (s1.far && block.taken && block.end_offset == s1.end_offset) begin
      if (handle_itp_hit[block.handle]) begin
        itp_far_hits++;
        if (block.next_pc != handle_itp_target[block.handle])
          fail($sformatf("far slot block %h with a predictor hit on %h goes to %h", block.start_pc,
                         handle_itp_target[block.handle], block.next_pc));
      end else begin
        itp_far_misses++;
        if (block.next_pc != next_window)
          fail($sformatf("far slot block %h without a predictor hit goes to %h, not to the next window",
                         block.start_pc, block.next_pc));
      end
    end

    if (lookup.hit && block.taken && lookup.entry.slots[0][30] && lookup.entry.slots[1][30] &&
        is_indirect(int'(lookup.entry.slots[0][25:23])) && is_indirect(int'(lookup.entry.slots[1][25:23]))) begin
      for (int i = 0; i < 2; i++) begin
        slot = lookup.entry.slots[i];
        if (int'(slot[29:26]) == block.end_offset) itp_two_slot_ends[i]++;
      end
    end
  endfunction

  // Allocation export
  function automatic void itp_allocation();
    s1_prediction_t s1;
    if (!itp_al_valid) return;
    s1 = grant_s1_ring[(cycle - 3) % Ring];
    handle_itp_hit[itp_al_handle] = bpu_itp_hit;
    handle_itp_target[itp_al_handle] = {bpu_itp_target, 1'b0};
    handle_ind_override[itp_al_handle] = itp_al_ovr;
    handle_overridden[itp_al_handle] = mon_override_valid && mon_override_tid == itp_al_tid;
    handle_s1[itp_al_handle] = s1;
    if (s1.taken && s1.end_type == 0 && itp_al_ind) begin
      itp_end_moved++;
      if (!handle_overridden[itp_al_handle])
        fail($sformatf("entry %0d ends at an indirect slot, its s1 block at a branch, and it was not overridden",
                       itp_al_handle));
    end
  endfunction

  // Replay flush presented one cycle before an expected indirect override of the same thread
  function automatic flush_t forced_override_flush(longint now);
    flush_t flush;
    flush.valid = 0;
    if (itp_forced_left <= 0 || now - itp_forced_last < 40) return flush;
    for (int t = 0; t < 4; t++) begin
      if (flush_tid_ring[(now - 1) % Ring] == t || !expect_ind_override_next(t, now + 1)) continue;
      flush = backend.force_replay(t, now);
      if (flush.valid) begin
        itp_forced_left--;
        itp_forced_last = now;
        return flush;
      end
    end
    return flush;
  endfunction

  // As expect_ind_override, decided one cycle ahead: the block is in s2 and its lookup is done
  function automatic bit expect_ind_override_next(int tid, longint at);
    itp_expect_t    expected = itp_expect_ring[(at - 2) % Ring];
    s1_prediction_t s1 = grant_s1_ring[(at - 3) % Ring];
    longint         granted = at - 3;
    if (itp_off || granted < 0 || grant_cycle_ring[granted % Ring] != granted ||
        grant_tid_ring[granted % Ring] != tid)
      return 0;
    if (flush_tid_ring[(at - 3) % Ring] == tid || override_tid_ring[(at - 2) % Ring] == tid) return 0;
    if (expected.cycle != at - 2 || !expected.valid || expected.tid != tid || !expected.hit) return 0;
    return s1.taken && is_indirect(s1.end_type) &&
           (!s1.next_known || s1.next_pc != {expected.target, 1'b0});
  endfunction

  // Sample point: observe, call the model in event order, then update the fetch and backend models
  function automatic void sample_ports();
    Block  block;
    int    slot;
    longint grant_cycle;
    int    ring_index;
    bit    itp_lookup_enable;

    cycle++;
`ifdef HC_GATES_TOP
    compare_netlist();
`endif
    count_idle_payloads();
    // The outcome fields are zero whenever their valid is low, in reset too. Flops
    // power up random, so the check starts with the first reset.
    if (!rst_n) oc_reset_seen = 1;
    if (oc_reset_seen && !itp_oc_valid && (itp_oc_ind || itp_oc_misp || itp_oc_target != 0))
      fail($sformatf("outcome fields %0d/%0d/%h without itp_oc_valid (reset %0d)", itp_oc_ind, itp_oc_misp,
                     {itp_oc_target, 1'b0}, !rst_n));
    if (!rst_n) return;

    if (!bpu_ready && (ft_valid || apb_pready))
      fail("ft_valid or apb_pready high before bpu_ready");
    if (ft_valid && ft_hold[ft_tid]) fail($sformatf("ft_valid for thread %0d while its hold bit is set", ft_tid));

    check_model(hcm_cycle(cycle), "cycle start");
    if (meet_rt_valid) begin
      if (itp_rt_valid) fail($sformatf("testbench retire of handle %0d over a retire export", meet_rt_handle));
      check_model(hcm_itp_port_retire(int'(meet_rt_tid), int'(meet_rt_handle)), "testbench retire");
    end
    if (meet_oc_valid) begin
      if (itp_oc_valid) fail("testbench outcome over an outcome export");
      check_model(hcm_itp_port_outcome(int'(meet_oc_ind), int'(meet_oc_misp), longint'({meet_oc_target, 1'b0})),
                  "testbench outcome");
    end

    // Use-alternate counters as the s2 stage reads them in this cycle
    for (int t = 0; t < 4; t++)
      if (longint'(mon_usealt[4*t+:4]) != hcm_usealt(t))
        fail($sformatf("thread %0d use-alternate counter is %0d, model has %0d", t,
                       mon_usealt[4*t+:4], hcm_usealt(t)));
    if (!itp_off && itp_mon_lfsr != 16'(hcm_itp_lfsr()))
      fail($sformatf("predictor LFSR is %h, model has %h", itp_mon_lfsr, 16'(hcm_itp_lfsr())));

    if (verbose)
      $display("cycle %0d: ready %0d grant %0d/t%0d/%h alloc %0d/t%0d/h%0d ft %0d%0d/t%0d/h%0d/%h btb_wr %b/%0d bim_wr %0d/%0d sweep %0d pkt %0d%0d rs %0d fl %0d rt %0d",
               cycle, bpu_ready, mon_grant_valid, mon_grant_tid, mon_grant_pc, mon_alloc_valid,
               mon_alloc_tid, mon_alloc_handle, ft_valid, ft_ready, ft_tid, ft_handle, ft_start_pc,
               mon_btb_wr_en, mon_btb_wr_row, mon_bim_wr_en, mon_bim_wr_row, mon_sweep_busy,
               mon_pkt_enqueue, mon_pkt_drop, rs_valid, fl_valid, rt_valid);
    if (verbose && (mon_tage_rd_en || mon_tage_wr_en != 0 || mon_override_valid || mon_wait_blocked ||
                    mon_grant_stall))
      $display("cycle %0d: tage_rd %0d/%h tage_wr %b/%h age %b busy %0d ovr %0d/t%0d stall %0d blocked %0d usealt %h",
               cycle, mon_tage_rd_en, mon_tage_rd_row, mon_tage_wr_en, mon_tage_wr_row, mon_tage_wr_age,
               mon_age_busy, mon_override_valid, mon_override_tid, mon_grant_stall, mon_wait_blocked,
               mon_usealt);

    if (apb_psel && apb_penable && apb_pready && apb_pwrite && !apb_pslverr) begin
      if (apb_paddr == 12'h004) begin
        if (apb_pstrb[0]) ctrl_shadow = apb_pwdata[3:0];
        check_model(hcm_ctrl_write(int'(ctrl_shadow)), "CTRL write");
      end else if (apb_paddr == 12'h008) begin
        if (apb_pstrb[0]) age_period_shadow = apb_pwdata[4:0];
        check_model(hcm_age_period(int'(age_period_shadow)), "AGE_PERIOD write");
      end else if (apb_paddr == 12'h00C) begin
        check_model(hcm_clear_errors(apb_pstrb[0] ? int'(apb_pwdata[2:1]) << 1 : 0), "STATUS write");
      end
    end

    // CTRL.EN reaches the lookups from the cycle after the access phase
    itp_lookup_enable = itp_ctrl_shadow[0];
    if (itp_apb_psel && itp_apb_penable && itp_apb_pready && itp_apb_pwrite && !itp_apb_pslverr) begin
      if (itp_apb_paddr == 12'h004) begin
        if (itp_apb_pstrb[0]) itp_ctrl_shadow = itp_apb_pwdata[1:0];
        if (!itp_ctrl_shadow[0] && itp_en_clear_cycle < 0) itp_en_clear_cycle = cycle;
        if (itp_ctrl_shadow[0]) itp_en_clear_cycle = -1;
        check_model(hcm_itp_ctrl_write(int'(itp_ctrl_shadow)), "predictor CTRL write");
      end else if (itp_apb_paddr == 12'h008) begin
        if (itp_apb_pstrb[0]) itp_age_period_shadow = itp_apb_pwdata[4:0];
        check_model(hcm_itp_age_period(int'(itp_age_period_shadow)), "predictor AGE_PERIOD write");
      end
    end

    check_model(hcm_tage_read(int'(mon_tage_rd_en), mon_tage_rd_row), "tagged read");
    if (mon_override_valid) check_model(hcm_override(int'(mon_override_tid)), "override");

    if (mon_grant_valid) begin
      grants++;
      check_model(hcm_grant(int'(mon_grant_tid), longint'(mon_grant_pc)), "grant");
      ring_index = int'(cycle % Ring);
      grant_cycle_ring[ring_index] = cycle;
      grant_tid_ring[ring_index] = mon_grant_tid;
      grant_pc_ring[ring_index] = mon_grant_pc;
      grant_lookup_ring[ring_index] = btb_lookup(int'(mon_grant_tid), mon_grant_pc);
      grant_s1_ring[ring_index] = s1_predict(int'(mon_grant_tid), mon_grant_pc, grant_lookup_ring[ring_index]);
      if (grant_lookup_ring[ring_index].hit) grants_by_way[grant_lookup_ring[ring_index].way]++;
    end
    if (mon_alloc_valid) begin
      check_model(hcm_alloc(int'(mon_alloc_tid), int'(mon_alloc_handle)), "allocation");
      ring_index = int'((cycle - 3) % Ring);
      if (grant_cycle_ring[ring_index] != cycle - 3 || grant_tid_ring[ring_index] != mon_alloc_tid)
        fail($sformatf("entry %0d allocated for thread %0d without its grant three cycles earlier",
                       mon_alloc_handle, mon_alloc_tid));
      handle_lookup[mon_alloc_handle] = grant_lookup_ring[ring_index];
    end
    if (ft_valid && ft_ready)
      check_model(hcm_fetch(int'(ft_tid), int'(ft_handle), longint'(ft_start_pc), int'(ft_end_offset),
                            int'(ft_taken), longint'(ft_next_pc), int'(ft_slot_valid),
                            int'(ft_slot_offset), int'(ft_slot_type), int'(ft_slot_taken)),
                  "fetch-target transfer");

    // Predictor lookup, output and the BPU's use of it. With +no_itp the model has no predictor
    // and checks only the BPU's side, so it gets what the BPU sees.
    if (!itp_off)
      check_model(hcm_itp_lookup(int'(itp_mon_lookup_valid), itp_mon_lookup_rows, itp_mon_lookup_tags),
                  "predictor lookup");
    check_model(hcm_itp_predict(int'(bpu_itp_hit), longint'({bpu_itp_target, 1'b0})), "predictor output");
    check_model(hcm_itp_ind_override(int'(mon_ind_override_valid), int'(mon_override_tid)), "indirect override");
    if (itp_al_valid)
      check_model(hcm_itp_alloc(int'(itp_al_tid), int'(itp_al_handle), int'(itp_al_ind), int'(itp_al_ovr),
                                longint'({itp_al_target, 1'b0})), "allocation export");
    if (itp_mon_record_wr_en && !itp_off)
      check_model(hcm_itp_record(int'(itp_mon_record_wr_handle), int'(itp_mon_record_wr_valid),
                                 itp_mon_record_wr_data), "predictor record write");

    if (mon_pkt_enqueue || mon_pkt_drop)
      check_model(hcm_packet(int'(mon_pkt_enqueue), int'(mon_pkt_drop)), "write-buffer decision");
    if (mon_btb_wr_en != 0) begin
      check_model(hcm_btb_write(int'(mon_btb_wr_en), int'(mon_btb_wr_row), mon_btb_wr_data,
                                mon_btb_wr_mask, int'(mon_sweep_busy)), "BTB write");
      btb_shadow_write();
    end
    if (mon_bim_wr_en) begin
      check_model(hcm_bim_write(int'(mon_bim_wr_row), mon_bim_wr_data, mon_bim_wr_mask,
                                int'(mon_sweep_busy)), "bimodal write");
      bim_shadow_write();
    end
    for (int i = 0; i < 7; i++) begin
      if (mon_tage_wr_en[i])
        check_model(hcm_tage_write(i + 1, int'(mon_tage_wr_row[10*i+:10]), mon_tage_wr_data[44*i+:44],
                                   mon_tage_wr_mask[44*i+:44],
                                   mon_sweep_busy ? 2 : (mon_tage_wr_age[i] ? 1 : 0)),
                    $sformatf("T%0d write", i + 1));
    end

    // Predictor training
    if (itp_rt_valid) check_model(hcm_itp_retire(int'(itp_rt_tid), int'(itp_rt_handle)), "retire export");
    if (itp_oc_valid)
      check_model(hcm_itp_outcome(int'(itp_oc_ind), int'(itp_oc_misp), longint'({itp_oc_target, 1'b0})),
                  "outcome export");
    if ((itp_mon_pkt_enqueue || itp_mon_pkt_drop) && !itp_off)
      check_model(hcm_itp_packet(int'(itp_mon_pkt_enqueue), int'(itp_mon_pkt_drop)),
                  "predictor write-buffer decision");
    for (int j = 0; j < 5; j++) begin
      if (itp_mon_wr_en[j] && !itp_off)
        check_model(hcm_itp_write(j + 1, int'(itp_mon_wr_row[9*j+:9]), itp_mon_wr_data[64*j+:64],
                                  itp_mon_wr_mask[64*j+:64], int'(itp_mon_wr_source[2*j+:2])),
                    $sformatf("predictor T%0d write", j + 1));
    end

    if (bpu_ready) begin
      if (resolve_now.valid)
        check_model(hcm_resolve(resolve_now.tid, resolve_now.handle, resolve_now.offset,
                                resolve_now.kind, resolve_now.rvc, resolve_now.taken,
                                longint'(resolve_now.target)), "resolve");
      if (flush_now.valid)
        check_model(hcm_flush(flush_now.tid, flush_now.kind, flush_now.handle, flush_now.offset,
                              flush_now.branch_type, flush_now.rvc, flush_now.taken,
                              longint'(flush_now.pc)), "flush");
      if (retire_now.valid)
        check_model(hcm_retire(retire_now.tid, retire_now.handle, retire_now.count), "retire");
    end
    check_model(hcm_end_cycle(), "end of cycle");

    // Predictor against the testbench's own view
    itp_check_output();
    itp_expect_lookup(itp_lookup_enable);
    itp_table_writes();
    itp_observe();
    itp_meet_observe();
    if (itp_en_clear_cycle >= 0 && cycle >= itp_en_clear_cycle + 3 && itp_hit)
      fail($sformatf("itp_hit high with CTRL.EN clear since cycle %0d", itp_en_clear_cycle));
    if (verbose && (itp_mon_lookup_valid || itp_hit || itp_al_valid || itp_rt_valid || itp_oc_valid ||
                    itp_mon_wr_en != 0))
      $display("cycle %0d: itp lookup %0d/%h hit %0d/%h alloc %0d/h%0d/ind%0d/ovr%0d rt %0d/h%0d oc %0d/%0d%0d/%h wr %b/%h src %b",
               cycle, itp_mon_lookup_valid, itp_mon_lookup_rows, itp_hit, {itp_target, 1'b0}, itp_al_valid,
               itp_al_handle, itp_al_ind, itp_al_ovr, itp_rt_valid, itp_rt_handle, itp_oc_valid, itp_oc_ind,
               itp_oc_misp, {itp_oc_target, 1'b0}, itp_mon_wr_en, itp_mon_wr_row, itp_mon_wr_source);

    // First grantable cycle after a reset
    if (after_reset && bpu_ready) begin
      if (mon_sweep_busy) sweep_seen = 1;
      else if (sweep_seen && first_grantable_cycle < 0) first_grantable_cycle = cycle;
      if (mon_grant_valid && first_grant_cycle < 0) first_grant_cycle = cycle;
      if (first_grant_cycle >= 0 && cycle == first_grant_cycle + 1 && itp_mon_lookup_valid) itp_first_lookups++;
    end

    if (!bpu_ready) return;
    track_ports();
    stall_ring[cycle % Ring] = mon_grant_stall;
    flush_tid_ring[cycle % Ring] = flush_now.valid && !flush_now.erroneous ? flush_now.tid : -1;
    itp_flush_meets();
    itp_allocation();
    measure_ind_overrides();
    override_tid_ring[cycle % Ring] = mon_override_valid ? int'(mon_override_tid) : -1;
    measure_overrides();
    measure_write_wait();
    measure_tagged_rows();

    if (flush_now.valid && !flush_now.erroneous && mon_grant_valid && mon_grant_tid == flush_now.tid)
      flush_grant_same++;

    // Repair latency: the first grant of a thread after its flush, and grants of
    // other threads in the cycle that processes the flush
    if (mon_grant_valid && repair_flush_cycle[mon_grant_tid] >= 0 &&
        cycle > repair_flush_cycle[mon_grant_tid]) begin
      latency = cycle - repair_flush_cycle[mon_grant_tid];
      if (latency < 2) fail($sformatf("thread %0d granted %0d cycle after its flush", mon_grant_tid, latency));
      repair_grants++;
      if (latency == 2) repair_grants_at_two++;
      if (latency > repair_latency_max) repair_latency_max = latency;
      repair_flush_cycle[mon_grant_tid] = -1;
    end
    foreach (repair_flush_cycle[t]) begin
      if (repair_flush_cycle[t] >= 0 && cycle == repair_flush_cycle[t] + 1) begin
        repair_other_cycles++;
        if (mon_grant_valid && mon_grant_tid != t) repair_other_grants++;
      end
    end
    foreach (repair_flush_cycle[t]) begin
      if (repair_flush_cycle[t] >= 0 && cycle == repair_flush_cycle[t] + 1 && !mon_grant_valid &&
          !mon_grant_stall && other_thread_running(t))
        repair_idle_cycles++;
    end

    // Flushes of a thread's oldest block while the packet of the block before it is in the buffer
    ring_index = int'(cycle % Ring);
    retire_cycle_ring[ring_index] = retire_now.valid && !retire_now.erroneous ? cycle : -1;
    retire_tid_ring[ring_index] = retire_now.tid;
    if (mon_pkt_enqueue && retire_cycle_ring[(cycle - 3) % Ring] == cycle - 3)
      packet_cycle[retire_tid_ring[(cycle - 3) % Ring]] = cycle;
    if (flush_now.valid && !flush_now.erroneous && flush_now.kind != KindRestart && flush_now_oldest &&
        packet_cycle[flush_now.tid] >= cycle - 1)
      oldest_flush_buffered++;

    // A restart during the initialization sweep waits for the sweep, so it is not measured
    if (flush_now.valid && !flush_now.erroneous && !mon_sweep_busy)
      repair_flush_cycle[flush_now.tid] = cycle;

    // Fetch model: a block of a thread flushed in this cycle is younger than the flushed one
    if (ft_valid && ft_ready) begin
      transfers++;
      if (flush_now.valid && !flush_now.erroneous && flush_now.tid == ft_tid) begin
        transfers_dropped++;
      end else begin
        block = new();
        block.tid = ft_tid;
        block.handle = ft_handle;
        block.start_pc = ft_start_pc;
        block.end_offset = ft_end_offset;
        block.taken = ft_taken;
        block.next_pc = ft_next_pc;
        block.slot_valid = ft_slot_valid;
        block.granted = alloc_grant_cycle[ft_handle];
        for (slot = 0; slot < 2; slot++) begin
          block.slot_offset[slot] = int'(ft_slot_offset[4*slot+:4]);
          block.slot_type[slot] = int'(ft_slot_type[3*slot+:3]);
          block.slot_taken[slot] = ft_slot_taken[slot];
        end
        itp_transfer(block);
        backend.accept(block, cycle);
        if (backend.failure != "") fail(backend.failure);
        if (block.taken_type() == TypeReturn)
          check_return_target(block.handle, block.start_pc, block.end_offset, block.next_pc, block.path);
      end

      // Zero-bubble check: the grant after a taken block's grant. An override of the block
      // and an empty grant cycle are bubbles that the specification allows, so they are
      // counted apart.
      if (ft_taken && block != null && block.path == PathCorrect) begin
        grant_cycle = alloc_grant_cycle[ft_handle];
        ring_index = int'((grant_cycle + 1) % Ring);
        if (stall_ring[ring_index] || override_tid_ring[(grant_cycle + 3) % Ring] == ft_tid) begin
          taken_excused++;
        end else begin
          taken_blocks++;
          if (grant_cycle_ring[ring_index] == grant_cycle + 1 &&
              grant_tid_ring[ring_index] == ft_tid && grant_pc_ring[ring_index] == ft_next_pc)
            taken_next_cycle++;
        end
      end
    end

    // Throughput window
    if (throughput_start >= 0 && cycle >= throughput_start &&
        cycle < throughput_start + throughput_cycles) begin
      if (mon_alloc_valid) throughput_allocs++;
      if (flush_now.valid && flush_now.kind != KindRestart) throughput_flushes++;
    end

    // Watchdogs
    if (cycle > max_cycles) fail($sformatf("no completion within %0d cycles", max_cycles));
    foreach (backend.threads[t]) begin
      if (backend.threads[t].restart_due || !backend.threads[t].started) continue;
      if (flush_now.valid && flush_now.kind == KindRestart && flush_now.tid == t)
        backend.threads[t].last_progress = cycle;
      if (backend.threads[t].enabled && !backend.threads[t].idle && !backend.threads[t].finished &&
          cycle - backend.threads[t].last_progress > stall_limit)
        fail($sformatf("thread %0d retired nothing for %0d cycles, %s", t, stall_limit,
                       backend.threads[t].describe()));
    end
  endfunction

  initial begin
    forever begin
      @(drive_ev);
      drive_ports();
      @(sample_ev);
      sample_ports();
    end
  end

  // APB driver, on the BPU's port or with itp set on the predictor's
  task automatic apb_transfer(input bit write, input bit [11:0] address, input bit [31:0] data,
                              input bit [3:0] strobe, output bit [31:0] read_data,
                              output bit error, input bit itp = 0);
    if (itp) itp_apb_busy = 1;
    else apb_busy = 1;
    @(drive_ev);
    if (itp) begin
      itp_apb_psel = 1;
      itp_apb_penable = 0;
      itp_apb_pwrite = write;
      itp_apb_paddr = address;
      itp_apb_pwdata = write ? data : apb_rng.next();
      itp_apb_pstrb = write ? strobe : 4'h0;
      itp_apb_pprot = apb_rng.below(8);
    end else begin
      apb_psel = 1;
      apb_penable = 0;
      apb_pwrite = write;
      apb_paddr = address;
      apb_pwdata = write ? data : apb_rng.next();
      apb_pstrb = write ? strobe : 4'h0;
      apb_pprot = apb_rng.below(8);
    end
    @(drive_ev);
    if (itp) itp_apb_penable = 1;
    else apb_penable = 1;
    forever begin
      @(sample_ev);
      if (itp ? itp_apb_pready : apb_pready) break;
      @(drive_ev);
    end
    read_data = itp ? itp_apb_prdata : apb_prdata;
    error = itp ? itp_apb_pslverr : apb_pslverr;
    @(drive_ev);
    if (itp) begin
      itp_apb_psel = 0;
      itp_apb_penable = 0;
      itp_apb_busy = 0;
    end else begin
      apb_psel = 0;
      apb_penable = 0;
      apb_busy = 0;
    end
    if (!idle_zero) apb_idle_payload(itp);
  endtask

  task automatic apb_read(input bit [11:0] address, output bit [31:0] value, input bit itp = 0);
    bit error;
    apb_transfer(0, address, 0, 0, value, error, itp);
    if (error) fail($sformatf("PSLVERR on read of %s%h", itp ? "predictor " : "", address));
  endtask

  task automatic apb_write(input bit [11:0] address, input bit [31:0] value,
                           input bit [3:0] strobe = 4'hF, input bit itp = 0);
    bit [31:0] ignored;
    bit error;
    apb_transfer(1, address, value, strobe, ignored, error, itp);
    if (error) fail($sformatf("PSLVERR on write of %s%h", itp ? "predictor " : "", address));
  endtask

  task automatic apb_expect(input bit [11:0] address, input bit [31:0] expected, input string what,
                            input bit itp = 0);
    bit [31:0] value;
    apb_read(address, value, itp);
    if (value !== expected) fail($sformatf("%s at %h reads %h, expected %h", what, address, value, expected));
  endtask

  task automatic apb_expect_error(input bit write, input bit [11:0] address, input bit itp = 0);
    bit [31:0] value;
    bit error;
    apb_transfer(write, address, 32'hFFFF_FFFF, 4'hF, value, error, itp);
    if (!error)
      fail($sformatf("no PSLVERR for %s of %s%h", write ? "write" : "read", itp ? "predictor " : "", address));
    if (!write && value != 0)
      fail($sformatf("erroneous read of %s%h returns %h", itp ? "predictor " : "", address, value));
  endtask

  task automatic apb_read64(input bit [11:0] address, output longint unsigned value, input bit itp = 0);
    bit [31:0] low, high;
    apb_read(address, low, itp);
    apb_read(address + 4, high, itp);
    value = {high, low};
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(sample_ev);
  endtask

  // Counters and STATUS against the model at a quiet point
  task automatic check_registers();
    longint unsigned value, expected;
    bit [31:0] status;
    for (int i = 0; i < 15; i++) begin
      apb_read64(counter_address(i), value);
      expected = longint'(hcm_counter(i)) + counter_adjust[i];
      if (value != expected)
        fail($sformatf("%s reads %0d, model expects %0d", counter_name(i), value, expected));
      $display("counter %-10s %0d", counter_name(i), value);
      counter_value[i] = longint'(value);
    end
    apb_read(12'h00C, status);
    if (status[0]) fail("STATUS.SWEEP_BUSY still set at the end");
    if (int'(status & 32'h6) != (hcm_status_errors() & 6))
      fail($sformatf("STATUS error bits %b, model has %b", status[2:1], 2'(hcm_status_errors() >> 1)));

    // Predictor counters. With +no_itp the model runs no predictor, so the counters are compared
    // with what the ports showed, and those the ports do not show are only printed.
    for (int i = 0; i < ItpCounters; i++) begin
      apb_read64(itp_counter_address(i), value, 1);
      expected = longint'(hcm_itp_counter(i)) + itp_counter_adjust[i];
      if (value != expected && !itp_off)
        fail($sformatf("predictor %s reads %0d, model expects %0d", itp_counter_name(i), value, expected));
      if (itp_mirrored(i) && value != longint'(itp_mirror[i]))
        fail($sformatf("predictor %s reads %0d, the ports give %0d", itp_counter_name(i), value, itp_mirror[i]));
      $display("counter itp %-10s %0d", itp_counter_name(i), value);
      itp_counter_value[i] = longint'(value);
    end
    apb_read(12'h00C, status, 1);
    if (status[0]) fail("predictor STATUS.SWEEP_BUSY still set at the end");
  endtask

  task automatic wait_for_traffic_end();
    while (!backend.all_finished()) @(sample_ev);
    wait_cycles(64);
  endtask

  // at_once asserts the reset in the current cycle, after its sample point
  task automatic apply_reset(int low_cycles, bit at_once = 0);
    if (!at_once) @(sample_ev);
    #0.1ns;
    rst_n = 0;
    model_reset();
    reset_bench_state();
    repeat (low_cycles) @(sample_ev);
    #0.1ns;
    rst_n = 1;
  endtask

  task automatic wait_ready();
    while (!ready_seen) @(sample_ev);
  endtask

  // Directed sequences
  task automatic run_apb_checks();
    bit [31:0] value;
    bit [31:0] low_before, low_after;
    longint unsigned wide;
    int lost;
    int lost_at;
    bit [11:0] undefined[$] = '{12'h010, 12'h014, 12'h0FC, 12'h118, 12'h11C, 12'h178, 12'h17C,
                                12'h198, 12'h1A0, 12'h200, 12'hFFC};

    wait_ready();
    apb_read(12'h00C, value);
    if (!value[0]) fail("STATUS.SWEEP_BUSY clear right after reset");

    // High word before any low read: nothing is latched yet, so the live word returns
    apb_write(12'h184, 32'h0000_00A5);
    apb_expect(12'h184, 32'h0000_00A5, "DROPPED high word before any low read");
    apb_write(12'h184, 32'h0000_0000);

    // The latch belongs to the last counter low word read: a write to the high
    // word and a read of another register leave it alone
    apb_write(12'h184, 32'h0000_0011);
    apb_read(12'h180, value);
    apb_write(12'h184, 32'h0000_0022);
    apb_read(12'h000, value);
    apb_expect(12'h184, 32'h0000_0011, "DROPPED high word latched before a read of ID");
    apb_write(12'h184, 32'h0000_0000);

    // Reset values
    apb_expect(12'h000, 32'h4843_4250, "ID");
    apb_expect(12'h004, 32'h0000_000F, "CTRL reset value");
    apb_expect(12'h008, 32'h0000_0012, "AGE_PERIOD reset value");
    for (int i = 0; i < 15; i++) begin
      apb_expect(counter_address(i), 0, {counter_name(i), " low reset value"});
      apb_expect(counter_address(i) + 4, 0, {counter_name(i), " high reset value"});
    end

    // Undefined addresses and read-only registers
    foreach (undefined[i]) begin
      apb_expect_error(0, undefined[i]);
      apb_expect_error(1, undefined[i]);
    end
    apb_expect_error(1, 12'h000);
    apb_expect(12'h000, 32'h4843_4250, "ID after a write");
    apb_expect(12'h008, 32'h0000_0012, "AGE_PERIOD after erroneous writes");

    // Byte strobes and unused bits
    apb_write(12'h008, 32'h0000_0007, 4'h0);
    apb_expect(12'h008, 32'h0000_0012, "AGE_PERIOD after a write without strobes");
    apb_write(12'h008, 32'hFFFF_FF07, 4'hE);
    apb_expect(12'h008, 32'h0000_0012, "AGE_PERIOD after a write to unused bytes");
    apb_write(12'h008, 32'hFFFF_FFFF, 4'h1);
    apb_expect(12'h008, 32'h0000_001F, "AGE_PERIOD unused bits");
    apb_write(12'h008, 32'h0000_0012);
    apb_write(12'h004, 32'h0000_0000, 4'h0);
    apb_expect(12'h004, 32'h0000_000F, "CTRL after a write without strobes");
    apb_write(12'h120, 32'hA5A5_A5A5, 4'h5);
    apb_expect(12'h120, 32'h00A5_00A5, "RETIRED_T1 low after strobes 0101");
    apb_write(12'h124, 32'h1234_5678, 4'h8);
    apb_read(12'h100, value);
    apb_expect(12'h124, 32'h1200_0000, "RETIRED_T1 high after strobe 1000");
    apb_write(12'h120, 0);
    apb_write(12'h124, 0);

    // Latched high word: a write between the two reads must not show
    apb_write(12'h12C, 32'h0000_0033);
    apb_read(12'h128, value);
    apb_write(12'h12C, 32'h0000_0055);
    apb_expect(12'h12C, 32'h0000_0033, "COND_T1 high word latched by the low read");
    apb_read(12'h148, value);
    apb_expect(12'h12C, 32'h0000_0055, "COND_T1 live high word after another low read");
    apb_write(12'h12C, 0);

    // W1C on STATUS after a stale retire of an inactive thread
    retire_error_tid = 3;
    retire_error_cycle = cycle + 3;
    wait_cycles(40);
    apb_read(12'h00C, value);
    if (!value[1]) fail("STATUS.ERR_HANDLE not set by a stale retire");
    apb_write(12'h00C, 32'h0000_0006, 4'h0);
    apb_read(12'h00C, value);
    if (!value[1]) fail("STATUS.ERR_HANDLE cleared by a write without strobes");
    apb_write(12'h00C, 32'h0000_0000);
    apb_read(12'h00C, value);
    if (!value[1]) fail("STATUS.ERR_HANDLE cleared by writing zero");
    apb_write(12'h00C, 32'h0000_0002);
    apb_read(12'h00C, value);
    if (value[1]) fail("STATUS.ERR_HANDLE not cleared by W1C");
    apb_expect(12'h190, 32'h0000_0001, "PROTO_ERR after one stale retire");

    // A write to the high word in the cycle of an increment: only one offset may lose it
    lost = 0;
    lost_at = -1;
    for (int delay = 0; delay < 16; delay++) begin
      apb_read(12'h190, low_before);
      retire_error_cycle = cycle + 4;
      while (cycle < retire_error_cycle + delay - 2) @(sample_ev);
      apb_write(12'h194, 32'h0000_0000);
      wait_cycles(30);
      apb_read(12'h190, low_after);
      if (low_after == low_before) begin
        lost++;
        lost_at = delay;
      end else if (low_after != low_before + 1) begin
        fail($sformatf("PROTO_ERR low went from %0d to %0d", low_before, low_after));
      end
    end
    $display("counter write met its increment at offset %0d (%0d lost)", lost_at, lost);
    if (lost != 1) fail($sformatf("expected exactly one lost increment over 16 offsets, saw %0d", lost));
    counter_adjust[14] = -1;

    // Counters move with traffic and the pair reads stay ordered
    apb_write(12'h100, 32'hFFFF_FF80);
    counter_adjust[0] = longint'(32'hFFFF_FF80);
    traffic_on = 1;
    apb_read64(12'h100, wide);
    repeat (60) begin
      longint unsigned next;
      apb_read64(12'h100, next);
      if (next < wide || next - wide > 64'h1000)
        fail($sformatf("RETIRED_T0 pair read went from %h to %h", wide, next));
      wide = next;
    end
    if (wide < 64'h1_0000_0000) $display("note: RETIRED_T0 did not cross 2^32 during the pair reads");
  endtask

  task automatic run_reset_checks();
    bit [31:0] value;
    bit error;
    longint reset_cycle;
    longint done_cycle;
    wait_ready();
    traffic_on = 1;
    reset_cycle = cycle + rng.between(1500, 3000);
    while (cycle < reset_cycle && !backend.all_finished()) @(sample_ev);
    if (backend.all_finished()) fail("traffic ended before the reset point");
    $display("reset asserted at cycle %0d", cycle);

    drive_junk = 1;
    retire_error_first_ready = 1;
    retire_error_tid = 1;
    fork
      apply_reset(rng.between(2, 6));
      begin
        // The access waits in its access phase until bpu_ready rises
        @(sample_ev);
        while (rst_n) @(sample_ev);
        while (!rst_n) @(sample_ev);
        apb_transfer(0, 12'h000, 0, 0, value, error);
        done_cycle = cycle;
      end
    join
    wait_ready();
    drive_junk = 0;
    while (done_cycle == 0) @(sample_ev);
    if (done_cycle != first_ready_cycle)
      fail($sformatf("APB read completed in cycle %0d, bpu_ready rose in cycle %0d", done_cycle,
                     first_ready_cycle));
    if (error || value != 32'h4843_4250) fail($sformatf("ID read after reset gives %h (error %0d)", value, error));
  endtask

  // Predictor register test
  task automatic run_itp_apb_checks();
    bit [31:0] value;
    bit [11:0] undefined[$] = '{12'h002, 12'h010, 12'h014, 12'h0FC, 12'h118, 12'h11C, 12'h138, 12'h178,
                                12'h17C, 12'h1A8, 12'h1AC, 12'h200, 12'hFFC};
    longint    sweep_end;

    wait_ready();
    apb_read(12'h00C, value, 1);
    if (!value[0]) fail("predictor STATUS.SWEEP_BUSY clear right after reset");

    // Reset values
    apb_expect(12'h000, 32'h4843_4954, "predictor ID", 1);
    apb_expect(12'h004, 32'h0000_0003, "predictor CTRL reset value", 1);
    apb_expect(12'h008, 32'h0000_000A, "predictor AGE_PERIOD reset value", 1);
    for (int i = 0; i < ItpCounters; i++) begin
      apb_expect(itp_counter_address(i), 0, {"predictor ", itp_counter_name(i), " low reset value"}, 1);
      apb_expect(itp_counter_address(i) + 4, 0, {"predictor ", itp_counter_name(i), " high reset value"}, 1);
    end

    // Undefined addresses and read-only registers
    foreach (undefined[i]) begin
      apb_expect_error(0, undefined[i], 1);
      apb_expect_error(1, undefined[i], 1);
    end
    apb_expect_error(1, 12'h000, 1);
    apb_expect_error(1, 12'h00C, 1);
    apb_expect(12'h000, 32'h4843_4954, "predictor ID after a write", 1);
    apb_expect(12'h008, 32'h0000_000A, "predictor AGE_PERIOD after erroneous writes", 1);

    // Byte strobes and unused bits
    apb_write(12'h008, 32'h0000_0003, 4'h0, 1);
    apb_expect(12'h008, 32'h0000_000A, "predictor AGE_PERIOD after a write without strobes", 1);
    apb_write(12'h008, 32'hFFFF_FFFF, 4'h1, 1);
    apb_expect(12'h008, 32'h0000_001F, "predictor AGE_PERIOD unused bits", 1);
    apb_write(12'h008, 32'h0000_000A, 4'hF, 1);
    apb_write(12'h004, 32'hFFFF_FFFF, 4'hE, 1);
    apb_expect(12'h004, 32'h0000_0003, "predictor CTRL after a write to unused bytes", 1);
    apb_write(12'h198, 32'hA5A5_A5A5, 4'h5, 1);
    apb_expect(12'h198, 32'h00A5_00A5, "predictor DROPPED low after strobes 0101", 1);
    apb_write(12'h19C, 32'h1234_5678, 4'h8, 1);
    apb_read(12'h198, value, 1);
    apb_expect(12'h19C, 32'h1200_0000, "predictor DROPPED high after strobe 1000", 1);
    apb_write(12'h198, 0, 4'hF, 1);
    apb_write(12'h19C, 0, 4'hF, 1);

    // Latched high word: a write between the two reads must not show
    apb_write(12'h18C, 32'h0000_0033, 4'hF, 1);
    apb_read(12'h188, value, 1);
    apb_write(12'h18C, 32'h0000_0055, 4'hF, 1);
    apb_expect(12'h18C, 32'h0000_0033, "predictor ALLOCS high word latched by the low read", 1);
    apb_read(12'h1A0, value, 1);
    apb_expect(12'h18C, 32'h0000_0055, "predictor ALLOCS live high word after another low read", 1);
    apb_write(12'h18C, 0, 4'hF, 1);

    // End of the initialization sweep
    do begin
      apb_read(12'h00C, value, 1);
    end while (value[0] && cycle < first_ready_cycle + 2000);
    sweep_end = cycle;
    if (value[0]) fail("predictor STATUS.SWEEP_BUSY still set 2,000 cycles after reset");
    $display("predictor sweep seen over by cycle %0d, %0d cycles after bpu_ready", sweep_end,
             sweep_end - first_ready_cycle);

    // CTRL.EN and counter writes in traffic
    traffic_on = 1;
    wait_cycles(600);
    apb_write(12'h004, 32'h0000_0002, 4'hF, 1);
    wait_cycles(400);
    apb_write(12'h004, 32'h0000_0003, 4'hF, 1);
    apb_write(12'h008, 32'h0000_0002, 4'hF, 1);
    for (int i = 0; i < 16; i++) begin
      wait_cycles(apb_rng.between(5, 40));
      apb_write(12'h100, 32'h0001_0000 * (i + 1), 4'hF, 1);
      apb_read(12'h00C, value, 1);
      if (value[1]) itp_age_busy_reads++;
    end
  endtask

  // An entry in row 510 or 511 of a table, which the sweep clears last
  function automatic bit last_rows_held();
    for (int j = 0; j < 5; j++)
      if (itp_table[j][510].target != 0 || itp_table[j][511].target != 0) return 1;
    return 0;
  endfunction

  // Domain reset during an indirect override
  task automatic run_itp_reset_checks();
    bit [31:0] value;
    bit [31:0] itp_value;
    bit        error;
    bit        itp_error;
    longint    reset_cycle;
    longint    done_cycle;
    longint    itp_done_cycle;
    wait_ready();
    traffic_on = 1;
    itp_collect = 1;
    reset_cycle = cycle + rng.between(1500, 3000);
    while (cycle < reset_cycle && !backend.all_finished()) @(sample_ev);
    while (!(mon_ind_override_valid && last_rows_held()) && !backend.all_finished()) @(sample_ev);
    if (backend.all_finished())
      fail("traffic ended before an indirect override with an entry in the last two rows of a table");

    // The sample point of this cycle has run by now. The reset falls before the next clock edge.
    #0.05ns;
    for (longint back = 0; back <= 2; back++)
      if (ind_override_ring[(cycle - back) % Ring]) itp_reset_overrides++;
    $display("reset asserted in cycle %0d, with an indirect override of thread %0d", cycle, mon_override_tid);

    drive_junk = 1;
    retire_error_first_ready = 1;
    retire_error_tid = 1;
    after_reset = 1;
    itp_collect = 0;
    itp_inject_armed = 1;
    fork
      apply_reset(rng.between(2, 6), 1);
      begin
        while (rst_n) @(sample_ev);
        while (!rst_n) @(sample_ev);
        apb_transfer(0, 12'h000, 0, 0, value, error);
        done_cycle = cycle;
      end
      begin
        while (rst_n) @(sample_ev);
        while (!rst_n) @(sample_ev);
        apb_transfer(0, 12'h000, 0, 0, itp_value, itp_error, 1);
        itp_done_cycle = cycle;
      end
    join
    wait_ready();
    drive_junk = 0;
    while (itp_mon_init_busy || itp_init_next_row[0] < 512) @(sample_ev);
    itp_inject_armed = 0;
    $display("%0d lookups that hit before the reset repeated on rows not yet swept, %0d in the last two sweep cycles",
             itp_stale_reads, itp_stale_last_reads);
    if (done_cycle != first_ready_cycle || itp_done_cycle != first_ready_cycle)
      fail($sformatf("ID reads completed in cycles %0d and %0d, ready rose in cycle %0d", done_cycle,
                     itp_done_cycle, first_ready_cycle));
    if (error || value != 32'h4843_4250) fail($sformatf("ID read after reset gives %h (error %0d)", value, error));
    if (itp_error || itp_value != 32'h4843_4954)
      fail($sformatf("predictor ID read after reset gives %h (error %0d)", itp_value, itp_error));

    while (first_grant_cycle < 0 || cycle < first_grant_cycle + 2) @(sample_ev);
    $display("first cycle without the sweep %0d, first grant %0d", first_grantable_cycle, first_grant_cycle);
    if (first_grant_cycle != first_grantable_cycle)
      fail($sformatf("first grant after the reset in cycle %0d, the sweep ended before cycle %0d",
                     first_grant_cycle, first_grantable_cycle));
  endtask

  task automatic toggle_pred_en();
    while (!toggle_stop) begin
      wait_cycles(apb_rng.between(200, 800));
      apb_write(12'h004, 32'h0000_000E);
      wait_cycles(apb_rng.between(100, 500));
      apb_write(12'h004, 32'h0000_000F);
    end
    toggle_done = 1;
  endtask

  task automatic toggle_ras_en();
    while (!toggle_stop) begin
      wait_cycles(apb_rng.between(200, 800));
      apb_write(12'h004, 32'h0000_000B);
      wait_cycles(apb_rng.between(200, 800));
      apb_write(12'h004, 32'h0000_000F);
    end
    toggle_done = 1;
  endtask

  // TAGE_EN and AGE_EN each cleared and set at random, PRED_EN and RAS_EN left on
  task automatic toggle_tage_en();
    bit [31:0] value;
    while (!toggle_stop) begin
      wait_cycles(apb_rng.between(150, 600));
      value = 32'h5 | (apb_rng.below(2) << 1) | (apb_rng.below(2) << 3);
      apb_write(12'h004, value);
    end
    apb_write(12'h004, 32'h0000_000F);
    toggle_done = 1;
  endtask

  function automatic void require(string plusarg, longint seen, string what);
    int needed = plusarg_int(plusarg, -1);
    $display("%s: %0d", what, seen);
    $display("cover %s %0d", plusarg, seen);
    if (needed >= 0 && seen < needed) fail($sformatf("%s: %0d, at least %0d required", what, seen, needed));
  endfunction

  function automatic void report_returns();
    longint fewest = -1;
    longint executed = 0, mispredicted = 0, wrong_target = 0, deep = 0, overflowed = 0;
    longint overflow_missed = 0;
    int     depth = 0;
    ThreadState thread;
    foreach (backend.threads[t]) begin
      thread = backend.threads[t];
      if (!thread.enabled || thread.idle) continue;
      executed += thread.returns_executed;
      mispredicted += thread.returns_mispredicted;
      wrong_target += thread.returns_wrong_target;
      deep += thread.deep_returns;
      overflowed += thread.overflow_returns;
      overflow_missed += thread.overflow_mispredicted;
      if (thread.max_depth > depth) depth = thread.max_depth;
      if (fewest < 0 || thread.returns_executed < fewest) fewest = thread.returns_executed;
      if ($test$plusargs("measure_returns"))
        $display("returns %s executed=%0d mispredicted=%0d rate=%0.4f ras_en=%0d",
                 thread.workload.short_name(), thread.returns_executed, thread.returns_mispredicted,
                 thread.returns_executed == 0 ? 0.0 :
                 real'(thread.returns_mispredicted) / real'(thread.returns_executed),
                 ctrl_shadow[2]);
    end
    $display("retired returns %0d, mispredicted %0d (%0d predicted as a return with a wrong target)",
             executed, mispredicted, wrong_target);
    $display("retired returns from depth over 16 %0d, overflowed %0d (%0d mispredicted)", deep,
             overflowed, overflow_missed);
    foreach (backend.wrong_target_notes[i]) $display("  %s", backend.wrong_target_notes[i]);
    $display("taken returns from the BTB %0d, from the stack %0d (%0d differ from the BTB)",
             returns_from_btb, returns_from_ras, returns_ras_differs);
    require("need_returns", fewest < 0 ? 0 : fewest, "fewest retired returns of a thread");
    require("need_depth", depth, "deepest call depth on the correct path");
    require("need_deep_returns", deep, "returns from depth over 16");
    require("need_overflow_mispredicts", overflow_missed, "mispredicted returns after an overflow");
    require("need_wrong_calls", backend.wrong_path_calls, "wrong-path calls transferred");
    require("need_wrong_returns", backend.wrong_path_returns, "wrong-path returns transferred");
    require("need_call_flushes", backend.call_flushes, "mispredict flushes of calls");
    require("need_return_flushes", backend.return_flushes, "mispredict flushes of returns");
    require("need_call_return", backend.call_return_hits,
            "leaf returns granted right after their call and predicted right");
    $display("call and return granted in consecutive cycles: %0d", backend.call_return_pairs);
    require("need_btb_returns", returns_from_btb, "taken returns predicted with RAS_EN clear");
    require("need_ras_differs", returns_ras_differs, "stack-predicted returns that differ from the BTB");
  endfunction

  function automatic real thread_mpki(int tid);
    if (counter_value[3*tid] == 0) return 0.0;
    return 1000.0 * real'(counter_value[3*tid+2]) / real'(counter_value[3*tid]);
  endfunction

  function automatic void report_tagged();
    string  line;
    longint count;
    real    mpki;
    real    reference;

    line = "";
    for (int bin = 0; bin <= OverrideBins; bin++)
      line = {line, $sformatf(" %s%0d:%0d", bin == OverrideBins ? ">=" : "+", bin, override_next_grant[bin])};
    $display("overrides %0d, killed grants %0d, next grant of the thread after the override%s",
             overrides_seen, override_killed, line);
    require("need_overrides", overrides_seen, "overrides");
    if ($test$plusargs("measure_override")) begin
      $display("override2 cost: killed per override %0.3f, late grants without a flush or empty cycle %0d",
               overrides_seen == 0 ? 0.0 : real'(override_killed) / real'(overrides_seen), overrides_late);
      if (overrides_late != 0)
        fail($sformatf("%0d overridden threads were not granted in the override cycle", overrides_late));
    end

    $display("write wait: longest blocked run %0d cycles, %0d blocked cycles, %0d empty grant cycles",
             blocked_run_max, blocked_cycles, stall_cycles);
    $display("write wait: dropped packets %0d", counter_value[12]);
    require("need_grant_stalls", stall_cycles, "empty grant cycles of the write wait bound");
    if ($test$plusargs("measure_wait") && blocked_run_max + 1 > 6)
      fail($sformatf("a write waited %0d cycles for reads, bound 6", blocked_run_max + 1));
    $display("aging sweeps %0d, longest %0d cycles, least slack to the bound %0d", sweeps_done,
             sweep_longest, sweep_slack_min);
    $display("sweep wait: longest tagged write of the oldest packet %0d cycles, longest sweep row %0d cycles, longest sweep %0d cycles",
             hc_chk_pkg::longest_buffer_wait, hc_chk_pkg::longest_row_wait, hc_chk_pkg::longest_sweep);
    $display("sweep wait: meetings won by the buffer %0d, sweep writes with a buffered write pending %0d",
             hc_chk_pkg::buffer_meetings, hc_chk_pkg::sweep_writes_over_buffer);
    require("need_rows_met", hc_chk_pkg::rows_met_read_and_buffer,
            "sweep rows that waited for a read and for a buffered write of their table");
    if ($test$plusargs("measure_sweep_wait")) begin
      if (hc_chk_pkg::longest_buffer_wait > 12)
        fail($sformatf("a tagged write of the oldest packet waited %0d cycles, bound 12",
                       hc_chk_pkg::longest_buffer_wait));
      if (hc_chk_pkg::longest_row_wait > 12)
        fail($sformatf("a sweep row waited %0d cycles, bound 12", hc_chk_pkg::longest_row_wait));
      if (hc_chk_pkg::longest_sweep > 12288)
        fail($sformatf("a sweep ran for %0d cycles, bound 12,288", hc_chk_pkg::longest_sweep));
    end
    require("need_sweeps", sweeps_done, "completed aging sweeps");
    require("need_allocations", tage_allocations, "tagged allocations");
    require("need_age_meets", age_alloc_meets, "aging writes and allocations on one row within 16 cycles");
    require("need_cross_allocs", cross_thread_allocs,
            "allocations into a row that another thread read within 16 cycles");
    require("need_oldest_buffered", oldest_flush_buffered,
            "flushes of the oldest block with the previous packet of its thread in flight");
    require("need_outside_flushes", backend.outside_flushes, "flushes outside the kept range");
    require("need_restart_retires", backend.restart_retires, "retires with a restart of their thread");
    require("need_fold_wrap", hc_chk_pkg::fold_wrap_checks, "T7 fold checks across the buffer wrap");

    if ($test$plusargs("measure_others")) begin
      $display("target4 flush processing cycles without a grant while another thread ran: %0d",
               repair_idle_cycles);
      if (repair_idle_cycles != 0) fail("another thread lost a grant in a flush processing cycle");
    end

    line = "";
    for (int i = 0; i <= 7; i++) line = {line, $sformatf(" %0d", hc_chk_pkg::s2_providers[i])};
    $display("blocks in s2 by provider, none and T1 to T7:%s", line);
    if ($test$plusargs("measure_providers")) begin
      for (int i = 0; i <= 7; i++) begin
        count = hcm_provider_count(i);
        if (count < 0) fail("the reference model does not report provider counts");
        $display("providers %s %0d", i == 0 ? "base" : $sformatf("T%0d", i), count);
        if (i > 0) require($sformatf("need_provider%0d", i), count, $sformatf("slots provided by T%0d", i));
      end
    end

    for (int t = 0; t < 4; t++) begin
      if (!backend.threads[t].enabled || backend.threads[t].idle) continue;
      mpki = thread_mpki(t);
      $display("mpki t%0d %s %0.4f %0d %0d", t, backend.threads[t].workload.short_name(), mpki,
               counter_value[3*t+2], counter_value[3*t]);
      if ($value$plusargs($sformatf("mpki_ref%0d=%%f", t), reference))
        judge_mpki(t, "target2", "reference", reference, 1.05, 2000,
                   plusarg_int($sformatf("mpki_ref_misp%0d", t), 0));
      if ($value$plusargs($sformatf("mpki_alone%0d=%%f", t), reference))
        judge_mpki(t, "target3", "alone", reference, 1.2, 500,
                   plusarg_int($sformatf("mpki_alone_misp%0d", t), 0));
    end
  endfunction

  // A ratio is judged only when the run it is compared with saw enough mispredictions for
  // the margin to lie outside the spread between seeds
  function automatic void judge_mpki(int tid, string target, string against, real reference,
                                     real limit, int min_misp, int reference_misp);
    real   mpki = thread_mpki(tid);
    bit    judged = reference_misp >= min_misp;
    string note = judged ? "" : " (too few to judge)";
    $display("%s %s mpki=%0.4f %s=%0.4f ratio=%0.4f mispredictions=%0d/%0d%s", target,
             backend.threads[tid].workload.short_name(), mpki, against, reference,
             reference == 0.0 ? 0.0 : mpki / reference, counter_value[3*tid+2], reference_misp, note);
    if (judged && mpki > limit * reference)
      fail($sformatf("thread %0d MPKI %0.4f is more than %0.0f%% above %0.4f (%s)", tid, mpki,
                     (limit - 1.0) * 100.0, reference, against));
  endfunction

  function automatic real itp_thread_mpki(int tid);
    if (counter_value[3*tid] == 0) return 0.0;
    return 1000.0 * real'(itp_counter_value[3*tid+1]) / real'(counter_value[3*tid]);
  endfunction

  // Predictor MPKI judgement
  function automatic void judge_itp(int tid, string target, string against, real reference, real limit,
                                    int min_misp, int reference_misp);
    real   mpki = itp_thread_mpki(tid);
    bit    judged = reference_misp >= min_misp;
    string note = judged ? "" : " (too few to judge)";
    $display("%s %s mpki=%0.4f %s=%0.4f ratio=%0.4f mispredictions=%0d/%0d%s", target,
             backend.threads[tid].workload.short_name(), mpki, against, reference,
             reference == 0.0 ? 0.0 : mpki / reference, itp_counter_value[3*tid+1], reference_misp, note);
    if (judged && mpki > limit * reference)
      fail($sformatf("thread %0d indirect-target MPKI %0.4f is more than %0.0f%% above %0.4f (%s)", tid, mpki,
                     (limit - 1.0) * 100.0, reference, against));
  endfunction

  function automatic void report_itp();
    string  line;
    real    reference;
    longint count;
    int     enabled_misp;
    int     limit;

    line = "";
    for (int bin = 0; bin <= OverrideBins; bin++)
      line = {line, $sformatf(" %s%0d:%0d", bin == OverrideBins ? ">=" : "+", bin, ind_override_next_grant[bin])};
    $display("indirect overrides %0d, killed grants %0d, next grant of the thread after the override%s",
             ind_overrides_seen, ind_override_killed, line);
    require("need_ind_overrides", ind_overrides_seen, "indirect overrides");
    if ($test$plusargs("measure_ind_override")) begin
      $display("itp_target1 indirect override cost: killed per override %0.3f, late grants without a flush or empty cycle %0d",
               ind_overrides_seen == 0 ? 0.0 : real'(ind_override_killed) / real'(ind_overrides_seen),
               ind_overrides_late);
      if (ind_overrides_late != 0)
        fail($sformatf("%0d threads with an indirect override were not granted in the override cycle",
                       ind_overrides_late));
    end

    $display("predictor: hits %0d, allocations %0d, aging sweeps %0d (longest %0d cycles), dropped packets %0d",
             itp_hits_seen, itp_allocations, itp_sweeps_done, itp_sweep_longest, itp_counter_value[15]);
    if (itp_meet_permille > 0)
      $display("predictor meetings of an allocation and a retire %0d, on a valid record %0d, met records trained later %0d",
               itp_meets, itp_meet_stale, itp_meet_kept);
    require("need_itp_hits", itp_hits_seen, "predictor hits");
    require("need_itp_reuse", itp_fast_reuse, "handles allocated again in the cycle after their retire export");
    require("need_itp_reset_overrides", itp_reset_overrides, "indirect overrides in flight at the reset");
    require("need_itp_first_lookups", itp_first_lookups, "lookups of the first block granted after a reset");
    require("need_itp_stale_reads", itp_stale_reads, "lookups of stale rows during the initialization sweep");
    require("need_itp_stale_last", itp_stale_last_reads,
            "lookups of stale rows in the last two initialization sweep cycles");
    require("need_itp_row_meets", itp_row_meets, "buffered predictor writes to the row a lookup reads");
    require("need_itp_age_row_meets", itp_age_row_meets, "aging writes to the row a lookup reads");
    require("need_itp_far_hits", itp_far_hits, "far slot blocks with a predictor hit");
    require("need_itp_far_misses", itp_far_misses, "far slot blocks without a predictor hit");
    require("need_itp_zero_tags", itp_zero_tag_lookups, "thread-0 lookups whose zero tag meets a swept entry");
    require("need_itp_end_moved", itp_end_moved, "block ends moved from a branch onto an indirect slot");
    require("need_itp_flush_overrides", itp_flush_override_meets,
            "flushes processed in the cycle of an expected indirect override");
    require("need_itp_sweeps", itp_sweeps_done, "predictor aging sweeps");
    require("need_itp_age_meets", itp_age_meets, "predictor aging writes and allocations on one row within 16 cycles");
    require("need_itp_two_slots", itp_two_slot_ends[0] < itp_two_slot_ends[1] ? itp_two_slot_ends[0] :
                                  itp_two_slot_ends[1], "blocks ending at each of two indirect slots in one window");
    require("need_itp_call_returns", backend.ind_call_returns,
            "returns after an indirect call that the predictor overrode");
    require("need_itp_drops", itp_drops, "predictor packets dropped");
    require("need_itp_meets", itp_meets, "allocations and retires of one handle in one cycle");
    require("need_itp_meet_stale", itp_meet_stale, "allocation and retire meetings on a record still valid");
    require("need_itp_meet_kept", itp_meet_kept, "met records trained by the next retire of their handle");
    require("need_itp_en_masked", itp_en_masked, "predictor hits masked by CTRL.EN");
    require("need_itp_write_meets", itp_write_meets, "predictor counter writes that met an increment");
    require("need_itp_age_busy_reads", itp_age_busy_reads, "predictor STATUS reads with AGE_BUSY set");
    limit = plusarg_int("itp_max_dropped", -1);
    if (limit >= 0 && itp_counter_value[15] > limit)
      fail($sformatf("predictor DROPPED is %0d, at most %0d allowed", itp_counter_value[15], limit));

    if ($test$plusargs("measure_itp_providers")) begin
      for (int i = 0; i <= 5; i++) begin
        count = hcm_itp_provider_count(i);
        if (count < 0) fail("the reference model does not report predictor provider counts");
        $display("predictor providers %s %0d", i == 0 ? "none" : $sformatf("T%0d", i), count);
      end
    end

    for (int t = 0; t < 4; t++) begin
      if (!backend.threads[t].enabled || backend.threads[t].idle) continue;
      $display("itp_mpki t%0d %s %0.4f %0d %0d %0d", t, backend.threads[t].workload.short_name(),
               itp_thread_mpki(t), itp_counter_value[3*t+1], counter_value[3*t], itp_counter_value[3*t]);
      if ($value$plusargs($sformatf("itp_ref%0d=%%f", t), reference))
        judge_itp(t, "itp_target2", "reference", reference, 1.05, 2000,
                  plusarg_int($sformatf("itp_ref_misp%0d", t), 0));
      if ($value$plusargs($sformatf("itp_alone%0d=%%f", t), reference))
        judge_itp(t, "itp_target4", "alone", reference, 1.2, 500,
                  plusarg_int($sformatf("itp_alone_misp%0d", t), 0));

      // Target 3 is judged in the run with the predictor disabled
      enabled_misp = plusarg_int($sformatf("itp_enabled_misp%0d", t), -1);
      if (enabled_misp >= 0) begin
        $display("itp_target3 %s mispredictions=%0d disabled=%0d", backend.threads[t].workload.short_name(),
                 enabled_misp, itp_counter_value[3*t+1]);
        if (!itp_off) fail("the predictor-enabled count is compared in a run without +no_itp");
        if (enabled_misp >= itp_counter_value[3*t+1])
          fail($sformatf("thread %0d: %0d indirect-target mispredictions with the predictor, %0d without it",
                         t, enabled_misp, itp_counter_value[3*t+1]));
      end
    end
  endfunction

  task automatic report();
    real fraction;
    longint unsigned finished_instructions = 0;
    foreach (backend.threads[t]) begin
      if (!backend.threads[t].enabled) continue;
      $display("thread %0d %s: %0d blocks, %0d instructions retired%s", t,
               backend.threads[t].workload.name, backend.threads[t].retired_blocks,
               backend.threads[t].retired_instructions, backend.threads[t].idle ? " (idle)" : "");
    end
    $display("grants %0d, transfers %0d, dropped with a flush %0d, resolves %0d (%0d wrong path)",
             grants, transfers, transfers_dropped, backend.resolves_sent, backend.wrong_resolves);
    $display("flushes: mispredict %0d, replay %0d, restart %0d, not a branch %0d",
             backend.flushes_by_kind[0], backend.flushes_by_kind[1], backend.flushes_by_kind[2],
             backend.flushes_by_kind[3]);
    require("need_flush_grant", flush_grant_same, "flush and grant of one thread in a cycle");
    require("need_slot1", backend.two_cond_slot1_flushes, "flushes at slot 1 of two conditional slots");
    require("need_replay_resolved", backend.replay_before_resolved, "replays in front of a resolved branch");
    require("need_reuse", backend.reused_unresolved, "entries reused after an unresolved slot");
    require("need_rvc_calls", backend.compressed_calls, "compressed indirect calls executed");
    require("need_rvc_returns", backend.compressed_returns, "compressed returns executed");
    require("need_mispredicts", backend.flushes_by_kind[0], "mispredict flushes");
    require("need_not_branch", backend.not_branch_flushes, "not-a-branch flushes");
    require("need_switches", backend.program_switches, "program switches");
    require("need_occupancy", occupancy_max, "largest FTQ occupancy");
    require("need_errors", proto_errors_sent, "erroneous transactions sent");
    require("need_way1_hits", grants_by_way[1], "grants that hit BTB way 1");
    require("need_way2_hits", grants_by_way[2], "grants that hit BTB way 2");
    require("need_way3_hits", grants_by_way[3], "grants that hit BTB way 3");
    require("need_btb_evictions", btb_evictions, "BTB allocations into a full set");
    require("need_kind_rewrites", btb_kind_rewrites, "BTB slots with only type and RVC rewritten");
    require("need_idle_payloads", idle_fresh, "idle port cycles with a new payload");
    if (!idle_zero && idle_fresh == 0) fail("no idle port was given a new payload");
    report_returns();
    report_tagged();
    report_itp();

    if ($test$plusargs("measure_bubbles")) begin
      fraction = taken_blocks == 0 ? 0.0 : real'(taken_next_cycle) / real'(taken_blocks);
      $display("taken BTB hits %0d, successor granted in the next cycle %0d, fraction %0.4f",
               taken_blocks, taken_next_cycle, fraction);
      $display("taken blocks overridden or followed by an empty grant cycle: %0d", taken_excused);
      if (taken_blocks < 100) fail("fewer than 100 taken blocks");
      if (taken_next_cycle != taken_blocks) fail("a block after a taken BTB hit waited a cycle");
    end

    if (repair_grants > 0) begin
      fraction = real'(repair_grants_at_two) / real'(repair_grants);
      $display("target4 flushes %0d, next grant two cycles after the flush %0d (fraction %0.4f), latest %0d",
               repair_grants, repair_grants_at_two, fraction, repair_latency_max);
      $display("target4 other threads granted in %0d of %0d flush processing cycles",
               repair_other_grants, repair_other_cycles);
    end
    if ($test$plusargs("measure_repair")) begin
      if (repair_grants < 100) fail("fewer than 100 flushes followed by a grant");
      if (repair_grants_at_two != repair_grants)
        fail("a thread alone with credit was not granted two cycles after its flush");
    end

    if (throughput_start >= 0) begin
      fraction = real'(throughput_allocs) / real'(throughput_cycles);
      $display("target1 blocks_per_cycle=%0.4f", fraction);
      if (cycle < throughput_start + throughput_cycles) fail("run ended inside the measurement window");
      if (throughput_flushes != 0) fail($sformatf("%0d flushes inside the measurement window", throughput_flushes));
      if (fraction < 0.95) fail("below 0.95 blocks per cycle");
    end
  endtask

  // Test sequence
  bit [31:0] ctrl_value;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "traces";
    seed = plusarg_int("seed", 1);
    verbose = $test$plusargs("verbose");
    // +idle_zero turns the random idle payloads off, to tell whether a fault comes from them
    idle_zero = $test$plusargs("idle_zero");
    max_cycles = plusarg_int("max_cycles", 400000);
    stall_limit = plusarg_int("stall_limit", 20000);
    rng = new(longint'(seed));
    apb_rng = new(longint'(seed) * 7 + 3);
    idle_rng = new(longint'(seed) * 11 + 5);
    itp_idle_rng = new(longint'(seed) * 13 + 7);
    itp_off = $test$plusargs("no_itp");
    itp_forced_left = plusarg_int("itp_flush_override", 0);
    itp_meet_permille = plusarg_int("itp_meet", 0);
    knobs = new();
    read_knobs();
    backend = new(rng, knobs);
    load_programs();
    reset_bench_state();
    model_reset();
    $display("test %s seed %0d", test_name, seed);

    // Flops start from random values and a reset net that powers up low gives no edge, so
    // assertions stay off until two clock edges have passed under reset.
    $assertoff;
    #0.1ns;
    rst_n = 0;
    repeat (2) @(posedge clk);
    #0.1ns;
    $asserton;
    repeat (2) @(sample_ev);
    #0.1ns;
    rst_n = 1;

    // CTRL is written before the first restart so that every block of the run sees it
    if ($value$plusargs("ctrl=%h", ctrl_value)) begin
      wait_ready();
      apb_write(12'h004, ctrl_value);
    end
    if ($value$plusargs("age_period=%d", ctrl_value)) begin
      wait_ready();
      apb_write(12'h008, ctrl_value);
    end
    if ($value$plusargs("itp_ctrl=%h", ctrl_value)) begin
      wait_ready();
      apb_write(12'h004, ctrl_value, 4'hF, 1);
    end
    if ($value$plusargs("itp_age_period=%d", ctrl_value)) begin
      wait_ready();
      apb_write(12'h008, ctrl_value, 4'hF, 1);
    end

    case (test_name)
      "apb": run_apb_checks();
      "reset": run_reset_checks();
      "itp_apb": run_itp_apb_checks();
      "itp_reset": run_itp_reset_checks();
      "pred_en": begin
        traffic_on = 1;
        fork
          toggle_pred_en();
        join_none
      end
      "ras_en": begin
        traffic_on = 1;
        fork
          toggle_ras_en();
        join_none
      end
      "tage_en": begin
        traffic_on = 1;
        fork
          toggle_tage_en();
        join_none
      end
      "throughput": begin
        traffic_on = 1;
        wait_ready();
        throughput_cycles = plusarg_int("window", 2500);
        throughput_start = cycle + plusarg_int("warmup", 1500);
      end
      default: traffic_on = 1;
    endcase

    wait_for_traffic_end();
    traffic_on = 0;
    if (test_name == "pred_en" || test_name == "ras_en" || test_name == "tage_en") begin
      toggle_stop = 1;
      while (!toggle_done) @(sample_ev);
    end
    wait_cycles(64);
    check_registers();
    report();
    if (model_mismatches != 0) fail($sformatf("%0d disagreements with the reference model", model_mismatches));
    $display("PASS %s seed %0d cycles %0d", test_name, seed, cycle);
    $finish;
  end

endmodule
