rtl/lgn_pkg.sv
rtl/if/lgn_stream_if.sv
rtl/if/lgn_mem_wr_if.sv
rtl/if/lgn_perf_if.sv
rtl/if/lgn_sync_status_if.sv
rtl/if/lgn_prq_port_if.sv
rtl/if/lgn_prq_path_if.sv
rtl/if/lgn_prgr_if.sv
rtl/if/lgn_pq_csr_if.sv
rtl/common/lgn_fifo.sv
rtl/common/lgn_rr_arb.sv
rtl/common/lgn_skid.sv
rtl/common/lgn_fifo_chk.sv
rtl/common/lgn_rr_arb_chk.sv
rtl/common/lgn_skid_chk.sv
rtl/common/lgn_common_bind.sv
-f rtl/prq/prq.f
-f rtl/prq/prq_chk.f
dv/unit/prq/lgn_prq_tb.sv
