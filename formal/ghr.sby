[tasks]
prove
cover

[options]
timeout 1800
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -I . hc_ghr_fold_push.v hc_ghr_fold_tree.v hc_ghr.v fv_ghr.sv --top fv_ghr
prep -top fv_ghr

[files]
hc_params.vh ../rtl/include/hc_params.vh
hc_widths.vh ../rtl/include/hc_widths.vh
hc_ghr_fold_push.v ../rtl/core/hc_ghr_fold_push.v
hc_ghr_fold_tree.v ../rtl/core/hc_ghr_fold_tree.v
hc_ghr.v ../rtl/core/hc_ghr.v
fv_ghr.sv
