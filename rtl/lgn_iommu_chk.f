rtl/common/lgn_fifo_chk.sv
rtl/common/lgn_skid_chk.sv
rtl/common/lgn_rr_arb_chk.sv
rtl/common/lgn_common_bind.sv
rtl/common/lgn_fifo_formal_chk.sv
rtl/common/lgn_skid_formal_chk.sv
rtl/common/lgn_rr_arb_formal_chk.sv
-f rtl/tbu/tbu_chk.f
-f rtl/xreq_arb/xreq_arb_chk.f
-f rtl/ctx_cache/ctx_cache_chk.f
-f rtl/main_tlb/main_tlb_chk.f
-f rtl/walk_cache/walk_cache_chk.f
-f rtl/ptw/ptw_chk.f
-f rtl/mem_if/mem_if_chk.f
-f rtl/cmdq/cmdq_chk.f
-f rtl/fltq/fltq_chk.f
-f rtl/regs/regs_chk.f
-f rtl/pwr_ctrl/pwr_ctrl_chk.f
-f rtl/prq/prq_chk.f
