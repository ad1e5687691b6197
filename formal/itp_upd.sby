[tasks]
sweeps prove
buffer prove
cover

[options]
prove: mode prove
prove: timeout 1800
prove: depth 2
cover: mode cover
cover: depth 540
cover: timeout 1800

[engines]
sweeps: smtbmc bitwuzla
buffer: smtbmc bitwuzla
cover: btor btormc

[script]
sweeps: read_slang -I . -D FV_SWEEPS hc_itp_upd_train.v hc_itp_upd_recent.v hc_itp_upd_wbuf.v hc_itp_upd_age.v hc_itp_upd.v fv_itp_upd.sv --top fv_itp_upd
buffer: read_slang -I . -D FV_BUFFER hc_itp_upd_train.v hc_itp_upd_recent.v hc_itp_upd_wbuf.v hc_itp_upd_age.v hc_itp_upd.v fv_itp_upd.sv --top fv_itp_upd
cover: read_slang -I . -D FV_COVER hc_itp_upd_train.v hc_itp_upd_recent.v hc_itp_upd_wbuf.v hc_itp_upd_age.v hc_itp_upd.v fv_itp_upd.sv --top fv_itp_upd
prep -top fv_itp_upd

[files]
hc_params.vh ../rtl/include/hc_params.vh
hc_widths.vh ../rtl/include/hc_widths.vh
hc_itp_params.vh ../rtl/include/hc_itp_params.vh
hc_itp_upd_train.v ../rtl/core/hc_itp_upd_train.v
hc_itp_upd_recent.v ../rtl/core/hc_itp_upd_recent.v
hc_itp_upd_wbuf.v ../rtl/core/hc_itp_upd_wbuf.v
hc_itp_upd_age.v ../rtl/core/hc_itp_upd_age.v
hc_itp_upd.v ../rtl/core/hc_itp_upd.v
fv_itp_upd.sv
