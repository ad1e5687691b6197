+incdir+rtl/include
rtl/common/hc_ram_1r1w.v
rtl/common/hc_rst_sync.v
rtl/core/hc_arb.v
rtl/core/hc_btb_slots.v
rtl/core/hc_btb.v
rtl/core/hc_tage_hash.v
rtl/core/hc_tage_pred.v
rtl/core/hc_tage.v
rtl/core/hc_ghr_fold_push.v
rtl/core/hc_ghr_fold_tree.v
rtl/core/hc_ghr.v
rtl/core/hc_ras_restore.v
rtl/core/hc_ras.v
rtl/core/hc_ftq_first_free.v
rtl/core/hc_ftq_fetch.v
rtl/core/hc_ftq.v
rtl/core/hc_upd_recent.v
rtl/core/hc_upd_pkt.v
rtl/core/hc_upd_wbuf.v
rtl/core/hc_upd_age.v
rtl/core/hc_upd_tage_slot.v
rtl/core/hc_upd_tage.v
rtl/core/hc_upd.v
rtl/core/hc_regs.v
rtl/core/hc_bpu_top.v
