[tasks]
sync
resume
prgr
pin
pin_cover

[options]
~pin_cover: mode prove
pin_cover: mode cover
pin_cover: depth 24

[engines]
~pin_cover: abc pdr
pin_cover: smtbmc yices

[script]
read_slang --top lgn_cmdq_formal lgn_pkg.sv lgn_cmdq_pkg.sv lgn_cq_csr_if.sv lgn_mem_rd_if.sv lgn_mem_wr_if.sv lgn_stream_if.sv lgn_flow_if.sv lgn_sync_status_if.sv lgn_prgr_if.sv lgn_fifo.sv lgn_cmdq_fetch.sv lgn_cmdq.sv lgn_cmdq_formal.sv
cutpoint w:u_dut.head_valid w:u_dut.head_cmd w:u_dut.head_fetch_err w:u_dut.head_legal w:u_dut.head_marked w:u_dut.ahead_valid w:u_dut.ahead_marker w:u_dut.buffered w:u_dut.reading w:u_dut.prgr_ahead_valid w:u_dut.prgr_ahead
prep -top lgn_cmdq_formal
sync: chformal -assert -remove c:a_pin_* c:a_resume_* c:a_ahead_served c:a_one_write c:a_one_pin c:a_one_inval c:a_retire_head c:a_run_in_ring c:a_ring_flushed c:a_prgr_*
resume: chformal -assert -remove c:a_pin_* c:a_sync_* c:a_flip_step c:a_msi_* c:a_one_step c:a_prgr_*
pin_cover: delete t:$check r:FLAVOR=assert %i
~pin_cover: delete t:$check r:FLAVOR=cover %i
pin: chformal -assert -remove c:a_resume_* c:a_ahead_served c:a_one_write c:a_one_inval c:a_retire_head c:a_run_in_ring c:a_ring_flushed c:a_sync_* c:a_flip_step c:a_msi_* c:a_one_step c:a_prgr_*
prgr: chformal -assert -remove c:a_pin_* c:a_resume_* c:a_ahead_served c:a_one_write c:a_one_pin c:a_one_inval c:a_retire_head c:a_run_in_ring c:a_ring_flushed c:a_sync_* c:a_flip_step c:a_msi_* c:a_one_step

[files]
../../rtl/lgn_pkg.sv
../../rtl/cmdq/lgn_cmdq_pkg.sv
../../rtl/if/lgn_cq_csr_if.sv
../../rtl/if/lgn_mem_rd_if.sv
../../rtl/if/lgn_mem_wr_if.sv
../../rtl/if/lgn_stream_if.sv
../../rtl/if/lgn_flow_if.sv
../../rtl/if/lgn_sync_status_if.sv
../../rtl/if/lgn_prgr_if.sv
../../rtl/common/lgn_fifo.sv
../../rtl/cmdq/lgn_cmdq_fetch.sv
../../rtl/cmdq/lgn_cmdq.sv
lgn_cmdq_formal.sv
