[tasks]
stage full_size
pin full_size
pin_count full_size
update full_size
gone_state gone_small gone_prove
gone_queues gone_small gone_prove
gone_array gone_small gone_prove
gone gone_small gone_prove
gone_cover gone_small

[options]
timeout 900
stage: mode prove
pin: mode prove
pin_count: mode prove
pin_count: depth 3
update: mode prove
gone_prove: mode prove
gone_prove: depth 2
gone_cover: mode cover
gone_cover: depth 24

[engines]
stage: abc pdr
pin: abc pdr
pin_count: smtbmc yices
update: abc pdr
gone_prove: smtbmc boolector
gone_cover: smtbmc boolector

[script]
full_size: read_slang --top lgn_main_tlb_formal lgn_pkg.sv lgn_stream_if.sv lgn_flow_if.sv lgn_sync_status_if.sv lgn_perf_if.sv lgn_sram_sp.sv lgn_fifo.sv lgn_rr_arb.sv lgn_main_tlb_pkg.sv lgn_main_tlb_sets.sv lgn_main_tlb_superpage.sv lgn_main_tlb_inval.sv lgn_main_tlb_fill_queue.sv lgn_main_tlb_pin_report.sv lgn_main_tlb_update.sv lgn_main_tlb.sv lgn_main_tlb_formal.sv
gone_small: read_slang --top lgn_main_tlb_formal -G TLB_SETS=2 -D SMALL_ALPHABET lgn_pkg.sv lgn_stream_if.sv lgn_flow_if.sv lgn_sync_status_if.sv lgn_perf_if.sv lgn_sram_sp.sv lgn_fifo.sv lgn_rr_arb.sv lgn_main_tlb_pkg.sv lgn_main_tlb_sets.sv lgn_main_tlb_superpage.sv lgn_main_tlb_inval.sv lgn_main_tlb_fill_queue.sv lgn_main_tlb_pin_report.sv lgn_main_tlb_update.sv lgn_main_tlb.sv lgn_main_tlb_formal.sv
prep -top lgn_main_tlb_formal
memory_map
opt -fast
stage: chformal -assert -remove c:a_covered_gone c:a_gone_* c:a_update_* c:a_pin_* c:a_sp_pin_kept
pin: chformal -assert -remove c:a_covered_gone c:a_gone_* c:a_update_* c:a_credit_* c:a_walk_credit c:a_inval_alone c:a_victim_* c:a_page_req_* c:a_pin_read c:a_pin_count c:a_pin_ways c:a_pin_superpages
pin_count: chformal -assert -remove c:a_covered_gone c:a_gone_* c:a_update_* c:a_credit_* c:a_walk_credit c:a_inval_alone c:a_page_req_* c:a_pin_kept c:a_sp_pin_kept c:a_pin_replace c:a_pin_sp_replace c:a_pin_fill_*
pin_count: chformal -assert2assume c:a_victim_state c:a_victim_set_copy
update: chformal -assert -remove c:a_covered_gone c:a_gone_* c:a_pin_* c:a_sp_pin_kept c:a_credit_* c:a_walk_credit c:a_inval_alone c:a_victim_* c:a_page_req_*
gone_small: chformal -assert -remove c:a_pin_* c:a_sp_pin_kept c:a_credit_owed c:a_credit_held c:a_walk_credit c:a_update_* c:a_page_req_*
gone_state: chformal -assert -remove c:a_covered_gone c:a_gone_array c:a_gone_rsp_buffer c:a_gone_fill_queue c:a_gone_superpage
gone_queues: chformal -assert -remove c:a_covered_gone c:a_gone_array c:a_gone_rsp_buffer
gone_queues: chformal -assert2assume c:a_gone_home c:a_gone_read c:a_gone_scan c:a_gone_inval_stage c:a_gone_resolved c:a_gone_probe_slots c:a_gone_fill_home c:a_gone_rsp_count c:a_inval_alone c:a_victim_state c:a_victim_set_copy
gone_array: chformal -assert -remove c:a_covered_gone c:a_gone_rsp_buffer
gone_array: chformal -assert2assume c:a_gone_home c:a_gone_read c:a_gone_scan c:a_gone_inval_stage c:a_gone_resolved c:a_gone_probe_slots c:a_gone_fill_home c:a_gone_rsp_count c:a_inval_alone c:a_gone_fill_queue c:a_gone_superpage c:a_victim_state c:a_victim_set_copy
gone: chformal -assert2assume c:a_gone_home c:a_gone_read c:a_gone_scan c:a_gone_inval_stage c:a_gone_resolved c:a_gone_probe_slots c:a_gone_fill_home c:a_gone_rsp_count c:a_inval_alone c:a_gone_fill_queue c:a_gone_superpage c:a_gone_array c:a_victim_state c:a_victim_set_copy
gone_cover: chformal -assert -remove c:*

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
../../rtl/main_tlb/lgn_main_tlb_pin_report.sv
../../rtl/main_tlb/lgn_main_tlb_update.sv
../../rtl/main_tlb/lgn_main_tlb.sv
lgn_main_tlb_formal.sv
