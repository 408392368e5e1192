bind lgn_main_tlb lgn_main_tlb_formal_chk #(
    .SP_ENTRIES(SP_ENTRIES)
) u_formal_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .rsp_valid      (rsp_out.valid),
    .rsp            (rsp_out.data),
    .inval_valid    (inval_out.valid),
    .inval          (inval_out.data),
    .fill_valid     (fill_in.valid),
    .fill           (fill_in.data.entry),
    .request_in     (op_fire && in_op.kind == POP_REQ && !in_op.req.pin),
    .credit_valid   (credit_out.valid),
    .walk_valid     (walk_out.valid),
    .walk_pin       (walk_out.data.req.pin),
    .probe_busy     (probe_valid_q != '0),
    .rsp_held       (!rsp_empty),
    .set_fill       (u_sets.fill_i),
    .set_fill_pinned(u_sets.fill_base_pinned[u_sets.fill_way]),
    .sp_fill        (u_superpage.fill_i && u_superpage.grant_valid),
    .sp_pinned      (u_superpage.pinned_q),
    .sp_victim      (u_superpage.grant)
);
