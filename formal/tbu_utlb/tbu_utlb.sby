[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
read_slang --top lgn_tbu_utlb_formal lgn_pkg.sv lgn_tbu_pkg.sv lgn_tbu_utlb.sv lgn_tbu_utlb_formal.sv
prep -top lgn_tbu_utlb_formal
flatten
memory_map
setundef -zero -init
opt -full

[files]
../../rtl/lgn_pkg.sv
../../rtl/tbu/lgn_tbu_pkg.sv
../../rtl/tbu/lgn_tbu_utlb.sv
lgn_tbu_utlb_formal.sv
