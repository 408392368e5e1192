rtl/main_tlb/lgn_main_tlb_cover.sv
rtl/main_tlb/lgn_main_tlb_inval_reset_chk.sv
rtl/main_tlb/lgn_main_tlb_chk.sv
rtl/main_tlb/lgn_main_tlb_bind.sv
rtl/main_tlb/lgn_main_tlb_formal_chk.sv
rtl/main_tlb/lgn_main_tlb_formal_bind.sv
