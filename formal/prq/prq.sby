[tasks]
flow
data

[options]
flow: mode prove
data: mode prove
data: depth 4
timeout 300

[engines]
flow: abc pdr
data: smtbmc yices

[script]
read_slang --top lgn_prq_formal lgn_pkg.sv lgn_stream_if.sv lgn_mem_wr_if.sv lgn_perf_if.sv lgn_sync_status_if.sv lgn_prq_port_if.sv lgn_prq_path_if.sv lgn_prgr_if.sv lgn_pq_csr_if.sv lgn_fifo.sv lgn_rr_arb.sv lgn_prq_pkg.sv lgn_prq_rsp_buf.sv lgn_prq_ring.sv lgn_prq.sv lgn_prq_formal.sv
cutpoint w:u_dut.u_ring.free_q
prep -top lgn_prq_formal
flow: chformal -assert -remove c:a_watch_answer c:a_watch_record c:h_* c:*.h_*
data: chformal -assert -assert2assume c:a_one_in_path c:a_watch_alone c:a_watch_buffer c:a_watch_drop c:a_watch_end c:a_watch_flight c:a_watch_held c:a_watch_no_outcome c:a_watch_order c:a_watch_recorded c:*.a_release_reserved c:*.a_rsp_push_room c:*.a_rsp_room

[files]
../../rtl/lgn_pkg.sv
../../rtl/if/lgn_stream_if.sv
../../rtl/if/lgn_mem_wr_if.sv
../../rtl/if/lgn_perf_if.sv
../../rtl/if/lgn_sync_status_if.sv
../../rtl/if/lgn_prq_port_if.sv
../../rtl/if/lgn_prq_path_if.sv
../../rtl/if/lgn_prgr_if.sv
../../rtl/if/lgn_pq_csr_if.sv
../../rtl/common/lgn_fifo.sv
../../rtl/common/lgn_rr_arb.sv
../../rtl/prq/lgn_prq_pkg.sv
../../rtl/prq/lgn_prq_rsp_buf.sv
../../rtl/prq/lgn_prq_ring.sv
../../rtl/prq/lgn_prq.sv
lgn_prq_formal.sv
