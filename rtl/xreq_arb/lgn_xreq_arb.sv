module lgn_xreq_arb
  import lgn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    lgn_xreq_if.arb      ports    [NUM_PORTS],
    lgn_stream_if.sink   prq_req,
    lgn_stream_if.source req_out,
    lgn_flow_if.sink     credit_in,

    lgn_stream_if.sink tlb_rsp,
    lgn_stream_if.sink ptw_rsp,
    lgn_stream_if.sink marker_in,
    lgn_flow_if.source pin_rsp,
    lgn_fault_if.router fault,
    lgn_prq_path_if.router prq_path,

    output logic busy_o
);

  localparam int unsigned NUM_SOURCES = 3;
  localparam int unsigned SOURCE_W = 2;
  localparam int unsigned SOURCE_TLB = 0;
  localparam int unsigned SOURCE_PTW = 1;
  localparam int unsigned SOURCE_MARKER = 2;

  // four ports, then the page-request unit
  localparam int unsigned NUM_REQUESTERS = NUM_PORTS + 1;
  localparam int unsigned REQUESTER_W = $clog2(NUM_REQUESTERS);
  localparam int unsigned REQUESTER_PRQ = NUM_PORTS;
  localparam int unsigned PRQ_CREDIT_W = $clog2(PRQ_CREDITS + 1);

  logic     [     NUM_PORTS-1:0] port_valid;
  tbu_req_t [     NUM_PORTS-1:0] port_req;
  logic     [     NUM_PORTS-1:0] has_credit;
  logic     [      CREDIT_W-1:0] credits         [NUM_PORTS];
  logic                          prq_valid;
  xreq_t                         prq_data;
  logic     [  PRQ_CREDIT_W-1:0] prq_credits;
  logic                          prq_credit;
  logic     [NUM_REQUESTERS-1:0] requester_valid;
  logic     [NUM_REQUESTERS-1:0] eligible;
  logic     [NUM_REQUESTERS-1:0] grant;
  logic     [   REQUESTER_W-1:0] grant_index;
  logic                          grant_valid;
  logic                          lock_valid;
  logic     [NUM_REQUESTERS-1:0] lock_grant;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    assign port_valid[port] = ports[port].req_valid;
    assign port_req[port] = ports[port].req;
    assign ports[port].req_ready = grant[port] && req_out.ready;
    assign has_credit[port] = credits[port] != '0;
  end

  assign prq_valid = prq_req.valid;
  assign prq_data = prq_req.data;
  assign prq_req.ready = grant[REQUESTER_PRQ] && req_out.ready;
  assign prq_credit = prq_credits != '0;

  assign requester_valid = {prq_valid && prq_credit, port_valid & has_credit};

  // A refused grant is held on its requester so that the payload stays stable. The grant is kept
  // one-hot, because a decode of its index lay on the path through the context stage.
  assign eligible = lock_valid ? (requester_valid & lock_grant) : requester_valid;

  lgn_rr_arb #(
      .N(NUM_REQUESTERS)
  ) u_req_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (eligible),
      .advance_i    (req_out.ready),
      .grant_o      (grant),
      .grant_index_o(grant_index),
      .grant_valid_o(grant_valid)
  );

  xreq_t   out_req;
  credit_t credit;

  always_comb begin
    if (grant[REQUESTER_PRQ]) begin
      out_req          = prq_data;
      out_req.page_req = 1'b1;
      out_req.pin      = 1'b0;
    end else begin
      out_req      = '0;
      out_req.port = grant_index[PORT_W-1:0];
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (grant[port]) begin
          out_req.req = out_req.req | port_req[port];
        end
      end
    end
  end

  // the page-request requester is told by its grant bit, so the index's top bit is not read
  logic unused_grant_index;
  assign unused_grant_index = grant_index[REQUESTER_W-1];

  assign req_out.valid = grant_valid;
  assign req_out.data = out_req;
  assign credit = credit_in.data;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      lock_valid <= 1'b0;
      lock_grant <= '0;
    end else begin
      lock_valid <= grant_valid && !req_out.ready;
      lock_grant <= grant;
    end
  end

  // credit counters
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_credit
    logic take;
    logic give;

    assign take = grant[port] && req_out.ready;
    assign give = credit_in.valid && !credit.page_req && (credit.port == PORT_W'(port));

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        credits[port] <= CREDIT_W'(PORT_CREDITS);
      end else if (take != give) begin
        credits[port] <= take ? credits[port] - 1'b1 : credits[port] + 1'b1;
      end
    end
  end

  // page-request credit
  logic prq_take;
  logic prq_give;

  assign prq_take = grant[REQUESTER_PRQ] && req_out.ready;
  assign prq_give = credit_in.valid && credit.page_req;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      prq_credits <= PRQ_CREDIT_W'(PRQ_CREDITS);
    end else if (prq_take != prq_give) begin
      prq_credits <= prq_take ? prq_credits - 1'b1 : prq_credits + 1'b1;
    end
  end

  // response source choice
  logic    [NUM_SOURCES-1:0] source_valid;
  logic    [NUM_SOURCES-1:0] source_grant;
  logic    [   SOURCE_W-1:0] source_index;
  logic                      source_any;
  crsp_t                     tlb_crsp;
  crsp_t                     ptw_crsp;
  crsp_t                     crsp;
  logic                      crsp_taken;
  marker_t                   marker;
  logic                      marker_taken;

  // demand translation fault
  function automatic logic demand_fault(input crsp_kind_e kind, input logic pin,
                                        input logic page_req, input xlate_status_e status,
                                        input logic prefetch);
    return (kind == CRSP_XLATE) && !pin && !page_req && (status == XS_FAULT) && !prefetch;
  endfunction

  // with PRE a page fault goes to the device as a page-request hint and needs no record
  function automatic logic page_hint(input fault_cause_e cause, input logic pre);
    return pre && ((cause == CAUSE_S1_PAGE_FAULT) || (cause == CAUSE_GUEST_PAGE_FAULT));
  endfunction

  logic tlb_demand;
  logic ptw_demand;
  logic tlb_hint;
  logic ptw_hint;
  logic tlb_record;
  logic ptw_record;

  assign tlb_demand = demand_fault(
      tlb_crsp.kind,
      tlb_crsp.req.pin,
      tlb_crsp.req.page_req,
      tlb_crsp.status,
      tlb_crsp.req.req.prefetch
  );
  assign ptw_demand = demand_fault(
      ptw_crsp.kind,
      ptw_crsp.req.pin,
      ptw_crsp.req.page_req,
      ptw_crsp.status,
      ptw_crsp.req.req.prefetch
  );
  assign tlb_hint = tlb_demand && page_hint(tlb_crsp.cause, tlb_crsp.ctx_pre);
  assign ptw_hint = ptw_demand && page_hint(ptw_crsp.cause, ptw_crsp.ctx_pre);
  assign tlb_record = tlb_demand && !tlb_crsp.ctx_suppress && !tlb_hint;
  assign ptw_record = ptw_demand && !ptw_crsp.ctx_suppress && !ptw_hint;

  // a fault that needs a record waits while the fault queue's record buffer is full
  assign source_valid[SOURCE_TLB] = tlb_rsp.valid && (fault.room || !tlb_record);
  assign source_valid[SOURCE_PTW] = ptw_rsp.valid && (fault.room || !ptw_record);
  assign source_valid[SOURCE_MARKER] = marker_in.valid;

  lgn_rr_arb #(
      .N(NUM_SOURCES)
  ) u_rsp_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (source_valid),
      .advance_i    (1'b1),
      .grant_o      (source_grant),
      .grant_index_o(source_index),
      .grant_valid_o(source_any)
  );

  assign tlb_rsp.ready = source_grant[SOURCE_TLB];
  assign ptw_rsp.ready = source_grant[SOURCE_PTW];
  assign marker_in.ready = source_grant[SOURCE_MARKER];

  assign tlb_crsp = tlb_rsp.data;
  assign ptw_crsp = ptw_rsp.data;
  assign crsp = (source_index == SOURCE_W'(SOURCE_PTW)) ? ptw_crsp : tlb_crsp;
  assign crsp_taken = source_grant[SOURCE_TLB] || source_grant[SOURCE_PTW];
  assign marker = marker_in.data;
  assign marker_taken = source_grant[SOURCE_MARKER];

  // fault record and stall decision
  logic walker_cause;
  logic hint;
  logic stall;

  assign walker_cause = (crsp.cause == CAUSE_S1_PAGE_FAULT) ||
      (crsp.cause == CAUSE_GUEST_PAGE_FAULT) || (crsp.cause == CAUSE_ACCESS_FAULT);

  assign hint = demand_fault(
      crsp.kind, crsp.req.pin, crsp.req.page_req, crsp.status, crsp.req.req.prefetch
  ) && page_hint(
      crsp.cause, crsp.ctx_pre
  );
  assign fault.valid = crsp_taken && demand_fault(
      crsp.kind, crsp.req.pin, crsp.req.page_req, crsp.status, crsp.req.req.prefetch
  ) && !crsp.ctx_suppress && !hint;
  assign stall = fault.valid && fault.accept && crsp.ctx_stall && walker_cause;

  always_comb begin
    fault.rec           = '0;
    fault.rec.cause     = crsp.cause;
    fault.rec.access    = crsp.req.req.access;
    fault.rec.s1_table  = crsp.s1_table;
    fault.rec.stalled   = crsp.ctx_stall && walker_cause;
    fault.rec.pide      = crsp.ctx_pide;
    fault.rec.stall_tag = {crsp.req.port, crsp.req.req.slot};
    fault.rec.did       = crsp.req.req.did;
    fault.rec.pid       = crsp.req.req.pid;
    fault.rec.iova_page = crsp.req.req.vpn;
    fault.rec.gpa_page  = (crsp.cause == CAUSE_GUEST_PAGE_FAULT) ? crsp.gppn : '0;
  end

  // next router register contents
  logic         [NUM_PORTS-1:0] next_port_valid;
  tbu_rsp_t                     next_rsp;
  logic                         next_pin_valid;
  pin_rsp_t                     next_pin;
  logic                         next_outcome_valid;
  prq_outcome_t                 next_outcome;
  logic                         next_inval;

  always_comb begin
    next_port_valid    = '0;
    next_rsp           = '0;
    next_pin_valid     = 1'b0;
    next_pin           = '0;
    next_outcome_valid = 1'b0;
    next_outcome       = '0;
    next_inval         = 1'b0;

    if (marker_taken) begin
      if (marker.kind == MARK_FLIP) begin
        next_rsp.kind   = TRSP_FLIP;
        next_port_valid = '1;
      end else begin
        next_rsp.kind                = TRSP_RESUME;
        next_rsp.slot                = marker.slot;
        next_rsp.resume_retry        = marker.retry;
        next_port_valid[marker.port] = 1'b1;
      end
    end else if (crsp_taken) begin
      if (crsp.kind == CRSP_INVAL) begin
        next_rsp.kind   = TRSP_INVAL;
        next_rsp.inval  = crsp.inval;
        next_port_valid = '1;
        next_inval      = 1'b1;
      end else if (crsp.req.page_req) begin
        next_outcome_valid  = 1'b1;
        next_outcome.port   = crsp.req.port;
        next_outcome.record = crsp.status == XS_OK;
        next_outcome.stale  = crsp.stale;
      end else if (crsp.req.pin) begin
        next_pin_valid    = 1'b1;
        next_pin.pin_done = crsp.pin_done;
        next_pin.stale    = crsp.stale;
        next_pin.status   = crsp.status;
      end else begin
        next_rsp.kind                  = TRSP_XLATE;
        next_rsp.slot                  = crsp.req.req.slot;
        next_rsp.stale                 = crsp.stale;
        next_rsp.entry                 = crsp.entry;
        next_port_valid[crsp.req.port] = 1'b1;
        if (crsp.status == XS_OK) begin
          next_rsp.status = TBU_OK;
        end else if (hint) begin
          next_rsp.status = TBU_PAGE_REQ;
        end else if (stall) begin
          next_rsp.status = TBU_STALL;
        end else begin
          next_rsp.status = TBU_TERMINATE;
        end
      end
    end
  end

  // router register, delivered in the cycle after acceptance
  logic         [NUM_PORTS-1:0] rsp_valid;
  tbu_rsp_t                     rsp;
  logic                         pin_valid;
  pin_rsp_t                     pin;
  logic                         outcome_valid;
  prq_outcome_t                 outcome;
  logic                         inval_out;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rsp_valid     <= '0;
      pin_valid     <= 1'b0;
      outcome_valid <= 1'b0;
      inval_out     <= 1'b0;
    end else begin
      rsp_valid     <= next_port_valid;
      pin_valid     <= next_pin_valid;
      outcome_valid <= next_outcome_valid;
      inval_out     <= next_inval;
    end
  end

  always_ff @(posedge clk_i) begin
    if (source_any) begin
      rsp     <= next_rsp;
      pin     <= next_pin;
      outcome <= next_outcome;
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_rsp
    assign ports[port].rsp_valid = rsp_valid[port];
    assign ports[port].rsp = rsp;
  end

  assign pin_rsp.valid = pin_valid;
  assign pin_rsp.data = pin;

  assign prq_path.outcome_valid = outcome_valid;
  assign prq_path.outcome = outcome;
  assign prq_path.inval_valid = inval_out;

  assign busy_o = (|rsp_valid) || pin_valid || outcome_valid || lock_valid;

endmodule
