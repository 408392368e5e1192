[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top lgn_tbu_fill_formal lgn_pkg.sv lgn_axi_if.sv lgn_xreq_if.sv lgn_tbu_ctl_if.sv lgn_fifo.sv lgn_skid.sv lgn_rr_arb.sv lgn_tbu_pkg.sv lgn_tbu_utlb.sv lgn_tbu_miss_buffer.sv lgn_tbu_order_epoch.sv lgn_tbu_issue.sv lgn_tbu_order.sv lgn_tbu_downstream.sv lgn_tbu_error_resp.sv lgn_tbu.sv lgn_tbu_fill_formal.sv
flatten
setundef -undriven -anyseq
prep -top lgn_tbu_fill_formal

[files]
../../rtl/lgn_pkg.sv
../../rtl/if/lgn_axi_if.sv
../../rtl/if/lgn_xreq_if.sv
../../rtl/if/lgn_tbu_ctl_if.sv
../../rtl/common/lgn_fifo.sv
../../rtl/common/lgn_skid.sv
../../rtl/common/lgn_rr_arb.sv
../../rtl/tbu/lgn_tbu_pkg.sv
../../rtl/tbu/lgn_tbu_utlb.sv
../../rtl/tbu/lgn_tbu_miss_buffer.sv
../../rtl/tbu/lgn_tbu_order_epoch.sv
../../rtl/tbu/lgn_tbu_issue.sv
../../rtl/tbu/lgn_tbu_order.sv
../../rtl/tbu/lgn_tbu_downstream.sv
../../rtl/tbu/lgn_tbu_error_resp.sv
../../rtl/tbu/lgn_tbu.sv
lgn_tbu_fill_formal.sv
