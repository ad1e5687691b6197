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
