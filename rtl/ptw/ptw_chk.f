rtl/ptw/lgn_ptw_cover.sv
rtl/ptw/lgn_ptw_chk.sv
rtl/ptw/lgn_ptw_queue_chk.sv
rtl/ptw/lgn_ptw_bind.sv
rtl/ptw/lgn_ptw_formal_chk.sv
rtl/ptw/lgn_ptw_formal_bind.sv
