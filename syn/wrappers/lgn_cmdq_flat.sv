module lgn_cmdq_flat
  import lgn_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
           lgn_cq_csr_if.cmdq      csr,
           lgn_mem_rd_if.requester mem_rd,
           lgn_mem_wr_if.requester mem_wr,
    output logic                   op_out_valid,
    input  logic                   op_out_ready,
    output cmd_op_t                op_out_data,
    output logic                   marker_out_valid,
    input  logic                   marker_out_ready,
    output marker_t                marker_out_data,
    input  logic                   pin_rsp_in_valid,
    input  pin_rsp_t               pin_rsp_in_data,
    input  logic                   pin_fill_in_valid,
    input  pin_fill_t              pin_fill_in_data,
           lgn_prgr_if.cmdq        prgr_out,
           lgn_sync_status_if.cmdq sync,
    input  logic                   hold_i,
    input  logic                   flush_req_i,
    output logic                   flush_done_o,
    output logic                   pending_o,
    output logic                   busy_o
);

  lgn_stream_if #(.T(cmd_op_t)) op_out ();
  lgn_stream_if #(.T(marker_t)) marker_out ();
  lgn_flow_if #(.T(pin_rsp_t)) pin_rsp_in ();
  lgn_flow_if #(.T(pin_fill_t)) pin_fill_in ();

  assign op_out_valid = op_out.valid;
  assign op_out.ready = op_out_ready;
  assign op_out_data = op_out.data;
  assign marker_out_valid = marker_out.valid;
  assign marker_out.ready = marker_out_ready;
  assign marker_out_data = marker_out.data;
  assign pin_rsp_in.valid = pin_rsp_in_valid;
  assign pin_rsp_in.data = pin_rsp_in_data;
  assign pin_fill_in.valid = pin_fill_in_valid;
  assign pin_fill_in.data = pin_fill_in_data;

  lgn_cmdq u_unit (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .csr         (csr),
      .mem_rd      (mem_rd),
      .mem_wr      (mem_wr),
      .op_out      (op_out),
      .marker_out  (marker_out),
      .pin_rsp_in  (pin_rsp_in),
      .pin_fill_in (pin_fill_in),
      .prgr_out    (prgr_out),
      .sync        (sync),
      .hold_i      (hold_i),
      .flush_req_i (flush_req_i),
      .flush_done_o(flush_done_o),
      .pending_o   (pending_o),
      .busy_o      (busy_o)
  );

endmodule
