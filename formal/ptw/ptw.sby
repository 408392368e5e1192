[tasks]
steps
reads
slots
reads_cover

[options]
~reads_cover: mode prove
reads_cover: mode cover
reads_cover: depth 155
reads_cover: skip 140
timeout 2400

[engines]
~reads_cover: abc pdr
reads_cover: smtbmc yices

[script]
steps: read_slang --top lgn_ptw_formal -G SLOTS=2 -G QUEUE_DEPTH=2 -G STEP_FREE=0 lgn_pkg.sv lgn_ptw_pkg.sv lgn_stream_if.sv lgn_flow_if.sv lgn_mem_rd_if.sv lgn_mem_wr_if.sv lgn_perf_if.sv lgn_sync_status_if.sv lgn_wc_if.sv lgn_sram_sp.sv lgn_rr_arb.sv lgn_ptw_queue.sv lgn_ptw_step.sv lgn_ptw_respond.sv lgn_ptw.sv lgn_ptw_formal.sv
reads: read_slang --top lgn_ptw_formal -G SLOTS=2 -G QUEUE_DEPTH=2 -G STEP_FREE=0 lgn_pkg.sv lgn_ptw_pkg.sv lgn_stream_if.sv lgn_flow_if.sv lgn_mem_rd_if.sv lgn_mem_wr_if.sv lgn_perf_if.sv lgn_sync_status_if.sv lgn_wc_if.sv lgn_sram_sp.sv lgn_rr_arb.sv lgn_ptw_queue.sv lgn_ptw_step.sv lgn_ptw_respond.sv lgn_ptw.sv lgn_ptw_formal.sv
slots: read_slang --top lgn_ptw_formal -G SLOTS=2 -G QUEUE_DEPTH=2 -G STEP_FREE=1 -G QUEUE_FREE=1 lgn_pkg.sv lgn_ptw_pkg.sv lgn_stream_if.sv lgn_flow_if.sv lgn_mem_rd_if.sv lgn_mem_wr_if.sv lgn_perf_if.sv lgn_sync_status_if.sv lgn_wc_if.sv lgn_sram_sp.sv lgn_rr_arb.sv lgn_ptw_queue.sv lgn_ptw_step.sv lgn_ptw_respond.sv lgn_ptw.sv lgn_ptw_formal.sv
reads_cover: read_slang --top lgn_ptw_formal -G SLOTS=2 -G QUEUE_DEPTH=2 -G STEP_FREE=0 -G COVER=1 lgn_pkg.sv lgn_ptw_pkg.sv lgn_stream_if.sv lgn_flow_if.sv lgn_mem_rd_if.sv lgn_mem_wr_if.sv lgn_perf_if.sv lgn_sync_status_if.sv lgn_wc_if.sv lgn_sram_sp.sv lgn_rr_arb.sv lgn_ptw_queue.sv lgn_ptw_step.sv lgn_ptw_respond.sv lgn_ptw.sv lgn_ptw_formal.sv
prep -top lgn_ptw_formal
memory_map
steps: delete t:$check r:FLAVOR=assert %i c:*_kept c:*_waiting %u %d
reads: delete t:$check r:FLAVOR=assert %i c:*a_read_bound* c:*_kept c:*_waiting %u %u %d
reads: chformal -assert2assume c:*_kept c:*_waiting
slots: cutpoint w:u_dut.stepped w:u_dut.looked_up w:u_dut.updated w:u_dut.head_valid w:u_dut.head w:u_dut.queue_stale w:u_dut.queue_busy
slots: delete c:*a_read_bound*
reads_cover: delete t:$check r:FLAVOR=assert %i

[files]
../../rtl/lgn_pkg.sv
../../rtl/ptw/lgn_ptw_pkg.sv
../../rtl/if/lgn_stream_if.sv
../../rtl/if/lgn_flow_if.sv
../../rtl/if/lgn_mem_rd_if.sv
../../rtl/if/lgn_mem_wr_if.sv
../../rtl/if/lgn_perf_if.sv
../../rtl/if/lgn_sync_status_if.sv
../../rtl/if/lgn_wc_if.sv
../../rtl/common/lgn_sram_sp.sv
../../rtl/common/lgn_rr_arb.sv
../../rtl/ptw/lgn_ptw_queue.sv
../../rtl/ptw/lgn_ptw_step.sv
../../rtl/ptw/lgn_ptw_respond.sv
../../rtl/ptw/lgn_ptw.sv
lgn_ptw_formal.sv
