# refute: : counter - {{(CTR_W - 1) {1'b0}}, |counter}; ==> : counter;
[options]
mode bmc
depth 1
timeout 1800

[engines]
smtbmc bitwuzla

[script]
read_slang -I . hc_upd_tage_slot.v hc_upd_tage_slot_mutant.v --top hc_upd_tage_slot --top hc_upd_tage_slot_mutant
setattr -mod -unset top
proc
flatten
setundef -zero
opt_clean
miter -equiv -flatten -make_assert hc_upd_tage_slot hc_upd_tage_slot_mutant miter
hierarchy -top miter

[files]
hc_params.vh ../../../rtl/include/hc_params.vh
hc_widths.vh ../../../rtl/include/hc_widths.vh
hc_upd_tage_slot.v ../../../rtl/core/hc_upd_tage_slot.v
hc_upd_tage_slot_mutant.v
