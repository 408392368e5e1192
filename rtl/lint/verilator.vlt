`verilator_config
// every waiver names the rule, the file and lines, and carries its reason in a comment on its line
// APB: the register map is word-aligned and PPROT does not select any behaviour
lint_off -rule UNUSEDSIGNAL -file "rtl/if/lgn_apb_if.sv" -match "*'pprot'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/if/lgn_apb_if.sv" -match "*'paddr'[1:0]*"
// the shared AXI interface carries QoS, region and user, which the walker port does not have, and AWATOP, which the downstream ports do not have
lint_off -rule UNUSEDSIGNAL -file "rtl/if/lgn_axi_if.sv" -match "*'aw_qos'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/if/lgn_axi_if.sv" -match "*'aw_region'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/if/lgn_axi_if.sv" -match "*'aw_user'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/if/lgn_axi_if.sv" -match "*'aw_atop'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/if/lgn_axi_if.sv" -match "*'ar_qos'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/if/lgn_axi_if.sv" -match "*'ar_region'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/if/lgn_axi_if.sv" -match "*'ar_user'*"
// RUSER and BUSER carry the page-request hint upstream only, so the downstream and walker ports leave them unread
lint_off -rule UNUSEDSIGNAL -file "rtl/if/lgn_axi_if.sv" -match "*'r_user'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/if/lgn_axi_if.sv" -match "*'b_user'*"
// package constants that only the testbenches use
lint_off -rule UNUSEDPARAM -file "rtl/lgn_pkg.sv" -match "*'MEM_RD_BEATS'*"
lint_off -rule UNUSEDPARAM -file "rtl/lgn_pkg.sv" -match "*'AXI_RESP_OKAY'*"
lint_off -rule UNUSEDPARAM -file "rtl/lgn_pkg.sv" -match "*'WALK_MAX_READS'*"
// unit size parameters take the name and default of the package constant that they override, so that the body reads the parameter
lint_off -rule VARHIDDEN -file "rtl/*" -match "*upper scope: 'UTLB_ENTRIES'"
lint_off -rule VARHIDDEN -file "rtl/*" -match "*upper scope: 'MB_DEPTH'"
lint_off -rule VARHIDDEN -file "rtl/*" -match "*upper scope: 'MB_IDX_W'"
lint_off -rule VARHIDDEN -file "rtl/*" -match "*upper scope: 'DS_OUTSTANDING'"
lint_off -rule VARHIDDEN -file "rtl/*" -match "*upper scope: 'CTX_ENTRIES'"
lint_off -rule VARHIDDEN -file "rtl/*" -match "*upper scope: 'CTX_IDX_W'"
lint_off -rule VARHIDDEN -file "rtl/*" -match "*upper scope: 'CTX_MB_DEPTH'"
lint_off -rule VARHIDDEN -file "rtl/*" -match "*upper scope: 'TLB_SETS'"
lint_off -rule VARHIDDEN -file "rtl/*" -match "*upper scope: 'TLB_SET_W'"
lint_off -rule VARHIDDEN -file "rtl/*" -match "*upper scope: 'SP_ENTRIES'"
lint_off -rule VARHIDDEN -file "rtl/*" -match "*upper scope: 'TLB_FILLQ_DEPTH'"
lint_off -rule VARHIDDEN -file "rtl/*" -match "*upper scope: 'WC_ENTRIES'"
lint_off -rule VARHIDDEN -file "rtl/*" -match "*upper scope: 'WALK_SLOTS'"
lint_off -rule VARHIDDEN -file "rtl/*" -match "*upper scope: 'WALK_SLOT_W'"
lint_off -rule VARHIDDEN -file "rtl/*" -match "*upper scope: 'WALK_QUEUE_DEPTH'"
// the proof checkers take whole records and compare only their tags, keys, states and stale flags
lint_off -rule UNUSEDSIGNAL -file "rtl/ptw/lgn_ptw_formal_chk.sv" -match "*Bits of*"
lint_off -rule UNUSEDSIGNAL -file "rtl/ctx_cache/lgn_ctx_cache_formal_chk.sv" -match "*Bits of*"
lint_off -rule UNUSEDSIGNAL -file "rtl/main_tlb/lgn_main_tlb_formal_chk.sv" -match "*Bits of*"
// the look-ahead's own slot of an early PRGR is read by the checker and the proofs, the offer marks its registered copy
lint_off -rule UNUSEDSIGNAL -file "rtl/cmdq/lgn_cmdq_fetch.sv" -match "*'prgr_slot'*"
