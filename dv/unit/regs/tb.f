+incdir+dv/unit/regs
rtl/lgn_pkg.sv
rtl/if/lgn_axi_if.sv
rtl/if/lgn_apb_if.sv
rtl/if/lgn_stream_if.sv
rtl/if/lgn_flow_if.sv
rtl/if/lgn_xreq_if.sv
rtl/if/lgn_tbu_ctl_if.sv
rtl/if/lgn_mem_rd_if.sv
rtl/if/lgn_mem_wr_if.sv
rtl/if/lgn_fault_if.sv
rtl/if/lgn_cq_csr_if.sv
rtl/if/lgn_fq_csr_if.sv
rtl/if/lgn_pq_csr_if.sv
rtl/if/lgn_cfg_if.sv
rtl/if/lgn_perf_if.sv
rtl/if/lgn_sync_status_if.sv
rtl/if/lgn_wc_if.sv
rtl/common/lgn_sram_sp.sv
rtl/common/lgn_clock_gate.sv
rtl/common/lgn_sync.sv
rtl/common/lgn_fifo.sv
rtl/common/lgn_skid.sv
rtl/common/lgn_rr_arb.sv
-f rtl/regs/regs.f
-f rtl/regs/regs_chk.f
dv/unit/regs/lgn_regs_tb.sv
