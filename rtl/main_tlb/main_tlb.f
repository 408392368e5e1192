rtl/main_tlb/lgn_main_tlb_pkg.sv
rtl/main_tlb/lgn_main_tlb_sets.sv
rtl/main_tlb/lgn_main_tlb_superpage.sv
rtl/main_tlb/lgn_main_tlb_inval.sv
rtl/main_tlb/lgn_main_tlb_fill_queue.sv
rtl/main_tlb/lgn_main_tlb_pin_report.sv
rtl/main_tlb/lgn_main_tlb_update.sv
rtl/main_tlb/lgn_main_tlb.sv
