[tasks]
stage
gone

[options]
timeout 900
stage: mode prove
gone: mode bmc
gone: depth 13

[engines]
stage: abc pdr
gone: abc bmc3

[script]
stage: read_slang --top lgn_main_tlb_formal lgn_pkg.sv lgn_stream_if.sv lgn_flow_if.sv lgn_sync_status_if.sv lgn_perf_if.sv lgn_sram_sp.sv lgn_fifo.sv lgn_rr_arb.sv lgn_main_tlb_pkg.sv lgn_main_tlb_sets.sv lgn_main_tlb_superpage.sv lgn_main_tlb_inval.sv lgn_main_tlb_fill_queue.sv lgn_main_tlb.sv lgn_main_tlb_formal.sv
gone: read_slang --top lgn_main_tlb_formal -G TLB_SETS=2 -D SMALL_ALPHABET lgn_pkg.sv lgn_stream_if.sv lgn_flow_if.sv lgn_sync_status_if.sv lgn_perf_if.sv lgn_sram_sp.sv lgn_fifo.sv lgn_rr_arb.sv lgn_main_tlb_pkg.sv lgn_main_tlb_sets.sv lgn_main_tlb_superpage.sv lgn_main_tlb_inval.sv lgn_main_tlb_fill_queue.sv lgn_main_tlb.sv lgn_main_tlb_formal.sv
prep -top lgn_main_tlb_formal
memory_map
opt -fast
stage: chformal -assert -remove c:a_covered_gone
gone: chformal -assert -remove c:a_inval_alone c:a_pin_kept c:a_sp_pin_kept c:a_credit_owed c:a_credit_held c:a_walk_credit

[files]
../../rtl/lgn_pkg.sv
../../rtl/if/lgn_stream_if.sv
../../rtl/if/lgn_flow_if.sv
../../rtl/if/lgn_sync_status_if.sv
../../rtl/if/lgn_perf_if.sv
../../rtl/common/lgn_sram_sp.sv
../../rtl/common/lgn_fifo.sv
../../rtl/common/lgn_rr_arb.sv
../../rtl/main_tlb/lgn_main_tlb_pkg.sv
../../rtl/main_tlb/lgn_main_tlb_sets.sv
../../rtl/main_tlb/lgn_main_tlb_superpage.sv
../../rtl/main_tlb/lgn_main_tlb_inval.sv
../../rtl/main_tlb/lgn_main_tlb_fill_queue.sv
../../rtl/main_tlb/lgn_main_tlb.sv
lgn_main_tlb_formal.sv
