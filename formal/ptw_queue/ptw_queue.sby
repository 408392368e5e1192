[tasks]
depth2
depth4

[options]
mode prove

[engines]
abc pdr

[script]
depth2: read_slang --top lgn_ptw_queue_formal -G DEPTH=2 lgn_pkg.sv lgn_sram_sp.sv lgn_ptw_queue.sv lgn_ptw_queue_formal.sv
depth4: read_slang --top lgn_ptw_queue_formal -G DEPTH=4 lgn_pkg.sv lgn_sram_sp.sv lgn_ptw_queue.sv lgn_ptw_queue_formal.sv
prep -top lgn_ptw_queue_formal

[files]
../../rtl/lgn_pkg.sv
../../rtl/common/lgn_sram_sp.sv
../../rtl/ptw/lgn_ptw_queue.sv
lgn_ptw_queue_formal.sv
