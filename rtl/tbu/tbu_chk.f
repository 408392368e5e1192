rtl/tbu/lgn_tbu_order_reset_chk.sv
rtl/tbu/lgn_tbu_chk.sv
rtl/tbu/lgn_tbu_late_chk.sv
rtl/tbu/lgn_tbu_utlb_chk.sv
rtl/tbu/lgn_tbu_bind.sv
rtl/tbu/lgn_tbu_formal_chk.sv
rtl/tbu/lgn_tbu_formal_bind.sv
