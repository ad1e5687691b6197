// Gate-level reset test of the synthesized netlist, from unknown state
`timescale 1ns / 1ps

module tb_gates;

  localparam integer ResetCycles = 10;
  localparam integer ReadyBound = 16;
  localparam integer SweepBound = 8000;
  localparam integer FetchCycles = 200;
  localparam [11:0] AddrId = 12'h000;
  localparam [11:0] AddrStatus = 12'h00C;
  localparam [31:0] IdValue = 32'h48434250;
  localparam [47:0] StartPc = 48'h0000_0001_2340;
  localparam [1:0] FlushRestart = 2'd2;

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
  reg  [ 1:0] rs_tid = 2'd0;
  reg  [ 5:0] rs_handle = 6'd0;
  reg  [ 3:0] rs_offset = 4'd0;
  reg  [ 2:0] rs_type = 3'd0;
  reg         rs_rvc = 1'b0;
  reg         rs_taken = 1'b0;
  reg  [47:0] rs_target = 48'd0;
  reg         fl_valid = 1'b0;
  reg  [ 1:0] fl_tid = 2'd0;
  reg  [ 1:0] fl_kind = 2'd0;
  reg  [ 5:0] fl_handle = 6'd0;
  reg  [ 3:0] fl_offset = 4'd0;
  reg  [ 2:0] fl_type = 3'd0;
  reg         fl_rvc = 1'b0;
  reg         fl_taken = 1'b0;
  reg  [47:0] fl_pc = 48'd0;
  reg         rt_valid = 1'b0;
  reg  [ 1:0] rt_tid = 2'd0;
  reg  [ 5:0] rt_handle = 6'd0;
  reg  [ 4:0] rt_count = 5'd0;
  reg         apb_psel = 1'b0;
  reg         apb_penable = 1'b0;
  reg         apb_pwrite = 1'b0;
  reg  [11:0] apb_paddr = 12'd0;
  reg  [31:0] apb_pwdata = 32'd0;
  reg  [ 3:0] apb_pstrb = 4'd0;
  reg  [ 2:0] apb_pprot = 3'd0;
  wire [31:0] apb_prdata;
  wire        apb_pready;
  wire        apb_pslverr;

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
  // Payload ports are checked only while ft_valid or an APB access says
  // they carry something.
  wire    [3:0] control = {bpu_ready, ft_valid, apb_pready, apb_pslverr};

  integer       errors = 0;
  integer       cycle = 0;
  reg           out_of_reset = 1'b0;

  // Only the first failures are printed, the rest are counted
  task fail;
    input [8*64-1:0] message;
    begin
      if (errors < 10) $display("FAIL cycle %0d: %0s", cycle, message);
      errors = errors + 1;
    end
  endtask

  // Every cycle after reset, shortly before the next edge
  always @(posedge clk) begin
    cycle <= cycle + 1;
    #4;
    if (out_of_reset && (^control === 1'bx)) begin
      fail("control output unknown");
      if (errors <= 10) begin
        $display("  bpu_ready %b ft_valid %b apb_pready %b apb_pslverr %b", bpu_ready, ft_valid,
                 apb_pready, apb_pslverr);
      end
    end
  end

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
    end
  endtask

  reg [31:0] read_data;
  integer waited;
  integer blocks;
  reg [47:0] expected_pc;

  initial begin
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

    // Restart thread 0 and take its first blocks
    @(posedge clk);
    #1;
    fl_valid = 1'b1;
    fl_tid = 2'd0;
    fl_kind = FlushRestart;
    fl_pc = StartPc;
    ft_ready = 1'b1;
    @(posedge clk);
    #1;
    fl_valid = 1'b0;
    fl_kind = 2'd0;
    fl_pc = 48'd0;

    blocks = 0;
    expected_pc = StartPc;
    repeat (FetchCycles) begin
      @(posedge clk);
      #4;
      if (ft_valid === 1'b1) begin
        if (^{ft_tid, ft_handle, ft_start_pc, ft_end_offset, ft_taken, ft_next_pc,
              ft_slot_valid} === 1'bx) begin
          fail("fetch-target payload unknown");
        end
        if (blocks == 0 && (ft_tid !== 2'd0 || ft_start_pc !== expected_pc)) begin
          fail("first block is not the restart PC of thread 0");
          $display("  tid %0d start %h", ft_tid, ft_start_pc);
        end
        blocks = blocks + 1;
      end
    end
    if (blocks == 0) fail("no fetch-target block after the restart");
    $display("restart: %0d fetch-target blocks, %0d errors in all", blocks, errors);

    if (errors == 0) begin
      $display("PASS gate-level reset, %0d cycles", cycle);
    end else begin
      $display("FAIL gate-level reset, %0d errors", errors);
    end
    $finish;
  end

endmodule
