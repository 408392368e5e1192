[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --top lgn_cmdq_fetch_formal lgn_pkg.sv lgn_cmdq_pkg.sv lgn_mem_rd_if.sv lgn_cmdq_fetch.sv lgn_cmdq_fetch_formal.sv
prep -top lgn_cmdq_fetch_formal

[files]
../../rtl/lgn_pkg.sv
../../rtl/cmdq/lgn_cmdq_pkg.sv
../../rtl/if/lgn_mem_rd_if.sv
../../rtl/cmdq/lgn_cmdq_fetch.sv
lgn_cmdq_fetch_formal.sv
