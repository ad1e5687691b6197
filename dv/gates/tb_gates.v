// Gate-level test of the synthesized netlist, from unknown state
`timescale 1ns / 1ps

module tb_gates;

  localparam integer ResetCycles = 10;
  localparam integer ReadyBound = 16;
  localparam integer SweepBound = 8000;
  localparam integer TrafficCycles = 1500;
  localparam integer DrainCycles = 200;
  localparam integer StallBound = 300;
  localparam integer WatchdogCycles = 6000;
  localparam integer MaxPrinted = 10;
  localparam integer ExecuteDelay = 4;
  localparam integer RetireDelay = 2;
  localparam integer StatusPeriod = 64;
  localparam integer MinRetired = 20;
  localparam [11:0] AddrId = 12'h000;
  localparam [11:0] AddrStatus = 12'h00C;
  localparam [11:0] AddrRetired = 12'h100;
  localparam [11:0] AddrCond = 12'h108;
  localparam [11:0] AddrMisp = 12'h110;
  localparam [11:0] AddrDropped = 12'h180;
  localparam [11:0] AddrOverrides = 12'h188;
  localparam [11:0] AddrProtoErr = 12'h190;
  localparam [31:0] IdValue = 32'h48434250;
  localparam [1:0] FlushMispredict = 2'd0;
  localparam [1:0] FlushReplay = 2'd1;
  localparam [1:0] FlushRestart = 2'd2;
  localparam [1:0] FlushNotBranch = 2'd3;
  localparam [2:0] TypeCond = 3'd0;
  localparam [2:0] TypeJump = 3'd1;

  // Program of every thread
  // The threads share one code image, so their BTB entries meet in the same
  // sets and only the thread ID keeps them apart. A conditional at offset 6
  // of the second window loops back to the restart PC, taken three times in
  // four, and a jump in the third window (at offset 8 + 2t, different per
  // thread, so a cross-thread hit predicts a branch where none exists) also
  // goes back. Every instruction is four bytes.
  localparam [47:0] CodeBase = 48'h0000_0040_0000;
  localparam [3:0] CondOffset = 4'd6;
  localparam integer ReplayPeriod = 7;
  localparam integer CondPeriod = 4;

  reg         clk = 1'b0;
  reg         rst_n = 1'b0;
  wire        bpu_ready;
  wire        ft_valid;
  reg         ft_ready = 1'b0;
  reg  [ 3:0] ft_hold = 4'd0;
  wire [ 1:0] ft_tid;
  wire [ 5:0] ft_handle;
  wire [47:0] ft_start_pc;
  wire [ 3:0] ft_end_offset;
  wire        ft_taken;
  wire [47:0] ft_next_pc;
  wire [ 1:0] ft_slot_valid;
  wire [ 7:0] ft_slot_offset;
  wire [ 5:0] ft_slot_type;
  wire [ 1:0] ft_slot_taken;
  reg         rs_valid = 1'b0;
  reg  [ 1:0] rs_tid;
  reg  [ 5:0] rs_handle;
  reg  [ 3:0] rs_offset;
  reg  [ 2:0] rs_type;
  reg         rs_rvc;
  reg         rs_taken;
  reg  [47:0] rs_target;
  reg         fl_valid = 1'b0;
  reg  [ 1:0] fl_tid;
  reg  [ 1:0] fl_kind;
  reg  [ 5:0] fl_handle;
  reg  [ 3:0] fl_offset;
  reg  [ 2:0] fl_type;
  reg         fl_rvc;
  reg         fl_taken;
  reg  [47:0] fl_pc;
  reg         rt_valid = 1'b0;
  reg  [ 1:0] rt_tid;
  reg  [ 5:0] rt_handle;
  reg  [ 4:0] rt_count;
  reg         apb_psel = 1'b0;
  reg         apb_penable = 1'b0;
  reg         apb_pwrite;
  reg  [11:0] apb_paddr;
  reg  [31:0] apb_pwdata;
  reg  [ 3:0] apb_pstrb;
  reg  [ 2:0] apb_pprot;
  wire [31:0] apb_prdata;
  wire        apb_pready;
  wire        apb_pslverr;

  // Predictor port group
  wire         itp_lk_valid;
  wire [  1:0] itp_lk_tid;
  wire [ 47:1] itp_lk_pc;
  wire [237:0] itp_lk_fold;
  wire [ 15:0] itp_lk_path;
  wire         itp_al_valid;
  wire [  1:0] itp_al_tid;
  wire [  5:0] itp_al_handle;
  wire         itp_al_ind;
  wire         itp_al_ovr;
  wire [ 47:1] itp_al_target;
  wire         itp_rt_valid;
  wire [  1:0] itp_rt_tid;
  wire [  5:0] itp_rt_handle;
  wire         itp_oc_valid;
  wire         itp_oc_ind;
  wire         itp_oc_misp;
  wire [ 47:1] itp_oc_target;

  hc_bpu_top u_bpu (
      .clk           (clk),
      .rst_n         (rst_n),
      .bpu_ready     (bpu_ready),
      .ft_valid      (ft_valid),
      .ft_ready      (ft_ready),
      .ft_hold       (ft_hold),
      .ft_tid        (ft_tid),
      .ft_handle     (ft_handle),
      .ft_start_pc   (ft_start_pc),
      .ft_end_offset (ft_end_offset),
      .ft_taken      (ft_taken),
      .ft_next_pc    (ft_next_pc),
      .ft_slot_valid (ft_slot_valid),
      .ft_slot_offset(ft_slot_offset),
      .ft_slot_type  (ft_slot_type),
      .ft_slot_taken (ft_slot_taken),
      .rs_valid      (rs_valid),
      .rs_tid        (rs_tid),
      .rs_handle     (rs_handle),
      .rs_offset     (rs_offset),
      .rs_type       (rs_type),
      .rs_rvc        (rs_rvc),
      .rs_taken      (rs_taken),
      .rs_target     (rs_target),
      .fl_valid      (fl_valid),
      .fl_tid        (fl_tid),
      .fl_kind       (fl_kind),
      .fl_handle     (fl_handle),
      .fl_offset     (fl_offset),
      .fl_type       (fl_type),
      .fl_rvc        (fl_rvc),
      .fl_taken      (fl_taken),
      .fl_pc         (fl_pc),
      .rt_valid      (rt_valid),
      .rt_tid        (rt_tid),
      .rt_handle     (rt_handle),
      .rt_count      (rt_count),
      .itp_lk_valid  (itp_lk_valid),
      .itp_lk_tid    (itp_lk_tid),
      .itp_lk_pc     (itp_lk_pc),
      .itp_lk_fold   (itp_lk_fold),
      .itp_lk_path   (itp_lk_path),
      .itp_hit       (1'b0),
      .itp_target    (47'd0),
      .itp_al_valid  (itp_al_valid),
      .itp_al_tid    (itp_al_tid),
      .itp_al_handle (itp_al_handle),
      .itp_al_ind    (itp_al_ind),
      .itp_al_ovr    (itp_al_ovr),
      .itp_al_target (itp_al_target),
      .itp_rt_valid  (itp_rt_valid),
      .itp_rt_tid    (itp_rt_tid),
      .itp_rt_handle (itp_rt_handle),
      .itp_oc_valid  (itp_oc_valid),
      .itp_oc_ind    (itp_oc_ind),
      .itp_oc_misp   (itp_oc_misp),
      .itp_oc_target (itp_oc_target),
      .apb_psel      (apb_psel),
      .apb_penable   (apb_penable),
      .apb_pwrite    (apb_pwrite),
      .apb_paddr     (apb_paddr),
      .apb_pwdata    (apb_pwdata),
      .apb_pstrb     (apb_pstrb),
      .apb_pprot     (apb_pprot),
      .apb_prdata    (apb_prdata),
      .apb_pready    (apb_pready),
      .apb_pslverr   (apb_pslverr)
  );

  always #5 clk = ~clk;

  // Control outputs
  // Payload ports are checked only when a block is transferred or an APB
  // access completes, because they are undefined otherwise. The predictor's
  // outcome fields are the exception, because they are zero while
  // itp_oc_valid is low.
  wire    [7:0] control = {
    bpu_ready, ft_valid, apb_pready, apb_pslverr, itp_lk_valid, itp_al_valid, itp_rt_valid, itp_oc_valid
  };
  wire   [48:0] outcome = {itp_oc_ind, itp_oc_misp, itp_oc_target};

  integer       errors = 0;
  integer       cycle = 0;
  reg           out_of_reset = 1'b0;
  reg           traffic = 1'b0;
  reg           finished = 1'b0;

  task fail;
    input [8*64-1:0] message;
    begin
      if (errors < MaxPrinted) $display("FAIL cycle %0d: %0s", cycle, message);
      errors = errors + 1;
    end
  endtask

  // Every cycle after reset, shortly before the next edge
  always @(posedge clk) begin
    cycle <= cycle + 1;
    #4;
    if (out_of_reset && (^control === 1'bx)) begin
      fail("control output unknown");
      if (errors <= MaxPrinted) begin
        $display("  bpu_ready %b ft_valid %b apb_pready %b apb_pslverr %b", bpu_ready, ft_valid,
                 apb_pready, apb_pslverr);
        $display("  itp_lk_valid %b itp_al_valid %b itp_rt_valid %b itp_oc_valid %b",
                 itp_lk_valid, itp_al_valid, itp_rt_valid, itp_oc_valid);
      end
    end
    if (out_of_reset && (^outcome === 1'bx)) begin
      fail("predictor outcome fields unknown");
      if (errors <= MaxPrinted) begin
        $display("  itp_oc_valid %b ind %b misp %b target %h", itp_oc_valid, itp_oc_ind,
                 itp_oc_misp, itp_oc_target);
      end
    end else if (out_of_reset && itp_oc_valid === 1'b0 && outcome !== 49'd0) begin
      fail("predictor outcome fields not zero while itp_oc_valid is low");
    end
    if (out_of_reset && itp_al_valid === 1'b1 && (^{itp_al_ind, itp_al_ovr} === 1'bx)) begin
      fail("predictor allocation flags unknown");
      if (errors <= MaxPrinted) $display("  itp_al_ind %b itp_al_ovr %b", itp_al_ind, itp_al_ovr);
    end
  end

  // Predictor port transfers
  // Each must happen, or the checks above would pass on a port that never moved.
  integer itp_lookups = 0;
  integer itp_allocations = 0;
  integer itp_retires = 0;
  integer itp_outcomes = 0;

  always @(posedge clk) begin
    if (traffic) begin
      if (itp_lk_valid === 1'b1) itp_lookups = itp_lookups + 1;
      if (itp_al_valid === 1'b1) itp_allocations = itp_allocations + 1;
      if (itp_rt_valid === 1'b1) itp_retires = itp_retires + 1;
      if (itp_oc_valid === 1'b1) itp_outcomes = itp_outcomes + 1;
    end
  end

  // Unknown idle payloads seen at the edge
  // Counted during traffic only, because before it every payload register
  // is still unknown from time zero. An idle payload with a known bit in
  // that time means the stimulus stopped driving it unknown.
  integer idle_resolves = 0;
  integer idle_flushes = 0;
  integer idle_restarts = 0;
  integer idle_retires = 0;
  integer idle_apb = 0;
  integer idle_resolve_fields = 0;
  integer idle_branch_fields = 0;
  integer idle_known = 0;

  always @(posedge clk) begin
    if (traffic) begin
      if (rs_valid === 1'b0) begin
        if ({rs_tid, rs_handle, rs_offset, rs_type, rs_rvc, rs_taken, rs_target} === {65{1'bx}})
          idle_resolves = idle_resolves + 1;
        else idle_known = idle_known + 1;
      end
      if (fl_valid === 1'b0) begin
        if ({fl_tid, fl_kind, fl_handle, fl_offset, fl_type, fl_rvc, fl_taken, fl_pc} === {67{1'bx}})
          idle_flushes = idle_flushes + 1;
        else idle_known = idle_known + 1;
      end
      if (fl_valid === 1'b1 && fl_kind === FlushRestart) begin
        if ({fl_handle, fl_offset, fl_type, fl_rvc, fl_taken} === {15{1'bx}})
          idle_restarts = idle_restarts + 1;
        else idle_known = idle_known + 1;
      end
      if (rs_valid === 1'b1) begin
        if ({rs_type, rs_rvc, rs_target} === {52{1'bx}}) idle_resolve_fields = idle_resolve_fields + 1;
        else idle_known = idle_known + 1;
      end
      if (fl_valid === 1'b1 && (fl_kind === FlushReplay || fl_kind === FlushNotBranch)) begin
        if ({fl_type, fl_rvc, fl_taken} === {5{1'bx}}) idle_branch_fields = idle_branch_fields + 1;
        else idle_known = idle_known + 1;
      end
      if (rt_valid === 1'b0) begin
        if ({rt_tid, rt_handle, rt_count} === {13{1'bx}}) idle_retires = idle_retires + 1;
        else idle_known = idle_known + 1;
      end
      if (apb_psel === 1'b0) begin
        if ({apb_pwrite, apb_paddr, apb_pwdata, apb_pstrb, apb_pprot} === {52{1'bx}})
          idle_apb = idle_apb + 1;
        else idle_known = idle_known + 1;
      end
    end
  end

  // Cycle watchdog
  always @(posedge clk) begin
    if (cycle == WatchdogCycles && !finished) begin
      fail("watchdog, the run did not end");
      $display("FAIL gate-level test, %0d errors", errors);
      $finish;
    end
  end

  // APB
  // The interface ignores apb_pprot, and it is never driven. The other
  // payloads are X while apb_psel is low.
  task apb_read;
    input [11:0] address;
    output [31:0] data;
    integer waits;
    begin
      @(posedge clk);
      #1;
      apb_psel = 1'b1;
      apb_penable = 1'b0;
      apb_pwrite = 1'b0;
      apb_paddr = address;
      apb_pwdata = 32'd0;
      apb_pstrb = 4'd0;
      @(posedge clk);
      #1;
      apb_penable = 1'b1;
      waits = 0;
      #3;
      while (apb_pready !== 1'b1 && waits < 16) begin
        @(posedge clk);
        #4;
        waits = waits + 1;
      end
      if (apb_pready !== 1'b1) fail("APB read not completed");
      if (apb_pslverr !== 1'b0) fail("APB read of a defined register errored");
      if (^apb_prdata === 1'bx) fail("APB read data unknown");
      data = apb_prdata;
      @(posedge clk);
      #1;
      apb_psel = 1'b0;
      apb_penable = 1'b0;
      apb_pwrite = 1'bx;
      apb_paddr = 12'hxxx;
      apb_pwdata = 32'hxxxx_xxxx;
      apb_pstrb = 4'hx;
    end
  endtask

  // Program addresses
  function [47:0] restart_pc;
    input [1:0] tid;
    restart_pc = CodeBase + 48'd2 + {45'd0, tid, 1'b0};
  endfunction

  function [42:0] window_of;
    input [47:0] pc;
    window_of = pc[47:5];
  endfunction

  function [3:0] jump_offset;
    input [1:0] tid;
    jump_offset = 4'd8 + {1'b0, tid, 1'b0};
  endfunction

  // Delivered blocks
  // Each thread keeps a ring of the blocks it received, oldest first:
  // head is the next to retire and exec the next to execute.
  reg  [ 5:0] block_handle      [0:255];
  reg  [47:0] block_start       [0:255];
  reg  [ 3:0] block_end         [0:255];
  reg         block_taken       [0:255];
  reg  [47:0] block_next        [0:255];
  integer     block_cycle       [0:255];
  reg  [ 4:0] block_count       [0:255];

  reg  [ 5:0] ring_head         [0:3];
  reg  [ 5:0] ring_exec         [0:3];
  reg  [ 5:0] ring_tail         [0:3];
  reg  [47:0] expected_pc       [0:3];
  reg  [ 3:0] active = 4'd0;
  reg  [63:0] live_handles = 64'd0;

  // Per-thread statistics and coverage
  integer     delivered         [0:3];
  integer     dropped           [0:3];
  integer     executed          [0:3];
  integer     retired           [0:3];
  integer     retired_count     [0:3];
  integer     mispredicts       [0:3];
  integer     replays           [0:3];
  integer     taken_hits        [0:3];
  integer     cond_runs         [0:3];
  integer     cond_mispredicts  [0:3];

  // Inputs of the next cycle
  reg         next_rs_valid = 1'b0;
  reg  [ 1:0] next_rs_tid = 2'd0;
  reg  [ 5:0] next_rs_handle = 6'd0;
  reg  [ 3:0] next_rs_offset = 4'd0;
  reg  [ 2:0] next_rs_type = 3'd0;
  reg         next_rs_taken = 1'b0;
  reg  [47:0] next_rs_target = 48'd0;
  reg         next_fl_valid = 1'b0;
  reg  [ 1:0] next_fl_tid = 2'd0;
  reg  [ 1:0] next_fl_kind = 2'd0;
  reg  [ 5:0] next_fl_handle = 6'd0;
  reg  [ 3:0] next_fl_offset = 4'd0;
  reg  [ 2:0] next_fl_type = 3'd0;
  reg         next_fl_taken = 1'b0;
  reg  [47:0] next_fl_pc = 48'd0;
  reg         next_rt_valid = 1'b0;
  reg  [ 1:0] next_rt_tid = 2'd0;
  reg  [ 5:0] next_rt_handle = 6'd0;
  reg  [ 4:0] next_rt_count = 5'd0;
  reg         next_ft_ready = 1'b0;
  reg  [ 3:0] next_ft_hold = 4'd0;

  reg  [15:0] lfsr = 16'hACE1;
  integer     restarts_sent = 0;
  integer     exec_pick = 0;
  integer     retire_pick = 0;
  integer     last_transfer = 0;
  reg         fetching = 1'b0;
  integer     t;
  integer     k;

  task apply_inputs;
    begin
      rs_valid = next_rs_valid;
      rs_tid = next_rs_tid;
      rs_handle = next_rs_handle;
      rs_offset = next_rs_offset;
      rs_type = next_rs_type;
      rs_rvc = 1'b0;
      rs_taken = next_rs_taken;
      rs_target = next_rs_target;
      fl_valid = next_fl_valid;
      fl_tid = next_fl_tid;
      fl_kind = next_fl_kind;
      fl_handle = next_fl_handle;
      fl_offset = next_fl_offset;
      fl_type = next_fl_type;
      fl_rvc = 1'b0;
      fl_taken = next_fl_taken;
      fl_pc = next_fl_pc;
      rt_valid = next_rt_valid;
      rt_tid = next_rt_tid;
      rt_handle = next_rt_handle;
      rt_count = next_rt_count;
      ft_ready = next_ft_ready;
      ft_hold = next_ft_hold;

      // Idle payloads unknown
      // The interface ignores every payload while its valid is low, and the
      // block fields of a restart. An X here must never reach the state.
      if (!rs_valid) {rs_tid, rs_handle, rs_offset, rs_type, rs_rvc, rs_taken, rs_target} = {65{1'bx}};
      if (!fl_valid) {fl_tid, fl_kind, fl_pc} = {52{1'bx}};
      if (!fl_valid || fl_kind == FlushRestart) begin
        {fl_handle, fl_offset, fl_type, fl_rvc, fl_taken} = {15{1'bx}};
      end
      if (!rt_valid) {rt_tid, rt_handle, rt_count} = {13{1'bx}};

      // Fields ignored with the valid high
      if (rs_valid) {rs_type, rs_rvc, rs_target} = {52{1'bx}};
      if (fl_valid && fl_kind != FlushMispredict && fl_kind != FlushRestart) begin
        {fl_type, fl_rvc, fl_taken} = {5{1'bx}};
      end
    end
  endtask

  // Fetch-target transfer of this cycle
  task take_block;
    reg [7:0] index;
    reg [1:0] tid;
    reg [47:0] window_end;
    begin
      if (^{ft_tid, ft_handle, ft_start_pc, ft_end_offset, ft_taken, ft_next_pc, ft_slot_valid,
            ft_slot_offset, ft_slot_type, ft_slot_taken} === 1'bx) begin
        fail("fetch-target payload unknown");
        if (errors <= MaxPrinted) begin
          $display("  tid %b handle %b start %h end %b taken %b next %h", ft_tid, ft_handle,
                   ft_start_pc, ft_end_offset, ft_taken, ft_next_pc);
          $display("  slot valid %b offset %b type %b taken %b", ft_slot_valid, ft_slot_offset,
                   ft_slot_type, ft_slot_taken);
        end
      end else if (!active[ft_tid]) begin
        fail("block of a thread that was never restarted");
      end else if (fl_valid && fl_tid == ft_tid) begin
        // A flush of the same thread in this cycle discards the block
        dropped[ft_tid] = dropped[ft_tid] + 1;
      end else begin
        tid = ft_tid;
        if (ft_start_pc !== expected_pc[tid]) begin
          fail("block start PC is not the expected one");
          if (errors <= MaxPrinted) begin
            $display("  thread %0d start %h, expected %h", tid, ft_start_pc, expected_pc[tid]);
          end
        end
        window_end = {ft_start_pc[47:5], 5'd0} + 48'd32;
        if (!ft_taken && (ft_end_offset !== 4'd15 || ft_next_pc !== window_end)) begin
          fail("block not taken but does not run to the window end");
        end
        if (ft_end_offset < ft_start_pc[4:1]) fail("block ends before its start");
        if (ft_taken && !(ft_slot_valid[0] && ft_slot_taken[0] && ft_slot_offset[3:0] == ft_end_offset) &&
            !(ft_slot_valid[1] && ft_slot_taken[1] && ft_slot_offset[7:4] == ft_end_offset)) begin
          fail("taken block without a taken slot at its end offset");
        end
        if (&ft_slot_valid && ft_slot_offset[7:4] <= ft_slot_offset[3:0]) fail("block slots out of order");
        if (live_handles[ft_handle]) fail("block handle already live");
        if (ring_tail[tid] + 6'd1 == ring_head[tid]) fail("more blocks in flight than the ring holds");
        index = {tid, ring_tail[tid]};
        block_handle[index] = ft_handle;
        block_start[index] = ft_start_pc;
        block_end[index] = ft_end_offset;
        block_taken[index] = ft_taken;
        block_next[index] = ft_next_pc;
        block_cycle[index] = cycle;
        live_handles[ft_handle] = 1'b1;
        ring_tail[tid] = ring_tail[tid] + 6'd1;
        expected_pc[tid] = ft_next_pc;
        delivered[tid] = delivered[tid] + 1;
      end
    end
  endtask

  // Execute the oldest unexecuted block of a thread
  // The backend walks the program over the block's range and plans the
  // resolve of the branch it meets and a flush where the prediction differs,
  // or a replay on every seventh block.
  task execute_block;
    input [1:0] tid;
    reg [7:0] index;
    reg [5:0] drop;
    reg [42:0] window;
    reg [3:0] first;
    reg [3:0] last;
    reg [3:0] kept;
    reg [3:0] replay_at;
    reg has_branch;
    reg [3:0] branch_offset;
    reg [2:0] branch_type;
    reg branch_taken;
    reg [47:0] branch_address;
    reg [47:0] branch_next;
    reg flush;
    begin
      index = {tid, ring_exec[tid]};
      window = window_of(block_start[index]);
      first = block_start[index][4:1];
      last = block_end[index];

      // The program's branch in the block's range
      has_branch = 1'b0;
      branch_offset = 4'd0;
      branch_type = TypeCond;
      branch_taken = 1'b0;
      if (window == window_of(CodeBase) + 43'd1 && first <= CondOffset && CondOffset <= last) begin
        has_branch = 1'b1;
        branch_offset = CondOffset;
        branch_taken = (cond_runs[tid] % CondPeriod) != CondPeriod - 1;
      end
      if (window == window_of(CodeBase) + 43'd2 && first <= jump_offset(tid) &&
          jump_offset(tid) <= last) begin
        has_branch = 1'b1;
        branch_offset = jump_offset(tid);
        branch_type = TypeJump;
        branch_taken = 1'b1;
      end
      branch_address = {window, branch_offset, 1'b0};
      branch_next = branch_taken ? restart_pc(tid) : branch_address + 48'd4;

      next_fl_tid = tid;
      next_fl_handle = block_handle[index];
      next_fl_type = branch_type;
      next_fl_taken = 1'b0;
      flush = 1'b0;
      kept = last;
      executed[tid] = executed[tid] + 1;

      if (executed[tid] % ReplayPeriod == 3) begin
        // Replay two instructions in, or at the start when a branch is nearer
        replay_at = first + 4'd2;
        if (first + 4'd2 > last || (has_branch && first + 4'd2 > branch_offset) || first > 4'd13) begin
          replay_at = first;
        end
        flush = 1'b1;
        next_fl_kind = FlushReplay;
        next_fl_offset = replay_at;
        next_fl_pc = {window, replay_at, 1'b0};
        replays[tid] = replays[tid] + 1;
        block_count[index] = {1'b0, replay_at - first} >> 1;
      end else begin
        if (has_branch) begin
          next_rs_valid = 1'b1;
          next_rs_tid = tid;
          next_rs_handle = block_handle[index];
          next_rs_offset = branch_offset;
          next_rs_type = branch_type;
          next_rs_taken = branch_taken;
          next_rs_target = branch_next;
          if (branch_type == TypeCond) cond_runs[tid] = cond_runs[tid] + 1;
        end

        if (has_branch && branch_taken) begin
          kept = branch_offset;
          if (block_taken[index] && last == branch_offset && block_next[index] == branch_next) begin
            taken_hits[tid] = taken_hits[tid] + 1;
          end else begin
            flush = 1'b1;
            next_fl_kind = FlushMispredict;
            next_fl_offset = branch_offset;
            next_fl_taken = 1'b1;
            next_fl_pc = branch_next;
            mispredicts[tid] = mispredicts[tid] + 1;
            if (branch_type == TypeCond) cond_mispredicts[tid] = cond_mispredicts[tid] + 1;
          end
        end else if (block_taken[index]) begin
          flush = 1'b1;
          next_fl_offset = last;
          next_fl_pc = {window, last, 1'b0} + 48'd4;
          if (has_branch && branch_offset == last) begin
            next_fl_kind = FlushMispredict;
            mispredicts[tid] = mispredicts[tid] + 1;
            cond_mispredicts[tid] = cond_mispredicts[tid] + 1;
          end else begin
            fail("block predicts a taken branch where the program has none");
            next_fl_kind = FlushNotBranch;
          end
        end
        block_count[index] = ({1'b0, kept - first} + 5'd2) >> 1;
      end

      // A flush discards every younger block of the thread
      next_fl_valid = flush;
      ring_exec[tid] = ring_exec[tid] + 6'd1;
      if (flush) begin
        for (drop = ring_exec[tid]; drop != ring_tail[tid]; drop = drop + 6'd1) begin
          live_handles[block_handle[{tid, drop}]] = 1'b0;
        end
        ring_tail[tid] = ring_exec[tid];
        expected_pc[tid] = next_fl_pc;
      end
      block_cycle[index] = cycle;
    end
  endtask

  // Plan the next cycle's inputs
  task plan_inputs;
    reg [7:0] index;
    reg [1:0] tid;
    reg done;
    begin
      next_rs_valid = 1'b0;
      next_fl_valid = 1'b0;
      next_rt_valid = 1'b0;
      lfsr = {lfsr[0], lfsr[15:1]} ^ (lfsr[0] ? 16'hB400 : 16'h0000);
      next_ft_ready = fetching && (lfsr[1:0] != 2'b00);
      next_ft_hold = (fetching && lfsr[7:4] == 4'hF) ? (4'd1 << lfsr[9:8]) : 4'd0;

      // Restarts first, one per cycle
      if (restarts_sent < 4) begin
        tid = restarts_sent;
        next_fl_valid = 1'b1;
        next_fl_tid = tid;
        next_fl_kind = FlushRestart;
        next_fl_handle = 6'd0;
        next_fl_offset = 4'd0;
        next_fl_type = 3'd0;
        next_fl_taken = 1'b0;
        next_fl_pc = restart_pc(tid);
        expected_pc[tid] = restart_pc(tid);
        active[tid] = 1'b1;
        restarts_sent = restarts_sent + 1;
      end else begin
        done = 1'b0;
        for (k = 0; k < 4; k = k + 1) begin
          tid = exec_pick + k;
          index = {tid, ring_exec[tid]};
          if (!done && ring_exec[tid] != ring_tail[tid] &&
              cycle - block_cycle[index] >= ExecuteDelay) begin
            execute_block(tid);
            exec_pick = tid + 1;
            done = 1'b1;
          end
        end
      end

      // Retire in order, once the block has executed
      done = 1'b0;
      for (k = 0; k < 4; k = k + 1) begin
        tid = retire_pick + k;
        index = {tid, ring_head[tid]};
        if (!done && ring_head[tid] != ring_exec[tid] &&
            cycle - block_cycle[index] >= RetireDelay) begin
          next_rt_valid = 1'b1;
          next_rt_tid = tid;
          next_rt_handle = block_handle[index];
          next_rt_count = block_count[index];
          live_handles[block_handle[index]] = 1'b0;
          ring_head[tid] = ring_head[tid] + 6'd1;
          retired[tid] = retired[tid] + 1;
          retired_count[tid] = retired_count[tid] + block_count[index];
          retire_pick = tid + 1;
          done = 1'b1;
        end
      end
    end
  endtask

  // One cycle of traffic: inputs after the edge, outputs before the next
  task traffic_cycle;
    begin
      @(posedge clk);
      #1;
      apply_inputs;
      #3;
      if (ft_valid === 1'b1 && ft_ready === 1'b1) begin
        take_block;
        last_transfer = cycle;
      end
      if (fetching && cycle - last_transfer > StallBound) begin
        fail("no fetch-target block for too long");
        last_transfer = cycle;
      end
      plan_inputs;
    end
  endtask

  // STATUS during traffic
  reg [31:0] status_data;
  integer    status_reads = 0;
  reg        status_busy = 1'b0;
  initial begin
    wait (traffic);
    while (traffic) begin
      repeat (StatusPeriod) @(posedge clk);
      if (traffic) begin
        status_busy = 1'b1;
        apb_read(AddrStatus, status_data);
        status_busy = 1'b0;
        if (status_data !== 32'd0) begin
          fail("STATUS not zero during traffic");
          $display("  STATUS %h", status_data);
        end
        status_reads = status_reads + 1;
      end
    end
  end

  reg [31:0] read_data;
  integer waited;
  integer total;

  initial begin
    for (t = 0; t < 4; t = t + 1) begin
      ring_head[t] = 6'd0;
      ring_exec[t] = 6'd0;
      ring_tail[t] = 6'd0;
      expected_pc[t] = 48'd0;
      delivered[t] = 0;
      dropped[t] = 0;
      executed[t] = 0;
      retired[t] = 0;
      retired_count[t] = 0;
      mispredicts[t] = 0;
      replays[t] = 0;
      taken_hits[t] = 0;
      cond_runs[t] = 0;
      cond_mispredicts[t] = 0;
    end
    next_rs_valid = 1'b0;
    next_fl_valid = 1'b0;
    next_rt_valid = 1'b0;
    next_ft_ready = 1'b0;
    next_ft_hold = 4'd0;

    // Reset from unknown state
    repeat (ResetCycles) @(posedge clk);
    #1;
    rst_n = 1'b1;
    @(posedge clk);
    out_of_reset = 1'b1;

    waited = 0;
    while (bpu_ready !== 1'b1 && waited < ReadyBound) begin
      @(posedge clk);
      waited = waited + 1;
    end
    if (bpu_ready !== 1'b1) fail("bpu_ready did not rise");
    $display("bpu_ready after %0d cycles", waited);

    // Registers
    apb_read(AddrId, read_data);
    if (read_data !== IdValue) begin
      fail("ID register");
      $display("  read %h, expected %h", read_data, IdValue);
    end

    waited = 0;
    read_data = 32'd1;
    while (read_data[0] !== 1'b0 && waited < SweepBound) begin
      apb_read(AddrStatus, read_data);
      waited = waited + 4;
    end
    if (read_data[0] !== 1'b0) fail("initialization sweep did not finish");
    $display("sweep done by cycle %0d", cycle);
    $display("reset and sweep: %0d errors", errors);

    // Restart every thread, then fetch, execute and retire
    fetching = 1'b1;
    traffic = 1'b1;
    last_transfer = cycle;
    plan_inputs;
    repeat (TrafficCycles) begin
      if (errors < MaxPrinted) traffic_cycle;
    end
    $display("traffic ends at cycle %0d, %0d errors", cycle, errors);

    // Drain what was delivered, no new blocks
    fetching = 1'b0;
    waited = 0;
    while (waited < DrainCycles && errors < MaxPrinted &&
           (ring_head[0] != ring_tail[0] || ring_head[1] != ring_tail[1] ||
            ring_head[2] != ring_tail[2] || ring_head[3] != ring_tail[3])) begin
      traffic_cycle;
      waited = waited + 1;
    end
    if (ring_head[0] != ring_tail[0] || ring_head[1] != ring_tail[1] ||
        ring_head[2] != ring_tail[2] || ring_head[3] != ring_tail[3]) begin
      fail("blocks left unretired after the drain");
    end
    repeat (8) traffic_cycle;
    traffic = 1'b0;
    wait (!status_busy);

    // Per-thread results
    for (t = 0; t < 4; t = t + 1) begin
      $display("thread %0d: %0d blocks, %0d dropped, %0d retired (%0d instructions)", t,
               delivered[t], dropped[t], retired[t], retired_count[t]);
      $display("  %0d mispredicts, %0d replays, %0d taken predictions confirmed",
               mispredicts[t], replays[t], taken_hits[t]);
      if (retired[t] < MinRetired) fail("too few blocks retired");
      if (mispredicts[t] == 0) fail("no mispredict flush");
      if (replays[t] == 0) fail("no replay flush");
      if (taken_hits[t] == 0) fail("no taken prediction from a trained branch");
    end
    $display("predictor port: %0d lookups, %0d allocations, %0d retires, %0d outcomes", itp_lookups,
             itp_allocations, itp_retires, itp_outcomes);
    if (itp_lookups == 0 || itp_allocations == 0 || itp_retires == 0 || itp_outcomes == 0) begin
      fail("a predictor port transfer never happened");
    end
    $display("%0d STATUS reads during traffic", status_reads);
    if (status_reads == 0) fail("STATUS never read during traffic");
    $display("unknown idle payloads: %0d resolve, %0d flush, %0d restart, %0d retire, %0d APB cycles",
             idle_resolves, idle_flushes, idle_restarts, idle_retires, idle_apb);
    $display("unknown ignored fields: %0d resolves, %0d replay and not-a-branch flushes",
             idle_resolve_fields, idle_branch_fields);
    if (idle_resolves == 0 || idle_flushes == 0 || idle_restarts != 4 || idle_retires == 0 ||
        idle_apb == 0 || idle_resolve_fields == 0 || idle_branch_fields == 0) begin
      fail("an idle payload was never driven unknown");
    end
    if (idle_known != 0) begin
      fail("an idle payload was known during traffic");
      $display("  %0d idle payload cycles with a known bit", idle_known);
    end

    // Counters
    for (t = 0; t < 4; t = t + 1) begin
      apb_read(AddrRetired + 12'h20 * t, read_data);
      if (read_data !== retired_count[t]) begin
        fail("RETIRED counter differs from the instructions retired");
        $display("  thread %0d read %0d, expected %0d", t, read_data, retired_count[t]);
      end
      apb_read(AddrCond + 12'h20 * t, read_data);
      total = read_data;
      apb_read(AddrMisp + 12'h20 * t, read_data);
      $display("thread %0d: COND %0d, MISP %0d", t, total, read_data);
      if (read_data !== cond_mispredicts[t]) begin
        fail("MISP counter differs from the conditional mispredicts retired");
        $display("  thread %0d read %0d, expected %0d", t, read_data, cond_mispredicts[t]);
      end
    end
    apb_read(AddrProtoErr, read_data);
    if (read_data !== 32'd0) fail("PROTO_ERR not zero");
    apb_read(AddrStatus, read_data);
    if (read_data !== 32'd0) fail("STATUS not zero after traffic");
    apb_read(AddrDropped, read_data);
    total = read_data;
    apb_read(AddrOverrides, read_data);
    $display("DROPPED %0d, OVERRIDES %0d", total, read_data);

    finished = 1'b1;
    if (errors == 0) begin
      $display("PASS gate-level test, %0d cycles", cycle);
    end else begin
      $display("FAIL gate-level test, %0d errors", errors);
    end
    $finish;
  end

endmodule
