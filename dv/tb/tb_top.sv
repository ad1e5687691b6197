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
      .itp_hit       (1'b0),
      .itp_target    (47'd0),
      .apb_psel      (apb_psel),
      .apb_penable   (apb_penable),
      .apb_pwrite    (apb_pwrite),
      .apb_paddr     (apb_paddr),
      .apb_pwdata    (apb_pwdata),
      .apb_pstrb     (apb_pstrb),
      .apb_pprot     (apb_pprot),
      .apb_prdata    (apb_prdata),
      .apb_pready    (apb_pready),
      .apb_pslverr   (apb_pslverr)
  );

`ifdef HC_GATES_TOP
  // Netlist beside the RTL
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
      .itp_hit       (1'b0),
      .itp_target    (47'd0),
      .apb_psel      (apb_psel),
      .apb_penable   (apb_penable),
      .apb_pwrite    (apb_pwrite),
      .apb_paddr     (apb_paddr),
      .apb_pwdata    (apb_pwdata),
      .apb_pstrb     (apb_pstrb),
      .apb_pprot     (apb_pprot),
      .apb_prdata    (gates_apb_prdata),
      .apb_pready    (gates_apb_pready),
      .apb_pslverr   (gates_apb_pslverr)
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
  bit   [ 3:0] idle_last;
  logic [66:0] idle_flush_last;
  logic [64:0] idle_resolve_last;
  logic [12:0] idle_retire_last;
  logic [51:0] idle_apb_last;
  longint idle_fresh;

  // Flush processing cycles without any grant while another thread was running
  longint repair_idle_cycles;
  longint counter_value[15];

  function automatic void fail(string message);
    $display("FAIL %s seed %0d cycle %0d: %s", test_name, seed, cycle, message);
    $fatal(1, "test %s failed", test_name);
  endfunction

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
    if (!idle_zero) drive_idle_payloads();
    if (!idle_zero && !apb_busy && !apb_psel) apb_idle_payload();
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

  function automatic void apb_idle_payload();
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
    bit   [ 3:0] idle = {!fl_valid, !rs_valid, !rt_valid, !apb_psel};
    if (idle[3] && idle_last[3] && flush_payload != idle_flush_last) idle_fresh++;
    if (idle[2] && idle_last[2] && resolve_payload != idle_resolve_last) idle_fresh++;
    if (idle[1] && idle_last[1] && retire_payload != idle_retire_last) idle_fresh++;
    if (idle[0] && idle_last[0] && apb_payload != idle_apb_last) idle_fresh++;
    idle_last = idle;
    idle_flush_last = flush_payload;
    idle_resolve_last = resolve_payload;
    idle_retire_last = retire_payload;
    idle_apb_last = apb_payload;
  endfunction

  // Sample point: observe, call the model in event order, then update the fetch and backend models
  function automatic void sample_ports();
    Block  block;
    int    slot;
    longint grant_cycle;
    int    ring_index;

    cycle++;
`ifdef HC_GATES_TOP
    compare_netlist();
`endif
    count_idle_payloads();
    if (!rst_n) return;

    if (!bpu_ready && (ft_valid || apb_pready))
      fail("ft_valid or apb_pready high before bpu_ready");
    if (ft_valid && ft_hold[ft_tid]) fail($sformatf("ft_valid for thread %0d while its hold bit is set", ft_tid));

    check_model(hcm_cycle(cycle), "cycle start");

    // Use-alternate counters as the s2 stage reads them in this cycle
    for (int t = 0; t < 4; t++)
      if (longint'(mon_usealt[4*t+:4]) != hcm_usealt(t))
        fail($sformatf("thread %0d use-alternate counter is %0d, model has %0d", t,
                       mon_usealt[4*t+:4], hcm_usealt(t)));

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
    if (mon_pkt_enqueue || mon_pkt_drop)
      check_model(hcm_packet(int'(mon_pkt_enqueue), int'(mon_pkt_drop)), "write-buffer decision");
    if (mon_btb_wr_en != 0) begin
      check_model(hcm_btb_write(int'(mon_btb_wr_en), int'(mon_btb_wr_row), mon_btb_wr_data,
                                mon_btb_wr_mask, int'(mon_sweep_busy)), "BTB write");
      btb_shadow_write();
    end
    if (mon_bim_wr_en)
      check_model(hcm_bim_write(int'(mon_bim_wr_row), mon_bim_wr_data, mon_bim_wr_mask,
                                int'(mon_sweep_busy)), "bimodal write");
    for (int i = 0; i < 7; i++) begin
      if (mon_tage_wr_en[i])
        check_model(hcm_tage_write(i + 1, int'(mon_tage_wr_row[10*i+:10]), mon_tage_wr_data[44*i+:44],
                                   mon_tage_wr_mask[44*i+:44],
                                   mon_sweep_busy ? 2 : (mon_tage_wr_age[i] ? 1 : 0)),
                    $sformatf("T%0d write", i + 1));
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

    if (!bpu_ready) return;
    track_ports();
    stall_ring[cycle % Ring] = mon_grant_stall;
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

  // APB driver
  task automatic apb_transfer(input bit write, input bit [11:0] address, input bit [31:0] data,
                              input bit [3:0] strobe, output bit [31:0] read_data,
                              output bit error);
    apb_busy = 1;
    @(drive_ev);
    apb_psel = 1;
    apb_penable = 0;
    apb_pwrite = write;
    apb_paddr = address;
    apb_pwdata = write ? data : apb_rng.next();
    apb_pstrb = write ? strobe : 4'h0;
    apb_pprot = apb_rng.below(8);
    @(drive_ev);
    apb_penable = 1;
    forever begin
      @(sample_ev);
      if (apb_pready) break;
      @(drive_ev);
    end
    read_data = apb_prdata;
    error = apb_pslverr;
    @(drive_ev);
    apb_psel = 0;
    apb_penable = 0;
    apb_busy = 0;
    if (!idle_zero) apb_idle_payload();
  endtask

  task automatic apb_read(input bit [11:0] address, output bit [31:0] value);
    bit error;
    apb_transfer(0, address, 0, 0, value, error);
    if (error) fail($sformatf("PSLVERR on read of %h", address));
  endtask

  task automatic apb_write(input bit [11:0] address, input bit [31:0] value,
                           input bit [3:0] strobe = 4'hF);
    bit [31:0] ignored;
    bit error;
    apb_transfer(1, address, value, strobe, ignored, error);
    if (error) fail($sformatf("PSLVERR on write of %h", address));
  endtask

  task automatic apb_expect(input bit [11:0] address, input bit [31:0] expected, input string what);
    bit [31:0] value;
    apb_read(address, value);
    if (value !== expected) fail($sformatf("%s at %h reads %h, expected %h", what, address, value, expected));
  endtask

  task automatic apb_expect_error(input bit write, input bit [11:0] address);
    bit [31:0] value;
    bit error;
    apb_transfer(write, address, 32'hFFFF_FFFF, 4'hF, value, error);
    if (!error) fail($sformatf("no PSLVERR for %s of %h", write ? "write" : "read", address));
    if (!write && value != 0) fail($sformatf("erroneous read of %h returns %h", address, value));
  endtask

  task automatic apb_read64(input bit [11:0] address, output longint unsigned value);
    bit [31:0] low, high;
    apb_read(address, low);
    apb_read(address + 4, high);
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
  endtask

  task automatic wait_for_traffic_end();
    while (!backend.all_finished()) @(sample_ev);
    wait_cycles(64);
  endtask

  task automatic apply_reset(int low_cycles);
    @(sample_ev);
    #0.1ns;
    rst_n = 0;
    check_model(hcm_reset(seed), "reset");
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
    knobs = new();
    read_knobs();
    backend = new(rng, knobs);
    load_programs();
    reset_bench_state();
    check_model(hcm_reset(seed), "reset");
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

    case (test_name)
      "apb": run_apb_checks();
      "reset": run_reset_checks();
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
