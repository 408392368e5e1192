[tasks]
counter
events
prev_empty
bind_fresh
reach

[options]
counter: mode prove
bind_fresh: mode prove
events: mode prove
prev_empty: mode prove
events: depth 2
prev_empty: depth 2
reach: mode cover
reach: depth 12
timeout 1800

[engines]
counter: abc pdr
bind_fresh: abc pdr
events: smtbmc yices
prev_empty: smtbmc yices
reach: smtbmc yices

[script]
counter: read_slang --top lgn_tbu_order_epoch_formal lgn_pkg.sv lgn_tbu_order_epoch.sv lgn_tbu_order_epoch_formal.sv
counter: prep -top lgn_tbu_order_epoch_formal
~counter: read_slang --top lgn_tbu_epoch_formal lgn_pkg.sv lgn_tbu_pkg.sv lgn_rr_arb.sv lgn_tbu_order_epoch.sv lgn_tbu_issue.sv lgn_tbu_order.sv lgn_tbu_slot_env.sv lgn_tbu_epoch_formal.sv
~counter: prep -top lgn_tbu_epoch_formal
events: chformal -assert -remove c:* c:a_ev_* c:a_inv_* %u %d
prev_empty: chformal -assert -remove c:* c:a_prev_epoch_empty c:a_inv_* %u %d
bind_fresh: chformal -assert -remove c:* c:a_bind_fresh %d
reach: chformal -assert -remove
~reach: chformal -cover -remove
flatten
memory_map
setundef -zero -init
opt -full

[files]
../../rtl/lgn_pkg.sv
../../rtl/tbu/lgn_tbu_pkg.sv
../../rtl/common/lgn_rr_arb.sv
../../rtl/tbu/lgn_tbu_order_epoch.sv
../../rtl/tbu/lgn_tbu_issue.sv
../../rtl/tbu/lgn_tbu_order.sv
../common/lgn_tbu_slot_env.sv
lgn_tbu_epoch_formal.sv
lgn_tbu_order_epoch_formal.sv
