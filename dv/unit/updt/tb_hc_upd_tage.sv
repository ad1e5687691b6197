// Unit testbench of hc_upd_tage
module tb_hc_upd_tage;

  `include "hc_params.vh"

  // DUT
  logic         train_valid_u2;
  logic [  1:0] train_tid_u2;
  logic [475:0] train_snap_u2;
  logic [  1:0] train_resolved_u2;
  logic [  1:0] train_taken_u2;
  logic         train_cut_valid_u2;
  logic [  3:0] train_cut_offset_u2;
  logic         train_cut_incl_u2;
  logic [ 15:0] lfsr_u2;
  logic [ 15:0] usealt_ctr;
  wire  [ 76:0] tage_idx_u2;
  logic [  6:0] recent_hit_u2;
  logic [153:0] recent_entry_u2;
  wire  [  6:0] tage_wr_valid_u2;
  wire  [153:0] tage_wr_entry_u2;
  wire  [153:0] tage_wr_mask_u2;
  wire          usealt_wr_u2;
  wire  [  3:0] usealt_value_u2;
  wire          alloc_attempt_u2;
  wire          bim_step_en_u2;

  hc_upd_tage u_dut (
      .train_valid_u2     (train_valid_u2),
      .train_tid_u2       (train_tid_u2),
      .train_snap_u2      (train_snap_u2),
      .train_resolved_u2  (train_resolved_u2),
      .train_taken_u2     (train_taken_u2),
      .train_cut_valid_u2 (train_cut_valid_u2),
      .train_cut_offset_u2(train_cut_offset_u2),
      .train_cut_incl_u2  (train_cut_incl_u2),
      .lfsr_u2            (lfsr_u2),
      .usealt_ctr         (usealt_ctr),
      .tage_idx_u2        (tage_idx_u2),
      .recent_hit_u2      (recent_hit_u2),
      .recent_entry_u2    (recent_entry_u2),
      .tage_wr_valid_u2   (tage_wr_valid_u2),
      .tage_wr_entry_u2   (tage_wr_entry_u2),
      .tage_wr_mask_u2    (tage_wr_mask_u2),
      .usealt_wr_u2       (usealt_wr_u2),
      .usealt_value_u2    (usealt_value_u2),
      .alloc_attempt_u2   (alloc_attempt_u2),
      .bim_step_en_u2     (bim_step_en_u2)
  );

  // Seeded generator
  longint unsigned rng_state;

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state[40:9];
  endfunction

  function automatic int unsigned rnd_below(int unsigned limit);
    return rnd() % limit;
  endfunction

  function automatic bit chance(int unsigned percent);
    return rnd_below(100) < percent;
  endfunction

  // Error accounting
  int errors = 0;
  int vectors = 0;
  string current = "";

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR %s vector %0d: %s", current, vectors, message);
  endfunction

  function automatic void expect_true(bit condition, string message);
    if (!condition) fail(message);
  endfunction

  // ----------------------------------------------------------------------
  // Stimulus
  // ----------------------------------------------------------------------

  typedef struct {
    bit         valid;
    bit [1:0]   tid;
    bit [475:0] snap;
    bit [1:0]   resolved;
    bit [1:0]   taken;
    bit         cut_valid;
    bit [3:0]   cut_offset;
    bit         cut_incl;
    bit [15:0]  lfsr;
    bit [15:0]  usealt;
    bit [6:0]   recent_hit;
    bit [153:0] recent;
  } stim_t;

  // Entry layout as the specification's table gives it
  function automatic bit [21:0] make_entry(bit [1:0] tid, bit [11:0] tag, bit [1:0] u,
                                           bit [2:0] ctr1, bit [2:0] ctr0);
    return {tid, tag, u, ctr1, ctr0};
  endfunction

  function automatic bit [2:0] entry_ctr(bit [21:0] entry, bit phys);
    return phys ? entry[5:3] : entry[2:0];
  endfunction

  function automatic bit [1:0] entry_u(bit [21:0] entry);
    return entry[7:6];
  endfunction

  // Snapshot field access, table numbers 1 to 7
  function automatic bit [11:0] snap_tag(stim_t s, int table_num);
    return s.snap[HC_SN_TTAG_LSB+12*(table_num-1)+:12];
  endfunction

  function automatic bit [21:0] snap_entry(stim_t s, int table_num);
    return s.snap[HC_SN_TENT_LSB+22*(table_num-1)+:22];
  endfunction

  function automatic void set_snap_entry(ref stim_t s, input int table_num, input bit [21:0] entry);
    s.snap[HC_SN_TENT_LSB+22*(table_num-1)+:22] = entry;
  endfunction

  function automatic void set_recent(ref stim_t s, input int table_num, input bit [21:0] entry);
    s.recent_hit[table_num-1] = 1;
    s.recent[22*(table_num-1)+:22] = entry;
  endfunction

  function automatic bit [2:0] snap_provider(stim_t s);
    return s.snap[HC_SN_PROV_LSB+:3];
  endfunction

  // Block slot b: the BTB slot it maps to, its type and offset
  function automatic void set_block_slot(ref stim_t s, input int b, input bit valid, input bit phys,
                                         input bit [2:0] slot_type, input bit [3:0] offset);
    int lsb = HC_SN_ENTRY_LSB + (phys ? 31 : 0);
    s.snap[HC_SN_SVALID_LSB+b] = valid;
    s.snap[HC_SN_PHYS_LSB+b] = phys;
    s.snap[lsb+23+:3] = slot_type;
    s.snap[lsb+26+:4] = offset;
  endfunction

  function automatic void set_slot_dirs(ref stim_t s, input int b, input bit provider_dir,
                                        input bit alternate_dir, input bit provider_new,
                                        input bit final_dir);
    s.snap[HC_SN_PDIR_LSB+b] = provider_dir;
    s.snap[HC_SN_ADIR_LSB+b] = alternate_dir;
    s.snap[HC_SN_NEWP_LSB+b] = provider_new;
    s.snap[HC_SN_FDIR_LSB+b] = final_dir;
  endfunction

  // ----------------------------------------------------------------------
  // Reference of the tagged training rules
  // ----------------------------------------------------------------------

  typedef struct {
    bit [76:0]  idx;
    bit [6:0]   wr_valid;
    bit [153:0] entry;
    bit [153:0] mask;
    bit         usealt_wr;
    bit [3:0]   usealt;
    bit         attempt;
    bit         bim_step;
    // for the directed checks and the random-run tallies
    bit [6:0]   allocated;
    bit [1:0]   provider_trained;
    bit [1:0]   decayed;
    bit [1:0]   allocating;
    bit [1:0]   spared;
  } result_t;

  function automatic bit slot_trains(stim_t s, int b);
    bit       phys = s.snap[HC_SN_PHYS_LSB+b];
    int       lsb = HC_SN_ENTRY_LSB + (phys ? 31 : 0);
    bit [2:0] slot_type = s.snap[lsb+23+:3];
    bit [3:0] offset = s.snap[lsb+26+:4];
    bit       inside_cut;
    if (!s.cut_valid) inside_cut = 1;
    else if (s.cut_incl) inside_cut = offset <= s.cut_offset;
    else inside_cut = offset < s.cut_offset;
    return s.valid && s.snap[HC_SN_SVALID_LSB+b] && slot_type == 3'd0 && s.resolved[b] && inside_cut;
  endfunction

  function automatic result_t reference(stim_t s);
    result_t        r;
    bit             tage_en = s.snap[HC_SN_TAGE_EN_BIT];
    int             provider = snap_provider(s);
    bit      [21:0] base                                [1:7];
    bit      [21:0] entry                               [1:7];
    bit             alloc                               [1:7];
    int             usealt = s.usealt[4*s.tid+:4];

    r = '{default: 0};
    r.idx = s.snap[HC_SN_TIDX_LSB+:77];
    r.bim_step = !tage_en || provider == 0;

    for (int t = 1; t <= 7; t++) begin
      base[t]  = s.recent_hit[t-1] ? s.recent[22*(t-1)+:22] : snap_entry(s, t);
      entry[t] = base[t];
      alloc[t] = 0;
    end

    for (int b = 0; b < 2; b++) begin
      bit phys = s.snap[HC_SN_PHYS_LSB+b];
      bit taken = s.taken[b];
      bit provider_dir = s.snap[HC_SN_PDIR_LSB+b];
      bit alternate_dir = s.snap[HC_SN_ADIR_LSB+b];
      bit provider_new = s.snap[HC_SN_NEWP_LSB+b];
      bit final_dir = s.snap[HC_SN_FDIR_LSB+b];

      if (!tage_en || !slot_trains(s, b)) continue;

      // Provider, only while its entry still holds the block's tag and thread
      if (provider != 0 && entry[provider][19:8] == snap_tag(
              s, provider
          ) && entry[provider][21:20] == s.tid) begin
        int ctr = entry_ctr(entry[provider], phys);
        ctr = taken ? (ctr == 7 ? 7 : ctr + 1) : (ctr == 0 ? 0 : ctr - 1);
        if (phys) entry[provider][5:3] = ctr;
        else entry[provider][2:0] = ctr;
        r.provider_trained[b] = 1;
        if (provider_dir != alternate_dir) begin
          int u = entry_u(entry[provider]);
          u = provider_dir == taken ? (u == 3 ? 3 : u + 1) : (u == 0 ? 0 : u - 1);
          entry[provider][7:6] = u;
          if (provider_new) begin
            usealt = alternate_dir == taken ? (usealt == 15 ? 15 : usealt + 1)
                                            : (usealt == 0 ? 0 : usealt - 1);
          end
        end
      end

      // Allocation, skipped when a new provider was right and only the
      // use-alternate choice made the final direction wrong
      if (final_dir != taken && provider < 7 && provider_new && provider_dir == taken) begin
        r.spared[b] = 1;
      end else if (final_dir != taken && provider < 7) begin
        int found[$];
        r.attempt = 1;
        for (int t = provider + 1; t <= 7; t++) if (entry_u(entry[t]) == 0) found.push_back(t);
        if (found.size() == 0) begin
          r.decayed[b] = 1;
          for (int t = provider + 1; t <= 7; t++) entry[t][7:6] = entry_u(entry[t]) - 1;
        end else begin
          int pick = (found.size() >= 2 && s.lfsr[2]) ? found[1] : found[0];
          bit [2:0] fresh = taken ? 3'd4 : 3'd3;
          entry[pick] =
              make_entry(s.tid, snap_tag(s, pick), 2'd0, phys ? fresh : 3'd3, phys ? 3'd3 : fresh);
          alloc[pick] = 1;
          r.allocating[b] = 1;
        end
      end
    end

    // Writes of the packet
    for (int t = 1; t <= 7; t++) begin
      bit [21:0] mask = 0;
      r.entry[22*(t-1)+:22] = entry[t];
      r.allocated[t-1] = alloc[t];
      if (entry[t] != base[t] || alloc[t]) begin
        r.wr_valid[t-1] = 1;
        if (alloc[t]) begin
          mask = '1;
        end else begin
          if (entry[t][2:0] != base[t][2:0]) mask[2:0] = '1;
          if (entry[t][5:3] != base[t][5:3]) mask[5:3] = '1;
          if (entry[t][7:6] != base[t][7:6]) mask[7:6] = '1;
        end
      end
      r.mask[22*(t-1)+:22] = mask;
    end

    r.usealt = usealt;
    r.usealt_wr = usealt != s.usealt[4*s.tid+:4];
    return r;
  endfunction

  // ----------------------------------------------------------------------
  // Apply and compare
  // ----------------------------------------------------------------------

  task automatic apply(stim_t s);
    train_valid_u2      = s.valid;
    train_tid_u2        = s.tid;
    train_snap_u2       = s.snap;
    train_resolved_u2   = s.resolved;
    train_taken_u2      = s.taken;
    train_cut_valid_u2  = s.cut_valid;
    train_cut_offset_u2 = s.cut_offset;
    train_cut_incl_u2   = s.cut_incl;
    lfsr_u2             = s.lfsr;
    usealt_ctr          = s.usealt;
    recent_hit_u2       = s.recent_hit;
    recent_entry_u2     = s.recent;
    #1;
  endtask

  task automatic check(stim_t s, output result_t r);
    r = reference(s);
    apply(s);
    vectors++;
    expect_true(tage_idx_u2 == r.idx, "index");
    expect_true(bim_step_en_u2 == r.bim_step, $sformatf(
                "bim_step_en %0b, expected %0b", bim_step_en_u2, r.bim_step));
    expect_true(alloc_attempt_u2 == r.attempt, $sformatf(
                "alloc_attempt %0b, expected %0b", alloc_attempt_u2, r.attempt));
    expect_true(usealt_wr_u2 == r.usealt_wr, $sformatf(
                "usealt_wr %0b, expected %0b", usealt_wr_u2, r.usealt_wr));
    if (r.usealt_wr) begin
      expect_true(usealt_value_u2 == r.usealt, $sformatf(
                  "usealt value %0d, expected %0d", usealt_value_u2, r.usealt));
    end
    expect_true(tage_wr_valid_u2 == r.wr_valid, $sformatf(
                "wr_valid %b, expected %b", tage_wr_valid_u2, r.wr_valid));
    for (int t = 1; t <= 7; t++) begin
      if (r.wr_valid[t-1]) begin
        expect_true(
            tage_wr_entry_u2[22*(t-1)+:22] == r.entry[22*(t-1)+:22], $sformatf(
            "T%0d entry %h, expected %h", t, tage_wr_entry_u2[22*(t-1)+:22], r.entry[22*(t-1)+:22]
            ));
        expect_true(
            tage_wr_mask_u2[22*(t-1)+:22] == r.mask[22*(t-1)+:22], $sformatf(
            "T%0d mask %h, expected %h", t, tage_wr_mask_u2[22*(t-1)+:22], r.mask[22*(t-1)+:22]));
      end
    end
  endtask

  // ----------------------------------------------------------------------
  // Directed cases
  // ----------------------------------------------------------------------

  // Thread 1, TAGE_EN set, no provider, every table holding another block
  // with u 1, both block slots conditional, resolved and not taken, all
  // directions not taken. Nothing trains in the tagged tables from this.
  function automatic stim_t quiet();
    stim_t s;
    s = '{default: 0};
    s.valid = 1;
    s.tid = 2'd1;
    s.resolved = 2'b11;
    s.lfsr = 16'h0000;
    s.usealt = 16'h8888;
    s.snap[HC_SN_TAGE_EN_BIT] = 1;
    for (int t = 1; t <= 7; t++) begin
      s.snap[HC_SN_TIDX_LSB+11*(t-1)+:11] = 11'h101 * t;
      s.snap[HC_SN_TTAG_LSB+12*(t-1)+:12] = 12'h0A0 + t;
      set_snap_entry(s, t, make_entry(2'd0, 12'h555, 2'd1, 3'd3, 3'd3));
    end
    set_block_slot(s, 0, 1, 0, HC_TYPE_COND, 4'd2);
    set_block_slot(s, 1, 1, 1, HC_TYPE_COND, 4'd9);
    return s;
  endfunction

  function automatic bit [21:0] own_entry(stim_t s, int t, bit [1:0] u, bit [2:0] ctr1,
                                          bit [2:0] ctr0);
    return make_entry(s.tid, snap_tag(s, t), u, ctr1, ctr0);
  endfunction

  function automatic void set_provider(ref stim_t s, input int provider, input int alternate);
    s.snap[HC_SN_PROV_LSB+:3] = provider;
    s.snap[HC_SN_ALT_LSB+:3]  = alternate;
  endfunction

  function automatic bit [21:0] dut_entry(int t);
    return tage_wr_entry_u2[22*(t-1)+:22];
  endfunction

  function automatic bit [21:0] dut_mask(int t);
    return tage_wr_mask_u2[22*(t-1)+:22];
  endfunction

  // Only block slot 0 trains
  function automatic stim_t quiet_one_slot();
    stim_t s = quiet();
    s.resolved = 2'b01;
    return s;
  endfunction

  task automatic test_quiet();
    stim_t   s = quiet();
    result_t r;
    check(s, r);
    expect_true(tage_wr_valid_u2 == 0 && !alloc_attempt_u2 && !usealt_wr_u2, "quiet block wrote");
    expect_true(bim_step_en_u2, "no provider must let the bimodal step");
  endtask

  task automatic test_provider();
    stim_t   s;
    result_t r;

    // Counter up on physical slot 1, u untouched with equal directions
    s = quiet_one_slot();
    set_block_slot(s, 0, 1, 1, HC_TYPE_COND, 4'd3);
    set_provider(s, 3, 1);
    set_snap_entry(s, 3, own_entry(s, 3, 2'd2, 3'd5, 3'd1));
    s.taken = 2'b01;
    set_slot_dirs(s, 0, 1, 1, 0, 1);
    check(s, r);
    expect_true(tage_wr_valid_u2 == 7'b0000100, "provider T3 write only");
    expect_true(dut_entry(3) == own_entry(s, 3, 2'd2, 3'd6, 3'd1), "T3 counter 1 to 6");
    expect_true(dut_mask(3) == 22'h000038, "T3 mask on counter 1 only");
    expect_true(!bim_step_en_u2, "provider blocks the bimodal step");
    expect_true(!alloc_attempt_u2, "no allocation on a right final direction");

    // Saturation at 7 and at 0 gives no write
    s = quiet_one_slot();
    set_provider(s, 2, 0);
    set_snap_entry(s, 2, own_entry(s, 2, 2'd0, 3'd0, 3'd7));
    s.taken = 2'b01;
    set_slot_dirs(s, 0, 1, 1, 0, 1);
    check(s, r);
    expect_true(tage_wr_valid_u2 == 0, "saturated counter at 7 wrote");
    set_snap_entry(s, 2, own_entry(s, 2, 2'd0, 3'd0, 3'd0));
    s.taken = 2'b00;
    set_slot_dirs(s, 0, 0, 0, 0, 0);
    check(s, r);
    expect_true(tage_wr_valid_u2 == 0, "saturated counter at 0 wrote");

    // The newest record holds the tag: the counter steps from the record
    s = quiet_one_slot();
    set_provider(s, 5, 2);
    set_snap_entry(s, 5, own_entry(s, 5, 2'd1, 3'd3, 3'd6));
    set_recent(s, 5, own_entry(s, 5, 2'd1, 3'd3, 3'd2));
    s.taken = 2'b00;
    set_slot_dirs(s, 0, 0, 0, 0, 0);
    check(s, r);
    expect_true(tage_wr_valid_u2 == 7'b0010000 && dut_entry(5) == own_entry(s, 5, 2'd1, 3'd3, 3'd1),
                "T5 must step down from the record's counter 2");
  endtask

  task automatic test_provider_gone();
    stim_t   s;
    result_t r;

    // Record shows another tag: nothing for the provider, bimodal still off
    s = quiet_one_slot();
    set_provider(s, 4, 2);
    set_snap_entry(s, 4, own_entry(s, 4, 2'd0, 3'd3, 3'd4));
    set_recent(s, 4, make_entry(s.tid, snap_tag(s, 4) ^ 12'h800, 2'd0, 3'd3, 3'd4));
    s.taken = 2'b01;
    set_slot_dirs(s, 0, 1, 0, 1, 1);
    check(s, r);
    expect_true(tage_wr_valid_u2 == 0, "gone provider (tag) was trained");
    expect_true(!usealt_wr_u2, "gone provider moved use-alternate");
    expect_true(!bim_step_en_u2, "bimodal must not step with P set");

    // Record shows another thread
    set_recent(s, 4, make_entry(s.tid + 2'd1, snap_tag(s, 4), 2'd0, 3'd3, 3'd4));
    check(s, r);
    expect_true(tage_wr_valid_u2 == 0 && !usealt_wr_u2, "gone provider (thread) was trained");

    // Snapshot entry of another thread and no record
    s.recent_hit = 0;
    set_snap_entry(s, 4, make_entry(s.tid + 2'd2, snap_tag(s, 4), 2'd0, 3'd3, 3'd4));
    check(s, r);
    expect_true(tage_wr_valid_u2 == 0, "snapshot entry of another thread was trained");

    // A record of another table with the provider's index changes nothing
    set_snap_entry(s, 4, own_entry(s, 4, 2'd0, 3'd3, 3'd4));
    set_recent(s, 3, make_entry(s.tid, snap_tag(s, 4) ^ 12'h001, 2'd1, 3'd3, 3'd3));
    check(s, r);
    expect_true(tage_wr_valid_u2 == 7'b0001000, "T4 provider must train");
  endtask

  task automatic test_useful();
    stim_t   s;
    result_t r;

    // Directions differ, provider right: u up
    s = quiet_one_slot();
    set_provider(s, 2, 1);
    set_snap_entry(s, 2, own_entry(s, 2, 2'd1, 3'd3, 3'd5));
    s.taken = 2'b01;
    set_slot_dirs(s, 0, 1, 0, 0, 1);
    check(s, r);
    expect_true(dut_entry(2) == own_entry(s, 2, 2'd2, 3'd3, 3'd6) && dut_mask(2) == 22'h0000C7,
                "u up with counter");

    // Directions differ, provider wrong: u down
    s.taken = 2'b00;
    set_slot_dirs(s, 0, 1, 0, 0, 0);
    check(s, r);
    expect_true(dut_entry(2) == own_entry(s, 2, 2'd0, 3'd3, 3'd4) && dut_mask(2) == 22'h0000C7,
                "u down with counter");

    // Equal directions: u stays even when the provider is wrong
    set_slot_dirs(s, 0, 1, 1, 0, 1);
    check(s, r);
    expect_true(dut_entry(2) == own_entry(s, 2, 2'd1, 3'd3, 3'd4) && dut_mask(2) == 22'h000007,
                "u moved with equal directions");

    // u saturates at 3
    set_snap_entry(s, 2, own_entry(s, 2, 2'd3, 3'd3, 3'd5));
    s.taken = 2'b01;
    set_slot_dirs(s, 0, 1, 0, 0, 1);
    check(s, r);
    expect_true(dut_mask(2) == 22'h000007, "u past 3");
  endtask

  task automatic test_usealt();
    stim_t   s;
    result_t r;

    // New provider, directions differ, alternate right: counter of thread 2 up
    s = quiet_one_slot();
    s.tid = 2'd2;
    s.usealt = 16'h3A5C;
    set_provider(s, 1, 0);
    set_snap_entry(s, 1, own_entry(s, 1, 2'd0, 3'd3, 3'd4));
    s.taken = 2'b00;
    set_slot_dirs(s, 0, 1, 0, 1, 1);
    check(s, r);
    expect_true(usealt_wr_u2 && usealt_value_u2 == 4'hB, "thread 2 counter A to B");
    expect_true(alloc_attempt_u2, "wrong final direction must attempt");

    // Alternate wrong: down
    s.taken = 2'b01;
    set_slot_dirs(s, 0, 1, 0, 1, 1);
    check(s, r);
    expect_true(usealt_wr_u2 && usealt_value_u2 == 4'h9, "thread 2 counter A to 9");

    // Saturation at 15 and at 0
    s.usealt = 16'h0F00;
    s.taken  = 2'b00;
    set_slot_dirs(s, 0, 1, 0, 1, 0);
    check(s, r);
    expect_true(!usealt_wr_u2, "counter past 15");
    s.usealt = 16'hF0FF;
    s.taken  = 2'b01;
    set_slot_dirs(s, 0, 1, 0, 1, 1);
    check(s, r);
    expect_true(!usealt_wr_u2, "counter below 0");

    // Provider not new, or equal directions: no step
    s.usealt = 16'h8888;
    set_slot_dirs(s, 0, 0, 1, 0, 0);
    check(s, r);
    expect_true(!usealt_wr_u2, "step without a new provider");
    set_slot_dirs(s, 0, 1, 1, 1, 1);
    check(s, r);
    expect_true(!usealt_wr_u2, "step with equal directions");

    // Two slots stepping the same way in one block
    s = quiet();
    s.tid = 2'd3;
    s.usealt = 16'h7000;
    set_provider(s, 6, 0);
    set_snap_entry(s, 6, own_entry(s, 6, 2'd0, 3'd4, 3'd3));
    s.taken = 2'b00;
    set_slot_dirs(s, 0, 1, 0, 1, 0);
    set_slot_dirs(s, 1, 1, 0, 1, 0);
    check(s, r);
    expect_true(usealt_wr_u2 && usealt_value_u2 == 4'h9, "two steps from 7 to 9");
  endtask

  task automatic test_allocate();
    stim_t   s;
    result_t r;

    // Candidates T4 and T6 above P = 2
    s = quiet_one_slot();
    set_block_slot(s, 0, 1, 1, HC_TYPE_COND, 4'd5);
    set_provider(s, 2, 0);
    set_snap_entry(s, 2, own_entry(s, 2, 2'd2, 3'd3, 3'd3));
    set_snap_entry(s, 4, make_entry(2'd3, 12'hFFF, 2'd0, 3'd7, 3'd0));
    set_recent(s, 6, make_entry(2'd2, 12'h123, 2'd0, 3'd1, 3'd6));
    s.taken = 2'b01;
    set_slot_dirs(s, 0, 0, 0, 0, 0);
    s.lfsr = 16'hFFFB;
    check(s, r);
    expect_true(alloc_attempt_u2, "attempt");
    expect_true(tage_wr_valid_u2 == 7'b0001010, "T2 counter and T4 allocation");
    expect_true(dut_entry(4) == own_entry(s, 4, 2'd0, 3'd4, 3'd3), "T4 fresh entry, slot 1 taken");
    expect_true(dut_mask(4) == 22'h3FFFFF, "T4 full mask");

    s.lfsr = 16'h0004;
    check(s, r);
    expect_true(tage_wr_valid_u2 == 7'b0100010, "T2 counter and T6 allocation");
    expect_true(dut_entry(6) == own_entry(s, 6, 2'd0, 3'd4, 3'd3), "T6 fresh entry");
    expect_true(dut_mask(6) == 22'h3FFFFF, "T6 full mask");

    // A single candidate is taken whatever lfsr[2] says
    set_recent(s, 6, make_entry(2'd2, 12'h123, 2'd3, 3'd1, 3'd6));
    check(s, r);
    expect_true(tage_wr_valid_u2 == 7'b0001010, "single candidate T4");

    // Not taken on physical slot 0
    s = quiet_one_slot();
    set_snap_entry(s, 1, make_entry(2'd0, 12'h000, 2'd0, 3'd3, 3'd3));
    s.taken = 2'b00;
    set_slot_dirs(s, 0, 0, 0, 0, 1);
    check(s, r);
    expect_true(tage_wr_valid_u2 == 7'b0000001 && dut_entry(1) == own_entry(s, 1, 2'd0, 3'd3, 3'd3),
                "T1 fresh entry, slot 0 not taken");

    // The fresh entry equals the base: the allocation still writes it whole
    set_snap_entry(s, 1, own_entry(s, 1, 2'd0, 3'd3, 3'd3));
    check(s, r);
    expect_true(
        tage_wr_valid_u2 == 7'b0000001 && alloc_attempt_u2 && tage_wr_mask_u2[21:0] == 22'h3FFFFF,
        "unchanged allocation");
  endtask

  task automatic test_decay();
    stim_t   s;
    result_t r;

    // No candidate above P = 1: u down in T2 to T7, T1 untouched
    s = quiet_one_slot();
    set_provider(s, 1, 0);
    set_snap_entry(s, 1, make_entry(2'd0, 12'h000, 2'd0, 3'd3, 3'd3));
    set_snap_entry(s, 3, make_entry(2'd1, 12'h0A3, 2'd3, 3'd2, 3'd5));
    set_recent(s, 5, make_entry(2'd0, 12'h777, 2'd2, 3'd2, 3'd5));
    s.taken = 2'b01;
    set_slot_dirs(s, 0, 0, 0, 0, 0);
    check(s, r);
    expect_true(alloc_attempt_u2, "attempt without candidate");
    expect_true(tage_wr_valid_u2 == 7'b1111110, "u down above T1");
    expect_true(dut_mask(3) == 22'h0000C0 && dut_entry(3) [7:6] == 2'd2, "T3 u 3 to 2");
    expect_true(dut_mask(5) == 22'h0000C0 && dut_entry(5) [7:6] == 2'd1, "T5 u 2 to 1");
    expect_true(dut_entry(7) [7:6] == 2'd0, "T7 u 1 to 0");
    expect_true(bim_step_en_u2 == 0, "P = 1 blocks the bimodal");
  endtask

  task automatic test_two_slots();
    stim_t   s;
    result_t r;

    // Both slots train the provider's two counters
    s = quiet();
    set_provider(s, 3, 0);
    set_snap_entry(s, 3, own_entry(s, 3, 2'd1, 3'd2, 3'd5));
    s.taken = 2'b10;
    set_slot_dirs(s, 0, 0, 0, 0, 0);
    set_slot_dirs(s, 1, 1, 1, 0, 1);
    check(s, r);
    expect_true(tage_wr_valid_u2 == 7'b0000100 && dut_entry(3) == own_entry(s, 3, 2'd1, 3'd3, 3'd4
                ) && dut_mask(3) == 22'h00003F, "both counters of T3");

    // u up by slot 0, down by slot 1: no u in the mask
    set_slot_dirs(s, 0, 0, 1, 0, 0);
    set_slot_dirs(s, 1, 0, 1, 0, 1);
    check(s, r);
    expect_true(dut_mask(3) == 22'h00003F && dut_entry(3) [7:6] == 2'd1, "u back to 1");

    // Slot 0 allocates in T4, slot 1 finds T4 at u 0 and allocates there again
    s = quiet();
    set_provider(s, 3, 0);
    set_snap_entry(s, 3, own_entry(s, 3, 2'd1, 3'd3, 3'd3));
    set_snap_entry(s, 4, make_entry(2'd0, 12'h555, 2'd0, 3'd3, 3'd3));
    set_snap_entry(s, 6, make_entry(2'd0, 12'h555, 2'd0, 3'd3, 3'd3));
    s.taken = 2'b01;
    set_slot_dirs(s, 0, 0, 0, 0, 0);
    set_slot_dirs(s, 1, 0, 0, 0, 1);
    check(s, r);
    expect_true(r.allocated == 7'b0001000, "reference: both slots pick T4");
    expect_true(dut_entry(4) == own_entry(s, 4, 2'd0, 3'd3, 3'd3) && dut_mask(4) == 22'h3FFFFF,
                "T4 holds slot 1's allocation");

    // With lfsr[2] both pick the second lowest, T6
    s.lfsr = 16'h0004;
    check(s, r);
    expect_true(r.allocated == 7'b0100000, "reference: both slots pick T6");
    expect_true(tage_wr_valid_u2 == 7'b0100100, "T3 and T6");

    // Slot 0 finds no candidate and wears every table down, slot 1 then
    // allocates in the lowest table slot 0 brought to 0
    s = quiet();
    set_provider(s, 5, 2);
    set_snap_entry(s, 5, own_entry(s, 5, 2'd3, 3'd3, 3'd3));
    set_snap_entry(s, 6, make_entry(2'd0, 12'h555, 2'd2, 3'd3, 3'd3));
    set_snap_entry(s, 7, make_entry(2'd0, 12'h555, 2'd1, 3'd3, 3'd3));
    s.taken = 2'b11;
    set_slot_dirs(s, 0, 0, 0, 0, 0);
    set_slot_dirs(s, 1, 0, 0, 0, 0);
    check(s, r);
    expect_true(r.decayed == 2'b01 && r.allocated == 7'b1000000, "reference: decay then T7");
    expect_true(dut_entry(6) == make_entry(2'd0, 12'h555, 2'd1, 3'd3, 3'd3) && dut_mask(6
                ) == 22'h0000C0, "T6 worn to 1");
    expect_true(dut_entry(7) == own_entry(s, 7, 2'd0, 3'd4, 3'd3) && dut_mask(7) == 22'h3FFFFF,
                "T7 allocated by slot 1");
    expect_true(dut_entry(5) == own_entry(s, 5, 2'd3, 3'd4, 3'd4), "T5 both counters up");
  endtask

  task automatic test_tage_off();
    stim_t   s;
    result_t r;
    s = quiet();
    s.snap[HC_SN_TAGE_EN_BIT] = 0;
    set_provider(s, 2, 0);
    set_snap_entry(s, 2, own_entry(s, 2, 2'd0, 3'd3, 3'd4));
    s.taken = 2'b11;
    set_slot_dirs(s, 0, 1, 0, 1, 0);
    set_slot_dirs(s, 1, 1, 0, 1, 0);
    check(s, r);
    expect_true(tage_wr_valid_u2 == 0 && !alloc_attempt_u2 && !usealt_wr_u2,
                "TAGE_EN clear trained");
    expect_true(bim_step_en_u2, "TAGE_EN clear must let the bimodal step");
  endtask

  task automatic test_top_provider();
    stim_t   s;
    result_t r;
    s = quiet_one_slot();
    set_provider(s, 7, 5);
    set_snap_entry(s, 7, own_entry(s, 7, 2'd1, 3'd3, 3'd3));
    s.taken = 2'b01;
    set_slot_dirs(s, 0, 0, 1, 0, 0);
    check(s, r);
    expect_true(!alloc_attempt_u2, "P = 7 attempted an allocation");
    expect_true(tage_wr_valid_u2 == 7'b1000000 && dut_entry(7) == own_entry(s, 7, 2'd0, 3'd3, 3'd4),
                "T7 counter up, u down");
  endtask

  task automatic test_new_provider();
    stim_t   s;
    result_t r;

    // New provider right, alternate used and wrong: the provider and the
    // use-alternate counter train, T4 at u 0 is not allocated
    s = quiet_one_slot();
    set_provider(s, 2, 1);
    set_snap_entry(s, 2, own_entry(s, 2, 2'd1, 3'd3, 3'd4));
    set_snap_entry(s, 4, make_entry(2'd0, 12'h555, 2'd0, 3'd3, 3'd3));
    s.taken = 2'b01;
    set_slot_dirs(s, 0, 1, 0, 1, 0);
    check(s, r);
    expect_true(r.spared == 2'b01, "reference: slot 0 spared");
    expect_true(!alloc_attempt_u2, "right new provider attempted an allocation");
    expect_true(tage_wr_valid_u2 == 7'b0000010 && dut_entry(2) == own_entry(s, 2, 2'd2, 3'd3, 3'd5),
                "T2 counter and u up, nothing else");
    expect_true(usealt_wr_u2 && usealt_value_u2 == 4'h7, "thread 1 counter 8 to 7");

    // Same without a candidate: no table above P wears down
    set_snap_entry(s, 4, make_entry(2'd0, 12'h555, 2'd1, 3'd3, 3'd3));
    check(s, r);
    expect_true(!alloc_attempt_u2 && tage_wr_valid_u2 == 7'b0000010,
                "u down above a right new provider");

    // Not taken on physical slot 1
    set_block_slot(s, 0, 1, 1, HC_TYPE_COND, 4'd6);
    s.taken = 2'b00;
    set_slot_dirs(s, 0, 0, 1, 1, 1);
    check(s, r);
    expect_true(!alloc_attempt_u2 && tage_wr_valid_u2 == 7'b0000010 && dut_entry(2) == own_entry(
                s, 2, 2'd2, 3'd2, 3'd4), "not-taken right new provider");

    // The snapshot bits decide even when the provider entry has gone
    set_recent(s, 2, make_entry(s.tid, snap_tag(s, 2) ^ 12'h010, 2'd1, 3'd3, 3'd4));
    check(s, r);
    expect_true(!alloc_attempt_u2 && tage_wr_valid_u2 == 0 && !usealt_wr_u2,
                "gone right new provider");

    // New provider wrong and used: allocation in T4, u down, counter up
    s = quiet_one_slot();
    set_provider(s, 2, 1);
    set_snap_entry(s, 2, own_entry(s, 2, 2'd1, 3'd3, 3'd4));
    set_snap_entry(s, 4, make_entry(2'd0, 12'h555, 2'd0, 3'd3, 3'd3));
    s.taken = 2'b01;
    set_slot_dirs(s, 0, 0, 1, 1, 0);
    check(s, r);
    expect_true(alloc_attempt_u2, "wrong new provider did not attempt");
    expect_true(tage_wr_valid_u2 == 7'b0001010, "T2 training and T4 allocation");
    expect_true(dut_entry(2) == own_entry(s, 2, 2'd0, 3'd3, 3'd5), "T2 counter up, u down");
    expect_true(dut_entry(4) == own_entry(s, 4, 2'd0, 3'd3, 3'd4) && dut_mask(4) == 22'h3FFFFF,
                "T4 fresh entry");
    expect_true(usealt_wr_u2 && usealt_value_u2 == 4'h9, "thread 1 counter 8 to 9");

    // New provider and alternate both wrong
    set_slot_dirs(s, 0, 0, 0, 1, 0);
    check(s, r);
    expect_true(alloc_attempt_u2 && tage_wr_valid_u2 == 7'b0001010 && !usealt_wr_u2,
                "both wrong, new provider");

    // New provider wrong without a candidate: T3 to T7 wear down
    set_snap_entry(s, 4, make_entry(2'd0, 12'h555, 2'd1, 3'd3, 3'd3));
    check(s, r);
    expect_true(alloc_attempt_u2 && tage_wr_valid_u2 == 7'b1111110, "wear down above T2");

    // Old provider wrong: allocation, no use-alternate step
    s = quiet_one_slot();
    set_provider(s, 3, 0);
    set_snap_entry(s, 3, own_entry(s, 3, 2'd2, 3'd3, 3'd3));
    set_snap_entry(s, 5, make_entry(2'd0, 12'h555, 2'd0, 3'd3, 3'd3));
    s.taken = 2'b01;
    set_slot_dirs(s, 0, 0, 1, 0, 0);
    check(s, r);
    expect_true(alloc_attempt_u2, "wrong old provider did not attempt");
    expect_true(tage_wr_valid_u2 == 7'b0010100 && dut_entry(5) == own_entry(s, 5, 2'd0, 3'd3, 3'd4),
                "T3 training and T5 allocation");
    expect_true(!usealt_wr_u2, "old provider moved use-alternate");

    // Old provider with a right direction but a wrong final one still
    // attempts. The predictor never records this, but the rule needs both
    // bits.
    set_slot_dirs(s, 0, 1, 0, 0, 0);
    check(s, r);
    expect_true(alloc_attempt_u2 && tage_wr_valid_u2 == 7'b0010100, "right old provider");

    // Two slots: slot 0 spared, slot 1 with an old provider wrong allocates
    s = quiet();
    set_provider(s, 2, 0);
    set_snap_entry(s, 2, own_entry(s, 2, 2'd1, 3'd3, 3'd4));
    set_snap_entry(s, 4, make_entry(2'd0, 12'h555, 2'd0, 3'd3, 3'd3));
    s.taken = 2'b11;
    set_slot_dirs(s, 0, 1, 0, 1, 0);
    set_slot_dirs(s, 1, 0, 0, 0, 0);
    check(s, r);
    expect_true(r.spared == 2'b01 && r.allocating == 2'b10, "reference: slot 1 allocates");
    expect_true(alloc_attempt_u2 && tage_wr_valid_u2 == 7'b0001010, "slot 1 attempt");
    expect_true(dut_entry(2) == own_entry(s, 2, 2'd2, 3'd4, 3'd5), "T2 both counters up, u up");
    expect_true(dut_entry(4) == own_entry(s, 4, 2'd0, 3'd4, 3'd3), "T4 from slot 1");

    // The other way round: slot 0 allocates, slot 1 is spared
    set_slot_dirs(s, 0, 0, 0, 0, 0);
    set_slot_dirs(s, 1, 1, 0, 1, 0);
    check(s, r);
    expect_true(r.spared == 2'b10 && r.allocating == 2'b01, "reference: slot 0 allocates");
    expect_true(alloc_attempt_u2 && dut_entry(4) == own_entry(s, 4, 2'd0, 3'd3, 3'd4),
                "T4 from slot 0");

    // Both spared
    set_slot_dirs(s, 0, 1, 0, 1, 0);
    check(s, r);
    expect_true(!alloc_attempt_u2 && tage_wr_valid_u2 == 7'b0000010, "two spared slots");
  endtask

  task automatic test_qualify();
    stim_t   s;
    result_t r;

    // A mispredicting slot 0 that does not train for each reason in turn
    s = quiet_one_slot();
    set_snap_entry(s, 2, make_entry(2'd0, 12'h555, 2'd0, 3'd3, 3'd3));
    s.taken = 2'b01;
    set_slot_dirs(s, 0, 0, 0, 0, 0);
    check(s, r);
    expect_true(alloc_attempt_u2, "baseline attempt");

    s.resolved = 2'b00;
    check(s, r);
    expect_true(!alloc_attempt_u2 && tage_wr_valid_u2 == 0, "unresolved slot trained");
    s.resolved = 2'b01;

    s.valid = 0;
    check(s, r);
    expect_true(!alloc_attempt_u2, "invalid block trained");
    s.valid = 1;

    s.cut_valid = 1;
    s.cut_incl = 0;
    s.cut_offset = 4'd2;
    check(s, r);
    expect_true(!alloc_attempt_u2, "slot at an exclusive cut trained");
    s.cut_incl = 1;
    check(s, r);
    expect_true(alloc_attempt_u2, "slot at an inclusive cut did not train");
    s.cut_offset = 4'd1;
    check(s, r);
    expect_true(!alloc_attempt_u2, "slot past the cut trained");
    s.cut_valid = 0;

    set_block_slot(s, 0, 1, 0, HC_TYPE_JUMP, 4'd2);
    check(s, r);
    expect_true(!alloc_attempt_u2, "jump slot trained");
    set_block_slot(s, 0, 0, 0, HC_TYPE_COND, 4'd2);
    check(s, r);
    expect_true(!alloc_attempt_u2, "invalid slot trained");

    // Block slot 1 decides by its own physical slot
    s = quiet();
    s.resolved = 2'b10;
    set_block_slot(s, 1, 1, 0, HC_TYPE_COND, 4'd7);
    set_block_slot(s, 0, 1, 1, HC_TYPE_RET, 4'd12);
    s.taken = 2'b10;
    set_slot_dirs(s, 1, 0, 0, 0, 0);
    set_snap_entry(s, 5, make_entry(2'd0, 12'h555, 2'd0, 3'd3, 3'd3));
    check(s, r);
    expect_true(alloc_attempt_u2 && dut_entry(5) == own_entry(s, 5, 2'd0, 3'd3, 3'd4),
                "slot 1 on physical slot 0");
  endtask

  // ----------------------------------------------------------------------
  // Random vectors
  // ----------------------------------------------------------------------

  function automatic bit [2:0] random_counter();
    if (chance(30)) return chance(50) ? 3'd0 : 3'd7;
    return rnd_below(8);
  endfunction

  function automatic bit [21:0] random_entry(stim_t s, int t);
    bit [ 1:0] tid = s.tid;
    bit [11:0] tag = snap_tag(s, t);
    bit [ 1:0] u = chance(45) ? 2'd0 : rnd_below(4);
    if (chance(30)) tag = rnd_below(4096);
    else if (chance(10)) tag = tag ^ (12'h1 << rnd_below(12));
    if (chance(15)) tid = rnd_below(4);
    return make_entry(tid, tag, u, random_counter(), random_counter());
  endfunction

  function automatic stim_t random_stim();
    stim_t s;
    bit [479:0] fill;
    for (int w = 0; w < 480; w += 16) fill[w+:16] = rnd();
    s.snap = fill[475:0];
    s.valid = !chance(5);
    s.tid = rnd_below(4);
    s.resolved = chance(70) ? 2'b11 : rnd_below(4);
    s.taken = rnd_below(4);
    s.cut_valid = chance(40);
    s.cut_offset = rnd_below(16);
    s.cut_incl = chance(50);
    s.lfsr = rnd();
    for (int t = 0; t < 4; t++) begin
      s.usealt[4*t+:4] = chance(25) ? (chance(50) ? 4'd0 : 4'd15) : rnd_below(16);
    end
    s.snap[HC_SN_TAGE_EN_BIT] = !chance(8);
    s.snap[HC_SN_PROV_LSB+:3] = chance(10) ? 3'd7 : rnd_below(8);
    for (int t = 1; t <= 7; t++) set_snap_entry(s, t, random_entry(s, t));
    s.recent_hit = 0;
    for (int w = 0; w < 160; w += 16) fill[w+:16] = rnd();
    s.recent = fill[153:0];
    for (int t = 1; t <= 7; t++) if (chance(30)) set_recent(s, t, random_entry(s, t));
    for (int b = 0; b < 2; b++) begin
      set_block_slot(s, b, !chance(10), b == 0 ? chance(50) : !s.snap[HC_SN_PHYS_LSB] ^ chance(5),
                     chance(85) ? HC_TYPE_COND : rnd_below(6), rnd_below(16));
      set_slot_dirs(s, b, chance(50), chance(50), chance(40), chance(50));
    end
    return s;
  endfunction

  task automatic test_random(int count);
    int attempts = 0;
    int allocations = 0;
    int both_allocating = 0;
    int decays = 0;
    int decay_then_allocate = 0;
    int provider_steps = 0;
    int usealt_writes = 0;
    int spared = 0;
    int writes = 0;
    for (int n = 0; n < count; n++) begin
      stim_t   s = random_stim();
      result_t r;
      check(s, r);
      attempts += r.attempt;
      allocations += (r.allocated != 0);
      both_allocating += (r.allocating == 2'b11);
      decays += (r.decayed != 0);
      decay_then_allocate += (r.decayed[0] && r.allocating[1]);
      provider_steps += (r.provider_trained == 2'b11);
      usealt_writes += r.usealt_wr;
      spared += (r.spared != 0);
      writes += (r.wr_valid != 0);
    end
    $display(
        "random: %0d vectors, %0d with writes, %0d attempts, %0d allocating, %0d on both slots",
        count, writes, attempts, allocations, both_allocating);
    $display("random: %0d wearing down, %0d then allocating, %0d provider steps on both slots",
             decays, decay_then_allocate, provider_steps);
    $display("random: %0d use-alternate writes, %0d spared by a right new provider", usealt_writes,
             spared);
    // The rule mix must be reached or the comparison means little.
    expect_true(writes > count / 4 && attempts > count / 10 && allocations > count / 20,
                "random mix too thin for writes or allocations");
    expect_true(
        both_allocating > 0 && decay_then_allocate > 0 && decays > 0 && provider_steps > 0
                && usealt_writes > 0 && spared > 0,
        "random mix missed a rule");
  endtask

  // ----------------------------------------------------------------------
  // Main
  // ----------------------------------------------------------------------

  initial begin
    string test;
    int seed;
    int count;
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("count=%d", count)) count = 20000;
    rng_state = 64'h9E3779B97F4A7C15 ^ longint'(seed);
    current   = test;

    case (test)
      "quiet": test_quiet();
      "provider": test_provider();
      "provider_gone": test_provider_gone();
      "useful": test_useful();
      "usealt": test_usealt();
      "allocate": test_allocate();
      "decay": test_decay();
      "two_slots": test_two_slots();
      "tage_off": test_tage_off();
      "top_provider": test_top_provider();
      "new_provider": test_new_provider();
      "qualify": test_qualify();
      "random": test_random(count);
      default: fail($sformatf("unknown test %s", test));
    endcase

    if (vectors == 0) fail("no vector checked");
    $display("RESULT %s seed %0d: %0d vectors, %0d errors, %s", test, seed, vectors, errors,
             errors == 0 ? "PASS" : "FAIL");
    $finish;
  end

endmodule
