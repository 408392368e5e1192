[tasks]
depth1
depth3
depth4
depth10
depth3_head
depth10_head

[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
depth1: read_slang --top lgn_fifo_formal -G DEPTH=1 lgn_fifo.sv lgn_fifo_formal.sv
depth3: read_slang --top lgn_fifo_formal -G DEPTH=3 lgn_fifo.sv lgn_fifo_formal.sv
depth4: read_slang --top lgn_fifo_formal -G DEPTH=4 lgn_fifo.sv lgn_fifo_formal.sv
depth10: read_slang --top lgn_fifo_formal -G DEPTH=10 lgn_fifo.sv lgn_fifo_formal.sv
depth3_head: read_slang --top lgn_fifo_formal -G DEPTH=3 -G REGISTERED_HEAD=1 lgn_fifo.sv lgn_fifo_formal.sv
depth10_head: read_slang --top lgn_fifo_formal -G DEPTH=10 -G REGISTERED_HEAD=1 lgn_fifo.sv lgn_fifo_formal.sv
prep -top lgn_fifo_formal

[files]
../../rtl/common/lgn_fifo.sv
lgn_fifo_formal.sv
