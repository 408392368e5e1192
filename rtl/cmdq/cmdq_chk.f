rtl/cmdq/lgn_cmdq_cover.sv
rtl/cmdq/lgn_cmdq_chk.sv
rtl/cmdq/lgn_cmdq_bind.sv
rtl/cmdq/lgn_cmdq_formal_chk.sv
rtl/cmdq/lgn_cmdq_formal_fetch_chk.sv
rtl/cmdq/lgn_cmdq_formal_bind.sv
