// Arbiter grants against the eligibility, credit and stall rules, the next-PC
// priority and the round-robin bound

`include "hc_widths.vh"

module fv_arb (
    input logic clk,

    input logic                            sweep_busy,
    input logic [`HC_THREAD_ENTRIES_W-1:0] thread_entries,
    input logic                            valid_s1,
    input logic [                     1:0] tid_s1,
    input logic [                    47:1] next_pc_s1,
    input logic                            valid_s2,
    input logic [                     1:0] tid_s2,
    input logic                            valid_s3,
    input logic [                     1:0] tid_s3,
    input logic                            repair_valid,
    input logic [                     1:0] repair_tid,
    input logic [                     1:0] repair_kind,
    input logic [                    47:1] repair_pc,
    input logic                            ovr_valid_s3,
    input logic [                     1:0] ovr_tid_s3,
    input logic [                    47:1] ovr_next_pc_s3,
    input logic                            grant_stall
);

  `include "hc_params.vh"

  logic rst_n = 1'b0;
  always_ff @(posedge clk) rst_n <= 1'b1;

  // The FTQ never holds more than 32 entries of one thread.
  always_comb begin
    for (int t = 0; t < 4; t++) assume (thread_entries[HC_FTQ_CNT_W*t+:HC_FTQ_CNT_W] <= 32);
  end

  logic        grant_valid_s0;
  logic [ 1:0] grant_tid_s0;
  logic [47:1] grant_pc_s0;

  hc_arb u_arb (
      .clk           (clk),
      .rst_n         (rst_n),
      .sweep_busy    (sweep_busy),
      .thread_entries(thread_entries),
      .valid_s1      (valid_s1),
      .tid_s1        (tid_s1),
      .next_pc_s1    (next_pc_s1),
      .valid_s2      (valid_s2),
      .tid_s2        (tid_s2),
      .valid_s3      (valid_s3),
      .tid_s3        (tid_s3),
      .repair_valid  (repair_valid),
      .repair_tid    (repair_tid),
      .repair_kind   (repair_kind),
      .repair_pc     (repair_pc),
      .ovr_valid_s3  (ovr_valid_s3),
      .ovr_tid_s3    (ovr_tid_s3),
      .ovr_next_pc_s3(ovr_next_pc_s3),
      .grant_stall   (grant_stall),
      .grant_valid_s0(grant_valid_s0),
      .grant_tid_s0  (grant_tid_s0),
      .grant_pc_s0   (grant_pc_s0)
  );

  // Active threads, from restarts
  logic [3:0] active;

  always_ff @(posedge clk) begin
    if (!rst_n) active <= '0;
    else if (repair_valid && repair_kind == HC_FLUSH_RESTART) active[repair_tid] <= 1'b1;
  end

  // Usage and the credit rule
  logic [7:0] usage     [4];
  logic [7:0] reserved  [4];
  logic [3:0] credit_ok;
  logic [3:0] eligible;

  always_comb begin
    for (int t = 0; t < 4; t++) begin
      usage[t] = 8'(thread_entries[HC_FTQ_CNT_W*t+:HC_FTQ_CNT_W]) + 8'(valid_s1 && tid_s1 == t) +
                 8'(valid_s2 && tid_s2 == t) + 8'(valid_s3 && tid_s3 == t);
      reserved[t] = usage[t] < 8'd8 ? 8'd8 : usage[t];
    end
    for (int t = 0; t < 4; t++) begin
      logic [9:0] total;
      total = 10'(usage[t] + 8'd1 < 8'd8 ? 8'd8 : usage[t] + 8'd1);
      for (int u = 0; u < 4; u++) begin
        if (u != t) total = total + 10'(reserved[u]);
      end
      credit_ok[t] = usage[t] < 8'd32 && total <= 10'd64;
      eligible[t]  = active[t] && !sweep_busy && !(repair_valid && repair_tid == t) && credit_ok[t];
    end
  end

  // Grants
  always_comb begin
    if (rst_n) begin
      assert (active == u_arb.active);
      assert (grant_valid_s0 == (|eligible && !grant_stall));
      if (grant_valid_s0) assert (eligible[grant_tid_s0]);
    end
  end

  // Round robin holds through a stall
  logic       stalled_q;
  logic [1:0] last_tid_q;

  always_ff @(posedge clk) begin
    stalled_q  <= rst_n && grant_stall;
    last_tid_q <= u_arb.last_tid;
  end

  always_comb begin
    if (rst_n && stalled_q) assert (u_arb.last_tid == last_tid_q);
  end

  // Next PC
  // Repair, then override, then the s1 prediction, then the held value. The
  // s1 prediction of an overridden thread is dropped.
  logic [47:1] held[4];
  logic [47:1] pc_expected;

  always_ff @(posedge clk) begin
    for (int t = 0; t < 4; t++) begin
      if (!rst_n) held[t] <= '0;
      else if (repair_valid && repair_tid == t) held[t] <= repair_pc;
      else if (ovr_valid_s3 && ovr_tid_s3 == t) held[t] <= ovr_next_pc_s3;
      else if (valid_s1 && tid_s1 == t) held[t] <= next_pc_s1;
    end
  end

  always_comb begin
    if (ovr_valid_s3 && ovr_tid_s3 == grant_tid_s0) pc_expected = ovr_next_pc_s3;
    else if (valid_s1 && tid_s1 == grant_tid_s0) pc_expected = next_pc_s1;
    else pc_expected = held[grant_tid_s0];
  end

  always_comb begin
    if (rst_n) begin
      for (int t = 0; t < 4; t++) assert (u_arb.held_pc[t] == held[t]);
      if (grant_valid_s0) assert (grant_pc_s0 == pc_expected);
      cover (grant_valid_s0 && ovr_valid_s3 && ovr_tid_s3 == grant_tid_s0 && valid_s1 &&
             tid_s1 == grant_tid_s0);
      cover (grant_stall && |eligible);
    end
  end

  // Starvation bound
  // A thread waits while it is eligible and another one is granted. Round
  // robin brings the grant at least one thread closer each time, so the wait
  // plus the distance from the last grant never exceeds four. Stall cycles
  // grant nothing and leave the wait as it was.
  logic [2:0] waited[4];

  genvar t;
  generate
    for (t = 0; t < 4; t = t + 1) begin : g_thread
      wire       granted = grant_valid_s0 && grant_tid_s0 == t;
      wire [1:0] gap = 2'(t) - u_arb.last_tid;
      wire [2:0] distance = gap == 2'd0 ? 3'd4 : 3'(gap);

      always_ff @(posedge clk) begin
        if (!rst_n || !eligible[t] || granted) waited[t] <= '0;
        else if (!grant_stall && waited[t] != 3'd7) waited[t] <= waited[t] + 3'd1;
      end

      always_comb begin
        if (rst_n && eligible[t] && !grant_stall && waited[t] == 3'd3) assert (granted);
        if (rst_n && waited[t] != 3'd0) assert (4'(waited[t]) + 4'(distance) <= 4'd4);
        if (rst_n) cover (waited[t] == 3'd3 && granted);
      end
    end
  endgenerate

endmodule
