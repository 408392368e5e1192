interface lgn_prq_port_if ();

  import lgn_pkg::*;

  // page request from the device
  logic      req_valid;
  logic      req_ready;
  page_req_t req;

  // page response to the device
  logic      rsp_valid;
  logic      rsp_ready;
  page_rsp_t rsp;

  modport prq(input req_valid, input req, output req_ready, output rsp_valid, output rsp,
              input rsp_ready);
  modport device(output req_valid, output req, input req_ready, input rsp_valid, input rsp,
                 output rsp_ready);
  modport monitor(input req_valid, input req, input req_ready, input rsp_valid, input rsp,
                  input rsp_ready);

endinterface
