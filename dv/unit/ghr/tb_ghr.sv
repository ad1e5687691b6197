// Unit testbench for hc_ghr
module tb_ghr;

  localparam int Threads = 4;
  localparam int Bits = 1024;
  localparam int SavedPerThread = 16;

  // Folded histories: seven lengths, index fold of 11 bits, tag folds of 12
  // and 11 bits, each kind packed table by table
  localparam int Tables = 7;
  localparam int Lengths[Tables] = '{5, 11, 25, 57, 127, 285, 640};
  localparam int IndexWidth = 11;
  localparam int Tag1Width = 12;
  localparam int Tag2Width = 11;
  localparam int IndexLsb = 0;
  localparam int Tag1Lsb = 77;
  localparam int Tag2Lsb = 161;
  localparam int FoldBits = 238;

  localparam bit [1:0] KindMispredict = 2'd0;
  localparam bit [1:0] KindReplay = 2'd1;
  localparam bit [1:0] KindRestart = 2'd2;
  localparam bit [1:0] KindNotBranch = 2'd3;
  localparam bit [2:0] TypeCond = 3'd0;

  typedef struct packed {
    bit [9:0]      head;
    bit [15:0]     path;
    bit [1:0]      window_bits;
    bit [1:0]      slot_valid;
    bit [1:0][3:0] slot_offset;
    bit [1:0][2:0] slot_type;
    bit [1:0]      slot_taken;
  } checkpoint_t;

  // DUT ports
  logic         clk = 1'b0;
  logic         rst_n = 1'b0;
  logic         valid_s1;
  logic [  1:0] tid_s1;
  logic [  1:0] push_count_s1;
  logic [  1:0] push_bits_s1;
  logic         path_shift_s1;
  logic [  1:0] path_bits_s1;
  logic [  9:0] head_s1;
  logic [ 15:0] path_s1;
  logic         repair_valid;
  logic [  1:0] repair_tid;
  logic [  1:0] repair_kind;
  logic [  3:0] repair_offset;
  logic [  2:0] repair_type;
  logic         repair_taken;
  logic [  9:0] repair_head;
  logic [ 15:0] repair_path;
  logic [  1:0] repair_window_bits;
  logic [  1:0] repair_slot_valid;
  logic [  7:0] repair_slot_offset;
  logic [  5:0] repair_slot_type;
  logic [  1:0] repair_slot_taken;
  logic [237:0] fold_s1;
  logic         ovr_valid_s3;
  logic [  1:0] ovr_tid_s3;
  logic [  9:0] ovr_head_s3;
  logic [ 15:0] ovr_path_s3;
  logic [  1:0] ovr_push_count_s3;
  logic [  1:0] ovr_push_bits_s3;
  logic         ovr_path_shift_s3;
  logic [  1:0] ovr_path_bits_s3;

  hc_ghr dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .valid_s1          (valid_s1),
      .tid_s1            (tid_s1),
      .push_count_s1     (push_count_s1),
      .push_bits_s1      (push_bits_s1),
      .path_shift_s1     (path_shift_s1),
      .path_bits_s1      (path_bits_s1),
      .head_s1           (head_s1),
      .path_s1           (path_s1),
      .fold_s1           (fold_s1),
      .ovr_valid_s3      (ovr_valid_s3),
      .ovr_tid_s3        (ovr_tid_s3),
      .ovr_head_s3       (ovr_head_s3),
      .ovr_path_s3       (ovr_path_s3),
      .ovr_push_count_s3 (ovr_push_count_s3),
      .ovr_push_bits_s3  (ovr_push_bits_s3),
      .ovr_path_shift_s3 (ovr_path_shift_s3),
      .ovr_path_bits_s3  (ovr_path_bits_s3),
      .repair_valid      (repair_valid),
      .repair_tid        (repair_tid),
      .repair_kind       (repair_kind),
      .repair_offset     (repair_offset),
      .repair_type       (repair_type),
      .repair_taken      (repair_taken),
      .repair_head       (repair_head),
      .repair_path       (repair_path),
      .repair_window_bits(repair_window_bits),
      .repair_slot_valid (repair_slot_valid),
      .repair_slot_offset(repair_slot_offset),
      .repair_slot_type  (repair_slot_type),
      .repair_slot_taken (repair_slot_taken)
  );

  always #5 clk = ~clk;

  // Reference state
  // Our own buffer, head and path per thread, and the blocks in s2 and s3
  // with the pre-block state an override restores.
  typedef struct packed {
    bit        valid;
    bit [1:0]  tid;
    bit [9:0]  head;
    bit [15:0] path;
  } stage_t;

  bit          [    Bits-1:0] ref_history          [Threads];
  bit          [         9:0] ref_head             [Threads];
  bit          [        15:0] ref_path             [Threads];
  bit          [FoldBits-1:0] ref_folds            [Threads];
  bit                         ref_stale            [Threads];
  bit                         ref_wrapped          [Threads];
  checkpoint_t                saved                [Threads] [$];
  stage_t                     pipe_s2;
  stage_t                     pipe_s3;

  // Refold bookkeeping
  // A thread repaired in cycle x gets no s1 block in x+1. Unless the repair
  // was a restart, its folds are stale at the start of x+1 and refolded in
  // x+1.
  bit                         refold_due           [Threads];
  longint                     repair_cycle         [Threads];
  bit                         last_repair_valid;
  bit          [         1:0] last_repair_tid;

  // Run statistics
  int unsigned                errors;
  int unsigned                pushes;
  int unsigned                repairs;
  int unsigned                restarts;
  int unsigned                collisions;
  int unsigned                three_bit_repairs;
  int unsigned                wraps;
  int unsigned                overrides;
  int unsigned                override_over_push;
  int unsigned                repair_over_override;
  int unsigned                repair_with_override;
  int unsigned                three_threads;
  int unsigned                refold_then_push;
  int unsigned                back_to_back;
  int unsigned                wrap_pushes;
  int unsigned                wrap_refolds;
  int unsigned                fold_checks;

  // Seeded generator
  bit          [        63:0] rng_state;

  function automatic bit [31:0] next_random();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[31:0];
  endfunction

  function automatic int unsigned pick(int unsigned limit);
    return next_random() % limit;
  endfunction

  // Fresh folds
  // F(W, L) is the XOR over j < L of h[j] placed at bit j mod W, where
  // h[j] = ghist[head-1-j].
  // The lengths are read from a variable so that the loops stay loops in the
  // compiled model instead of being unrolled into thousands of statements.
  int fold_lengths[Tables] = Lengths;

  function automatic bit [FoldBits-1:0] fresh_folds(bit [Bits-1:0] history, bit [9:0] head);
    bit [FoldBits-1:0] folds = '0;
    for (int i = 0; i < Tables; i++) begin
      for (int j = 0; j < fold_lengths[i]; j++) begin
        if (history[10'(head-1-j)]) begin
          folds[IndexLsb+i*IndexWidth+j%IndexWidth] ^= 1'b1;
          folds[Tag1Lsb+i*Tag1Width+j%Tag1Width] ^= 1'b1;
          folds[Tag2Lsb+i*Tag2Width+j%Tag2Width] ^= 1'b1;
        end
      end
    end
    return folds;
  endfunction

  // Brings ref_folds up to date, the only caller of fresh_folds
  function automatic void refresh_folds();
    for (int t = 0; t < Threads; t++) begin
      if (ref_stale[t]) ref_folds[t] = fresh_folds(ref_history[t], ref_head[t]);
      ref_stale[t] = 1'b0;
    end
  endfunction

  // Reference operations
  function automatic void ref_clear(int t);
    ref_history[t] = '0;
    ref_head[t] = '0;
    ref_path[t] = '0;
    ref_stale[t] = 1'b1;
    ref_wrapped[t] = 1'b0;
  endfunction

  function automatic void ref_push(int t, bit value);
    ref_history[t][ref_head[t]] = value;
    ref_head[t] = ref_head[t] + 10'd1;
    ref_stale[t] = 1'b1;
    if (ref_head[t] == 10'd0) begin
      wraps++;
      ref_wrapped[t] = 1'b1;
    end
  endfunction

  function automatic void ref_shift_path(int t, bit [1:0] value);
    ref_path[t] = {ref_path[t][13:0], value};
  endfunction

  function automatic void ref_repair(int t, bit [1:0] kind, bit [3:0] offset, bit [2:0] branch_type,
                                     bit taken, checkpoint_t ck);
    int pushed = 0;
    if (kind == KindRestart) begin
      ref_clear(t);
      return;
    end
    ref_head[t]  = ck.head;
    ref_path[t]  = ck.path;
    ref_stale[t] = 1'b1;
    for (int i = 0; i < 2; i++) begin
      if (ck.slot_valid[i] && ck.slot_type[i] == TypeCond && ck.slot_offset[i] < offset) begin
        ref_push(t, ck.slot_taken[i]);
        pushed++;
      end
    end
    if (kind == KindMispredict && branch_type == TypeCond) begin
      ref_push(t, taken);
      pushed++;
    end
    if (kind == KindMispredict && taken) ref_shift_path(t, offset[1:0] ^ ck.window_bits);
    if (pushed == 3) three_bit_repairs++;
  endfunction

  // The override puts the thread back to the block's pre-block head and path
  // and applies the final block's bits.
  function automatic void ref_override(int t, bit [9:0] head, bit [15:0] path, bit [1:0] count,
                                       bit [1:0] bits, bit shift, bit [1:0] path_bits);
    ref_head[t]  = head;
    ref_path[t]  = path;
    ref_stale[t] = 1'b1;
    for (int i = 0; i < count; i++) ref_push(t, bits[i]);
    if (shift) ref_shift_path(t, path_bits);
  endfunction

  // DUT state by thread
  function automatic bit [Bits-1:0] dut_history(int t);
    case (t)
      0: return dut.g_thread[0].history;
      1: return dut.g_thread[1].history;
      2: return dut.g_thread[2].history;
      default: return dut.g_thread[3].history;
    endcase
  endfunction

  function automatic bit [9:0] dut_head(int t);
    case (t)
      0: return dut.g_thread[0].head_reg;
      1: return dut.g_thread[1].head_reg;
      2: return dut.g_thread[2].head_reg;
      default: return dut.g_thread[3].head_reg;
    endcase
  endfunction

  function automatic bit [15:0] dut_path(int t);
    case (t)
      0: return dut.g_thread[0].path_reg;
      1: return dut.g_thread[1].path_reg;
      2: return dut.g_thread[2].path_reg;
      default: return dut.g_thread[3].path_reg;
    endcase
  endfunction

  function automatic bit [FoldBits-1:0] dut_folds(int t);
    case (t)
      0: return {dut.g_thread[0].fold_tag2, dut.g_thread[0].fold_tag1, dut.g_thread[0].fold_idx};
      1: return {dut.g_thread[1].fold_tag2, dut.g_thread[1].fold_tag1, dut.g_thread[1].fold_idx};
      2: return {dut.g_thread[2].fold_tag2, dut.g_thread[2].fold_tag1, dut.g_thread[2].fold_idx};
      default:
      return {dut.g_thread[3].fold_tag2, dut.g_thread[3].fold_tag1, dut.g_thread[3].fold_idx};
    endcase
  endfunction

  function automatic void report(string what, int t, longint cycle, longint expected, longint seen);
    errors++;
    if (errors <= 10) begin
      $display("ERROR cycle %0d thread %0d %s: expected %0h seen %0h", cycle, t, what, expected,
               seen);
    end
  endfunction

  function automatic void report_history(int t, longint cycle, bit [Bits-1:0] expected,
                                         bit [Bits-1:0] seen);
    errors++;
    if (errors <= 10) begin
      $display("ERROR cycle %0d thread %0d history: expected %0h seen %0h", cycle, t, expected,
               seen);
    end
  endfunction

  // Names the first differing fold as table and kind
  function automatic void report_folds(string what, int t, longint cycle,
                                       bit [FoldBits-1:0] expected, bit [FoldBits-1:0] seen);
    string name = "?";
    for (int i = Tables - 1; i >= 0; i--) begin
      if (expected[Tag2Lsb+i*Tag2Width+:Tag2Width] != seen[Tag2Lsb+i*Tag2Width+:Tag2Width])
        name = $sformatf("FT2 of T%0d", i + 1);
      if (expected[Tag1Lsb+i*Tag1Width+:Tag1Width] != seen[Tag1Lsb+i*Tag1Width+:Tag1Width])
        name = $sformatf("FT1 of T%0d", i + 1);
      if (expected[IndexLsb+i*IndexWidth+:IndexWidth] != seen[IndexLsb+i*IndexWidth+:IndexWidth])
        name = $sformatf("FI of T%0d", i + 1);
    end
    errors++;
    if (errors <= 10) begin
      $display("ERROR cycle %0d thread %0d %s (%s, head %0d): expected %0h seen %0h", cycle, t,
               what, name, ref_head[t], expected, seen);
    end
  endfunction

  // State check at the start of a cycle
  // Folds are skipped only for a thread in its refold cycle.
  function automatic void compare_state(longint cycle);
    refresh_folds();
    for (int t = 0; t < Threads; t++) begin
      if (dut_head(t) !== ref_head[t]) report("head", t, cycle, ref_head[t], dut_head(t));
      if (dut_path(t) !== ref_path[t]) report("path", t, cycle, ref_path[t], dut_path(t));
      if (dut_history(t) !== ref_history[t]) begin
        report_history(t, cycle, ref_history[t], dut_history(t));
      end
      if (!refold_due[t]) begin
        fold_checks++;
        if (dut_folds(t) !== ref_folds[t])
          report_folds("folds", t, cycle, ref_folds[t], dut_folds(t));
      end
    end
  endfunction

  // Stimulus
  // A realistic block has its slots in offset order and a second slot only
  // behind a not-taken conditional, like the BTB gives. One in four
  // checkpoints is drawn with arbitrary slot fields to reach every repair
  // combination.
  function automatic checkpoint_t random_block();
    checkpoint_t block;
    bit [3:0] first_offset;
    block.head = '0;
    block.path = '0;
    block.window_bits = 2'(pick(4));
    block.slot_valid = '0;
    block.slot_taken = '0;
    block.slot_offset[0] = '0;
    block.slot_offset[1] = '0;
    block.slot_type[0] = '0;
    block.slot_type[1] = '0;
    if (pick(4) != 0) begin
      first_offset = 4'(pick(15));
      block.slot_valid[0] = 1'b1;
      block.slot_offset[0] = first_offset;
      block.slot_type[0] = (pick(3) != 0) ? TypeCond : 3'(1 + pick(5));
      block.slot_taken[0] = (block.slot_type[0] != TypeCond) || pick(2) != 0;
      if (!block.slot_taken[0] && pick(2) != 0) begin
        block.slot_valid[1]  = 1'b1;
        block.slot_offset[1] = first_offset + 4'(1 + pick(15 - first_offset));
        block.slot_type[1]   = (pick(3) != 0) ? TypeCond : 3'(1 + pick(5));
        block.slot_taken[1]  = (block.slot_type[1] != TypeCond) || pick(2) != 0;
      end
    end
    return block;
  endfunction

  function automatic checkpoint_t arbitrary_block();
    checkpoint_t block;
    block.head = '0;
    block.path = '0;
    block.window_bits = 2'(pick(4));
    block.slot_valid = 2'(pick(4));
    block.slot_taken = 2'(pick(4));
    for (int i = 0; i < 2; i++) begin
      block.slot_offset[i] = 4'(pick(16));
      block.slot_type[i]   = (pick(2) != 0) ? TypeCond : 3'(pick(6));
    end
    return block;
  endfunction

  // Push bits of a block in offset order, as the s1 stage must give them
  function automatic void block_push(checkpoint_t block, output bit [1:0] count,
                                     output bit [1:0] bits, output bit shift,
                                     output bit [1:0] path_bits);
    bit [3:0] end_offset = 4'd15;
    count = '0;
    bits  = '0;
    shift = 1'b0;
    for (int i = 0; i < 2; i++) begin
      if (block.slot_valid[i] && block.slot_type[i] == TypeCond) begin
        bits[count] = block.slot_taken[i];
        count++;
      end
      if (block.slot_valid[i] && block.slot_taken[i] && !shift) begin
        shift = 1'b1;
        end_offset = block.slot_offset[i];
      end
    end
    path_bits = end_offset[1:0] ^ block.window_bits;
  endfunction

  // Drives an s1 block from a drawn block
  checkpoint_t s1_block;

  task automatic drive_s1(bit valid, bit [1:0] tid, checkpoint_t block);
    bit [1:0] count;
    bit [1:0] bits;
    bit shift;
    bit [1:0] path_bits;
    block_push(block, count, bits, shift, path_bits);
    s1_block = block;
    valid_s1 = valid;
    tid_s1 = tid;
    push_count_s1 = count;
    // Bits above the count are junk and must be ignored
    push_bits_s1 = (count == 0) ? 2'(pick(4)) : (count == 1) ? {1'(pick(2)), bits[0]} : bits;
    path_shift_s1 = shift;
    path_bits_s1 = path_bits;
  endtask

  task automatic drive_repair(bit valid, bit [1:0] tid, bit [1:0] kind, bit [3:0] offset,
                              bit [2:0] branch_type, bit taken, checkpoint_t ck);
    repair_valid = valid;
    repair_tid = tid;
    repair_kind = kind;
    repair_offset = offset;
    repair_type = branch_type;
    repair_taken = taken;
    repair_head = ck.head;
    repair_path = ck.path;
    repair_window_bits = ck.window_bits;
    repair_slot_valid = ck.slot_valid;
    repair_slot_offset = ck.slot_offset;
    repair_slot_type = ck.slot_type;
    repair_slot_taken = ck.slot_taken;
  endtask

  task automatic drive_override(bit valid, bit [1:0] tid, bit [9:0] head, bit [15:0] path,
                                bit [1:0] count, bit [1:0] bits, bit shift, bit [1:0] path_bits);
    ovr_valid_s3 = valid;
    ovr_tid_s3 = tid;
    ovr_head_s3 = head;
    ovr_path_s3 = path;
    ovr_push_count_s3 = count;
    ovr_push_bits_s3 = bits;
    ovr_path_shift_s3 = shift;
    ovr_path_bits_s3 = path_bits;
  endtask

  // One cycle
  // Runs at every rising edge with the inputs the stimulus set at the
  // falling edge before. Checks the s1 outputs, then applies the cycle to the
  // reference in priority order (repair, override, s1 push) and moves the
  // pipeline. This is the only place that updates the reference.
  function automatic void apply_cycle(longint cycle);
    bit repair_hit;
    bit override_hit;
    bit push_hit;
    bit [1:0] count;
    bit [1:0] bits;
    bit shift;
    bit [1:0] path_bits;
    stage_t next_s2;
    stage_t next_s3;
    checkpoint_t ck;

    // The testbench itself must keep the grant rule
    if (valid_s1 && last_repair_valid && tid_s1 == last_repair_tid) begin
      $display("ERROR testbench drove an s1 block of thread %0d right after its repair", tid_s1);
      errors++;
    end

    // Pre-block state of the s1 thread
    if (head_s1 !== ref_head[tid_s1] || path_s1 !== ref_path[tid_s1]) begin
      report("head_s1/path_s1", tid_s1, cycle, {ref_head[tid_s1], ref_path[tid_s1]}, {
             head_s1, path_s1});
    end
    refresh_folds();
    if (!refold_due[tid_s1] && fold_s1 !== ref_folds[tid_s1]) begin
      report_folds("fold_s1", tid_s1, cycle, ref_folds[tid_s1], fold_s1);
    end

    repair_hit = repair_valid;
    override_hit = ovr_valid_s3 && !(repair_valid && repair_tid == ovr_tid_s3);
    push_hit = valid_s1 && !(repair_valid && repair_tid == tid_s1) &&
        !(override_hit && ovr_tid_s3 == tid_s1);

    // Case counts
    if (repair_hit && valid_s1 && tid_s1 == repair_tid) collisions++;
    if (ovr_valid_s3 && repair_valid && repair_tid == ovr_tid_s3) repair_over_override++;
    if (override_hit && valid_s1 && tid_s1 == ovr_tid_s3) override_over_push++;
    if (override_hit && repair_hit) repair_with_override++;
    if (override_hit && repair_hit && push_hit) three_threads++;
    if (push_hit && repair_cycle[tid_s1] == cycle - 2) refold_then_push++;
    if (repair_hit && last_repair_valid && last_repair_tid == repair_tid) back_to_back++;
    if (push_hit && push_count_s1 != 0 && ref_wrapped[tid_s1] && ref_head[tid_s1] != 0 &&
        ref_head[tid_s1] < 10'(Lengths[Tables-1]))
      wrap_pushes++;
    for (int t = 0; t < Threads; t++) begin
      if (refold_due[t] && ref_wrapped[t] && ref_head[t] != 0 &&
          ref_head[t] < 10'(Lengths[Tables-1]))
        wrap_refolds++;
    end

    // The s1 block leaves its pre-block state for s2
    next_s2.valid = push_hit;
    next_s2.tid = tid_s1;
    next_s2.head = ref_head[tid_s1];
    next_s2.path = ref_path[tid_s1];
    next_s3 = pipe_s2;
    if (repair_hit && next_s3.tid == repair_tid) next_s3.valid = 1'b0;
    if (override_hit && next_s3.tid == ovr_tid_s3) next_s3.valid = 1'b0;

    // Reference update
    for (int t = 0; t < Threads; t++) refold_due[t] = 1'b0;
    if (repair_hit) begin
      ck.head = repair_head;
      ck.path = repair_path;
      ck.window_bits = repair_window_bits;
      ck.slot_valid = repair_slot_valid;
      ck.slot_offset = repair_slot_offset;
      ck.slot_type = repair_slot_type;
      ck.slot_taken = repair_slot_taken;
      ref_repair(repair_tid, repair_kind, repair_offset, repair_type, repair_taken, ck);
      repairs++;
      if (repair_kind == KindRestart) begin
        restarts++;
        saved[repair_tid].delete();
      end else begin
        refold_due[repair_tid]   = 1'b1;
        repair_cycle[repair_tid] = cycle;
      end
    end
    if (override_hit) begin
      ref_override(ovr_tid_s3, ovr_head_s3, ovr_path_s3, ovr_push_count_s3, ovr_push_bits_s3,
                   ovr_path_shift_s3, ovr_path_bits_s3);
      overrides++;
    end
    if (push_hit) begin
      block_push(s1_block, count, bits, shift, path_bits);
      s1_block.head = ref_head[tid_s1];
      s1_block.path = ref_path[tid_s1];
      saved[tid_s1].push_back(s1_block);
      if (saved[tid_s1].size() > SavedPerThread) void'(saved[tid_s1].pop_front());
      for (int i = 0; i < count; i++) ref_push(tid_s1, bits[i]);
      if (shift) ref_shift_path(tid_s1, path_bits);
      pushes++;
    end
    last_repair_valid = repair_hit;
    last_repair_tid = repair_tid;
    pipe_s2 = next_s2;
    pipe_s3 = next_s3;
  endfunction

  // Reference and checks
  // The state check runs at every falling edge, after the rising edge that
  // updated the design and the reference.
  bit checking = 1'b0;
  longint cycle_count = 0;

  always @(posedge clk) begin
    if (!rst_n) reset_reference();
    else if (checking) apply_cycle(cycle_count);
    cycle_count++;
  end

  always @(negedge clk) begin
    if (checking) compare_state(cycle_count);
  end

  task automatic next_cycle();
    @(negedge clk);
  endtask

  // Right after an asynchronous reset every thread must be empty
  function automatic void check_cleared(longint cycle);
    for (int t = 0; t < Threads; t++) begin
      if (dut_head(
              t
          ) !== 10'd0 || dut_path(
              t
          ) !== 16'd0 || dut_history(
              t
          ) !== '0 || dut_folds(
              t
          ) !== '0)
        report("state under reset", t, cycle, 0, dut_head(t));
    end
  endfunction

  task automatic idle_inputs();
    checkpoint_t none;
    none = '0;
    drive_s1(1'b0, 2'd0, none);
    drive_repair(1'b0, 2'd0, KindMispredict, 4'd0, TypeCond, 1'b0, none);
    drive_override(1'b0, 2'd0, 10'd0, 16'd0, 2'd0, 2'd0, 1'b0, 2'd0);
  endtask

  task automatic reset_reference();
    for (int t = 0; t < Threads; t++) begin
      ref_clear(t);
      saved[t].delete();
      refold_due[t]   = 1'b0;
      repair_cycle[t] = -10;
    end
    pipe_s2 = '0;
    pipe_s3 = '0;
    last_repair_valid = 1'b0;
    last_repair_tid = '0;
  endtask

  task automatic reset_dut();
    idle_inputs();
    // Off the falling edge, so the state check never sees half a reset
    #2;
    rst_n = 1'b0;
    reset_reference();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // One run
  task automatic run_seed(longint seed, int cycles, int push_percent, int repair_percent,
                          int override_percent, int reset_cycle);
    checkpoint_t block;
    checkpoint_t ck;
    int index;
    bit [1:0] tid;
    bit [1:0] kind;
    bit valid;

    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ seed;
    reset_dut();
    checking = 1'b1;

    for (int cycle = 0; cycle < cycles; cycle++) begin
      // Reset in mid-run, with every request raised
      if (cycle == reset_cycle) begin
        #2;
        rst_n = 1'b0;
        valid_s1 = 1'b1;
        repair_valid = 1'b1;
        ovr_valid_s3 = 1'b1;
        reset_reference();
        #1;
        check_cleared(cycle);
        @(negedge clk);
        rst_n = 1'b1;
        idle_inputs();
        @(negedge clk);
        continue;
      end

      // Repair, sometimes the same thread again right away
      valid = pick(100) < repair_percent;
      tid   = (pick(3) == 0) ? tid_s1 : 2'(pick(Threads));
      if (last_repair_valid && pick(5) == 0) begin
        valid = 1'b1;
        tid   = last_repair_tid;
      end
      case (pick(
          10
      ))
        0: kind = KindRestart;
        1, 2: kind = KindReplay;
        3: kind = KindNotBranch;
        default: kind = KindMispredict;
      endcase
      if (saved[tid].size() != 0 && pick(4) != 0) begin
        index = pick(saved[tid].size());
        ck = saved[tid][index];
      end else begin
        ck = arbitrary_block();
        ck.head = 10'(pick(Bits));
        ck.path = 16'(pick(65536));
      end
      drive_repair(valid, tid, kind, 4'(pick(16)), (pick(2) != 0) ? TypeCond : 3'(pick(6)), pick(2
                   ) != 0, ck);
      if (!repair_valid && pick(4) == 0) repair_kind = 2'(pick(4));

      // Override of the s3 block unless the repair kills it. Now and then
      // we raise it for a killed block too, which the repair must win over.
      if (pipe_s3.valid && !(repair_valid && repair_tid == pipe_s3.tid) && pick(
              100
          ) < override_percent) begin
        drive_override(1'b1, pipe_s3.tid, pipe_s3.head, pipe_s3.path, 2'(pick(3)), 2'(pick(4)),
                       pick(2) != 0, 2'(pick(4)));
      end else if (pipe_s3.valid && repair_valid && repair_tid == pipe_s3.tid && pick(4) == 0) begin
        drive_override(1'b1, pipe_s3.tid, pipe_s3.head, pipe_s3.path, 2'(pick(3)), 2'(pick(4)),
                       pick(2) != 0, 2'(pick(4)));
      end else begin
        drive_override(1'b0, 2'(pick(Threads)), 10'(pick(Bits)), 16'(pick(65536)), 2'(pick(3)),
                       2'(pick(4)), pick(2) != 0, 2'(pick(4)));
      end

      // s1 block, never for a thread in its refold cycle
      tid = 2'(pick(Threads));
      if (last_repair_valid && tid == last_repair_tid) tid = tid + 2'(1 + pick(Threads - 1));
      block = random_block();
      drive_s1(pick(100) < push_percent, tid, block);

      next_cycle();
    end

    idle_inputs();
  endtask

  // Directed flush at slot 1
  // Block with a not-taken conditional at 4 and a taken conditional at 12,
  // mispredicted at 12: we expect 0 then 0 pushed on top of the checkpoint.
  task automatic run_directed();
    checkpoint_t ck;
    checking = 1'b0;
    reset_dut();

    @(negedge clk);
    valid_s1 = 1'b1;
    tid_s1 = 2'd2;
    push_count_s1 = 2'd2;
    push_bits_s1 = 2'b10;
    path_shift_s1 = 1'b1;
    path_bits_s1 = 2'b01;
    #1;
    if (head_s1 !== 10'd0 || path_s1 !== 16'd0) report("directed head_s1", 2, 0, 0, head_s1);
    @(negedge clk);
    valid_s1 = 1'b0;
    if (dut_head(2) !== 10'd2 || dut_path(2) !== 16'd1 || dut_history(2) [1:0] !== 2'b10) begin
      report("directed push", 2, 1, 26'h2_0001, {dut_history(2) [1:0], dut_head(2), dut_path(2)});
    end

    ck = '0;
    ck.window_bits = 2'b01;
    ck.slot_valid = 2'b11;
    ck.slot_offset = {4'd12, 4'd4};
    ck.slot_type = {TypeCond, TypeCond};
    ck.slot_taken = 2'b10;
    drive_repair(1'b1, 2'd2, KindMispredict, 4'd12, TypeCond, 1'b0, ck);
    @(negedge clk);
    repair_valid = 1'b0;
    if (dut_head(2) !== 10'd2 || dut_path(2) !== 16'd0 || dut_history(2) [1:0] !== 2'b00) begin
      report("directed repair", 2, 2, 26'h0_0000, {dut_history(2) [1:0], dut_head(2), dut_path(2)});
    end

    // Same flush at offset 12 but taken, with the window at bits 6:5 = 01
    repair_valid = 1'b1;
    repair_taken = 1'b1;
    @(negedge clk);
    repair_valid = 1'b0;
    if (dut_head(2) !== 10'd2 || dut_path(2) !== 16'd1 || dut_history(2) [1:0] !== 2'b10) begin
      report("directed taken repair", 2, 3, 26'h2_0001, {
             dut_history(2) [1:0], dut_head(2), dut_path(2)});
    end

    // Wrap of the head pointer
    repair_valid = 1'b1;
    repair_kind = KindReplay;
    repair_head = 10'd1023;
    repair_offset = 4'd15;
    repair_slot_taken = 2'b11;
    @(negedge clk);
    repair_valid = 1'b0;
    if (dut_head(
            2
        ) !== 10'd1 || dut_history(
            2
        ) [1023] !== 1'b1 || dut_history(
            2
        ) [1:0] !== 2'b11) begin
      report("directed wrap", 2, 4, 10'd1, dut_head(2));
    end
  endtask

  // Expected folds of a history that holds a single 1, j pushes back
  // (h[j] = 1). Worked by hand from the fold definition: table i sees it at
  // bit j mod W while j < L_i, and not at all once it has left the window.
  function automatic bit [FoldBits-1:0] single_one(int j);
    bit [FoldBits-1:0] folds = '0;
    for (int i = 0; i < Tables; i++) begin
      if (j < fold_lengths[i]) begin
        folds[IndexLsb+i*IndexWidth+j%IndexWidth] = 1'b1;
        folds[Tag1Lsb+i*Tag1Width+j%Tag1Width] = 1'b1;
        folds[Tag2Lsb+i*Tag2Width+j%Tag2Width] = 1'b1;
      end
    end
    return folds;
  endfunction

  // Directed fold walk across the buffer wrap
  // A repair of thread 1 to head 1000 pushes a single taken bit, while
  // thread 0 is overridden. The refold picks the bit up, and zeros are pushed
  // one or two at a time while thread 2 is repaired now and then. The bit
  // crosses the wrap and leaves the 640-bit window after 640 more pushes.
  task automatic run_walk();
    checkpoint_t ck;
    checkpoint_t none;
    int back;
    rng_state = 64'h0123_4567_89AB_CDEF;
    reset_dut();
    checking = 1'b1;
    none = '0;

    // Thread 0 gets a block in flight for the override below
    drive_s1(1'b1, 2'd0, random_block());
    next_cycle();
    idle_inputs();
    next_cycle();

    // Repair of thread 1 pushing the 1, override of thread 0 in the same cycle
    ck = '0;
    ck.head = 10'd1000;
    drive_repair(1'b1, 2'd1, KindMispredict, 4'd3, TypeCond, 1'b1, ck);
    if (!pipe_s3.valid) report("directed walk: no block in s3", 0, cycle_count, 1, 0);
    drive_override(1'b1, pipe_s3.tid, pipe_s3.head, pipe_s3.path, 2'd2, 2'b11, 1'b1, 2'b10);
    next_cycle();
    idle_inputs();

    // Refold cycle, then the walk
    if (dut_head(1) !== 10'd1001) report("directed walk head", 1, cycle_count, 1001, dut_head(1));
    next_cycle();
    back = 0;
    if (dut_folds(1) !== single_one(back)) begin
      report_folds("directed walk after refold", 1, cycle_count, single_one(back), dut_folds(1));
    end
    while (back < Lengths[Tables-1] + 3) begin
      checkpoint_t zeros = '0;
      zeros.slot_valid  = (back % 3 == 0) ? 2'b01 : 2'b11;
      zeros.slot_offset = {4'd9, 4'd2};
      drive_s1(1'b1, 2'd1, zeros);
      // Other threads keep the repair and override ports busy
      drive_repair(back % 7 == 0, 2'd2, KindReplay, 4'd15, TypeCond, 1'b0, random_block());
      next_cycle();
      back += (back % 3 == 0) ? 1 : 2;
      if (dut_folds(1) !== single_one(back)) begin
        report_folds("directed walk", 1, cycle_count, single_one(back), dut_folds(1));
      end
      idle_inputs();
    end
    if (ref_head[1] >= 10'd1000 || dut_head(1) !== ref_head[1]) begin
      report("directed walk did not wrap", 1, cycle_count, 0, dut_head(1));
    end

    // Back-to-back repairs of thread 1 to heads 9 and 10, each pushing a 1,
    // then a push right after the refold
    ck = '0;
    ck.head = 10'd9;
    drive_repair(1'b1, 2'd1, KindMispredict, 4'd3, TypeCond, 1'b1, ck);
    next_cycle();
    ck.head = 10'd10;
    drive_repair(1'b1, 2'd1, KindMispredict, 4'd3, TypeCond, 1'b1, ck);
    next_cycle();
    idle_inputs();
    next_cycle();
    drive_s1(1'b1, 2'd1, none);
    next_cycle();
    idle_inputs();
    next_cycle();
  endtask

  // Plusargs: +seed=N +cycles=N +push=P +repair=P +override=P, or +directed
  longint seed = 1;
  int cycles = 20000;
  int push_percent = 70;
  int repair_percent = 15;
  int override_percent = 20;

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("push=%d", push_percent));
    void'($value$plusargs("repair=%d", repair_percent));
    void'($value$plusargs("override=%d", override_percent));

    if ($test$plusargs("directed")) begin
      run_directed();
      run_walk();
      $display("directed: %0d fold checks, %0d wrap pushes, %0d refold-then-push", fold_checks,
               wrap_pushes, refold_then_push);
      if (wrap_pushes == 0 || refold_then_push == 0 || back_to_back == 0 ||
          repair_with_override == 0) begin
        $display("ERROR coverage: a directed case never occurred");
        errors++;
      end
    end else begin
      run_seed(seed, cycles, push_percent, repair_percent, override_percent, cycles / 2);
      $display("seed %0d: %0d pushes, %0d repairs, %0d restarts, %0d overrides,", seed, pushes,
               repairs, restarts, overrides);
      $display("  %0d same-thread repair and push, %0d three-bit repairs, %0d head wraps",
               collisions, three_bit_repairs, wraps);
      $display("  %0d override over push, %0d repair over override, %0d repair with override,",
               override_over_push, repair_over_override, repair_with_override);
      $display("  %0d three threads at once, %0d refold then push, %0d back-to-back repairs,",
               three_threads, refold_then_push, back_to_back);
      $display("  %0d pushes and %0d refolds with the 640-bit window across the wrap,",
               wrap_pushes, wrap_refolds);
      $display("  %0d fold checks", fold_checks);
      // A run that never reaches the interesting cases proves nothing.
      if (collisions == 0 || three_bit_repairs == 0 || wraps == 0 || restarts == 0 ||
          overrides == 0 || override_over_push == 0 || repair_over_override == 0 ||
          repair_with_override == 0 || three_threads == 0 || refold_then_push == 0 ||
          back_to_back == 0 || wrap_pushes == 0 || wrap_refolds == 0) begin
        $display("ERROR coverage: a required case never occurred");
        errors++;
      end
    end

    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
