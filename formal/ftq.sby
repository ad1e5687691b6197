[tasks]
prove_two two
prove_four four
cover_two two

[options]
timeout 1800
prove_two: mode prove
prove_two: depth 4
prove_four: mode prove
prove_four: depth 4
cover_two: mode cover
cover_two: depth 30

[engines]
smtbmc bitwuzla

[script]
two: read_slang -I . hc_ram_1r1w.sv hc_ftq_first_free.v hc_ftq_fetch.v hc_ftq.v fv_ftq.sv --top fv_ftq
four: read_slang -I . hc_ram_1r1w.sv hc_ftq_first_free.v hc_ftq_fetch.v hc_ftq.v fv_ftq.sv --top fv_ftq -G THREADS=4 -G TID_W=2 -G RESERVED=1
prep -top fv_ftq

[files]
hc_params.vh ../rtl/include/hc_params.vh
hc_widths.vh ../rtl/include/hc_widths.vh
hc_ftq_first_free.v ../rtl/core/hc_ftq_first_free.v
hc_ftq_fetch.v ../rtl/core/hc_ftq_fetch.v
hc_ftq.v ../rtl/core/hc_ftq.v
hc_ram_1r1w.sv
fv_ftq.sv
