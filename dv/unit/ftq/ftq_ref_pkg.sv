// Reference model of the fetch-target queue
package ftq_ref_pkg;

  localparam int Entries = 64;
  localparam int Threads = 4;
  localparam int ThreadMax = 32;

  localparam bit [1:0] KindMispredict = 2'd0;
  localparam bit [1:0] KindReplay = 2'd1;
  localparam bit [1:0] KindRestart = 2'd2;
  localparam bit [1:0] KindNotBranch = 2'd3;

  // Checkpoint fields the queue itself reads
  localparam int CkptSlotValidLsb = 73;
  localparam int CkptSlotOffsetLsb = 75;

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

  typedef struct {
    bit         err_handle;
    bit         err_order;
    int         err_count;
    bit         repair_valid;
    flush_t     repair;
    bit [143:0] repair_ckpt;
    train_t     train;
    // events for coverage
    bit         resolve_applied;
    bit         resolve_dropped_by_flush;
    bit         retire_after_own_flush;
    bit         retire_after_own_resolve;
    bit         flush_ok;
  } outcome_t;

  class ftq_ref;
    bit             held       [Entries];
    bit     [  1:0] owner      [Entries];
    bit             fetched    [Entries];
    longint         alloc_cycle[Entries];
    bit     [116:0] payload    [Entries];
    bit     [143:0] ckpt       [Entries];
    bit     [475:0] snap       [Entries];
    bit     [  1:0] resolved   [Entries];
    bit     [  1:0] taken      [Entries];
    bit             cut_valid  [Entries];
    bit     [  3:0] cut_offset [Entries];
    bit             cut_incl   [Entries];
    bit             rec_valid  [Entries];
    bit     [ 57:0] rec        [Entries];

    // Program order per thread; the first `transferred` blocks went to fetch
    int             order      [Threads] [$];
    int             transferred[Threads];

    function void reset();
      for (int e = 0; e < Entries; e++) held[e] = 1'b0;
      for (int t = 0; t < Threads; t++) begin
        order[t].delete();
        transferred[t] = 0;
      end
    endfunction

    function int free_count();
      int count = 0;
      for (int e = 0; e < Entries; e++) count += int'(!held[e]);
      return count;
    endfunction

    function int lowest_free();
      for (int e = 0; e < Entries; e++) if (!held[e]) return e;
      return -1;
    endfunction

    function bit live(bit [1:0] tid, bit [5:0] handle);
      return held[handle] && owner[handle] == tid && fetched[handle];
    endfunction

    function bit slot_valid(int handle, int slot);
      return ckpt[handle][CkptSlotValidLsb+slot];
    endfunction

    function bit [3:0] slot_offset(int handle, int slot);
      return ckpt[handle][CkptSlotOffsetLsb+4*slot+:4];
    endfunction

    function bit inside_cut(int handle, bit [3:0] offset);
      if (!cut_valid[handle]) return 1'b1;
      return cut_incl[handle] ? offset <= cut_offset[handle] : offset < cut_offset[handle];
    endfunction

    function void allocate(bit [1:0] tid, int handle, bit [116:0] payload_bits,
                           bit [143:0] ckpt_bits, bit [475:0] snap_bits, longint cycle);
      held[handle]        = 1'b1;
      owner[handle]       = tid;
      fetched[handle]     = 1'b0;
      alloc_cycle[handle] = cycle;
      payload[handle]     = payload_bits;
      ckpt[handle]        = ckpt_bits;
      snap[handle]        = snap_bits;
      resolved[handle]    = 2'b00;
      taken[handle]       = 2'b00;
      cut_valid[handle]   = 1'b0;
      rec_valid[handle]   = 1'b0;
      order[tid].push_back(handle);
    endfunction

    // Next block the fetch side may present for a thread, or -1
    function int next_to_fetch(int tid);
      if (transferred[tid] < order[tid].size()) return order[tid][transferred[tid]];
      return -1;
    endfunction

    function void transfer(int tid);
      fetched[order[tid][transferred[tid]]] = 1'b1;
      transferred[tid]++;
    endfunction

    local function void discard_from(int tid, int keep);
      while (order[tid].size() > keep) held[order[tid].pop_back()] = 1'b0;
      if (transferred[tid] > keep) transferred[tid] = keep;
    endfunction

    // Resolve, flush and retire of one port cycle, in that order
    function outcome_t process(resolve_t rs, flush_t fl, retire_t rt);
      outcome_t out;
      int       resolved_handle = -1;
      int       flushed_handle = -1;
      out = '{default: 0};

      if (rs.valid) begin
        if (live(rs.tid, rs.handle)) begin
          for (int slot = 0; slot < 2; slot++) begin
            if (slot_valid(
                    rs.handle, slot
                ) && slot_offset(
                    rs.handle, slot
                ) == rs.offset && inside_cut(
                    rs.handle, rs.offset
                )) begin
              resolved[rs.handle][slot] = 1'b1;
              taken[rs.handle][slot]    = rs.taken;
              out.resolve_applied       = 1'b1;
              resolved_handle           = rs.handle;
            end
          end
        end else begin
          out.err_handle = 1'b1;
          out.err_count++;
        end
      end

      if (fl.valid) begin
        if (fl.kind == KindRestart) begin
          if (rs.valid && rs.tid == fl.tid && !out.err_handle) out.resolve_dropped_by_flush = 1'b1;
          discard_from(fl.tid, 0);
          out.flush_ok = 1'b1;
        end else if (live(fl.tid, fl.handle)) begin
          int index = -1;
          foreach (order[fl.tid][i]) if (order[fl.tid][i] == fl.handle) index = i;
          discard_from(fl.tid, index + 1);
          if (rs.valid && rs.tid == fl.tid && !out.err_handle && !held[rs.handle])
            out.resolve_dropped_by_flush = 1'b1;
          cut_valid[fl.handle]  = 1'b1;
          cut_offset[fl.handle] = fl.offset;
          cut_incl[fl.handle]   = fl.kind != KindReplay;
          for (int slot = 0; slot < 2; slot++)
          if (!inside_cut(fl.handle, slot_offset(fl.handle, slot)))
            resolved[fl.handle][slot] = 1'b0;
          rec_valid[fl.handle] = 1'b1;
          rec[fl.handle] = {fl.pc[47:1], fl.taken, fl.rvc, fl.branch_type, fl.offset, fl.kind};
          out.repair_ckpt = ckpt[fl.handle];
          out.flush_ok = 1'b1;
          flushed_handle = fl.handle;
        end else begin
          out.err_handle = 1'b1;
          out.err_count++;
        end
        out.repair_valid = out.flush_ok;
        out.repair = fl;
      end

      if (rt.valid) begin
        if (!live(rt.tid, rt.handle)) begin
          out.err_handle = 1'b1;
          out.err_count++;
        end else if (order[rt.tid][0] != int'(rt.handle)) begin
          out.err_order = 1'b1;
          out.err_count++;
        end else begin
          out.train.valid = 1'b1;
          out.train.tid = rt.tid;
          out.train.handle = rt.handle;
          out.train.count = rt.count;
          out.train.snap = snap[rt.handle];
          out.train.resolved = resolved[rt.handle];
          out.train.taken = taken[rt.handle];
          out.train.cut_valid = cut_valid[rt.handle];
          out.train.cut_offset = cut_offset[rt.handle];
          out.train.cut_incl = cut_incl[rt.handle];
          out.train.rec_valid = rec_valid[rt.handle];
          out.train.rec = rec[rt.handle];
          out.retire_after_own_flush = flushed_handle == int'(rt.handle);
          out.retire_after_own_resolve = resolved_handle == int'(rt.handle);
          held[rt.handle] = 1'b0;
          void'(order[rt.tid].pop_front());
          transferred[rt.tid]--;
        end
      end

      return out;
    endfunction
  endclass

endpackage
