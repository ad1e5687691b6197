# Slow-corner setup timing of the synthesized hc_itp_top

source [file join [file dirname [info script]] timing_common.tcl]

# Table and record RAMs
set table_rams [matching get_cells u_pred.g_table*u_macro]
set table_read_address [concat \
  [matching get_pins u_pred.g_table*u_macro/raddr_in* u_pred.g_table*u_macro/ren_in] \
  [matching get_cells u_pred.g_table*rd_row_q*]]
set table_write_port [matching get_pins u_pred.g_table*u_macro/wen_in \
  u_pred.g_table*u_macro/waddr_in* u_pred.g_table*u_macro/wdata_in* \
  u_pred.g_table*u_macro/wmask_in*]
set record_rams [matching get_cells u_rec.u_ram.*u_macro]

# BPU port
set lookup_ports [matching get_ports itp_lk_*]
set prediction_ports [matching get_ports itp_hit itp_target*]
set alloc_ports [matching get_ports itp_al_*]
set retire_ports [matching get_ports itp_rt_*]

# Pipeline flops
set i2_flops [matching get_cells u_pred.*_i2*]
set i3_flops [matching get_cells u_pred.itp_hit* u_pred.itp_target* u_pred.*_i3*]
set bypass_flops [matching get_cells u_pred.bypass_i2* u_pred.g_table*bypass_entry_i2*]
set record_t3 [matching get_cells u_rec.train_record_t3*]
set packet_t4 [matching get_cells u_upd.pkt_*_t4* u_upd.g_table*u_recent.record_* \
  u_upd.lfsr*]
set regs_ends [concat [matching get_cells u_regs.*] \
  [matching get_ports apb_prdata* apb_pready apb_pslverr]]

set groups [list \
  lookup_hash_i1 [list -from $lookup_ports -to $table_read_address] \
  bypass_i1 [list -to $bypass_flops] \
  pred_i2 [list -from [concat $table_rams $i2_flops] -to $i3_flops] \
  pred_out [list -to $prediction_ports] \
  alloc_in [list -from $alloc_ports] \
  retire_in [list -from $retire_ports] \
  record_t2 [list -from $record_rams -to $record_t3] \
  train_t3 [list -to $packet_t4] \
  table_write [list -to $table_write_port] \
  regs [list -to $regs_ends]]

report_groups $groups
