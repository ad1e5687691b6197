[tasks]
prove
cover

[options]
timeout 1800
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 8

[engines]
smtbmc yices

[script]
read_slang -I . hc_arb.v fv_arb.sv --top fv_arb
prep -top fv_arb

[files]
hc_params.vh ../rtl/include/hc_params.vh
hc_widths.vh ../rtl/include/hc_widths.vh
hc_arb.v ../rtl/core/hc_arb.v
fv_arb.sv
