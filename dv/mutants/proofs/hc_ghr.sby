# refute: repair_bits  = {repair_taken, repair_slot_taken[1], repair_slot_taken[0]}; ==> repair_bits  = {~repair_taken, repair_slot_taken[1], repair_slot_taken[0]};
[options]
mode bmc
depth 2
timeout 1800

[engines]
smtbmc bitwuzla

[script]
read_slang -I . -y core --libext .v hc_ghr.v hc_ghr_mutant.v --top hc_ghr --top hc_ghr_mutant
setattr -mod -unset top
proc
flatten
memory_map
expose -dff -cut
async2sync
setundef -zero
setundef -zero -init
opt_clean
miter -equiv -flatten -make_assert hc_ghr hc_ghr_mutant miter
hierarchy -top miter

[files]
hc_params.vh ../../../rtl/include/hc_params.vh
hc_widths.vh ../../../rtl/include/hc_widths.vh
hc_ghr.v ../../../rtl/core/hc_ghr.v
core ../../../rtl/core
hc_ghr_mutant.v
