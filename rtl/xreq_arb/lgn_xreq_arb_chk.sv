module lgn_xreq_arb_chk
  import lgn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic     [            NUM_PORTS-1:0] port_valid,
    input tbu_req_t [            NUM_PORTS-1:0] port_req,
    input logic     [              NUM_PORTS:0] grant,
    input logic     [             CREDIT_W-1:0] credits     [NUM_PORTS],
    input logic                                 prq_valid,
    input logic                                 tlb_eligible,
    input xreq_t                                prq_data,
    input logic     [$clog2(PRQ_CREDITS+1)-1:0] prq_credits,
    input logic                                 lock_valid,
    input logic     [              NUM_PORTS:0] lock_grant,
    input logic                                 out_valid,
    input logic                                 out_ready,
    input xreq_t                                out_req,
    input logic                                 credit_valid,
    input credit_t                              credit,

    input logic                          tlb_valid,
    input logic                          tlb_ready,
    input crsp_t                         tlb_crsp,
    input logic                          ptw_valid,
    input logic                          ptw_ready,
    input crsp_t                         ptw_crsp,
    input logic                          marker_valid,
    input logic                          marker_ready,
    input marker_t                       marker,
    input logic                          source_any,
    input logic          [NUM_PORTS-1:0] rsp_valid,
    input tbu_rsp_kind_e                 rsp_kind,
    input tbu_status_e                   rsp_status,
    input logic                          pin_valid,
    input logic                          fault_valid,
    input logic                          outcome_valid,
    input prq_outcome_t                  outcome,
    input logic                          inval_valid
);

  logic [2:0] accepted;

  assign accepted = {marker_valid && marker_ready, ptw_valid && ptw_ready, tlb_valid && tlb_ready};

  localparam int unsigned PRQ_CREDIT_W = $clog2(PRQ_CREDITS + 1);

  // credit counters
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    logic take;
    logic give;

    assign take = grant[port] && out_ready;
    assign give = credit_valid && !credit.page_req && (credit.port == PORT_W'(port));

    a_credit_limit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        credits[port] <= CREDIT_W'(PORT_CREDITS))
    else $error("credit counter of port %0d above the limit", port);

    a_grant_needs_credit :
    assert property (@(posedge clk_i) disable iff (!rst_ni) grant[port] |-> credits[port] != '0)
    else $error("port %0d granted without a credit", port);

    a_return_fits :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        give && !take |-> credits[port] < CREDIT_W'(PORT_CREDITS))
    else $error("credit returned to port %0d with a full counter", port);

    a_grant_has_request :
    assert property (@(posedge clk_i) disable iff (!rst_ni) grant[port] |-> port_valid[port])
    else $error("port %0d granted without a request", port);

    a_port_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        port_valid[port] && !(grant[port] && out_ready) |=> port_valid[port] &&
        $stable(
        port_req[port]
    ))
    else $error("port %0d dropped or changed a waiting request", port);
  end

  a_one_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant))
  else $error("more than one requester granted");

  a_lock_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lock_valid |-> $onehot(
      lock_grant
  ) && ((grant & lock_grant) != '0))
  else $error("a refused grant moved to another requester");

  // page-request credit
  logic prq_grant;
  logic prq_take;
  logic prq_give;

  assign prq_grant = grant[NUM_PORTS];
  assign prq_take  = prq_grant && out_ready;
  assign prq_give  = credit_valid && credit.page_req;

  a_prq_credit_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(prq_credits) <= int'(PRQ_CREDITS))
  else $error("page-request credit above the limit");

  a_prq_grant_needs_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) prq_grant |-> prq_credits != '0)
  else $error("page request granted without its credit");

  a_prq_return_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prq_give && !prq_take |-> prq_credits < PRQ_CREDIT_W'(PRQ_CREDITS))
  else $error("page-request credit returned with the credit free");

  a_prq_grant_has_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) prq_grant |-> prq_valid)
  else $error("page-request unit granted without a request");

  a_prq_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prq_valid && !prq_take |=> prq_valid && $stable(
      prq_data
  ))
  else $error("page-request unit dropped or changed a waiting request");

  a_out_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid |-> out_req.page_req == prq_grant && !out_req.pin)
  else $error("request on the output marked as a page request by another requester");

  // request stream to the context stage
  a_out_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid && !out_ready |=> out_valid && $stable(
      out_req
  ))
  else $error("arbiter output changed before it was accepted");

  // response streams into the router; a held response may still be marked stale
  function automatic crsp_t without_stale(input crsp_t item);
    crsp_t copy;
    copy = item;
    copy.stale = 1'b0;
    return copy;
  endfunction

  a_tlb_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tlb_valid && !tlb_ready |=> tlb_valid && $stable(
      without_stale(tlb_crsp)
  ))
  else $error("main-TLB response changed before it was accepted");

  a_ptw_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ptw_valid && !ptw_ready |=> ptw_valid && $stable(
      without_stale(ptw_crsp)
  ))
  else $error("walker response changed before it was accepted");

  a_marker_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      marker_valid && !marker_ready |=> marker_valid && $stable(
      marker
  ))
  else $error("marker changed before it was accepted");

  // an eligible main-TLB response waits at most for the two other sources; one that needs a fault
  // record is not eligible while the fault queue has no room
  logic [1:0] tlb_wait;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tlb_wait <= '0;
    end else if (tlb_eligible && !tlb_ready) begin
      tlb_wait <= (tlb_wait == 2'd3) ? tlb_wait : tlb_wait + 1'b1;
    end else begin
      tlb_wait <= '0;
    end
  end

  a_tlb_bounded_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tlb_wait <= 2'd2)
  else $error("main-TLB response held back for more than two cycles");

  // router register
  a_one_accept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(accepted))
  else $error("router accepted two items in one cycle");

  a_accept_delivered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      |accepted |=> (|rsp_valid) || pin_valid || outcome_valid)
  else $error("accepted item not delivered in the next cycle");

  a_register_from_accept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (|rsp_valid) || pin_valid || outcome_valid |-> $past(
      source_any
  ))
  else $error("router register valid without an accepted item");

  a_register_single_use :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !source_any |=> !(|rsp_valid) && !pin_valid && !outcome_valid)
  else $error("router register delivered twice");

  // page requests and the page-request hint
  function automatic logic hint_rule(input crsp_kind_e kind, input logic pin, input logic page_req,
                                     input logic prefetch, input xlate_status_e status,
                                     input logic pre, input fault_cause_e cause);
    return kind == CRSP_XLATE && !pin && !page_req && !prefetch && status == XS_FAULT && pre &&
        cause inside {CAUSE_S1_PAGE_FAULT, CAUSE_GUEST_PAGE_FAULT};
  endfunction

  logic         taken_page_req;
  logic         taken_hint;
  logic         taken_inval;
  logic         past_page_req;
  logic         past_hint;
  logic         past_inval;
  prq_outcome_t past_outcome;

  always_comb begin
    taken_page_req = 1'b0;
    taken_hint     = 1'b0;
    taken_inval    = 1'b0;
    if (accepted[0]) begin
      taken_page_req = tlb_crsp.kind == CRSP_XLATE && tlb_crsp.req.page_req;
      taken_hint = hint_rule(
        tlb_crsp.kind,
        tlb_crsp.req.pin,
        tlb_crsp.req.page_req,
        tlb_crsp.req.req.prefetch,
        tlb_crsp.status,
        tlb_crsp.ctx_pre,
        tlb_crsp.cause
      );
      taken_inval = tlb_crsp.kind == CRSP_INVAL;
    end else if (accepted[1]) begin
      taken_page_req = ptw_crsp.kind == CRSP_XLATE && ptw_crsp.req.page_req;
      taken_hint = hint_rule(
        ptw_crsp.kind,
        ptw_crsp.req.pin,
        ptw_crsp.req.page_req,
        ptw_crsp.req.req.prefetch,
        ptw_crsp.status,
        ptw_crsp.ctx_pre,
        ptw_crsp.cause
      );
      taken_inval = ptw_crsp.kind == CRSP_INVAL;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      past_page_req <= 1'b0;
      past_hint     <= 1'b0;
      past_inval    <= 1'b0;
    end else begin
      past_page_req <= taken_page_req;
      past_hint     <= taken_hint;
      past_inval    <= taken_inval;
    end
    past_outcome.port   <= accepted[1] ? ptw_crsp.req.port : tlb_crsp.req.port;
    past_outcome.record <= (accepted[1] ? ptw_crsp.status : tlb_crsp.status) == XS_OK;
    past_outcome.stale  <= accepted[1] ? ptw_crsp.stale : tlb_crsp.stale;
  end

  a_prq_never_from_walker :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ptw_valid |-> !(ptw_crsp.kind == CRSP_XLATE && ptw_crsp.req.page_req))
  else $error("walker answered a page request");

  a_prq_outcome_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      outcome_valid == past_page_req && (!past_page_req || (rsp_valid == '0 && !pin_valid)))
  else $error("page-request outcome not delivered to the page-request unit alone");

  a_prq_outcome_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni) outcome_valid |-> outcome == past_outcome)
  else $error("page-request outcome differs from the accepted response");

  a_prq_no_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fault_valid |-> !taken_page_req && !taken_hint)
  else $error("fault record offered for a page request or a page-request hint");

  a_hint_status :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (|rsp_valid) && rsp_kind == TRSP_XLATE |->
      (rsp_status == TBU_PAGE_REQ) == past_hint)
  else $error("page-request hint given outside the PRE rule");

  a_inval_strobe :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inval_valid == past_inval)
  else $error("invalidation strobe to the page-request unit differs from the router register");

  a_fault_with_accept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fault_valid |-> accepted[2] == 1'b0 && (|accepted))
  else $error("fault record offered without an accepted response");

endmodule
