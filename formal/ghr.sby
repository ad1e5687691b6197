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
read_slang -I . hc_ghr.v fv_ghr.sv --top fv_ghr
prep -top fv_ghr

[files]
hc_params.vh ../rtl/include/hc_params.vh
hc_ghr.v ../rtl/core/hc_ghr.v
fv_ghr.sv
