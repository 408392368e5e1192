module lgn_xreq_arb_formal_chk
  import lgn_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic     [NUM_PORTS-1:0] port_valid,
    input tbu_req_t [NUM_PORTS-1:0] port_req,
    input logic     [NUM_PORTS-1:0] port_ready,
    input logic     [NUM_PORTS-1:0] has_credit,
    input logic                     out_valid,
    input logic                     out_ready,
    input xreq_t                    out_req,
    input logic                     credit_valid,
    input credit_t                  credit,
    input logic                     prq_valid,
    input logic                     prq_ready,
    input logic                     prq_credit,

    input logic                          tlb_taken,
    input logic                          ptw_taken,
    input crsp_kind_e                    tlb_kind,
    input logic                          tlb_pin,
    input logic                          tlb_page_req,
    input logic          [   PORT_W-1:0] tlb_port,
    input logic          [ MB_IDX_W-1:0] tlb_slot,
    input pin_rsp_t                      tlb_pin_rsp,
    input crsp_kind_e                    ptw_kind,
    input logic                          ptw_pin,
    input logic                          ptw_page_req,
    input logic          [   PORT_W-1:0] ptw_port,
    input logic          [ MB_IDX_W-1:0] ptw_slot,
    input pin_rsp_t                      ptw_pin_rsp,
    input logic                          marker_taken,
    input marker_kind_e                  marker_kind,
    input logic          [   PORT_W-1:0] marker_port,
    input logic          [ MB_IDX_W-1:0] marker_slot,
    input logic          [NUM_PORTS-1:0] rsp_valid,
    input tbu_rsp_kind_e                 rsp_kind,
    input logic          [ MB_IDX_W-1:0] rsp_slot,
    input logic                          pin_valid,
    input pin_rsp_t                      pin_data,
    input logic                          outcome_valid
);

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    logic take;
    logic give;
    int   outstanding;
    int   lost;

    assign take = port_ready[port];
    assign give = credit_valid && !credit.page_req && (credit.port == PORT_W'(port));

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        outstanding <= 0;
      end else begin
        outstanding <= outstanding + int'(take) - int'(give);
      end
    end

    // the proof assumes credits come back only for taken requests
    a_return_owed :
    assert property (@(posedge clk_i) disable iff (!rst_ni) give |-> outstanding != 0)
    else $error("credit returned to port %0d with no request taken", port);

    a_credit_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        has_credit[port] == (outstanding < int'(PORT_CREDITS)))
    else $error("free credit of port %0d differs from its taken requests", port);

    a_take_limit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        take |-> outstanding < int'(PORT_CREDITS))
    else $error("port %0d taken beyond its credits", port);

    // a waiting port with a free credit loses at most NUM_PORTS taken requests
    always_ff @(posedge clk_i) begin
      if (!rst_ni || !port_valid[port] || take || outstanding >= int'(PORT_CREDITS)) begin
        lost <= 0;
      end else if (out_ready && out_valid) begin
        lost <= lost + 1;
      end
    end

    a_bounded_wait :
    assert property (@(posedge clk_i) disable iff (!rst_ni) lost <= int'(NUM_PORTS))
    else $error("port %0d passed over more than %0d times", port, NUM_PORTS);
  end

  // page-request credit and wait
  int prq_outstanding;
  int prq_lost;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      prq_outstanding <= 0;
    end else begin
      prq_outstanding <= prq_outstanding + int'(prq_ready) - int'(credit_valid && credit.page_req);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !prq_valid || prq_ready || prq_outstanding >= int'(PRQ_CREDITS)) begin
      prq_lost <= 0;
    end else if (out_ready && out_valid) begin
      prq_lost <= prq_lost + 1;
    end
  end

  a_prq_return_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      credit_valid && credit.page_req |-> prq_outstanding != 0)
  else $error("page-request credit returned with no page request taken");

  a_prq_credit_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prq_credit == (prq_outstanding < int'(PRQ_CREDITS)))
  else $error("page-request credit differs from the page requests taken");

  a_prq_bounded_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni) prq_lost <= int'(NUM_PORTS))
  else $error("page-request unit passed over more than %0d times", NUM_PORTS);

  a_prq_take_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prq_ready |-> out_valid && out_ready && port_ready == '0 && out_req.page_req)
  else $error("page request taken while another request is on the output");

  // every accepted response reaches the ports it names in the next cycle, once
  logic          [NUM_PORTS-1:0] expected_ports;
  logic                          expected_pin;
  logic                          expected_outcome;
  tbu_rsp_kind_e                 expected_kind;

  crsp_kind_e                    crsp_kind;
  logic                          crsp_pin;
  logic                          crsp_page_req;
  logic          [   PORT_W-1:0] crsp_port;
  logic          [ MB_IDX_W-1:0] crsp_slot;

  assign crsp_kind = ptw_taken ? ptw_kind : tlb_kind;
  assign crsp_pin = ptw_taken ? ptw_pin : tlb_pin;
  assign crsp_page_req = ptw_taken ? ptw_page_req : tlb_page_req;
  assign crsp_port = ptw_taken ? ptw_port : tlb_port;
  assign crsp_slot = ptw_taken ? ptw_slot : tlb_slot;

  always_comb begin
    expected_ports = '0;
    expected_pin = 1'b0;
    expected_outcome = 1'b0;
    expected_kind = (crsp_kind == CRSP_INVAL) ? TRSP_INVAL : TRSP_XLATE;
    if (marker_taken) begin
      expected_ports = (marker_kind == MARK_FLIP) ? '1 : NUM_PORTS'(1) << marker_port;
      expected_kind  = (marker_kind == MARK_FLIP) ? TRSP_FLIP : TRSP_RESUME;
    end else if (tlb_taken || ptw_taken) begin
      if (crsp_kind == CRSP_INVAL) begin
        expected_ports = '1;
      end else if (crsp_page_req) begin
        expected_outcome = 1'b1;
      end else if (crsp_pin) begin
        expected_pin = 1'b1;
      end else begin
        expected_ports = NUM_PORTS'(1) << crsp_port;
      end
    end
  end

  a_one_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(tlb_taken) + int'(ptw_taken) + int'(marker_taken) <= 1)
  else $error("router took two responses in one cycle");

  a_delivered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> rsp_valid == $past(
      expected_ports
  ) && pin_valid == $past(
      expected_pin
  ) && outcome_valid == $past(
      expected_outcome
  ))
  else $error("router delivered to other ports than the accepted response names");

  a_delivered_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      expected_ports != '0 |=> rsp_kind == $past(
      expected_kind
  ) && (rsp_kind inside {TRSP_FLIP, TRSP_INVAL} || rsp_slot == $past(
      marker_taken ? marker_slot : crsp_slot
  )))
  else $error("router delivered another kind or slot than it accepted");

  // a PIN answer keeps its completion flag, stale flag and status
  a_pin_delivered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) expected_pin |=> pin_data == $past(
      ptw_taken ? ptw_pin_rsp : tlb_pin_rsp
  ))
  else $error("router changed a PIN answer on its way to the command queue");

  a_take_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      port_ready != '0 |-> out_valid && out_ready && port_ready[out_req.port] && !out_req.pin &&
      out_req.req == port_req[out_req.port])
  else $error("taken port differs from the port of the request on the output");

