// Gate-level test of the synthesized indirect-target predictor, from unknown state
`timescale 1ns / 1ps

module tb_gates_itp;

  localparam integer ResetCycles = 10;
  localparam integer ReadyBound = 16;
  localparam integer SweepBound = 1200;
  localparam integer IdleCycles = 64;
  localparam integer TrainWait = 8;
  localparam integer Burst = 32;
  localparam integer BurstHandle = 32;
  localparam integer WatchdogCycles = 4000;
  localparam integer MaxPrinted = 10;
  localparam integer FoldWidth = 238;
  localparam [11:0] AddrId = 12'h000;
  localparam [11:0] AddrCtrl = 12'h004;
  localparam [11:0] AddrAgePeriod = 12'h008;
  localparam [11:0] AddrStatus = 12'h00C;
  localparam [11:0] AddrInd = 12'h100;
  localparam [11:0] AddrMisp = 12'h108;
  localparam [11:0] AddrUsed = 12'h110;
  localparam [11:0] AddrOverrides = 12'h180;
  localparam [11:0] AddrAllocs = 12'h188;
  localparam [11:0] AddrAllocFail = 12'h190;
  localparam [11:0] AddrDropped = 12'h198;
  localparam [11:0] AddrNoRecord = 12'h1A0;
  localparam [11:0] AddrUndefined = 12'h040;
  localparam [31:0] IdValue = 32'h48434954;

  reg                  clk = 1'b0;
  reg                  rst_n = 1'bx;
  wire                 itp_ready;
  reg                  itp_lk_valid = 1'b0;
  reg  [          1:0] itp_lk_tid;
  reg  [         47:1] itp_lk_pc;
  reg  [FoldWidth-1:0] itp_lk_fold;
  reg  [         15:0] itp_lk_path;
  wire                 itp_hit;
  wire [         47:1] itp_target;
  reg                  itp_al_valid = 1'b0;
  reg  [          1:0] itp_al_tid;
  reg  [          5:0] itp_al_handle;
  reg                  itp_al_ind;
  reg                  itp_al_ovr;
  reg  [         47:1] itp_al_target;
  reg                  itp_rt_valid = 1'b0;
  reg  [          1:0] itp_rt_tid;
  reg  [          5:0] itp_rt_handle;
  reg                  itp_oc_valid = 1'b0;
  reg                  itp_oc_ind;
  reg                  itp_oc_misp;
  reg  [         47:1] itp_oc_target;
  reg                  apb_psel = 1'b0;
  reg                  apb_penable = 1'b0;
  reg                  apb_pwrite;
  reg  [         11:0] apb_paddr;
  reg  [         31:0] apb_pwdata;
  reg  [          3:0] apb_pstrb;
  reg  [          2:0] apb_pprot;
  wire [         31:0] apb_prdata;
  wire                 apb_pready;
  wire                 apb_pslverr;

  hc_itp_top u_itp (
      .clk          (clk),
      .rst_n        (rst_n),
      .itp_ready    (itp_ready),
      .itp_lk_valid (itp_lk_valid),
      .itp_lk_tid   (itp_lk_tid),
      .itp_lk_pc    (itp_lk_pc),
      .itp_lk_fold  (itp_lk_fold),
      .itp_lk_path  (itp_lk_path),
      .itp_hit      (itp_hit),
      .itp_target   (itp_target),
      .itp_al_valid (itp_al_valid),
      .itp_al_tid   (itp_al_tid),
      .itp_al_handle(itp_al_handle),
      .itp_al_ind   (itp_al_ind),
      .itp_al_ovr   (itp_al_ovr),
      .itp_al_target(itp_al_target),
      .itp_rt_valid (itp_rt_valid),
      .itp_rt_tid   (itp_rt_tid),
      .itp_rt_handle(itp_rt_handle),
      .itp_oc_valid (itp_oc_valid),
      .itp_oc_ind   (itp_oc_ind),
      .itp_oc_misp  (itp_oc_misp),
      .itp_oc_target(itp_oc_target),
      .apb_psel     (apb_psel),
      .apb_penable  (apb_penable),
      .apb_pwrite   (apb_pwrite),
      .apb_paddr    (apb_paddr),
      .apb_pwdata   (apb_pwdata),
      .apb_pstrb    (apb_pstrb),
      .apb_pprot    (apb_pprot),
      .apb_prdata   (apb_prdata),
      .apb_pready   (apb_pready),
      .apb_pslverr  (apb_pslverr)
  );

  always #5 clk = ~clk;

  integer errors = 0;
  integer cycle = 0;
  reg     checking = 1'b0;
  reg     in_reset = 1'b1;
  reg     finished = 1'b0;

  task fail;
    input [8*64-1:0] message;
    begin
      if (errors < MaxPrinted) $display("FAIL cycle %0d: %0s", cycle, message);
      errors = errors + 1;
    end
  endtask

  // Control outputs, shortly before every edge
  // The checks start after the first edge under reset, which is where the
  // reset flops of the cell models first take their value. itp_target is a
  // reset flop that the interface defines as zero without a hit, so it is
  // checked with the control outputs.
  wire [3:0] control = {itp_ready, itp_hit, apb_pready, apb_pslverr};

  always @(posedge clk) begin
    cycle <= cycle + 1;
    #4;
    if (checking) begin
      if (^{control, itp_target} === 1'bx) begin
        fail("control output or itp_target unknown");
        if (errors <= MaxPrinted) begin
          $display("  itp_ready %b itp_hit %b apb_pready %b apb_pslverr %b itp_target %h",
                   itp_ready, itp_hit, apb_pready, apb_pslverr, itp_target);
        end
      end else if (!itp_hit && itp_target !== 47'd0) begin
        fail("itp_target not zero without a hit");
      end
      if (!itp_ready && (itp_hit || apb_pready))
        fail("itp_hit or apb_pready high before itp_ready");
      if (in_reset && itp_ready) fail("itp_ready high in reset");
    end
  end

  // Unknown idle payloads seen at the edge
  // Counted from the end of reset. A known bit in an idle payload means the
  // stimulus stopped driving it unknown.
  integer idle_lookups = 0;
  integer idle_allocs = 0;
  integer idle_retires = 0;
  integer idle_outcomes = 0;
  integer idle_apb = 0;
  integer idle_known = 0;

  always @(posedge clk) begin
    if (checking && !in_reset) begin
      if (itp_lk_valid === 1'b0) begin
        if ({itp_lk_tid, itp_lk_pc, itp_lk_fold, itp_lk_path} === {(FoldWidth + 65) {1'bx}})
          idle_lookups = idle_lookups + 1;
        else idle_known = idle_known + 1;
      end
      if (itp_al_valid === 1'b0) begin
        if ({itp_al_tid, itp_al_handle, itp_al_ind, itp_al_ovr, itp_al_target} === {57{1'bx}})
          idle_allocs = idle_allocs + 1;
        else idle_known = idle_known + 1;
      end
      if (itp_rt_valid === 1'b0) begin
        if ({itp_rt_tid, itp_rt_handle} === {8{1'bx}}) idle_retires = idle_retires + 1;
        else idle_known = idle_known + 1;
      end
      if (itp_oc_valid === 1'b0) begin
        if ({itp_oc_ind, itp_oc_misp, itp_oc_target} === {49{1'bx}})
          idle_outcomes = idle_outcomes + 1;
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

  // Next cycle, every port idle
  // Every payload is unknown while its valid or select is low, which the
  // interface lets the block ignore, and apb_pprot always.
  task next_cycle;
    begin
      @(posedge clk);
      #1;
      itp_lk_valid = 1'b0;
      {itp_lk_tid, itp_lk_pc, itp_lk_fold, itp_lk_path} = {(FoldWidth + 65) {1'bx}};
      itp_al_valid = 1'b0;
      {itp_al_tid, itp_al_handle, itp_al_ind, itp_al_ovr, itp_al_target} = {57{1'bx}};
      itp_rt_valid = 1'b0;
      {itp_rt_tid, itp_rt_handle} = {8{1'bx}};
      itp_oc_valid = 1'b0;
      {itp_oc_ind, itp_oc_misp, itp_oc_target} = {49{1'bx}};
      apb_psel = 1'b0;
      apb_penable = 1'b0;
      {apb_pwrite, apb_paddr, apb_pwdata, apb_pstrb, apb_pprot} = {52{1'bx}};
    end
  endtask

  task idle;
    input integer cycles;
    integer count;
    begin
      for (count = 0; count < cycles; count = count + 1) next_cycle;
    end
  endtask

  // APB, zero wait states expected
  task apb_access;
    input write;
    input [11:0] address;
    input [31:0] write_data;
    input expect_error;
    output [31:0] read_data;
    begin
      next_cycle;
      apb_psel   = 1'b1;
      apb_pwrite = write;
      apb_paddr  = address;
      apb_pwdata = write ? write_data : 32'd0;
      apb_pstrb  = write ? 4'hF : 4'h0;
      next_cycle;
      apb_psel = 1'b1;
      apb_penable = 1'b1;
      apb_pwrite = write;
      apb_paddr = address;
      apb_pwdata = write ? write_data : 32'd0;
      apb_pstrb = write ? 4'hF : 4'h0;
      #3;
      if (apb_pready !== 1'b1) fail("APB access not completed");
      if (apb_pslverr !== expect_error) begin
        fail("APB error response not as expected");
        $display("  address %h write %b pslverr %b", address, write, apb_pslverr);
      end
      if (!write && ^apb_prdata === 1'bx) fail("APB read data unknown");
      read_data = apb_prdata;
    end
  endtask

  reg [31:0] read_data;

  task apb_write;
    input [11:0] address;
    input [31:0] data;
    begin
      apb_access(1'b1, address, data, 1'b0, read_data);
    end
  endtask

  task expect_register;
    input [11:0] address;
    input [31:0] expected;
    input [8*16-1:0] name;
    begin
      apb_access(1'b0, address, 32'd0, 1'b0, read_data);
      if (read_data !== expected) begin
        fail("register read differs");
        $display("  %0s at %h read %h, expected %h", name, address, read_data, expected);
      end
    end
  endtask

  // Block contexts
  reg     [          1:0] context_tid     [0:Burst];
  reg     [         47:1] context_pc      [0:Burst];
  reg     [FoldWidth-1:0] context_fold    [0:Burst];
  reg     [         15:0] context_path    [0:Burst];
  reg     [         47:1] context_target  [0:Burst];
  integer                 random_seed = 7;

  function [31:0] random_word;
    input integer unused;
    begin
      random_word = $random(random_seed);
    end
  endfunction

  task make_context;
    input integer index;
    input [1:0] tid;
    integer word;
    begin
      context_tid[index] = tid;
      context_pc[index]  = {random_word(0), random_word(0)};
      for (word = 0; word < FoldWidth; word = word + 32) begin
        context_fold[index] = {context_fold[index], random_word(0)};
      end
      context_path[index]   = random_word(0);
      context_target[index] = {random_word(0), random_word(0)} | 47'd1;
    end
  endtask

  // Lookup in i1, then the i3 prediction and, when asked, the allocation
  // export of the same block. The BPU lookup export is the thread's s1 block.
  reg        last_hit;
  reg [47:1] last_target;

  task lookup;
    input integer index;
    input [1:0] tid;
    input allocate;
    input [5:0] handle;
    input ind;
    input ovr;
    input [47:1] final_target;
    begin
      next_cycle;
      itp_lk_valid = 1'b1;
      itp_lk_tid = tid;
      itp_lk_pc = context_pc[index];
      itp_lk_fold = context_fold[index];
      itp_lk_path = context_path[index];
      next_cycle;
      next_cycle;
      if (allocate) begin
        itp_al_valid = 1'b1;
        itp_al_tid = tid;
        itp_al_handle = handle;
        itp_al_ind = ind;
        itp_al_ovr = ovr;
        itp_al_target = final_target;
      end
      #3;
      last_hit = itp_hit;
      last_target = itp_target;
    end
  endtask

  task expect_prediction;
    input hit;
    input [47:1] target;
    input [8*40-1:0] what;
    begin
      if (last_hit !== hit || (hit && last_target !== target)) begin
        fail(what);
        $display("  hit %b target %h, expected hit %b target %h", last_hit, last_target, hit,
                 target);
      end
    end
  endtask

  // Retire export in t1 and its outcome two cycles later
  task train;
    input [1:0] tid;
    input [5:0] handle;
    input ind;
    input misp;
    input [47:1] target;
    begin
      next_cycle;
      itp_rt_valid = 1'b1;
      itp_rt_tid = tid;
      itp_rt_handle = handle;
      next_cycle;
      next_cycle;
      itp_oc_valid = 1'b1;
      itp_oc_ind = ind;
      itp_oc_misp = misp;
      itp_oc_target = misp ? target : 47'bx;
    end
  endtask

  // Counter expectations, counted from the stimulus
  integer expected_ind           [0:3];
  integer expected_misp          [0:3];
  integer expected_used          [0:3];
  integer expected_overrides = 0;
  integer expected_allocs = 0;
  integer expected_no_record = 0;

  task expect_counters;
    input integer alloc_attempts;
    integer t;
    integer allocs;
    begin
      for (t = 0; t < 4; t = t + 1) begin
        expect_register(AddrInd + 12'h20 * t, expected_ind[t], "IND");
        expect_register(AddrMisp + 12'h20 * t, expected_misp[t], "MISP");
        expect_register(AddrUsed + 12'h20 * t, expected_used[t], "USED");
      end
      expect_register(AddrOverrides, expected_overrides, "OVERRIDES");
      expect_register(AddrNoRecord, expected_no_record, "NO_RECORD");
      expect_register(AddrDropped, 32'd0, "DROPPED");
      apb_access(1'b0, AddrAllocs, 32'd0, 1'b0, read_data);
      allocs = read_data;
      apb_access(1'b0, AddrAllocFail, 32'd0, 1'b0, read_data);
      $display("ALLOCS %0d, ALLOC_FAIL %0d", allocs, read_data);
      if (alloc_attempts < 0) begin
        if (allocs !== expected_allocs || read_data !== 32'd0) fail("ALLOCS or ALLOC_FAIL");
      end else if (allocs + read_data !== alloc_attempts) begin
        fail("ALLOCS and ALLOC_FAIL do not add up to the attempts");
      end
    end
  endtask

  integer waited;
  integer index;
  integer t;
  integer burst_hits;
  integer burst_attempts;

  initial begin
    for (t = 0; t < 4; t = t + 1) begin
      expected_ind[t]  = 0;
      expected_misp[t] = 0;
      expected_used[t] = 0;
    end
    for (index = 0; index <= Burst; index = index + 1) make_context(index, index % 4);
    {itp_lk_tid, itp_lk_pc, itp_lk_fold, itp_lk_path} = {(FoldWidth + 65) {1'bx}};
    {itp_al_tid, itp_al_handle, itp_al_ind, itp_al_ovr, itp_al_target} = {57{1'bx}};
    {itp_rt_tid, itp_rt_handle} = {8{1'bx}};
    {itp_oc_ind, itp_oc_misp, itp_oc_target} = {49{1'bx}};
    {apb_pwrite, apb_paddr, apb_pwdata, apb_pstrb, apb_pprot} = {52{1'bx}};

    // Reset from unknown state
    // rst_n starts unknown, so that its fall is an event for every reset flop
    #1;
    rst_n = 1'b0;
    @(posedge clk);
    checking = 1'b1;
    idle(ResetCycles - 1);
    rst_n = 1'b1;
    in_reset = 1'b0;
    waited = 0;
    while (itp_ready !== 1'b1 && waited < ReadyBound) begin
      next_cycle;
      waited = waited + 1;
    end
    if (itp_ready !== 1'b1) fail("itp_ready did not rise");
    $display("itp_ready after %0d cycles", waited);

    // Initialization sweep
    // A lookup in the sweep is invalid and never hits, and the record that
    // its allocation writes is invalid, so its training counts NO_RECORD.
    expect_register(AddrId, IdValue, "ID");
    expect_register(AddrStatus, 32'd1, "STATUS");
    expect_register(AddrCtrl, 32'd3, "CTRL");
    expect_register(AddrAgePeriod, 32'd10, "AGE_PERIOD");
    lookup(0, 2'd1, 1'b1, 6'd9, 1'b1, 1'b0, context_target[1]);
    expect_prediction(1'b0, 47'd0, "lookup in the sweep predicted");
    train(2'd1, 6'd9, 1'b1, 1'b1, context_target[0]);
    expected_ind[1] = expected_ind[1] + 1;
    expected_misp[1] = expected_misp[1] + 1;
    expected_no_record = expected_no_record + 1;
    waited = 0;
    read_data = 32'd1;
    while (read_data[0] !== 1'b0 && waited < SweepBound) begin
      apb_access(1'b0, AddrStatus, 32'd0, 1'b0, read_data);
      waited = waited + 2;
    end
    if (read_data !== 32'd0) fail("initialization sweep did not end");
    $display("sweep done by cycle %0d", cycle);
    idle(IdleCycles);

    // A retire of a handle never allocated since reset reads unwritten
    // record RAM behind an invalid record bit
    train(2'd0, 6'd20, 1'b1, 1'b1, context_target[2]);
    expected_ind[0] = expected_ind[0] + 1;
    expected_misp[0] = expected_misp[0] + 1;
    expected_no_record = expected_no_record + 1;
    idle(TrainWait);

    // Miss, then a mispredict that allocates, then a hit
    lookup(0, 2'd1, 1'b1, 6'd5, 1'b1, 1'b0, context_target[1]);
    expect_prediction(1'b0, 47'd0, "first lookup hit in empty tables");
    idle(2);
    train(2'd1, 6'd5, 1'b1, 1'b1, context_target[0]);
    expected_ind[1]  = expected_ind[1] + 1;
    expected_misp[1] = expected_misp[1] + 1;
    expected_allocs  = expected_allocs + 1;
    idle(TrainWait);
    lookup(0, 2'd1, 1'b1, 6'd6, 1'b1, 1'b1, context_target[0]);
    expect_prediction(1'b1, context_target[0], "no hit on the allocated entry");
    expected_used[1]   = expected_used[1] + 1;
    expected_overrides = expected_overrides + 1;

    // Another thread never hits the entry
    lookup(0, 2'd2, 1'b0, 6'd0, 1'b0, 1'b0, 47'd0);
    expect_prediction(1'b0, 47'd0, "hit for another thread");

    // A correct prediction trains the provider
    idle(2);
    train(2'd1, 6'd6, 1'b1, 1'b0, 47'd0);
    expected_ind[1] = expected_ind[1] + 1;
    idle(TrainWait);

    // With CTRL.EN clear no hit, and the record trains nothing
    apb_write(AddrCtrl, 32'd2);
    idle(1);
    lookup(0, 2'd1, 1'b1, 6'd7, 1'b1, 1'b0, context_target[2]);
    expect_prediction(1'b0, 47'd0, "hit with CTRL.EN clear");
    idle(2);
    train(2'd1, 6'd7, 1'b1, 1'b1, context_target[2]);
    expected_ind[1]  = expected_ind[1] + 1;
    expected_misp[1] = expected_misp[1] + 1;
    idle(TrainWait);
    apb_write(AddrCtrl, 32'd3);
    idle(1);
    lookup(0, 2'd1, 1'b0, 6'd0, 1'b0, 1'b0, 47'd0);
    expect_prediction(1'b1, context_target[0], "entry lost or changed");

    // Error responses
    apb_access(1'b0, AddrUndefined, 32'd0, 1'b1, read_data);
    if (read_data !== 32'd0) fail("undefined address read not zero");
    apb_access(1'b1, AddrId, 32'h1234_5678, 1'b1, read_data);
    apb_access(1'b1, AddrStatus, 32'hFFFF_FFFF, 1'b1, read_data);
    expect_register(AddrId, IdValue, "ID");
    expect_counters(-1);
    $display("directed requests: %0d errors", errors);

    // Burst
    // One lookup per cycle, each allocated in its i3, then one retire per
    // cycle with a mispredicted outcome. Every training attempts an
    // allocation. A later lookup of the same block may miss where another
    // block took its row, but any hit must give its own target.
    for (index = 1; index <= Burst + 2; index = index + 1) begin
      next_cycle;
      if (index <= Burst) begin
        itp_lk_valid = 1'b1;
        itp_lk_tid = context_tid[index];
        itp_lk_pc = context_pc[index];
        itp_lk_fold = context_fold[index];
        itp_lk_path = context_path[index];
      end
      if (index > 2) begin
        itp_al_valid = 1'b1;
        itp_al_tid = context_tid[index-2];
        itp_al_handle = BurstHandle + index - 3;
        itp_al_ind = 1'b1;
        itp_al_ovr = 1'b0;
        itp_al_target = context_target[0];
        #3;
        if (itp_hit !== 1'b0) fail("burst block hit before training");
      end
    end
    burst_attempts = 0;
    for (index = 1; index <= Burst + 2; index = index + 1) begin
      next_cycle;
      if (index <= Burst) begin
        itp_rt_valid = 1'b1;
        itp_rt_tid = context_tid[index];
        itp_rt_handle = BurstHandle + index - 1;
      end
      if (index > 2) begin
        itp_oc_valid = 1'b1;
        itp_oc_ind = 1'b1;
        itp_oc_misp = 1'b1;
        itp_oc_target = context_target[index-2];
        expected_ind[context_tid[index-2]] = expected_ind[context_tid[index-2]] + 1;
        expected_misp[context_tid[index-2]] = expected_misp[context_tid[index-2]] + 1;
        burst_attempts = burst_attempts + 1;
      end
    end
    idle(TrainWait);
    burst_hits = 0;
    for (index = 1; index <= Burst; index = index + 1) begin
      lookup(index, context_tid[index], 1'b0, 6'd0, 1'b0, 1'b0, 47'd0);
      if (last_hit === 1'b1) begin
        burst_hits = burst_hits + 1;
        expect_prediction(1'b1, context_target[index], "burst block hit with another target");
      end
    end
    $display("burst: %0d of %0d blocks hit after training", burst_hits, Burst);
    if (burst_hits < Burst / 2) fail("fewer than half of the burst blocks hit");
    expect_counters(expected_allocs + burst_attempts);
    expect_register(AddrStatus, 32'd0, "STATUS");
    idle(IdleCycles);

    $display(
        "unknown idle payloads: %0d lookup, %0d allocation, %0d retire, %0d outcome, %0d APB cycles",
        idle_lookups, idle_allocs, idle_retires, idle_outcomes, idle_apb);
    if (idle_lookups == 0 || idle_allocs == 0 || idle_retires == 0 || idle_outcomes == 0 || idle_apb == 0) begin
      fail("an idle payload was never driven unknown");
    end
    if (idle_known != 0) begin
      fail("an idle payload was known");
      $display("  %0d idle payload cycles with a known bit", idle_known);
    end

    finished = 1'b1;
    if (errors == 0) begin
      $display("PASS gate-level test of hc_itp_top, %0d cycles", cycle);
    end else begin
      $display("FAIL gate-level test of hc_itp_top, %0d errors", errors);
    end
    $finish;
  end

endmodule
