// hc_ftq unit testbench
module tb_ftq;
  import ftq_model_pkg::*;

  // Design ports
  logic         clk = 1'b0;
  logic         rst_n;
  logic         port_enable;
  logic         alloc_valid_s3;
  logic [  1:0] alloc_tid_s3;
  logic [116:0] alloc_payload_s3;
  logic [143:0] alloc_ckpt_s3;
  logic [475:0] alloc_snap_s3;
  logic [  5:0] alloc_handle_s3;
  logic [ 27:0] thread_entries;
  logic         ft_valid;
  logic         ft_ready;
  logic [  3:0] ft_hold;
  logic [  1:0] ft_tid;
  logic [  5:0] ft_handle;
  logic [ 47:0] ft_start_pc;
  logic [  3:0] ft_end_offset;
  logic         ft_taken;
  logic [ 47:0] ft_next_pc;
  logic [  1:0] ft_slot_valid;
  logic [  7:0] ft_slot_offset;
  logic [  5:0] ft_slot_type;
  logic [  1:0] ft_slot_taken;
  logic         rs_valid;
  logic [  1:0] rs_tid;
  logic [  5:0] rs_handle;
  logic [  3:0] rs_offset;
  logic         rs_taken;
  logic         fl_valid;
  logic [  1:0] fl_tid;
  logic [  1:0] fl_kind;
  logic [  5:0] fl_handle;
  logic [  3:0] fl_offset;
  logic [  2:0] fl_type;
  logic         fl_rvc;
  logic         fl_taken;
  logic [ 47:0] fl_pc;
  logic         rt_valid;
  logic [  1:0] rt_tid;
  logic [  5:0] rt_handle;
  logic [  4:0] rt_count;
  logic         repair_valid;
  logic [  1:0] repair_tid;
  logic [  1:0] repair_kind;
  logic [  3:0] repair_offset;
  logic [  2:0] repair_type;
  logic         repair_rvc;
  logic         repair_taken;
  logic [ 47:0] repair_pc;
  logic [143:0] repair_ckpt;
  logic         retire_valid_u1;
  logic [  1:0] retire_tid_u1;
  logic [  5:0] retire_handle_u1;
  logic         train_valid_u2;
  logic [  1:0] train_tid_u2;
  logic [  5:0] train_handle_u2;
  logic [  4:0] train_count_u2;
  logic [475:0] train_snap_u2;
  logic [  1:0] train_resolved_u2;
  logic [  1:0] train_taken_u2;
  logic         train_cut_valid_u2;
  logic [  3:0] train_cut_offset_u2;
  logic         train_cut_incl_u2;
  logic         train_rec_valid_u2;
  logic [ 57:0] train_rec_u2;
  logic         err_handle_set;
  logic         err_order_set;
  logic [  1:0] err_count;

  hc_ftq u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .port_enable        (port_enable),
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
      .fl_handle          (fl_handle),
      .fl_offset          (fl_offset),
      .fl_type            (fl_type),
      .fl_rvc             (fl_rvc),
      .fl_taken           (fl_taken),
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

  always #5 clk = ~clk;

  // Seeded generators
  function automatic longint unsigned xorshift(ref longint unsigned state);
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state;
  endfunction

  longint unsigned rng_state;

  function automatic longint unsigned next64();
    return xorshift(rng_state);
  endfunction

  function automatic int below(int limit);
    return int'(next64() % longint'(limit));
  endfunction

  function automatic bit chance(int percent);
    return below(100) < percent;
  endfunction

  // Idle payloads draw from a generator of their own, so the traffic of a seed stays the same
  longint unsigned idle_state;
  longint idle_fresh;

  function automatic longint unsigned idle_next();
    return xorshift(idle_state);
  endfunction

  function automatic void idle_payloads();
    if (!alloc_valid_s3) begin
      alloc_tid_s3 = 2'(idle_next());
      alloc_payload_s3 = 117'({idle_next(), idle_next()});
      alloc_ckpt_s3 = 144'({idle_next(), idle_next(), idle_next()});
      alloc_snap_s3 = 476'({idle_next(), idle_next(), idle_next(), idle_next(), idle_next(),
                            idle_next(), idle_next(), idle_next()});
      idle_fresh++;
    end
    if (!rs_valid) begin
      {rs_tid, rs_handle, rs_offset, rs_taken} = 13'(idle_next());
      idle_fresh++;
    end
    if (!fl_valid) begin
      {fl_tid, fl_kind, fl_handle, fl_offset, fl_type, fl_rvc, fl_taken} = 19'(idle_next());
      fl_pc = 48'(idle_next());
      idle_fresh++;
    end
    if (!rt_valid) begin
      {rt_tid, rt_handle, rt_count} = 13'(idle_next());
      idle_fresh++;
    end
  endfunction

  // Failures
  longint cycle;
  int     failures = 0;

  function automatic void fail(string message);
    failures++;
    if (failures <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  function automatic void check_eq(string what, logic [191:0] actual, logic [191:0] expected);
    if (actual !== expected) fail($sformatf("%s is 0x%0h, expected 0x%0h", what, actual, expected));
  endfunction

  // Coverage of the events the test must reach
  typedef enum int {
    CovAlloc,
    CovTransfer,
    CovWithdraw,
    CovResolve,
    CovMispredict,
    CovReplay,
    CovRestart,
    CovNotBranch,
    CovRetire,
    CovErrHandle,
    CovErrOrder,
    CovErrSeveral,
    CovQueueFull,
    CovThreadFull,
    CovFlushRetireOne,
    CovResolveRetireOne,
    CovResolveDropped,
    CovFlushTransfer,
    CovReset,
    CovFirstAccess,
    CovRetireOnTransfer,
    CovCount
  } cov_t;

  string cov_name[CovCount] = '{
      "alloc",
      "transfer",
      "withdraw",
      "resolve applied",
      "mispredict flush",
      "replay flush",
      "restart flush",
      "not-a-branch flush",
      "retire",
      "handle error",
      "order error",
      "several errors in a cycle",
      "queue full",
      "thread at 32",
      "flush and retire of one block",
      "resolve and retire of one block",
      "resolve dropped by flush",
      "flush and transfer of one thread",
      "reset in traffic",
      "access in first enabled cycle",
      "resolve and retire in the transfer cycle"
  };
  longint cov_hits[CovCount];

  // Test state
  ftq_model model = new();
  string test_name;
  int seed;
  longint cycles;
  resolve_t pend_rs;
  flush_t pend_fl;
  retire_t pend_rt;
  train_t train_expected;
  bit port_enable_prev;
  bit [3:0] hold_prev;
  bit [3:0] flush_seen_prev;
  int starve[Threads];
  bit flush_presented_prev;
  bit [1:0] flush_presented_tid_prev;
  int enable_delay;
  int reset_left;
  bit presented_prev;
  bit [5:0] presented_handle_prev;
  longint transfers_measured;
  longint cycles_measured;

  // Traffic knobs
  int p_alloc;
  int p_ready;
  int p_resolve;
  int p_flush;
  int p_retire;
  int p_error;
  int p_restart;
  int p_hold_change;
  int hold_density;
  bit [3:0] alloc_threads;
  int p_reset;
  longint phase_end;

  function automatic void new_phase();
    int kind = below(5);
    phase_end     = cycle + 300 + below(900);
    alloc_threads = 4'(1 + below(15));
    p_hold_change = 10;
    hold_density  = 20;
    p_restart     = 3;
    p_error       = 3;
    case (kind)
      0: begin  // balanced
        p_alloc   = 60;
        p_ready   = 80;
        p_resolve = 50;
        p_flush   = 6;
        p_retire  = 50;
      end
      1: begin  // fill the queue
        p_alloc = 100;
        p_ready = 90;
        p_resolve = 40;
        p_flush = 1;
        p_retire = 4;
        p_restart = 0;
        alloc_threads = 4'hF;
      end
      2: begin  // drain
        p_alloc   = 10;
        p_ready   = 70;
        p_resolve = 60;
        p_flush   = 4;
        p_retire  = 90;
      end
      3: begin  // flush storm with slow fetch
        p_alloc = 70;
        p_ready = 40;
        p_resolve = 70;
        p_flush = 30;
        p_retire = 40;
        p_error = 10;
        hold_density = 40;
        p_hold_change = 30;
      end
      default: begin  // full speed
        p_alloc = 100;
        p_ready = 100;
        p_resolve = 30;
        p_flush = 0;
        p_retire = 100;
        p_error = 0;
        p_restart = 0;
        p_hold_change = 0;
        alloc_threads = 4'hF;
      end
    endcase
    if (p_hold_change == 0) ft_hold = 4'b0000;
  endfunction

  function automatic void idle_ports();
    alloc_valid_s3 = 1'b0;
    ft_ready = 1'b0;
    ft_hold = 4'b0000;
    rs_valid = 1'b0;
    fl_valid = 1'b0;
    rt_valid = 1'b0;
  endfunction

  function automatic void junk_ports();
    {rs_valid, rs_tid, rs_handle, rs_offset, rs_taken} = 14'(next64());
    {fl_valid, fl_tid, fl_kind, fl_handle, fl_offset, fl_type, fl_rvc, fl_taken} = 21'(next64());
    fl_pc = 48'(next64());
    {rt_valid, rt_tid, rt_handle, rt_count} = 14'(next64());
    ft_ready = chance(50);
    ft_hold = 4'(next64());
  endfunction

  function automatic void clear_test_state();
    model.reset();
    pend_rs = '{default: 0};
    pend_fl = '{default: 0};
    pend_rt = '{default: 0};
    train_expected = '{default: 0};
    port_enable_prev = 1'b0;
    hold_prev = 4'b0000;
    flush_seen_prev = 4'b0000;
    flush_presented_prev = 1'b0;
    presented_prev = 1'b0;
    for (int t = 0; t < Threads; t++) starve[t] = 0;
  endfunction

  function automatic int pick_thread_with_fetched();
    int start = below(Threads);
    for (int i = 0; i < Threads; i++) begin
      int t = (start + i) % Threads;
      if (model.presented[t] > 0) return t;
    end
    return -1;
  endfunction

  function automatic bit [3:0] pick_offset(int handle);
    int slot = below(2);
    if (chance(75) && model.has_slot(handle, slot)) return model.slot_at(handle, slot);
    return 4'(below(16));
  endfunction

  // Payload and checkpoint of one block with 0 to 2 slots in offset order,
  // the last one possibly taken, and a random snapshot
  function automatic void make_block();
    bit [3:0] start = 4'(below(16));
    int slots = below(3);
    bit [3:0] offset[2];
    bit [2:0] kind[2];
    bit rvc[2];
    bit taken[2];
    bit [3:0] end_offset = 4'd15;
    bit block_taken = 0;
    bit [47:0] pc = {16'h0, 32'(next64())} & ~48'h1F | 48'(start) << 1;
    bit [47:0] next_pc = 48'(next64()) & ~48'h1;

    if (start > 4'd13) slots = 0;
    for (int i = 0; i < 2; i++) begin
      offset[i] = 0;
      kind[i] = 0;
      rvc[i] = 0;
      taken[i] = 0;
    end
    for (int i = 0; i < slots; i++) begin
      int low = i == 0 ? int'(start) : int'(offset[0]) + 1;
      offset[i] = 4'(low + below(15 - low));
      kind[i] = chance(60) ? 3'd0 : 3'(1 + below(5));
      rvc[i] = chance(30);
      taken[i] = kind[i] != 3'd0 || chance(40);
      if (taken[i]) begin
        end_offset = offset[i];
        block_taken = 1;
        slots = i + 1;
        break;
      end
    end

    alloc_payload_s3 = '0;
    alloc_payload_s3[46:0] = pc[47:1];
    alloc_payload_s3[50:47] = end_offset;
    alloc_payload_s3[51] = block_taken;
    alloc_payload_s3[98:52] = next_pc[47:1];
    alloc_ckpt_s3 = 144'({next64(), next64(), next64()});
    alloc_ckpt_s3[72:26] = pc[47:1];
    alloc_ckpt_s3[92:73] = '0;
    for (int i = 0; i < slots; i++) begin
      alloc_payload_s3[99+i] = 1'b1;
      alloc_payload_s3[101+4*i+:4] = offset[i];
      alloc_payload_s3[109+3*i+:3] = kind[i];
      alloc_payload_s3[115+i] = taken[i];
      alloc_ckpt_s3[73+i] = 1'b1;
      alloc_ckpt_s3[75+4*i+:4] = offset[i];
      alloc_ckpt_s3[83+3*i+:3] = kind[i];
      alloc_ckpt_s3[89+i] = rvc[i];
      alloc_ckpt_s3[91+i] = taken[i];
    end
    alloc_snap_s3 = 476'({
      next64(), next64(), next64(), next64(), next64(), next64(), next64(), next64()
    });
  endfunction

  // Resolve, flush and retire of this cycle
  function automatic void drive_backend(bit first_access);
    int t;
    rs_valid = 1'b0;
    fl_valid = 1'b0;
    rt_valid = 1'b0;

    if (chance(p_resolve) || first_access) begin
      t = pick_thread_with_fetched();
      if (t >= 0 && !chance(p_error)) begin
        rs_tid    = 2'(t);
        rs_handle = 6'(model.ring[t][below(model.presented[t])]);
        rs_offset = pick_offset(rs_handle);
      end else begin
        rs_tid    = 2'(below(4));
        rs_handle = 6'(below(64));
        rs_offset = 4'(below(16));
      end
      rs_valid = 1'b1;
      rs_taken = chance(50);
    end

    if (chance(p_flush) || first_access) begin
      t = pick_thread_with_fetched();
      fl_valid = 1'b1;
      fl_type  = 3'(below(6));
      fl_rvc   = chance(50);
      fl_taken = chance(50);
      fl_pc    = 48'(next64()) & ~48'h1;
      case (below(
          4
      ))
        0, 1:    fl_kind = Mispredict;
        2:       fl_kind = Replay;
        default: fl_kind = NotBranch;
      endcase
      if (chance(p_restart) || t < 0 || first_access) begin
        fl_kind   = Restart;
        fl_tid    = (t < 0) ? 2'(below(4)) : 2'(t);
        fl_handle = 6'(below(64));
        fl_offset = 4'(below(16));
      end else if (chance(p_error)) begin
        fl_tid = 2'(below(4));
        if (chance(50) && model.ring[t].size() > model.presented[t])
          fl_handle = 6'(model.ring[t][model.presented[t]]);
        else fl_handle = 6'(below(64));
        fl_offset = 4'(below(16));
      end else begin
        fl_tid = 2'(t);
        if (chance(20)) fl_handle = 6'(model.ring[t][0]);
        else fl_handle = 6'(model.ring[t][below(model.presented[t])]);
        fl_offset = pick_offset(fl_handle);
      end
    end

    if (chance(p_retire)) begin
      t = pick_thread_with_fetched();
      if (fl_valid && chance(30) && fl_kind != Restart && model.live(fl_tid, fl_handle)) t = fl_tid;
      if (t >= 0 && !chance(p_error)) begin
        rt_valid  = 1'b1;
        rt_tid    = 2'(t);
        rt_handle = 6'(model.ring[t][0]);
      end else if (t >= 0 && model.presented[t] > 1 && chance(50)) begin
        rt_valid  = 1'b1;
        rt_tid    = 2'(t);
        rt_handle = 6'(model.ring[t][1 + below(model.presented[t] - 1)]);
      end else if (chance(50)) begin
        rt_valid  = 1'b1;
        rt_tid    = 2'(below(4));
        rt_handle = 6'(below(64));
      end
      rt_count = 5'(below(17));
    end
  endfunction

  // Ports checked against the outcome of last cycle's transactions
  function automatic void check_processing(result_t out);
    check_eq("err_handle_set", 192'(err_handle_set), 192'(out.err_handle));
    check_eq("err_order_set", 192'(err_order_set), 192'(out.err_order));
    check_eq("err_count", 192'(err_count), 192'(out.err_count));
    check_eq("retire_valid_u1", 192'(retire_valid_u1), 192'(out.train.valid));
    if (out.train.valid) begin
      check_eq("retire_tid_u1", 192'(retire_tid_u1), 192'(out.train.tid));
      check_eq("retire_handle_u1", 192'(retire_handle_u1), 192'(out.train.handle));
    end
    check_eq("repair_valid", 192'(repair_valid), 192'(out.repair_valid));
    if (out.repair_valid) begin
      check_eq("repair_tid", 192'(repair_tid), 192'(out.repair.tid));
      check_eq("repair_kind", 192'(repair_kind), 192'(out.repair.kind));
      check_eq("repair_pc", 192'(repair_pc), 192'(out.repair.pc));
      if (out.repair.kind != Restart) begin
        check_eq("repair_offset", 192'(repair_offset), 192'(out.repair.offset));
        check_eq("repair_type", 192'(repair_type), 192'(out.repair.branch_type));
        check_eq("repair_rvc", 192'(repair_rvc), 192'(out.repair.rvc));
        check_eq("repair_taken", 192'(repair_taken), 192'(out.repair.taken));
        check_eq("repair_ckpt", 192'(repair_ckpt), 192'(out.repair_ckpt));
      end
    end
  endfunction

  function automatic void check_training(train_t exp);
    check_eq("train_valid_u2", 192'(train_valid_u2), 192'(exp.valid));
    if (!exp.valid) return;
    check_eq("train_tid_u2", 192'(train_tid_u2), 192'(exp.tid));
    check_eq("train_handle_u2", 192'(train_handle_u2), 192'(exp.handle));
    check_eq("train_count_u2", 192'(train_count_u2), 192'(exp.count));
    check_eq("train_snap_u2", 192'(train_snap_u2), 192'(exp.snap));
    check_eq("train_resolved_u2", 192'(train_resolved_u2), 192'(exp.resolved));
    check_eq("train_taken_u2 (resolved slots)", 192'(train_taken_u2 & exp.resolved),
             192'(exp.taken & exp.resolved));
    check_eq("train_cut_valid_u2", 192'(train_cut_valid_u2), 192'(exp.cut_valid));
    if (exp.cut_valid) begin
      check_eq("train_cut_offset_u2", 192'(train_cut_offset_u2), 192'(exp.cut_offset));
      check_eq("train_cut_incl_u2", 192'(train_cut_incl_u2), 192'(exp.cut_incl));
    end
    check_eq("train_rec_valid_u2", 192'(train_rec_valid_u2), 192'(exp.rec_valid));
    if (exp.rec_valid) check_eq("train_rec_u2", 192'(train_rec_u2), 192'(exp.rec));
  endfunction

  function automatic void check_presented();
    int next;
    bit [116:0] payload;
    if (!ft_valid) return;
    if (ft_hold[ft_tid]) fail($sformatf("ft_valid with ft_hold set for thread %0d", ft_tid));
    next = model.next_block(ft_tid);
    if (next != int'(ft_handle)) begin
      fail($sformatf("thread %0d presents handle %0d, expected %0d", ft_tid, ft_handle, next));
      return;
    end
    payload = model.payload[next];
    check_eq("ft_start_pc", 192'(ft_start_pc), 192'({payload[46:0], 1'b0}));
    check_eq("ft_end_offset", 192'(ft_end_offset), 192'(payload[50:47]));
    check_eq("ft_taken", 192'(ft_taken), 192'(payload[51]));
    check_eq("ft_next_pc", 192'(ft_next_pc), 192'({payload[98:52], 1'b0}));
    check_eq("ft_slot_valid", 192'(ft_slot_valid), 192'(payload[100:99]));
    check_eq("ft_slot_offset", 192'(ft_slot_offset), 192'(payload[108:101]));
    check_eq("ft_slot_type", 192'(ft_slot_type), 192'(payload[114:109]));
    check_eq("ft_slot_taken", 192'(ft_slot_taken), 192'(payload[116:115]));
  endfunction

  // A thread is ready for the fetch side when its next block was allocated two
  // cycles ago or earlier, its hold bit was low for two cycles and no flush of
  // it is being applied in either cycle.
  function automatic bit fetch_ready(int t, bit [3:0] flush_seen);
    int next = model.next_block(t);
    return port_enable && port_enable_prev && next >= 0 && model.born[next] <= cycle - 2 &&
        !ft_hold[t] && !hold_prev[t] && !flush_seen[t] && !flush_seen_prev[t];
  endfunction

  function automatic void check_throughput(bit [3:0] flush_seen);
    bit any_ready = 1'b0;
    for (int t = 0; t < Threads; t++) any_ready |= fetch_ready(t, flush_seen);
    if (any_ready && ft_hold == hold_prev && flush_seen == 4'b0000 && flush_seen_prev == 4'b0000 &&
        !ft_valid)
      fail("a block is ready for the fetch side but ft_valid is low");

    // Round robin: three other threads at most go ahead of a ready one
    for (int t = 0; t < Threads; t++) begin
      if (!fetch_ready(t, flush_seen)) starve[t] = 0;
      else if (ft_valid && ft_ready) begin
        if (int'(ft_tid) == t) starve[t] = 0;
        else begin
          starve[t]++;
          if (starve[t] > 3) fail($sformatf("thread %0d passed over %0d times", t, starve[t]));
        end
      end
    end
  endfunction

  task automatic step();
    result_t       out;
    bit      [3:0] flush_seen;
    int            pre_free;
    int            pre_lowest;
    int            pre_size     [Threads];
    bit            first_access;
    int            candidates   [      $];

    // Reset in the middle of traffic
    if (rst_n && chance(p_reset)) begin
      rst_n = 1'b0;
      reset_left = 1 + below(3);
      clear_test_state();
      cov_hits[CovReset]++;
    end

    if (!rst_n) begin
      junk_ports();
      alloc_valid_s3 = 1'b0;
      idle_payloads();
      port_enable = chance(50);
      #1;
      if (ft_valid || repair_valid || retire_valid_u1 || train_valid_u2 || err_handle_set ||
          err_order_set)
        fail("outputs active during reset");
      reset_left--;
      if (reset_left == 0) begin
        rst_n = 1'b1;
        enable_delay = below(4);
        port_enable = 1'b0;
      end
      return;
    end

    // Port enable after reset
    port_enable = enable_delay == 0;
    if (enable_delay > 0) enable_delay--;
    first_access = port_enable && !port_enable_prev;

    // State at the start of the cycle
    for (int t = 0; t < Threads; t++) begin
      pre_size[t] = model.ring[t].size();
      check_eq($sformatf("thread_entries[%0d]", t), 192'(thread_entries[7*t+:7]),
               192'(pre_size[t]));
      if (pre_size[t] == ThreadMax) cov_hits[CovThreadFull]++;
    end
    pre_free   = model.free_entries();
    pre_lowest = model.first_free();
    if (pre_free > 0) check_eq("alloc_handle_s3", 192'(alloc_handle_s3), 192'(pre_lowest));
    else cov_hits[CovQueueFull]++;

    // Last cycle's resolve, flush and retire
    out = model.process(pend_rs, pend_fl, pend_rt);
    check_processing(out);
    check_training(train_expected);
    train_expected = out.train;
    flush_seen = 4'b0000;
    if (pend_fl.valid) flush_seen[pend_fl.tid] = 1'b1;
    if (out.resolve_applied) cov_hits[CovResolve]++;
    if (out.repair_valid) begin
      case (pend_fl.kind)
        Mispredict: cov_hits[CovMispredict]++;
        Replay: cov_hits[CovReplay]++;
        Restart: cov_hits[CovRestart]++;
        default: cov_hits[CovNotBranch]++;
      endcase
    end
    if (out.train.valid) cov_hits[CovRetire]++;
    if (out.err_handle) cov_hits[CovErrHandle]++;
    if (out.err_order) cov_hits[CovErrOrder]++;
    if (out.err_count > 1) cov_hits[CovErrSeveral]++;
    if (out.flush_retire_one) cov_hits[CovFlushRetireOne]++;
    if (out.resolve_retire_one) cov_hits[CovResolveRetireOne]++;
    if (out.resolve_dropped) cov_hits[CovResolveDropped]++;

    if (cycle >= phase_end && test_name == "random") new_phase();

    // Stimulus
    if (!port_enable) begin
      junk_ports();
      alloc_valid_s3 = 1'b0;
    end else if (directed) begin
      ft_hold = next_hold;
      ft_ready = next_ready;
      alloc_valid_s3 = 1'b0;
      if (next_alloc >= 0 && pre_free > 0) begin
        alloc_valid_s3 = 1'b1;
        alloc_tid_s3   = 2'(next_alloc);
        make_block();
      end
      {rs_valid, rs_tid, rs_handle, rs_offset, rs_taken} = {
        next_rs.valid, next_rs.tid, next_rs.handle, next_rs.offset, next_rs.taken
      };
      {fl_valid, fl_tid, fl_kind, fl_handle, fl_offset, fl_type, fl_rvc, fl_taken, fl_pc} = {
        next_fl.valid,
        next_fl.tid,
        next_fl.kind,
        next_fl.handle,
        next_fl.offset,
        next_fl.branch_type,
        next_fl.rvc,
        next_fl.taken,
        next_fl.pc
      };
      {rt_valid, rt_tid, rt_handle, rt_count} = {
        next_rt.valid, next_rt.tid, next_rt.handle, next_rt.count
      };
      next_alloc = -1;
      next_rs = '{default: 0};
      next_fl = '{default: 0};
      next_rt = '{default: 0};
    end else begin
      if (p_hold_change == 0) ft_hold = 4'b0000;
      else if (chance(p_hold_change)) begin
        for (int t = 0; t < Threads; t++) ft_hold[t] = chance(hold_density);
      end
      ft_ready = chance(p_ready);

      alloc_valid_s3 = 1'b0;
      if ((chance(p_alloc) || first_access) && pre_free > 0) begin
        for (int t = 0; t < Threads; t++)
        if (alloc_threads[t] && pre_size[t] < ThreadMax &&
              !(flush_presented_prev && flush_presented_tid_prev == 2'(t)))
          candidates.push_back(t);
        if (candidates.size() > 0) begin
          alloc_valid_s3 = 1'b1;
          alloc_tid_s3   = 2'(candidates[below(candidates.size())]);
          make_block();
        end
      end
      drive_backend(first_access);
      if (first_access && (rs_valid || fl_valid || rt_valid || alloc_valid_s3))
        cov_hits[CovFirstAccess]++;
    end
    idle_payloads();

    // Fetch-target port
    #1;
    if (!port_enable && ft_valid) fail("ft_valid while port_enable is low");
    check_presented();
    check_throughput(flush_seen);
    if (presented_prev && (!ft_valid || ft_handle != presented_handle_prev))
      cov_hits[CovWithdraw]++;
    presented_prev = ft_valid && !ft_ready;
    presented_handle_prev = ft_handle;
    if (ft_valid && ft_ready) begin
      if (model.next_block(ft_tid) == int'(ft_handle)) model.transfer(ft_tid);
      cov_hits[CovTransfer]++;
      transfers_measured++;
      if (fl_valid && fl_tid == ft_tid) cov_hits[CovFlushTransfer]++;

      // A block is live from the cycle of its transfer, so it can be resolved
      // and retired in that cycle
      if (directed && on_transfer && model.ring[ft_tid][0] == int'(ft_handle)) begin
        rs_valid  = model.has_slot(ft_handle, 0);
        rs_tid    = ft_tid;
        rs_handle = ft_handle;
        rs_offset = model.slot_at(ft_handle, 0);
        rs_taken  = 1'b1;
        rt_valid  = 1'b1;
        rt_tid    = ft_tid;
        rt_handle = ft_handle;
        on_transfer = 0;
        cov_hits[CovRetireOnTransfer]++;
      end
    end
    cycles_measured++;

    // Allocation at the end of the cycle
    if (alloc_valid_s3) begin
      model.allocate(alloc_tid_s3, pre_lowest, alloc_payload_s3, alloc_ckpt_s3, alloc_snap_s3,
                     cycle);
      cov_hits[CovAlloc]++;
    end

    // Transactions seen by the queue
    pend_rs = '{rs_valid && port_enable, rs_tid, rs_handle, rs_offset, rs_taken};
    pend_fl = '{
        fl_valid && port_enable,
        fl_tid,
        fl_kind,
        fl_handle,
        fl_offset,
        fl_type,
        fl_rvc,
        fl_taken,
        fl_pc
    };
    pend_rt = '{rt_valid && port_enable, rt_tid, rt_handle, rt_count};
    flush_presented_prev = fl_valid && port_enable;
    flush_presented_tid_prev = fl_tid;
    port_enable_prev = port_enable;
    hold_prev = ft_hold;
    flush_seen_prev = flush_seen;
  endtask

  // Directed stimulus for the next step
  bit directed = 0;
  bit on_transfer = 0;
  bit [3:0] next_hold = 4'b0000;
  bit next_ready = 1'b1;
  int next_alloc = -1;
  resolve_t next_rs = '{default: 0};
  flush_t next_fl = '{default: 0};
  retire_t next_rt = '{default: 0};

  // Every test steps through this one process, so the step is built once
  event stepped;
  bit engine_on = 0;

  always @(negedge clk) begin
    if (engine_on) begin
      step();
      cycle++;
      ->stepped;
    end
  end

  // A directed test that waits on the design for too long ends as a failure
  task automatic tick(int count = 1);
    repeat (count) @(stepped);
    if (directed && cycle > 20000) begin
      fail("directed test did not finish within 20,000 cycles");
      $display("TEST FAILED %s seed %0d: %0d errors", test_name, seed, failures);
      $finish;
    end
  endtask

  function automatic resolve_t resolve_of(int t, int handle, int slot, bit taken);
    return '{1, 2'(t), 6'(handle), model.slot_at(handle, slot), taken};
  endfunction

  function automatic flush_t flush_of(int t, int handle, bit [1:0] kind, bit [3:0] offset);
    return
    '{
        1,
        2'(t),
        kind,
        6'(handle),
        offset,
        3'(below(6)),
        chance(50),
        chance(50),
        48'(next64()) & ~48'h1
    }
    ;
  endfunction

  function automatic retire_t retire_of(int t, int handle);
    return '{1, 2'(t), 6'(handle), 5'(below(17))};
  endfunction

  // Allocates blocks of thread t and lets the fetch side take them
  task automatic fill(int t, int count);
    repeat (count) begin
      next_alloc = t;
      tick();
    end
    while (model.next_block(t) >= 0) tick();
  endtask

  function automatic void expect_true(bit condition, string message);
    if (!condition) fail(message);
  endfunction

  // Queue full, first free entry, and retire, free and allocation in one cycle
  task automatic test_full();
    int handle;
    int other;
    tick(4);
    fill(0, 32);
    fill(1, 32);
    tick(2);
    expect_true(model.free_entries() == 0, "queue not full after 64 allocations");
    expect_true(thread_entries[6:0] == 7'd32 && thread_entries[13:7] == 7'd32,
                "thread_entries not 32 for threads 0 and 1");

    // An entry freed by a retire is taken by the next allocation, one cycle later
    handle  = model.ring[0][0];
    next_rt = retire_of(0, handle);
    tick();
    tick();
    expect_true(model.free_entries() == 1, "retire did not free its entry");
    next_alloc = 2;
    tick();
    expect_true(model.ring[2].size() == 1 && model.ring[2][0] == handle,
                "allocation after the retire did not take the freed entry");

    // Retires in c and c+1, allocations in c+2 and c+3: the entry freed in
    // c+2 is allocated only in c+3
    handle  = model.ring[0][0];
    other   = model.ring[1][0];
    next_rt = retire_of(0, handle);
    tick();
    next_rt = retire_of(1, other);
    tick();
    next_alloc = 3;
    tick();
    next_alloc = 3;
    tick();
    expect_true(
        model.ring[3].size() == 2 && model.ring[3][0] == handle && model.ring[3][1] == other,
        "freed entries allocated out of turn");
    tick(4);
  endtask

  // Flush kinds and requests that meet on one block
  task automatic test_flush();
    int blocks[$];
    int a, b, c;
    tick(4);

    // Thread 1 holds six blocks, four of them fetched
    for (int k = 0; k < 6; k++) begin
      next_alloc = 1;
      tick();
    end
    while (model.presented[1] < 4) tick();
    next_ready = 0;
    tick();
    blocks = model.ring[1];
    a = blocks[0];
    b = blocks[1];
    c = blocks[2];

    // Resolves on fetched blocks, then a mispredict on B with a resolve of C in the same cycle
    for (int slot = 0; slot < 2; slot++) begin
      if (model.has_slot(a, slot)) begin
        next_rs = resolve_of(1, a, slot, chance(50));
        tick();
      end
    end
    if (model.has_slot(b, 0)) next_rs = resolve_of(1, b, 0, 1);
    tick();
    if (model.has_slot(c, 0)) next_rs = resolve_of(1, c, 0, 1);
    next_fl = flush_of(1, b, Mispredict, model.has_slot(b, 0) ? model.slot_at(b, 0) : 4'd15);
    tick();
    tick();
    expect_true(model.ring[1].size() == 2, "mispredict did not discard the younger blocks");

    // Blocks never fetched are gone: the next one presented is new
    next_ready = 1;
    next_alloc = 1;
    tick();
    while (model.next_block(1) >= 0) tick();

    // Replay of A at its last slot, then not-a-branch on B in the next cycle
    next_fl =
        flush_of(1, a, Replay, model.has_slot(a, 1) ? model.slot_at(a, 1) : model.slot_at(a, 0));
    tick();
    next_fl = flush_of(1, b, NotBranch, 4'd15);
    tick();
    tick();
    expect_true(model.ring[1].size() == 1, "replay of A did not discard B");

    // Not-a-branch on a live block
    next_alloc = 1;
    tick();
    while (model.next_block(1) >= 0) tick();
    next_fl = flush_of(1, model.ring[1][1], NotBranch, model.slot_at(model.ring[1][1], 0));
    tick(3);
    expect_true(cov_hits[CovNotBranch] > 0, "not-a-branch flush not applied");

    // Flush and retire of A in one cycle: training sees the new cut and record
    next_fl = flush_of(1, a, Mispredict, 4'd3);
    next_rt = retire_of(1, a);
    tick(3);

    // Resolve and retire of one block in one cycle
    fill(2, 3);
    blocks  = model.ring[2];
    next_rs = resolve_of(2, blocks[0], 0, 1);
    next_rt = retire_of(2, blocks[0]);
    tick(3);

    // Restart with a retire of a block it discards: the retire is a handle error
    next_rs = resolve_of(2, blocks[2], 0, 0);
    next_fl = flush_of(2, blocks[1], Restart, 4'd0);
    next_rt = retire_of(2, blocks[1]);
    tick(3);
    expect_true(model.ring[2].size() == 0, "restart left blocks");
    expect_true(cov_hits[CovErrHandle] > 0, "retire after a same-cycle restart was not an error");

    // Resolve and retire in the cycle of the transfer
    next_ready = 0;
    next_alloc = 2;
    tick(3);
    on_transfer = 1;
    next_ready  = 1;
    tick(4);
    expect_true(cov_hits[CovRetireOnTransfer] == 1 && model.ring[2].size() == 0,
                "no retire in the cycle of the transfer");

    // Flush of a thread in the cycle it transfers a block
    fill(3, 2);
    next_alloc = 3;
    tick();
    next_fl = flush_of(3, model.ring[3][0], Mispredict, 4'd15);
    tick(4);
  endtask

  // Protocol errors of every kind, and three in one cycle
  task automatic test_errors();
    int blocks[$];
    int errors_before;
    tick(4);
    fill(0, 4);
    next_ready = 0;
    next_alloc = 0;
    tick(2);
    blocks  = model.ring[0];

    // Handle not allocated, of another thread, or not yet fetched
    next_rs = '{1, 2'd0, 6'(model.first_free()), 4'd0, 1'b0};
    tick();
    next_fl = flush_of(1, blocks[1], Mispredict, 4'd4);
    tick();
    next_rs = resolve_of(0, blocks[4], 0, 1);
    tick();
    next_rt = retire_of(0, blocks[4]);
    tick();

    // Retire out of order
    next_rt = retire_of(0, blocks[2]);
    tick();

    // Three errors in one cycle
    errors_before = int'(cov_hits[CovErrSeveral]);
    next_rs = '{1, 2'd3, 6'(blocks[0]), 4'd0, 1'b0};
    next_fl = flush_of(2, blocks[1], Replay, 4'd2);
    next_rt = retire_of(0, blocks[3]);
    tick(2);
    expect_true(int'(cov_hits[CovErrSeveral]) > errors_before,
                "three errors in one cycle not seen");

    // A restart ignores its handle and never errs
    next_fl = flush_of(0, 6'd63, Restart, 4'd9);
    tick(3);
    next_ready = 1;
    fill(0, 3);
    tick(4);
  endtask

  // One thread wraps its ring many times with valid traffic only. A retire
  // or flush presented last cycle is not in the model yet, so the oldest
  // block skips a retired one and the cycle after a flush stays quiet.
  task automatic test_wrap();
    bit flushed = 0;
    bit retired = 0;
    tick(4);
    for (int k = 0; k < 1500; k++) begin
      int depth = model.ring[0].size();
      int first = retired ? 1 : 0;
      int fetched = model.presented[0] - first;
      if (!flushed) begin
        if (depth < 3 + (k / 100) % 20) next_alloc = 0;
        if (fetched > 0 && chance(60)) next_rt = retire_of(0, model.ring[0][first]);
        if (fetched > 1 && chance(4)) begin
          int pick = model.ring[0][first+1+below(fetched-1)];
          bit [1:0] kind = chance(50) ? Mispredict : chance(50) ? Replay : NotBranch;
          next_fl = flush_of(0, pick, kind, 4'(below(16)));
        end
        if (fetched > 0 && chance(50)) begin
          int pick = model.ring[0][first+below(fetched)];
          next_rs = resolve_of(0, pick, below(2), chance(50));
        end
      end
      flushed = next_fl.valid;
      retired = next_rt.valid;
      tick();
    end
    tick(8);
    expect_true(cov_hits[CovErrHandle] == 0 && cov_hits[CovErrOrder] == 0,
                "valid traffic raised a protocol error");
    expect_true(cov_hits[CovRetire] > 500, "ring wrapped too few times");
  endtask

  // Full-throughput knobs: every thread in `threads` allocates, fetches and retires
  function automatic void throughput_phase(bit [3:0] threads);
    p_alloc = 100;
    p_ready = 100;
    p_resolve = 0;
    p_flush = 0;
    p_retire = 100;
    p_error = 0;
    p_restart = 0;
    p_hold_change = 0;
    alloc_threads = threads;
    ft_hold = 4'b0000;
  endfunction

  function automatic void report_throughput(string label);
    real rate = real'(transfers_measured) / real'(cycles_measured);
    $display("%s: %0d transfers in %0d cycles (%.3f per cycle)", label, transfers_measured,
             cycles_measured, rate);
    if (rate < 0.99) fail($sformatf("%s throughput %.3f below 0.99", label, rate));
  endfunction

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ longint'(seed) * 64'h2545_F491_4F6C_DD1D;
    idle_state = 64'hD1B5_4A32_D192_ED03 ^ longint'(seed) * 64'h2545_F491_4F6C_DD1D;
    for (int i = 0; i < CovCount; i++) cov_hits[i] = 0;

    cycle   = 0;
    p_reset = 0;
    idle_ports();
    clear_test_state();
    new_phase();
    rst_n = 1'b0;
    port_enable = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    enable_delay = below(4);
    engine_on = 1;

    if (test_name inside {"full", "flush", "errors", "wrap"}) begin
      directed = 1;
      case (test_name)
        "full":   test_full();
        "flush":  test_flush();
        "errors": test_errors();
        default:  test_wrap();
      endcase
      for (int i = 0; i < CovCount; i++) $display("  %-34s %0d", cov_name[i], cov_hits[i]);
    end else if (test_name == "throughput") begin
      // Each half warms up for 100 cycles and then measures 4,000
      for (int n = 0; n < 8200; n++) begin
        if (n == 0) throughput_phase(4'hF);
        if (n == 4100) begin
          report_throughput("four threads");
          throughput_phase(4'h1);
        end
        if (n % 4100 == 100) begin
          transfers_measured = 0;
          cycles_measured = 0;
        end
        tick();
      end
      report_throughput("one thread");
    end else begin
      for (int n = 0; n < cycles; n++) begin
        p_reset = (n > 1000 && below(2500) == 0) ? 100 : 0;
        tick();
      end
      for (int i = 0; i < CovCount; i++) begin
        $display("  %-34s %0d", cov_name[i], cov_hits[i]);
        if (cov_hits[i] == 0 && i != CovRetireOnTransfer && !(i == CovReset && cycles < 5000))
          fail($sformatf("event never reached: %s", cov_name[i]));
      end
    end

    $display("  %-34s %0d", "idle port cycles", idle_fresh);
    if (failures == 0) $display("TEST PASSED %s seed %0d", test_name, seed);
    else $display("TEST FAILED %s seed %0d: %0d errors", test_name, seed, failures);
    $finish;
  end

endmodule
