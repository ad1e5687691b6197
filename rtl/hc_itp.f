+incdir+rtl/include
rtl/common/hc_ram_1r1w.v
rtl/common/hc_rst_sync.v
rtl/core/hc_itp_hash.v
rtl/core/hc_itp_pred.v
rtl/core/hc_itp_rec.v
rtl/core/hc_itp_upd_train.v
rtl/core/hc_itp_upd_recent.v
rtl/core/hc_itp_upd_wbuf.v
rtl/core/hc_itp_upd_age.v
rtl/core/hc_itp_upd.v
rtl/core/hc_itp_regs.v
rtl/core/hc_itp_top.v
