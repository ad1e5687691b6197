// Unit testbench of hc_upd
module tb_hc_upd;

  `include "hc_params.vh"

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUT
  logic         train_valid_u2;
  logic [  1:0] train_tid_u2;
  logic [  4:0] train_count_u2;
  logic [138:0] train_snap_u2;
  logic [  1:0] train_resolved_u2;
  logic [  1:0] train_taken_u2;
  logic         train_cut_valid_u2;
  logic [  3:0] train_cut_offset_u2;
  logic         train_cut_incl_u2;
  logic         train_rec_valid_u2;
  logic [ 57:0] train_rec_u2;
  logic         btb_rd_en_s0;
  logic [  9:0] btb_rd_row_s0;
  logic         bim_rd_en_s0;
  logic [  8:0] bim_rd_row_s0;
  wire  [  3:0] btb_wr_en;
  wire  [  9:0] btb_wr_row;
  wire  [ 76:0] btb_wr_data;
  wire  [ 76:0] btb_wr_mask;
  wire          bim_wr_en;
  wire  [  8:0] bim_wr_row;
  wire  [ 63:0] bim_wr_data;
  wire  [ 63:0] bim_wr_mask;
  wire          sweep_busy;
  wire          stat_valid;
  wire  [  1:0] stat_tid;
  wire  [  4:0] stat_instr;
  wire  [  1:0] stat_cond;
  wire          stat_misp;
  wire          pkt_enqueue;
  wire          pkt_drop;
  wire  [  6:0] tage_wr_en;
  wire  [ 69:0] tage_wr_row;
  wire  [307:0] tage_wr_data;
  wire  [307:0] tage_wr_mask;
  wire  [  6:0] tage_wr_age;
  wire          age_busy;
  wire  [ 15:0] usealt_ctr;
  wire          grant_stall;
  wire          wait_blocked;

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
      .ctrl_age_en        (1'b0),
      .age_period         (HC_AGE_PERIOD_RESET),
      .tage_rd_en_s1      (1'b0),
      .tage_rd_row_s1     (70'd0),
      .tage_wr_en         (tage_wr_en),
      .tage_wr_row        (tage_wr_row),
      .tage_wr_data       (tage_wr_data),
      .tage_wr_mask       (tage_wr_mask),
      .tage_wr_age        (tage_wr_age),
      .age_busy           (age_busy),
      .usealt_ctr         (usealt_ctr),
      .grant_stall        (grant_stall),
      .wait_blocked       (wait_blocked),
      .btb_rd_en_s0       (btb_rd_en_s0),
      .btb_rd_row_s0      (btb_rd_row_s0),
      .bim_rd_en_s0       (bim_rd_en_s0),
      .bim_rd_row_s0      (bim_rd_row_s0),
      .btb_wr_en          (btb_wr_en),
      .btb_wr_row         (btb_wr_row),
      .btb_wr_data        (btb_wr_data),
      .btb_wr_mask        (btb_wr_mask),
      .bim_wr_en          (bim_wr_en),
      .bim_wr_row         (bim_wr_row),
      .bim_wr_data        (bim_wr_data),
      .bim_wr_mask        (bim_wr_mask),
      .sweep_busy         (sweep_busy),
      .stat_valid         (stat_valid),
      .stat_tid           (stat_tid),
      .stat_instr         (stat_instr),
      .stat_cond          (stat_cond),
      .stat_misp          (stat_misp),
      .pkt_enqueue        (pkt_enqueue),
      .pkt_drop           (pkt_drop)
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
  longint cycle = 0;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  function automatic void expect_true(bit condition, string message);
    if (!condition) fail(message);
  endfunction

  // ----------------------------------------------------------------------
  // Reference of the training rules
  // ----------------------------------------------------------------------

  typedef struct {
    bit [9:0]  set;
    bit [1:0]  way;
    bit [76:0] entry;
  } btb_record_t;

  typedef struct {
    bit [12:0] index;
    bit [3:0]  entry;
  } bim_record_t;

  typedef struct {
    bit        btb;
    bit        alloc;
    bit [1:0]  way;
    bit [9:0]  set;
    bit [76:0] entry;
    bit [76:0] mask;
    bit        bim;
    bit [12:0] index;
    bit [3:0]  bim_entry;
    bit [1:0]  changed;
  } packet_t;

  typedef struct {
    packet_t pkt;
    bit      btb_left;
    bit      bim_left;
  } queued_t;

  typedef struct {
    bit         valid;
    bit [1:0]   tid;
    bit [4:0]   count;
    bit [138:0] snap;
    bit [1:0]   resolved;
    bit [1:0]   taken;
    bit         cut_valid;
    bit [3:0]   cut_offset;
    bit         cut_incl;
    bit         rec_valid;
    bit [57:0]  rec;
  } train_t;

  btb_record_t        btb_records    [$];
  bim_record_t        bim_records    [$];
  queued_t            wbuf           [$];
  packet_t            stage_u3;
  bit                 stage_u3_valid;
  bit          [15:0] ref_lfsr;
  int                 sweep_cycle;

  function automatic bit [15:0] lfsr_next(bit [15:0] value);
    return (value >> 1) ^ (value[0] ? 16'hB400 : 16'h0000);
  endfunction

  function automatic void ref_reset();
    btb_records.delete();
    bim_records.delete();
    wbuf.delete();
    stage_u3_valid = 0;
    ref_lfsr = 16'hACE1;
    sweep_cycle = 0;
  endfunction

  // Field helpers
  function automatic bit [30:0] slot_of(bit [76:0] entry, int index);
    return index == 0 ? entry[30:0] : entry[61:31];
  endfunction

  function automatic bit [3:0] slot_offset(bit [30:0] slot);
    return slot[29:26];
  endfunction

  function automatic bit [2:0] slot_type(bit [30:0] slot);
    return slot[25:23];
  endfunction

  function automatic bit [47:0] rebuilt_target(bit [30:0] slot, bit [47:0] pc);
    bit [26:0] region = pc[47:21];
    case (slot[21:20])
      2'b01:   region = region + 1;
      2'b11:   region = region - 1;
      default: region = region;
    endcase
    return {region, slot[19:0], 1'b0};
  endfunction

  function automatic bit [9:0] set_of(bit [47:0] pc, bit [1:0] tid);
    return pc[14:5] ^ {tid, 8'b0};
  endfunction

  function automatic bit [11:0] tag_of(bit [47:0] pc);
    return pc[26:15] ^ pc[38:27];
  endfunction

  function automatic bit [12:0] bim_index_of(bit [47:0] pc, bit [1:0] tid);
    return {pc[15:5] ^ pc[26:16], tid};
  endfunction

  function automatic bit [1:0] step_counter(bit [1:0] value, bit up);
    if (up) return value == 3 ? 3 : value + 1;
    return value == 0 ? 0 : value - 1;
  endfunction

  // Packet and statistics of one retired block
  function automatic packet_t ref_packet(train_t t, output bit [1:0] cond_count, output bit misp);
    packet_t        pkt;
    bit      [47:0] pc = {t.snap[138:92], 1'b0};
    bit             hit = t.snap[0];
    bit      [ 1:0] hit_way = t.snap[2:1];
    bit      [ 3:0] valids = t.snap[6:3];
    bit      [76:0] snap_entry = t.snap[83:7];
    bit      [ 3:0] snap_bim = t.snap[87:84];
    bit      [ 1:0] phys = t.snap[89:88];
    bit      [ 1:0] svalid = t.snap[91:90];
    bit      [ 9:0] set = set_of(pc, t.tid);
    bit      [11:0] tag = tag_of(pc);
    bit      [12:0] index = bim_index_of(pc, t.tid);
    bit      [ 1:0] kind = t.rec[1:0];
    bit      [ 3:0] offset = t.rec[5:2];
    bit      [ 2:0] rtype = t.rec[8:6];
    bit             rvc = t.rec[9];
    bit             rtaken = t.rec[10];
    bit      [47:0] target = {t.rec[57:11], 1'b0};
    bit             mispredict = t.rec_valid && kind == 2'd0;
    bit             notbranch = t.rec_valid && kind == 2'd3;
    bit      [26:0] diff = target[47:21] - pc[47:21];
    bit             storable = diff == 0 || diff == 1 || diff == 27'h7FFFFFF;
    bit      [30:0] fresh = {1'b1, offset, rtype, rvc, diff[1:0], target[20:1]};
    bit      [76:0] view                                                        [4];
    bit             view_valid                                                  [4];
    bit             view_known                                                  [4];
    int             window = -1;
    int             at_slot = -1;
    int             new_slot = -1;
    bit      [ 3:0] base;
    bit      [ 3:0] next;

    pkt = '{default: 0};

    // BTB view, newest record first
    for (int w = 0; w < 4; w++) begin
      view_known[w] = 0;
      foreach (btb_records[i]) begin
        if (!view_known[w] && btb_records[i].set == set && btb_records[i].way == w) begin
          view[w] = btb_records[i].entry;
          view_known[w] = 1;
        end
      end
      if (!view_known[w] && hit && hit_way == w) begin
        view[w] = snap_entry;
        view_known[w] = 1;
      end
      view_valid[w] = view_known[w] ? view[w][76] : valids[w];
    end

    for (int w = 3; w >= 0; w--) begin
      if (view_known[w] && view[w][76] && view[w][75:74] == t.tid && view[w][73:62] == tag)
        window = w;
    end

    if (window >= 0) begin
      for (int s = 1; s >= 0; s--) begin
        bit [30:0] slot = slot_of(view[window], s);
        if (slot[30] && slot_offset(slot) == offset) at_slot = s;
      end
    end

    // BTB rule
    if (notbranch && at_slot >= 0) begin
      pkt.btb = 1;
      pkt.way = window;
      pkt.entry = view[window];
      pkt.entry[31*at_slot+30] = 0;
      pkt.mask[31*at_slot+30] = 1;
    end else if (mispredict && at_slot >= 0) begin
      bit [30:0] slot = slot_of(view[window], at_slot);
      bit kind_differs = slot_type(slot) != rtype || slot[22] != rvc;
      bit differs = kind_differs || (rtaken && rebuilt_target(slot, pc) != target);
      if (differs && !rtaken) begin
        pkt.btb   = 1;
        pkt.way   = window;
        pkt.entry = view[window];
        for (int b = 22; b < 26; b++) begin
          pkt.entry[31*at_slot+b] = fresh[b];
          pkt.mask[31*at_slot+b]  = 1;
        end
      end else if (differs) begin
        pkt.btb   = 1;
        pkt.way   = window;
        pkt.entry = view[window];
        if (storable) begin
          for (int b = 0; b < 26; b++) begin
            pkt.entry[31*at_slot+b] = fresh[b];
            pkt.mask[31*at_slot+b]  = 1;
          end
        end else begin
          pkt.entry[31*at_slot+30] = 0;
          pkt.mask[31*at_slot+30]  = 1;
        end
      end
    end else if (mispredict && rtaken && window >= 0 && storable) begin
      bit [30:0] slot0 = slot_of(view[window], 0);
      bit [30:0] slot1 = slot_of(view[window], 1);
      if (!slot0[30]) new_slot = 0;
      else if (!slot1[30]) new_slot = 1;
      else new_slot = slot_offset(slot0) > slot_offset(slot1) ? 0 : 1;
      pkt.btb   = 1;
      pkt.way   = window;
      pkt.entry = view[window];
      for (int b = 0; b < 31; b++) begin
        pkt.entry[31*new_slot+b] = fresh[b];
        pkt.mask[31*new_slot+b]  = 1;
      end
    end else if (mispredict && rtaken && window < 0 && storable) begin
      int victim = -1;
      for (int w = 3; w >= 0; w--) if (!view_valid[w]) victim = w;
      if (victim < 0) victim = ref_lfsr[1:0];
      new_slot  = 0;
      pkt.btb   = 1;
      pkt.alloc = 1;
      pkt.way   = victim;
      pkt.entry = {1'b1, t.tid, tag, 31'b0, fresh};
      pkt.mask  = '1;
    end
    pkt.set = set;

    // Bimodal rule
    base = snap_bim;
    for (int i = bim_records.size() - 1; i >= 0; i--) begin
      if (bim_records[i].index == index) base = bim_records[i].entry;
    end
    next = base;
    cond_count = 0;
    for (int i = 0; i < 2; i++) begin
      bit [30:0] slot = slot_of(snap_entry, phys[i]);
      bit in_cut = !t.cut_valid || (t.cut_incl ? slot_offset(
          slot
      ) <= t.cut_offset : slot_offset(
          slot
      ) < t.cut_offset);
      if (svalid[i] && slot_type(slot) == 3'd0 && t.resolved[i] && in_cut) begin
        next[2*phys[i]+:2] = step_counter(base[2*phys[i]+:2], t.taken[i]);
        cond_count++;
      end
    end
    if (new_slot >= 0 && rtype == 3'd0) next[2*new_slot+:2] = 2'b10;
    pkt.index = index;
    pkt.bim_entry = next;
    pkt.changed[0] = next[1:0] != base[1:0];
    pkt.changed[1] = next[3:2] != base[3:2];
    pkt.bim = pkt.changed != 0;

    // Statistics
    misp = mispredict && rtype == 3'd0;
    if (misp) begin
      bit seen = 0;
      for (int i = 0; i < 2; i++) begin
        if (svalid[i] && slot_offset(slot_of(snap_entry, phys[i])) == offset) seen = 1;
      end
      if (!seen) cond_count++;
    end
    return pkt;
  endfunction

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

  btb_write_t        btb_log    [  $];
  bim_write_t        bim_log    [  $];
  longint            enqueue_log[  $];
  longint            drop_log   [  $];

  // Shadow tables written from the DUT ports
  bit         [76:0] btb_mem    [  4] [1024];
  bit         [63:0] bim_mem    [512];

  // One cycle of the reference, compared with the DUT outputs
  train_t            current;
  bit                debug = 0;

  task automatic ref_cycle();
    bit [3:0] e_btb_en = 0;
    bit [9:0] e_btb_row = 0;
    bit [76:0] e_btb_data = 0;
    bit [76:0] e_btb_mask = 0;
    bit e_bim_en = 0;
    bit [8:0] e_bim_row = 0;
    bit [63:0] e_bim_data = 0;
    bit [63:0] e_bim_mask = 0;
    bit e_busy;
    bit e_enqueue = 0;
    bit e_drop = 0;

    if (!rst_n) begin
      expect_true(sweep_busy === 1'b1, "sweep_busy low in reset");
      return;
    end

    // Sweep
    e_busy = sweep_cycle < 1024;
    if (e_busy) begin
      e_btb_en   = 4'hF;
      e_btb_row  = sweep_cycle[9:0];
      e_btb_mask = '1;
      e_bim_en   = sweep_cycle < 512;
      e_bim_row  = sweep_cycle[8:0];
      e_bim_data = 64'h5555_5555_5555_5555;
      e_bim_mask = '1;
    end

    // Buffer decision on the occupancy at the start of the cycle
    if (stage_u3_valid) begin
      if (wbuf.size() < 4) e_enqueue = 1;
      else e_drop = 1;
    end

    // Oldest packet writes
    if (!e_busy && wbuf.size() > 0) begin
      packet_t head = wbuf[0].pkt;
      if (wbuf[0].btb_left && !(btb_rd_en_s0 && btb_rd_row_s0 == head.set)) begin
        e_btb_en = 4'b0001 << head.way;
        e_btb_row = head.set;
        e_btb_data = head.entry;
        e_btb_mask = head.mask;
        wbuf[0].btb_left = 0;
      end
      if (wbuf[0].bim_left && !(bim_rd_en_s0 && bim_rd_row_s0 == head.index[12:4])) begin
        e_bim_en = 1;
        e_bim_row = head.index[12:4];
        e_bim_data = 64'(head.bim_entry) << (4 * head.index[3:0]);
        e_bim_mask = 64'({{2{head.changed[1]}}, {2{head.changed[0]}}}) << (4 * head.index[3:0]);
        wbuf[0].bim_left = 0;
      end
      if (!wbuf[0].btb_left && !wbuf[0].bim_left) void'(wbuf.pop_front());
    end

    // Accepted packet becomes the newest record
    if (e_enqueue) begin
      wbuf.push_back('{pkt: stage_u3, btb_left: stage_u3.btb, bim_left: stage_u3.bim});
      if (stage_u3.btb) begin
        btb_records.push_front('{set: stage_u3.set, way: stage_u3.way, entry: stage_u3.entry});
        if (btb_records.size() > 8) void'(btb_records.pop_back());
      end
      if (stage_u3.bim) begin
        bim_records.push_front('{index: stage_u3.index, entry: stage_u3.bim_entry});
        if (bim_records.size() > 8) void'(bim_records.pop_back());
      end
    end

    // u2 packet and statistics
    stage_u3_valid = 0;
    expect_true(stat_valid === current.valid, "stat_valid");
    if (current.valid) begin
      bit [1:0] cond_count;
      bit misp;
      stage_u3 = ref_packet(current, cond_count, misp);
      stage_u3_valid = stage_u3.btb || stage_u3.bim;
      if (stage_u3.alloc) ref_lfsr = lfsr_next(ref_lfsr);
      if (debug) begin
        $display(
            "%0d packet btb %b way %0d set %0d mask %h alloc %b bim %b index %0d entry %h lfsr %h",
            cycle, stage_u3.btb, stage_u3.way, stage_u3.set, stage_u3.mask, stage_u3.alloc,
            stage_u3.bim, stage_u3.index, stage_u3.bim_entry, ref_lfsr);
      end
      expect_true(stat_tid === current.tid, "stat_tid");
      expect_true(stat_instr === current.count, "stat_instr");
      if (stat_cond !== cond_count)
        fail($sformatf("stat_cond %0d, expected %0d", stat_cond, cond_count));
      expect_true(stat_misp === misp, "stat_misp");
    end

    // Ports
    expect_true(sweep_busy === e_busy, "sweep_busy");
    if (pkt_enqueue !== e_enqueue || pkt_drop !== e_drop) begin
      fail($sformatf("enqueue/drop %b%b, expected %b%b", pkt_enqueue, pkt_drop, e_enqueue, e_drop));
    end
    if (btb_wr_en !== e_btb_en) begin
      fail($sformatf("btb_wr_en %b, expected %b", btb_wr_en, e_btb_en));
    end else if (e_btb_en != 0) begin
      if (btb_wr_row !== e_btb_row || btb_wr_mask !== e_btb_mask || (btb_wr_data & e_btb_mask) !== (e_btb_data & e_btb_mask)) begin
        fail($sformatf(
             "BTB write row %0d data %h mask %h, expected row %0d data %h mask %h",
             btb_wr_row,
             btb_wr_data,
             btb_wr_mask,
             e_btb_row,
             e_btb_data,
             e_btb_mask
             ));
      end
    end
    if (bim_wr_en !== e_bim_en) begin
      fail($sformatf("bim_wr_en %b, expected %b", bim_wr_en, e_bim_en));
    end else if (e_bim_en) begin
      if (bim_wr_row !== e_bim_row || bim_wr_mask !== e_bim_mask || (bim_wr_data & e_bim_mask) !== (e_bim_data & e_bim_mask)) begin
        fail($sformatf(
             "bimodal write row %0d data %h mask %h, expected row %0d data %h mask %h",
             bim_wr_row,
             bim_wr_data,
             bim_wr_mask,
             e_bim_row,
             e_bim_data,
             e_bim_mask
             ));
      end
    end

    // Logs and shadow tables
    if (!e_busy && btb_wr_en != 0)
      btb_log.push_back('{cycle, btb_wr_en, btb_wr_row, btb_wr_data, btb_wr_mask});
    if (!e_busy && bim_wr_en) bim_log.push_back('{cycle, bim_wr_row, bim_wr_data, bim_wr_mask});
    if (pkt_enqueue) enqueue_log.push_back(cycle);
    if (pkt_drop) drop_log.push_back(cycle);
    for (int w = 0; w < 4; w++) begin
      if (btb_wr_en[w])
        btb_mem[w][btb_wr_row] = (btb_mem[w][btb_wr_row] & ~btb_wr_mask) | (btb_wr_data & btb_wr_mask);
    end
    if (bim_wr_en)
      bim_mem[bim_wr_row] = (bim_mem[bim_wr_row] & ~bim_wr_mask) | (bim_wr_data & bim_wr_mask);

    if (e_busy) sweep_cycle++;
  endtask

  // ----------------------------------------------------------------------
  // Stimulus
  // ----------------------------------------------------------------------

  train_t       train_q                                                             [$];
  int           btb_read_mode = 0;  // 0 off, 1 fixed row, 2 random, 3 oldest packet
  int           bim_read_mode = 0;
  bit     [9:0] btb_fixed_row;
  bit     [8:0] bim_fixed_row;
  int           read_percent = 50;
  bit     [9:0] read_rows                                                           [$];

  function automatic bit [30:0] make_slot(bit [3:0] offset, bit [2:0] kind, bit rvc,
                                          bit [1:0] delta, bit [19:0] target);
    return {1'b1, offset, kind, rvc, delta, target};
  endfunction

  function automatic bit [76:0] make_entry(bit [1:0] tid, bit [47:0] pc, bit [30:0] slot1,
                                           bit [30:0] slot0);
    return {1'b1, tid, tag_of(pc), slot1, slot0};
  endfunction

  function automatic bit [138:0] make_snap(bit hit, bit [1:0] way, bit [3:0] valids,
                                           bit [76:0] entry, bit [3:0] bim, bit [1:0] phys,
                                           bit [1:0] svalid, bit [47:0] pc);
    return {pc[47:1], svalid, phys, bim, entry, valids, way, hit};
  endfunction

  function automatic bit [57:0] make_rec(bit [1:0] kind, bit [3:0] offset, bit [2:0] rtype, bit rvc,
                                         bit taken, bit [47:0] pc);
    return {pc[47:1], taken, rvc, rtype, offset, kind};
  endfunction

  function automatic train_t make_train(bit [1:0] tid, bit [138:0] snap);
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

  task automatic drive_inputs();
    train_t t = '{default: 0};
    if (train_q.size() > 0) t = train_q.pop_front();
    current = t;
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

    btb_rd_en_s0 = 0;
    btb_rd_row_s0 = 10'(rnd());
    bim_rd_en_s0 = 0;
    bim_rd_row_s0 = 9'(rnd());
    case (btb_read_mode)
      1: begin
        btb_rd_en_s0  = 1;
        btb_rd_row_s0 = btb_fixed_row;
      end
      2: begin
        btb_rd_en_s0 = chance(read_percent);
        if (read_rows.size() > 0) btb_rd_row_s0 = read_rows[rnd_below(read_rows.size())];
      end
      3: begin
        btb_rd_en_s0 = chance(read_percent);
        if (wbuf.size() > 0 && chance(70)) btb_rd_row_s0 = wbuf[0].pkt.set;
      end
      default: ;
    endcase
    case (bim_read_mode)
      1: begin
        bim_rd_en_s0  = 1;
        bim_rd_row_s0 = bim_fixed_row;
      end
      2: begin
        bim_rd_en_s0 = chance(read_percent);
        if (read_rows.size() > 0) bim_rd_row_s0 = read_rows[rnd_below(read_rows.size())][8:0];
      end
      3: begin
        bim_rd_en_s0 = chance(read_percent);
        if (wbuf.size() > 0 && chance(70)) bim_rd_row_s0 = wbuf[0].pkt.index[12:4];
      end
      default: ;
    endcase
  endtask

  task automatic run_cycles(int count);
    repeat (count) begin
      drive_inputs();
      @(negedge clk);
      ref_cycle();
      @(posedge clk);
      cycle++;
      #1;
    end
  endtask

  task automatic apply_reset(int cycles);
    #2;
    rst_n = 0;
    train_q.delete();
    ref_reset();
    repeat (cycles) begin
      drive_inputs();
      @(negedge clk);
      ref_cycle();
      @(posedge clk);
      cycle++;
    end
    #1;
    rst_n = 1;
  endtask

  task automatic finish_sweep();
    run_cycles(1024);
    expect_true(sweep_busy === 1'b0, "sweep still busy after 1,024 cycles");
  endtask

  task automatic drain();
    int guard = 0;
    while ((train_q.size() > 0 || stage_u3_valid || wbuf.size() > 0) && guard < 2000) begin
      run_cycles(1);
      guard++;
    end
    run_cycles(2);
    expect_true(wbuf.size() == 0, "buffer did not drain");
  endtask

  function automatic void clear_logs();
    btb_log.delete();
    bim_log.delete();
    enqueue_log.delete();
    drop_log.delete();
  endfunction

  // ----------------------------------------------------------------------
  // Directed cases
  // ----------------------------------------------------------------------

  // One conditional branch retired back to back from one stale snapshot
  task automatic test_loop();
    bit [47:0] pc = 48'h0000_1234_5640;
    bit [76:0] entry = make_entry(2, pc, 31'b0, make_slot(4'd6, HC_TYPE_COND, 0, 2'b00, 20'h12340));
    bit [138:0] snap = make_snap(1, 2'd1, 4'b0010, entry, 4'b0100, 2'b00, 2'b01, pc);
    bit [12:0] index = bim_index_of(pc, 2);
    bit [47:0] jump_pc = 48'h0000_0040_0080;
    bit [76:0] jump_entry = make_entry(
        0, jump_pc, 31'b0, make_slot(4'd10, HC_TYPE_JUMP, 0, 2'b00, 20'h00100)
    );
    bit [138:0] jump_snap = make_snap(1, 2'd3, 4'b1000, jump_entry, 4'b0101, 2'b00, 2'b01, jump_pc);

    finish_sweep();
    clear_logs();
    repeat (40) begin
      train_t t = make_train(2, snap);
      t.resolved = 2'b01;
      t.taken = 2'b01;
      train_q.push_back(t);
    end
    drain();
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
      train_t t = with_record(
          make_train(
              0, jump_snap
          ),
          HC_FLUSH_MISPREDICT,
          4'd10,
          HC_TYPE_JUMP,
          0,
          1,
          48'h0000_0040_0400
      );
      train_q.push_back(t);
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
    bit [47:0] pc = 48'h0000_0a00_3020;
    bit [138:0] snap = make_snap(0, 2'd0, 4'b0000, 77'b0, 4'b0101, 2'b00, 2'b00, pc);
    train_t t;

    finish_sweep();
    clear_logs();
    t = with_record(make_train(1, snap), HC_FLUSH_MISPREDICT, 4'd3, HC_TYPE_JUMP, 0, 1,
                    48'h0000_0a00_3100);
    train_q.push_back(t);
    t = with_record(make_train(1, snap), HC_FLUSH_MISPREDICT, 4'd9, HC_TYPE_COND, 1, 1,
                    48'h0000_0a00_2f00);
    train_q.push_back(t);
    t = with_record(make_train(1, snap), HC_FLUSH_MISPREDICT, 4'd12, HC_TYPE_CALL, 0, 1,
                    48'h0000_0a20_0000);
    train_q.push_back(t);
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

  // Victim choice with invalid ways, the LFSR, and records
  task automatic test_alloc();
    bit [15:0] lfsr = 16'hACE1;
    bit [47:0] pc;
    train_t t;

    finish_sweep();
    clear_logs();
    pc = 48'h0000_0000_1000;
    t = with_record(
        make_train(
            0, make_snap(0, 0, 4'b0101, 77'b0, 0, 0, 0, pc)
        ),
        HC_FLUSH_MISPREDICT,
        4'd2,
        HC_TYPE_JUMP,
        0,
        1,
        pc + 48'h200
    );
    train_q.push_back(t);
    for (int k = 0; k < 6; k++) begin
      pc = 48'h0000_0000_2000 + 48'(k * 32);
      t = with_record(
          make_train(
              0, make_snap(0, 0, 4'b1111, 77'b0, 0, 0, 0, pc)
          ),
          HC_FLUSH_MISPREDICT,
          4'd5,
          HC_TYPE_CALL,
          1,
          1,
          pc + 48'h40
      );
      train_q.push_back(t);
    end
    drain();
    expect_true(btb_log.size() == 7, $sformatf(
                "allocation wrote %0d entries, expected 7", btb_log.size()));
    if (btb_log.size() == 7) begin
      expect_true(btb_log[0].en == 4'b0010, "lowest invalid way");
      lfsr = lfsr_next(lfsr);
      for (int k = 0; k < 6; k++) begin
        expect_true(btb_log[k+1].en == (4'b0001 << lfsr[1:0]), $sformatf("LFSR victim %0d", k));
        lfsr = lfsr_next(lfsr);
      end
    end

    // Two windows on one set with stale snapshots: the record makes way 0 valid
    clear_logs();
    pc = 48'h0000_0000_6000;
    t = with_record(
        make_train(
            3, make_snap(0, 0, 4'b0000, 77'b0, 0, 0, 0, pc)
        ),
        HC_FLUSH_MISPREDICT,
        4'd1,
        HC_TYPE_JUMP,
        0,
        1,
        pc + 48'h80
    );
    train_q.push_back(t);
    pc = pc + 48'h0001_0000_8000;
    t = with_record(
        make_train(
            3, make_snap(0, 0, 4'b0000, 77'b0, 0, 0, 0, pc)
        ),
        HC_FLUSH_MISPREDICT,
        4'd1,
        HC_TYPE_JUMP,
        0,
        1,
        pc + 48'h80
    );
    train_q.push_back(t);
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
    bit [138:0] snap = make_snap(1, 2'd2, 4'b0100, entry, 4'b0101, 2'b10, 2'b11, pc);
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
      bit [138:0] s = make_snap(1, 2'd0, 4'b0001, e, 4'b0101, 2'b00, 2'b01, window);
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
            btb_log.size() == 1 && btb_log[0].mask == 77'h3FFFFFF && btb_log[0].data[19:0] == 20'h00300,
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

    // Unstorable insert and allocation write nothing
    clear_logs();
    train_q.push_back(with_record(
                      make_train(1, snap), HC_FLUSH_MISPREDICT, 4'd13, HC_TYPE_JUMP, 0, 1, far));
    t = with_record(
        make_train(
            2, make_snap(0, 0, 4'b0000, 77'b0, 0, 0, 0, pc + 48'h800)
        ),
        HC_FLUSH_MISPREDICT,
        4'd1,
        HC_TYPE_CALL,
        0,
        1,
        far
    );
    train_q.push_back(t);
    t = with_record(
        make_train(
            2, make_snap(0, 0, 4'b0000, 77'b0, 0, 0, 0, pc + 48'h900)
        ),
        HC_FLUSH_MISPREDICT,
        4'd1,
        HC_TYPE_COND,
        0,
        0,
        pc + 48'h904
    );
    train_q.push_back(t);
    drain();
    expect_true(btb_log.size() == 0 && bim_log.size() == 0 && enqueue_log.size() == 0,
                "unstorable and not-taken records write nothing");
  endtask

  // Equal slot offsets: an insert must replace slot 1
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
    bit [138:0] snap = make_snap(1, 2'd1, 4'b0010, entry, 4'b0101, 2'b00, 2'b01, pc);

    finish_sweep();
    clear_logs();
    train_q.push_back(with_record(
                      make_train(3, snap), HC_FLUSH_MISPREDICT, 4'd3, HC_TYPE_JUMP, 0, 1,
                      {pc[47:21], 21'h0500}));
    drain();
    expect_true(btb_log.size() == 1, "insert beside equal offsets writes once");
    if (btb_log.size() > 0) begin
      expect_true(btb_log[0].en == 4'b0010 && btb_log[0].mask == (77'h7FFFFFFF << 31),
                  "insert replaces slot 1 when both slots hold one offset");
      expect_true(btb_log[0].data[61] && btb_log[0].data[60:57] == 4'd3,
                  "inserted slot holds the record offset");
    end
  endtask

  // Buffer full: blocked rows fill it, later packets drop and leave no record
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
    btb_read_mode = 1;
    btb_fixed_row = set_of(base, 0);
    for (int k = 0; k < 4; k++) train_q.push_back(stale_rewrite(base + 48'(k) * 48'h8000, 2'(k)));
    for (int k = 0; k < 3; k++) train_q.push_back(stale_rewrite(other + 48'(k) * 48'h20, 2'd0));
    train_q.push_back(allocation);
    run_cycles(20);
    expect_true(enqueue_log.size() == 4, $sformatf(
                "%0d packets enqueued, expected 4", enqueue_log.size()));
    expect_true(drop_log.size() == 4, $sformatf("%0d packets dropped, expected 4", drop_log.size()
                ));
    expect_true(btb_log.size() == 0, "blocked row was written");

    // Release the row and check order
    btb_read_mode = 0;
    run_cycles(8);
    expect_true(btb_log.size() == 4, "four buffered writes");
    for (int k = 0; k < btb_log.size(); k++) begin
      expect_true(btb_log[k].en == (4'b0001 << k), $sformatf("write %0d in order", k));
      if (k > 0) expect_true(btb_log[k].cycle == btb_log[k-1].cycle + 1, "one write per cycle");
    end

    // Dropped packets retrain from their snapshots, and the dropped allocation still stepped the LFSR
    clear_logs();
    train_q.push_back(allocation);
    for (int k = 0; k < 3; k++) train_q.push_back(stale_rewrite(other + 48'(k) * 48'h20, 2'd0));
    drain();
    expect_true(btb_log.size() == 4 && drop_log.size() == 0, "dropped packets leave no record");
    if (btb_log.size() == 4)
      expect_true(btb_log[0].en == 4'b0001 && btb_log[0].mask == '1, "LFSR stepped once");
  endtask

  // A write waits while s0 reads its row, the other table goes on
  task automatic test_conflict();
    bit [47:0] pc = 48'h0000_0055_0220;
    bit [76:0] entry = make_entry(0, pc, 31'b0, make_slot(4'd2, HC_TYPE_COND, 0, 2'b00, 20'h00400));
    bit [138:0] snap = make_snap(1, 2'd1, 4'b0010, entry, 4'b0101, 2'b00, 2'b01, pc);
    bit [9:0] row = set_of(pc, 0);
    bit [12:0] index = bim_index_of(pc, 0);
    train_t t;

    finish_sweep();

    // BTB row held, bimodal free
    clear_logs();
    btb_read_mode = 1;
    btb_fixed_row = row;
    t = with_record(make_train(0, snap), HC_FLUSH_MISPREDICT, 4'd9, HC_TYPE_COND, 0, 1,
                    pc + 48'h40);
    train_q.push_back(t);
    run_cycles(8);
    expect_true(enqueue_log.size() == 1, "packet enqueued");
    expect_true(bim_log.size() == 1 && btb_log.size() == 0,
                "bimodal goes while the BTB row is read");
    if (enqueue_log.size() == 1 && bim_log.size() == 1)
      expect_true(bim_log[0].cycle == enqueue_log[0] + 1,
                  "bimodal write in the cycle after enqueue");
    btb_read_mode = 0;
    run_cycles(2);
    expect_true(btb_log.size() == 1, "BTB write after the read moves on");

    // Bimodal row held, BTB read of another row
    clear_logs();
    bim_read_mode = 1;
    bim_fixed_row = index[12:4];
    btb_read_mode = 1;
    btb_fixed_row = row + 10'd1;
    t = with_record(make_train(0, snap), HC_FLUSH_MISPREDICT, 4'd13, HC_TYPE_COND, 0, 1,
                    pc + 48'h60);
    t.resolved = 2'b01;
    t.taken = 2'b00;
    train_q.push_back(t);
    run_cycles(10);
    expect_true(btb_log.size() == 1 && bim_log.size() == 0,
                "BTB goes while the bimodal row is read");
    bim_read_mode = 0;
    btb_read_mode = 0;
    run_cycles(2);
    expect_true(bim_log.size() == 1, "bimodal write after the read moves on");
    if (enqueue_log.size() > 0 && btb_log.size() > 0)
      expect_true(btb_log[0].cycle == enqueue_log[0] + 1, "BTB write in the cycle after enqueue");
  endtask

  // Sweep after reset, and reset in mid-traffic
  task automatic test_sweep();
    int busy_cycles = 0;
    int btb_rows = 0;
    int bim_rows = 0;
    bit [47:0] pc = 48'h0000_0077_0040;
    bit [138:0] miss = make_snap(0, 0, 4'b1111, 77'b0, 0, 0, 0, pc);
    train_t t;

    // First sweep
    for (int k = 0; k < 1100; k++) begin
      drive_inputs();
      @(negedge clk);
      if (sweep_busy) begin
        busy_cycles++;
        if (btb_wr_en == 4'hF && btb_wr_row == 10'(k) && btb_wr_mask == '1 && btb_wr_data == 0)
          btb_rows++;
        if (bim_wr_en && bim_wr_row == 9'(k) && bim_wr_data == 64'h5555_5555_5555_5555 && bim_wr_mask == '1)
          bim_rows++;
        if (!bim_wr_en && k < 512) fail("bimodal sweep row missing");
      end else begin
        expect_true(btb_wr_en == 0 && !bim_wr_en, "write after the sweep");
      end
      ref_cycle();
      @(posedge clk);
      cycle++;
      #1;
    end
    expect_true(busy_cycles == 1024, $sformatf("sweep busy for %0d cycles", busy_cycles));
    expect_true(btb_rows == 1024, $sformatf("%0d BTB sweep rows", btb_rows));
    expect_true(bim_rows == 512, $sformatf("%0d bimodal sweep rows", bim_rows));

    // Fill the buffer behind a held row, with an allocation among the packets
    btb_read_mode = 1;
    btb_fixed_row = set_of(pc, 0);
    t = with_record(make_train(0, miss), HC_FLUSH_MISPREDICT, 4'd3, HC_TYPE_JUMP, 0, 1,
                    pc + 48'h100);
    train_q.push_back(t);
    t = with_record(make_train(0, miss), HC_FLUSH_MISPREDICT, 4'd7, HC_TYPE_JUMP, 0, 1,
                    pc + 48'h200);
    train_q.push_back(t);
    run_cycles(6);
    expect_true(enqueue_log.size() > 0, "packets enqueued before reset");

    // Reset in mid-traffic
    clear_logs();
    btb_read_mode = 0;
    apply_reset(3);
    for (int k = 0; k < 1024; k++) begin
      if (k == 0) expect_true(sweep_busy === 1'b1, "sweep restarts after reset");
      run_cycles(1);
    end
    expect_true(btb_log.size() == 0 && bim_log.size() == 0, "old packets wrote after reset");

    // The first retire after the sweep sees no record and the seed LFSR
    t = with_record(make_train(0, miss), HC_FLUSH_MISPREDICT, 4'd7, HC_TYPE_JUMP, 0, 1,
                    pc + 48'h200);
    train_q.push_back(t);
    drain();
    expect_true(btb_log.size() == 1 && btb_log[0].mask == '1 && btb_log[0].en == 4'b0010,
                "allocation after reset uses the seed");
  endtask

  // ----------------------------------------------------------------------
  // Random traffic on a small pool of windows, snapshots read from the tables
  // ----------------------------------------------------------------------

  typedef struct {
    bit [1:0]  tid;
    bit [47:0] pc;
  } window_t;

  window_t pool[$];
  train_t future[$];
  longint due[$];

  function automatic bit [47:0] random_target(bit [47:0] pc);
    bit [47:0] target;
    int pick = rnd_below(100);
    target = {pc[47:21], 20'(rnd()), 1'b0};
    if (pick < 15) target[47:21] = target[47:21] + 1;
    else if (pick < 30) target[47:21] = target[47:21] - 1;
    else if (pick < 38) target[47:21] = target[47:21] + 27'(2 + rnd_below(1000));
    return target;
  endfunction

  function automatic train_t predict(window_t w);
    train_t t = '{default: 0};
    bit [3:0] start = 4'(rnd_below(16));
    bit [47:0] pc = {w.pc[47:5], start, 1'b0};
    bit [9:0] set = set_of(pc, w.tid);
    bit [11:0] tag = tag_of(pc);
    bit [12:0] index = bim_index_of(pc, w.tid);
    bit [3:0] valids;
    int hit_way = -1;
    bit [76:0] entry = {3{32'(rnd())}};
    bit [3:0] bim = 4'(bim_mem[index[12:4]] >> (4 * index[3:0]));
    int order[$];
    int slots = 0;
    bit [1:0] phys = 0;
    bit [1:0] svalid = 0;

    for (int k = 3; k >= 0; k--) begin
      bit [76:0] e = btb_mem[k][set];
      valids[k] = e[76];
      if (e[76] && e[75:74] == w.tid && e[73:62] == tag) hit_way = k;
    end
    if (hit_way >= 0) begin
      entry = btb_mem[hit_way][set];

      // Block slots in offset order, ending at the first taken one
      for (int s = 0; s < 2; s++) begin
        bit [30:0] slot = slot_of(entry, s);
        if (slot[30] && slot_offset(slot) >= start) order.push_back(s);
      end
      if (order.size() == 2) begin
        bit [3:0] off0 = slot_offset(slot_of(entry, order[0]));
        bit [3:0] off1 = slot_offset(slot_of(entry, order[1]));
        if (off0 == off1) void'(order.pop_back());
        else if (off1 < off0) order = '{order[1], order[0]};
      end
      foreach (order[i]) begin
        bit [30:0] slot = slot_of(entry, order[i]);
        bit taken = slot_type(slot) != HC_TYPE_COND || bim[2*order[i]+1];
        phys[slots]   = order[i];
        svalid[slots] = 1;
        slots++;
        if (taken) break;
      end
    end

    t.valid = 1;
    t.tid = w.tid;
    t.count = 5'(rnd_below(17));
    t.snap = make_snap(hit_way >= 0, 2'(hit_way < 0 ? rnd() : hit_way), valids, entry, bim, phys,
                       svalid, pc);
    t.resolved = 2'(rnd()) & svalid;
    if (chance(80)) t.resolved = svalid;
    t.taken = 2'(rnd());

    // Flush record
    case (rnd_below(
        10
    ))
      0, 1, 2, 3: ;
      4, 5, 6, 7: begin
        bit [3:0] offset = (slots > 0 && chance(
            50
        )) ? slot_offset(
            slot_of(entry, phys[rnd_below(slots)])
        ) : 4'(start + rnd_below(
            16 - start
        ));
        bit [2:0] rtype = chance(55) ? HC_TYPE_COND : 3'(rnd_below(6));
        bit taken = rtype != HC_TYPE_COND || chance(60);
        t = with_record(
            t,
            HC_FLUSH_MISPREDICT,
            offset,
            rtype,
            1'(rnd()),
            taken,
            taken ? random_target(
                pc) : pc + 48'h4
        );
      end
      8: begin
        bit [3:0] offset = slots > 0 ? slot_offset(slot_of(entry, phys[rnd_below(slots)])) : start;
        t = with_record(t, HC_FLUSH_NOTBRANCH, offset, 0, 0, 0, pc + 48'h2);
      end
      default: t = with_record(t, HC_FLUSH_REPLAY, 4'(start + rnd_below(16 - start)), 0, 0, 0, pc);
    endcase
    if (chance(10)) begin
      t.cut_valid  = 1'(rnd());
      t.cut_offset = 4'(rnd());
      t.cut_incl   = 1'(rnd());
    end
    return t;
  endfunction

  task automatic test_random(int unsigned seed);
    int retire_percent = 40 + 15 * (seed % 5);
    int delay_limit = 4 + 8 * (seed % 4);
    int base_percent = 20 + 20 * (seed % 3);
    int base_btb_mode = seed % 2 ? 3 : 2;
    int base_bim_mode = seed % 3 ? 3 : 2;

    // Windows: several tags on one set, threads folded onto one set, and strays
    bit [47:0] base = ({16'h0000, 32'(rnd())} & 48'h0000_7FFF_8000) | (48'(rnd() & 32'h7F) << 32);
    pool.delete();
    for (int k = 0; k < 5; k++)
      pool.push_back('{tid: 0, pc: base + 48'(k) * 48'h8000 + 48'h0220});
    for (int k = 1; k < 4; k++)
      pool.push_back('{tid: 2'(k), pc: (base + 48'h0220) ^ (48'(k) << 13)});
    for (int k = 0; k < 4; k++)
      pool.push_back('{tid: 2'(rnd()), pc: {16'h0, 32'(rnd())} & 48'h0000_0FFF_FFE0});
    read_rows.delete();
    foreach (pool[i]) read_rows.push_back(set_of(pool[i].pc, pool[i].tid));
    foreach (pool[i]) read_rows.push_back(10'(bim_index_of(pool[i].pc, pool[i].tid) >> 4));

    for (int w = 0; w < 4; w++) for (int r = 0; r < 1024; r++) btb_mem[w][r] = {3{32'(rnd())}};
    for (int r = 0; r < 512; r++) bim_mem[r] = {2{32'(rnd())}};
    finish_sweep();

    future.delete();
    due.delete();
    for (int n = 0; n < 6000; n++) begin
      // Every 1,000 cycles the reads chase the oldest packet for a while, so the buffer fills
      bit storm = n % 1000 >= 700 && n % 1000 < 850;
      read_percent  = storm ? 95 : base_percent;
      btb_read_mode = storm ? 3 : base_btb_mode;
      bim_read_mode = storm ? 3 : base_bim_mode;
      if (chance(storm ? 90 : retire_percent)) begin
        future.push_back(predict(pool[rnd_below(pool.size())]));
        due.push_back(cycle + 1 + rnd_below(delay_limit));
      end
      if (future.size() > 0 && due[0] <= cycle) begin
        train_q.push_back(future.pop_front());
        void'(due.pop_front());
      end
      if (n == 3000 && seed % 2 == 0) begin
        // Reset in the middle of traffic
        future.delete();
        due.delete();
        apply_reset(2);
        finish_sweep();
      end
      run_cycles(1);
    end
    while (future.size() > 0) begin
      train_q.push_back(future.pop_front());
      void'(due.pop_front());
    end
    btb_read_mode = 0;
    bim_read_mode = 0;
    drain();
    $display("random seed %0d: %0d BTB writes, %0d bimodal writes, %0d enqueued, %0d dropped",
             seed, btb_log.size(), bim_log.size(), enqueue_log.size(), drop_log.size());
    expect_true(btb_log.size() > 50 && bim_log.size() > 50 && enqueue_log.size() > 100,
                "random run wrote too little");
    expect_true(drop_log.size() > 0, "random run never dropped");
  endtask

  // ----------------------------------------------------------------------
  // Main
  // ----------------------------------------------------------------------

  initial begin
    string name;
    int unsigned seed = 1;

    if (!$value$plusargs("test=%s", name)) name = "random";
    void'($value$plusargs("seed=%d", seed));
    debug = $test$plusargs("debug");
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ (64'(seed) << 20) ^ 64'(seed);
    void'(rnd());

    ref_reset();
    train_q.delete();
    btb_rd_en_s0 = 0;
    bim_rd_en_s0 = 0;
    @(posedge clk);
    apply_reset(3);

    case (name)
      "loop":     test_loop();
      "reuse":    test_reuse();
      "alloc":    test_alloc();
      "slots":    test_slots();
      "equal":    test_equal();
      "full":     test_full();
      "conflict": test_conflict();
      "sweep":    test_sweep();
      "random":   test_random(seed);
      default:    fail($sformatf("unknown test %s", name));
    endcase

    if (errors == 0) $display("RESULT %s seed %0d PASS", name, seed);
    else $display("RESULT %s seed %0d FAIL (%0d errors)", name, seed, errors);
    $finish;
  end

endmodule
