# refute: fl_valid_u1  <= 1'b0; ==> fl_valid_u1  <= 1'b1;
[options]
mode prove
depth 2
timeout 1800

[engines]
smtbmc bitwuzla

[script]
read_slang -I . hc_ram_1r1w.sv hc_ftq_first_free.v hc_ftq_fetch.v hc_ftq.v hc_ftq_mutant.v fv_ftq_miter.sv --top fv_ftq_miter
prep -top fv_ftq_miter
memory_map
opt_clean
setundef -zero

[files]
hc_params.vh ../../../rtl/include/hc_params.vh
hc_widths.vh ../../../rtl/include/hc_widths.vh
hc_ram_1r1w.sv ../../../formal/hc_ram_1r1w.sv
hc_ftq_first_free.v ../../../rtl/core/hc_ftq_first_free.v
hc_ftq_fetch.v ../../../rtl/core/hc_ftq_fetch.v
hc_ftq.v ../../../rtl/core/hc_ftq.v
hc_ftq_mutant.v
fv_ftq_miter.sv
