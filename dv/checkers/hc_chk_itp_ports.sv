// Indirect-target predictor port rules at hc_itp_top

// rst_n both resets the checker state and disables the properties
/* verilator lint_off SYNCASYNCNET */
module hc_chk_itp_ports (
    input logic clk,
    input logic rst_n,
    input logic itp_ready,

    input logic        itp_lk_valid,
    input logic        itp_hit,
    input logic [46:0] itp_target,

    input logic        itp_al_valid,
    input logic [ 5:0] itp_al_handle,
    input logic        itp_al_ind,
    input logic [46:0] itp_al_target,
    input logic        itp_rt_valid,
    input logic [ 5:0] itp_rt_handle,
    input logic        itp_oc_valid,

    input logic apb_pready,
    input logic apb_pslverr,

    input logic         mon_lookup_valid,
    input logic         mon_init_busy,
    input logic         mon_record_wr_en,
    input logic [  5:0] mon_record_wr_handle,
    input logic [273:0] mon_record_wr_data,
    input logic         mon_train_valid,
    input logic         mon_train_rec_valid,
    input logic         mon_pkt_enqueue,
    input logic         mon_pkt_drop
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hc_params.vh"
  `include "hc_itp_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Prediction
  hit_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !itp_hit)
  else $error("%m: itp_hit high while rst_n is asserted");

  hit_low_until_ready :
  assert property (@(posedge clk) disable iff (!rst_n) !itp_ready |-> !itp_hit)
  else $error("%m: itp_hit high while itp_ready is low");

  hit_low_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) mon_init_busy |-> !itp_hit)
  else $error("%m: itp_hit high during the initialization sweep");

  hit_follows_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) itp_hit |-> $past(mon_lookup_valid, 2))
  else $error("%m: itp_hit without a valid lookup two cycles earlier");

  lookup_valid_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
    mon_lookup_valid == (itp_lk_valid && itp_ready && !mon_init_busy))
  else
    $error(
        "%m: lookup valid %b with itp_lk_valid %b, itp_ready %b, sweep busy %b",
        mon_lookup_valid,
        itp_lk_valid,
        itp_ready,
        mon_init_busy
    );

  lookup_not_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) mon_init_busy |-> !mon_lookup_valid)
  else $error("%m: valid lookup during the initialization sweep");

  // Allocation, retire and outcome
  outcome_after_retire :
  assert property (@(posedge clk) disable iff (!rst_n) itp_rt_valid && itp_ready |-> ##2 itp_oc_valid)
  else $error("%m: no outcome two cycles after a retire of handle %0d", $past(itp_rt_handle, 2));

  retire_ignored_until_ready :
  assert property (@(posedge clk) disable iff (!rst_n) itp_rt_valid && !itp_ready |-> ##2 !mon_train_valid)
  else $error("%m: retire of handle %0d trained before itp_ready", $past(itp_rt_handle, 2));

  outcome_needs_retire :
  assert property (@(posedge clk) disable iff (!rst_n) itp_oc_valid |-> $past(itp_rt_valid, 2))
  else $error("%m: outcome without a retire two cycles earlier");

  // Allocation and retire of one handle in one cycle
  // The allocation wins. Its record is written and armed as usual (the record checker follows
  // it from here), and the training finds no record, so it trains nothing.
  wire alloc_meets_retire = itp_ready && itp_al_valid && itp_rt_valid && itp_al_handle == itp_rt_handle;

  meet_writes_record :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc_meets_retire |-> mon_record_wr_en && mon_record_wr_handle == itp_al_handle)
  else $error("%m: allocation of handle %0d that met its retire wrote no record", itp_al_handle);

  meet_finds_no_record :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc_meets_retire |-> ##2 mon_train_valid && !mon_train_rec_valid)
  else $error("%m: retire of handle %0d that met its allocation trained with a record", $past(itp_rt_handle, 2));

  meet_trains_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc_meets_retire |-> ##3 !mon_pkt_enqueue && !mon_pkt_drop)
  else $error("%m: retire of handle %0d that met its allocation left a packet", $past(itp_rt_handle, 3));

  record_follows_alloc :
  assert property (@(posedge clk) disable iff (!rst_n)
    mon_record_wr_en == (itp_al_valid && itp_ready) &&
    (!mon_record_wr_en || mon_record_wr_handle == itp_al_handle &&
                          mon_record_wr_data[HC_IR_IND_BIT] == itp_al_ind &&
                          mon_record_wr_data[HC_IR_USED_LSB+:HC_ITP_TGT_W] == itp_al_target))
  else
    $error(
        "%m: record write %b of handle %0d against allocation %b of handle %0d (ready %b)",
        mon_record_wr_en,
        mon_record_wr_handle,
        itp_al_valid,
        itp_al_handle,
        itp_ready
    );

  // Known control outputs
  // Only a four-state simulator can fire these. The Verilator builds are two-state.
  outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {itp_ready, itp_hit, apb_pready, apb_pslverr}
  ))
  else $error("%m: control output unknown after reset");

  target_known :
  assert property (@(posedge clk) disable iff (!rst_n) itp_hit |-> !$isunknown(itp_target))
  else $error("%m: itp_target has unknown bits with itp_hit high");

endmodule

/* verilator lint_on SYNCASYNCNET */
