rtl/prq/lgn_prq_chk.sv
rtl/prq/lgn_prq_cover.sv
rtl/prq/lgn_prq_bind.sv
