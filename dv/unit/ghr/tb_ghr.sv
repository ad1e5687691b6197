// hc_ghr unit testbench, checked against the history model in ghr_ref.cc
`timescale 1ns / 1ps

package tb_ghr_pkg;
  `include "hc_params.vh"


  import "DPI-C" function void ghr_ref_reset(input int seed);
  import "DPI-C" function void ghr_ref_push(input int tid, input int count, input int bits,
                                            input int path_shift, input int path_bits);
  import "DPI-C" function void ghr_ref_override(input int tid, input int head, input int path,
                                                input int count, input int bits,
                                                input int path_shift, input int path_bits);
  import "DPI-C" function int ghr_ref_repair(input int tid, input int kind, input int offset,
                                             input int branch_type, input int taken,
                                             input int head, input int path,
                                             input int window_bits, input int slot_valid,
                                             input int slot_offset, input int slot_type,
                                             input int slot_taken);
  import "DPI-C" function int ghr_ref_head(input int tid);
  import "DPI-C" function int ghr_ref_path(input int tid);
  import "DPI-C" function int ghr_ref_wraps(input int tid);
  import "DPI-C" function void ghr_ref_folds(input int tid, output bit [HC_FOLDS_W-1:0] folds);
  import "DPI-C" function int ghr_ref_selftest(input int seed);

  localparam integer FTQ_LIMIT = HC_FTQ_THREAD_MAX;
  localparam integer MAX_ERRORS = 20;

  // Block as seen by hc_ghr: its window slots, the directions that shape it
  // and the checkpoint the FTQ would keep for it
  typedef struct {
    bit       valid;
    int       tid;
    int       head;
    int       path;
    int       start;
    int       window_bits;
    int       window_count;
    bit [7:0] window_offset;
    bit [5:0] window_type;
    bit [1:0] direction;
    int       end_offset;
    bit       taken;
    int       count;
    bit [1:0] bits;
    bit [1:0] slot_valid;
    bit [7:0] slot_offset;
    bit [5:0] slot_type;
    bit [1:0] slot_taken;
    longint   ready;
  } block_t;

  typedef struct {
    bit       valid;
    int       tid;
    int       entry;
    int       kind;
    int       offset;
    int       branch_type;
    bit       taken;
    int       head;
    int       path;
    int       window_bits;
    bit [1:0] slot_valid;
    bit [7:0] slot_offset;
    bit [5:0] slot_type;
    bit [1:0] slot_taken;
  } repair_t;

  class Bench;
    // Knobs
    int unsigned seed = 1;
    int          cycles = 20000;
    int          push_rate = 70;
    int          override_rate = 20;
    int          flush_rate = 8;
    int          restart_rate = 0;
    int          threads = 4;
    int          reset_at = 0;
    int          min_wraps = 0;

    // Testbench state
    longint      cycle;
    bit   [63:0] random_state;
    int          errors;
    block_t      empty_block;
    repair_t     empty_repair;
    block_t      plan_s1;
    block_t      plan_final;
    bit          plan_override;
    repair_t     plan_repair;
    block_t      stage2;
    block_t      stage3;
    block_t      ftq        [4][$];
    bit          started    [4];
    longint      refold_cycle[4];
    longint      repair_cycle[4];
    int          last_repair_tid;

    // Coverage of the cases, some of them required by a test
    longint      fold_checks;
    longint      fold_wrap_checks[HC_TAGE_TABLES];
    int          push_straddle[HC_TAGE_TABLES];
    int          override_straddle[HC_TAGE_TABLES];
    int          refold_wrap[HC_TAGE_TABLES];
    int          s1_counts[3];
    int          override_counts[3];
    int          repair_counts[4];
    int          repair_kinds[4];
    int          meet_all_one;
    int          meet_repair_override;
    int          meet_repair_s1;
    int          meet_override_s1;
    int          meet_three_threads;
    int          back_to_back;
    int          lookup_after_refold;
    int          override_after_repair;
    int          busy_refold_cycles;
    int          slot1_flushes;
    int          restarts_after_reset;

    // Random numbers (xorshift64)
    function int unsigned next_random();
      random_state ^= random_state << 13;
      random_state ^= random_state >> 7;
      random_state ^= random_state << 17;
      return random_state[47:16];
    endfunction

    function int below(int limit);
      return int'(next_random() % limit);
    endfunction

    function bit chance(int percent);
      return below(100) < percent;
    endfunction

    // Block shapes
    function block_t shape(block_t block);
      int     offset;
      int     kind;
      bit     direction;
      block.end_offset = 15;
      block.taken = 1'b0;
      block.count = 0;
      block.bits = 2'b00;
      block.slot_valid = 2'b00;
      block.slot_offset = 8'h00;
      block.slot_type = 6'h00;
      block.slot_taken = 2'b00;
      for (int i = 0; i < 2; i++) begin
        if (i < block.window_count && !block.taken) begin
          offset = int'(block.window_offset[4*i+:4]);
          kind = int'(block.window_type[3*i+:3]);
          direction = (kind != int'(HC_TYPE_COND)) || block.direction[i];
          block.slot_valid[i] = 1'b1;
          block.slot_offset[4*i+:4] = offset[3:0];
          block.slot_type[3*i+:3] = kind[2:0];
          block.slot_taken[i] = direction;
          if (kind == int'(HC_TYPE_COND)) begin
            block.bits[block.count] = direction;
            block.count++;
          end
          if (direction) begin
            block.taken = 1'b1;
            block.end_offset = offset;
          end
        end
      end
      return block;
    endfunction

    function int path_bits_of(block_t block);
      return (block.end_offset ^ block.window_bits) & 3;
    endfunction

    function block_t open_block(int tid);
      block_t block = empty_block;
      block.valid = 1'b1;
      block.tid = tid;
      block.head = ghr_ref_head(tid);
      block.path = ghr_ref_path(tid);
      block.window_bits = below(4);
      return block;
    endfunction

    function int random_type();
      return chance(70) ? int'(HC_TYPE_COND) : 1 + below(5);
    endfunction

    function block_t random_block(int tid);
      block_t block = open_block(tid);
      int     first;
      int     second;
      block.start = below(16);
      block.window_count = below(10) < 1 ? 0 : (below(10) < 4 ? 1 : 2);
      if (block.start == 15 && block.window_count == 2) block.window_count = 1;
      first = block.start + below(16 - block.start - (block.window_count == 2 ? 1 : 0));
      second = first + 1 + below(16 - first - 1 > 0 ? 16 - first - 1 : 1);
      block.window_offset = {second[3:0], first[3:0]};
      block.window_type = {3'(random_type()), 3'(random_type())};
      block.direction = {chance(35), chance(35)};
      return shape(block);
    endfunction

    // A block that pushes exactly the given bits. Only the last pushed bit of
    // a block can be taken, so two pushed bits always start with a 0.
    function block_t counted_block(int tid, int count, bit [1:0] bits);
      block_t block = open_block(tid);
      block.start = below(4);
      case (count)
        0: begin
          block.window_count = below(2);
          block.window_offset = {4'd0, 4'(block.start + 3)};
          block.window_type = {3'd0, HC_TYPE_JUMP};
        end
        1: begin
          block.window_count = bits[0] ? 1 : 1 + below(2);
          block.window_offset = {4'(block.start + 9), 4'(block.start + 2)};
          block.window_type = {HC_TYPE_CALL, HC_TYPE_COND};
          block.direction = {1'b1, bits[0]};
        end
        default: begin
          block.window_count = 2;
          block.window_offset = {4'(block.start + 7), 4'(block.start + 1)};
          block.window_type = {HC_TYPE_COND, HC_TYPE_COND};
          block.direction = {bits[1], 1'b0};
        end
      endcase
      block = shape(block);
      if (block.count != count || (block.bits & 2'((1 << count) - 1)) != (bits & 2'((1 << count) - 1)))
          begin
        $display("ERROR testbench: counted block pushes %0d bits %b, asked %0d bits %b", block.count,
                 block.bits, count, bits);
        errors++;
      end
      return block;
    endfunction

    // Final block of the block in s3, with new directions for its conditional slots
    function bit redraw(block_t block, bit [1:0] direction, output block_t final_block);
      final_block = block;
      final_block.direction = direction;
      final_block = shape(final_block);
      return final_block.end_offset != block.end_offset || final_block.taken != block.taken;
    endfunction

    // Flushes
    function repair_t flush_of(int tid, int entry, int kind, int offset, int branch_type,
                                         bit taken);
      repair_t repair = empty_repair;
      block_t  block = ftq[tid][entry];
      repair.valid = 1'b1;
      repair.tid = tid;
      repair.entry = entry;
      repair.kind = kind;
      repair.offset = offset;
      repair.branch_type = branch_type;
      repair.taken = taken;
      repair.head = block.head;
      repair.path = block.path;
      repair.window_bits = block.window_bits;
      repair.slot_valid = block.slot_valid;
      repair.slot_offset = block.slot_offset;
      repair.slot_type = block.slot_type;
      repair.slot_taken = block.slot_taken;
      return repair;
    endfunction

    // Every field but the thread and kind is junk on a restart
    function repair_t restart_of(int tid);
      repair_t repair = empty_repair;
      repair.valid = 1'b1;
      repair.tid = tid;
      repair.entry = -1;
      repair.kind = int'(HC_FLUSH_RESTART);
      repair.offset = below(16);
      repair.branch_type = below(8);
      repair.taken = chance(50);
      repair.head = below(1024);
      repair.path = below(65536);
      repair.window_bits = below(4);
      repair.slot_valid = 2'(below(4));
      repair.slot_offset = 8'(below(256));
      repair.slot_type = 6'(below(64));
      repair.slot_taken = 2'(below(4));
      return repair;
    endfunction

    function int ready_entries(int tid);
      int count = 0;
      foreach (ftq[tid][i]) if (ftq[tid][i].ready <= cycle) count++;
      return count;
    endfunction

    function repair_t random_flush(int tid);
      int     ready = ready_entries(tid);
      int     entry;
      int     kind;
      int     offset;
      int     branch_type;
      int     slot;
      block_t block;
      if (ready == 0) return empty_repair;
      entry = chance(90) ? ready - 1 - below(ready < 4 ? ready : 4) : below(ready);
      block = ftq[tid][entry];
      kind = below(100) < 70 ? int'(HC_FLUSH_MISPREDICT) :
          (chance(50) ? int'(HC_FLUSH_REPLAY) : int'(HC_FLUSH_NOTBRANCH));
      slot = below(2);
      if (!block.slot_valid[slot]) slot = 0;
      if (block.slot_valid[slot] && chance(60)) begin
        offset = int'(block.slot_offset[4*slot+:4]);
        branch_type = int'(block.slot_type[3*slot+:3]);
      end else begin
        offset = chance(80) ? block.start + below(block.end_offset - block.start + 1) : below(16);
        branch_type = random_type();
        for (int i = 0; i < 2; i++) begin
          if (block.slot_valid[i] && int'(block.slot_offset[4*i+:4]) == offset) begin
            branch_type = int'(block.slot_type[3*i+:3]);
          end
        end
      end
      return flush_of(tid, entry, kind, offset, branch_type, chance(50));
    endfunction

    // Legality of a plan, so that directed cases cannot drive what the pipeline never does
    function bit legal_s1(int tid);
      return started[tid] && last_repair_tid != tid;
    endfunction

    task stimulus_error(string text);
      $display("ERROR testbench cycle %0d: %s", cycle, text);
      errors++;
    endtask

    // Checks
    task mismatch(string what, int tid, string expected, string seen);
      errors++;
      if (errors <= MAX_ERRORS) begin
        $display("ERROR cycle %0d thread %0d %s: expected %s, seen %s", cycle, tid, what, expected,
                 seen);
      end
    endtask

    task check_state(int tid, bit folds_due, logic [9:0] head, logic [15:0] path,
                     logic [HC_FOLDS_W-1:0] folds);
      bit [HC_FOLDS_W-1:0] expected;
      if (head !== 10'(ghr_ref_head(tid))) begin
        mismatch("head_s1", tid, $sformatf("%0d", ghr_ref_head(tid)), $sformatf("%0d", head));
      end
      if (path !== 16'(ghr_ref_path(tid))) begin
        mismatch("path_s1", tid, $sformatf("%h", ghr_ref_path(tid)), $sformatf("%h", path));
      end
      if (!folds_due) return;
      ghr_ref_folds(tid, expected);
      fold_checks++;
      for (int table_number = 0; table_number < HC_TAGE_TABLES; table_number++) begin
        if (head > 0 && head < length_of(table_number)) fold_wrap_checks[table_number]++;
      end
      if (folds !== expected) begin
        for (int table_number = 0; table_number < HC_TAGE_TABLES; table_number++) begin
          check_fold($sformatf("FI%0d", table_number + 1), tid,
                     HC_FOLD_IDX_LSB + HC_FOLD_IDX_W * table_number, HC_FOLD_IDX_W, expected, folds);
          check_fold($sformatf("FT1_%0d", table_number + 1), tid,
                     HC_FOLD_TAG1_LSB + HC_FOLD_TAG1_W * table_number, HC_FOLD_TAG1_W, expected, folds);
          check_fold($sformatf("FT2_%0d", table_number + 1), tid,
                     HC_FOLD_TAG2_LSB + HC_FOLD_TAG2_W * table_number, HC_FOLD_TAG2_W, expected, folds);
        end
      end
    endtask

    task check_fold(string name, int tid, int lsb, int width, bit [HC_FOLDS_W-1:0] expected,
                    logic [HC_FOLDS_W-1:0] folds);
      bit [HC_FOLDS_W-1:0] mask = ((HC_FOLDS_W'(1) << width) - 1) << lsb;
      if ((folds & mask) !== (expected & mask)) begin
        mismatch({"fold ", name}, tid, $sformatf("%h", (expected & mask) >> lsb),
                 $sformatf("%h", (folds & mask) >> lsb));
      end
    endtask

    function int length_of(int table_number);
      case (table_number)
        0: return HC_HIST_LEN_1;
        1: return HC_HIST_LEN_2;
        2: return HC_HIST_LEN_3;
        3: return HC_HIST_LEN_4;
        4: return HC_HIST_LEN_5;
        5: return HC_HIST_LEN_6;
        default: return HC_HIST_LEN_7;
      endcase
    endfunction

    function void clear();
      ghr_ref_reset(int'(seed));
      for (int tid = 0; tid < 4; tid++) begin
        started[tid] = 1'b0;
        ftq[tid].delete();
        refold_cycle[tid] = -1;
        repair_cycle[tid] = -100;
      end
      stage2 = empty_block;
      stage3 = empty_block;
      plan_s1 = empty_block;
      plan_override = 1'b0;
      plan_repair = empty_repair;
      last_repair_tid = -1;
    endfunction

    // The s1 block is neither repaired nor overridden away in this cycle
    function bit s1_lives();
      return plan_s1.valid && !repaired(plan_s1.tid) &&
          !(plan_override && plan_final.tid == plan_s1.tid);
    endfunction

    function bit repaired(int tid);
      return plan_repair.valid && plan_repair.tid == tid;
    endfunction

    function bit overridden(int tid);
      return plan_override && !repaired(plan_final.tid) && plan_final.tid == tid;
    endfunction

    task validate_plan();
      if (plan_s1.valid && !legal_s1(plan_s1.tid)) begin
        stimulus_error($sformatf("s1 block of thread %0d not allowed", plan_s1.tid));
      end
      if (plan_override && (!stage3.valid || stage3.tid != plan_final.tid)) begin
        stimulus_error("override without its block in s3");
      end
      if (plan_repair.valid && plan_repair.kind != int'(HC_FLUSH_RESTART)) begin
        if (!started[plan_repair.tid] || plan_repair.entry >= ready_entries(plan_repair.tid)) begin
          stimulus_error($sformatf("flush of thread %0d names no ready block", plan_repair.tid));
        end
      end
    endtask

    // Case counters, taken before the model moves
    task count_cases();
      bit s1_acts = plan_s1.valid && !repaired(plan_s1.tid) && !overridden(plan_s1.tid);
      bit override_acts = plan_override && !repaired(plan_final.tid);
      if (plan_repair.valid && plan_override && plan_s1.valid && plan_repair.tid == plan_final.tid &&
          plan_s1.tid == plan_repair.tid) begin
        meet_all_one++;
      end
      if (plan_repair.valid && plan_override && plan_repair.tid == plan_final.tid) begin
        meet_repair_override++;
      end
      if (plan_repair.valid && plan_s1.valid && plan_repair.tid == plan_s1.tid) meet_repair_s1++;
      if (plan_override && plan_s1.valid && plan_final.tid == plan_s1.tid) meet_override_s1++;
      if (plan_repair.valid && plan_override && plan_s1.valid && plan_repair.tid != plan_final.tid &&
          plan_s1.tid != plan_repair.tid && plan_s1.tid != plan_final.tid) begin
        meet_three_threads++;
      end
      if (plan_repair.valid && last_repair_tid == plan_repair.tid) back_to_back++;
      if (s1_acts) begin
        s1_counts[plan_s1.count]++;
        if (repair_cycle[plan_s1.tid] == cycle - 2) lookup_after_refold++;
      end
      if (override_acts) begin
        override_counts[plan_final.count]++;
        if (repair_cycle[plan_final.tid] == cycle - 4) override_after_repair++;
      end
      for (int tid = 0; tid < 4; tid++) begin
        if (refold_cycle[tid] == cycle && (plan_repair.valid || plan_override || plan_s1.valid)) begin
          busy_refold_cycles++;
        end
      end
      for (int table_number = 0; table_number < HC_TAGE_TABLES; table_number++) begin
        if (s1_acts && plan_s1.count == 2 && plan_s1.head == length_of(table_number) - 1) begin
          push_straddle[table_number]++;
        end
        if (override_acts && plan_final.count == 2 &&
            plan_final.head == length_of(table_number) - 1) begin
          override_straddle[table_number]++;
        end
      end
      if (plan_repair.valid && plan_repair.kind == int'(HC_FLUSH_MISPREDICT) &&
          plan_repair.branch_type == int'(HC_TYPE_COND) && plan_repair.slot_valid == 2'b11 &&
          plan_repair.slot_type == {HC_TYPE_COND, HC_TYPE_COND} &&
          plan_repair.offset == int'(plan_repair.slot_offset[7:4])) begin
        slot1_flushes++;
      end
    endtask

    // Model and pipeline after the clock edge, with repair over override over s1 for one thread
    function void update();
      bit     override_acts;
      int     pushed;
      int     tid;
      block_t entry;

      // Model, with repair over override over s1 for one thread
      override_acts = plan_override && !repaired(plan_final.tid);
      if (plan_repair.valid) begin
        tid = plan_repair.tid;
        pushed = ghr_ref_repair(tid, plan_repair.kind, plan_repair.offset, plan_repair.branch_type,
                                int'(plan_repair.taken), plan_repair.head, plan_repair.path,
                                plan_repair.window_bits, int'(plan_repair.slot_valid),
                                int'(plan_repair.slot_offset), int'(plan_repair.slot_type),
                                int'(plan_repair.slot_taken));
        repair_counts[pushed]++;
        repair_kinds[plan_repair.kind]++;
        if (plan_repair.kind == int'(HC_FLUSH_RESTART)) begin
          started[tid] = 1'b1;
          ftq[tid].delete();
        end else begin
          while (ftq[tid].size() > plan_repair.entry + 1) void'(ftq[tid].pop_back());
          refold_cycle[tid] = cycle + 1;
          for (int table_number = 0; table_number < HC_TAGE_TABLES; table_number++) begin
            if (ghr_ref_head(tid) > 0 && ghr_ref_head(tid) < length_of(table_number)) begin
              refold_wrap[table_number]++;
            end
          end
        end
        repair_cycle[tid] = cycle;
      end
      if (override_acts) begin
        ghr_ref_override(plan_final.tid, plan_final.head, plan_final.path, plan_final.count,
                         int'(plan_final.bits), int'(plan_final.taken), path_bits_of(plan_final));
      end
      if (plan_s1.valid && !repaired(plan_s1.tid) && !(override_acts && plan_final.tid == plan_s1.tid))
          begin
        ghr_ref_push(plan_s1.tid, plan_s1.count, int'(plan_s1.bits), int'(plan_s1.taken),
                     path_bits_of(plan_s1));
      end

      // Pipeline: a repair kills s1 to s3 of its thread, an override s1 and s2
      if (stage3.valid && !repaired(stage3.tid)) begin
        entry = override_acts ? plan_final : stage3;
        entry.ready = cycle + 2;
        ftq[entry.tid].push_back(entry);
        if (ftq[entry.tid].size() > FTQ_LIMIT) void'(ftq[entry.tid].pop_front());
      end
      stage3 = empty_block;
      if (stage2.valid && !repaired(stage2.tid) && !(override_acts && plan_final.tid == stage2.tid))
        stage3 = stage2;
      stage2 = empty_block;
      if (plan_s1.valid && !repaired(plan_s1.tid) && !(override_acts && plan_final.tid == plan_s1.tid))
        stage2 = plan_s1;

      last_repair_tid = plan_repair.valid ? plan_repair.tid : -1;
      plan_s1 = empty_block;
      plan_override = 1'b0;
      plan_repair = empty_repair;
      cycle++;
    endfunction

    // Random traffic
    task plan_random();
      int     tid;
      int     choices[$];
      block_t final_block;
      if (stage3.valid && chance(override_rate)) begin
        for (int tries = 0; tries < 4 && !plan_override; tries++) begin
          if (redraw(stage3, 2'(below(4)), final_block)) begin
            plan_override = 1'b1;
            plan_final = final_block;
          end
        end
      end

      if (chance(flush_rate)) begin
        tid = below(threads);
        if (chance(30) && plan_override) tid = plan_final.tid;
        if (!started[tid] || chance(restart_rate)) plan_repair = restart_of(tid);
        else plan_repair = random_flush(tid);
      end

      if (chance(push_rate)) begin
        for (int i = 0; i < threads; i++) if (legal_s1(i)) choices.push_back(i);
        if (choices.size() > 0) begin
          tid = choices[below(choices.size())];
          if (chance(25) && plan_repair.valid && legal_s1(plan_repair.tid)) tid = plan_repair.tid;
          if (chance(25) && plan_override && legal_s1(plan_final.tid)) tid = plan_final.tid;
          plan_s1 = random_block(tid);
        end
      end
    endtask

    task require(string name, longint value, longint minimum);
      if (value < minimum) begin
        $display("ERROR case %s reached %0d times, at least %0d required", name, value, minimum);
        errors++;
      end
    endtask

    task report(bit directed);
      string line;
      $display("fold checks %0d", fold_checks);
      line = "wrap checks";
      for (int i = 0; i < HC_TAGE_TABLES; i++) line = {line, $sformatf(" %0d", fold_wrap_checks[i])};
      $display("%s", line);
      line = "straddling pushes s1/override/refold";
      for (int i = 0; i < HC_TAGE_TABLES; i++) begin
        line = {line, $sformatf(" %0d/%0d/%0d", push_straddle[i], override_straddle[i], refold_wrap[i])};
      end
      $display("%s", line);
      $display("s1 pushes of 0/1/2 bits %0d/%0d/%0d, overrides %0d/%0d/%0d", s1_counts[0],
               s1_counts[1], s1_counts[2], override_counts[0], override_counts[1],
               override_counts[2]);
      $display("repairs pushing 0/1/2/3 bits %0d/%0d/%0d/%0d, kinds %0d/%0d/%0d/%0d",
               repair_counts[0], repair_counts[1], repair_counts[2], repair_counts[3],
               repair_kinds[0], repair_kinds[1], repair_kinds[2], repair_kinds[3]);
      $display("meetings: all on one thread %0d, repair+override %0d, repair+s1 %0d, override+s1 %0d, three threads %0d",
               meet_all_one, meet_repair_override, meet_repair_s1, meet_override_s1,
               meet_three_threads);
      $display("back-to-back flushes %0d, lookups at c+2 %0d, overrides 4 cycles after a flush %0d, busy refold cycles %0d, slot 1 flushes %0d",
               back_to_back, lookup_after_refold, override_after_repair, busy_refold_cycles,
               slot1_flushes);
      $display("head wraps %0d %0d %0d %0d", ghr_ref_wraps(0), ghr_ref_wraps(1), ghr_ref_wraps(2),
               ghr_ref_wraps(3));

      if (directed) begin
        for (int i = 0; i < HC_TAGE_TABLES; i++) begin
          require($sformatf("s1 straddle T%0d", i + 1), push_straddle[i], 1);
          require($sformatf("override straddle T%0d", i + 1), override_straddle[i], 1);
          require($sformatf("refold across the wrap T%0d", i + 1), refold_wrap[i], 1);
        end
        for (int i = 0; i < 3; i++) require($sformatf("s1 push of %0d", i), s1_counts[i], 1);
        for (int i = 1; i < 3; i++) require($sformatf("override push of %0d", i), override_counts[i], 1);
        for (int i = 0; i < 4; i++) require($sformatf("repair push of %0d", i), repair_counts[i], 1);
        require("repair, override and s1 on one thread", meet_all_one, 1);
        require("repair and override on one thread", meet_repair_override, 1);
        require("repair and s1 on one thread", meet_repair_s1, 1);
        require("override and s1 on one thread", meet_override_s1, 1);
        require("three threads in one cycle", meet_three_threads, 1);
        require("back-to-back flushes", back_to_back, 1);
        require("lookup in c+2", lookup_after_refold, 1);
        require("override right after a flush", override_after_repair, 1);
        require("activity in a refold cycle", busy_refold_cycles, 1);
        require("flush at slot 1", slot1_flushes, 1);
        require("restart after reset", restarts_after_reset, 1);
      end
      for (int tid = 0; tid < threads; tid++) begin
        require($sformatf("head wraps of thread %0d", tid), ghr_ref_wraps(tid), min_wraps);
      end
    endtask

  endclass
endpackage

module tb_ghr;
  import tb_ghr_pkg::*;

  Bench bench = new;

  // Design under test
  logic                  clk;
  logic                  rst_n;
  logic                  valid_s1;
  logic [           1:0] tid_s1;
  logic [           1:0] push_count_s1;
  logic [           1:0] push_bits_s1;
  logic                  path_shift_s1;
  logic [           1:0] path_bits_s1;
  wire  [           9:0] head_s1;
  wire  [          15:0] path_s1;
  wire  [HC_FOLDS_W-1:0] fold_s1;
  logic                  ovr_valid_s3;
  logic [           1:0] ovr_tid_s3;
  logic [           9:0] ovr_head_s3;
  logic [          15:0] ovr_path_s3;
  logic [           1:0] ovr_push_count_s3;
  logic [           1:0] ovr_push_bits_s3;
  logic                  ovr_path_shift_s3;
  logic [           1:0] ovr_path_bits_s3;
  logic                  repair_valid;
  logic [           1:0] repair_tid;
  logic [           1:0] repair_kind;
  logic [           3:0] repair_offset;
  logic [           2:0] repair_type;
  logic                  repair_taken;
  logic [           9:0] repair_head;
  logic [          15:0] repair_path;
  logic [           1:0] repair_window_bits;
  logic [           1:0] repair_slot_valid;
  logic [           7:0] repair_slot_offset;
  logic [           5:0] repair_slot_type;
  logic [           1:0] repair_slot_taken;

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

  initial begin
    clk = 1'b0;
    forever begin
      #10 clk = 1'b1;
      #10 clk = 1'b0;
    end
  end

  // The s1 outputs are read for every thread at the start of every bench.cycle by
  // steering tid_s1, before the bench.cycle's own stimulus is driven.
  task automatic quiet_inputs();
    valid_s1 = 1'b0;
    tid_s1 = 2'd0;
    push_count_s1 = 2'd0;
    push_bits_s1 = 2'd0;
    path_shift_s1 = 1'b0;
    path_bits_s1 = 2'd0;
    ovr_valid_s3 = 1'b0;
    ovr_tid_s3 = 2'd0;
    ovr_head_s3 = 10'd0;
    ovr_path_s3 = 16'd0;
    ovr_push_count_s3 = 2'd0;
    ovr_push_bits_s3 = 2'd0;
    ovr_path_shift_s3 = 1'b0;
    ovr_path_bits_s3 = 2'd0;
    repair_valid = 1'b0;
    repair_tid = 2'd0;
    repair_kind = 2'd0;
    repair_offset = 4'd0;
    repair_type = 3'd0;
    repair_taken = 1'b0;
    repair_head = 10'd0;
    repair_path = 16'd0;
    repair_window_bits = 2'd0;
    repair_slot_valid = 2'd0;
    repair_slot_offset = 8'd0;
    repair_slot_type = 6'd0;
    repair_slot_taken = 2'd0;
  endtask

  task automatic probe_threads();
    quiet_inputs();
    valid_s1 = 1'b1;
    for (int tid = 0; tid < 4; tid++) begin
      tid_s1 = 2'(tid);
      #1;
      if (bench.started[tid]) begin
        bench.check_state(tid, bench.refold_cycle[tid] != bench.cycle, head_s1, path_s1, fold_s1);
      end
    end
  endtask

  task automatic drive();
    quiet_inputs();
    if (bench.plan_s1.valid) begin
      valid_s1 = 1'b1;
      tid_s1 = 2'(bench.plan_s1.tid);
      push_count_s1 = 2'(bench.plan_s1.count);
      push_bits_s1 = bench.plan_s1.bits;
      path_shift_s1 = bench.plan_s1.taken;
      path_bits_s1 = 2'(bench.path_bits_of(bench.plan_s1));
    end else begin
      tid_s1 = 2'(bench.below(4));
      push_count_s1 = 2'(bench.below(3));
      push_bits_s1 = 2'(bench.below(4));
      path_shift_s1 = bench.chance(50);
      path_bits_s1 = 2'(bench.below(4));
    end
    if (bench.plan_override) begin
      ovr_valid_s3 = 1'b1;
      ovr_tid_s3 = 2'(bench.plan_final.tid);
      ovr_head_s3 = 10'(bench.plan_final.head);
      ovr_path_s3 = 16'(bench.plan_final.path);
      ovr_push_count_s3 = 2'(bench.plan_final.count);
      ovr_push_bits_s3 = bench.plan_final.bits;
      ovr_path_shift_s3 = bench.plan_final.taken;
      ovr_path_bits_s3 = 2'(bench.path_bits_of(bench.plan_final));
    end
    if (bench.plan_repair.valid) begin
      repair_valid = 1'b1;
      repair_tid = 2'(bench.plan_repair.tid);
      repair_kind = 2'(bench.plan_repair.kind);
      repair_offset = 4'(bench.plan_repair.offset);
      repair_type = 3'(bench.plan_repair.branch_type);
      repair_taken = bench.plan_repair.taken;
      repair_head = 10'(bench.plan_repair.head);
      repair_path = 16'(bench.plan_repair.path);
      repair_window_bits = 2'(bench.plan_repair.window_bits);
      repair_slot_valid = bench.plan_repair.slot_valid;
      repair_slot_offset = bench.plan_repair.slot_offset;
      repair_slot_type = bench.plan_repair.slot_type;
      repair_slot_taken = bench.plan_repair.slot_taken;
    end
  endtask

  // One process clocks every bench.cycle, so the per-bench.cycle work exists once in the
  // generated model however many directed steps ask for a bench.cycle
  bit   plan_posted;
  int   reset_request;
  event cycle_done;

  task automatic step();
    plan_posted = 1'b1;
    @(cycle_done);
  endtask

  task automatic apply_reset(int length);
    reset_request = length;
    step();
  endtask

  initial begin : engine
    forever begin
      wait (plan_posted);
      if (reset_request > 0) hold_reset(reset_request);
      else clock_cycle();
      reset_request = 0;
      plan_posted = 1'b0;
      ->cycle_done;
    end
  end

  // Probe, drive, clock, then move the model and the pipeline
  task automatic clock_cycle();
    if (rst_n) probe_threads();
    bench.validate_plan();
    drive();
    #1;
    if (bench.s1_lives()) bench.check_state(bench.plan_s1.tid, 1'b1, head_s1, path_s1, fold_s1);
    bench.count_cases();
    @(posedge clk);
    bench.update();
    #1;
  endtask

  // Reset in the middle of a cycle. Inputs carry junk while it is held.
  task automatic hold_reset(int length);
    rst_n = 1'b0;
    bench.clear();
    for (int i = 0; i < length; i++) begin
      drive();
      valid_s1 = 1'b1;
      ovr_valid_s3 = 1'b1;
      repair_valid = 1'b1;
      repair_kind = 2'(bench.below(4));
      @(posedge clk);
      bench.cycle++;
      #1;
    end
    #2 rst_n = 1'b1;
    quiet_inputs();
  endtask

  task automatic run_random();
    for (int i = 0; i < bench.cycles; i++) begin
      if (bench.reset_at > 0 && i == bench.reset_at) begin
        apply_reset(3);
        bench.plan_repair = bench.restart_of(bench.below(bench.threads));
      end else begin
        bench.plan_random();
      end
      step();
    end
  endtask

  // Directed cases

  task automatic idle(int count);
    repeat (count) step();
  endtask

  task automatic start_all();
    for (int tid = 0; tid < 4; tid++) begin
      bench.plan_repair = bench.restart_of(tid);
      step();
    end
    idle(1);
  endtask

  // Single and double pushes on one thread until its head reaches the target
  task automatic walk_to(int tid, int target);
    int distance;
    int guard = 0;
    while (ghr_ref_head(tid) != target && guard < 4000) begin
      distance = (target - ghr_ref_head(tid)) & (HC_GHR_BITS - 1);
      bench.plan_s1 = distance >= 2 ? bench.counted_block(tid, 2, {bench.chance(50), 1'b0})
                              : bench.counted_block(tid, 1, 2'(bench.below(2)));
      step();
      guard++;
    end
    if (guard >= 4000) bench.stimulus_error("walk did not reach its head");
  endtask

  // Fill the buffer with random bits all around, so that a window across the wrap holds ones
  task automatic fill(int tid);
    for (int i = 0; i < 560; i++) begin
      if (bench.chance(50)) bench.plan_s1 = bench.counted_block(tid, 2, {bench.chance(50), 1'b0});
      else bench.plan_s1 = bench.counted_block(tid, 1, 2'(bench.below(2)));
      step();
    end
  endtask

  // For each history length: a double push whose two outgoing bits sit on
  // either side of the wrap, an override of that block which pushes two bits
  // again, and then a flush at slot 1 of the block, refolded across the wrap.
  task automatic wrap_case(int tid, int table_number);
    block_t final_block;
    int     entry;
    walk_to(tid, bench.length_of(table_number) - 1);
    bench.plan_s1 = bench.counted_block(tid, 2, 2'b00);
    step();
    bench.plan_s1 = bench.counted_block(tid, 1, 2'b1);
    step();
    void'(bench.redraw(bench.stage3, 2'b10, final_block));
    bench.plan_override = 1'b1;
    bench.plan_final = final_block;
    step();
    idle(2);
    entry = bench.ftq[tid].size() - 1;
    bench.plan_repair = bench.flush_of(tid, entry, int'(HC_FLUSH_MISPREDICT),
                           int'(bench.ftq[tid][entry].slot_offset[7:4]), int'(HC_TYPE_COND), 1'b0);
    step();
    idle(3);
  endtask

  task automatic case_wrap();
    fill(0);
    for (int table_number = 0; table_number < HC_TAGE_TABLES; table_number++) begin
      if (ghr_ref_head(0) >= bench.length_of(table_number) - 1) walk_to(0, 0);
      wrap_case(0, table_number);
    end
    // the refold of a restored head just past the wrap, for every length
    walk_to(0, 1020);
    bench.plan_s1 = bench.counted_block(0, 2, 2'b10);
    step();
    bench.plan_s1 = bench.counted_block(0, 2, 2'b10);
    step();
    bench.plan_s1 = bench.counted_block(0, 2, 2'b00);
    step();
    bench.plan_s1 = bench.counted_block(0, 2, 2'b10);
    step();
    idle(4);
    bench.plan_repair = bench.flush_of(0, bench.ftq[0].size() - 1, int'(HC_FLUSH_MISPREDICT),
                           int'(bench.ftq[0][bench.ftq[0].size()-1].slot_offset[3:0]), int'(HC_TYPE_COND),
                           1'b1);
    step();
    idle(3);
  endtask

  // s1 pushes of 0, 1 and 2 bits on every thread, each later bench.overridden
  // with every realistic count
  task automatic case_push_counts();
    block_t final_block;
    for (int tid = 0; tid < 4; tid++) begin
      for (int count = 0; count < 3; count++) begin
        for (int bits = 0; bits < 4; bits++) begin
          if (count == 2 && bits[0]) continue;
          if (count < 2 && bits > 1) continue;
          bench.plan_s1 = bench.counted_block(tid, count, 2'(bits));
          step();
          idle(1);
          if (bench.stage3.valid && bench.stage3.count > 0) begin
            for (int direction = 0; direction < 4; direction++) begin
              if (bench.redraw(bench.stage3, 2'(direction), final_block)) begin
                bench.plan_override = 1'b1;
                bench.plan_final = final_block;
                break;
              end
            end
          end
          step();
        end
      end
    end
    idle(2);
  endtask

  // Repair, override and s1 push in one bench.cycle, for one thread and for three
  task automatic case_meetings();
    block_t final_block;
    for (int round = 0; round < 8; round++) begin
      // all three on thread 1
      bench.plan_s1 = bench.counted_block(1, 2, 2'b10);
      step();
      bench.plan_s1 = bench.counted_block(1, 1, 2'b0);
      step();
      bench.plan_s1 = bench.counted_block(1, 1, 2'b1);
      void'(bench.redraw(bench.stage3, 2'b00, final_block));
      bench.plan_override = 1'b1;
      bench.plan_final = final_block;
      bench.plan_repair = bench.random_flush(1);
      if (!bench.plan_repair.valid) bench.plan_repair = bench.restart_of(1);
      step();
      idle(2);

      // override and s1 on thread 2, the s2 block also killed
      bench.plan_s1 = bench.counted_block(2, 2, 2'b00);
      step();
      bench.plan_s1 = bench.counted_block(2, 1, 2'b1);
      step();
      bench.plan_s1 = bench.counted_block(2, 2, 2'b10);
      void'(bench.redraw(bench.stage3, 2'b10, final_block));
      bench.plan_override = 1'b1;
      bench.plan_final = final_block;
      step();
      bench.plan_s1 = bench.counted_block(2, 1, 2'b0);
      step();
      idle(3);

      // repair with an s1 push of its own thread, and with an override of it
      bench.plan_s1 = bench.counted_block(3, 1, 2'b1);
      step();
      bench.plan_s1 = bench.counted_block(3, 2, 2'b00);
      step();
      bench.plan_s1 = bench.counted_block(3, 1, 2'b0);
      bench.plan_repair = bench.random_flush(3);
      step();
      idle(1);
      bench.plan_s1 = bench.counted_block(3, 2, 2'b10);
      step();
      idle(1);
      void'(bench.redraw(bench.stage3, 2'b00, final_block));
      bench.plan_override = 1'b1;
      bench.plan_final = final_block;
      bench.plan_repair = bench.random_flush(3);
      step();
      idle(2);

      // three bench.threads: repair of 0, override of 1, s1 of 2, then rotated
      for (int shift = 0; shift < 4; shift++) begin
        bench.plan_s1 = bench.counted_block((shift + 1) % 4, 2, 2'b10);
        step();
        idle(1);
        void'(bench.redraw(bench.stage3, 2'b00, final_block));
        bench.plan_override = 1'b1;
        bench.plan_final = final_block;
        bench.plan_repair = bench.random_flush(shift);
        if (!bench.plan_repair.valid) bench.plan_repair = bench.restart_of(shift);
        bench.plan_s1 = bench.counted_block((shift + 2) % 4, 1, 2'(round & 1));
        step();
        bench.plan_s1 = bench.counted_block((shift + 3) % 4, 2, 2'b00);
        step();
        idle(1);
      end
    end
  endtask

  // Back-to-back flushes of one thread, an override as early as the
  // pipeline allows after a flush, and other bench.threads busy in the refold bench.cycle
  task automatic case_flushes();
    block_t final_block;
    for (int round = 0; round < 8; round++) begin
      for (int i = 0; i < 5; i++) begin
        bench.plan_s1 = bench.counted_block(0, 1 + (i & 1), i[0] ? 2'b10 : 2'b01);
        step();
      end
      if (round[0]) begin
        bench.plan_s1 = bench.counted_block(0, 2, 2'b00);
        step();
      end
      idle(4);
      bench.plan_repair = bench.flush_of(0, bench.ftq[0].size() - 1, int'(HC_FLUSH_MISPREDICT), 15,
                             int'(HC_TYPE_COND), round[0]);
      bench.plan_s1 = bench.counted_block(1, 2, 2'b10);
      step();
      bench.plan_repair = bench.flush_of(0, bench.ftq[0].size() - 3 + (round & 1), round < 4 ?
                             int'(HC_FLUSH_MISPREDICT) : int'(HC_FLUSH_REPLAY), 2, int'(HC_TYPE_COND),
                             1'b1);
      bench.plan_s1 = bench.counted_block(2, 1, 2'b1);
      step();
      if (round >= 4) begin
        bench.plan_repair = bench.flush_of(0, bench.ftq[0].size() - 1, int'(HC_FLUSH_NOTBRANCH), 5,
                               int'(HC_TYPE_JUMP), 1'b1);
        bench.plan_s1 = bench.counted_block(3, 2, 2'b00);
        step();
      end

      // the earliest override after the flush: block in s1 two bench.cycles later
      bench.plan_s1 = bench.counted_block(1, 1, 2'b0);
      step();
      bench.plan_s1 = bench.counted_block(0, 2, 2'b00);
      step();
      bench.plan_s1 = bench.counted_block(2, 1, 2'b1);
      step();
      void'(bench.redraw(bench.stage3, 2'b10, final_block));
      bench.plan_override = 1'b1;
      bench.plan_final = final_block;
      step();
      idle(2);

      // flush of thread 1 followed at once by a lookup of thread 1 in c+2
      bench.plan_repair = bench.flush_of(1, bench.ftq[1].size() - 1, int'(HC_FLUSH_MISPREDICT), 3,
                             int'(HC_TYPE_COND), 1'b1);
      step();
      bench.plan_s1 = bench.counted_block(2, 2, 2'b10);
      step();
      bench.plan_s1 = bench.counted_block(1, 2, 2'b00);
      step();
      idle(2);
    end
  endtask

  // Reset with a refold and overrides pending, then a restart in the first bench.cycle after it
  task automatic case_reset();
    block_t final_block;
    for (int round = 0; round < 2; round++) begin
      bench.plan_s1 = bench.counted_block(2, 2, 2'b10);
      step();
      bench.plan_s1 = bench.counted_block(2, 1, 2'b1);
      step();
      bench.plan_s1 = bench.counted_block(3, 2, 2'b00);
      bench.plan_repair = bench.random_flush(1);
      step();
      apply_reset(2 + round);
      bench.plan_repair = bench.restart_of(round == 0 ? 2 : 0);
      step();
      bench.restarts_after_reset++;
      bench.plan_repair = bench.restart_of(round == 0 ? 0 : 2);
      step();
      bench.plan_repair = bench.restart_of(1);
      bench.plan_s1 = bench.counted_block(round == 0 ? 2 : 0, 2, 2'b10);
      step();
      bench.plan_repair = bench.restart_of(3);
      bench.plan_s1 = bench.counted_block(round == 0 ? 2 : 0, 1, 2'b1);
      step();
      bench.plan_s1 = bench.counted_block(1, 2, 2'b00);
      void'(bench.redraw(bench.stage3, 2'b00, final_block));
      bench.plan_override = 1'b1;
      bench.plan_final = final_block;
      step();
      idle(3);
      fill(1);
    end
  endtask

  initial begin
    bit directed = $test$plusargs("directed");
    void'($value$plusargs("seed=%d", bench.seed));
    void'($value$plusargs("cycles=%d", bench.cycles));
    void'($value$plusargs("push=%d", bench.push_rate));
    void'($value$plusargs("override=%d", bench.override_rate));
    void'($value$plusargs("flush=%d", bench.flush_rate));
    void'($value$plusargs("restart=%d", bench.restart_rate));
    void'($value$plusargs("threads=%d", bench.threads));
    void'($value$plusargs("reset_at=%d", bench.reset_at));
    void'($value$plusargs("min_wraps=%d", bench.min_wraps));
    bench.random_state = {32'h9E37_79B9, bench.seed} ^ 64'h5851_F42D_4C95_7F2D;
    void'(bench.next_random());
    bench.empty_block = '{default: 0};
    bench.empty_repair = '{default: 0};
    bench.errors = ghr_ref_selftest(int'(bench.seed));
    bench.cycle = 0;

    quiet_inputs();
    rst_n = 1'b0;
    @(posedge clk);
    #1;
    apply_reset(2);

    if (directed) begin
      start_all();
      case_wrap();
      fill(2);
      fill(3);
      case_push_counts();
      case_meetings();
      case_flushes();
      case_reset();
    end else begin
      bench.plan_repair = bench.restart_of(0);
      run_random();
    end

    bench.report(directed);
    if (bench.errors == 0) $display("PASS %0d cycles", bench.cycle);
    else $display("FAIL %0d errors in %0d cycles", bench.errors, bench.cycle);
    $finish;
  end

endmodule
