rtl/tbu/lgn_tbu_pkg.sv
rtl/tbu/lgn_tbu_utlb.sv
rtl/tbu/lgn_tbu_miss_buffer.sv
rtl/tbu/lgn_tbu_order_epoch.sv
rtl/tbu/lgn_tbu_issue.sv
rtl/tbu/lgn_tbu_order.sv
rtl/tbu/lgn_tbu_downstream.sv
rtl/tbu/lgn_tbu_error_resp.sv
rtl/tbu/lgn_tbu.sv
