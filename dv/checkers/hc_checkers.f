+incdir+rtl/include
dv/checkers/hc_chk_pkg.sv
dv/checkers/hc_chk_ftq_shadow.sv
dv/checkers/hc_chk_fetch.sv
dv/checkers/hc_chk_ready.sv
dv/checkers/hc_chk_tables.sv
dv/checkers/hc_chk_train.sv
dv/checkers/hc_chk_tage.sv
dv/checkers/hc_chk_push.sv
dv/checkers/hc_checkers_bind.sv
dv/checkers/hc_chk_proofs.sv
dv/checkers/hc_chk_ftq_order.sv
dv/checkers/hc_chk_itp_lookup.sv
dv/checkers/hc_chk_itp_records.sv
dv/checkers/hc_chk_itp_writes.sv
dv/checkers/hc_chk_itp_train.sv
dv/checkers/hc_chk_itp_ports.sv
dv/checkers/hc_itp_checkers_bind.sv
