// Shadow of FTQ ownership, program order and handle liveness, built from the ports
module hc_chk_ftq_shadow (
    input logic clk,
    input logic rst_n,
    input logic port_enable,

    input logic       alloc_valid,
    input logic [1:0] alloc_tid,
    input logic [5:0] alloc_handle,

    input logic       ft_valid,
    input logic       ft_ready,
    input logic [1:0] ft_tid,
    input logic [5:0] ft_handle,

    input logic       rs_valid,
    input logic [1:0] rs_tid,
    input logic [5:0] rs_handle,
    input logic       fl_valid,
    input logic [1:0] fl_tid,
    input logic [1:0] fl_kind,
    input logic [5:0] fl_handle,
    input logic       rt_valid,
    input logic [1:0] rt_tid,
    input logic [5:0] rt_handle,

    // entry state at the start of the cycle
    output logic [63:0]      busy,
    output logic [63:0][1:0] owner,
    output logic [63:0]      fetched,
    output logic [63:0]      discarded,
    output logic [63:0][7:0] position,
    output logic [ 3:0][7:0] head_position,
    output logic [ 3:0]      next_fetch_valid,
    output logic [ 3:0][5:0] next_fetch_handle,
    output logic             lowest_free_valid,
    output logic [ 5:0]      lowest_free,

    // port transactions of the previous cycle, processed now
    output logic        proc_flush,
    output logic [ 1:0] proc_flush_tid,
    output logic        proc_flush_ok,
    output logic        proc_retire_ok,
    output logic [ 1:0] proc_retire_tid,
    output logic [ 5:0] proc_retire_handle,
    output logic [63:0] discard_now,
    output logic        expect_err_handle,
    output logic        expect_err_order,
    output logic [ 1:0] expect_err_count
);

  // Each checker reads only a few of the shared parameters
  /* verilator lint_off UNUSEDPARAM */
  `include "hc_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Port transactions of the last cycle
  logic       rs_q;
  logic [1:0] rs_tid_q;
  logic [5:0] rs_handle_q;
  logic       fl_q;
  logic [1:0] fl_tid_q;
  logic [1:0] fl_kind_q;
  logic [5:0] fl_handle_q;
  logic       rt_q;
  logic [1:0] rt_tid_q;
  logic [5:0] rt_handle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_q <= 1'b0;
      fl_q <= 1'b0;
      rt_q <= 1'b0;
      rs_tid_q <= '0;
      rs_handle_q <= '0;
      fl_tid_q <= '0;
      fl_kind_q <= '0;
      fl_handle_q <= '0;
      rt_tid_q <= '0;
      rt_handle_q <= '0;
    end else begin
      rs_q <= port_enable && rs_valid;
      fl_q <= port_enable && fl_valid;
      rt_q <= port_enable && rt_valid;
      rs_tid_q <= rs_tid;
      rs_handle_q <= rs_handle;
      fl_tid_q <= fl_tid;
      fl_kind_q <= fl_kind;
      fl_handle_q <= fl_handle;
      rt_tid_q <= rt_tid;
      rt_handle_q <= rt_handle;
    end
  end

  // Per-thread rings of handles in allocation order
  logic [5:0] ring[4][64];
  logic [3:0][7:0] tail_position;
  logic [3:0][7:0] fetch_position;

  function automatic logic live(input logic [1:0] tid, input logic [5:0] handle);
    return busy[handle] && owner[handle] == tid && fetched[handle];
  endfunction

  always_comb begin
    for (int t = 0; t < 4; t++) begin
      next_fetch_valid[t]  = fetch_position[t] != tail_position[t];
      next_fetch_handle[t] = ring[t][fetch_position[t][5:0]];
    end

    lowest_free_valid = 1'b0;
    lowest_free = '0;
    for (int e = 63; e >= 0; e--) begin
      if (!busy[e]) begin
        lowest_free_valid = 1'b1;
        lowest_free = 6'(e);
      end
    end
  end

  // Resolve, flush and retire processing
  logic       rs_error;
  logic       fl_error;
  logic       rt_live;
  logic       rt_error_handle;
  logic       rt_error_order;
  logic [7:0] fl_depth;

  always_comb begin
    rs_error = rs_q && !live(rs_tid_q, rs_handle_q);

    proc_flush = fl_q;
    proc_flush_tid = fl_tid_q;
    fl_error = fl_q && fl_kind_q != HC_FLUSH_RESTART && !live(fl_tid_q, fl_handle_q);
    proc_flush_ok = fl_q && !fl_error;

    fl_depth = position[fl_handle_q] - head_position[fl_tid_q];
    for (int e = 0; e < 64; e++) begin
      discard_now[e] = proc_flush_ok && busy[e] && owner[e] == fl_tid_q &&
          (fl_kind_q == HC_FLUSH_RESTART ||
           8'(position[e] - head_position[fl_tid_q]) > fl_depth);
    end

    // A retire sees the same cycle's flush first
    rt_live = live(rt_tid_q, rt_handle_q) && !discard_now[rt_handle_q];
    rt_error_handle = rt_q && !rt_live;
    rt_error_order = rt_q && rt_live && position[rt_handle_q] != head_position[rt_tid_q];
    proc_retire_ok = rt_q && rt_live && !rt_error_order;
    proc_retire_tid = rt_tid_q;
    proc_retire_handle = rt_handle_q;

    expect_err_handle = rs_error || fl_error || rt_error_handle;
    expect_err_order = rt_error_order;
    expect_err_count = 2'(rs_error) + 2'(fl_error) + 2'(rt_error_handle || rt_error_order);
  end

  // Entry and ring update
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= '0;
      owner <= '0;
      fetched <= '0;
      discarded <= '0;
      position <= '0;
      head_position <= '0;
      tail_position <= '0;
      fetch_position <= '0;
    end else begin
      logic [3:0][7:0] tail_next;
      logic [3:0][7:0] fetch_next;
      logic [3:0][7:0] head_next;
      tail_next  = tail_position;
      fetch_next = fetch_position;
      head_next  = head_position;

      // transfer
      if (ft_valid && ft_ready) begin
        fetched[ft_handle] <= 1'b1;
        if (busy[ft_handle] && owner[ft_handle] == ft_tid) begin
          fetch_next[ft_tid] = position[ft_handle] + 8'd1;
        end
      end

      // flush
      for (int e = 0; e < 64; e++) begin
        if (discard_now[e]) begin
          busy[e] <= 1'b0;
          discarded[e] <= 1'b1;
        end
      end
      if (proc_flush_ok) begin
        if (fl_kind_q == HC_FLUSH_RESTART) begin
          head_next[fl_tid_q]  = tail_position[fl_tid_q];
          fetch_next[fl_tid_q] = tail_position[fl_tid_q];
        end else begin
          tail_next[fl_tid_q]  = position[fl_handle_q] + 8'd1;
          fetch_next[fl_tid_q] = position[fl_handle_q] + 8'd1;
        end
      end

      // retire
      if (proc_retire_ok) begin
        busy[rt_handle_q] <= 1'b0;
        head_next[rt_tid_q] = position[rt_handle_q] + 8'd1;
      end

      // allocation, behind a flush of its own thread if both happen
      if (alloc_valid) begin
        busy[alloc_handle] <= 1'b1;
        owner[alloc_handle] <= alloc_tid;
        fetched[alloc_handle] <= 1'b0;
        discarded[alloc_handle] <= 1'b0;
        position[alloc_handle] <= tail_next[alloc_tid];
        ring[alloc_tid][tail_next[alloc_tid][5:0]] <= alloc_handle;
        tail_next[alloc_tid] = tail_next[alloc_tid] + 8'd1;
      end

      tail_position  <= tail_next;
      fetch_position <= fetch_next;
      head_position  <= head_next;
    end
  end

endmodule
