// Indirect-target predictor checker binds

bind hc_itp_top hc_chk_ready u_chk_ready (
    .clk        (clk),
    .rst_n      (rst_n),
    .ready      (itp_ready),
    .apb_psel   (apb_psel),
    .apb_penable(apb_penable),
    .apb_pwrite (apb_pwrite),
    .apb_prdata (apb_prdata),
    .apb_pready (apb_pready)
);

bind hc_itp_top hc_chk_itp_ports u_chk_itp_ports (
    .clk                 (clk),
    .rst_n               (rst_n),
    .itp_ready           (itp_ready),
    .itp_lk_valid        (itp_lk_valid),
    .itp_hit             (itp_hit),
    .itp_target          (itp_target),
    .itp_al_valid        (itp_al_valid),
    .itp_al_handle       (itp_al_handle),
    .itp_al_ind          (itp_al_ind),
    .itp_al_target       (itp_al_target),
    .itp_rt_valid        (itp_rt_valid),
    .itp_rt_handle       (itp_rt_handle),
    .itp_oc_valid        (itp_oc_valid),
    .apb_pready          (apb_pready),
    .apb_pslverr         (apb_pslverr),
    .mon_lookup_valid    (mon_lookup_valid),
    .mon_init_busy       (mon_init_busy),
    .mon_record_wr_en    (mon_record_wr_en),
    .mon_record_wr_handle(mon_record_wr_handle),
    .mon_record_wr_data  (mon_record_wr_data),
    .mon_train_valid     (mon_train_valid),
    .mon_train_rec_valid (mon_train_rec_valid),
    .mon_pkt_enqueue     (mon_pkt_enqueue),
    .mon_pkt_drop        (mon_pkt_drop)
);

