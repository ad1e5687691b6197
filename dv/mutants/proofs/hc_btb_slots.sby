# refute: assign slot_type[5:3] = slot_valid[1] ? branch_type[second_phys] : 3'd0; ==> assign slot_type[5:3] = slot_valid[1] ? branch_type[first_phys] : 3'd0;
[options]
mode bmc
depth 1
timeout 1800

[engines]
smtbmc bitwuzla

[script]
read_slang -I . hc_btb_slots.v hc_btb_slots_mutant.v fv_btb_slots_miter.sv --top fv_btb_slots_miter
proc
flatten
setundef -zero
opt_clean

[files]
hc_params.vh ../../../rtl/include/hc_params.vh
hc_widths.vh ../../../rtl/include/hc_widths.vh
hc_btb_slots.v ../../../rtl/core/hc_btb_slots.v
fv_btb_slots_miter.sv
hc_btb_slots_mutant.v
