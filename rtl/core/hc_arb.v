// Thread arbiter
//
// We hold a next PC and an active flag per thread and grant one eligible
// thread per cycle, round robin starting after the last grant. Eligibility
// needs an active thread, a finished sweep, no flush being processed for the
// thread, and FTQ credit counted over the queue and the blocks in s1 to s3.
// The s1 fast prediction of a thread's block is bypassed straight into the
// s0 PC, so a thread can be granted back to back across taken BTB hits. An
// override in s3 replaces both the bypass and the held PC of its thread.
module hc_arb (
    input wire clk,
    input wire rst_n,

    input wire        sweep_busy,
    input wire [27:0] thread_entries,

    // blocks in flight
    input wire        valid_s1,
    input wire [ 1:0] tid_s1,
    input wire [47:1] next_pc_s1,
    input wire        valid_s2,
    input wire [ 1:0] tid_s2,
    input wire        valid_s3,
    input wire [ 1:0] tid_s3,

    // flush repair from the FTQ
    input wire        repair_valid,
    input wire [ 1:0] repair_tid,
    input wire [ 1:0] repair_kind,
    input wire [47:1] repair_pc,

    // override in s3
    input wire        ovr_valid_s3,
    input wire [ 1:0] ovr_tid_s3,
    input wire [47:1] ovr_next_pc_s3,

    // empty grant requested by the write buffer
    input wire grant_stall,

    output wire        grant_valid_s0,
    output wire [ 1:0] grant_tid_s0,
    output wire [47:1] grant_pc_s0
);

  `include "hc_params.vh"

  localparam integer UsageWidth = HC_FTQ_CNT_W;
  localparam integer TotalWidth = HC_FTQ_CNT_W + 2;
  localparam [UsageWidth-1:0] Reserved = HC_FTQ_RESERVED[UsageWidth-1:0];
  localparam [UsageWidth-1:0] ThreadMax = HC_FTQ_THREAD_MAX[UsageWidth-1:0];
  localparam [TotalWidth-1:0] PoolSize = HC_FTQ_ENTRIES[TotalWidth-1:0];

  // Reset points the round robin at the last thread, so thread 0 comes first.
  localparam [1:0] LastThread = HC_THREADS[1:0] - 2'd1;

  reg  [           1:0] last_tid;
  reg  [HC_THREADS-1:0] active;
  reg  [          47:1] held_pc       [0:HC_THREADS-1];

  wire [UsageWidth-1:0] usage         [0:HC_THREADS-1];
  wire [UsageWidth-1:0] reserve       [0:HC_THREADS-1];
  wire [TotalWidth-1:0] reserve_total;
  wire [HC_THREADS-1:0] eligible;

  wire [           1:0] candidate_1;
  wire [           1:0] candidate_2;
  wire [           1:0] candidate_3;
  wire [           1:0] grant_tid;
  wire [          47:1] early_pc      [0:HC_THREADS-1];
  wire                  overridden_s1;
  wire                  bypass_s1;

  // Usage and reservation per thread
  genvar t;
  generate
    for (t = 0; t < HC_THREADS; t = t + 1) begin : g_usage
      wire in_s1 = valid_s1 && (tid_s1 == t);
      wire in_s2 = valid_s2 && (tid_s2 == t);
      wire in_s3 = valid_s3 && (tid_s3 == t);

      assign usage[t] = thread_entries[HC_FTQ_CNT_W*t+:HC_FTQ_CNT_W]
                      + {{(UsageWidth - 1) {1'b0}}, in_s1}
                      + {{(UsageWidth - 1) {1'b0}}, in_s2}
                      + {{(UsageWidth - 1) {1'b0}}, in_s3};
      assign reserve[t] = (usage[t] < Reserved) ? Reserved : usage[t];
    end
  endgenerate

  assign reserve_total = {2'b00, reserve[0]} + {2'b00, reserve[1]}
                       + {2'b00, reserve[2]} + {2'b00, reserve[3]};

  // Eligibility
  // Granting thread t raises its own reservation only when it is already at
  // or above the reserved eight, so the pool rule reduces to one compare.
  generate
    for (t = 0; t < HC_THREADS; t = t + 1) begin : g_eligible
      wire above_reserve = (usage[t] >= Reserved);
      wire thread_ok = (usage[t] < ThreadMax);
      wire pool_ok = ((reserve_total + {{(TotalWidth - 1) {1'b0}}, above_reserve}) <= PoolSize);
      wire repairing = repair_valid && (repair_tid == t);

      assign eligible[t] = active[t] && !sweep_busy && !repairing && thread_ok && pool_ok;
    end
  endgenerate

  // Round robin
  assign candidate_1 = last_tid + 2'd1;
  assign candidate_2 = last_tid + 2'd2;
  assign candidate_3 = last_tid + 2'd3;

  assign grant_tid = eligible[candidate_1] ? candidate_1 :
                     eligible[candidate_2] ? candidate_2 :
                     eligible[candidate_3] ? candidate_3 : last_tid;

  assign grant_valid_s0 = (|eligible) && !grant_stall;
  assign grant_tid_s0 = grant_tid;

  // s0 PC
  // The s1 next PC arrives late in the cycle, so it meets only the last mux
  // in front of the RAM index. The override comes from s3 flops and is
  // merged with the held PC ahead of it.
  assign overridden_s1 = ovr_valid_s3 && (ovr_tid_s3 == tid_s1);
  assign bypass_s1 = valid_s1 && !overridden_s1 && (tid_s1 == grant_tid);
  assign grant_pc_s0 = bypass_s1 ? next_pc_s1 : early_pc[grant_tid];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_tid <= LastThread;
    end else if (grant_valid_s0) begin
      last_tid <= grant_tid;
    end
  end

  // Held PC and active flag
  generate
    for (t = 0; t < HC_THREADS; t = t + 1) begin : g_thread
      wire repair_hit = repair_valid && (repair_tid == t);
      wire restart = repair_hit && (repair_kind == HC_FLUSH_RESTART);
      wire override_hit = ovr_valid_s3 && (ovr_tid_s3 == t);
      wire predicted = valid_s1 && (tid_s1 == t);

      assign early_pc[t] = override_hit ? ovr_next_pc_s3 : held_pc[t];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          held_pc[t] <= {47{1'b0}};
        end else if (repair_hit) begin
          held_pc[t] <= repair_pc;
        end else if (override_hit) begin
          held_pc[t] <= ovr_next_pc_s3;
        end else if (predicted) begin
          held_pc[t] <= next_pc_s1;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          active[t] <= 1'b0;
        end else if (restart) begin
          active[t] <= 1'b1;
        end
      end
    end
  endgenerate

endmodule
