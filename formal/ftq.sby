[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 12
cover: mode cover
cover: depth 10
timeout 1800

[engines]
smtbmc bitwuzla

[script]
read_slang -I . hc_ram_1r1w.sv hc_ftq_first_free.v hc_ftq_fetch.v hc_ftq.v fv_ftq.sv --top fv_ftq
prep -top fv_ftq

[files]
hc_params.vh ../rtl/include/hc_params.vh
hc_ftq_first_free.v ../rtl/core/hc_ftq_first_free.v
hc_ftq_fetch.v ../rtl/core/hc_ftq_fetch.v
hc_ftq.v ../rtl/core/hc_ftq.v
hc_ram_1r1w.sv
fv_ftq.sv
