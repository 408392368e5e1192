[tasks]
counter
events
prev_empty
bind_fresh

[options]
counter: mode prove
bind_fresh: mode prove
events: mode bmc
prev_empty: mode bmc
events: depth 7
prev_empty: depth 8

[engines]
counter: abc pdr
bind_fresh: abc pdr
events: abc bmc3
prev_empty: abc bmc3

[script]
counter: read_slang --top lgn_tbu_order_epoch_formal lgn_pkg.sv lgn_tbu_order_epoch.sv lgn_tbu_order_epoch_formal.sv
counter: prep -top lgn_tbu_order_epoch_formal
~counter: read_slang --top lgn_tbu_epoch_formal lgn_pkg.sv lgn_tbu_pkg.sv lgn_rr_arb.sv lgn_tbu_order_epoch.sv lgn_tbu_order.sv lgn_tbu_slot_env.sv lgn_tbu_epoch_formal.sv
~counter: prep -top lgn_tbu_epoch_formal
events: chformal -assert -remove c:* c:a_ev_* %d
prev_empty: chformal -assert -remove c:* c:a_prev_epoch_empty %d
bind_fresh: chformal -assert -remove c:* c:a_bind_fresh %d
flatten
memory_map
setundef -zero -init
opt -full

[files]
../../rtl/lgn_pkg.sv
../../rtl/tbu/lgn_tbu_pkg.sv
../../rtl/common/lgn_rr_arb.sv
../../rtl/tbu/lgn_tbu_order_epoch.sv
../../rtl/tbu/lgn_tbu_order.sv
../common/lgn_tbu_slot_env.sv
lgn_tbu_epoch_formal.sv
lgn_tbu_order_epoch_formal.sv
