[tasks]
prove
cover

[options]
timeout 1800
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang -I . hc_upd_wbuf.v fv_wbuf.sv --top fv_wbuf
prep -top fv_wbuf

[files]
hc_params.vh ../rtl/include/hc_params.vh
hc_widths.vh ../rtl/include/hc_widths.vh
hc_upd_wbuf.v ../rtl/core/hc_upd_wbuf.v
fv_wbuf.sv
