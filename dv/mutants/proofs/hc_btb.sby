# refute: win_target_mux = {`HC_WIN_TARGET_W{1'b0}}; ==> win_target_mux = {{(`HC_WIN_TARGET_W - 1){1'b0}}, 1'b1};
[options]
mode bmc
depth 2
timeout 1800

[engines]
smtbmc bitwuzla

[script]
read_slang -I . hc_btb.v hc_btb_mutant.v hc_btb_slots.v fv_ram_cut.v --top hc_btb --top hc_btb_mutant
setattr -mod -unset top
proc
flatten
expose -dff -cut
async2sync
setundef -zero
setundef -zero -init
opt_clean
miter -equiv -flatten -make_assert hc_btb hc_btb_mutant miter
hierarchy -top miter

[files]
hc_params.vh ../../../rtl/include/hc_params.vh
hc_widths.vh ../../../rtl/include/hc_widths.vh
hc_btb.v ../../../rtl/core/hc_btb.v
hc_btb_slots.v ../../../rtl/core/hc_btb_slots.v
fv_ram_cut.v
hc_btb_mutant.v
