bind lgn_tbu lgn_tbu_chk #(
    .DS_OUTSTANDING(DS_OUTSTANDING)
) u_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .dn_ar_valid   (dn.ar_valid),
    .dn_ar_ready   (dn.ar_ready),
    .dn_ar_addr    (dn.ar_addr[lgn_pkg::PA_W-1:0]),
    .dn_ar_id      (dn.ar_id),
    .dn_aw_valid   (dn.aw_valid),
    .dn_aw_ready   (dn.aw_ready),
    .dn_aw_addr    (dn.aw_addr[lgn_pkg::PA_W-1:0]),
    .dn_aw_id      (dn.aw_id),
    .dn_w_valid    (dn.w_valid),
    .dn_w_ready    (dn.w_ready),
    .dn_w_last     (dn.w_last),
    .up_r_valid    (up.r_valid),
    .up_r_ready    (up.r_ready),
    .up_r_id       (up.r_id),
    .up_r_last     (up.r_last),
    .up_b_valid    (up.b_valid),
    .up_b_ready    (up.b_ready),
    .up_b_id       (up.b_id),
    .up_b_resp     (up.b_resp),
    .req_valid     (xreq.req_valid),
    .req_ready     (xreq.req_ready),
    .req           (xreq.req),
    .rsp_valid     (xreq.rsp_valid),
    .rsp_kind      (xreq.rsp.kind),
    .rsp_slot      (xreq.rsp.slot),
    .epoch_count   (u_order.u_epoch.count_q),
    .table_valid   (u_order.valid_q),
    .aw_order_full (u_downstream.order_full),
    .aw_order_empty(u_downstream.order_empty),
    .aw_order_push (up.aw_valid && up.aw_ready),
    .aw_order_pop  (up.w_valid && up.w_ready && up.w_last),
    .stalled       (ctl.stalled),
    .idle          (ctl.idle)
);

bind lgn_tbu_order lgn_tbu_order_reset_chk #(
    .TBL_DEPTH(TBL_DEPTH)
) u_reset_chk (.*);

bind lgn_tbu lgn_tbu_late_chk #(
    .DS_OUTSTANDING(DS_OUTSTANDING),
    .UTLB_ENTRIES  (UTLB_ENTRIES),
    .CTX_SLOTS     (UTLB_CTX_SLOTS)
) u_late_chk (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .table_valid       (u_order.valid_q),
    .table_state       (u_order.state_q),
    .late_pending      (u_order.late_q),
    .late_index        (u_order.staged_index_q),
    .late_hit          (u_order.late_hit_i),
    .late_fast         (u_order.late_fast_q),
    .issued            (u_order.issued),
    .flip              (u_order.flip),
    .chosen            (u_order.issue_now),
    .fast_load         (u_order.fast_load),
    .same_id           (u_order.same_id),
    .late_fire         (late_fire),
    .alloc_gnt         (alloc_gnt[1:0]),
    .match             (match[1:0]),
    .match_slot        (match_slot[0:1]),
    .answer            (answer),
    .rsp_slot          (xreq.rsp.slot),
    .filter_load_hit   (u_utlb.load_from_hit),
    .inval_valid       (u_utlb.inval_valid_i),
    .utlb_valid        (u_utlb.valid_q),
    .utlb_slot         (u_utlb.slot_q),
    .port_match        (u_utlb.port_match),
    .fill_valid        (u_utlb.fill_valid_i),
    .fill_slot         (u_utlb.fill_slot),
    .first_free        (u_utlb.first_free)
);
