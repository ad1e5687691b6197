[tasks]
prove
cover

[options]
timeout 1800
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -I . itp_ram_1r1w.sv hc_itp_hash.v hc_itp_pred.v fv_itp_pred.sv --top fv_itp_pred
prep -top fv_itp_pred

[files]
hc_params.vh ../rtl/include/hc_params.vh
hc_widths.vh ../rtl/include/hc_widths.vh
hc_itp_params.vh ../rtl/include/hc_itp_params.vh
itp_ram_1r1w.sv
hc_itp_hash.v ../rtl/core/hc_itp_hash.v
hc_itp_pred.v ../rtl/core/hc_itp_pred.v
fv_itp_pred.sv
