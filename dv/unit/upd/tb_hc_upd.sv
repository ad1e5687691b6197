// hc_upd unit testbench
module tb_hc_upd;

  `include "hc_params.vh"

  // Reference model and stimulus
  import "DPI-C" function void upd_ref_reset();
  import "DPI-C" function int upd_ref_step(
    input int train_valid,
    input int train_tid,
    input int train_count,
    input bit [475:0] snap,
    input int resolved,
    input int taken,
    input int cut_valid,
    input int cut_offset,
    input int cut_incl,
    input int rec_valid,
    input longint rec,
    input int age_en,
    input int age_period,
    input int btb_rd_en,
    input int btb_rd_row,
    input int bim_rd_en,
    input int bim_rd_row,
    input int tage_rd_en,
    input bit [69:0] tage_rd_row,
    input int btb_wr_en,
    input int btb_wr_row,
    input bit [76:0] btb_wr_data,
    input bit [76:0] btb_wr_mask,
    input int bim_wr_en,
    input int bim_wr_row,
    input longint bim_wr_data,
    input longint bim_wr_mask,
    input int tage_wr_en,
    input bit [69:0] tage_wr_row,
    input bit [307:0] tage_wr_data,
    input bit [307:0] tage_wr_mask,
    input int tage_wr_age,
    input int sweep_busy,
    input int age_busy,
    input int usealt_ctr,
    input int grant_stall,
    input int wait_blocked,
    input int stat_valid,
    input int stat_tid,
    input int stat_instr,
    input int stat_cond,
    input int stat_misp,
    input int pkt_enqueue,
    input int pkt_drop
  );
  import "DPI-C" function int upd_ref_mismatches();
  import "DPI-C" function void upd_ref_debug(input int on);
  import "DPI-C" function longint upd_ref_event(input int index);
  import "DPI-C" function int upd_ref_events();
  import "DPI-C" function string upd_ref_event_name(input int index);
  import "DPI-C" function int upd_ref_max_wait(input int aging);
  import "DPI-C" function int upd_ref_buffer_size();
  import "DPI-C" function void upd_gen_seed(input int seed);
  import "DPI-C" function void upd_gen_knobs(
    input int retire_percent,
    input int delay_limit,
    input int read_percent,
    input int read_mode,
    input int meet,
    input int tage_enable,
    input int perturb
  );
  import "DPI-C" function int upd_gen_pending();
  import "DPI-C" function void upd_gen_flush();
  import "DPI-C" function void upd_gen_cycle(
    input int stall,
    input int stall_before,
    output int train_valid,
    output int train_tid,
    output int train_count,
    output bit [475:0] snap,
    output int resolved,
    output int taken,
    output int cut_valid,
    output int cut_offset,
    output int cut_incl,
    output int rec_valid,
    output longint rec,
    output int btb_rd_en,
    output int btb_rd_row,
    output int bim_rd_en,
    output int bim_rd_row,
    output int tage_rd_en,
    output bit [69:0] tage_rd_row
  );

  // Event numbers of the reference model
  localparam int EvEnqueue = 0;
  localparam int EvDrop = 1;
  localparam int EvBtbWrite = 2;
  localparam int EvBimWrite = 3;
  localparam int EvTageWrite = 4;
  localparam int EvTageAlloc = 5;
  localparam int EvUseAltChange = 6;
  localparam int EvLfsrStep = 7;
  localparam int EvRecordBase = 8;
  localparam int EvBlocked = 9;
  localparam int EvStall = 10;
  localparam int EvAgingStart = 11;
  localparam int EvAgingEnd = 12;
  localparam int EvAgingWrite = 13;
  localparam int EvAgingReadWait = 14;
  localparam int EvAgingPortWait = 15;
  localparam int EvBufferPortWait = 16;
  localparam int EvRecordAged = 17;
  localparam int EvAgingMeet = 18;
  localparam int EvTriggerRunning = 19;
  localparam int EvRecordSameCycle = 20;
  localparam int EvLoopKept = 21;
  localparam int EvLoopEndedBySlot = 22;
  localparam int EvLoopEndedByInsert = 23;
  localparam int EvFarInsert = 24;
  localparam int EvFarAllocate = 25;
  localparam int EvFarRetarget = 26;
  localparam int EvFarKept = 27;
  localparam int EvFarToNear = 28;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUT
  logic         train_valid_u2;
  logic [  1:0] train_tid_u2;
  logic [  4:0] train_count_u2;
  logic [475:0] train_snap_u2;
  logic [  1:0] train_resolved_u2;
  logic [  1:0] train_taken_u2;
  logic         train_cut_valid_u2;
  logic [  3:0] train_cut_offset_u2;
  logic         train_cut_incl_u2;
  logic         train_rec_valid_u2;
  logic [ 57:0] train_rec_u2;
  logic         ctrl_age_en;
  logic [  4:0] age_period;
  logic         btb_rd_en_s0;
  logic [  9:0] btb_rd_row_s0;
  logic         bim_rd_en_s0;
  logic [  8:0] bim_rd_row_s0;
  logic         tage_rd_en_s1;
  logic [ 69:0] tage_rd_row_s1;
  wire  [  3:0] btb_wr_en;
  wire  [  9:0] btb_wr_row;
  wire  [ 76:0] btb_wr_data;
  wire  [ 76:0] btb_wr_mask;
  wire          bim_wr_en;
  wire  [  8:0] bim_wr_row;
  wire  [ 63:0] bim_wr_data;
  wire  [ 63:0] bim_wr_mask;
  wire  [  6:0] tage_wr_en;
  wire  [ 69:0] tage_wr_row;
  wire  [307:0] tage_wr_data;
  wire  [307:0] tage_wr_mask;
  wire  [  6:0] tage_wr_age;
  wire          sweep_busy;
  wire          age_busy;
  wire  [ 15:0] usealt_ctr;
  wire          grant_stall;
  wire          wait_blocked;
  wire          stat_valid;
  wire  [  1:0] stat_tid;
  wire  [  4:0] stat_instr;
  wire  [  1:0] stat_cond;
  wire          stat_misp;
  wire          pkt_enqueue;
  wire          pkt_drop;

  hc_upd u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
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
      .ctrl_age_en        (ctrl_age_en),
      .age_period         (age_period),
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
      .sweep_busy         (sweep_busy),
      .age_busy           (age_busy),
      .usealt_ctr         (usealt_ctr),
      .grant_stall        (grant_stall),
      .wait_blocked       (wait_blocked),
      .stat_valid         (stat_valid),
      .stat_tid           (stat_tid),
      .stat_instr         (stat_instr),
      .stat_cond          (stat_cond),
      .stat_misp          (stat_misp),
      .pkt_enqueue        (pkt_enqueue),
      .pkt_drop           (pkt_drop)
  );

  // Seeded generators
  function automatic longint unsigned xorshift(ref longint unsigned state);
    state = state ^ (state << 13);
    state = state ^ (state >> 7);
    state = state ^ (state << 17);
    return state;
  endfunction

  // Directed tests
  longint unsigned rng_state;

  function automatic int unsigned rnd();
    longint unsigned value = xorshift(rng_state);
    return value[40:9];
  endfunction

  // Idle training inputs draw from a generator of their own, so the traffic of a seed stays the same
  longint unsigned idle_state;
  longint idle_fresh = 0;

  function automatic longint unsigned idle_next();
    return xorshift(idle_state);
  endfunction

  // Errors
  int errors = 0;
  longint cycle = 0;
  bit debug = 0;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  function automatic void expect_true(bit condition, string message);
    if (!condition) fail(message);
  endfunction

  // ----------------------------------------------------------------------
  // Bundles
  // ----------------------------------------------------------------------

  typedef struct {
    bit         valid;
    bit [1:0]   tid;
    bit [4:0]   count;
    bit [475:0] snap;
    bit [1:0]   resolved;
    bit [1:0]   taken;
    bit         cut_valid;
    bit [3:0]   cut_offset;
    bit         cut_incl;
    bit         rec_valid;
    bit [57:0]  rec;
  } train_t;

  function automatic bit [9:0] set_of(bit [47:0] pc, bit [1:0] tid);
    return pc[14:5] ^ {tid, 8'b0};
  endfunction

  function automatic bit [11:0] tag_of(bit [47:0] pc);
    return pc[26:15] ^ pc[38:27];
  endfunction

  function automatic bit [12:0] bim_index_of(bit [47:0] pc, bit [1:0] tid);
    return {pc[15:5] ^ pc[26:16], tid};
  endfunction

  function automatic bit [30:0] make_slot(bit [3:0] offset, bit [2:0] kind, bit rvc,
                                          bit [1:0] delta, bit [19:0] target);
    return {1'b1, offset, kind, rvc, delta, target};
  endfunction

  function automatic bit [76:0] make_entry(bit [1:0] tid, bit [47:0] pc, bit [30:0] slot1,
                                           bit [30:0] slot0);
    return {1'b1, tid, tag_of(pc), slot1, slot0};
  endfunction

  // Snapshot without a tagged lookup (TAGE_EN clear)
  function automatic bit [475:0] make_snap(bit hit, bit [1:0] way, bit [3:0] valids,
                                           bit [76:0] entry, bit [3:0] bim, bit [1:0] phys,
                                           bit [1:0] svalid, bit [47:0] pc);
    bit [475:0] snap = '0;
    snap[HC_SN_HIT_BIT] = hit;
    snap[HC_SN_WAY_LSB+:2] = way;
    snap[HC_SN_VALIDS_LSB+:4] = valids;
    snap[HC_SN_ENTRY_LSB+:77] = entry;
    snap[HC_SN_BIM_LSB+:4] = bim;
    snap[HC_SN_PHYS_LSB+:2] = phys;
    snap[HC_SN_SVALID_LSB+:2] = svalid;
    snap[HC_SN_START_LSB+:47] = pc[47:1];
    return snap;
  endfunction

  function automatic bit [57:0] make_rec(bit [1:0] kind, bit [3:0] offset, bit [2:0] rtype, bit rvc,
                                         bit taken, bit [47:0] pc);
    return {pc[47:1], taken, rvc, rtype, offset, kind};
  endfunction

  function automatic train_t make_train(bit [1:0] tid, bit [475:0] snap);
    train_t t = '{default: 0};
    t.valid = 1;
    t.tid   = tid;
    t.count = 5'd4;
    t.snap  = snap;
    return t;
  endfunction

  function automatic train_t with_record(train_t t, bit [1:0] kind, bit [3:0] offset,
                                         bit [2:0] rtype, bit rvc, bit taken, bit [47:0] pc);
    t.rec_valid = 1;
    t.rec = make_rec(kind, offset, rtype, rvc, taken, pc);
    t.cut_valid = 1;
    t.cut_offset = offset;
    t.cut_incl = kind != HC_FLUSH_REPLAY;
    return t;
  endfunction

  // ----------------------------------------------------------------------
  // Port rules checked without the model
  // ----------------------------------------------------------------------

  int blocked_run = 0;
  bit stall_due = 0;
  bit stall_before = 0;
  int sweep_cycles = 0;
  int sweep_btb_rows = 0;
  int sweep_bim_rows = 0;
  int sweep_tage_rows = 0;
  bit sweep_seen = 0;
  bit age_column_low = 0;
  int aging_sweeps = 0;
  int age_cycles = 0;
  int age_rows[7];
  int age_extra[7];
  int age_waits[7];
  int age_read_waits[7];

  function automatic void check_ports();
    // Writes never meet a read of their row
    if (!sweep_busy && btb_wr_en != 0 && btb_rd_en_s0 && btb_wr_row == btb_rd_row_s0)
      fail("BTB write to the set read in s0");
    if (!sweep_busy && bim_wr_en && bim_rd_en_s0 && bim_wr_row == bim_rd_row_s0)
      fail("bimodal write to the row read in s0");
    for (int t = 0; t < 7; t++) begin
      if (!sweep_busy && tage_wr_en[t] && tage_rd_en_s1 &&
          tage_wr_row[10*t+:10] == tage_rd_row_s1[10*t+:10])
        fail($sformatf("T%0d write to the row read in s1", t + 1));
    end
    if (pkt_enqueue && pkt_drop) fail("enqueue and drop in one cycle");
    if (stat_valid !== train_valid_u2) fail("stat_valid does not follow the u2 retire");

    // Empty grant cycle after four blocked cycles, and only then
    if (grant_stall !== stall_due)
      fail($sformatf(
           "grant_stall %b, expected %b after %0d blocked cycles",
           grant_stall,
           stall_due,
           blocked_run
           ));
    if (grant_stall || !wait_blocked) blocked_run = 0;
    else blocked_run++;
    stall_due = blocked_run == HC_WAIT_LIMIT;

    // Initialization sweep rows and length
    if (sweep_busy) begin
      if (btb_wr_en == 4'hF && btb_wr_row == 10'(sweep_cycles) && btb_wr_mask == '1 &&
          btb_wr_data == 0)
        sweep_btb_rows++;
      if (bim_wr_en && bim_wr_row == 9'(sweep_cycles) && bim_wr_data == 64'h5555_5555_5555_5555 &&
          bim_wr_mask == '1)
        sweep_bim_rows++;
      if (tage_wr_en == 7'h7F && tage_wr_age == 0 && tage_wr_row == {7{10'(sweep_cycles)}} &&
          tage_wr_data == {7{HC_TE_INIT, HC_TE_INIT}} && tage_wr_mask == '1)
        sweep_tage_rows++;
    end
    if (sweep_busy) sweep_cycles++;
    else if (sweep_cycles != 0) begin
      expect_true(sweep_cycles == HC_SWEEP_ROWS, $sformatf(
                  "initialization sweep took %0d cycles", sweep_cycles));
      sweep_cycles = 0;
      sweep_seen   = 1;
    end

    // Aging sweep: rows in order, column 7 first and then alternating, bounded waits
    if (tage_wr_age != 0 && !age_busy) fail("aging write without age_busy");
    if (age_busy) begin
      age_cycles++;
      for (int t = 0; t < 7; t++) begin
        bit [21:0] column = age_column_low ? 22'h40 : 22'h80;
        bit buffer_write = tage_wr_en[t] && !tage_wr_age[t];
        bit read_here = tage_rd_en_s1 && tage_rd_row_s1[10*t+:10] == 10'(age_rows[t]);
        if (tage_wr_age[t]) begin
          if (!tage_wr_en[t] || tage_wr_row[10*t+:10] != 10'(age_rows[t]) ||
              tage_wr_mask[44*t+:44] != {column, column} || tage_wr_data[44*t+:44] != 44'd0)
            fail($sformatf(
                 "T%0d aging write row %0d mask %h, expected row %0d mask %h",
                 t + 1,
                 tage_wr_row[10*t+:10],
                 tage_wr_mask[44*t+:44],
                 age_rows[t],
                 {
                   column, column
                 }
                 ));
          age_rows[t]++;
          age_waits[t] = 0;
          age_read_waits[t] = 0;
        end else if (age_rows[t] < HC_TAGE_ROWS) begin
          if (!buffer_write && !read_here)
            fail($sformatf("T%0d aging write held with a free port", t + 1));
          age_extra[t]++;
          age_waits[t]++;
          if (age_waits[t] > 12)
            fail($sformatf("T%0d aging row %0d waited %0d cycles", t + 1, age_rows[t], age_waits[t]));
          if (read_here) begin
            age_read_waits[t]++;
            if (age_read_waits[t] > 6)
              fail($sformatf("T%0d aging write waited %0d cycles for reads", t + 1, age_read_waits[t]));
          end else age_read_waits[t] = 0;
        end
      end
    end else if (age_cycles != 0) begin
      int bound = 0;
      for (int t = 0; t < 7; t++) begin
        expect_true(age_rows[t] == HC_TAGE_ROWS, $sformatf(
                    "T%0d aging ended at row %0d", t + 1, age_rows[t]));
        if (HC_TAGE_ROWS + age_extra[t] > bound) bound = HC_TAGE_ROWS + age_extra[t];
      end
      expect_true(age_cycles <= bound, $sformatf(
                  "aging sweep took %0d cycles, bound %0d", age_cycles, bound));
      expect_true(age_cycles <= 12288, $sformatf(
                  "aging sweep took %0d cycles, more than 12,288", age_cycles));
      age_cycles = 0;
      aging_sweeps++;
      age_column_low = !age_column_low;
    end
    if (!age_busy) begin
      for (int t = 0; t < 7; t++) begin
        age_rows[t]  = 0;
        age_extra[t] = 0;
        age_waits[t] = 0;
        age_read_waits[t] = 0;
      end
    end
  endfunction

  function automatic void clear_port_state();
    blocked_run = 0;
    stall_due = 0;
    stall_before = 0;
    sweep_cycles = 0;
    sweep_btb_rows = 0;
    sweep_bim_rows = 0;
    sweep_tage_rows = 0;
    age_column_low = 0;
    age_cycles = 0;
    for (int t = 0; t < 7; t++) begin
      age_rows[t]  = 0;
      age_extra[t] = 0;
      age_waits[t] = 0;
      age_read_waits[t] = 0;
    end
  endfunction

  // ----------------------------------------------------------------------
  // Cycle loop
  // ----------------------------------------------------------------------

  // Write logs for directed checks
  typedef struct {
    longint    cycle;
    bit [3:0]  en;
    bit [9:0]  row;
    bit [76:0] data;
    bit [76:0] mask;
  } btb_write_t;

  typedef struct {
    longint    cycle;
    bit [8:0]  row;
    bit [63:0] data;
    bit [63:0] mask;
  } bim_write_t;

  typedef struct {
    longint    cycle;
    int        table_number;
    bit [9:0]  row;
    bit [43:0] data;
    bit [43:0] mask;
    bit        age;
  } tage_write_t;

  btb_write_t  btb_log    [$];
  bim_write_t  bim_log    [$];
  tage_write_t tage_log   [$];
  longint      enqueue_log[$];
  longint      drop_log   [$];
  longint      stall_log  [$];
  longint      blocked_log[$];

  function automatic void clear_logs();
    btb_log.delete();
    bim_log.delete();
    tage_log.delete();
    enqueue_log.delete();
    drop_log.delete();
    stall_log.delete();
    blocked_log.delete();
  endfunction

  train_t        train_q           [$];
  bit            use_generator = 0;
  bit            btb_hold = 0;
  bit     [ 9:0] btb_hold_row;
  bit            bim_hold = 0;
  bit     [ 8:0] bim_hold_row;
  bit            tage_hold = 0;
  bit     [69:0] tage_hold_rows;

  function automatic void drive_inputs();
    train_t t = '{default: 0};
    if (use_generator) begin
      int v, tid, count, resolved, taken, cut_valid, cut_offset, cut_incl, rec_valid;
      int btb_en, btb_row, bim_en, bim_row, tage_en;
      longint rec;
      bit [475:0] snap;
      bit [69:0] rows;
      upd_gen_cycle(int'(grant_stall), int'(stall_before), v, tid, count, snap, resolved, taken,
                    cut_valid, cut_offset, cut_incl, rec_valid, rec, btb_en, btb_row, bim_en,
                    bim_row, tage_en, rows);
      t = '{
          valid: 1'(v),
          tid: 2'(tid),
          count: 5'(count),
          snap: snap,
          resolved: 2'(resolved),
          taken: 2'(taken),
          cut_valid: 1'(cut_valid),
          cut_offset: 4'(cut_offset),
          cut_incl: 1'(cut_incl),
          rec_valid: 1'(rec_valid),
          rec: 58'(rec)
      };
      btb_rd_en_s0 = 1'(btb_en);
      btb_rd_row_s0 = 10'(btb_row);
      bim_rd_en_s0 = 1'(bim_en);
      bim_rd_row_s0 = 9'(bim_row);
      tage_rd_en_s1 = 1'(tage_en);
      tage_rd_row_s1 = rows;
    end else begin
      if (train_q.size() > 0 && !sweep_busy) t = train_q.pop_front();
      btb_rd_en_s0   = btb_hold && !grant_stall;
      btb_rd_row_s0  = btb_hold ? btb_hold_row : 10'(rnd());
      bim_rd_en_s0   = bim_hold && !grant_stall;
      bim_rd_row_s0  = bim_hold ? bim_hold_row : 9'(rnd());
      tage_rd_en_s1  = tage_hold && !stall_before;
      tage_rd_row_s1 = tage_hold ? tage_hold_rows : {rnd(), rnd(), rnd()};
    end
    train_valid_u2 = t.valid;
    train_tid_u2 = t.tid;
    train_count_u2 = t.count;
    train_snap_u2 = t.snap;
    train_resolved_u2 = t.resolved;
    train_taken_u2 = t.taken;
    train_cut_valid_u2 = t.cut_valid;
    train_cut_offset_u2 = t.cut_offset;
    train_cut_incl_u2 = t.cut_incl;
    train_rec_valid_u2 = t.rec_valid;
    train_rec_u2 = t.rec;

    // Idle training inputs
    if (!train_valid_u2) begin
      {train_tid_u2, train_count_u2, train_resolved_u2, train_taken_u2, train_cut_valid_u2,
       train_cut_offset_u2, train_cut_incl_u2, train_rec_valid_u2} = 18'(idle_next());
      train_rec_u2 = 58'(idle_next());
      train_snap_u2 = 476'({idle_next(), idle_next(), idle_next(), idle_next(), idle_next(),
                            idle_next(), idle_next(), idle_next()});
      idle_fresh++;
    end
  endfunction

  function automatic void compare_cycle();
    int result;
    if (!rst_n) begin
      expect_true(sweep_busy === 1'b1, "sweep_busy low in reset");
      return;
    end
    result = upd_ref_step(
        train_valid_u2,
        train_tid_u2,
        train_count_u2,
        train_snap_u2,
        train_resolved_u2,
        train_taken_u2,
        train_cut_valid_u2,
        train_cut_offset_u2,
        train_cut_incl_u2,
        train_rec_valid_u2,
        longint'(train_rec_u2),
        ctrl_age_en,
        age_period,
        btb_rd_en_s0,
        btb_rd_row_s0,
        bim_rd_en_s0,
        bim_rd_row_s0,
        tage_rd_en_s1,
        tage_rd_row_s1,
        btb_wr_en,
        btb_wr_row,
        btb_wr_data,
        btb_wr_mask,
        bim_wr_en,
        bim_wr_row,
        bim_wr_data,
        bim_wr_mask,
        tage_wr_en,
        tage_wr_row,
        tage_wr_data,
        tage_wr_mask,
        tage_wr_age,
        sweep_busy,
        age_busy,
        usealt_ctr,
        grant_stall,
        wait_blocked,
        stat_valid,
        stat_tid,
        stat_instr,
        stat_cond,
        stat_misp,
        pkt_enqueue,
        pkt_drop
    );
    errors += result;
    if (debug)
      $display(
          "tb %0d: age_en %b period %0d stat %b/%0d age_busy %b wr_age %b",
          cycle,
          ctrl_age_en,
          age_period,
          stat_valid,
          stat_cond,
          age_busy,
          tage_wr_age
      );
    check_ports();

    // Logs
    if (!sweep_busy && btb_wr_en != 0)
      btb_log.push_back('{cycle, btb_wr_en, btb_wr_row, btb_wr_data, btb_wr_mask});
    if (!sweep_busy && bim_wr_en) bim_log.push_back('{cycle, bim_wr_row, bim_wr_data, bim_wr_mask});
    for (int t = 0; t < 7; t++) begin
      if (!sweep_busy && tage_wr_en[t])
        tage_log.push_back('{cycle, t + 1, tage_wr_row[10*t+:10], tage_wr_data[44*t+:44],
                           tage_wr_mask[44*t+:44], tage_wr_age[t]});
    end
    if (pkt_enqueue) enqueue_log.push_back(cycle);
    if (pkt_drop) drop_log.push_back(cycle);
    if (grant_stall) stall_log.push_back(cycle);
    if (wait_blocked) blocked_log.push_back(cycle);
  endfunction

  // One process drives and one compares, so the bodies are built once. A
  // test wakes at posedge + 1, before the drive at posedge + 2.
  event tick;

  always @(posedge clk) begin
    cycle++;
    #1;
    ->tick;
    #1;
    drive_inputs();
  end

  always @(negedge clk) begin
    compare_cycle();
    stall_before = grant_stall;
  end

  // A test that waits on the design for too long ends as a failure
  task automatic run_cycles(int count);
    repeat (count) @(tick);
    if (cycle > 200000) begin
      fail("test did not finish within 200,000 cycles");
      $display("RESULT timeout FAIL (%0d errors)", errors);
      $finish;
    end
  endtask

  task automatic apply_reset(int cycles);
    rst_n = 0;
    train_q.delete();
    upd_ref_reset();
    upd_gen_flush();
    clear_port_state();
    run_cycles(cycles);
    rst_n = 1;
    cycle = 0;
  endtask

  task automatic finish_sweep();
    while (sweep_busy) run_cycles(1);
  endtask

  task automatic drain();
    int guard = 0;
    while ((train_q.size() > 0 || upd_gen_pending() > 0 || upd_ref_buffer_size() > 0) &&
           guard < 4000) begin
      run_cycles(1);
      guard++;
    end
    run_cycles(4);
    expect_true(upd_ref_buffer_size() == 0, "buffer did not drain");
  endtask

  function automatic bit in_log(longint log[$], longint value);
    foreach (log[i]) if (log[i] == value) return 1;
    return 0;
  endfunction

  function automatic longint event_count(int index);
    return upd_ref_event(index);
  endfunction

  // ----------------------------------------------------------------------
  // Directed cases, BTB and bimodal (TAGE_EN clear)
  // ----------------------------------------------------------------------

  // One conditional branch retired back to back from one stale snapshot
  task automatic test_loop();
    bit [47:0] pc = 48'h0000_1234_5640;
    bit [76:0] entry = make_entry(2, pc, 31'b0, make_slot(4'd6, HC_TYPE_COND, 0, 2'b00, 20'h12340));
    bit [475:0] snap = make_snap(1, 2'd1, 4'b0010, entry, 4'b0100, 2'b00, 2'b01, pc);
    bit [12:0] index = bim_index_of(pc, 2);
    bit [47:0] jump_pc = 48'h0000_0040_0080;
    bit [76:0] jump_entry = make_entry(
        0, jump_pc, 31'b0, make_slot(4'd10, HC_TYPE_JUMP, 0, 2'b00, 20'h00100)
    );
    bit [475:0] jump_snap = make_snap(1, 2'd3, 4'b1000, jump_entry, 4'b0101, 2'b00, 2'b01, jump_pc);

    finish_sweep();
    clear_logs();
    repeat (40) begin
      train_t t = make_train(2, snap);
      t.resolved = 2'b01;
      t.taken = 2'b01;
      train_q.push_back(t);
    end
    drain();

    // The records carry the counter from 0 to 3, then it saturates
    expect_true(bim_log.size() == 3, $sformatf(
                "loop wrote the bimodal row %0d times, expected 3", bim_log.size()));
    for (int i = 0; i < bim_log.size() && i < 3; i++) begin
      bit [3:0] written = 4'(bim_log[i].data >> (4 * index[3:0]));
      expect_true(bim_log[i].row == index[12:4], "loop bimodal row");
      expect_true(written[1:0] == 2'(i + 1), $sformatf(
                  "loop counter %0d after write %0d", written[1:0], i));
    end
    expect_true(btb_log.size() == 0, "loop wrote the BTB");

    // A jump whose target moved: the first retire rewrites it, the rest see the record
    clear_logs();
    repeat (10) begin
      train_q.push_back(with_record(
                        make_train(
                            0, jump_snap
                        ),
                        HC_FLUSH_MISPREDICT,
                        4'd10,
                        HC_TYPE_JUMP,
                        0,
                        1,
                        48'h0000_0040_0400
                        ));
    end
    drain();
    expect_true(btb_log.size() == 1, $sformatf(
                "target change wrote the BTB %0d times, expected 1", btb_log.size()));
    if (btb_log.size() > 0) begin
      expect_true(btb_log[0].en == 4'b1000, "target change way");
      expect_true(btb_log[0].mask == 77'h3FFFFFF, "target change mask");
      expect_true(btb_log[0].data[19:0] == 20'h00200, "target change bits");
    end
  endtask

  // Repeated miss of one window reuses the way of the first allocation
  task automatic test_reuse();
    bit [ 47:0] pc = 48'h0000_0a00_3020;
    bit [475:0] snap = make_snap(0, 2'd0, 4'b0000, 77'b0, 4'b0101, 2'b00, 2'b00, pc);

    finish_sweep();
    clear_logs();
    train_q.push_back(
        with_record(
        make_train(1, snap), HC_FLUSH_MISPREDICT, 4'd3, HC_TYPE_JUMP, 0, 1, 48'h0000_0a00_3100));
    train_q.push_back(
        with_record(
        make_train(1, snap), HC_FLUSH_MISPREDICT, 4'd9, HC_TYPE_COND, 1, 1, 48'h0000_0a00_2f00));
    train_q.push_back(
        with_record(
        make_train(1, snap), HC_FLUSH_MISPREDICT, 4'd12, HC_TYPE_CALL, 0, 1, 48'h0000_0a20_0000));
    drain();
    expect_true(btb_log.size() == 3, $sformatf(
                "reuse wrote the BTB %0d times, expected 3", btb_log.size()));
    if (btb_log.size() == 3) begin
      expect_true(btb_log[0].en == 4'b0001 && btb_log[0].mask == '1, "first miss allocates way 0");
      expect_true(btb_log[1].en == 4'b0001 && btb_log[1].mask == {15'b0, {31{1'b1}}, 31'b0},
                  "second miss inserts slot 1 of way 0");
      expect_true(btb_log[2].en == 4'b0001 && btb_log[2].mask == {15'b0, {31{1'b1}}, 31'b0},
                  "third miss replaces the larger offset");
      expect_true(btb_log[2].data[60:57] == 4'd12, "third miss offset");
    end
    expect_true(bim_log.size() == 1, "new conditional slot sets its counter");
    if (bim_log.size() > 0) begin
      bit [12:0] index = bim_index_of(pc, 1);
      expect_true(bim_log[0].mask == (64'hC << (4 * index[3:0])), "new slot counter mask");
    end
  endtask

  // Victim choice with invalid ways and the LFSR
  task automatic test_alloc();
    bit [15:0] lfsr = HC_LFSR_SEED;
    bit [47:0] pc;

    finish_sweep();
    clear_logs();
    pc = 48'h0000_0000_1000;
    train_q.push_back(with_record(
                      make_train(
                          0, make_snap(0, 0, 4'b0101, 77'b0, 0, 0, 0, pc)
                      ),
                      HC_FLUSH_MISPREDICT,
                      4'd2,
                      HC_TYPE_JUMP,
                      0,
                      1,
                      pc + 48'h200
                      ));
    for (int k = 0; k < 6; k++) begin
      pc = 48'h0000_0000_2000 + 48'(k * 32);
      train_q.push_back(with_record(
                        make_train(
                            0, make_snap(0, 0, 4'b1111, 77'b0, 0, 0, 0, pc)
                        ),
                        HC_FLUSH_MISPREDICT,
                        4'd5,
                        HC_TYPE_CALL,
                        1,
                        1,
                        pc + 48'h40
                        ));
    end
    drain();
    expect_true(btb_log.size() == 7, $sformatf(
                "allocation wrote %0d entries, expected 7", btb_log.size()));
    if (btb_log.size() == 7) begin
      expect_true(btb_log[0].en == 4'b0010, "lowest invalid way");
      lfsr = (lfsr >> 1) ^ (lfsr[0] ? HC_LFSR_TAPS : 16'h0);
      for (int k = 0; k < 6; k++) begin
        expect_true(btb_log[k+1].en == (4'b0001 << lfsr[1:0]), $sformatf("LFSR victim %0d", k));
        lfsr = (lfsr >> 1) ^ (lfsr[0] ? HC_LFSR_TAPS : 16'h0);
      end
    end

    // Two windows on one set with stale snapshots: the record makes way 0 valid
    clear_logs();
    pc = 48'h0000_0000_6000;
    train_q.push_back(with_record(
                      make_train(
                          3, make_snap(0, 0, 4'b0000, 77'b0, 0, 0, 0, pc)
                      ),
                      HC_FLUSH_MISPREDICT,
                      4'd1,
                      HC_TYPE_JUMP,
                      0,
                      1,
                      pc + 48'h80
                      ));
    pc = pc + 48'h0001_0000_8000;
    train_q.push_back(with_record(
                      make_train(
                          3, make_snap(0, 0, 4'b0000, 77'b0, 0, 0, 0, pc)
                      ),
                      HC_FLUSH_MISPREDICT,
                      4'd1,
                      HC_TYPE_JUMP,
                      0,
                      1,
                      pc + 48'h80
                      ));
    drain();
    expect_true(btb_log.size() == 2 && btb_log[0].row == btb_log[1].row, "two windows on one set");
    if (btb_log.size() == 2)
      expect_true(btb_log[0].en == 4'b0001 && btb_log[1].en == 4'b0010,
                  "second window takes way 1");
  endtask

  // Not-a-branch removal, target rewrite and unstorable targets
  task automatic test_slots();
    bit [47:0] pc = 48'h0000_0300_0100;
    bit [76:0] entry = make_entry(
        1,
        pc,
        make_slot(
            4'd9, HC_TYPE_JUMP, 0, 2'b01, 20'h00400
        ),
        make_slot(
            4'd5, HC_TYPE_COND, 0, 2'b00, 20'h00180)
    );
    bit [475:0] snap = make_snap(1, 2'd2, 4'b0100, entry, 4'b0101, 2'b10, 2'b11, pc);
    bit [47:0] far = 48'h0000_4000_0000;
    train_t t;

    finish_sweep();

    // Not a branch at slot 1, then at an offset without a slot
    clear_logs();
    train_q.push_back(with_record(
                      make_train(1, snap), HC_FLUSH_NOTBRANCH, 4'd9, 0, 0, 0, pc + 48'h14));
    train_q.push_back(with_record(
                      make_train(1, snap), HC_FLUSH_NOTBRANCH, 4'd7, 0, 0, 0, pc + 48'h10));
    drain();
    expect_true(btb_log.size() == 1, "not-a-branch writes once");
    if (btb_log.size() > 0) begin
      expect_true(
          btb_log[0].en == 4'b0100 && btb_log[0].mask == (77'b1 << 61) && !btb_log[0].data[61],
          "not-a-branch clears the valid bit of slot 1");
    end

    // Target rewrite, then an unstorable target, on fresh windows
    for (int k = 0; k < 4; k++) begin
      bit [47:0] window = pc + 48'(64 * (k + 1));
      bit [76:0] e = make_entry(
          1,
          window,
          make_slot(
              4'd11, HC_TYPE_RET, 1, 2'b00, 20'h00020
          ),
          make_slot(
              4'd4, HC_TYPE_JUMP, 0, 2'b00, 20'h00180)
      );
      bit [475:0] s = make_snap(1, 2'd0, 4'b0001, e, 4'b0101, 2'b00, 2'b01, window);
      clear_logs();
      case (k)
        0:
        t = with_record(
            make_train(
                1, s
            ),
            HC_FLUSH_MISPREDICT,
            4'd4,
            HC_TYPE_JUMP,
            0,
            1,
            {
              window[47:21], 21'h0600
            }
        );
        1: t = with_record(make_train(1, s), HC_FLUSH_MISPREDICT, 4'd4, HC_TYPE_JUMP, 0, 1, far);
        2:
        t = with_record(make_train(1, s), HC_FLUSH_MISPREDICT, 4'd11, HC_TYPE_RET, 1, 1,
                        window + 48'h1000);
        default:
        t = with_record(make_train(1, s), HC_FLUSH_MISPREDICT, 4'd11, HC_TYPE_IND, 1, 1,
                        window + 48'h1000);
      endcase
      train_q.push_back(t);
      drain();
      case (k)
        0:
        expect_true(
            btb_log.size() == 1 && btb_log[0].mask == 77'h3FFFFFF &&
                        btb_log[0].data[19:0] == 20'h00300,
            "target rewrite");
        1:
        expect_true(btb_log.size() == 1 && btb_log[0].mask == (77'b1 << 30) && !btb_log[0].data[30],
                    "unstorable rewrite clears the slot");
        2:
        expect_true(btb_log.size() == 1 && btb_log[0].mask == (77'h3FFFFFF << 31),
                    "return target is rewritten");
        default:
        expect_true(
            btb_log.size() == 1 && btb_log[0].mask == (77'h3FFFFFF << 31) &&
                        btb_log[0].data[56:54] == HC_TYPE_IND,
            "type change rewrites");
      endcase
    end

    // Unstorable insert and allocation, and a not-taken miss, write nothing
    clear_logs();
    train_q.push_back(with_record(
                      make_train(1, snap), HC_FLUSH_MISPREDICT, 4'd13, HC_TYPE_JUMP, 0, 1, far));
    train_q.push_back(with_record(
                      make_train(
                          2, make_snap(0, 0, 4'b0000, 77'b0, 0, 0, 0, pc + 48'h800)
                      ),
                      HC_FLUSH_MISPREDICT,
                      4'd1,
                      HC_TYPE_CALL,
                      0,
                      1,
                      far
                      ));
    train_q.push_back(with_record(
                      make_train(
                          2, make_snap(0, 0, 4'b0000, 77'b0, 0, 0, 0, pc + 48'h900)
                      ),
                      HC_FLUSH_MISPREDICT,
                      4'd1,
                      HC_TYPE_COND,
                      0,
                      0,
                      pc + 48'h904
                      ));
    drain();
    expect_true(btb_log.size() == 0 && bim_log.size() == 0 && enqueue_log.size() == 0,
                "unstorable and not-taken records write nothing");
  endtask

  // Far indirect targets: stored with delta 10 and zero target bits, compared as stored
  task automatic test_far();
    bit [ 47:0] pc = 48'h0000_0900_0040;
    bit [ 76:0] entry = make_entry(2, pc, 31'b0, make_slot(4'd2, HC_TYPE_COND, 0, 2'b00, 20'h00100));
    bit [475:0] snap = make_snap(1, 2'd1, 4'b0011, entry, 4'b0101, 2'b00, 2'b01, pc);
    bit [ 47:0] far_up = 48'h0000_7f00_1234;
    bit [ 47:0] far_down = 48'h0000_0100_0f00;
    bit [ 76:0] slot1_all = 77'h7FFF_FFFF << 31;
    bit [ 76:0] slot1_fields = 77'h3FF_FFFF << 31;
    bit [ 47:0] alloc_pc = 48'h0000_0b00_0060;

    finish_sweep();

    // Insert beside a valid slot 0
    clear_logs();
    train_q.push_back(with_record(
                      make_train(2, snap), HC_FLUSH_MISPREDICT, 4'd9, HC_TYPE_IND, 0, 1, far_up));
    drain();
    expect_true(btb_log.size() == 1, $sformatf("far insert: %0d BTB writes", btb_log.size()));
    if (btb_log.size() > 0) begin
      expect_true(btb_log[0].en == 4'b0010 && btb_log[0].mask == slot1_all,
                  "far insert goes to slot 1 of the window way");
      expect_true(btb_log[0].data[61] && btb_log[0].data[60:57] == 4'd9 &&
                      btb_log[0].data[56:54] == HC_TYPE_IND && !btb_log[0].data[53],
                  "far insert offset, type and flag");
      expect_true(btb_log[0].data[52:51] == 2'b10 && btb_log[0].data[50:31] == 20'h0,
                  "far insert stores delta 10 and zero target bits");
    end

    // Another far target of the same branch finds the slot as stored
    clear_logs();
    train_q.push_back(with_record(
                      make_train(2, snap), HC_FLUSH_MISPREDICT, 4'd9, HC_TYPE_IND, 0, 1, far_down));
    drain();
    expect_true(btb_log.size() == 0, "a far slot is written again for another far target");

    // A near target rewrites the far slot
    clear_logs();
    train_q.push_back(with_record(
                      make_train(2, snap), HC_FLUSH_MISPREDICT, 4'd9, HC_TYPE_IND, 0, 1,
                      48'h0000_0920_0400));
    drain();
    expect_true(btb_log.size() == 1, $sformatf("far to near: %0d BTB writes", btb_log.size()));
    if (btb_log.size() > 0) begin
      expect_true(btb_log[0].en == 4'b0010 && btb_log[0].mask == slot1_fields,
                  "far to near writes type, flag, delta and target");
      expect_true(btb_log[0].data[52:51] == 2'b01 && btb_log[0].data[50:31] == 20'h00200,
                  "far to near stores the region delta and target bits");
    end

    // A far target of another indirect type makes it far again
    clear_logs();
    train_q.push_back(with_record(
                      make_train(2, snap), HC_FLUSH_MISPREDICT, 4'd9, HC_TYPE_INDCALL, 1, 1,
                      far_up));
    drain();
    expect_true(btb_log.size() == 1, $sformatf("near to far: %0d BTB writes", btb_log.size()));
    if (btb_log.size() > 0) begin
      expect_true(btb_log[0].mask == slot1_fields && btb_log[0].data[56:54] == HC_TYPE_INDCALL &&
                      btb_log[0].data[53] && btb_log[0].data[52:51] == 2'b10 &&
                      btb_log[0].data[50:31] == 20'h0,
                  "near to far rewrites the slot as far");
    end

    // A far jump target is still not storable and clears the slot
    clear_logs();
    train_q.push_back(with_record(
                      make_train(2, snap), HC_FLUSH_MISPREDICT, 4'd9, HC_TYPE_JUMP, 1, 1, far_up));
    drain();
    expect_true(btb_log.size() == 1 && btb_log[0].mask == (77'b1 << 61) && !btb_log[0].data[61],
                "a far jump target clears the slot");

    // Allocation of a new entry for a far indirect call
    clear_logs();
    train_q.push_back(with_record(
                      make_train(
                          1, make_snap(0, 0, 4'b0000, 77'b0, 0, 0, 0, alloc_pc)
                      ),
                      HC_FLUSH_MISPREDICT,
                      4'd3,
                      HC_TYPE_INDCALL,
                      0,
                      1,
                      far_down
                      ));
    drain();
    expect_true(btb_log.size() == 1, $sformatf("far allocation: %0d BTB writes", btb_log.size()));
    if (btb_log.size() > 0) begin
      expect_true(btb_log[0].en == 4'b0001 && btb_log[0].mask == '1, "far allocation in way 0");
      expect_true(btb_log[0].data[76] && btb_log[0].data[75:74] == 2'd1 &&
                      btb_log[0].data[73:62] == tag_of(alloc_pc) && btb_log[0].data[30] &&
                      btb_log[0].data[29:26] == 4'd3 && btb_log[0].data[25:23] == HC_TYPE_INDCALL &&
                      btb_log[0].data[21:20] == 2'b10 && btb_log[0].data[19:0] == 20'h0 &&
                      !btb_log[0].data[61],
                  "far allocation writes a far slot 0 and an invalid slot 1");
    end
  endtask

  // Equal slot offsets: an insert replaces slot 1
  task automatic test_equal();
    bit [47:0] pc = 48'h0000_0500_0200;
    bit [76:0] entry = make_entry(
        3,
        pc,
        make_slot(
            4'd6, HC_TYPE_JUMP, 0, 2'b00, 20'h00240
        ),
        make_slot(
            4'd6, HC_TYPE_COND, 0, 2'b00, 20'h00180)
    );
    bit [475:0] snap = make_snap(1, 2'd1, 4'b0010, entry, 4'b0101, 2'b00, 2'b01, pc);

    finish_sweep();
    clear_logs();
    train_q.push_back(
        with_record(
        make_train(3, snap), HC_FLUSH_MISPREDICT, 4'd3, HC_TYPE_JUMP, 0, 1, {pc[47:21], 21'h0500}));
    drain();
    expect_true(btb_log.size() == 1, "insert beside equal offsets writes once");
    if (btb_log.size() > 0) begin
      expect_true(btb_log[0].en == 4'b0010 && btb_log[0].mask == (77'h7FFFFFFF << 31),
                  "insert replaces slot 1 when both slots hold one offset");
      expect_true(btb_log[0].data[61] && btb_log[0].data[60:57] == 4'd3,
                  "inserted slot holds the record offset");
    end
  endtask

  // Window-loop inserts beside two valid slots
  int loop_case = 0;

  function automatic bit [47:0] loop_window();
    return 48'h0000_0700_0000 + 48'(32 * loop_case);
  endfunction

  function automatic bit [15:0] window_field();
    bit [47:0] pc = loop_window();
    return pc[20:5];
  endfunction

  // Conditional or other slot whose target is in this window at the given offset
  function automatic bit [30:0] back_slot(bit [3:0] offset, bit [3:0] target,
                                          bit [2:0] kind = HC_TYPE_COND);
    return make_slot(offset, kind, 0, 2'b00, {window_field(), target});
  endfunction

  // Slot whose target is in another window of the same region
  function automatic bit [30:0] away_slot(bit [3:0] offset, bit [2:0] kind);
    return make_slot(offset, kind, 0, 2'b00, {window_field() + 16'h40, offset});
  endfunction

  task automatic insert_case(string name, bit [30:0] slot1, bit [30:0] slot0, bit [3:0] offset,
                             bit [2:0] kind, int replaced);
    bit [ 47:0] pc = loop_window();
    bit [ 76:0] entry = make_entry(1, pc, slot1, slot0);
    bit [475:0] snap = make_snap(1, 2'd2, 4'b0100, entry, 4'b0101, 2'b00, 2'b11, pc);
    bit [ 76:0] mask = 77'h7FFF_FFFF << (31 * replaced);

    clear_logs();
    train_q.push_back(with_record(
                      make_train(1, snap), HC_FLUSH_MISPREDICT, offset, kind, 0, 1, pc + 48'h400));
    drain();
    expect_true(btb_log.size() == 1, $sformatf(
                "%s: %0d BTB writes, expected 1", name, btb_log.size()));
    if (btb_log.size() > 0) begin
      expect_true(btb_log[0].en == 4'b0100 && btb_log[0].mask == mask, $sformatf(
                  "%s: mask %h, expected slot %0d replaced", name, btb_log[0].mask, replaced));
      expect_true(btb_log[0].data[31*replaced+26+:4] == offset, $sformatf(
                  "%s: inserted slot offset", name));
    end
    loop_case++;
  endtask

  task automatic test_window_loop();
    bit [ 47:0] pc;
    bit [ 76:0] entry;
    bit [475:0] snap;

    finish_sweep();

    // Loop in slot 1 from 12 back to 6, forward branch in slot 0
    insert_case("jump before the body", back_slot(12, 6), away_slot(3, HC_TYPE_COND), 1,
                HC_TYPE_JUMP, 0);
    insert_case("jump just before the body", back_slot(12, 6), away_slot(3, HC_TYPE_COND), 5,
                HC_TYPE_JUMP, 0);
    insert_case("conditional inside the body", back_slot(12, 6), away_slot(3, HC_TYPE_COND), 8,
                HC_TYPE_COND, 0);
    insert_case("jump at the loop target", back_slot(12, 6), away_slot(3, HC_TYPE_COND), 6,
                HC_TYPE_JUMP, 1);
    insert_case("call inside the body", back_slot(12, 6), away_slot(3, HC_TYPE_COND), 9,
                HC_TYPE_CALL, 1);
    insert_case("return at the end of the body", back_slot(12, 6), away_slot(3, HC_TYPE_COND), 11,
                HC_TYPE_RET, 1);
    insert_case("indirect jump after the loop", back_slot(12, 6), away_slot(3, HC_TYPE_COND), 14,
                HC_TYPE_IND, 0);

    // Other slot inside and outside the body
    insert_case("jump slot inside the body", back_slot(12, 6), away_slot(9, HC_TYPE_JUMP), 2,
                HC_TYPE_COND, 1);
    insert_case("jump slot at the loop target", back_slot(12, 6), away_slot(6, HC_TYPE_JUMP), 14,
                HC_TYPE_COND, 1);
    insert_case("call slot before the body", back_slot(12, 6), away_slot(4, HC_TYPE_CALL), 2,
                HC_TYPE_COND, 0);
    insert_case("conditional slot inside the body", back_slot(12, 6), away_slot(9, HC_TYPE_COND),
                14, HC_TYPE_JUMP, 0);

    // Loop in slot 0
    insert_case("loop in slot 0", away_slot(3, HC_TYPE_COND), back_slot(12, 6), 1, HC_TYPE_JUMP, 1);
    insert_case("loop in slot 0, jump inside", away_slot(3, HC_TYPE_COND), back_slot(12, 6), 7,
                HC_TYPE_JUMP, 0);
    insert_case("loop in slot 0, jump slot inside", away_slot(8, HC_TYPE_JUMP), back_slot(12, 6), 1,
                HC_TYPE_COND, 0);

    // Both slots window loops
    insert_case("two loops, larger in slot 1", back_slot(12, 8), back_slot(5, 2), 14, HC_TYPE_JUMP,
                1);
    insert_case("two loops, larger in slot 0", back_slot(5, 2), back_slot(12, 8), 14, HC_TYPE_JUMP,
                0);
    insert_case("two nested loops", back_slot(5, 4), back_slot(12, 2), 14, HC_TYPE_JUMP, 0);
    insert_case("jump ends the smaller loop", back_slot(5, 2), back_slot(12, 8), 3, HC_TYPE_JUMP,
                1);

    // Neither slot a window loop
    insert_case("target one past the branch", back_slot(12, 13), away_slot(3, HC_TYPE_COND), 1,
                HC_TYPE_JUMP, 1);
    insert_case("target in the next window", make_slot(
                12, HC_TYPE_COND, 0, 2'b00, {window_field() + 16'd1, 4'd6}), away_slot(
                3, HC_TYPE_COND), 1, HC_TYPE_JUMP, 1);
    insert_case("target in the next region", make_slot(
                12, HC_TYPE_COND, 0, 2'b01, {window_field(), 4'd6}), away_slot(3, HC_TYPE_COND), 1,
                HC_TYPE_JUMP, 1);
    insert_case("backward jump", back_slot(12, 6, HC_TYPE_JUMP), away_slot(3, HC_TYPE_COND), 1,
                HC_TYPE_COND, 1);
    insert_case("branch to itself", back_slot(12, 12), away_slot(3, HC_TYPE_COND), 1, HC_TYPE_JUMP,
                0);

    // Equal offsets
    insert_case("equal offsets, loop in slot 1", back_slot(8, 4), away_slot(8, HC_TYPE_COND), 1,
                HC_TYPE_JUMP, 0);
    insert_case("equal offsets, loop in slot 0", away_slot(8, HC_TYPE_COND), back_slot(8, 4), 1,
                HC_TYPE_JUMP, 1);
    insert_case("equal offsets, two loops", back_slot(8, 4), back_slot(8, 2), 1, HC_TYPE_JUMP, 1);
    insert_case("equal offsets, jump inside", back_slot(8, 4), away_slot(8, HC_TYPE_COND), 5,
                HC_TYPE_JUMP, 1);

    // A loop inserted by one retire is kept by the next one from the same stale snapshot
    pc = loop_window();
    entry = make_entry(1, pc, 31'b0, away_slot(3, HC_TYPE_COND));
    snap = make_snap(1, 2'd2, 4'b0100, entry, 4'b0101, 2'b00, 2'b01, pc);
    clear_logs();
    train_q.push_back(
        with_record(make_train(1, snap), HC_FLUSH_MISPREDICT, 4'd12, HC_TYPE_COND, 0, 1, pc + 48'd12
        ));
    train_q.push_back(
        with_record(
        make_train(1, snap), HC_FLUSH_MISPREDICT, 4'd14, HC_TYPE_JUMP, 0, 1, pc + 48'h400));
    drain();
    expect_true(btb_log.size() == 2, $sformatf(
                "record view: %0d BTB writes, expected 2", btb_log.size()));
    if (btb_log.size() == 2) begin
      expect_true(btb_log[0].mask == (77'h7FFF_FFFF << 31), "record view: loop goes to slot 1");
      expect_true(btb_log[1].mask == 77'h7FFF_FFFF && btb_log[1].data[29:26] == 4'd14,
                  "record view: the next insert replaces slot 0");
    end
  endtask

  // Buffer full behind a held row: later packets drop and leave no record
  function automatic train_t stale_rewrite(bit [47:0] window, bit [1:0] way);
    bit [76:0] e = make_entry(0, window, 31'b0, make_slot(4'd8, HC_TYPE_JUMP, 0, 2'b00, 20'h00010));
    return with_record(
        make_train(
            0, make_snap(1, way, 4'b1111, e, 4'b0101, 2'b00, 2'b01, window)
        ),
        HC_FLUSH_MISPREDICT,
        4'd8,
        HC_TYPE_JUMP,
        0,
        1,
        window + 48'h100
    );
  endfunction

  task automatic test_full();
    bit [47:0] base = 48'h0000_0000_4400;
    bit [47:0] other = 48'h0000_0000_5000;
    bit [47:0] lone = 48'h0000_0000_7000;
    train_t allocation = with_record(
        make_train(
            0, make_snap(0, 0, 4'b1111, 77'b0, 0, 0, 0, lone)
        ),
        HC_FLUSH_MISPREDICT,
        4'd2,
        HC_TYPE_JUMP,
        0,
        1,
        lone + 48'h100
    );

    finish_sweep();
    clear_logs();
    btb_hold = 1;
    btb_hold_row = set_of(base, 0);
    for (int k = 0; k < 4; k++) train_q.push_back(stale_rewrite(base + 48'(k) * 48'h8000, 2'(k)));
    for (int k = 0; k < 3; k++) train_q.push_back(stale_rewrite(other + 48'(k) * 48'h20, 2'd0));
    train_q.push_back(allocation);
    run_cycles(40);
    btb_hold = 0;
    expect_true(enqueue_log.size() + drop_log.size() == 8, $sformatf(
                "%0d packets enqueued and %0d dropped, expected 8 in all",
                enqueue_log.size(),
                drop_log.size()
                ));
    expect_true(drop_log.size() > 0, "a full buffer dropped nothing");

    // The held set only gives way in the empty grant cycles, oldest way first
    begin
      int held_writes = 0;
      foreach (btb_log[k]) begin
        if (btb_log[k].row != btb_hold_row) continue;
        expect_true(in_log(stall_log, btb_log[k].cycle),
                    "write to the held set outside an empty grant cycle");
        expect_true(btb_log[k].en == (4'b0001 << held_writes), $sformatf(
                    "held set write %0d in order", held_writes));
        held_writes++;
      end
      expect_true(held_writes == 4, $sformatf("%0d writes to the held set, expected 4", held_writes
                  ));
    end

    // The same packets again with the row free: none is dropped
    clear_logs();
    train_q.push_back(allocation);
    for (int k = 0; k < 3; k++) train_q.push_back(stale_rewrite(other + 48'(k) * 48'h20, 2'd0));
    drain();
    expect_true(drop_log.size() == 0, "drop with the rows free");
  endtask

  // A write waits while s0 reads its row and the other table goes on
  task automatic test_conflict();
    bit [47:0] pc = 48'h0000_0055_0220;
    bit [76:0] entry = make_entry(0, pc, 31'b0, make_slot(4'd2, HC_TYPE_COND, 0, 2'b00, 20'h00400));
    bit [475:0] snap = make_snap(1, 2'd1, 4'b0010, entry, 4'b0101, 2'b00, 2'b01, pc);
    bit [9:0] row = set_of(pc, 0);
    bit [12:0] index = bim_index_of(pc, 0);
    train_t t;

    finish_sweep();

    // BTB row held, bimodal free
    clear_logs();
    btb_hold = 1;
    btb_hold_row = row;
    train_q.push_back(
        with_record(make_train(0, snap), HC_FLUSH_MISPREDICT, 4'd9, HC_TYPE_COND, 0, 1, pc + 48'h40
        ));
    run_cycles(3);
    expect_true(enqueue_log.size() == 1, "packet enqueued");
    expect_true(bim_log.size() == 1 && btb_log.size() == 0,
                "bimodal goes while the BTB row is read");
    if (enqueue_log.size() == 1 && bim_log.size() == 1)
      expect_true(bim_log[0].cycle == enqueue_log[0] + 1,
                  "bimodal write in the cycle after enqueue");
    btb_hold = 0;
    run_cycles(2);
    expect_true(btb_log.size() == 1, "BTB write after the read moves on");

    // Bimodal row held, BTB read of another row
    clear_logs();
    bim_hold = 1;
    bim_hold_row = index[12:4];
    btb_hold = 1;
    btb_hold_row = row + 10'd1;
    t = with_record(make_train(0, snap), HC_FLUSH_MISPREDICT, 4'd13, HC_TYPE_COND, 0, 1,
                    pc + 48'h60);
    t.resolved = 2'b01;
    t.taken = 2'b00;
    train_q.push_back(t);
    run_cycles(6);
    expect_true(btb_log.size() == 1 && bim_log.size() == 0,
                "BTB goes while the bimodal row is read");
    if (enqueue_log.size() > 0 && btb_log.size() > 0)
      expect_true(btb_log[0].cycle == enqueue_log[0] + 1, "BTB write in the cycle after enqueue");
    bim_hold = 0;
    btb_hold = 0;
    run_cycles(2);
    expect_true(bim_log.size() == 1, "bimodal write after the read moves on");
  endtask

  // Sweep after reset, reset in mid-traffic, and the first retire after it
  task automatic test_sweep();
    bit [ 47:0] pc = 48'h0000_0077_0040;
    bit [475:0] miss = make_snap(0, 0, 4'b1111, 77'b0, 0, 0, 0, pc);

    // First sweep, seen at the ports
    run_cycles(1100);
    expect_true(sweep_btb_rows == 1024, $sformatf("%0d BTB sweep rows", sweep_btb_rows));
    expect_true(sweep_bim_rows == 512, $sformatf("%0d bimodal sweep rows", sweep_bim_rows));
    expect_true(sweep_tage_rows == 1024, $sformatf("%0d tagged sweep rows", sweep_tage_rows));
    expect_true(sweep_seen, "initialization sweep never ended");

    // Packets held behind a read, then a reset
    btb_hold = 1;
    btb_hold_row = set_of(pc, 0);
    train_q.push_back(
        with_record(make_train(0, miss), HC_FLUSH_MISPREDICT, 4'd3, HC_TYPE_JUMP, 0, 1, pc + 48'h100
        ));
    train_q.push_back(
        with_record(make_train(0, miss), HC_FLUSH_MISPREDICT, 4'd7, HC_TYPE_JUMP, 0, 1, pc + 48'h200
        ));
    run_cycles(5);
    expect_true(enqueue_log.size() > 0, "packets enqueued before reset");
    clear_logs();
    btb_hold = 0;
    apply_reset(3);
    expect_true(sweep_busy === 1'b1, "sweep restarts after reset");
    finish_sweep();
    expect_true(btb_log.size() == 0 && bim_log.size() == 0 && tage_log.size() == 0,
                "old packets wrote after reset");

    // The first retire after the sweep sees no record and the seed LFSR
    train_q.push_back(
        with_record(make_train(0, miss), HC_FLUSH_MISPREDICT, 4'd7, HC_TYPE_JUMP, 0, 1, pc + 48'h200
        ));
    drain();
    expect_true(btb_log.size() == 1 && btb_log[0].mask == '1 && btb_log[0].en == 4'b0010,
                "allocation after reset uses the seed");
  endtask

  // ----------------------------------------------------------------------
  // Directed cases, tagged tables
  // ----------------------------------------------------------------------

  // Snapshot of a block with one conditional slot at offset 4 (physical slot 0)
  // and a tagged lookup whose entries are given per table
  bit [47:0] tage_pc = 48'h0000_0123_4500;

  function automatic bit [475:0] tage_snap(bit [1:0] tid, bit [21:0] entries[7], bit [2:0] provider,
                                           bit [2:0] alternate, bit pdir, bit adir, bit newp,
                                           bit fdir, bit [10:0] index_base);
    bit [76:0] entry = make_entry(
        tid, tage_pc, 31'b0, make_slot(4'd4, HC_TYPE_COND, 0, 2'b00, 20'h00300)
    );
    bit [475:0] snap = make_snap(1, 2'd0, 4'b0001, entry, 4'b0101, 2'b00, 2'b01, tage_pc);
    snap[HC_SN_TAGE_EN_BIT] = 1'b1;
    snap[HC_SN_PROV_LSB+:3] = provider;
    snap[HC_SN_ALT_LSB+:3] = alternate;
    snap[HC_SN_PDIR_LSB] = pdir;
    snap[HC_SN_ADIR_LSB] = adir;
    snap[HC_SN_NEWP_LSB] = newp;
    snap[HC_SN_FDIR_LSB] = fdir;
    for (int t = 0; t < 7; t++) begin
      bit [11:0] tag = 12'h100 + 12'(t);
      snap[HC_SN_TIDX_LSB+11*t+:11] = index_base + 11'(16 * t);
      snap[HC_SN_TTAG_LSB+12*t+:12] = tag;
      snap[HC_SN_TENT_LSB+22*t+:22] = entries[t];
      if (entries[t][21:20] == tid && entries[t][19:8] == tag) snap[HC_SN_THIT_LSB+t] = 1'b1;
    end
    return snap;
  endfunction

  function automatic bit [21:0] tage_entry(bit [1:0] tid, int t, bit [2:0] ctr0, bit [1:0] u);
    return {tid, 12'h100 + 12'(t), u, 3'd3, ctr0};
  endfunction

  task automatic test_tage();
    bit [21:0] entries[7];
    bit [475:0] snap;
    train_t t;
    int writes;

    finish_sweep();

    // Provider T3 new (counter 4, u 0), alternate T1 disagrees, outcome with the
    // alternate: T3 counter and u step down, the use-alternate counter steps up.
    // Repeats from the same stale snapshot build on the records.
    clear_logs();
    for (int k = 0; k < 7; k++) entries[k] = HC_TE_INIT;
    entries[0] = tage_entry(1, 0, 3'd2, 2'd1);
    entries[2] = tage_entry(1, 2, 3'd4, 2'd0);
    snap = tage_snap(1, entries, 3'd3, 3'd1, 1'b1, 1'b0, 1'b1, 1'b0, 11'd40);
    repeat (3) begin
      t = make_train(1, snap);
      t.resolved = 2'b01;
      t.taken = 2'b00;
      train_q.push_back(t);
    end
    drain();
    expect_true(usealt_ctr[7:4] == 4'd11, $sformatf(
                "use-alternate counter %0d after three retires, expected 11", usealt_ctr[7:4]));
    writes = 0;
    foreach (tage_log[k]) begin
      if (tage_log[k].table_number == 3) begin
        bit [21:0] written = 22'(tage_log[k].data >> (22 * 0));
        expect_true(tage_log[k].row == 10'(11'd40 + 11'd32 >> 1), "T3 row");
        expect_true(written[2:0] == 3'(3 - writes), $sformatf(
                    "T3 counter %0d after write %0d", written[2:0], writes));
        writes++;
      end
    end
    expect_true(writes == 3, $sformatf("%0d T3 writes, expected 3", writes));

    // Final direction wrong with provider T2: an allocation above it. T4 is the
    // only table above T2 whose u is 0, so it is chosen whatever the LFSR says.
    clear_logs();
    for (int k = 0; k < 7; k++) entries[k] = tage_entry(0, k, 3'd3, 2'd2);
    entries[0] = tage_entry(2, 0, 3'd3, 2'd2);
    entries[1] = tage_entry(2, 1, 3'd5, 2'd1);
    entries[3] = {2'd3, 12'h777, 2'd0, 3'd3, 3'd3};
    snap = tage_snap(2, entries, 3'd2, 3'd1, 1'b1, 1'b0, 1'b0, 1'b1, 11'd201);
    t = make_train(2, snap);
    t.resolved = 2'b01;
    t.taken = 2'b00;
    train_q.push_back(t);
    drain();
    writes = 0;
    foreach (tage_log[k]) begin
      if (tage_log[k].table_number == 4) begin
        expect_true(tage_log[k].mask == (44'h3FFFFF << 22), "T4 allocation writes the whole entry");
        expect_true(tage_log[k].data[43:22] == {2'd2, 12'h103, 2'd0, 3'd3, 3'd3},
                    "T4 allocation entry");
        writes++;
      end
    end
    expect_true(writes == 1, $sformatf("%0d T4 allocations, expected 1", writes));

    // No candidate above the provider: every u above it steps down
    clear_logs();
    for (int k = 0; k < 7; k++) entries[k] = tage_entry(0, k, 3'd3, 2'd3);
    entries[4] = tage_entry(3, 4, 3'd3, 2'd3);
    snap = tage_snap(3, entries, 3'd5, 3'd0, 1'b0, 1'b0, 1'b0, 1'b0, 11'd500);
    t = make_train(3, snap);
    t.resolved = 2'b01;
    t.taken = 2'b01;
    train_q.push_back(t);
    drain();
    writes = 0;
    foreach (tage_log[k]) if (tage_log[k].table_number > 5) writes++;
    expect_true(writes == 2, $sformatf("%0d u decrements above T5, expected 2", writes));
    expect_true(event_count(EvTageAlloc) >= 1 && event_count(EvUseAltChange) >= 3,
                "tagged cases missed an allocation or a use-alternate change");
  endtask

  // A tagged write held by s1 reads of its row: four blocked cycles, an empty
  // grant cycle, and the write goes within six cycles
  task automatic test_wait();
    bit [21:0] entries[7];
    bit [475:0] snap;
    bit [9:0] row;
    train_t t;
    longint first_blocked;

    finish_sweep();
    clear_logs();
    for (int k = 0; k < 7; k++) entries[k] = HC_TE_INIT;
    entries[4] = tage_entry(0, 4, 3'd5, 2'd1);
    snap = tage_snap(0, entries, 3'd5, 3'd0, 1'b1, 1'b0, 1'b0, 1'b1, 11'd600);
    row = 10'((11'd600 + 11'd64) >> 1);
    tage_hold = 1;
    tage_hold_rows = {7{row}};
    t = make_train(0, snap);
    t.resolved = 2'b01;
    t.taken = 2'b01;
    train_q.push_back(t);
    run_cycles(20);
    tage_hold = 0;
    expect_true(tage_log.size() == 1 && tage_log[0].table_number == 5, "T5 write went once");
    expect_true(
        blocked_log.size() >= 4 && stall_log.size() >= 1, $sformatf(
        "%0d blocked cycles and %0d empty grant cycles", blocked_log.size(), stall_log.size()));
    if (blocked_log.size() >= 4 && stall_log.size() >= 1 && tage_log.size() == 1) begin
      first_blocked = blocked_log[0];
      expect_true(stall_log[0] == first_blocked + 4, "empty grant cycle after four blocked cycles");
      expect_true(tage_log[0].cycle <= first_blocked + 6, "tagged write waited over six cycles");
    end

    // Long runs on the BTB set and the bimodal row of one packet
    clear_logs();
    btb_hold = 1;
    btb_hold_row = set_of(tage_pc, 0);
    bim_hold = 1;
    bim_hold_row = 9'(bim_index_of(tage_pc, 0) >> 4);
    tage_hold = 1;
    t = with_record(make_train(0, snap), HC_FLUSH_MISPREDICT, 4'd9, HC_TYPE_COND, 0, 1,
                    tage_pc + 48'h40);
    t.resolved = 2'b01;
    t.taken = 2'b00;
    train_q.push_back(t);
    run_cycles(30);
    btb_hold  = 0;
    bim_hold  = 0;
    tage_hold = 0;
    expect_true(btb_log.size() == 1 && bim_log.size() == 1, "held packet wrote BTB and bimodal");
    expect_true(upd_ref_max_wait(0) <= 6, "a write waited over six cycles");
    drain();
  endtask

  // Aging sweeps: a trigger, allocations just ahead of the pointer, a read held
  // on the pointer row, a trigger while running, and the second column
  task automatic test_aging();
    bit [21:0] entries[7];
    bit [475:0] snap;
    train_t t;

    finish_sweep();
    clear_logs();
    ctrl_age_en = 1;
    age_period  = 5'd1;

    // T2 provides against T1 and is wrong, so every retire allocates in T3 or T4
    for (int k = 0; k < 7; k++) entries[k] = HC_TE_INIT;
    entries[0] = tage_entry(1, 0, 3'd2, 2'd1);
    entries[1] = tage_entry(1, 1, 3'd5, 2'd1);
    snap = tage_snap(1, entries, 3'd2, 3'd1, 1'b1, 1'b0, 1'b0, 1'b1, 11'd1500);

    // Two conditional branches reach 2^1
    for (int k = 0; k < 2; k++) begin
      t = make_train(1, snap);
      t.resolved = 2'b01;
      t.taken = 2'b01;
      train_q.push_back(t);
    end
    run_cycles(4);
    expect_true(age_busy, "aging sweep did not start");

    // T3 rows one ahead of the T3 pointer when the packet is computed
    tage_hold = 1;
    tage_hold_rows = {7{10'(age_rows[0] + 12)}};
    for (int k = 0; k < 24; k++) begin
      bit [10:0] base = 11'(2 * (age_rows[2] + 2)) - 11'd32;
      t = make_train(1, tage_snap(1, entries, 3'd2, 3'd1, 1'b1, 1'b0, 1'b0, 1'b1, base));
      t.resolved = 2'b01;
      t.taken = 2'b00;
      train_q.push_back(t);
      run_cycles(2);
    end
    tage_hold = 0;
    while (age_busy) run_cycles(1);
    run_cycles(1);
    expect_true(aging_sweeps == 1, $sformatf("%0d aging sweeps ended, expected 1", aging_sweeps));

    // Second sweep clears the low column
    for (int k = 0; k < 2; k++) begin
      t = make_train(1, snap);
      t.resolved = 2'b01;
      t.taken = 2'b00;
      train_q.push_back(t);
    end
    run_cycles(8);
    while (age_busy) run_cycles(1);
    run_cycles(1);
    expect_true(aging_sweeps == 2, $sformatf("%0d aging sweeps ended, expected 2", aging_sweeps));
    expect_true(event_count(EvTriggerRunning) > 0, "no trigger met a running sweep");
    expect_true(event_count(EvAgingReadWait) > 0, "no aging write waited for a read");
    expect_true(event_count(EvAgingPortWait) > 0, "no aging write waited for the buffer");
    expect_true(event_count(EvBufferPortWait) > 0, "no buffered write waited for the sweep");
    expect_true(event_count(EvAgingMeet) > 0, "no allocation met the aging pointer");
    expect_true(event_count(EvRecordAged) > 0, "no record was aged");
    ctrl_age_en = 0;
    drain();
  endtask

  // The count is compared only when a block adds to it: lowering AGE_PERIOD
  // under the count starts nothing until the next conditional branch retires
  task automatic test_age_period();
    bit [21:0] entries[7];
    bit [475:0] snap;
    train_t t;

    finish_sweep();
    ctrl_age_en = 1;
    age_period  = 5'd18;
    for (int k = 0; k < 7; k++) entries[k] = HC_TE_INIT;
    snap = tage_snap(2, entries, 3'd0, 3'd0, 1'b0, 1'b0, 1'b0, 1'b0, 11'd77);
    for (int k = 0; k < 5; k++) begin
      t = make_train(2, snap);
      t.resolved = 2'b01;
      t.taken = 2'b00;
      train_q.push_back(t);
    end
    drain();
    run_cycles(10);
    age_period = 5'd1;
    run_cycles(20);
    expect_true(aging_sweeps == 0 && !age_busy, "AGE_PERIOD write alone started an aging sweep");

    // The next retired branch compares 6 against 2 and starts a sweep in the next cycle
    train_q.push_back(t);
    run_cycles(1);
    expect_true(age_busy, "aging sweep not running in the cycle after the compare");
    while (age_busy) run_cycles(1);

    // A compare while a sweep runs restarts the count: 4 + 4 while running, then
    // 3 more, then one after the sweep reaches 4 again
    age_period = 5'd2;
    for (int k = 0; k < 4; k++) train_q.push_back(t);
    run_cycles(6);
    expect_true(age_busy, "aging sweep did not start at a count of 4");
    for (int k = 0; k < 7; k++) train_q.push_back(t);
    run_cycles(10);
    while (age_busy) run_cycles(1);
    run_cycles(3);
    train_q.push_back(t);
    run_cycles(2);
    expect_true(age_busy, "aging sweep did not start when the count reached 4 after a restart");
    while (age_busy) run_cycles(1);

    // AGE_PERIOD lowered in the cycle of a compare
    age_period = 5'd18;
    for (int k = 0; k < 5; k++) train_q.push_back(t);
    drain();
    train_q.push_back(t);
    age_period = 5'd2;
    run_cycles(1);
    expect_true(age_busy, "aging sweep not running in the cycle after the compare");
    while (age_busy) run_cycles(1);

    // With AGE_EN clear nothing is counted
    ctrl_age_en = 0;
    for (int k = 0; k < 8; k++) train_q.push_back(t);
    drain();
    run_cycles(4);
    expect_true(!age_busy, "aging sweep with AGE_EN clear");
    ctrl_age_en = 1;

    // A retire without a conditional branch adds nothing and compares nothing
    age_period  = 5'd18;
    for (int k = 0; k < 5; k++) train_q.push_back(t);
    drain();
    age_period = 5'd2;
    run_cycles(3);
    begin
      train_t empty = t;
      empty.resolved = 2'b00;
      train_q.push_back(empty);
    end
    run_cycles(6);
    expect_true(!age_busy, "a retire without conditional branches started an aging sweep");
    train_q.push_back(t);
    run_cycles(2);
    expect_true(age_busy, "aging sweep did not start at the next conditional branch");
    while (age_busy) run_cycles(1);
    age_period = HC_AGE_PERIOD_RESET;
  endtask

  // AGE_EN is sampled in the cycle of the retire
  task automatic test_age_enable();
    bit [21:0] entries[7];
    train_t t;

    finish_sweep();
    ctrl_age_en = 1;
    age_period  = 5'd2;
    for (int k = 0; k < 7; k++) entries[k] = HC_TE_INIT;
    t = make_train(2, tage_snap(2, entries, 3'd0, 3'd0, 1'b0, 1'b0, 1'b0, 1'b0, 11'd77));
    t.resolved = 2'b01;

    // 2 counted, 1 not, then 1 counted reaches 3 and one more reaches 4
    for (int k = 0; k < 2; k++) train_q.push_back(t);
    drain();
    train_q.push_back(t);
    ctrl_age_en = 0;
    run_cycles(1);
    ctrl_age_en = 1;
    run_cycles(3);
    expect_true(!age_busy, "a retire with AGE_EN clear was counted");
    train_q.push_back(t);
    run_cycles(3);
    expect_true(!age_busy, "aging sweep at a count of 3");
    train_q.push_back(t);
    run_cycles(2);
    expect_true(age_busy, "aging sweep did not start at a count of 4");
    while (age_busy) run_cycles(1);

    ctrl_age_en = 0;
    train_q.push_back(t);
    run_cycles(1);
    ctrl_age_en = 1;
    for (int k = 0; k < 4; k++) train_q.push_back(t);
    run_cycles(6);
    expect_true(age_busy, "a retire in the cycle AGE_EN rose was not counted");
    while (age_busy) run_cycles(1);
  endtask

  // ----------------------------------------------------------------------
  // Random traffic from the model's stimulus
  // ----------------------------------------------------------------------

  task automatic test_random(int unsigned seed, int cycles);
    int phase_cycles = 0;
    int phase = int'(seed);
    upd_gen_seed(int'(seed));
    use_generator = 1;
    finish_sweep();
    for (int n = 0; n < cycles; n++) begin
      if (phase_cycles == 0) begin
        int pick = phase++ % 8;
        phase_cycles = 200 + int'(rnd() % 500);
        case (pick)
          0: upd_gen_knobs(60, 12, 30, 0, 0, 1, 20);
          1: upd_gen_knobs(90, 4, 90, 1, 0, 1, 30);
          2: upd_gen_knobs(100, 2, 100, 2, 0, 1, 20);
          3: upd_gen_knobs(70, 8, 100, 2, 0, 1, 20);
          4: upd_gen_knobs(60, 6, 40, 0, 1, 1, 60);
          5: upd_gen_knobs(50, 30, 20, 3, 0, 0, 10);
          6: upd_gen_knobs(100, 3, 95, 1, 0, 1, 40);
          default: upd_gen_knobs(40, 8, 40, 1, int'(rnd() % 2), 1, 30);
        endcase
        ctrl_age_en = (rnd() % 4) != 0;
        age_period  = 5'(3 + rnd() % 5);
      end
      phase_cycles--;
      if (n == cycles / 2 && seed % 2 == 0) begin
        apply_reset(2 + int'(rnd() % 3));
        finish_sweep();
      end
      run_cycles(1);
    end
    upd_gen_knobs(0, 4, 0, 3, 0, 1, 0);
    drain();
    use_generator = 0;
  endtask

  // ----------------------------------------------------------------------
  // Main
  // ----------------------------------------------------------------------

  int required[] = '{
      EvEnqueue,
      EvDrop,
      EvBtbWrite,
      EvBimWrite,
      EvTageWrite,
      EvTageAlloc,
      EvUseAltChange,
      EvRecordBase,
      EvBlocked,
      EvStall,
      EvAgingStart,
      EvAgingEnd,
      EvAgingReadWait,
      EvAgingPortWait,
      EvBufferPortWait,
      EvAgingMeet,
      EvRecordSameCycle,
      EvLoopKept,
      EvLoopEndedBySlot,
      EvLoopEndedByInsert,
      EvFarInsert,
      EvFarAllocate,
      EvFarRetarget,
      EvFarKept,
      EvFarToNear
  };

  initial begin
    string name;
    int unsigned seed = 1;
    int cycles = 6000;

    if (!$value$plusargs("test=%s", name)) name = "random";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", cycles));
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ (64'(seed) << 20) ^ 64'(seed);
    void'(rnd());
    idle_state = 64'hD1B5_4A32_D192_ED03 ^ (64'(seed) << 20) ^ 64'(seed);
    upd_gen_seed(int'(seed));
    debug = $test$plusargs("debug");
    upd_ref_debug(debug);

    ctrl_age_en = 1;
    age_period  = HC_AGE_PERIOD_RESET;
    @(tick);
    apply_reset(3);

    case (name)
      "loop":        test_loop();
      "reuse":       test_reuse();
      "alloc":       test_alloc();
      "slots":       test_slots();
      "equal":       test_equal();
      "far":         test_far();
      "window_loop": test_window_loop();
      "full":        test_full();
      "conflict":    test_conflict();
      "sweep":       test_sweep();
      "tage":        test_tage();
      "wait":        test_wait();
      "aging":       test_aging();
      "age_period":  test_age_period();
      "age_enable":  test_age_enable();
      "random": begin
        test_random(seed, cycles);
        for (int i = 0; i < upd_ref_events(); i++)
        $display("  %-28s %0d", upd_ref_event_name(i), upd_ref_event(i));
        $display("  longest buffer wait %0d, longest aging wait %0d", upd_ref_max_wait(0),
                 upd_ref_max_wait(1));
        foreach (required[i])
        if (upd_ref_event(required[i]) == 0)
          fail($sformatf("random run never reached: %s", upd_ref_event_name(required[i])));
      end
      default:       fail($sformatf("unknown test %s", name));
    endcase

    $display("  idle training cycles %0d", idle_fresh);
    if (upd_ref_mismatches() != 0 && errors == 0) errors = upd_ref_mismatches();
    if (errors == 0) $display("RESULT %s seed %0d PASS", name, seed);
    else $display("RESULT %s seed %0d FAIL (%0d errors)", name, seed, errors);
    $finish;
  end


endmodule
