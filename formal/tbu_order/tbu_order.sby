[tasks]
ids
r_owed
r_order
r_once
b_owed
b_order
w_once
aw_order
hint
yield
answer
cover

[options]
timeout 600
~cover: mode prove
~cover: depth 2
cover: mode cover
cover: depth 12

[engines]
~cover: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --top lgn_tbu_order_formal lgn_pkg.sv lgn_axi_if.sv lgn_tbu_pkg.sv lgn_fifo.sv lgn_skid.sv lgn_rr_arb.sv lgn_tbu_order_epoch.sv lgn_tbu_issue.sv lgn_tbu_order.sv lgn_tbu_downstream.sv lgn_tbu_error_resp.sv lgn_tbu_slot_env.sv lgn_tbu_order_formal.sv
prep -top lgn_tbu_order_formal
ids: chformal -assert -remove c:* c:a_two_ids %d
ids: chformal -assume -remove c:m_two_ids
r_owed: chformal -assert -remove c:* c:a_r_owed c:a_dn_ids c:i_* %u %u %d
r_order: chformal -assert -remove c:* c:a_r_order c:i_* %u %d
r_once: chformal -assert -remove c:* c:a_dn_rd_once c:i_* %u %d
b_owed: chformal -assert -remove c:* c:a_b_owed c:i_* %u %d
b_order: chformal -assert -remove c:* c:a_b_order c:i_* %u %d
w_once: chformal -assert -remove c:* c:a_dn_wr_once c:i_* %u %d
aw_order: chformal -assert -remove c:* c:a_aw_order c:i_* %u %d
hint: chformal -assert -remove c:* c:a_r_hint* c:a_b_hint* c:h_hint c:i_* %u %u %u %d
yield: chformal -assert -remove c:* c:a_yield* c:i_* %u %d
answer: chformal -assert -remove c:* c:a_answer* c:i_* %u %d
flatten
memory_map
setundef -zero -init
opt -full

[files]
../../rtl/lgn_pkg.sv
../../rtl/if/lgn_axi_if.sv
../../rtl/tbu/lgn_tbu_pkg.sv
../../rtl/common/lgn_fifo.sv
../../rtl/common/lgn_skid.sv
../../rtl/common/lgn_rr_arb.sv
../../rtl/tbu/lgn_tbu_order_epoch.sv
../../rtl/tbu/lgn_tbu_issue.sv
../../rtl/tbu/lgn_tbu_order.sv
../../rtl/tbu/lgn_tbu_downstream.sv
../../rtl/tbu/lgn_tbu_error_resp.sv
../common/lgn_tbu_slot_env.sv
lgn_tbu_order_formal.sv
