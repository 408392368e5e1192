[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top lgn_xreq_arb_formal lgn_pkg.sv lgn_xreq_if.sv lgn_stream_if.sv lgn_flow_if.sv lgn_fault_if.sv lgn_prq_path_if.sv lgn_rr_arb.sv lgn_xreq_arb.sv lgn_xreq_arb_formal.sv
prep -top lgn_xreq_arb_formal

[files]
../../rtl/lgn_pkg.sv
../../rtl/if/lgn_xreq_if.sv
../../rtl/if/lgn_stream_if.sv
../../rtl/if/lgn_flow_if.sv
../../rtl/if/lgn_fault_if.sv
../../rtl/if/lgn_prq_path_if.sv
../../rtl/common/lgn_rr_arb.sv
../../rtl/xreq_arb/lgn_xreq_arb.sv
lgn_xreq_arb_formal.sv
