# refute: valid_i2  <= 1'b0; ==> valid_i2  <= 1'b1;
[options]
mode prove
depth 2
timeout 1800

[engines]
smtbmc bitwuzla

[script]
read_slang -I . fv_itp_ram_cut.v hc_itp_hash.v hc_itp_pred.v hc_itp_pred_mutant.v fv_itp_pred_miter.sv --top fv_itp_pred_miter
prep -top fv_itp_pred_miter
setundef -zero

[files]
hc_params.vh ../../../rtl/include/hc_params.vh
hc_widths.vh ../../../rtl/include/hc_widths.vh
hc_itp_params.vh ../../../rtl/include/hc_itp_params.vh
hc_itp_hash.v ../../../rtl/core/hc_itp_hash.v
hc_itp_pred.v ../../../rtl/core/hc_itp_pred.v
hc_itp_pred_mutant.v
fv_itp_ram_cut.v
fv_itp_pred_miter.sv