endmodule

bind lgn_xreq_arb lgn_xreq_arb_formal_chk u_formal_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .port_valid   (port_valid),
    .port_req     (port_req),
    .port_ready   (grant[NUM_PORTS-1:0] & {NUM_PORTS{req_out.ready}}),
    .has_credit   (has_credit),
    .out_valid    (req_out.valid),
    .out_ready    (req_out.ready),
    .out_req      (out_req),
    .credit_valid (credit_in.valid),
    .credit       (credit),
    .prq_valid    (prq_valid),
    .prq_ready    (prq_req.ready),
    .prq_credit   (prq_credit),
    .tlb_taken    (tlb_rsp.valid && tlb_rsp.ready),
    .ptw_taken    (ptw_rsp.valid && ptw_rsp.ready),
    .tlb_kind     (tlb_crsp.kind),
    .tlb_pin      (tlb_crsp.req.pin),
    .tlb_page_req (tlb_crsp.req.page_req),
    .tlb_port     (tlb_crsp.req.port),
    .tlb_slot     (tlb_crsp.req.req.slot),
    .tlb_pin_rsp  ('{pin_done: tlb_crsp.pin_done, stale: tlb_crsp.stale, status: tlb_crsp.status}),
    .ptw_kind     (ptw_crsp.kind),
    .ptw_pin      (ptw_crsp.req.pin),
    .ptw_page_req (ptw_crsp.req.page_req),
    .ptw_port     (ptw_crsp.req.port),
    .ptw_slot     (ptw_crsp.req.req.slot),
    .ptw_pin_rsp  ('{pin_done: ptw_crsp.pin_done, stale: ptw_crsp.stale, status: ptw_crsp.status}),
    .marker_taken (marker_taken),
    .marker_kind  (marker.kind),
    .marker_port  (marker.port),
    .marker_slot  (marker.slot),
    .rsp_valid    (rsp_valid),
    .rsp_kind     (rsp.kind),
    .rsp_slot     (rsp.slot),
    .pin_valid    (pin_valid),
    .pin_data     (pin),
    .outcome_valid(outcome_valid)
);