// The enable bit of a lookup is seen here only in the record of an allocated block
bind hc_itp_top hc_chk_itp_lookup #(
    .ENABLE_SEEN(1'b0)
) u_chk_itp_lookup (
    .clk            (clk),
    .rst_n          (rst_n),
    .lookup_valid_i1(mon_lookup_valid),
    .lookup_tid_i1  (itp_lk_tid),
    .lookup_rows_i1 (mon_lookup_rows),
    .lookup_tags_i1 (mon_lookup_tags),
    .ctrl_en_i1     (1'b1),
    .wr_en          (mon_wr_en),
    .wr_row         (mon_wr_row),
    .wr_data        (mon_wr_data),
    .wr_mask        (mon_wr_mask),
    .wr_source      (mon_wr_source),
    .itp_hit        (itp_hit),
    .itp_target     (itp_target),
    .meta_seen      (mon_record_wr_en),
    .meta_valid     (mon_record_wr_valid),
    .meta           (mon_record_wr_data[225:0])
);

// The retire is read in its own cycle, and its training is seen at t3 without handle or record
bind hc_itp_top hc_chk_itp_records #(
    .TRAIN_FIELDS(1'b0)
) u_chk_itp_records (
    .clk               (clk),
    .rst_n             (rst_n),
    .record_wr_en      (mon_record_wr_en),
    .record_wr_handle  (mon_record_wr_handle),
    .record_wr_valid   (mon_record_wr_valid),
    .record_wr_data    (mon_record_wr_data),
    .read_valid_t1     (itp_rt_valid && itp_ready),
    .read_tid_t1       (itp_rt_tid),
    .read_handle_t1    (itp_rt_handle),
    .train_valid_t3    (mon_train_valid),
    .train_rec_valid_t3(mon_train_rec_valid),
    .train_tid_t3      (2'd0),
    .train_handle_t3   (6'd0),
    .train_record_t3   (274'd0)
);

bind hc_itp_top hc_chk_itp_writes #(
    .COUNTS    (1'b0),
    .SYNC_RESET(1'b1),
    .STATE_SEEN(1'b0)
) u_chk_itp_writes (
    .clk           (clk),
    .rst_n         (rst_n),
    .sweep_due     (itp_ready),
    .wr_en         (mon_wr_en),
    .wr_row        (mon_wr_row),
    .wr_data       (mon_wr_data),
    .wr_mask       (mon_wr_mask),
    .wr_source     (mon_wr_source),
    .init_busy     (mon_init_busy),
    .age_busy      (mon_age_busy),
    .pkt_enqueue   (mon_pkt_enqueue),
    .pkt_drop      (mon_pkt_drop),
    .init_row      (9'd0),
    .packet_t4     (5'd0),
    .age_pointer   (45'd0),
    .age_done      (5'd0),
    .sweep_priority(5'd0),
    .buffer_count  (3'd0),
    .buffer_head   (2'd0),
    .buffer_tail   (2'd0),
    .buffer_pending(20'd0)
);

// Tables that are not written by the aging sweep are bypassed with the written entry
bind hc_itp_pred hc_chk_itp_lookup u_chk_itp_lookup (
    .clk(clk),
    .rst_n(rst_n),
    .lookup_valid_i1(lookup_valid_i1),
    .lookup_tid_i1(lookup_tid_i1),
    .lookup_rows_i1(rd_row_i1),
    .lookup_tags_i1(rd_tag_i1),
    .ctrl_en_i1(ctrl_en),
    .wr_en(wr_en),
    .wr_row(wr_row),
    .wr_data(wr_data),
    .wr_mask(wr_mask),
    .wr_source({
      1'b0, wr_age[4], 1'b0, wr_age[3], 1'b0, wr_age[2], 1'b0, wr_age[1], 1'b0, wr_age[0]
    }),
    .itp_hit(itp_hit),
    .itp_target(itp_target),
    .meta_seen(1'b1),
    .meta_valid(lookup_valid_i3),
    .meta(lookup_meta_i3)
);

bind hc_itp_rec hc_chk_itp_records u_chk_itp_records (
    .clk               (clk),
    .rst_n             (rst_n),
    .record_wr_en      (al_valid),
    .record_wr_handle  (al_handle),
    .record_wr_valid   (lookup_valid_i3),
    .record_wr_data    ({al_ind, al_target, lookup_meta_i3}),
    .read_valid_t1     (rt_valid_t1),
    .read_tid_t1       (rt_tid_t1),
    .read_handle_t1    (rt_handle_t1),
    .train_valid_t3    (train_valid_t3),
    .train_rec_valid_t3(train_rec_valid_t3),
    .train_tid_t3      (train_tid_t3),
    .train_handle_t3   (train_handle_t3),
    .train_record_t3   (train_record_t3)
);

// An aging write that is also flagged as an initialization write shows as source 3
bind hc_itp_upd hc_chk_itp_writes u_chk_itp_writes (
    .clk(clk),
    .rst_n(rst_n),
    .sweep_due(1'b1),
    .wr_en(wr_en),
    .wr_row(wr_row),
    .wr_data(wr_data),
    .wr_mask(wr_mask),
    .wr_source({
      wr_init,
      wr_age[4],
      wr_init,
      wr_age[3],
      wr_init,
      wr_age[2],
      wr_init,
      wr_age[1],
      wr_init,
      wr_age[0]
    }),
    .init_busy(init_busy),
    .age_busy(age_busy),
    .pkt_enqueue(pkt_enqueue_t4),
    .pkt_drop(pkt_drop_t4),
    .init_row(init_row),
    .packet_t4(pkt_write_t4),
    .age_pointer(u_age.row_pointer),
    .age_done(u_age.table_done),
    .sweep_priority(u_wbuf.sweep_priority),
    .buffer_count(u_wbuf.count_q),
    .buffer_head(u_wbuf.head_ptr),
    .buffer_tail(u_wbuf.tail_ptr),
    .buffer_pending(u_wbuf.pending)
);

bind hc_itp_upd hc_chk_itp_train u_chk_itp_train (
    .clk               (clk),
    .rst_n             (rst_n),
    .train_valid_t3    (train_valid_t3),
    .train_tid_t3      (train_tid_t3),
    .train_rec_valid_t3(train_rec_valid_t3),
    .train_record_t3   (train_record_t3),
    .oc_ind            (oc_ind),
    .oc_misp           (oc_misp),
    .oc_target         (oc_target),
    .ctrl_age_en       (ctrl_age_en),
    .init_busy         (init_busy),
    .age_busy          (age_busy),
    .lfsr              (lfsr),
    .stat_valid_t3     (stat_valid_t3),
    .stat_tid_t3       (stat_tid_t3),
    .stat_ind_t3       (stat_ind_t3),
    .stat_misp_t3      (stat_misp_t3),
    .stat_no_record_t3 (stat_no_record_t3),
    .stat_alloc_t3     (stat_alloc_t3),
    .stat_alloc_fail_t3(stat_alloc_fail_t3),
    .pkt_enqueue_t4    (pkt_enqueue_t4),
    .pkt_drop_t4       (pkt_drop_t4)
);
