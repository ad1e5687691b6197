// hc_itp_upd unit testbench
module tb_hc_itp_upd;

  `include "hc_params.vh"
  `include "hc_itp_params.vh"

  // Reference model
  import "DPI-C" function void itp_ref_reset();
  import "DPI-C" function void itp_ref_debug(input int on);
  import "DPI-C" function int itp_ref_mismatches();
  import "DPI-C" function int itp_ref_events();
  import "DPI-C" function string itp_ref_event_name(input int index);
  import "DPI-C" function longint itp_ref_event(input int index);
  import "DPI-C" function int itp_ref_buffer_size();
  import "DPI-C" function int itp_ref_recent_hit(
    input int table_number,
    input int row
  );
  import "DPI-C" function int itp_ref_cycle(
    input int train_valid,
    input int train_tid,
    input int rec_valid,
    input bit [273:0] record,
    input int oc_valid,
    input int oc_ind,
    input int oc_misp,
    input longint oc_target,
    input int age_en,
    input int age_period,
    input int wr_en,
    input bit [44:0] wr_row,
    input bit [319:0] wr_data,
    input bit [319:0] wr_mask,
    input int wr_age,
    input int wr_init,
    input int init_busy,
    input int age_busy,
    input int lfsr,
    input int stat_valid,
    input int stat_tid,
    input int stat_ind,
    input int stat_misp,
    input int stat_no_record,
    input int stat_alloc,
    input int stat_alloc_fail,
    input int pkt_enqueue,
    input int pkt_drop
  );

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUT
  logic         ctrl_age_en;
  logic [  4:0] age_period;
  logic         train_valid_t3;
  logic [  1:0] train_tid_t3;
  logic         train_rec_valid_t3;
  logic [273:0] train_record_t3;
  logic         oc_valid;
  logic         oc_ind;
  logic         oc_misp;
  logic [ 47:1] oc_target;
  wire  [  4:0] wr_en;
  wire  [ 44:0] wr_row;
  wire  [319:0] wr_data;
  wire  [319:0] wr_mask;
  wire  [  4:0] wr_age;
  wire          wr_init;
  wire          init_busy;
  wire          age_busy;
  wire  [ 15:0] lfsr;
  wire          stat_valid_t3;
  wire  [  1:0] stat_tid_t3;
  wire          stat_ind_t3;
  wire          stat_misp_t3;
  wire          stat_no_record_t3;
  wire          stat_alloc_t3;
  wire          stat_alloc_fail_t3;
  wire          pkt_enqueue_t4;
  wire          pkt_drop_t4;

  hc_itp_upd u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctrl_age_en       (ctrl_age_en),
      .age_period        (age_period),
      .train_valid_t3    (train_valid_t3),
      .train_tid_t3      (train_tid_t3),
      .train_rec_valid_t3(train_rec_valid_t3),
      .train_record_t3   (train_record_t3),
      .oc_valid          (oc_valid),
      .oc_ind            (oc_ind),
      .oc_misp           (oc_misp),
      .oc_target         (oc_target),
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

  // Random numbers
  longint unsigned rng_state;

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state[40:9];
  endfunction

  function automatic bit chance(int percent);
    return (rnd() % 100) < percent;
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
  // Records, entries and trainings
  // ----------------------------------------------------------------------

  typedef struct {
    bit        en;
    bit [2:0]  prov;
    bit [2:0]  alt;
    bit [8:0]  row[5];
    bit [11:0] tag[5];
    bit [1:0]  conf[5];
    bit [4:0]  useful;
    bit [46:0] ptgt;
    bit [46:0] atgt;
    bit [46:0] used;
  } record_t;

  typedef struct {
    bit         valid;
    bit [1:0]   tid;
    bit         rec_valid;
    bit [273:0] record;
    bit         oc_valid;
    bit         ind;
    bit         misp;
    bit [46:0]  target;
  } train_t;

  function automatic bit [273:0] pack_record(record_t r);
    bit [273:0] bits = '0;
    bits[HC_IR_EN_BIT] = r.en;
    for (int j = 0; j < 5; j++) begin
      bits[HC_IR_HIT_LSB+j] = (r.prov == 3'(j + 1)) || (r.alt == 3'(j + 1));
      bits[HC_IR_IDX_LSB+9*j+:9] = r.row[j];
      bits[HC_IR_TAG_LSB+12*j+:12] = r.tag[j];
      bits[HC_IR_CONF_LSB+2*j+:2] = r.conf[j];
    end
    bits[HC_IR_PROV_LSB+:3] = r.prov;
    bits[HC_IR_ALT_LSB+:3] = r.alt;
    bits[HC_IR_U_LSB+:5] = r.useful;
    bits[HC_IR_PTGT_LSB+:47] = r.ptgt;
    bits[HC_IR_ATGT_LSB+:47] = r.atgt;
    bits[HC_IR_USED_LSB+:47] = r.used;
    bits[HC_IR_IND_BIT] = 1'b1;
    return bits;
  endfunction

  function automatic bit [63:0] entry(bit useful, bit [1:0] conf, bit [1:0] tid, bit [11:0] tag,
                                      bit [46:0] target);
    return {useful, conf, tid, tag, target};
  endfunction

  // Every directed case takes rows of its own, so recent records of earlier
  // cases never match unless a case sets that up.
  int next_row = 16;

  function automatic record_t new_record(int row);
    record_t r;
    r.en   = 1;
    r.prov = 0;
    r.alt  = 0;
    for (int j = 0; j < 5; j++) begin
      r.row[j]  = 9'(row);
      r.tag[j]  = 12'h100 * 12'(j + 1) + 12'(row);
      r.conf[j] = 2'd0;
    end
    r.useful = 5'b11111;
    r.ptgt   = 47'd0;
    r.atgt   = 47'd0;
    r.used   = 47'd0;
    return r;
  endfunction

  function automatic record_t fresh_record();
    next_row++;
    return new_record(next_row);
  endfunction

  function automatic train_t make_train(bit [1:0] tid, record_t r, bit misp, bit [46:0] target);
    train_t t;
    t.valid = 1;
    t.tid = tid;
    t.rec_valid = 1;
    t.record = pack_record(r);
    t.oc_valid = 1;
    t.ind = 1;
    t.misp = misp;
    t.target = misp ? target : 47'd0;
    return t;
  endfunction

  // Allocation LFSR as the specification gives it
  function automatic bit [15:0] lfsr_next(bit [15:0] value);
    return (value >> 1) ^ (value[0] ? 16'hB400 : 16'h0000);
  endfunction

  // ----------------------------------------------------------------------
  // Cycle loop
  // ----------------------------------------------------------------------

  typedef struct {
    longint    cycle;
    int        table_number;
    bit [8:0]  row;
    bit [63:0] data;
    bit [63:0] mask;
    int        source;
  } write_t;

  localparam int SourceBuffer = 0;
  localparam int SourceAge = 1;
  localparam int SourceInit = 2;

  write_t write_log  [$];
  longint enqueue_log[$];
  longint drop_log   [$];
  longint attempt_log[$];

  // Trainings, ind, misp and no-record counts
  int     stat_counts[4];

  function automatic void clear_logs();
    write_log.delete();
    enqueue_log.delete();
    drop_log.delete();
    attempt_log.delete();
    stat_counts = '{0, 0, 0, 0};
  endfunction

  train_t train_q            [$];
  bit     random_traffic = 0;
  bit     burst = 0;

  function automatic train_t random_training();
    train_t t;
    record_t r;
    int rows = 6;
    // A burst retires a trained block in every cycle, which fills the buffer
    // while a sweep takes half of each port.
    t.valid = burst || chance(65);
    t.tid = 2'(rnd());
    t.rec_valid = (burst || chance(90)) && !init_busy;
    t.oc_valid = burst || chance(98) ? t.valid : !t.valid;
    t.ind = burst || chance(85);
    t.misp = chance(burst ? 70 : 45);
    t.target = chance(3) ? 47'd0 : 47'h1000 + 47'(rnd() % 5);
    r.en = burst || chance(92);
    r.prov = 3'(rnd() % 7);
    if (r.prov > 5) r.prov = 3'(rnd() % 6);
    r.alt = (r.prov != 0 && chance(60)) ? 3'(rnd() % r.prov) : 3'd0;
    for (int j = 0; j < 5; j++) begin
      r.row[j]  = 9'(rnd() % rows) + 9'(64 * j);
      r.tag[j]  = 12'(rnd() % 3);
      r.conf[j] = 2'(rnd());
    end
    r.useful = 5'(rnd());
    r.ptgt   = chance(5) ? 47'd0 : 47'h1000 + 47'(rnd() % 5);
    r.atgt   = 47'h1000 + 47'(rnd() % 5);
    r.used   = chance(50) ? r.ptgt : 47'h1000 + 47'(rnd() % 5);
    t.record = pack_record(r);
    if (chance(3)) t.record = {rnd(), rnd(), rnd(), rnd(), rnd(), rnd(), rnd(), rnd(), rnd()};
    return t;
  endfunction

  function automatic void drive_inputs();
    train_t t = '{default: 0};
    if (random_traffic) t = random_training();
    else if (train_q.size() > 0) t = train_q.pop_front();
    train_valid_t3 = t.valid;
    train_tid_t3 = t.tid;
    train_rec_valid_t3 = t.rec_valid;
    train_record_t3 = t.record;
    oc_valid = t.oc_valid;
    oc_ind = t.ind;
    oc_misp = t.misp;
    oc_target = t.target;

    // Inputs that the valids leave idle carry noise
    if (!t.valid) begin
      train_tid_t3 = 2'(rnd());
      train_rec_valid_t3 = 1'(rnd());
      train_record_t3 = {rnd(), rnd(), rnd(), rnd(), rnd(), rnd(), rnd(), rnd(), rnd()};
    end
    if (!t.oc_valid) begin
      {oc_ind, oc_misp} = 2'(rnd());
      oc_target = {rnd(), rnd()};
    end
  endfunction

  function automatic void compare_cycle();
    if (!rst_n) begin
      expect_true(init_busy === 1'b1, "init_busy low in reset");
      expect_true(wr_en === 5'd0 && wr_init === 1'b0, "table write in reset");
      expect_true(age_busy === 1'b0, "age_busy in reset");
      expect_true(pkt_enqueue_t4 === 1'b0 && pkt_drop_t4 === 1'b0, "packet event in reset");
      expect_true(lfsr === HC_ITP_LFSR_SEED, "LFSR not at its seed in reset");
      return;
    end
    errors += itp_ref_cycle(
        int'(train_valid_t3),
        int'(train_tid_t3),
        int'(train_rec_valid_t3),
        train_record_t3,
        int'(oc_valid),
        int'(oc_ind),
        int'(oc_misp),
        longint'(oc_target),
        int'(ctrl_age_en),
        int'(age_period),
        int'(wr_en),
        wr_row,
        wr_data,
        wr_mask,
        int'(wr_age),
        int'(wr_init),
        int'(init_busy),
        int'(age_busy),
        int'(lfsr),
        int'(stat_valid_t3),
        int'(stat_tid_t3),
        int'(stat_ind_t3),
        int'(stat_misp_t3),
        int'(stat_no_record_t3),
        int'(stat_alloc_t3),
        int'(stat_alloc_fail_t3),
        int'(pkt_enqueue_t4),
        int'(pkt_drop_t4)
    );

    for (int j = 0; j < 5; j++) begin
      if (wr_en[j])
        write_log.push_back('{cycle, j + 1, wr_row[9*j+:9], wr_data[64*j+:64], wr_mask[64*j+:64],
                            wr_init ? SourceInit : wr_age[j] ? SourceAge : SourceBuffer});
    end
    if (pkt_enqueue_t4) enqueue_log.push_back(cycle);
    if (pkt_drop_t4) drop_log.push_back(cycle);
    if (stat_alloc_t3 || stat_alloc_fail_t3) attempt_log.push_back(cycle);
    stat_counts[0] += int'(stat_valid_t3);
    stat_counts[1] += int'(stat_ind_t3);
    stat_counts[2] += int'(stat_misp_t3);
    stat_counts[3] += int'(stat_no_record_t3);
  endfunction

  // The drive happens at posedge + 2, and a test wakes at posedge + 1.
  event tick;

  always @(posedge clk) begin
    cycle++;
    #1;
    ->tick;
    #1;
    drive_inputs();
  end

  always @(negedge clk) compare_cycle();

  task automatic run_cycles(int count);
    repeat (count) @(tick);
    if (cycle > 400000) begin
      fail("test did not finish within 400,000 cycles");
      $display("RESULT timeout FAIL (%0d errors)", errors);
      $finish;
    end
  endtask

  // Reset asserts and releases between edges
  task automatic apply_reset(int cycles);
    #3;
    rst_n = 0;
    train_q.delete();
    itp_ref_reset();
    run_cycles(cycles);
    #3;
    rst_n = 1;
  endtask

  task automatic finish_init();
    while (init_busy) run_cycles(1);
  endtask

  task automatic drain();
    int guard = 0;
    while ((train_q.size() > 0 || itp_ref_buffer_size() > 0) && guard < 4000) begin
      run_cycles(1);
      guard++;
    end
    run_cycles(4);
    expect_true(itp_ref_buffer_size() == 0, "buffer did not drain");
  endtask

  // Train one block alone and let its packet reach the tables
  task automatic train_alone(train_t t);
    train_q.push_back(t);
    drain();
  endtask

  function automatic longint event_count(string name);
    for (int i = 0; i < itp_ref_events(); i++)
    if (itp_ref_event_name(i) == name) return itp_ref_event(i);
    $display("ERROR unknown event %s", name);
    errors++;
    return 0;
  endfunction

  function automatic void expect_event(string name, longint baseline);
    expect_true(event_count(name) > baseline, $sformatf("case did not reach %s", name));
  endfunction

  function automatic int buffered_writes();
    int count = 0;
    foreach (write_log[i]) if (write_log[i].source == SourceBuffer) count++;
    return count;
  endfunction

  function automatic bit has_write(int table_number, bit [8:0] row, bit [63:0] data);
    foreach (write_log[i]) begin
      if (write_log[i].source == SourceBuffer && write_log[i].table_number == table_number &&
          write_log[i].row == row && write_log[i].data == data && write_log[i].mask == '1)
        return 1;
    end
    return 0;
  endfunction

  // The only buffered write since the logs were cleared
  function automatic void expect_only_write(string name, int table_number, bit [8:0] row,
                                            bit [63:0] data);
    expect_true(buffered_writes() == 1, $sformatf(
                "%s: %0d buffered writes, expected 1", name, buffered_writes()));
    expect_true(has_write(table_number, row, data), $sformatf(
                "%s: no write of T%0d row %0d entry %h", name, table_number, row, data));
  endfunction

  function automatic void expect_no_write(string name);
    expect_true(buffered_writes() == 0, $sformatf(
                "%s: %0d buffered writes, expected none", name, buffered_writes()));
    expect_true(enqueue_log.size() == 0 && drop_log.size() == 0, $sformatf(
                "%s: a packet was enqueued or dropped", name));
  endfunction

  // ----------------------------------------------------------------------
  // Directed cases
  // ----------------------------------------------------------------------

  localparam bit [46:0] TargetA = 47'h0000_1234_5678;
  localparam bit [46:0] TargetB = 47'h0000_0abc_def0;
  localparam bit [46:0] TargetC = 47'h7fff_0000_0042;

  // Provider update, one case per branch of the rule
  task automatic test_provider();
    record_t r;
    longint  baseline;

    finish_init();

    // Right target: conf steps up and u is set
    baseline = event_count("conf_up");
    r = fresh_record();
    r.prov = 2;
    r.alt = 1;
    r.conf[1] = 2'd1;
    r.useful[1] = 0;
    r.ptgt = TargetA;
    r.atgt = TargetB;
    r.used = TargetA;
    clear_logs();
    train_alone(make_train(2'd1, r, 0, 0));
    expect_only_write("conf up", 2, r.row[1], entry(1, 2'd2, 2'd1, r.tag[1], TargetA));
    expect_event("conf_up", baseline);

    // Saturated and already useful: nothing changes, nothing is written
    baseline = event_count("conf_saturated");
    r = fresh_record();
    r.prov = 3;
    r.conf[2] = 2'd3;
    r.useful[2] = 1;
    r.ptgt = TargetA;
    r.used = TargetA;
    clear_logs();
    train_alone(make_train(2'd0, r, 0, 0));
    expect_no_write("saturated");
    expect_event("conf_saturated", baseline);

    // Saturated, u set from 0
    r = fresh_record();
    r.prov = 3;
    r.conf[2] = 2'd3;
    r.useful[2] = 0;
    r.ptgt = TargetA;
    r.used = TargetA;
    clear_logs();
    train_alone(make_train(2'd3, r, 0, 0));
    expect_only_write("saturated u set", 3, r.row[2], entry(1, 2'd3, 2'd3, r.tag[2], TargetA));

    // Wrong target, right alternate: conf steps down and u is cleared
    baseline = event_count("useful_cleared");
    r = fresh_record();
    r.prov = 4;
    r.alt = 2;
    r.conf[3] = 2'd2;
    r.useful[3] = 1;
    r.ptgt = TargetA;
    r.atgt = TargetB;
    r.used = TargetB;
    clear_logs();
    train_alone(make_train(2'd2, r, 0, 0));
    expect_only_write("conf down", 4, r.row[3], entry(0, 2'd1, 2'd2, r.tag[3], TargetA));
    expect_event("useful_cleared", baseline);
    expect_true(attempt_log.size() == 0, "conf down: allocation without a misprediction");

    // Wrong target at conf 0: the target is replaced and u kept
    baseline = event_count("target_replaced");
    r = fresh_record();
    r.prov = 1;
    r.conf[0] = 2'd0;
    r.useful[0] = 1;
    r.ptgt = TargetA;
    r.used = TargetC;
    clear_logs();
    train_alone(make_train(2'd0, r, 0, 0));
    expect_only_write("replace", 1, r.row[0], entry(1, 2'd0, 2'd0, r.tag[0], TargetC));
    expect_event("target_replaced", baseline);

    // Provider and alternate both right: u keeps its value
    r = fresh_record();
    r.prov = 5;
    r.alt = 3;
    r.conf[4] = 2'd1;
    r.useful[4] = 0;
    r.ptgt = TargetB;
    r.atgt = TargetB;
    r.used = TargetB;
    clear_logs();
    train_alone(make_train(2'd1, r, 0, 0));
    expect_only_write("u kept", 5, r.row[4], entry(0, 2'd2, 2'd1, r.tag[4], TargetB));

    // Provider whose record target is zero changes nothing
    baseline = event_count("provider_stale");
    r = fresh_record();
    r.prov = 2;
    r.conf[1] = 2'd1;
    r.ptgt = 47'd0;
    r.used = 47'd0;
    clear_logs();
    train_alone(make_train(2'd0, r, 0, 0));
    expect_no_write("zero target");
    expect_event("provider_stale", baseline);

    // EN clear, no indirect branch, no record: nothing is written
    r = fresh_record();
    r.prov = 2;
    r.ptgt = TargetA;
    r.used = TargetA;
    r.en = 0;
    clear_logs();
    train_alone(make_train(2'd0, r, 1, TargetB));
    r.en = 1;
    begin
      train_t t = make_train(2'd0, r, 1, TargetB);
      t.ind = 0;
      train_alone(t);
      t.ind = 1;
      t.rec_valid = 0;
      train_alone(t);
      t.oc_valid = 0;
      train_alone(t);
      t.rec_valid = 1;
      train_alone(t);
    end
    expect_no_write("untrained blocks");
    expect_true(attempt_log.size() == 0, "untrained blocks attempted an allocation");
    expect_true(
        stat_counts[0] == 3 && stat_counts[1] == 2 && stat_counts[2] == 3 && stat_counts[3] == 1,
        $sformatf(
        "untrained blocks counted %0d trainings, %0d ind, %0d misp, %0d without a record",
        stat_counts[0],
        stat_counts[1],
        stat_counts[2],
        stat_counts[3]
        ));
  endtask

  // Allocation: candidates, LFSR choice, failure and the cases without an attempt
  task automatic test_alloc();
    record_t r;
    bit [15:0] expected_lfsr = HC_ITP_LFSR_SEED;
    longint baseline;
    int chosen;

    finish_init();

    // No provider, every table free: lfsr[0] picks T1 or T2
    for (int round = 0; round < 4; round++) begin
      r = fresh_record();
      r.useful = 5'b00000;
      r.used = TargetA;
      chosen = expected_lfsr[0] ? 2 : 1;
      baseline = event_count(expected_lfsr[0] ? "alloc_second" : "alloc_lowest_of_two");
      clear_logs();
      expect_true(lfsr == expected_lfsr, $sformatf("LFSR %h, expected %h", lfsr, expected_lfsr));
      train_alone(make_train(2'd2, r, 1, TargetC));
      expect_only_write($sformatf("allocation round %0d", round), chosen, r.row[chosen-1], entry(
                        0, 2'd0, 2'd2, r.tag[chosen-1], TargetC));
      expect_event(expected_lfsr[0] ? "alloc_second" : "alloc_lowest_of_two", baseline);
      expect_true(attempt_log.size() == 1, "allocation not counted");
      expected_lfsr = lfsr_next(expected_lfsr);
    end

    // Provider T1 wrong, free T3 and T5: T3 or T5
    for (int round = 0; round < 2; round++) begin
      r = fresh_record();
      r.prov = 1;
      r.conf[0] = 2'd0;
      r.useful = 5'b01011;
      r.ptgt = 47'd0;
      chosen = expected_lfsr[0] ? 5 : 3;
      clear_logs();
      train_alone(make_train(2'd1, r, 1, TargetB));
      expect_only_write($sformatf("above T1 round %0d", round), chosen, r.row[chosen-1], entry(
                        0, 2'd0, 2'd1, r.tag[chosen-1], TargetB));
      expected_lfsr = lfsr_next(expected_lfsr);
    end

    // One candidate whatever lfsr[0] says
    for (int round = 0; round < 2; round++) begin
      baseline = event_count("alloc_only");
      r = fresh_record();
      r.prov = 3;
      r.useful = 5'b01111;
      r.ptgt = 47'd0;
      clear_logs();
      train_alone(make_train(2'd3, r, 1, TargetA));
      expect_only_write("one candidate", 5, r.row[4], entry(0, 2'd0, 2'd3, r.tag[4], TargetA));
      expect_event("alloc_only", baseline);
      expected_lfsr = lfsr_next(expected_lfsr);
    end

    // No candidate: counted as a failure, the LFSR still steps
    baseline = event_count("alloc_none");
    r = fresh_record();
    r.prov = 2;
    r.useful = 5'b11100;
    r.ptgt = 47'd0;
    clear_logs();
    train_alone(make_train(2'd0, r, 1, TargetA));
    expect_no_write("no candidate");
    expect_event("alloc_none", baseline);
    expect_true(attempt_log.size() == 1, "failed allocation not counted");
    expected_lfsr = lfsr_next(expected_lfsr);
    expect_true(lfsr == expected_lfsr, "LFSR did not step on a failed attempt");

    // Provider update and allocation in one packet
    baseline = event_count("two_write_packet");
    r = fresh_record();
    r.prov = 2;
    r.conf[1] = 2'd2;
    r.useful = 5'b11110;
    r.useful[1] = 1;
    r.useful[3] = 0;
    r.ptgt = TargetA;
    chosen = 4;
    clear_logs();
    train_alone(make_train(2'd1, r, 1, TargetB));
    expect_true(buffered_writes() == 2, "two-write packet did not write twice");
    expect_true(has_write(2, r.row[1], entry(1, 2'd1, 2'd1, r.tag[1], TargetA)),
                "two-write packet provider");
    expect_true(has_write(4, r.row[3], entry(0, 2'd0, 2'd1, r.tag[3], TargetB)),
                "two-write packet allocation");
    expect_true(enqueue_log.size() == 1, "two-write packet enqueued more than once");
    expect_event("two_write_packet", baseline);
    expected_lfsr = lfsr_next(expected_lfsr);

    // Provider T5: no attempt, provider trained
    baseline = event_count("no_attempt_top");
    r = fresh_record();
    r.prov = 5;
    r.conf[4] = 2'd1;
    r.useful[4] = 0;
    r.ptgt = TargetA;
    clear_logs();
    train_alone(make_train(2'd0, r, 1, TargetB));
    expect_only_write("T5 provider", 5, r.row[4], entry(0, 2'd0, 2'd0, r.tag[4], TargetA));
    expect_true(attempt_log.size() == 0, "T5 provider attempted an allocation");
    expect_event("no_attempt_top", baseline);

    // Provider held the target, the confidence choice was wrong: no attempt
    baseline = event_count("no_attempt_provider_right");
    r = fresh_record();
    r.prov = 2;
    r.alt = 1;
    r.conf[1] = 2'd0;
    r.useful = 5'b00000;
    r.ptgt = TargetA;
    r.atgt = TargetB;
    r.used = TargetB;
    clear_logs();
    train_alone(make_train(2'd2, r, 1, TargetA));
    expect_only_write("provider right", 2, r.row[1], entry(1, 2'd1, 2'd2, r.tag[1], TargetA));
    expect_true(attempt_log.size() == 0, "right provider attempted an allocation");
    expect_event("no_attempt_provider_right", baseline);

    expect_true(lfsr == expected_lfsr, $sformatf("LFSR %h, expected %h", lfsr, expected_lfsr));
  endtask

  // Base entries from recent-write records
  task automatic test_recent();
    record_t first;
    record_t r;
    longint baseline;
    int row;

    finish_init();

    // An allocation in T3, then a stale record of the same row one cycle later
    first = fresh_record();
    first.prov = 2;
    first.ptgt = 47'd0;
    first.useful = 5'b11011;
    clear_logs();
    train_q.push_back(make_train(2'd1, first, 1, TargetC));
    r = first;
    r.prov = 3;
    r.conf[2] = 2'd2;
    r.useful[2] = 1;
    r.ptgt = TargetA;
    r.used = TargetC;
    baseline = event_count("recent_overrides_record");
    train_q.push_back(make_train(2'd1, r, 0, 0));
    drain();
    expect_true(buffered_writes() == 2, "back-to-back pair did not write twice");
    expect_true(has_write(3, r.row[2], entry(0, 2'd0, 2'd1, r.tag[2], TargetC)),
                "first allocation");
    expect_true(has_write(3, r.row[2], entry(0, 2'd1, 2'd1, r.tag[2], TargetC)),
                "stale record not replaced by the recent write");
    expect_event("recent_overrides_record", baseline);

    // Newest of several records of one row wins, and four others push it out
    r = fresh_record();
    row = r.row[0];
    r.prov = 1;
    r.ptgt = TargetA;
    r.used = TargetA;
    r.conf[0] = 2'd0;
    r.useful[0] = 0;
    clear_logs();
    repeat (3) train_q.push_back(make_train(2'd0, r, 0, 0));
    drain();
    expect_true(has_write(1, 9'(row), entry(1, 2'd1, 2'd0, r.tag[0], TargetA)), "newest: first");
    expect_true(has_write(1, 9'(row), entry(1, 2'd2, 2'd0, r.tag[0], TargetA)), "newest: second");
    expect_true(has_write(1, 9'(row), entry(1, 2'd3, 2'd0, r.tag[0], TargetA)), "newest: third");
    for (int k = 0; k < 4; k++) begin
      record_t other = fresh_record();
      other.prov = 1;
      other.ptgt = TargetB;
      other.used = TargetB;
      train_q.push_back(make_train(2'd0, other, 0, 0));
    end
    drain();
    expect_true(itp_ref_recent_hit(1, row) == 0, "row still held after four newer writes");
    clear_logs();
    train_alone(make_train(2'd0, r, 0, 0));
    expect_only_write("evicted record", 1, 9'(row), entry(1, 2'd1, 2'd0, r.tag[0], TargetA));

    // A recent write with u set makes a table that the record calls free busy
    r = fresh_record();
    r.prov = 4;
    r.conf[3] = 2'd0;
    r.useful[3] = 0;
    r.ptgt = TargetA;
    r.used = TargetA;
    train_alone(make_train(2'd2, r, 0, 0));
    r.prov   = 3;
    r.ptgt   = 47'd0;
    r.useful = 5'b10111;
    clear_logs();
    train_alone(make_train(2'd2, r, 1, TargetB));
    expect_true(attempt_log.size() == 1 && buffered_writes() == 0,
                "T4 held u in its recent record but was allocated");

    // A record of another thread or tag in T2 leaves the provider untouched
    r = fresh_record();
    r.prov = 1;
    r.useful = 5'b11101;
    r.ptgt = 47'd0;
    train_alone(make_train(2'd3, r, 1, TargetA));
    baseline = event_count("provider_stale");
    r.prov = 2;
    r.conf[1] = 2'd1;
    r.ptgt = TargetA;
    r.used = TargetA;
    clear_logs();
    train_alone(make_train(2'd1, r, 0, 0));
    expect_no_write("other thread in the recent record");
    expect_event("provider_stale", baseline);
    r.tag[1] = r.tag[1] ^ 12'h001;
    clear_logs();
    train_alone(make_train(2'd3, r, 0, 0));
    expect_no_write("other tag in the recent record");
  endtask

  // Start an aging sweep with a single counted training
  task automatic start_aging();
    record_t r = fresh_record();
    train_t  t = make_train(2'd0, r, 0, 0);
    ctrl_age_en = 1;
    age_period  = 0;
    t.rec_valid = 0;
    train_q.push_back(t);
    run_cycles(2);
    expect_true(age_busy, "aging sweep did not start");
    ctrl_age_en = 0;
  endtask

  // The sweep clears u in held recent records of its row
  task automatic test_sweep_clear();
    record_t r;
    record_t probe;
    longint  baseline;

    finish_init();
    ctrl_age_en = 0;

    // T1 row 300 gets u set by a provider update, so only T1 is free once cleared
    r = new_record(300);
    r.prov = 1;
    r.conf[0] = 2'd1;
    r.useful[0] = 0;
    r.ptgt = TargetA;
    r.used = TargetA;
    train_alone(make_train(2'd0, r, 0, 0));
    expect_true(itp_ref_recent_hit(1, 300) == 1, "T1 row 300 not in the recent records");

    // Row 310 of T2: a held record with u set, and a push in the sweep's cycle
    r = new_record(310);
    r.prov = 2;
    r.conf[1] = 2'd1;
    r.useful[1] = 0;
    r.ptgt = TargetB;
    r.used = TargetB;
    train_alone(make_train(2'd0, r, 0, 0));

    baseline = event_count("recent_cleared");
    start_aging();

    // The sweep started one cycle before start_aging returned, and each table
    // writes row n in its cycle n while nothing contends. A write to row 305
    // of T1 goes into the records in the cycle that clears row 300, and a
    // write to row 310 of T2 in the cycle that clears that row.
    run_cycles(300 - 1);
    begin
      longint  clear_before = event_count("clear_beside_push");
      record_t other = new_record(305);
      other.prov = 1;
      other.conf[0] = 2'd1;
      other.ptgt = TargetC;
      other.used = TargetC;
      train_q.push_back(make_train(2'd0, other, 0, 0));
      run_cycles(2);
      expect_event("clear_beside_push", clear_before);
    end
    run_cycles(310 - 300 - 2);
    r.conf[1]   = 2'd2;
    r.useful[1] = 1;
    begin
      longint clear_before = event_count("clear_with_push");
      train_q.push_back(make_train(2'd0, r, 0, 0));
      run_cycles(2);
      expect_event("clear_with_push", clear_before);
    end
    while (age_busy) run_cycles(1);
    expect_event("recent_cleared", baseline);

    // T1 row 300 is free now, T2 row 310 kept the u of its newer push
    probe = new_record(300);
    probe.useful = 5'b11110;
    clear_logs();
    train_alone(make_train(2'd1, probe, 1, TargetC));
    expect_only_write("cleared record", 1, 9'd300, entry(0, 2'd0, 2'd1, probe.tag[0], TargetC));
    probe = new_record(310);
    probe.prov = 1;
    probe.useful = 5'b11101;
    clear_logs();
    train_alone(make_train(2'd1, probe, 1, TargetC));
    expect_true(buffered_writes() == 0 && attempt_log.size() == 1,
                "record pushed in the sweep's cycle lost its u bit");
  endtask

  // Sweep and buffer meeting on a port: the priority bit alternates
  task automatic test_arbitration();
    bit      tb_priority     [5];
    int      meets = 0;
    int      age_wins = 0;
    int      buffer_wins = 0;
    record_t r;

    finish_init();
    foreach (tb_priority[j]) tb_priority[j] = 0;
    start_aging();

    // Twelve trainings, two cycles apart, each writing T2. Every other one
    // also allocates in T3, so a packet can have one write go and one wait.
    clear_logs();
    for (int k = 0; k < 12; k++) begin
      r = fresh_record();
      r.prov = 2;
      r.conf[1] = 2'd1;
      r.ptgt = TargetA;
      r.used = TargetA;
      if (k % 2 == 1) r.useful[2] = 0;
      train_q.push_back(make_train(2'd0, r, k % 2 == 1, TargetB));
      train_q.push_back('{default: 0});
    end
    repeat (40) begin
      @(negedge clk);
      #1;
      for (int j = 0; j < 5; j++) begin
        bit buffer_wants = u_dut.u_wbuf.buffer_request[j];
        bit sweep_wants = u_dut.u_wbuf.age_request[j];
        bit buffer_writes = wr_en[j] && !wr_age[j];
        if (buffer_wants && sweep_wants) begin
          meets++;
          expect_true(buffer_writes == !tb_priority[j] && wr_age[j] == tb_priority[j], $sformatf(
                      "T%0d meet won by the %s with priority %b",
                      j + 1,
                      buffer_writes ? "buffer" : "sweep",
                      tb_priority[j]
                      ));
          if (wr_age[j]) age_wins++;
          else buffer_wins++;
          tb_priority[j] = !tb_priority[j];
        end else begin
          expect_true(buffer_writes == buffer_wants && wr_age[j] == sweep_wants, $sformatf(
                      "T%0d single request not granted", j + 1));
        end
      end
    end
    expect_true(meets >= 10 && age_wins > 0 && buffer_wins > 0, $sformatf(
                "arbitration saw %0d meets, %0d won by the sweep", meets, age_wins));
    expect_true(buffered_writes() == 18 && enqueue_log.size() == 12, $sformatf(
                "%0d buffered writes from %0d packets, expected 18 from 12",
                buffered_writes(),
                enqueue_log.size()
                ));
    while (age_busy) run_cycles(1);
    drain();
  endtask

  // One training per cycle during a sweep on T1 fills the buffer
  task automatic test_full();
    record_t r;
    bit [46:0] targets[$];
    bit [8:0] rows[$];
    bit [46:0] written[$];
    bit dropped[24];
    int first;
    int last_dropped = -1;
    longint baseline;

    finish_init();
    start_aging();
    baseline = event_count("drop_while_leaving");
    clear_logs();
    for (int k = 0; k < 24; k++) begin
      r = fresh_record();
      r.useful = 5'b11110;
      targets.push_back(TargetA + 47'(k));
      rows.push_back(r.row[0]);
      train_q.push_back(make_train(2'd0, r, 1, TargetA + 47'(k)));
    end
    first = int'(cycle) + 1;
    while (train_q.size() > 0) run_cycles(1);
    run_cycles(60);

    foreach (write_log[i])
      if (write_log[i].source == SourceBuffer) written.push_back(write_log[i].data[46:0]);
    expect_true(drop_log.size() > 0, "no packet dropped");
    expect_true(enqueue_log.size() + drop_log.size() == 24, $sformatf(
                "%0d enqueued and %0d dropped of 24", enqueue_log.size(), drop_log.size()));
    expect_true(written.size() == enqueue_log.size(), $sformatf(
                "%0d buffered writes for %0d enqueued packets", written.size(), enqueue_log.size()
                ));
    // Packet k reaches t4 in cycle first + k
    begin
      int index = 0;
      for (int k = 0; k < 24; k++) begin
        dropped[k] = 0;
        foreach (drop_log[i]) if (drop_log[i] == longint'(first + k)) dropped[k] = 1;
        if (dropped[k]) begin
          last_dropped = k;
        end else begin
          expect_true(index < written.size() && written[index] == targets[k], $sformatf(
                      "buffered write %0d is not packet %0d", index, k));
          index++;
        end
      end
    end
    expect_event("drop_while_leaving", baseline);
    while (age_busy) run_cycles(1);
    drain();

    // A dropped packet still reached the recent records. Its allocation gives
    // conf 1 here, where the record's own conf 2 would give 3.
    expect_true(last_dropped >= 20, $sformatf("last drop was packet %0d", last_dropped));
    if (last_dropped >= 20) begin
      r = new_record(rows[last_dropped]);
      r.prov = 1;
      r.conf[0] = 2'd2;
      r.useful[0] = 0;
      r.ptgt = targets[last_dropped];
      r.used = targets[last_dropped];
      clear_logs();
      train_alone(make_train(2'd0, r, 0, 0));
      expect_only_write("dropped packet's record", 1, rows[last_dropped], entry(
                        1, 2'd1, 2'd0, r.tag[0], targets[last_dropped]));
    end
  endtask

  // Initialization sweep after reset, and an aging trigger inside it
  task automatic test_init();
    int rows_seen[5][512];
    int busy_cycles = 0;

    foreach (rows_seen[j, k]) rows_seen[j][k] = 0;
    clear_logs();
    ctrl_age_en = 1;
    age_period  = 0;
    while (init_busy) begin
      // Counted trainings without a record during the sweep start no aging
      if (busy_cycles % 50 == 10) begin
        train_t t = make_train(2'd0, fresh_record(), 0, 0);
        t.rec_valid = 0;
        train_q.push_back(t);
      end
      run_cycles(1);
      busy_cycles++;
    end
    foreach (write_log[i]) begin
      write_t w = write_log[i];
      expect_true(w.source == SourceInit && w.data == 0 && w.mask == '1,
                  "initialization write not all zeros");
      rows_seen[w.table_number-1][w.row]++;
    end
    foreach (rows_seen[j, k])
      expect_true(rows_seen[j][k] == 1, $sformatf(
                  "T%0d row %0d written %0d times by the sweep", j + 1, k, rows_seen[j][k]));
    expect_true(busy_cycles == 512, $sformatf("initialization sweep busy %0d cycles", busy_cycles));
    expect_true(event_count("aging_trigger_ignored") > 0, "no aging trigger inside the sweep");
    expect_true(!age_busy, "aging started inside the initialization sweep");

    // The first counted training after the sweep starts aging in the next cycle
    start_aging();
    while (age_busy) run_cycles(1);

    // Reset in mid-sweep, and a training in the first cycle after it
    start_aging();
    run_cycles(100);
    apply_reset(3);
    expect_true(!age_busy && init_busy, "reset did not stop the aging sweep");
    begin
      train_t t = make_train(2'd1, fresh_record(), 1, TargetA);
      t.rec_valid = 0;
      train_q.push_back(t);
    end
    clear_logs();
    finish_init();
    begin
      record_t r = fresh_record();
      r.useful = 5'b00000;
      train_alone(make_train(2'd0, r, 1, TargetA));
      expect_true(buffered_writes() == 1, "first training after the sweep not written");
    end
  endtask

  // Aging count, period, enable and a trigger during a running sweep
  task automatic test_aging();
    record_t r;
    train_t counted;
    train_t uncounted;
    int sweep_cycles = 0;
    int aging_rows[5];

    finish_init();
    r = fresh_record();
    counted = make_train(2'd0, r, 0, 0);
    counted.rec_valid = 0;
    uncounted = counted;
    uncounted.ind = 0;
    ctrl_age_en = 1;
    age_period = 3;

    // Seven counted, uncounted ones between, then the eighth starts the sweep
    repeat (7) begin
      train_q.push_back(counted);
      train_q.push_back(uncounted);
    end
    run_cycles(20);
    expect_true(!age_busy, "aging started before 2^3 trainings");
    ctrl_age_en = 0;
    train_q.push_back(counted);
    run_cycles(4);
    expect_true(!age_busy, "training counted with AGE_EN clear");
    ctrl_age_en = 1;
    train_q.push_back(counted);
    @(negedge clk);
    expect_true(!age_busy, "aging started in the cycle of the count");
    run_cycles(1);
    expect_true(age_busy, "aging did not start in the cycle after the count");

    // Trigger while running: ignored, and the count restarts
    repeat (8) train_q.push_back(counted);
    clear_logs();
    foreach (aging_rows[j]) aging_rows[j] = 0;
    while (age_busy) begin
      run_cycles(1);
      sweep_cycles++;
      if (sweep_cycles == 100) ctrl_age_en = 0;
    end
    foreach (write_log[i]) begin
      write_t w = write_log[i];
      expect_true(w.source == SourceAge && w.data == 0 && w.mask == 64'h8000_0000_0000_0000,
                  "aging write data or mask");
      expect_true(
          w.row == 9'(aging_rows[w.table_number-1]), $sformatf(
          "T%0d aging row %0d, expected %0d", w.table_number, w.row, aging_rows[w.table_number-1]));
      aging_rows[w.table_number-1]++;
    end
    foreach (aging_rows[j])
      expect_true(aging_rows[j] == 512, $sformatf("T%0d aged %0d rows", j + 1, aging_rows[j]));
    expect_true(sweep_cycles == 512, $sformatf("uncontended sweep took %0d cycles", sweep_cycles));
    expect_true(event_count("aging_trigger_ignored") > 0, "no trigger during the sweep");

    // The ignored trigger restarted the count, so eight more stay below 16.
    // Lowering the period below the count, the next counted training starts a sweep.
    ctrl_age_en = 1;
    age_period  = 4;
    repeat (8) train_q.push_back(counted);
    run_cycles(12);
    expect_true(!age_busy, "aging started early, the ignored trigger kept its count");
    age_period = 2;
    train_q.push_back(counted);
    run_cycles(2);
    expect_true(age_busy, "aging did not start with the count above the new period");
    while (age_busy) run_cycles(1);
  endtask

  // ----------------------------------------------------------------------
  // Random traffic
  // ----------------------------------------------------------------------

  task automatic test_random(int unsigned seed, int cycles);
    string required[] = '{
        "conf_up",
        "conf_down",
        "target_replaced",
        "useful_set",
        "useful_cleared",
        "provider_stale",
        "alloc_none",
        "alloc_only",
        "alloc_lowest_of_two",
        "alloc_second",
        "base_from_recent",
        "recent_overrides_record",
        "recent_cleared",
        "enqueue",
        "drop",
        "drop_while_leaving",
        "meet_buffer_wins",
        "meet_sweep_wins",
        "aging_start",
        "aging_end",
        "no_record",
        "two_write_packet"
    };
    finish_init();
    random_traffic = 1;
    for (int done = 0; done < cycles; done += 500) begin
      if (chance(20)) ctrl_age_en = !ctrl_age_en;
      age_period = 5'(rnd() % 4);
      burst = chance(25);
      if (burst) begin
        ctrl_age_en = 1;
        age_period  = 0;
      end
      if (seed % 2 == 0 && (done == cycles / 1000 * 500 || chance(4))) begin
        apply_reset(1 + rnd() % 3);
        finish_init();
      end
      run_cycles(500);
    end
    random_traffic = 0;
    burst = 0;
    while (age_busy) run_cycles(1);
    drain();
    for (int i = 0; i < itp_ref_events(); i++)
      $display("  %-26s %0d", itp_ref_event_name(i), itp_ref_event(i));
    foreach (required[i])
      expect_true(event_count(required[i]) > 0, $sformatf("random run never reached %s", required[i]
                  ));
    if (seed % 2 == 0)
      expect_true(event_count("init_end") >= 2, "random run never reset in mid-traffic");
  endtask

  // ----------------------------------------------------------------------
  // Main
  // ----------------------------------------------------------------------

  initial begin
    string name;
    int unsigned seed = 1;
    int cycles = 20000;

    if (!$value$plusargs("test=%s", name)) name = "random";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", cycles));
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ (64'(seed) << 20) ^ 64'(seed);
    void'(rnd());
    debug = $test$plusargs("debug");
    itp_ref_debug(int'(debug));

    ctrl_age_en = 0;
    age_period  = HC_ITP_AGE_PERIOD_RESET;
    @(tick);
    apply_reset(3);

    case (name)
      "provider":    test_provider();
      "alloc":       test_alloc();
      "recent":      test_recent();
      "sweep_clear": test_sweep_clear();
      "arbitration": test_arbitration();
      "full":        test_full();
      "init":        test_init();
      "aging":       test_aging();
      "random":      test_random(seed, cycles);
      default:       fail($sformatf("unknown test %s", name));
    endcase

    if (itp_ref_mismatches() != 0 && errors == 0) errors = itp_ref_mismatches();
    if (errors == 0) $display("RESULT %s seed %0d PASS", name, seed);
    else $display("RESULT %s seed %0d FAIL (%0d errors)", name, seed, errors);
    $finish;
  end

endmodule
