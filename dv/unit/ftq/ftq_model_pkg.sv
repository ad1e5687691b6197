// Fetch-target queue model for the hc_ftq unit testbench
package ftq_model_pkg;

  localparam int Entries = 64;
  localparam int Threads = 4;
  localparam int ThreadMax = 32;

  localparam bit [1:0] Mispredict = 2'd0;
  localparam bit [1:0] Replay = 2'd1;
  localparam bit [1:0] Restart = 2'd2;
  localparam bit [1:0] NotBranch = 2'd3;

  // Payload fields the queue acts on (HC_PL_*)
  localparam int PayloadSlotValid = 99;
  localparam int PayloadSlotOffset = 101;

  typedef struct {
    bit       valid;
    bit [1:0] tid;
    bit [5:0] handle;
    bit [3:0] offset;
    bit       taken;
  } resolve_t;

  typedef struct {
    bit        valid;
    bit [1:0]  tid;
    bit [1:0]  kind;
    bit [5:0]  handle;
    bit [3:0]  offset;
    bit [2:0]  branch_type;
    bit        rvc;
    bit        taken;
    bit [47:0] pc;
  } flush_t;

  typedef struct {
    bit       valid;
    bit [1:0] tid;
    bit [5:0] handle;
    bit [4:0] count;
  } retire_t;

  typedef struct {
    bit         valid;
    bit [1:0]   tid;
    bit [5:0]   handle;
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

  // What one processing cycle shows at the ports, and what it did
  typedef struct {
    bit         err_handle;
    bit         err_order;
    int         err_count;
    bit         repair_valid;
    flush_t     repair;
    bit [143:0] repair_ckpt;
    train_t     train;
    bit         resolve_applied;
    bit         resolve_dropped;
    bit         flush_retire_one;
    bit         resolve_retire_one;
    int         discarded;
  } result_t;

  class ftq_model;

    // Entry state
    bit             used     [Entries];
    bit     [  1:0] owner    [Entries];
    bit             sent     [Entries];
    longint         born     [Entries];
    bit     [116:0] payload  [Entries];
    bit     [143:0] ckpt     [Entries];
    bit     [475:0] snap     [Entries];
    bit     [  1:0] resolved [Entries];
    bit     [  1:0] taken    [Entries];
    bit             cut      [Entries];
    bit     [  3:0] cut_at   [Entries];
    bit             cut_incl [Entries];
    bit             recorded [Entries];
    bit     [ 57:0] record   [Entries];

    // Each thread's blocks in program order; the first `presented` went to fetch
    int             ring     [Threads] [$];
    int             presented[Threads];

    function void reset();
      foreach (used[e]) used[e] = 0;
      for (int t = 0; t < Threads; t++) begin
        ring[t].delete();
        presented[t] = 0;
      end
    endfunction

    function int free_entries();
      int count = 0;
      foreach (used[e]) if (!used[e]) count++;
      return count;
    endfunction

    function int first_free();
      foreach (used[e]) if (!used[e]) return e;
      return -1;
    endfunction

    function bit live(bit [1:0] tid, bit [5:0] handle);
      return used[handle] && owner[handle] == tid && sent[handle];
    endfunction

    function bit has_slot(int handle, int slot);
      return payload[handle][PayloadSlotValid+slot];
    endfunction

    function bit [3:0] slot_at(int handle, int slot);
      return payload[handle][PayloadSlotOffset+4*slot+:4];
    endfunction

    function bit kept(int handle, bit [3:0] offset);
      if (!cut[handle]) return 1;
      if (cut_incl[handle]) return offset <= cut_at[handle];
      return offset < cut_at[handle];
    endfunction

    function void allocate(bit [1:0] tid, int handle, bit [116:0] payload_bits,
                           bit [143:0] ckpt_bits, bit [475:0] snap_bits, longint cycle);
      used[handle] = 1;
      owner[handle] = tid;
      sent[handle] = 0;
      born[handle] = cycle;
      payload[handle] = payload_bits;
      ckpt[handle] = ckpt_bits;
      snap[handle] = snap_bits;
      resolved[handle] = 0;
      taken[handle] = 0;
      cut[handle] = 0;
      recorded[handle] = 0;
      ring[tid].push_back(handle);
    endfunction

    // Next block of a thread for the fetch side, or -1
    function int next_block(int tid);
      return presented[tid] < ring[tid].size() ? ring[tid][presented[tid]] : -1;
    endfunction

    function void transfer(int tid);
      sent[ring[tid][presented[tid]]] = 1;
      presented[tid]++;
    endfunction

    function int position(int tid, int handle);
      foreach (ring[tid][i]) if (ring[tid][i] == handle) return i;
      return -1;
    endfunction

    // Drops every block of the thread after the first `keep`
    function int drop_after(int tid, int keep);
      int count = 0;
      while (ring[tid].size() > keep) begin
        used[ring[tid].pop_back()] = 0;
        count++;
      end
      if (presented[tid] > keep) presented[tid] = keep;
      return count;
    endfunction

    // Resolve, flush and retire presented in one cycle, processed in that order
    function result_t process(resolve_t rs, flush_t fl, retire_t rt);
      result_t r = '{default: 0};
      int resolved_handle = -1;
      int flushed_handle = -1;

      // Resolve
      if (rs.valid && !live(rs.tid, rs.handle)) begin
        r.err_handle = 1;
        r.err_count++;
      end else if (rs.valid) begin
        for (int slot = 0; slot < 2; slot++) begin
          if (has_slot(
                  rs.handle, slot
              ) && slot_at(
                  rs.handle, slot
              ) == rs.offset && kept(
                  rs.handle, rs.offset
              )) begin
            resolved[rs.handle][slot] = 1;
            taken[rs.handle][slot] = rs.taken;
            r.resolve_applied = 1;
            resolved_handle = rs.handle;
          end
        end
      end

      // Flush
      if (fl.valid && fl.kind == Restart) begin
        r.discarded = drop_after(fl.tid, 0);
        r.repair_valid = 1;
      end else if (fl.valid && !live(fl.tid, fl.handle)) begin
        r.err_handle = 1;
        r.err_count++;
      end else if (fl.valid) begin
        r.discarded = drop_after(fl.tid, position(fl.tid, fl.handle) + 1);
        cut[fl.handle] = 1;
        cut_at[fl.handle] = fl.offset;
        cut_incl[fl.handle] = fl.kind != Replay;
        for (int slot = 0; slot < 2; slot++) begin
          if (!kept(fl.handle, slot_at(fl.handle, slot))) resolved[fl.handle][slot] = 0;
        end
        recorded[fl.handle] = 1;
        record[fl.handle] = {fl.pc[47:1], fl.taken, fl.rvc, fl.branch_type, fl.offset, fl.kind};
        r.repair_valid = 1;
        r.repair_ckpt = ckpt[fl.handle];
        flushed_handle = fl.handle;
      end
      r.repair = fl;
      if (rs.valid && !r.err_handle && fl.valid && resolved_handle >= 0 && !used[resolved_handle])
        r.resolve_dropped = 1;

      // Retire
      if (rt.valid && !live(rt.tid, rt.handle)) begin
        r.err_handle = 1;
        r.err_count++;
      end else if (rt.valid && ring[rt.tid][0] != int'(rt.handle)) begin
        r.err_order = 1;
        r.err_count++;
      end else if (rt.valid) begin
        r.train = '{
            valid: 1,
            tid: rt.tid,
            handle: rt.handle,
            count: rt.count,
            snap: snap[rt.handle],
            resolved: resolved[rt.handle],
            taken: taken[rt.handle],
            cut_valid: cut[rt.handle],
            cut_offset: cut_at[rt.handle],
            cut_incl: cut_incl[rt.handle],
            rec_valid: recorded[rt.handle],
            rec: record[rt.handle]
        };
        r.flush_retire_one = flushed_handle == int'(rt.handle);
        r.resolve_retire_one = resolved_handle == int'(rt.handle);
        used[rt.handle] = 0;
        void'(ring[rt.tid].pop_front());
        presented[rt.tid]--;
      end
      return r;
    endfunction

  endclass

endpackage
