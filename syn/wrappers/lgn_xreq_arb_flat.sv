module lgn_xreq_arb_flat
  import lgn_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
           lgn_xreq_if.arb        ports          [NUM_PORTS],
    input  logic                  prq_req_valid,
    output logic                  prq_req_ready,
    input  xreq_t                 prq_req_data,
    output logic                  req_out_valid,
    input  logic                  req_out_ready,
    output xreq_t                 req_out_data,
    input  logic                  credit_in_valid,
    input  credit_t               credit_in_data,
    input  logic                  tlb_rsp_valid,
    output logic                  tlb_rsp_ready,
    input  crsp_t                 tlb_rsp_data,
    input  logic                  ptw_rsp_valid,
    output logic                  ptw_rsp_ready,
    input  crsp_t                 ptw_rsp_data,
    input  logic                  marker_in_valid,
    output logic                  marker_in_ready,
    input  marker_t               marker_in_data,
    output logic                  pin_rsp_valid,
    output pin_rsp_t              pin_rsp_data,
           lgn_fault_if.router    fault,
           lgn_prq_path_if.router prq_path,
    output logic                  busy_o
);

  lgn_stream_if #(.T(xreq_t)) prq_req ();
  lgn_stream_if #(.T(xreq_t)) req_out ();
  lgn_flow_if #(.T(credit_t)) credit_in ();
  lgn_stream_if #(.T(crsp_t)) tlb_rsp ();
  lgn_stream_if #(.T(crsp_t)) ptw_rsp ();
  lgn_stream_if #(.T(marker_t)) marker_in ();
  lgn_flow_if #(.T(pin_rsp_t)) pin_rsp ();

  assign prq_req.valid = prq_req_valid;
  assign prq_req_ready = prq_req.ready;
  assign prq_req.data = prq_req_data;
  assign req_out_valid = req_out.valid;
  assign req_out.ready = req_out_ready;
  assign req_out_data = req_out.data;
  assign credit_in.valid = credit_in_valid;
  assign credit_in.data = credit_in_data;
  assign tlb_rsp.valid = tlb_rsp_valid;
  assign tlb_rsp_ready = tlb_rsp.ready;
  assign tlb_rsp.data = tlb_rsp_data;
  assign ptw_rsp.valid = ptw_rsp_valid;
  assign ptw_rsp_ready = ptw_rsp.ready;
  assign ptw_rsp.data = ptw_rsp_data;
  assign marker_in.valid = marker_in_valid;
  assign marker_in_ready = marker_in.ready;
  assign marker_in.data = marker_in_data;
  assign pin_rsp_valid = pin_rsp.valid;
  assign pin_rsp_data = pin_rsp.data;

  lgn_xreq_arb u_unit (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .ports    (ports),
      .prq_req  (prq_req),
      .req_out  (req_out),
      .credit_in(credit_in),
      .tlb_rsp  (tlb_rsp),
      .ptw_rsp  (ptw_rsp),
      .marker_in(marker_in),
      .pin_rsp  (pin_rsp),
      .fault    (fault),
      .prq_path (prq_path),
      .busy_o   (busy_o)
  );

endmodule
