bind lgn_walk_cache lgn_walk_cache_chk #(
    .WC_ENTRIES(WC_ENTRIES)
) u_walk_cache_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .lookup_valid   (wc.lookup_valid),
    .result_valid   (result_valid),
    .inval_valid    (inval_valid),
    .inval_scope    (inval.scope),
    .inval_vmid     (inval.vmid),
    .fill_valid     (wc.fill_valid),
    .fill_vmid      (wc.fill_vmid),
    .fill_s1_valid  (fill_s1_valid),
    .fill_s2_valid  (fill_s2_valid),
    .fill_page_valid(fill_page_valid),
    .s1_victim      (s1_victim),
    .s2_victim      (s2_victim),
    .page_victim    (page_victim),
    .s1_valid       (s1_valid),
    .s2_valid       (s2_valid),
    .page_valid     (page_valid),
    .s1_same        (s1_same),
    .s2_same        (s2_same),
    .page_same      (page_same)
);
