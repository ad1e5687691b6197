// Unit testbench for hc_ghr
//
// We drive random s1 pushes and flush repairs on a fixed seed and keep our
// own copy of every thread's buffer, head and path, written from the history
// and flush-repair rules. Checkpoints come from the pre-block state the DUT
// reports for each pushed block, so repairs restore real earlier states.
module tb_ghr;

  localparam int Threads = 4;
  localparam int Bits = 1024;
  localparam int SavedPerThread = 16;

  localparam bit [1:0] KindMispredict = 2'd0;
  localparam bit [1:0] KindReplay = 2'd1;
  localparam bit [1:0] KindRestart = 2'd2;
  localparam bit [1:0] KindNotBranch = 2'd3;
  localparam bit [2:0] TypeCond = 3'd0;

  typedef struct packed {
    bit [9:0]       head;
    bit [15:0]      path;
    bit [1:0]       window_bits;
    bit [1:0]       slot_valid;
    bit [1:0][3:0]  slot_offset;
    bit [1:0][2:0]  slot_type;
    bit [1:0]       slot_taken;
  } checkpoint_t;

  // DUT ports
  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        valid_s1;
  logic [ 1:0] tid_s1;
  logic [ 1:0] push_count_s1;
  logic [ 1:0] push_bits_s1;
  logic        path_shift_s1;
  logic [ 1:0] path_bits_s1;
  logic [ 9:0] head_s1;
  logic [15:0] path_s1;
  logic        repair_valid;
  logic [ 1:0] repair_tid;
  logic [ 1:0] repair_kind;
  logic [ 3:0] repair_offset;
  logic [ 2:0] repair_type;
  logic        repair_taken;
  logic [ 9:0] repair_head;
  logic [15:0] repair_path;
  logic [ 1:0] repair_window_bits;
  logic [ 1:0] repair_slot_valid;
  logic [ 7:0] repair_slot_offset;
  logic [ 5:0] repair_slot_type;
  logic [ 1:0] repair_slot_taken;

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
  bit          [Bits-1:0] ref_history [Threads];
  bit          [     9:0] ref_head    [Threads];
  bit          [    15:0] ref_path    [Threads];
  checkpoint_t            saved       [Threads] [$];

  // Run statistics
  int unsigned            errors;
  int unsigned            pushes;
  int unsigned            repairs;
  int unsigned            restarts;
  int unsigned            collisions;
  int unsigned            three_bit_repairs;
  int unsigned            wraps;

  // Seeded generator
  bit          [    63:0] rng_state;

  function automatic bit [31:0] next_random();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[31:0];
  endfunction

  function automatic int unsigned pick(int unsigned limit);
    return next_random() % limit;
  endfunction

  // Reference operations
  function automatic void ref_clear(int t);
    ref_history[t] = '0;
    ref_head[t] = '0;
    ref_path[t] = '0;
  endfunction

  function automatic void ref_push(int t, bit value);
    ref_history[t][ref_head[t]] = value;
    ref_head[t] = ref_head[t] + 10'd1;
    if (ref_head[t] == 10'd0) wraps++;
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
    ref_head[t] = ck.head;
    ref_path[t] = ck.path;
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

  function automatic void report(string what, int t, longint cycle, longint expected,
                                 longint seen);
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

  function automatic void compare_state(longint cycle);
    for (int t = 0; t < Threads; t++) begin
      if (dut_head(t) !== ref_head[t]) report("head", t, cycle, ref_head[t], dut_head(t));
      if (dut_path(t) !== ref_path[t]) report("path", t, cycle, ref_path[t], dut_path(t));
      if (dut_history(t) !== ref_history[t]) begin
        report_history(t, cycle, ref_history[t], dut_history(t));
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
        block.slot_valid[1] = 1'b1;
        block.slot_offset[1] = first_offset + 4'(1 + pick(15 - first_offset));
        block.slot_type[1] = (pick(3) != 0) ? TypeCond : 3'(1 + pick(5));
        block.slot_taken[1] = (block.slot_type[1] != TypeCond) || pick(2) != 0;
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
      block.slot_type[i] = (pick(2) != 0) ? TypeCond : 3'(pick(6));
    end
    return block;
  endfunction

  // Push bits of a block in offset order, as the s1 stage must give them
  function automatic void block_push(checkpoint_t block, output bit [1:0] count,
                                     output bit [1:0] bits, output bit shift,
                                     output bit [1:0] path_bits);
    bit [3:0] end_offset = 4'd15;
    count = '0;
    bits = '0;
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

  // One run
  task automatic run_seed(longint seed, int cycles, int push_percent, int repair_percent,
                          int reset_cycle);
    checkpoint_t block;
    checkpoint_t ck;
    bit [1:0] count;
    bit [1:0] bits;
    bit shift;
    bit [1:0] path_bits;
    int index;

    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ seed;
    for (int t = 0; t < Threads; t++) begin
      ref_clear(t);
      saved[t].delete();
    end

    // Reset
    valid_s1 = 1'b0;
    repair_valid = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    compare_state(-1);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      compare_state(cycle);

      // Reset in mid-run
      if (cycle == reset_cycle) begin
        rst_n = 1'b0;
        valid_s1 = 1'b1;
        repair_valid = 1'b1;
        #1;
        for (int t = 0; t < Threads; t++) begin
          ref_clear(t);
          saved[t].delete();
        end
        compare_state(cycle);
        @(negedge clk);
        compare_state(cycle);
        rst_n = 1'b1;
        valid_s1 = 1'b0;
        repair_valid = 1'b0;
        continue;
      end

      // s1 block
      valid_s1 = pick(100) < push_percent;
      tid_s1 = 2'(pick(Threads));
      block = random_block();
      block_push(block, count, bits, shift, path_bits);
      push_count_s1 = count;
      push_bits_s1 = (count == 0) ? 2'(pick(4)) : (count == 1) ? {1'(pick(2)), bits[0]} : bits;
      path_shift_s1 = shift;
      path_bits_s1 = path_bits;

      // Repair
      repair_valid = pick(100) < repair_percent;
      repair_tid = (pick(3) == 0) ? tid_s1 : 2'(pick(Threads));
      case (pick(10))
        0: repair_kind = KindRestart;
        1, 2: repair_kind = KindReplay;
        3: repair_kind = KindNotBranch;
        default: repair_kind = KindMispredict;
      endcase
      repair_offset = 4'(pick(16));
      repair_type = (pick(2) != 0) ? TypeCond : 3'(pick(6));
      repair_taken = pick(2) != 0;
      if (saved[repair_tid].size() != 0 && pick(4) != 0) begin
        index = pick(saved[repair_tid].size());
        ck = saved[repair_tid][index];
      end else begin
        ck = arbitrary_block();
        ck.head = 10'(pick(Bits));
        ck.path = 16'(pick(65536));
      end
      repair_head = ck.head;
      repair_path = ck.path;
      repair_window_bits = ck.window_bits;
      repair_slot_valid = ck.slot_valid;
      repair_slot_offset = ck.slot_offset;
      repair_slot_type = ck.slot_type;
      repair_slot_taken = ck.slot_taken;
      if (!repair_valid && pick(4) == 0) begin
        repair_kind = 2'(pick(4));
      end

      // Pre-block state of the s1 thread
      #1;
      if (head_s1 !== ref_head[tid_s1] || path_s1 !== ref_path[tid_s1]) begin
        report("head_s1/path_s1", tid_s1, cycle, {ref_head[tid_s1], ref_path[tid_s1]},
               {head_s1, path_s1});
      end

      // Reference update
      if (repair_valid) begin
        ref_repair(repair_tid, repair_kind, repair_offset, repair_type, repair_taken, ck);
        repairs++;
        if (repair_kind == KindRestart) restarts++;
        if (valid_s1 && tid_s1 == repair_tid) collisions++;
      end
      if (valid_s1 && !(repair_valid && repair_tid == tid_s1)) begin
        block.head = ref_head[tid_s1];
        block.path = ref_path[tid_s1];
        saved[tid_s1].push_back(block);
        if (saved[tid_s1].size() > SavedPerThread) void'(saved[tid_s1].pop_front());
        for (int i = 0; i < count; i++) ref_push(tid_s1, bits[i]);
        if (shift) ref_shift_path(tid_s1, path_bits);
        pushes++;
      end
    end

    @(negedge clk);
    compare_state(cycles);
    valid_s1 = 1'b0;
    repair_valid = 1'b0;
  endtask

  // Directed flush at slot 1
  // Block with a not-taken conditional at 4 and a taken conditional at 12,
  // mispredicted at 12: we expect 0 then 0 pushed on top of the checkpoint.
  task automatic run_directed();
    checkpoint_t ck;
    for (int t = 0; t < Threads; t++) ref_clear(t);
    valid_s1 = 1'b0;
    repair_valid = 1'b0;
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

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
    if (dut_head(2) !== 10'd2 || dut_path(2) !== 16'd1 || dut_history(2)[1:0] !== 2'b10) begin
      report("directed push", 2, 1, 26'h2_0001, {dut_history(2)[1:0], dut_head(2), dut_path(2)});
    end

    repair_valid = 1'b1;
    repair_tid = 2'd2;
    repair_kind = KindMispredict;
    repair_offset = 4'd12;
    repair_type = TypeCond;
    repair_taken = 1'b0;
    repair_head = 10'd0;
    repair_path = 16'd0;
    repair_window_bits = 2'b01;
    repair_slot_valid = 2'b11;
    repair_slot_offset = {4'd12, 4'd4};
    repair_slot_type = {TypeCond, TypeCond};
    repair_slot_taken = 2'b10;
    @(negedge clk);
    repair_valid = 1'b0;
    if (dut_head(2) !== 10'd2 || dut_path(2) !== 16'd0 || dut_history(2)[1:0] !== 2'b00) begin
      report("directed repair", 2, 2, 26'h0_0000,
             {dut_history(2)[1:0], dut_head(2), dut_path(2)});
    end

    // Same flush at offset 12 but taken, with the window at bits 6:5 = 01
    repair_valid = 1'b1;
    repair_taken = 1'b1;
    @(negedge clk);
    repair_valid = 1'b0;
    if (dut_head(2) !== 10'd2 || dut_path(2) !== 16'd1 || dut_history(2)[1:0] !== 2'b10) begin
      report("directed taken repair", 2, 3, 26'h2_0001,
             {dut_history(2)[1:0], dut_head(2), dut_path(2)});
    end

    // Wrap of the head pointer
    repair_valid = 1'b1;
    repair_kind = KindReplay;
    repair_head = 10'd1023;
    repair_offset = 4'd15;
    repair_slot_taken = 2'b11;
    @(negedge clk);
    repair_valid = 1'b0;
    if (dut_head(2) !== 10'd1 || dut_history(2)[1023] !== 1'b1 || dut_history(2)[1:0] !== 2'b11) begin
      report("directed wrap", 2, 4, 10'd1, dut_head(2));
    end
  endtask

  // Plusargs: +seed=N +cycles=N +push=P +repair=P, or +directed
  longint seed = 1;
  int cycles = 20000;
  int push_percent = 70;
  int repair_percent = 15;

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("push=%d", push_percent));
    void'($value$plusargs("repair=%d", repair_percent));

    if ($test$plusargs("directed")) begin
      run_directed();
    end else begin
      run_seed(seed, cycles, push_percent, repair_percent, cycles / 2);
      $display("seed %0d: %0d pushes, %0d repairs, %0d restarts, %0d same-thread collisions,",
               seed, pushes, repairs, restarts, collisions);
      $display("  %0d three-bit repairs, %0d head wraps", three_bit_repairs, wraps);
      // A run that never reaches the interesting cases proves nothing.
      if (collisions == 0 || three_bit_repairs == 0 || wraps == 0 || restarts == 0) begin
        $display("ERROR coverage: a required case never occurred");
        errors++;
      end
    end

    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
