[tasks]
prove
cover

[options]
timeout 1800
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang -I . hc_ram_1r1w.sv hc_itp_rec.v fv_itp_rec.sv --top fv_itp_rec
prep -top fv_itp_rec

[files]
hc_params.vh ../rtl/include/hc_params.vh
hc_widths.vh ../rtl/include/hc_widths.vh
hc_itp_params.vh ../rtl/include/hc_itp_params.vh
hc_ram_1r1w.sv
hc_itp_rec.v ../rtl/core/hc_itp_rec.v
fv_itp_rec.sv
