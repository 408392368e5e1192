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
rtl/if/lgn_prq_path_if.sv
rtl/if/lgn_cq_csr_if.sv
rtl/if/lgn_fq_csr_if.sv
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
rtl/common/lgn_fifo_chk.sv
rtl/common/lgn_skid_chk.sv
rtl/common/lgn_rr_arb_chk.sv
rtl/common/lgn_common_bind.sv
rtl/common/lgn_fifo_formal_chk.sv
rtl/common/lgn_skid_formal_chk.sv
rtl/common/lgn_rr_arb_formal_chk.sv
-f rtl/xreq_arb/xreq_arb.f
-f rtl/xreq_arb/xreq_arb_chk.f
dv/unit/xreq_arb/lgn_xreq_arb_tb.sv
