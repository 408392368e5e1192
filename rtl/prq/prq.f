rtl/prq/lgn_prq_pkg.sv
rtl/prq/lgn_prq_rsp_buf.sv
rtl/prq/lgn_prq_ring.sv
rtl/prq/lgn_prq.sv
