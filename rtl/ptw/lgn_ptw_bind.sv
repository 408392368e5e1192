bind lgn_ptw lgn_ptw_chk #(
    .WALK_SLOTS(WALK_SLOTS)
) u_ptw_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .inval       (inval),
    .rsp_valid   (rsp_out.valid),
    .rsp_ready   (rsp_out.ready),
    .rsp_data    (rsp_out.data),
    .fill_valid  (fill_out.valid),
    .fill_data   (fill_out.data),
    .rd_valid    (read_valid),
    .rd_ready    (mem_rd.req_ready),
    .rd_addr     (mem_rd.req_addr),
    .rd_tag      (mem_rd.req_tag),
    .rd_rsp_valid(mem_rd.rsp_valid),
    .rd_rsp_tag  (mem_rd.rsp_tag),
    .pte_valid   (pte_valid),
    .pte_hit     (pte_hit),
    .wr_valid    (update_valid),
    .wr_ready    (mem_wr.req_ready),
    .wr_addr     (mem_wr.req_addr),
    .wr_tag      (mem_wr.req_tag),
    .wr_compare  (mem_wr.req_data[0]),
    .wr_swap     (mem_wr.req_data[1]),
    .wr_rsp_valid(mem_wr.rsp_valid),
    .wr_rsp_tag  (mem_wr.rsp_tag),
    .result_valid(wc.result_valid),
    .result_slot (wc.result_slot),
    .lookup_valid(lookup_valid),
    .slot_state  (slot_state),
    .waiter_count(waiter_count),
    .attach      (attach),
    .allocate    (allocate),
    .head_valid  (head_valid),
    .walk_valid  (walk_in.valid),
    .walk_mode   (walk_in.data.ctx.mode),
    .busy        (busy_o),
    .ptw_stale   (sync.ptw_stale)
);

bind lgn_ptw_queue lgn_ptw_queue_chk #(
    .WALK_QUEUE_DEPTH(WALK_QUEUE_DEPTH)
) u_queue_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .write      (write),
    .read       (read),
    .bypass     (bypass),
    .count      (count),
    .stale_count(stale_count),
    .head_valid (head_valid),
    .head_take  (head_take_i)
);

bind lgn_ptw lgn_ptw_cover u_cover (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .table_guest_fault(rsp_out.valid && rsp_out.ready && rsp_out.data.s1_table &&
                       rsp_out.data.cause == lgn_pkg::CAUSE_GUEST_PAGE_FAULT),
    .update_error(mem_wr.rsp_valid && mem_wr.rsp_err),
    .s1_misaligned(pte_valid && !pte_err && !u_step.stage2 && !u_step.format_fault &&
                   u_step.misaligned),
    .s2_misaligned(pte_valid && !pte_err && u_step.stage2 && !u_step.format_fault &&
                   u_step.misaligned),
    .pin_on_demand(attach && head.req.pin && (attach_one & slot_pin) == '0)
);
