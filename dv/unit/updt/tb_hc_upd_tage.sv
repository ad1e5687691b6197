// hc_upd_tage unit testbench
module tb_hc_upd_tage;

  `include "hc_params.vh"

  // Model rules and random packets
  import "DPI-C" function void updt_expect(
    input bit [475:0] snap,
    input int valid,
    input int tid,
    input int resolved,
    input int taken,
    input int cut_valid,
    input int cut_offset,
    input int cut_incl,
    input int lfsr,
    input int usealt_ctr,
    input int recent_hit,
    input bit [153:0] recent_entry,
    output int wr_valid,
    output bit [153:0] wr_entry,
    output bit [153:0] wr_mask,
    output int usealt_next,
    output int attempt,
    output int bim_step,
    output int bim_care,
    input int count
  );
  import "DPI-C" function void updt_seed(input int seed);
  import "DPI-C" function void updt_draw(
    output bit [475:0] snap,
    output int valid,
    output int tid,
    output int resolved,
    output int taken,
    output int cut_valid,
    output int cut_offset,
    output int cut_incl,
    output int lfsr,
    output int usealt_ctr,
    output int recent_hit,
    output bit [153:0] recent_entry
  );
  import "DPI-C" function int updt_events();
  import "DPI-C" function longint updt_event(input int index);
  import "DPI-C" function string updt_event_name(input int index);

  localparam integer TABLES = HC_TAGE_TABLES;
  localparam integer ENTRY_W = HC_TAGE_ENTRY_W;
  localparam integer IDX_W = HC_TAGE_IDX_W;
  localparam [21:0] FULL = 22'h3FFFFF;
  localparam [21:0] CTR0 = 22'h000007;
  localparam [21:0] CTR1 = 22'h000038;
  localparam [21:0] USEFUL = 22'h0000C0;

  // u2 inputs
  logic                        train_valid;
  logic [                 1:0] train_tid;
  logic [       HC_SNAP_W-1:0] snap;
  logic [                 1:0] resolved;
  logic [                 1:0] taken;
  logic                        cut_valid;
  logic [                 3:0] cut_offset;
  logic                        cut_incl;
  logic [                15:0] lfsr;
  logic [                15:0] usealt_ctr;
  logic [          TABLES-1:0] recent_hit;
  logic [  TABLES*ENTRY_W-1:0] recent_entry;

  // Outputs
  wire  [    TABLES*IDX_W-1:0] tage_idx;
  wire  [          TABLES-1:0] wr_valid;
  wire  [  TABLES*ENTRY_W-1:0] wr_entry;
  wire  [  TABLES*ENTRY_W-1:0] wr_mask;
  wire                         usealt_wr;
  wire  [                 3:0] usealt_value;
  wire                         alloc_attempt;
  wire                         bim_step_en;

  hc_upd_tage dut (
      .train_valid_u2     (train_valid),
      .train_tid_u2       (train_tid),
      .train_snap_u2      (snap),
      .train_resolved_u2  (resolved),
      .train_taken_u2     (taken),
      .train_cut_valid_u2 (cut_valid),
      .train_cut_offset_u2(cut_offset),
      .train_cut_incl_u2  (cut_incl),
      .lfsr_u2            (lfsr),
      .usealt_ctr         (usealt_ctr),
      .tage_idx_u2        (tage_idx),
      .recent_hit_u2      (recent_hit),
      .recent_entry_u2    (recent_entry),
      .tage_wr_valid_u2   (wr_valid),
      .tage_wr_entry_u2   (wr_entry),
      .tage_wr_mask_u2    (wr_mask),
      .usealt_wr_u2       (usealt_wr),
      .usealt_value_u2    (usealt_value),
      .alloc_attempt_u2   (alloc_attempt),
      .bim_step_en_u2     (bim_step_en)
  );

  string test_name;
  string case_name;
  integer cases = 0;
  integer errors = 0;
  integer hand_checks = 0;

  // Expected values of the current case
  int exp_valid;
  bit [TABLES*ENTRY_W-1:0] exp_entry;
  bit [TABLES*ENTRY_W-1:0] exp_mask;
  int exp_usealt;
  int exp_attempt;
  int exp_bim;
  int exp_bim_care;

  function automatic [21:0] te(input integer ctr0, input integer ctr1, input integer useful,
                               input integer tag, input integer tid);
    te = {tid[1:0], tag[11:0], useful[1:0], ctr1[2:0], ctr0[2:0]};
  endfunction

  function automatic [11:0] table_tag(input integer table_number);
    table_tag = 12'h5A0 + 12'(table_number * 17);
  endfunction

  function automatic [10:0] table_index(input integer table_number);
    table_index = 11'(table_number * 'h123 + 1);
  endfunction

  // An entry that holds the table's tag and the block's thread
  function automatic [21:0] own(input integer table_number, input integer ctr0,
                                input integer ctr1, input integer useful);
    own = te(ctr0, ctr1, useful, table_tag(table_number), train_tid);
  endfunction

  function automatic [21:0] snap_entry(input integer table_number);
    snap_entry = snap[HC_SN_TENT_LSB+(table_number-1)*ENTRY_W+:ENTRY_W];
  endfunction

  function automatic [21:0] out_entry(input integer table_number);
    out_entry = wr_entry[(table_number-1)*ENTRY_W+:ENTRY_W];
  endfunction

  function automatic [21:0] out_mask(input integer table_number);
    out_mask = wr_mask[(table_number-1)*ENTRY_W+:ENTRY_W];
  endfunction

  function automatic [3:0] thread_usealt();
    thread_usealt = usealt_ctr[train_tid*4+:4];
  endfunction

  // Case setup
  // Every case starts from thread 1, TAGE_EN set, one resolved not-taken
  // conditional block slot at offset 2 in physical slot 0, no provider, no
  // recent records, the initial entry in every table and a thread counter of 8.
  task automatic begin_case(input string name);
    case_name = name;
    train_valid = 1'b1;
    train_tid = 2'd1;
    snap = '0;
    resolved = 2'b01;
    taken = 2'b00;
    cut_valid = 1'b0;
    cut_offset = 4'd0;
    cut_incl = 1'b0;
    lfsr = 16'h0000;
    usealt_ctr = 16'h8888;
    recent_hit = '0;
    recent_entry = '0;
    snap[HC_SN_HIT_BIT] = 1'b1;
    snap[HC_SN_ENTRY_LSB+HC_BTB_VALID_BIT] = 1'b1;
    snap[HC_SN_ENTRY_LSB+HC_BTB_TID_LSB+:2] = 2'd1;
    snap[HC_SN_START_LSB+:47] = 47'h0000_1234_5680 >> 1;
    snap[HC_SN_TAGE_EN_BIT] = 1'b1;
    for (int t = 1; t <= TABLES; t++) begin
      snap[HC_SN_TIDX_LSB+(t-1)*IDX_W+:IDX_W] = table_index(t);
      snap[HC_SN_TTAG_LSB+(t-1)*HC_TAGE_TAG_W+:HC_TAGE_TAG_W] = table_tag(t);
      snap[HC_SN_TENT_LSB+(t-1)*ENTRY_W+:ENTRY_W] = HC_TE_INIT;
    end
    slot(0, 0, 2, HC_TYPE_COND);
  endtask

  // Block slot i in physical slot phys
  task automatic slot(input integer i, input integer phys, input integer offset,
                      input logic [2:0] branch_type);
    integer lsb;
    lsb = HC_SN_ENTRY_LSB + (phys == 0 ? HC_BTB_SLOT0_LSB : HC_BTB_SLOT1_LSB);
    snap[lsb+HC_SLOT_VALID_BIT] = 1'b1;
    snap[lsb+HC_SLOT_OFF_LSB+:4] = offset[3:0];
    snap[lsb+HC_SLOT_TYPE_LSB+:3] = branch_type;
    snap[HC_SN_SVALID_LSB+i] = 1'b1;
    snap[HC_SN_PHYS_LSB+i] = phys[0];
  endtask

  task automatic entry(input integer table_number, input logic [21:0] value);
    snap[HC_SN_TENT_LSB+(table_number-1)*ENTRY_W+:ENTRY_W] = value;
  endtask

  task automatic record(input integer table_number, input logic [21:0] value);
    recent_hit[table_number-1] = 1'b1;
    recent_entry[(table_number-1)*ENTRY_W+:ENTRY_W] = value;
  endtask

  // Provider and alternate, with the hit vector they imply
  task automatic lookup(input integer provider, input integer alternate);
    logic [6:0] hits;
    hits = '0;
    if (provider != 0) hits[provider-1] = 1'b1;
    if (alternate != 0) hits[alternate-1] = 1'b1;
    snap[HC_SN_THIT_LSB+:7] = hits;
    snap[HC_SN_PROV_LSB+:3] = provider[2:0];
    snap[HC_SN_ALT_LSB+:3] = alternate[2:0];
  endtask

  task automatic dirs(input integer i, input bit provider_dir, input bit alternate_dir,
                      input bit provider_new, input bit final_dir);
    snap[HC_SN_PDIR_LSB+i] = provider_dir;
    snap[HC_SN_ADIR_LSB+i] = alternate_dir;
    snap[HC_SN_NEWP_LSB+i] = provider_new;
    snap[HC_SN_FDIR_LSB+i] = final_dir;
  endtask

  task automatic set_usealt(input integer value);
    usealt_ctr[train_tid*4+:4] = value[3:0];
  endtask

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) begin
      $display("ERROR %s %s: %s", test_name, case_name, what);
      $display("  valid %0d tid %0d resolved %b taken %b cut %0d/%0d/%0d lfsr %h usealt %h",
               train_valid, train_tid, resolved, taken, cut_valid, cut_offset, cut_incl, lfsr,
               usealt_ctr);
      $display("  recent %b %h", recent_hit, recent_entry);
      $display("  snap %h", snap);
    end
  endtask

  // Compare every output with the model's training rules
  task automatic evaluate();
    logic [3:0] usealt_seen;
    #1;
    cases++;
    updt_expect(snap, int'(train_valid), int'(train_tid), int'(resolved), int'(taken),
                int'(cut_valid), int'(cut_offset), int'(cut_incl), int'(lfsr), int'(usealt_ctr),
                int'(recent_hit), recent_entry, exp_valid, exp_entry, exp_mask, exp_usealt,
                exp_attempt, exp_bim, exp_bim_care, test_name == "random" ? 1 : 0);

    for (int t = 1; t <= TABLES; t++) begin
      if (tage_idx[(t-1)*IDX_W+:IDX_W] != snap[HC_SN_TIDX_LSB+(t-1)*IDX_W+:IDX_W]) begin
        fail($sformatf("T%0d lookup index %h, snapshot index %h", t,
                       tage_idx[(t-1)*IDX_W+:IDX_W], snap[HC_SN_TIDX_LSB+(t-1)*IDX_W+:IDX_W]));
      end
      if (wr_valid[t-1] != exp_valid[t-1]) begin
        fail($sformatf("T%0d write valid %0d, model %0d (model entry %h mask %h)", t,
                       wr_valid[t-1], exp_valid[t-1], exp_entry[(t-1)*ENTRY_W+:ENTRY_W],
                       exp_mask[(t-1)*ENTRY_W+:ENTRY_W]));
      end else if (exp_valid[t-1] && (out_entry(t) != exp_entry[(t-1)*ENTRY_W+:ENTRY_W] ||
                                      out_mask(t) != exp_mask[(t-1)*ENTRY_W+:ENTRY_W])) begin
        fail($sformatf("T%0d write entry %h mask %h, model entry %h mask %h", t, out_entry(t),
                       out_mask(t), exp_entry[(t-1)*ENTRY_W+:ENTRY_W],
                       exp_mask[(t-1)*ENTRY_W+:ENTRY_W]));
      end
    end

    // A write of the unchanged value is allowed, so the counter is compared
    // as hc_upd will hold it after the cycle.
    usealt_seen = usealt_wr ? usealt_value : thread_usealt();
    if (int'(usealt_seen) != exp_usealt) begin
      fail($sformatf("use-alternate counter becomes %0d (write %0d), model %0d", usealt_seen,
                     usealt_wr, exp_usealt));
    end
    if (!train_valid && usealt_wr) fail("use-alternate write without a block");
    if (int'(alloc_attempt) != exp_attempt) begin
      fail($sformatf("allocation attempt %0d, model %0d", alloc_attempt, exp_attempt));
    end
    if (exp_bim_care != 0 && int'(bim_step_en) != exp_bim) begin
      fail($sformatf("bimodal step enable %0d, model %0d", bim_step_en, exp_bim));
    end
  endtask

  // Checks written from the rule of each directed case
  task automatic expect_write(input integer table_number, input logic [21:0] value,
                              input logic [21:0] mask);
    hand_checks++;
    if (!wr_valid[table_number-1]) begin
      fail($sformatf("T%0d not written, rule says entry %h mask %h", table_number, value, mask));
    end else if (out_entry(table_number) != value || out_mask(table_number) != mask) begin
      fail($sformatf("T%0d write entry %h mask %h, rule says entry %h mask %h", table_number,
                     out_entry(table_number), out_mask(table_number), value, mask));
    end
  endtask

  task automatic expect_writes(input logic [6:0] tables);
    hand_checks++;
    if (wr_valid != tables) fail($sformatf("tables written %b, rule says %b", wr_valid, tables));
  endtask

  task automatic expect_usealt(input integer value);
    logic [3:0] usealt_seen;
    hand_checks++;
    usealt_seen = usealt_wr ? usealt_value : thread_usealt();
    if (usealt_seen != value[3:0]) begin
      fail($sformatf("use-alternate counter becomes %0d, rule says %0d", usealt_seen, value));
    end
  endtask

  task automatic expect_attempt(input bit value);
    hand_checks++;
    if (alloc_attempt != value) begin
      fail($sformatf("allocation attempt %0d, rule says %0d", alloc_attempt, value));
    end
  endtask

  task automatic expect_bim(input bit value);
    hand_checks++;
    if (bim_step_en != value) begin
      fail($sformatf("bimodal step enable %0d, rule says %0d", bim_step_en, value));
    end
  endtask

  // Provider counter and useful bits
  task automatic test_provider();
    begin_case("counter up");
    lookup(3, 1);
    entry(3, own(3, 5, 2, 1));
    dirs(0, 1, 1, 0, 1);
    taken = 2'b01;
    evaluate();
    expect_writes(7'b0000100);
    expect_write(3, own(3, 6, 2, 1), CTR0);
    expect_usealt(8);
    expect_attempt(0);
    expect_bim(0);

    begin_case("counter down, physical slot 1");
    slot(0, 1, 5, HC_TYPE_COND);
    snap[HC_SN_ENTRY_LSB+HC_BTB_SLOT0_LSB+HC_SLOT_VALID_BIT] = 1'b0;
    lookup(4, 0);
    entry(4, own(4, 6, 4, 2));
    dirs(0, 0, 0, 0, 0);
    evaluate();
    expect_writes(7'b0001000);
    expect_write(4, own(4, 6, 3, 2), CTR1);

    begin_case("counter saturates at 7");
    lookup(2, 0);
    entry(2, own(2, 7, 0, 1));
    dirs(0, 1, 1, 0, 1);
    taken = 2'b01;
    evaluate();
    expect_writes(7'b0000000);
    expect_attempt(0);

    begin_case("counter saturates at 0");
    lookup(5, 2);
    entry(5, own(5, 0, 7, 2));
    dirs(0, 0, 0, 0, 0);
    evaluate();
    expect_writes(7'b0000000);

    begin_case("useful up, provider right");
    lookup(6, 3);
    entry(6, own(6, 2, 3, 1));
    dirs(0, 0, 1, 0, 0);
    evaluate();
    expect_writes(7'b0100000);
    expect_write(6, own(6, 1, 3, 2), CTR0 | USEFUL);
    expect_usealt(8);

    begin_case("useful down, provider wrong");
    lookup(6, 3);
    entry(6, own(6, 5, 3, 2));
    dirs(0, 1, 0, 0, 1);
    lfsr = 16'h0004;
    evaluate();
    expect_write(6, own(6, 4, 3, 1), CTR0 | USEFUL);
    expect_attempt(1);

    begin_case("useful saturates at 3");
    lookup(1, 0);
    entry(1, own(1, 2, 3, 3));
    dirs(0, 0, 1, 0, 0);
    evaluate();
    expect_writes(7'b0000001);
    expect_write(1, own(1, 1, 3, 3), CTR0);

    begin_case("useful saturates at 0");
    lookup(7, 4);
    entry(7, own(7, 4, 3, 0));
    dirs(0, 1, 0, 0, 1);
    evaluate();
    expect_writes(7'b1000000);
    expect_write(7, own(7, 3, 3, 0), CTR0);
    expect_attempt(0);

    begin_case("directions equal, useful kept");
    lookup(4, 2);
    entry(4, own(4, 3, 3, 2));
    dirs(0, 0, 0, 0, 0);
    taken = 2'b01;
    lfsr = 16'h0000;
    entry(5, te(3, 3, 1, 0, 0));
    entry(6, te(3, 3, 1, 0, 0));
    entry(7, te(3, 3, 1, 0, 0));
    evaluate();
    expect_write(4, own(4, 4, 3, 2), CTR0);
    expect_attempt(1);
  endtask

  // Provider gone from its row
  task automatic test_skip();
    begin_case("snapshot entry with another tag");
    lookup(3, 0);
    entry(3, te(2, 2, 1, table_tag(3) ^ 12'h001, 1));
    dirs(0, 1, 0, 1, 1);
    evaluate();
    expect_writes(7'b0001000);
    expect_write(4, te(3, 3, 0, table_tag(4), 1), FULL);
    expect_usealt(8);
    expect_attempt(1);

    begin_case("snapshot entry of another thread");
    lookup(2, 1);
    entry(2, te(5, 5, 2, table_tag(2), 2));
    dirs(0, 1, 0, 0, 1);
    taken = 2'b01;
    evaluate();
    expect_writes(7'b0000000);
    expect_usealt(8);
    expect_attempt(0);

    begin_case("record with another tag replaces the provider");
    lookup(5, 2);
    entry(5, own(5, 4, 4, 0));
    record(5, te(6, 1, 2, table_tag(5) + 1, 1));
    dirs(0, 1, 0, 1, 0);
    taken = 2'b01;
    evaluate();
    expect_writes(7'b0000000);
    expect_usealt(8);
    expect_attempt(0);

    begin_case("record with the provider's tag, snapshot without");
    lookup(5, 0);
    entry(5, te(0, 0, 0, 0, 0));
    record(5, own(5, 4, 6, 1));
    dirs(0, 1, 0, 0, 1);
    taken = 2'b01;
    evaluate();
    expect_writes(7'b0010000);
    expect_write(5, own(5, 5, 6, 2), CTR0 | USEFUL);
  endtask

  // Use-alternate counter
  task automatic test_usealt();
    begin_case("new provider, alternate right");
    lookup(2, 1);
    entry(2, own(2, 4, 3, 0));
    dirs(0, 1, 0, 1, 0);
    usealt_ctr = 16'h3A57;
    evaluate();
    expect_write(2, own(2, 3, 3, 0), CTR0);
    expect_usealt(6);
    expect_attempt(0);

    begin_case("new provider, alternate wrong");
    lookup(2, 1);
    entry(2, own(2, 3, 3, 0));
    dirs(0, 0, 1, 1, 1);
    set_usealt(9);
    lfsr = 16'hFFFF;
    evaluate();
    expect_write(2, own(2, 2, 3, 1), CTR0 | USEFUL);
    expect_usealt(8);
    expect_attempt(0);

    begin_case("counter saturates at 15");
    train_tid = 2'd3;
    lookup(1, 0);
    entry(1, own(1, 3, 3, 0));
    dirs(0, 0, 1, 1, 1);
    taken = 2'b01;
    usealt_ctr = 16'hF000;
    evaluate();
    expect_usealt(15);
    expect_write(1, own(1, 4, 3, 0), CTR0);

    begin_case("counter saturates at 0");
    train_tid = 2'd0;
    lookup(1, 0);
    entry(1, own(1, 4, 3, 0));
    dirs(0, 1, 0, 1, 1);
    taken = 2'b01;
    usealt_ctr = 16'hFFF0;
    evaluate();
    expect_usealt(0);

    begin_case("provider not new");
    lookup(3, 2);
    entry(3, own(3, 4, 3, 1));
    dirs(0, 1, 0, 0, 1);
    evaluate();
    expect_usealt(8);

    begin_case("directions equal");
    lookup(3, 2);
    entry(3, own(3, 4, 3, 0));
    dirs(0, 1, 1, 1, 1);
    evaluate();
    expect_usealt(8);
    expect_write(3, own(3, 3, 3, 0), CTR0);

    begin_case("provider gone");
    lookup(3, 2);
    entry(3, te(4, 3, 0, table_tag(3), 0));
    dirs(0, 1, 0, 1, 0);
    set_usealt(12);
    evaluate();
    expect_usealt(12);
    expect_writes(7'b0000000);
    expect_attempt(0);

    begin_case("no provider");
    lookup(0, 0);
    dirs(0, 1, 1, 0, 1);
    set_usealt(12);
    taken = 2'b00;
    entry(1, te(3, 3, 1, 0, 0));
    entry(2, te(3, 3, 1, 0, 0));
    entry(3, te(3, 3, 2, 0, 0));
    entry(4, te(3, 3, 3, 0, 0));
    entry(5, te(3, 3, 1, 0, 0));
    entry(6, te(3, 3, 1, 0, 0));
    entry(7, te(3, 3, 1, 0, 0));
    evaluate();
    expect_usealt(12);
    expect_bim(1);
  endtask

  // Allocation choice
  task automatic test_allocate();
    begin_case("no provider, lowest");
    lookup(0, 0);
    dirs(0, 1, 1, 0, 1);
    lfsr = 16'hFFFB;
    evaluate();
    expect_writes(7'b0000001);
    expect_write(1, te(3, 3, 0, table_tag(1), 1), FULL);
    expect_attempt(1);
    expect_bim(1);

    begin_case("no provider, second lowest");
    lookup(0, 0);
    dirs(0, 0, 0, 0, 0);
    taken = 2'b01;
    lfsr = 16'h0004;
    evaluate();
    expect_writes(7'b0000010);
    expect_write(2, te(4, 3, 0, table_tag(2), 1), FULL);
    expect_attempt(1);

    begin_case("physical slot 1, taken");
    slot(0, 1, 7, HC_TYPE_COND);
    snap[HC_SN_ENTRY_LSB+HC_BTB_SLOT0_LSB+HC_SLOT_VALID_BIT] = 1'b0;
    lookup(2, 0);
    entry(2, own(2, 1, 1, 2));
    entry(3, te(0, 0, 3, 0, 0));
    entry(4, te(7, 7, 0, 12'hFFF, 3));
    entry(5, te(1, 2, 1, 0, 0));
    entry(6, te(1, 2, 0, 0, 0));
    dirs(0, 0, 1, 0, 0);
    taken = 2'b01;
    lfsr = 16'h0000;
    evaluate();
    expect_writes(7'b0001010);
    expect_write(2, own(2, 1, 2, 1), CTR1 | USEFUL);
    expect_write(4, te(3, 4, 0, table_tag(4), 1), FULL);

    begin_case("candidates T5 and T7, lfsr[2] clear");
    lookup(3, 1);
    entry(3, own(3, 3, 3, 1));
    entry(4, te(3, 3, 2, 0, 0));
    entry(5, te(1, 6, 0, 9, 2));
    entry(6, te(3, 3, 1, 0, 0));
    entry(7, te(3, 3, 0, 0, 0));
    dirs(0, 0, 0, 0, 0);
    taken = 2'b01;
    lfsr = 16'hFFFB;
    evaluate();
    expect_writes(7'b0010100);
    expect_write(3, own(3, 4, 3, 1), CTR0);
    expect_write(5, te(4, 3, 0, table_tag(5), 1), FULL);
    expect_attempt(1);
    expect_bim(0);

    begin_case("candidates T5 and T7, lfsr[2] set");
    lookup(3, 1);
    entry(3, own(3, 3, 3, 1));
    entry(4, te(3, 3, 2, 0, 0));
    entry(5, te(1, 6, 0, 9, 2));
    entry(6, te(3, 3, 1, 0, 0));
    entry(7, te(3, 3, 0, 0, 0));
    dirs(0, 0, 0, 0, 0);
    taken = 2'b01;
    lfsr = 16'h0004;
    evaluate();
    expect_writes(7'b1000100);
    expect_write(7, te(4, 3, 0, table_tag(7), 1), FULL);

    begin_case("one candidate, lfsr[2] set");
    lookup(4, 2);
    entry(4, own(4, 4, 3, 3));
    entry(5, te(3, 3, 1, 0, 0));
    entry(6, te(3, 3, 0, 0, 0));
    entry(7, te(3, 3, 2, 0, 0));
    dirs(0, 1, 0, 0, 1);
    lfsr = 16'h0004;
    evaluate();
    expect_writes(7'b0101000);
    expect_write(4, own(4, 3, 3, 2), CTR0 | USEFUL);
    expect_write(6, te(3, 3, 0, table_tag(6), 1), FULL);

    begin_case("provider T6, only T7");
    lookup(6, 0);
    entry(6, own(6, 4, 3, 1));
    dirs(0, 1, 1, 0, 1);
    lfsr = 16'h0004;
    evaluate();
    expect_writes(7'b1100000);
    expect_write(7, te(3, 3, 0, table_tag(7), 1), FULL);

    begin_case("provider T7, no attempt");
    lookup(7, 0);
    entry(7, own(7, 4, 3, 1));
    dirs(0, 1, 1, 0, 1);
    evaluate();
    expect_writes(7'b1000000);
    expect_attempt(0);

    begin_case("allocation equal to the base entry");
    train_tid = 2'd0;
    lookup(0, 0);
    entry(1, te(3, 3, 0, table_tag(1), 0));
    dirs(0, 1, 1, 0, 1);
    evaluate();
    expect_writes(7'b0000001);
    expect_write(1, te(3, 3, 0, table_tag(1), 0), FULL);

    begin_case("final right, no attempt");
    lookup(0, 0);
    dirs(0, 0, 0, 0, 0);
    evaluate();
    expect_writes(7'b0000000);
    expect_attempt(0);
  endtask

  // A right new provider that lost to the use-alternate choice
  task automatic test_exception();
    begin_case("new provider right, final wrong");
    lookup(2, 0);
    entry(2, own(2, 4, 3, 0));
    dirs(0, 1, 0, 1, 0);
    taken = 2'b01;
    set_usealt(10);
    evaluate();
    expect_writes(7'b0000010);
    expect_write(2, own(2, 5, 3, 1), CTR0 | USEFUL);
    expect_usealt(9);
    expect_attempt(0);

    begin_case("new provider right, provider gone");
    lookup(2, 0);
    entry(2, own(2, 4, 3, 0));
    record(2, te(4, 3, 0, table_tag(2), 3));
    dirs(0, 1, 0, 1, 0);
    taken = 2'b01;
    set_usealt(10);
    evaluate();
    expect_writes(7'b0000000);
    expect_usealt(10);
    expect_attempt(0);

    begin_case("new provider wrong, final wrong");
    lookup(2, 1);
    entry(2, own(2, 3, 3, 0));
    dirs(0, 0, 0, 1, 0);
    taken = 2'b01;
    evaluate();
    expect_writes(7'b0000110);
    expect_write(2, own(2, 4, 3, 0), CTR0);
    expect_write(3, te(4, 3, 0, table_tag(3), 1), FULL);
    expect_attempt(1);

    begin_case("provider right but not new, final wrong");
    lookup(2, 0);
    entry(2, own(2, 5, 3, 1));
    dirs(0, 1, 0, 0, 0);
    taken = 2'b01;
    evaluate();
    expect_writes(7'b0000110);
    expect_write(2, own(2, 6, 3, 2), CTR0 | USEFUL);
    expect_attempt(1);

    begin_case("new provider right, provider T7");
    lookup(7, 0);
    entry(7, own(7, 4, 3, 0));
    dirs(0, 1, 0, 1, 0);
    taken = 2'b01;
    evaluate();
    expect_attempt(0);
  endtask

  // No candidate above the provider
  task automatic test_decay();
    begin_case("no provider, every table");
    lookup(0, 0);
    for (int t = 1; t <= TABLES; t++) entry(t, te(t % 8, 3, 1 + t % 3, 0, 0));
    dirs(0, 1, 1, 0, 1);
    evaluate();
    expect_writes(7'b1111111);
    for (int t = 1; t <= TABLES; t++) expect_write(t, te(t % 8, 3, t % 3, 0, 0), USEFUL);
    expect_attempt(1);

    begin_case("above provider T4 only");
    lookup(4, 1);
    for (int t = 1; t <= TABLES; t++) entry(t, te(3, 3, 2, 0, 0));
    entry(4, own(4, 2, 3, 2));
    dirs(0, 0, 1, 0, 0);
    taken = 2'b01;
    evaluate();
    expect_writes(7'b1111000);
    expect_write(4, own(4, 3, 3, 1), CTR0 | USEFUL);
    expect_write(5, te(3, 3, 1, 0, 0), USEFUL);
    expect_write(6, te(3, 3, 1, 0, 0), USEFUL);
    expect_write(7, te(3, 3, 1, 0, 0), USEFUL);
    expect_attempt(1);

    begin_case("records are decayed, not the snapshot");
    lookup(5, 0);
    entry(5, own(5, 0, 0, 3));
    entry(6, te(1, 1, 0, 0, 0));
    entry(7, te(1, 1, 0, 0, 0));
    record(6, te(2, 5, 3, 12'h777, 2));
    record(7, te(6, 1, 1, 12'h123, 0));
    dirs(0, 0, 0, 0, 0);
    taken = 2'b01;
    evaluate();
    expect_writes(7'b1110000);
    expect_write(5, own(5, 1, 0, 3), CTR0);
    expect_write(6, te(2, 5, 2, 12'h777, 2), USEFUL);
    expect_write(7, te(6, 1, 0, 12'h123, 0), USEFUL);
  endtask

  // Masks and the recent-row start value
  task automatic test_masks();
    begin_case("record is the base of every field");
    lookup(3, 0);
    entry(3, own(3, 1, 1, 1));
    record(3, own(3, 6, 2, 2));
    record(1, te(7, 7, 3, 12'hABC, 3));
    dirs(0, 1, 0, 0, 1);
    taken = 2'b01;
    evaluate();
    expect_writes(7'b0000100);
    expect_write(3, own(3, 7, 2, 3), CTR0 | USEFUL);

    begin_case("record makes a candidate");
    lookup(1, 0);
    entry(1, own(1, 4, 3, 1));
    for (int t = 2; t <= TABLES; t++) entry(t, te(3, 3, 1, 0, 0));
    record(5, te(2, 2, 0, 12'h0F0, 0));
    dirs(0, 1, 1, 0, 1);
    evaluate();
    expect_writes(7'b0010001);
    expect_write(1, own(1, 3, 3, 1), CTR0);
    expect_write(5, te(3, 3, 0, table_tag(5), 1), FULL);

    begin_case("record removes a candidate");
    lookup(1, 0);
    entry(1, own(1, 4, 3, 1));
    for (int t = 2; t <= TABLES; t++) entry(t, te(3, 3, 1, 0, 0));
    entry(5, te(3, 3, 0, 0, 0));
    record(5, te(3, 3, 2, 0, 0));
    dirs(0, 1, 1, 0, 1);
    evaluate();
    expect_writes(7'b1111111);
    expect_write(5, te(3, 3, 1, 0, 0), USEFUL);
    expect_write(2, te(3, 3, 0, 0, 0), USEFUL);

    begin_case("useful up then down, not written");
    slot(1, 1, 9, HC_TYPE_COND);
    resolved = 2'b11;
    taken = 2'b10;
    lookup(4, 2);
    entry(4, own(4, 3, 4, 1));
    dirs(0, 0, 1, 0, 0);
    dirs(1, 0, 1, 0, 0);
    for (int t = 5; t <= TABLES; t++) entry(t, te(3, 3, 2, 0, 0));
    evaluate();
    expect_writes(7'b1111000);
    expect_write(4, own(4, 2, 5, 1), CTR0 | CTR1);
    expect_write(5, te(3, 3, 1, 0, 0), USEFUL);

    begin_case("counters moved both ways");
    slot(1, 1, 9, HC_TYPE_COND);
    resolved = 2'b11;
    taken = 2'b01;
    lookup(4, 0);
    entry(4, own(4, 3, 4, 1));
    dirs(0, 0, 0, 0, 0);
    dirs(1, 1, 1, 0, 1);
    lfsr = 16'h0004;
    for (int t = 5; t <= TABLES; t++) entry(t, te(3, 3, 2, 0, 0));
    entry(6, te(3, 3, 0, 0, 0));
    evaluate();
    expect_writes(7'b0101000);
    expect_write(4, own(4, 4, 3, 1), CTR0 | CTR1);
    expect_write(6, te(3, 3, 0, table_tag(6), 1), FULL);
  endtask

  // Two block slots, slot 1 on what slot 0 left
  task automatic test_two_slots();
    begin_case("slot 1 allocates over slot 0's entry");
    slot(0, 1, 3, HC_TYPE_COND);
    slot(1, 0, 12, HC_TYPE_COND);
    snap[HC_SN_ENTRY_LSB+HC_BTB_SLOT1_LSB+HC_SLOT_OFF_LSB+:4] = 4'd3;
    resolved = 2'b11;
    taken = 2'b11;
    lookup(5, 0);
    entry(5, own(5, 3, 3, 2));
    entry(6, te(3, 3, 0, 0, 0));
    entry(7, te(3, 3, 1, 0, 0));
    dirs(0, 0, 0, 0, 0);
    dirs(1, 0, 0, 0, 0);
    evaluate();
    expect_writes(7'b0110000);
    expect_write(5, own(5, 4, 4, 2), CTR0 | CTR1);
    expect_write(6, te(4, 3, 0, table_tag(6), 1), FULL);
    expect_attempt(1);

    begin_case("slot 0 decays, slot 1 allocates");
    slot(1, 1, 6, HC_TYPE_COND);
    resolved = 2'b11;
    taken = 2'b10;
    lookup(0, 0);
    for (int t = 1; t <= TABLES; t++) entry(t, te(3, 3, 2, 0, 0));
    entry(3, te(3, 3, 1, 0, 0));
    entry(6, te(3, 3, 1, 0, 0));
    dirs(0, 1, 1, 0, 1);
    dirs(1, 0, 0, 0, 0);
    lfsr = 16'h0004;
    evaluate();
    expect_writes(7'b1111111);
    expect_write(3, te(3, 3, 0, 0, 0), USEFUL);
    expect_write(6, te(3, 4, 0, table_tag(6), 1), FULL);
    expect_write(1, te(3, 3, 1, 0, 0), USEFUL);
    expect_attempt(1);

    begin_case("use-alternate steps twice");
    slot(1, 1, 6, HC_TYPE_COND);
    resolved = 2'b11;
    taken = 2'b11;
    lookup(2, 1);
    entry(2, own(2, 3, 4, 0));
    dirs(0, 0, 1, 1, 1);
    dirs(1, 1, 0, 1, 0);
    set_usealt(14);
    evaluate();
    expect_usealt(14);
    expect_write(2, own(2, 4, 5, 1), CTR0 | CTR1 | USEFUL);
    expect_attempt(0);

    begin_case("useful and use-alternate return, slot 1 allocates");
    slot(1, 1, 6, HC_TYPE_COND);
    resolved = 2'b11;
    taken = 2'b01;
    lookup(1, 0);
    entry(1, own(1, 4, 4, 0));
    dirs(0, 1, 0, 1, 0);
    dirs(1, 1, 0, 1, 1);
    set_usealt(15);
    evaluate();
    expect_usealt(15);
    expect_write(1, own(1, 5, 3, 0), CTR0 | CTR1);
    expect_write(2, te(3, 3, 0, table_tag(2), 1), FULL);
    expect_attempt(1);
    expect_writes(7'b0000011);
  endtask

  // Which slots train
  task automatic test_qualify();
    begin_case("unresolved slot");
    lookup(2, 0);
    entry(2, own(2, 4, 4, 1));
    dirs(0, 1, 0, 0, 1);
    resolved = 2'b00;
    evaluate();
    expect_writes(7'b0000000);
    expect_attempt(0);

    begin_case("non-conditional slot");
    slot(0, 0, 2, HC_TYPE_JUMP);
    lookup(2, 0);
    entry(2, own(2, 4, 4, 1));
    evaluate();
    expect_writes(7'b0000000);
    expect_attempt(0);

    begin_case("inclusive cut at the slot");
    slot(0, 0, 4, HC_TYPE_COND);
    cut_valid = 1'b1;
    cut_offset = 4'd4;
    cut_incl = 1'b1;
    lookup(2, 0);
    entry(2, own(2, 4, 4, 1));
    dirs(0, 1, 0, 0, 1);
    evaluate();
    expect_writes(7'b0000110);

    begin_case("exclusive cut at the slot");
    slot(0, 0, 4, HC_TYPE_COND);
    cut_valid = 1'b1;
    cut_offset = 4'd4;
    cut_incl = 1'b0;
    lookup(2, 0);
    entry(2, own(2, 4, 4, 1));
    dirs(0, 1, 0, 0, 1);
    evaluate();
    expect_writes(7'b0000000);
    expect_attempt(0);

    begin_case("slot 1 outside the cut");
    slot(1, 1, 11, HC_TYPE_COND);
    resolved = 2'b11;
    taken = 2'b11;
    cut_valid = 1'b1;
    cut_offset = 4'd10;
    cut_incl = 1'b1;
    lookup(2, 0);
    entry(2, own(2, 4, 4, 1));
    dirs(0, 1, 1, 0, 1);
    dirs(1, 0, 0, 0, 0);
    evaluate();
    expect_write(2, own(2, 5, 4, 1), CTR0);
    expect_writes(7'b0000010);

    begin_case("slot 1 only, slot 0 a jump");
    slot(0, 0, 1, HC_TYPE_CALL);
    slot(1, 1, 8, HC_TYPE_COND);
    resolved = 2'b11;
    taken = 2'b11;
    lookup(2, 0);
    entry(2, own(2, 4, 4, 1));
    dirs(1, 1, 1, 0, 1);
    evaluate();
    expect_writes(7'b0000010);
    expect_write(2, own(2, 4, 5, 1), CTR1);

    begin_case("no block slot");
    snap[HC_SN_SVALID_LSB+:2] = 2'b00;
    lookup(2, 0);
    entry(2, own(2, 4, 4, 1));
    dirs(0, 1, 0, 0, 0);
    evaluate();
    expect_writes(7'b0000000);
    expect_attempt(0);

    begin_case("TAGE_EN clear");
    snap[HC_SN_TAGE_EN_BIT] = 1'b0;
    lookup(2, 0);
    entry(2, own(2, 4, 4, 0));
    dirs(0, 1, 0, 1, 0);
    taken = 2'b01;
    evaluate();
    expect_writes(7'b0000000);
    expect_usealt(8);
    expect_attempt(0);
    expect_bim(1);

    begin_case("no block in u2");
    train_valid = 1'b0;
    lookup(0, 0);
    dirs(0, 0, 0, 0, 1);
    evaluate();
    expect_writes(7'b0000000);
    expect_attempt(0);
    expect_usealt(8);

    begin_case("thread selects its own counter");
    train_tid = 2'd2;
    lookup(3, 0);
    entry(3, own(3, 4, 4, 0));
    dirs(0, 1, 0, 1, 0);
    taken = 2'b01;
    usealt_ctr = 16'h1F05;
    evaluate();
    expect_usealt(14);
  endtask

  task automatic test_random(input integer seed, input integer count);
    int valid_draw, tid_draw, resolved_draw, taken_draw, cut_valid_draw, cut_offset_draw;
    int cut_incl_draw, lfsr_draw, usealt_draw, recent_draw;
    bit [HC_SNAP_W-1:0] snap_draw;
    bit [TABLES*ENTRY_W-1:0] recent_entry_draw;
    updt_seed(seed);
    for (int n = 0; n < count; n++) begin
      updt_draw(snap_draw, valid_draw, tid_draw, resolved_draw, taken_draw, cut_valid_draw,
                cut_offset_draw, cut_incl_draw, lfsr_draw, usealt_draw, recent_draw,
                recent_entry_draw);
      case_name = $sformatf("packet %0d", n);
      snap = snap_draw;
      train_valid = valid_draw[0];
      train_tid = tid_draw[1:0];
      resolved = resolved_draw[1:0];
      taken = taken_draw[1:0];
      cut_valid = cut_valid_draw[0];
      cut_offset = cut_offset_draw[3:0];
      cut_incl = cut_incl_draw[0];
      lfsr = lfsr_draw[15:0];
      usealt_ctr = usealt_draw[15:0];
      recent_hit = recent_draw[6:0];
      recent_entry = recent_entry_draw;
      evaluate();
      if (errors > 20) break;
    end

    // Every rule must have been met in the expected packets
    for (int index = 0; index < updt_events(); index++) begin
      $display("event %s %0d", updt_event_name(index), updt_event(index));
      if (updt_event(index) == 0) begin
        errors++;
        $display("ERROR random: event %s never met", updt_event_name(index));
      end
    end
  endtask

  initial begin
    integer seed;
    integer count;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("count=%d", count)) count = 20000;

    case (test_name)
      "provider": test_provider();
      "skip": test_skip();
      "usealt": test_usealt();
      "allocate": test_allocate();
      "exception": test_exception();
      "decay": test_decay();
      "masks": test_masks();
      "two_slots": test_two_slots();
      "qualify": test_qualify();
      "random": test_random(seed, count);
      default: begin
        $display("ERROR unknown test %s", test_name);
        errors++;
      end
    endcase

    if (cases == 0) begin
      $display("ERROR %s ran no case", test_name);
      errors++;
    end
    $display("%0d cases, %0d rule checks, %0d errors", cases, hand_checks, errors);
    $display("RESULT %s %s", test_name, errors == 0 ? "PASS" : "FAIL");
    $finish;
  end

endmodule
