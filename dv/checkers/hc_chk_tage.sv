// Folded histories and tagged providers

// rst_n both resets the checker state and disables the properties
/* verilator lint_off SYNCASYNCNET */

// Every fold register against a fold of its thread's history buffer
module hc_chk_folds #(
    parameter integer HIST_BITS = 1024,
    parameter integer LEN_1 = 5,
    parameter integer LEN_2 = 11,
    parameter integer LEN_3 = 25,
    parameter integer LEN_4 = 57,
    parameter integer LEN_5 = 127,
    parameter integer LEN_6 = 285,
    parameter integer LEN_7 = 640
) (
    input logic clk,
    input logic rst_n,

    input logic       repair_valid,
    input logic [1:0] repair_tid,
    input logic [1:0] repair_kind,

    input logic       valid_s1,
    input logic [1:0] tid_s1,
    input logic       ovr_valid_s3,
    input logic [1:0] ovr_tid_s3,

    input logic [3:0][HIST_BITS-1:0] history,
    input logic [3:0][$clog2(HIST_BITS)-1:0] head,
    input logic [3:0][76:0] fold_idx,
    input logic [3:0][83:0] fold_tag1,
    input logic [3:0][76:0] fold_tag2
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hc_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer PTR_W = $clog2(HIST_BITS);
  localparam integer LENGTHS[7] = '{LEN_1, LEN_2, LEN_3, LEN_4, LEN_5, LEN_6, LEN_7};

  // F(W, L) with h[j] = ghist[head-1-j]. The window holds the newest LEN_7 bits oldest
  // first, so bit k of the last L bits is h[L-1-k] and lands on bit (L-1-k) mod W. The
  // chunks are XORed in window order and the sum is then mirrored into fold order.
  function automatic logic [11:0] fold(input logic [LEN_7+11:0] window, input integer width,
                                       input integer length);
    logic [11:0] sum;
    logic [11:0] chunk;
    logic [11:0] result;
    sum = '0;
    for (int k = 0; k < length; k += width) begin
      chunk = window[LEN_7-length+k+:12] & ((12'd1 << width) - 12'd1);
      if (length - k < width) chunk &= (12'd1 << (length - k)) - 12'd1;
      sum ^= chunk;
    end
    result = '0;
    for (int p = 0; p < width; p++) if (p < length) result[p] = sum[(length-1-p)%width];
    return result;
  endfunction

  genvar t;
  generate
    for (t = 0; t < 4; t = t + 1) begin : g_thread
      logic [2*HIST_BITS-1:0] doubled;
      logic [LEN_7+11:0] window;
      logic [76:0] idx_expected;
      logic [83:0] tag1_expected;
      logic [76:0] tag2_expected;

      always_comb begin
        doubled = {history[t], history[t]};
        window = doubled[{1'b0, PTR_W'(head[t]-PTR_W'(LEN_7))}+:LEN_7+12];
        for (int i = 0; i < 7; i++) begin
          idx_expected[11*i+:11]  = fold(window, HC_FOLD_IDX_W, LENGTHS[i])[10:0];
          tag1_expected[12*i+:12] = fold(window, HC_FOLD_TAG1_W, LENGTHS[i]);
          tag2_expected[11*i+:11] = fold(window, HC_FOLD_TAG2_W, LENGTHS[i])[10:0];
        end
      end

      // The history is defined from the thread's first restart on, and the folds are
      // rebuilt in the cycle after each repair
      logic active;
      logic repaired;
      wire  repair_hit = repair_valid && repair_tid == t;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          active   <= 1'b0;
          repaired <= 1'b0;
        end else begin
          if (repair_hit && repair_kind == HC_FLUSH_RESTART) active <= 1'b1;
          repaired <= repair_hit;
        end
      end

      wire checked = active && !repaired;

      // The refold overwrites the folds, so nothing else may move them in that cycle
      fold_refold_quiet :
      assert property (@(posedge clk) disable iff (!rst_n)
        repaired |-> !(valid_s1 && tid_s1 == t) && !(ovr_valid_s3 && ovr_tid_s3 == t))
      else $error("%m: thread %0d pushed or overridden in its refold cycle", t);

      always_ff @(posedge clk) begin
        if (rst_n && checked) begin
          hc_chk_pkg::fold_checks++;
          if (head[t] != '0 && head[t] < PTR_W'(LEN_7)) hc_chk_pkg::fold_wrap_checks++;
        end
      end

      function automatic integer first_wrong_table();
        for (int i = 0; i < 7; i++) begin
          if (fold_idx[t][11*i+:11] != idx_expected[11*i+:11] ||
              fold_tag1[t][12*i+:12] != tag1_expected[12*i+:12] ||
              fold_tag2[t][11*i+:11] != tag2_expected[11*i+:11])
            return i + 1;
        end
        return 0;
      endfunction

      fold_matches_history :
      assert property (@(posedge clk) disable iff (!rst_n)
        checked |-> fold_idx[t] == idx_expected && fold_tag1[t] == tag1_expected &&
                    fold_tag2[t] == tag2_expected)
      else
        $error(
            "%m: thread %0d folds of T%0d differ from its history (head %0d)",
            t,
            first_wrong_table(),
            head[t]
        );
    end
  endgenerate

endmodule

// A tagged entry hits only for its own thread
module hc_chk_provider (
    input logic clk,
    input logic rst_n,

    input logic         valid_s2,
    input logic [  1:0] tid_s2,
    input logic [  6:0] tage_hit_s2,
    input logic [153:0] tage_entry_s2
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hc_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Blocks in s2 by provider, killed and wrong-path blocks included
  always_ff @(posedge clk) begin
    if (rst_n && valid_s2) begin
      hc_chk_pkg::s2_providers[0]++;
      for (int k = 6; k >= 0; k--) begin
        if (tage_hit_s2[k]) begin
          hc_chk_pkg::s2_providers[0]--;
          hc_chk_pkg::s2_providers[k+1]++;
          break;
        end
      end
    end
  end

  genvar i;
  generate
    for (i = 0; i < 7; i = i + 1) begin : g_table
      wire [1:0] entry_tid = tage_entry_s2[HC_TAGE_ENTRY_W*i+HC_TE_TID_LSB+:HC_TID_W];

      provider_own_thread :
      assert property (@(posedge clk) disable iff (!rst_n)
        valid_s2 && tage_hit_s2[i] |-> entry_tid == tid_s2)
      else $error("%m: T%0d entry of thread %0d hits for thread %0d", i + 1, entry_tid, tid_s2);
    end
  endgenerate

endmodule

/* verilator lint_on SYNCASYNCNET */
