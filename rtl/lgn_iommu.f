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
rtl/if/lgn_cfg_if.sv
rtl/if/lgn_perf_if.sv
rtl/if/lgn_sync_status_if.sv
rtl/if/lgn_wc_if.sv
rtl/if/lgn_prq_port_if.sv
rtl/if/lgn_prq_path_if.sv
rtl/if/lgn_prgr_if.sv
rtl/if/lgn_pq_csr_if.sv
rtl/common/lgn_sram_sp.sv
rtl/common/lgn_clock_gate.sv
rtl/common/lgn_sync.sv
rtl/common/lgn_fifo.sv
rtl/common/lgn_skid.sv
rtl/common/lgn_rr_arb.sv
-f rtl/tbu/tbu.f
-f rtl/xreq_arb/xreq_arb.f
-f rtl/ctx_cache/ctx_cache.f
-f rtl/main_tlb/main_tlb.f
-f rtl/walk_cache/walk_cache.f
-f rtl/ptw/ptw.f
-f rtl/mem_if/mem_if.f
-f rtl/cmdq/cmdq.f
-f rtl/fltq/fltq.f
-f rtl/regs/regs.f
-f rtl/pwr_ctrl/pwr_ctrl.f
-f rtl/prq/prq.f
rtl/lgn_iommu.sv
