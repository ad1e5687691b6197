// Indirect-target training: statistics, allocation attempts, LFSR and packets at hc_itp_upd

// rst_n both resets the checker state and disables the properties
/* verilator lint_off SYNCASYNCNET */
module hc_chk_itp_train (
    input logic clk,
    input logic rst_n,

    input logic         train_valid_t3,
    input logic [  1:0] train_tid_t3,
    input logic         train_rec_valid_t3,
    input logic [273:0] train_record_t3,
    input logic         oc_ind,
    input logic         oc_misp,
    input logic [ 46:0] oc_target,
    input logic         ctrl_age_en,
    input logic         init_busy,
    input logic         age_busy,
    input logic [ 15:0] lfsr,

    input logic       stat_valid_t3,
    input logic [1:0] stat_tid_t3,
    input logic       stat_ind_t3,
    input logic       stat_misp_t3,
    input logic       stat_no_record_t3,
    input logic       stat_alloc_t3,
    input logic       stat_alloc_fail_t3,
    input logic       pkt_enqueue_t4,
    input logic       pkt_drop_t4
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hc_params.vh"
  `include "hc_itp_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  wire [2:0] provider = train_record_t3[HC_IR_PROV_LSB+:HC_ITP_NUM_W];
  wire [46:0] provider_target = train_record_t3[HC_IR_PTGT_LSB+:HC_ITP_TGT_W];
  wire trains_tables = train_valid_t3 && train_rec_valid_t3 && train_record_t3[HC_IR_EN_BIT] && oc_ind;
  wire attempt_expected = trains_tables && oc_misp && provider < 3'd5 &&
                          (provider == 3'd0 || provider_target != oc_target);
  wire attempt = stat_alloc_t3 || stat_alloc_fail_t3;

  // Statistics
  stat_follows_training :
  assert property (@(posedge clk) disable iff (!rst_n)
    stat_valid_t3 == train_valid_t3 &&
    (!train_valid_t3 || stat_tid_t3 == train_tid_t3 && stat_ind_t3 == oc_ind &&
                        stat_misp_t3 == oc_misp && stat_no_record_t3 == !train_rec_valid_t3))
  else
    $error(
        "%m: t3 statistics valid %b ind %b misp %b no record %b against training valid %b ind %b misp %b record %b",
        stat_valid_t3,
        stat_ind_t3,
        stat_misp_t3,
        stat_no_record_t3,
        train_valid_t3,
        oc_ind,
        oc_misp,
        train_rec_valid_t3
    );

  allocation_attempt :
  assert property (@(posedge clk) disable iff (!rst_n)
    attempt == attempt_expected && !(stat_alloc_t3 && stat_alloc_fail_t3))
  else
    $error(
        "%m: allocation %b failure %b, attempt expected %b (provider T%0d)",
        stat_alloc_t3,
        stat_alloc_fail_t3,
        attempt_expected,
        provider
    );

  // LFSR
  function automatic logic [15:0] lfsr_step(input logic [15:0] value);
    return (value >> 1) ^ (value[0] ? HC_ITP_LFSR_TAPS : 16'd0);
  endfunction

  logic        started;
  logic [15:0] lfsr_expected;
  logic        trained_before;
  logic        counted_before;
  logic        age_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started <= 1'b0;
      lfsr_expected <= HC_ITP_LFSR_SEED;
      trained_before <= 1'b0;
      counted_before <= 1'b0;
      age_before <= 1'b0;
    end else begin
      started <= 1'b1;
      lfsr_expected <= attempt ? lfsr_step(lfsr) : lfsr;
      trained_before <= trains_tables;
      counted_before <= train_valid_t3 && oc_ind && ctrl_age_en && !age_busy && !init_busy;
      age_before <= age_busy;
    end
  end

  lfsr_steps_per_attempt :
  assert property (@(posedge clk) disable iff (!rst_n) lfsr == lfsr_expected)
  else $error("%m: LFSR %h, expected %h%0s", lfsr, lfsr_expected, started ? "" : " (reset value)");

  // Packets and sweep starts
  packet_needs_training :
  assert property (@(posedge clk) disable iff (!rst_n)
    pkt_enqueue_t4 || pkt_drop_t4 |-> trained_before)
  else $error("%m: t4 packet without a t3 training of a valid, enabled record with ind set");

  age_start_needs_count :
  assert property (@(posedge clk) disable iff (!rst_n) age_busy && !age_before |-> counted_before)
  else $error("%m: aging sweep started without a counted training in the cycle before");

endmodule

/* verilator lint_on SYNCASYNCNET */
