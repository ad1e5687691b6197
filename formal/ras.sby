[tasks]
prove
cover

[options]
timeout 1800
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -I . hc_ras_restore.v hc_ras.v fv_ras.sv --top fv_ras
prep -top fv_ras

[files]
hc_params.vh ../rtl/include/hc_params.vh
hc_widths.vh ../rtl/include/hc_widths.vh
hc_ras_restore.v ../rtl/core/hc_ras_restore.v
hc_ras.v ../rtl/core/hc_ras.v
fv_ras.sv
