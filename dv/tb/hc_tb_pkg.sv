// Testbench classes: random source, workload images, fetch blocks and the backend model
package hc_tb_pkg;

  // Reference model
  import "DPI-C" function int hcm_reset(input int seed);
  import "DPI-C" function int hcm_cycle(input longint cycle);
  import "DPI-C" function int hcm_ctrl_write(input int ctrl);
  import "DPI-C" function int hcm_grant(input int tid, input longint pc);
  import "DPI-C" function int hcm_alloc(input int tid, input int handle);
  import "DPI-C" function int hcm_fetch(input int tid, input int handle, input longint start_pc,
                                        input int end_offset, input int taken, input longint next_pc,
                                        input int slot_valid, input int slot_offset,
                                        input int slot_type, input int slot_taken);
  import "DPI-C" function int hcm_packet(input int enqueued, input int dropped);
  import "DPI-C" function int hcm_btb_write(input int way_enable, input int row,
                                            input bit [76:0] data, input bit [76:0] mask,
                                            input int sweep);
  import "DPI-C" function int hcm_bim_write(input int row, input bit [63:0] data,
                                            input bit [63:0] mask, input int sweep);
  import "DPI-C" function int hcm_resolve(input int tid, input int handle, input int offset,
                                          input int kind, input int rvc, input int taken,
                                          input longint target);
  import "DPI-C" function int hcm_flush(input int tid, input int kind, input int handle,
                                        input int offset, input int branch_type, input int rvc,
                                        input int taken, input longint pc);
  import "DPI-C" function int hcm_retire(input int tid, input int handle, input int count);
  import "DPI-C" function int hcm_end_cycle();
  import "DPI-C" function longint hcm_counter(input int index);
  import "DPI-C" function int hcm_status_errors();
  import "DPI-C" function int hcm_clear_errors(input int w1c);
  import "DPI-C" function int hcm_age_period(input int period);
  import "DPI-C" function int hcm_tage_read(input int row_valid, input bit [69:0] rows);
  import "DPI-C" function int hcm_override(input int tid);
  import "DPI-C" function int hcm_tage_write(input int table_number, input int row,
                                             input bit [43:0] data, input bit [43:0] mask,
                                             input int source);
  import "DPI-C" function longint hcm_usealt(input int tid);
  import "DPI-C" function longint hcm_provider_count(input int table_number);

  // Indirect-target predictor
  import "DPI-C" function int hcm_itp_ctrl_write(input int ctrl);
  import "DPI-C" function int hcm_itp_age_period(input int period);
  import "DPI-C" function int hcm_itp_lookup(input int valid, input bit [44:0] rows, input bit [59:0] tags);
  import "DPI-C" function int hcm_itp_predict(input int hit, input longint target);
  import "DPI-C" function int hcm_itp_ind_override(input int valid, input int tid);
  import "DPI-C" function int hcm_itp_alloc(input int tid, input int handle, input int ind, input int ovr,
                                            input longint target);
  import "DPI-C" function int hcm_itp_record(input int handle, input int valid, input bit [273:0] data);
  import "DPI-C" function int hcm_itp_retire(input int tid, input int handle);
  import "DPI-C" function int hcm_itp_outcome(input int ind, input int misp, input longint target);
  import "DPI-C" function int hcm_itp_packet(input int enqueued, input int dropped);
  import "DPI-C" function int hcm_itp_write(input int table_number, input int row, input bit [63:0] data,
                                            input bit [63:0] mask, input int source);
  import "DPI-C" function longint hcm_itp_counter(input int index);
  import "DPI-C" function int hcm_itp_lfsr();
  import "DPI-C" function longint hcm_itp_provider_count(input int table_number);
  import "DPI-C" function int hcm_itp_enable(input int on);
  import "DPI-C" function int hcm_itp_port_retire(input int tid, input int handle);
  import "DPI-C" function int hcm_itp_port_outcome(input int ind, input int misp, input longint target);
  import "DPI-C" function int hcm_itp_training();

  localparam longint unsigned ImageBase = 64'h10000;
  localparam int NoBranch = -1;
  localparam int KindMispredict = 0;
  localparam int KindReplay = 1;
  localparam int KindRestart = 2;
  localparam int KindNotBranch = 3;
  localparam int PathCorrect = 0;
  localparam int PathWrong = 1;
  localparam int PathBeyond = 2;
  localparam int TypeCall = 2;
  localparam int TypeReturn = 3;
  localparam int TypeIndirectJump = 4;
  localparam int TypeIndirectCall = 5;
  localparam int RasDepth = 16;

  function automatic bit is_call(int kind);
    return kind == TypeCall || kind == TypeIndirectCall;
  endfunction

  function automatic bit is_indirect(int kind);
    return kind == TypeIndirectJump || kind == TypeIndirectCall;
  endfunction

  // xorshift64, seeded from +seed
  class Rng;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 1;
      repeat (8) void'(next());
    endfunction

    function longint unsigned next();
      state = state ^ (state << 13);
      state = state ^ (state >> 7);
      state = state ^ (state << 17);
      return state;
    endfunction

    function int below(int limit);
      if (limit <= 0) return 0;
      return int'(next() % longint'(limit));
    endfunction

    function int between(int low, int high);
      if (high <= low) return low;
      return low + below(high - low + 1);
    endfunction

    // probability in parts per thousand
    function bit chance(int permille);
      return below(1000) < permille;
    endfunction
  endclass

  typedef struct {
    longint unsigned pc;
    int              kind;
    bit              rvc;
    bit              taken;
    longint unsigned target;
    int              count;
  } record_t;

  // Workload image and committed branch trace of one workload
  class Workload;
    string           name;
    bit [15:0]       image[$];
    record_t         trace[$];
    longint unsigned start_pc;
    longint unsigned end_pc;
    int              end_count;
    // Code segments: base address and position of the first halfword in image
    longint unsigned segment_base[$];
    int              segment_first[$];

    // Call depth after each trace line, and for each return whether a call 16 levels deeper
    // overwrote its stack entry before it ran
    int              depth_after[$];
    bit              overflowed[$];

    function new(string name);
      this.name = name;
    endfunction

    function string short_name();
      for (int i = name.len() - 1; i >= 0; i--)
        if (name.getc(i) == "/") return name.substr(i + 1, name.len() - 1);
      return name;
    endfunction

    function void analyse_calls();
      int frame_depth[$];
      int frame_peak[$];
      int depth = 0;
      int peak;
      foreach (trace[i]) begin
        overflowed.push_back(0);
        if (is_call(trace[i].kind)) begin
          depth++;
          frame_depth.push_back(depth);
          frame_peak.push_back(depth);
        end else if (trace[i].kind == TypeReturn && frame_depth.size() > 0) begin
          peak = frame_peak.pop_back();
          overflowed[i] = peak >= frame_depth.pop_back() + RasDepth;
          if (frame_peak.size() > 0 && peak > frame_peak[frame_peak.size() - 1])
            frame_peak[frame_peak.size() - 1] = peak;
          depth--;
        end
        depth_after.push_back(depth);
      end
    endfunction

    // A nonzero place moves the program to that address, every trace address with it
    function string load(string base, int max_records, longint unsigned place = 0);
      int    fd;
      string line;
      string word;
      longint unsigned pc, target;
      int    kind, rvc, taken, count, fields;
      bit [15:0] halfword;
      bit    seen_end;
      string slashes;
      longint unsigned address;

      fd = $fopen({base, ".img"}, "r");
      if (fd == 0) return {"cannot open ", base, ".img"};
      while ($fgets(line, fd) > 0) begin
        if (line.len() >= 2 && line.substr(0, 1) == "//") begin
          if ($sscanf(line, "%s %s %h", slashes, word, address) == 3 && word == "base") begin
            segment_base.push_back(address);
            segment_first.push_back(image.size());
          end
          continue;
        end
        if (line.len() < 4) continue;
        if ($sscanf(line, "%h", halfword) != 1) continue;
        if (segment_base.size() == 0) begin
          $fclose(fd);
          return {"halfword before the first base line in ", base, ".img"};
        end
        image.push_back(halfword);
      end
      $fclose(fd);

      fd = $fopen({base, ".btr"}, "r");
      if (fd == 0) return {"cannot open ", base, ".btr"};
      while ($fgets(line, fd) > 0) begin
        if (line.len() < 2 || line.getc(0) == "#") continue;
        void'($sscanf(line, "%s", word));
        if (word == "start") begin
          void'($sscanf(line, "%s %h", word, start_pc));
        end else if (word == "end") begin
          void'($sscanf(line, "%s %h %d", word, end_pc, end_count));
          seen_end = 1;
        end else begin
          fields = $sscanf(line, "%h %d %d %d %h %d", pc, kind, rvc, taken, target, count);
          if (fields != 6) return {"bad trace line in ", base, ".btr: ", line};
          if (max_records == 0 || trace.size() < max_records + 1)
            trace.push_back('{pc, kind, rvc[0], taken[0], target, count});
        end
      end
      $fclose(fd);
      if (!seen_end || image.size() == 0) return {"incomplete files for ", base};
      if (place != 0) relocate(place - ImageBase);
      analyse_calls();
      return "";
    endfunction

    function void relocate(longint unsigned offset);
      foreach (segment_base[s]) segment_base[s] += offset;
      start_pc += offset;
      end_pc += offset;
      foreach (trace[i]) begin
        trace[i].pc += offset;
        trace[i].target += offset;
      end
    endfunction

    function bit [15:0] halfword_at(longint unsigned pc);
      longint unsigned index;
      longint unsigned last;
      foreach (segment_base[s]) begin
        if (pc < segment_base[s]) continue;
        index = segment_first[s] + ((pc - segment_base[s]) >> 1);
        last = image.size();
        if (s + 1 < segment_first.size()) last = segment_first[s + 1];
        if (index < last) return image[index];
      end
      return 16'h0001;
    endfunction

    // Length and branch type of the instruction at pc (NoBranch for anything else)
    function void decode(longint unsigned pc, output int length, output int kind);
      bit [15:0] low;
      bit [31:0] word;
      int rd, rs1;
      low = halfword_at(pc);
      kind = NoBranch;
      if (low[1:0] != 2'b11) begin
        length = 2;
        rs1 = int'(low[11:7]);
        if (low[1:0] == 2'b01 && low[15:13] == 3'b101) kind = 1;
        else if (low[1:0] == 2'b01 && low[15:14] == 2'b11) kind = 0;
        else if (low[1:0] == 2'b10 && low[15:13] == 3'b100 && low[6:2] == 0 && rs1 != 0) begin
          if (low[12]) kind = 5;
          else kind = (rs1 == 1 || rs1 == 5) ? 3 : 4;
        end
        return;
      end
      length = 4;
      word = {halfword_at(pc + 2), low};
      rd = int'(word[11:7]);
      rs1 = int'(word[19:15]);
      case (word[6:0])
        7'h63: if (word[14:13] != 2'b01) kind = 0;
        7'h6F: begin
          if (rd == 0) kind = 1;
          else if (rd == 1 || rd == 5) kind = 2;
        end
        7'h67: begin
          if (rd == 0) kind = (rs1 == 1 || rs1 == 5) ? 3 : 4;
          else if (rd == 1 || rd == 5) kind = 5;
        end
        default: ;
      endcase
    endfunction
  endclass

  typedef struct {
    int              offset;
    longint unsigned pc;
    int              length;
    int              kind;
    bit              rvc;
    bit              taken;
    longint unsigned next_pc;
    int              pos_before;
    int              count_before;
  } instr_t;

  // One block transferred on the fetch-target port
  class Block;
    int              tid;
    int              handle;
    longint unsigned start_pc;
    int              end_offset;
    bit              taken;
    longint unsigned next_pc;
    bit [1:0]        slot_valid;
    int              slot_offset[2];
    int              slot_type[2];
    bit              slot_taken[2];
    longint          fetched;
    longint          granted;
    int              path;
    instr_t          instrs[$];

    // first divergence from the trace, reported by a flush
    bit              diverged;
    int              div_kind;
    int              div_offset;
    int              div_type;
    bit              div_rvc;
    bit              div_taken;
    longint unsigned div_pc;
    longint          div_ready;
    int              div_pos;
    int              div_count;

    int              kept_limit = 16;
    bit              has_stop;

    // Indirect-target predictor override at the block's allocation, RAS_EN at its grant
    bit              ind_override;
    bit              ras_en;
    int              pending_resolves;
    bit [15:0]       resolved_offsets;
    longint          retire_after;

    function int start_offset();
      return int'(start_pc[4:1]);
    endfunction

    function int slot_count();
      return int'(slot_valid[0]) + int'(slot_valid[1]);
    endfunction

    // Type of the slot that ends a taken block, or NoBranch
    function int taken_type();
      if (!taken) return NoBranch;
      for (int i = 0; i < 2; i++)
        if (slot_valid[i] && slot_offset[i] == end_offset && slot_taken[i]) return slot_type[i];
      return NoBranch;
    endfunction

    function int kept_instructions();
      int count = 0;
      foreach (instrs[i]) if (instrs[i].offset < kept_limit) count++;
      return count;
    endfunction

    function bit has_unresolved_slot();
      for (int i = 0; i < 2; i++)
        if (slot_valid[i] && (slot_offset[i] >= kept_limit || !resolved_offsets[slot_offset[i]]))
          return 1;
      return 0;
    endfunction

    function string describe();
      return $sformatf("t%0d h%0d pc %h end %0d taken %0d next %h slots %b off %0d/%0d type %0d/%0d dir %0d/%0d",
                       tid, handle, start_pc, end_offset, taken, next_pc, slot_valid,
                       slot_offset[0], slot_offset[1], slot_type[0], slot_type[1],
                       slot_taken[0], slot_taken[1]);
    endfunction
  endclass

  typedef struct {
    Block            block;
    int              offset;
    int              kind;
    bit              rvc;
    bit              taken;
    longint unsigned target;
    longint          ready;
  } resolve_t;

  typedef struct {
    bit              valid;
    int              tid;
    int              kind;
    int              handle;
    int              offset;
    int              branch_type;
    bit              rvc;
    bit              taken;
    longint unsigned pc;
    bit              erroneous;
  } flush_t;

  typedef struct {
    bit              valid;
    int              tid;
    int              handle;
    int              offset;
    int              kind;
    bit              rvc;
    bit              taken;
    longint unsigned target;
    bit              erroneous;
  } resolve_port_t;

  typedef struct {
    bit              valid;
    int              tid;
    int              handle;
    int              count;
    bit              erroneous;
  } retire_port_t;

  class ThreadState;
    int              tid;
    Workload          workload;
    bit              enabled;
    bit              idle;
    bit              restart_due;
    longint          restart_at;
    Workload         next_workload;
    int              next_stop_pos;
    bit              started;
    bit              finished;
    longint unsigned exp_pc;
    int              pos;
    int              count;
    bit              stopped;
    int              stop_pos;
    Block            div_block;
    Block            blocks[$];
    longint          last_progress;
    longint          retired_blocks;
    longint          retired_instructions;
    Block            last_retired;

    // Return statistics of the correct path
    int              max_depth;
    longint          returns_executed;
    longint          returns_mispredicted;
    longint          returns_wrong_target;
    longint          deep_returns;
    longint          overflow_returns;
    longint          overflow_mispredicted;

    // For each open call on the correct path: its block had an indirect override
    bit              call_overridden[$];

    function new(int tid);
      this.tid = tid;
    endfunction

    function void rewind_to_start();
      exp_pc = workload.start_pc;
      pos = 0;
      count = 0;
      stopped = 0;
      div_block = null;
      blocks.delete();
    endfunction

    function bit handle_live(int handle);
      foreach (blocks[i]) if (blocks[i].handle == handle) return 1;
      return 0;
    endfunction

    function string describe();
      string text;
      text = $sformatf("thread %0d: %0d live blocks, expected pc %h, trace line %0d of %0d, stopped %0d, divergence pending %0d",
                       tid, blocks.size(), exp_pc, pos, stop_pos, stopped, div_block != null);
      if (blocks.size() > 0)
        text = {text, $sformatf(", oldest %s path %0d resolves pending %0d retire after %0d",
                                blocks[0].describe(), blocks[0].path, blocks[0].pending_resolves,
                                blocks[0].retire_after)};
      return text;
    endfunction

    function bit at_stop(longint unsigned pc);
      if (pos != stop_pos) return 0;
      if (stop_pos < workload.trace.size()) return pc == workload.trace[stop_pos].pc;
      return pc == workload.end_pc;
    endfunction
  endclass

  // Test knobs, all in parts per thousand or cycles
  class Knobs;
    int ready_permille = 900;
    int hold_on_permille = 20;
    int hold_off_permille = 200;
    int resolve_min = 1;
    int resolve_max = 12;
    int flush_min = 2;
    int flush_max = 12;
    int retire_min = 2;
    int retire_max = 20;
    int replay_permille = 10;
    int wrong_resolve_permille = 500;
    int error_permille = 0;
    int retire_permille = 1000;
    int outside_permille = 0;
    int restart_retires = 0;
    int retire_gate = 0;
    int retire_open = 0;
  endclass

  // Correct path, wrong path, resolves, flushes and retires of all threads
  class Backend;
    Rng         rng;
    Knobs       knobs;
    ThreadState threads[4];
    resolve_t   pending[$];
    string      failure;

    // coverage counts reported at the end
    longint     flushes_by_kind[4];
    longint     resolves_sent;
    longint     wrong_resolves;
    longint     two_cond_slot1_flushes;
    longint     replay_before_resolved;
    longint     compressed_calls;
    longint     compressed_returns;
    longint     not_branch_flushes;
    longint     program_switches;
    longint     last_flush_cycle = -1;
    longint     wrong_path_calls;
    longint     wrong_path_returns;
    longint     call_flushes;
    longint     return_flushes;
    longint     call_return_pairs;
    longint     call_return_hits;
    string      wrong_target_notes[$];
    bit         unresolved_handle[64];
    longint     reused_unresolved;
    bit         flush_named_oldest;
    Block       repeat_block;
    longint     outside_flushes;
    longint     restart_retires;
    longint     forced_replays;
    longint     ind_call_returns;
    longint     ind_call_returns_wrong;

    function new(Rng rng, Knobs knobs);
      this.rng = rng;
      this.knobs = knobs;
      for (int t = 0; t < 4; t++) threads[t] = new(t);
    endfunction

    function void note_failure(string message);
      if (failure == "") failure = message;
    endfunction

    function void reset_all();
      pending.delete();
      foreach (threads[t]) begin
        if (threads[t].workload != null) threads[t].rewind_to_start();
        threads[t].call_overridden.delete();
        threads[t].restart_due = threads[t].enabled;
        threads[t].started = 0;
        threads[t].finished = 0;
      end
      foreach (unresolved_handle[h]) unresolved_handle[h] = 0;
    endfunction

    function void schedule_resolve(Block block, int offset, int kind, bit rvc, bit taken,
                                   longint unsigned target, longint now);
      resolve_t entry;
      entry.block = block;
      entry.offset = offset;
      entry.kind = kind;
      entry.rvc = rvc;
      entry.taken = taken;
      entry.target = target;
      entry.ready = now + rng.between(knobs.resolve_min, knobs.resolve_max);
      pending.push_back(entry);
      block.pending_resolves++;
    endfunction

    // Drop pending resolves of a block at or past an offset
    function void cancel_resolves(Block block, int from_offset);
      for (int i = pending.size() - 1; i >= 0; i--) begin
        if (pending[i].block == block && pending[i].offset >= from_offset) begin
          block.pending_resolves--;
          pending.delete(i);
        end
      end
    endfunction

    function void forget_block(Block block);
      cancel_resolves(block, 0);
      if (block.has_unresolved_slot()) unresolved_handle[block.handle] = 1;
    endfunction

    function void note_allocation(int handle);
      if (unresolved_handle[handle]) reused_unresolved++;
      unresolved_handle[handle] = 0;
    endfunction

    // A block arrives from the fetch model
    function void accept(Block block, longint now);
      ThreadState thread = threads[block.tid];
      block.fetched = now;
      block.retire_after = now + rng.between(knobs.retire_min, knobs.retire_max);
      if (!thread.enabled || !thread.started || thread.stopped || thread.finished)
        block.path = PathBeyond;
      else if (thread.div_block != null)
        block.path = PathWrong;
      else
        block.path = PathCorrect;
      thread.blocks.push_back(block);

      if (block.path == PathCorrect) walk(thread, block, now);
      else if (block.path == PathWrong) walk_wrong(thread, block, now);

      if (block.path == PathWrong && is_call(block.taken_type())) wrong_path_calls++;
      if (block.path == PathWrong && block.taken_type() == TypeReturn) wrong_path_returns++;
    endfunction

    function void diverge(ThreadState thread, Block block, int kind, int offset, int branch_type,
                          bit rvc, bit taken, longint unsigned redirect, longint now);
      block.diverged = 1;
      block.div_kind = kind;
      block.div_offset = offset;
      block.div_type = branch_type;
      block.div_rvc = rvc;
      block.div_taken = taken;
      block.div_pc = redirect;
      block.div_ready = now + rng.between(knobs.flush_min, knobs.flush_max);
      block.div_pos = thread.pos;
      block.div_count = thread.count;
      block.kept_limit = offset + 1;
      thread.div_block = block;
      thread.exp_pc = redirect;
    endfunction

    // Walk a correct-path block against the trace and find the first divergence
    function void walk(ThreadState thread, Block block, longint now);
      Workload          workload = thread.workload;
      longint unsigned window = block.start_pc >> 5;
      longint unsigned cur = thread.exp_pc;
      int              slot = 0;
      int              slots = block.slot_count();
      int              offset, length, kind;
      bit              at_stop;
      instr_t          instr;
      record_t         record;

      if (cur != block.start_pc &&
          !(cur == block.start_pc + 2 && block.start_offset() == 0)) begin
        note_failure($sformatf("cycle %0d: block %s starts off the correct path (expected %h)",
                               now, block.describe(), cur));
        return;
      end

      forever begin
        offset = ((cur >> 5) == window) ? int'(cur[4:1]) : 16;

        // slot on a halfword that starts no instruction
        if (slot < slots && block.slot_offset[slot] < offset) begin
          diverge(thread, block, KindNotBranch, block.slot_offset[slot], 0, 0, 0, cur, now);
          break;
        end
        if (offset > block.end_offset) begin
          thread.exp_pc = cur;
          break;
        end

        at_stop = thread.at_stop(cur);
        workload.decode(cur, length, kind);
        instr.offset = offset;
        instr.pc = cur;
        instr.length = length;
        instr.kind = kind;
        instr.rvc = length == 2;
        instr.pos_before = thread.pos;
        instr.count_before = thread.count;
        instr.taken = 0;
        instr.next_pc = cur + length;
        thread.count++;

        if (kind != NoBranch) begin
          if (thread.pos >= workload.trace.size()) begin
            note_failure($sformatf("%s: branch at %h after the last trace line", workload.name, cur));
            return;
          end
          record = workload.trace[thread.pos];
          if (record.pc != cur || record.kind != kind || record.rvc != instr.rvc ||
              record.count != thread.count) begin
            note_failure($sformatf("%s: trace line %0d (%h type %0d count %0d) disagrees with image at %h (type %0d count %0d)",
                                   workload.name, thread.pos, record.pc, record.kind, record.count,
                                   cur, kind, thread.count));
            return;
          end
          instr.taken = record.taken;
          instr.next_pc = record.taken ? record.target : cur + length;
          if (workload.depth_after[thread.pos] > thread.max_depth)
            thread.max_depth = workload.depth_after[thread.pos];
          thread.pos++;
          thread.count = 0;
          if (kind == 5 && length == 2) compressed_calls++;
          if (kind == 3 && length == 2) compressed_returns++;
        end else if (thread.pos < workload.trace.size() && workload.trace[thread.pos].pc == cur) begin
          note_failure($sformatf("%s: trace line %0d names %h, which does not decode as a branch",
                                 workload.name, thread.pos, cur));
          return;
        end

        block.instrs.push_back(instr);
        if (kind != NoBranch)
          schedule_resolve(block, offset, kind, instr.rvc, instr.taken, instr.next_pc, now);

        // last instruction of the budget: nothing after it is compared
        if (at_stop) begin
          if (thread.stop_pos == workload.trace.size() && thread.count != workload.end_count)
            note_failure($sformatf("%s: end line count %0d, walked %0d", workload.name,
                                   workload.end_count, thread.count));
          block.has_stop = 1;
          block.kept_limit = offset + 1;
          thread.stopped = 1;
          break;
        end

        if (slot < slots && block.slot_offset[slot] == offset) begin
          if (kind == NoBranch) begin
            diverge(thread, block, KindNotBranch, offset, 0, 0, 0, cur + length, now);
            break;
          end
          if (block.slot_type[slot] != kind || block.slot_taken[slot] != instr.taken ||
              (instr.taken && block.next_pc != instr.next_pc)) begin
            diverge(thread, block, KindMispredict, offset, kind, instr.rvc, instr.taken,
                    instr.next_pc, now);
            break;
          end
          slot++;
        end else if (kind != NoBranch && instr.taken) begin
          diverge(thread, block, KindMispredict, offset, kind, instr.rvc, 1, instr.next_pc, now);
          break;
        end

        cur = instr.next_pc;
        if (instr.taken) begin
          thread.exp_pc = cur;
          break;
        end
      end
    endfunction

    // Wrong-path block: decode from the shadow image and resolve some branches at random
    function void walk_wrong(ThreadState thread, Block block, longint now);
      longint unsigned cur = block.start_pc;
      longint unsigned window = block.start_pc >> 5;
      int length, kind;
      while ((cur >> 5) == window && int'(cur[4:1]) <= block.end_offset) begin
        thread.workload.decode(cur, length, kind);
        if (kind != NoBranch && rng.chance(knobs.wrong_resolve_permille)) begin
          schedule_resolve(block, int'(cur[4:1]), kind, length == 2, rng.below(2) == 1,
                           {rng.next()} & 48'hFFFF_FFFF_FFFE, now);
          wrong_resolves++;
        end
        cur += length;
      end
    endfunction

    function void discard_younger(ThreadState thread, int index);
      for (int i = thread.blocks.size() - 1; i > index; i--) begin
        forget_block(thread.blocks[i]);
        if (thread.div_block == thread.blocks[i]) thread.div_block = null;
        thread.blocks.delete(i);
      end
    endfunction

    // Apply a flush to the backend state once it has been chosen for the port
    function void apply_flush(ThreadState thread, Block named, int kind, int offset, longint now);
      int index = -1;
      flushes_by_kind[kind]++;
      last_flush_cycle = now;
      if (kind == KindRestart) begin
        foreach (thread.blocks[i]) forget_block(thread.blocks[i]);
        thread.rewind_to_start();
        thread.call_overridden.delete();
        thread.started = 1;
        thread.restart_due = 0;
        thread.finished = 0;
        return;
      end

      foreach (thread.blocks[i]) if (thread.blocks[i] == named) index = i;
      flush_named_oldest = index == 0;
      discard_younger(thread, index);

      if (kind == KindReplay) begin
        foreach (named.instrs[i]) begin
          if (named.instrs[i].offset == offset) begin
            if (named.resolved_offsets >> offset != 0) replay_before_resolved++;
            thread.exp_pc = named.instrs[i].pc;
            thread.pos = named.instrs[i].pos_before;
            thread.count = named.instrs[i].count_before;
            break;
          end
        end
        while (named.instrs.size() > 0 && named.instrs[named.instrs.size() - 1].offset >= offset)
          void'(named.instrs.pop_back());
        named.kept_limit = offset;
        named.has_stop = 0;
        thread.stopped = 0;
        if (thread.div_block == named) thread.div_block = null;
        named.diverged = 0;
      end else begin
        named.kept_limit = offset + 1;
        if (thread.div_block == named) thread.div_block = null;
        if (named.slot_valid == 2'b11 && named.slot_type[0] == 0 && named.slot_type[1] == 0 &&
            offset == named.slot_offset[1])
          two_cond_slot1_flushes++;
        if (kind == KindNotBranch) not_branch_flushes++;
        if (kind == KindMispredict && is_call(named.div_type)) call_flushes++;
        if (kind == KindMispredict && named.div_type == TypeReturn) return_flushes++;
      end
      cancel_resolves(named, named.kept_limit);
    endfunction

    // Choose this cycle's flush; restarts first, then due divergences and random replays
    function flush_t choose_flush(longint now);
      flush_t     flush;
      ThreadState candidates[$];
      ThreadState thread;
      Block       block;
      Block       correct[$];
      int         pick, count, which;

      flush.valid = 0;
      flush_named_oldest = 0;
      if (repeat_block != null) return repeat_flush();
      foreach (threads[t]) begin
        if (threads[t].restart_due && now >= threads[t].restart_at) begin
          thread = threads[t];
          flush = '{1, t, KindRestart, rng.below(64), rng.below(16), rng.below(8),
                    rng.below(2), rng.below(2), thread.workload.start_pc, 0};
          apply_flush(thread, null, KindRestart, 0, now);
          return flush;
        end
      end

      foreach (threads[t])
        if (threads[t].div_block != null && threads[t].div_block.div_ready <= now)
          candidates.push_back(threads[t]);

      // replay at an instruction start of a correct-path block
      if (rng.chance(knobs.replay_permille)) begin
        thread = threads[rng.below(4)];
        if (thread.started && !thread.finished) begin
          foreach (thread.blocks[i])
            if (thread.blocks[i].path == PathCorrect && thread.blocks[i].instrs.size() > 0)
              correct.push_back(thread.blocks[i]);
          if (correct.size() > 0 && (candidates.size() == 0 || rng.below(2) == 0)) begin
            block = correct[rng.below(correct.size())];
            count = 0;
            foreach (block.instrs[i]) if (block.instrs[i].offset < block.kept_limit) count++;
            if (count > 0) begin
              which = rng.below(count);
              flush = '{1, thread.tid, KindReplay, block.handle, block.instrs[which].offset,
                        rng.below(8), rng.below(2), rng.below(2), block.instrs[which].pc, 0};
              apply_flush(thread, block, KindReplay, block.instrs[which].offset, now);
              return flush;
            end
          end
        end
      end

      if (candidates.size() == 0) return flush;
      pick = rng.below(candidates.size());
      thread = candidates[pick];
      block = thread.div_block;
      if (block.div_kind == KindMispredict)
        flush = '{1, thread.tid, KindMispredict, block.handle, block.div_offset, block.div_type,
                  block.div_rvc, block.div_taken, block.div_pc, 0};
      else
        flush = '{1, thread.tid, KindNotBranch, block.handle, block.div_offset, rng.below(8),
                  rng.below(2), rng.below(2), block.div_pc, 0};
      apply_flush(thread, block, block.div_kind, block.div_offset, now);
      return flush;
    endfunction

    // Replay of a thread's youngest correct-path block at its last kept instruction, so that the
    // flush reaches the thread's blocks in the pipeline and discards nothing in the queue
    function flush_t force_replay(int tid, longint now);
      flush_t     flush;
      ThreadState thread = threads[tid];
      Block       block;
      int         which = -1;
      flush.valid = 0;
      if (repeat_block != null || !thread.started || thread.finished || thread.restart_due) return flush;
      for (int i = thread.blocks.size() - 1; i >= 0 && block == null; i--)
        if (thread.blocks[i].path == PathCorrect && thread.blocks[i].instrs.size() > 0)
          block = thread.blocks[i];
      if (block == null) return flush;
      foreach (block.instrs[i]) if (block.instrs[i].offset < block.kept_limit) which = i;
      if (which < 0) return flush;
      flush = '{1, tid, KindReplay, block.handle, block.instrs[which].offset, rng.below(8), rng.below(2),
                rng.below(2), block.instrs[which].pc, 0};
      apply_flush(thread, block, KindReplay, block.instrs[which].offset, now);
      forced_replays++;
      return flush;
    endfunction

    // A flush outside the kept range of a block whose mispredict has already been flushed.
    // The same mispredict is flushed again in the next cycle, which puts the cut, the record
    // and the history back, so the thread goes on along the trace.
    function flush_t choose_outside_flush(longint now);
      flush_t     flush;
      Block       candidates[$];
      Block       block;
      ThreadState thread;
      int         index;
      int         kind;
      int         offset;

      flush.valid = 0;
      foreach (threads[t]) begin
        if (!threads[t].started || threads[t].finished || threads[t].restart_due) continue;
        foreach (threads[t].blocks[i]) begin
          block = threads[t].blocks[i];
          if (block.path == PathCorrect && block.diverged && block.div_kind == KindMispredict &&
              threads[t].div_block != block && !block.has_stop &&
              (block.div_offset < 15 || block.start_offset() > 0))
            candidates.push_back(block);
        end
      end
      if (candidates.size() == 0) return flush;

      block = candidates[rng.below(candidates.size())];
      thread = threads[block.tid];
      if (block.div_offset == 15 || (block.start_offset() > 0 && rng.below(4) == 0))
        offset = rng.below(block.start_offset());
      else
        offset = rng.between(block.div_offset + 1, 15);
      kind = rng.below(3) == 0 ? KindMispredict : (rng.below(2) == 0 ? KindReplay : KindNotBranch);
      flush = '{1, block.tid, kind, block.handle, offset, rng.below(8), rng.below(2),
                rng.below(2), block.div_pc, 0};

      index = -1;
      foreach (thread.blocks[i]) if (thread.blocks[i] == block) index = i;
      flush_named_oldest = index == 0;
      discard_younger(thread, index);
      thread.exp_pc = block.div_pc;
      thread.pos = block.div_pos;
      thread.count = block.div_count;
      thread.stopped = 0;
      if (block.retire_after < now + 3) block.retire_after = now + 3;
      repeat_block = block;
      flushes_by_kind[kind]++;
      outside_flushes++;
      last_flush_cycle = now;
      return flush;
    endfunction

    function flush_t repeat_flush();
      Block block = repeat_block;
      repeat_block = null;
      flushes_by_kind[KindMispredict]++;
      flush_named_oldest = threads[block.tid].blocks[0] == block;
      return '{1, block.tid, KindMispredict, block.handle, block.div_offset, block.div_type,
               block.div_rvc, block.div_taken, block.div_pc, 0};
    endfunction

    // A restart of a thread in the cycle of a retire of its oldest block, so the retire
    // names a block that the restart has just discarded
    function bit choose_restart_retire(longint now, output flush_t flush, output retire_port_t retire);
      ThreadState thread;
      int first = rng.below(4);
      flush.valid = 0;
      retire.valid = 0;
      for (int i = 0; i < 4; i++) begin
        thread = threads[(first + i) % 4];
        if (!thread.enabled || thread.idle || !thread.started || thread.finished ||
            thread.restart_due || thread.next_workload != null || thread.blocks.size() == 0)
          continue;
        retire = '{1, thread.tid, thread.blocks[0].handle, thread.blocks[0].kept_instructions(), 1};
        flush = '{1, thread.tid, KindRestart, rng.below(64), rng.below(16), rng.below(8),
                  rng.below(2), rng.below(2), thread.workload.start_pc, 0};
        apply_flush(thread, null, KindRestart, 0, now);
        restart_retires++;
        return 1;
      end
      return 0;
    endfunction

    function resolve_port_t choose_resolve(longint now);
      resolve_port_t port;
      int ready[$];
      int pick;
      resolve_t entry;
      port.valid = 0;
      foreach (pending[i]) if (pending[i].ready <= now) ready.push_back(i);
      if (ready.size() == 0) return port;
      pick = ready[rng.below(ready.size())];
      entry = pending[pick];
      pending.delete(pick);
      entry.block.pending_resolves--;
      entry.block.resolved_offsets[entry.offset] = 1;
      resolves_sent++;
      port = '{1, entry.block.tid, entry.block.handle, entry.offset, entry.kind, entry.rvc,
               entry.taken, entry.target, 0};
      return port;
    endfunction

    // Return statistics of a retiring block
    function void count_returns(ThreadState thread, Block block);
      Block previous = thread.last_retired;
      bit   missed;
      bit   overridden;
      foreach (block.instrs[i]) begin
        if (block.instrs[i].offset >= block.kept_limit) continue;
        if (is_call(block.instrs[i].kind)) begin
          thread.call_overridden.push_back(block.ind_override && block.taken &&
                                           block.end_offset == block.instrs[i].offset &&
                                           block.instrs[i].kind == TypeIndirectCall);
          if (thread.call_overridden.size() > 64) void'(thread.call_overridden.pop_front());
        end
        if (block.instrs[i].kind != TypeReturn) continue;
        missed = block.diverged && block.div_kind == KindMispredict &&
                 block.div_offset == block.instrs[i].offset;

        // A return after a call that the indirect-target predictor overrode, within the stack's depth
        overridden = thread.call_overridden.size() > 0 ? thread.call_overridden.pop_back() : 0;
        if (overridden && block.ras_en && !thread.workload.overflowed[block.instrs[i].pos_before]) begin
          ind_call_returns++;
          if (missed && block.taken_type() == TypeReturn && block.end_offset == block.instrs[i].offset) begin
            ind_call_returns_wrong++;
            note_failure($sformatf(
                "thread %0d return at %h after an overridden indirect call predicted %h, went to %h",
                thread.tid, block.instrs[i].pc, block.next_pc, block.div_pc));
          end
        end
        thread.returns_executed++;
        if (missed) thread.returns_mispredicted++;
        if (missed && block.taken_type() == TypeReturn && block.end_offset == block.instrs[i].offset) begin
          thread.returns_wrong_target++;
          if (wrong_target_notes.size() < 4)
            wrong_target_notes.push_back($sformatf(
                "thread %0d return at %h (trace line %0d, depth %0d) predicted %h, went to %h",
                thread.tid, block.instrs[i].pc, block.instrs[i].pos_before,
                thread.workload.depth_after[block.instrs[i].pos_before] + 1, block.next_pc,
                block.div_pc));
        end
        if (thread.workload.depth_after[block.instrs[i].pos_before] >= RasDepth)
          thread.deep_returns++;
        if (thread.workload.overflowed[block.instrs[i].pos_before]) begin
          thread.overflow_returns++;
          if (missed) thread.overflow_mispredicted++;
        end
      end

      // A leaf return granted in the cycle after its call
      if (previous != null && !previous.diverged && is_call(previous.taken_type()) &&
          block.instrs.size() > 0 && block.instrs[0].kind == TypeReturn &&
          block.granted == previous.granted + 1) begin
        call_return_pairs++;
        if (!(block.diverged && block.div_offset == block.instrs[0].offset)) call_return_hits++;
      end
      thread.last_retired = block;
    endfunction

    function retire_port_t choose_retire(longint now);
      retire_port_t port;
      int first = rng.below(4);
      ThreadState thread;
      Block block;
      port.valid = 0;
      if (!rng.chance(knobs.retire_permille)) return port;
      if (knobs.retire_gate > 0 && now % (knobs.retire_gate + knobs.retire_open) < knobs.retire_gate)
        return port;
      for (int i = 0; i < 4; i++) begin
        thread = threads[(first + i) % 4];
        if (!thread.started || thread.finished || thread.idle || thread.blocks.size() == 0)
          continue;
        block = thread.blocks[0];
        if (block.path != PathCorrect || block.pending_resolves != 0 ||
            thread.div_block == block || block.retire_after > now)
          continue;
        port = '{1, thread.tid, block.handle, block.kept_instructions(), 0};
        count_returns(thread, block);
        forget_block(block);
        void'(thread.blocks.pop_front());
        thread.retired_blocks++;
        thread.retired_instructions += port.count;
        thread.last_progress = now;
        if (block.has_stop && thread.next_workload != null) begin
          // Program switch: the restart must come after this retire, never with it
          thread.workload = thread.next_workload;
          thread.stop_pos = thread.next_stop_pos;
          thread.next_workload = null;
          thread.restart_due = 1;
          thread.restart_at = now + 1 + rng.below(4);
          program_switches++;
        end else if (block.has_stop) begin
          thread.finished = 1;
        end
        return port;
      end
      return port;
    endfunction

    // Handle that is not live for the thread in this cycle
    function int stale_handle(int tid);
      int handle;
      repeat (256) begin
        handle = rng.below(64);
        if (!threads[tid].handle_live(handle)) return handle;
      end
      return -1;
    endfunction

    function bit all_finished();
      foreach (threads[t])
        if (threads[t].enabled && !threads[t].idle && !threads[t].finished) return 0;
      return 1;
    endfunction
  endclass

endpackage
