# Slow-corner setup timing of the synthesized hc_bpu_top

source [file join [file dirname [info script]] timing_common.tcl]

# Prediction RAMs and their pins
set loop_rams [matching get_cells u_btb.g_way*u_macro u_tage.u_bim_ram.*u_macro]
set loop_read_address [concat \
  [matching get_pins u_btb.g_way*u_macro/raddr_in* u_btb.g_way*u_macro/ren_in] \
  [matching get_pins u_tage.u_bim_ram.*u_macro/raddr_in* u_tage.u_bim_ram.*u_macro/ren_in] \
  [matching get_cells u_btb.g_way*rd_row_q* u_tage.u_bim_ram.*rd_row_q*]]
set loop_write_enable [matching get_pins u_btb.g_way*u_macro/wen_in u_tage.u_bim_ram.*u_macro/wen_in]
set tage_rams [matching get_cells u_tage.g_table*u_macro]
set tage_read_address [concat \
  [matching get_pins u_tage.g_table*u_macro/raddr_in* u_tage.g_table*u_macro/ren_in] \
  [matching get_cells u_tage.g_table*rd_row_q*]]
set tage_write_port [matching get_pins u_tage.g_table*u_macro/wen_in \
  u_tage.g_table*u_macro/waddr_in* u_tage.g_table*u_macro/wdata_in* \
  u_tage.g_table*u_macro/wmask_in*]

# Pipeline flops
# In a flat netlist Yosys merges the s1 thread flops of u_btb into
# u_tage.bim_select_s1[1:0], which load the same grant thread, so u_btb's own
# tid_s1 flops are taken only where they are kept.
set s1_block [concat \
  [matching get_cells u_btb.valid_s1* u_btb.pc_s1* u_tage.bim_select_s1*] \
  [get_cells -quiet [string map {. ?} u_btb.tid_s1*]]]
set s1_history [matching get_cells u_ghr.g_thread*fold_* u_ghr.g_thread*path_reg* \
  u_ghr.g_thread*head_reg*]
set s2_block [matching get_cells u_tage.*_s2*]
set s3_block [matching get_cells u_tage.*_s3*]
set s3_kill [matching get_cells u_tage.valid_s2* u_tage.valid_s3*]
set ovr_restore [matching get_cells u_ghr.g_thread* u_ras.*]
set ovr_pc [concat [matching get_cells u_arb.* u_btb.pc_s1* u_tage.bim_select_s1*] \
  $loop_read_address]
set fold_flops [matching get_cells u_ghr.g_thread*fold_*]
set refold_start [matching get_cells u_ghr.refold_*]
set outgoing_flops [matching get_cells u_ghr.outgoing_s2*]
set wbuf_ends [concat [matching get_cells u_upd.u_wbuf.* u_upd.u_age.*] $tage_write_port]

# Flush and free, training, registers
set flush_free [matching get_cells u_ftq.fl_* u_ftq.repair_* u_ftq.free_q*]
set ftq [matching get_cells u_ftq.*]
set upd_u3 [matching get_cells u_upd.*_u3*]
set upd_tage_u3 [matching get_cells u_upd.tage_*_u3* u_upd.usealt* u_upd.lfsr*]
set regs_ends [concat [matching get_cells u_regs.*] \
  [matching get_ports apb_prdata* apb_pready apb_pslverr]]

# Indirect-target predictor port
set itp_prediction [matching get_ports itp_hit itp_target*]

set groups [list \
  s1_s0_loop [list -from $loop_rams -to $loop_read_address] \
  s1_s0_write_enable [list -from $loop_rams -to $loop_write_enable] \
  tage_hash_s1 [list -from [concat $s1_block $s1_history] -to $tage_read_address] \
  tage_pred_s2 [list -from [concat $tage_rams $s2_block] -to $s3_block] \
  override_kill [list -from $s3_block -to $s3_kill] \
  override_restore [list -from $s3_block -to $ovr_restore] \
  override_pc [list -from $s3_block -to $ovr_pc] \
  ghr_refold [list -from $refold_start -to $fold_flops] \
  fold_update_s1 [list -from [concat $loop_rams $s1_block $s1_history] -to $fold_flops] \
  outgoing_read_s1 [list -to $outgoing_flops] \
  upd_tage_u2 [list -to $upd_tage_u3] \
  upd_u2 [list -to $upd_u3] \
  wbuf_tage_compare [list -from [concat $s1_block $s1_history] -to $wbuf_ends] \
  ftq_flush_free [list -from $flush_free -to $ftq] \
  regs [list -to $regs_ends] \
  itp_lookup_out [list -to [matching get_ports itp_lk_*]] \
  itp_override_kill [list -from $itp_prediction -to $s3_kill] \
  itp_override_restore [list -from $itp_prediction -to $ovr_restore] \
  itp_override_pc [list -from $itp_prediction -to $ovr_pc] \
  itp_ftq_write [list -from $itp_prediction -to $ftq] \
  itp_alloc_out [list -to [matching get_ports itp_al_*]] \
  itp_retire_out [list -to [matching get_ports itp_rt_*]] \
  itp_outcome_out [list -to [matching get_ports itp_oc_*]]]

report_groups $groups
