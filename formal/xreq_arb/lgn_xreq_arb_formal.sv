module lgn_xreq_arb_formal
  import lgn_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic     [NUM_PORTS-1:0] port_valid_i,
    input tbu_req_t [NUM_PORTS-1:0] port_req_i,
    input logic                     out_ready_i,
    input logic                     credit_valid_i,
    input credit_t                  credit_i,
    input logic                     tlb_valid_i,
    input crsp_t                    tlb_data_i,
    input logic                     ptw_valid_i,
    input crsp_t                    ptw_data_i,
    input logic                     marker_valid_i,
    input marker_t                  marker_i,
    input logic                     fault_accept_i,
    input logic                     prq_valid_i,
    input xreq_t                    prq_data_i
);

  localparam int unsigned OUT_W = CREDIT_W + 1;

  lgn_xreq_if ports[NUM_PORTS] ();
  lgn_stream_if #(.T(xreq_t)) req_out ();
  lgn_flow_if #(.T(credit_t)) credit_in ();
  lgn_stream_if #(.T(crsp_t)) tlb_rsp ();
  lgn_stream_if #(.T(crsp_t)) ptw_rsp ();
  lgn_stream_if #(.T(marker_t)) marker_in ();
  lgn_flow_if #(.T(pin_rsp_t)) pin_rsp ();
  lgn_fault_if fault ();
  lgn_stream_if #(.T(xreq_t)) prq_req ();
  lgn_prq_path_if prq_path ();

  logic [NUM_PORTS-1:0] port_ready;
  logic                 busy;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_drive
    assign ports[port].req_valid = port_valid_i[port];
    assign ports[port].req = port_req_i[port];
    assign port_ready[port] = ports[port].req_ready;
  end

  assign req_out.ready = out_ready_i;
  assign credit_in.valid = credit_valid_i;
  assign credit_in.data = credit_i;
  assign tlb_rsp.valid = tlb_valid_i;
  assign tlb_rsp.data = tlb_data_i;
  assign ptw_rsp.valid = ptw_valid_i;
  assign ptw_rsp.data = ptw_data_i;
  assign marker_in.valid = marker_valid_i;
  assign marker_in.data = marker_i;
  assign fault.accept = fault_accept_i;
  assign prq_req.valid = prq_valid_i;
  assign prq_req.data = prq_data_i;

  lgn_xreq_arb u_dut (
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
      .busy_o   (busy)
  );

  // start in reset
  logic initialized = 1'b0;

  always_ff @(posedge clk_i) begin
    initialized <= initialized || !rst_ni;
  end

  assume property (@(posedge clk_i) initialized || !rst_ni);

  // a port holds its request until it is taken
  logic [NUM_PORTS-1:0] waiting;
  tbu_req_t [NUM_PORTS-1:0] waiting_req;

  always_ff @(posedge clk_i) begin
    waiting <= rst_ni ? (port_valid_i & ~port_ready) : '0;
    waiting_req <= port_req_i;
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    logic             take;
    logic             give;
    logic [OUT_W-1:0] outstanding;
    logic [ PORT_W:0] lost;

    assign take = port_ready[port];
    assign give = credit_valid_i && !credit_i.page_req && (credit_i.port == PORT_W'(port));

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        outstanding <= '0;
      end else begin
        outstanding <= outstanding + OUT_W'(take) - OUT_W'(give);
      end
    end

    // credits come back only for requests that were taken
    assume property (@(posedge clk_i) !give || outstanding != '0);

    assume property (@(posedge clk_i) !waiting[port] ||
        (port_valid_i[port] && port_req_i[port] == waiting_req[port]));

    // a credit is free exactly while fewer than the limit are taken
    a_credit_free :
    assert property (@(posedge clk_i) !initialized ||
        u_dut.has_credit[port] == (outstanding < OUT_W'(PORT_CREDITS)));

    a_take_limit :
    assert property (@(posedge clk_i) !initialized || !take || outstanding < OUT_W'(PORT_CREDITS));

    // a waiting port with a free credit loses at most four taken requests
    always_ff @(posedge clk_i) begin
      if (!rst_ni || !port_valid_i[port] || take || outstanding == OUT_W'(PORT_CREDITS)) begin
        lost <= '0;
      end else if (out_ready_i && req_out.valid) begin
        lost <= lost + 1'b1;
      end
    end

    a_bounded_wait :
    assert property (@(posedge clk_i) !initialized || lost <= (PORT_W + 1)'(NUM_PORTS));
  end

  // the page-request unit holds its request and gets its credit back only when one is taken
  logic              prq_waiting;
  xreq_t             prq_waiting_data;
  logic              prq_take;
  logic              prq_give;
  logic  [OUT_W-1:0] prq_outstanding;
  logic  [ PORT_W:0] prq_lost;

  assign prq_take = prq_req.ready;
  assign prq_give = credit_valid_i && credit_i.page_req;

  always_ff @(posedge clk_i) begin
    prq_waiting <= rst_ni && prq_valid_i && !prq_take;
    prq_waiting_data <= prq_data_i;
    if (!rst_ni) begin
      prq_outstanding <= '0;
    end else begin
      prq_outstanding <= prq_outstanding + OUT_W'(prq_take) - OUT_W'(prq_give);
    end
  end

  assume property (@(posedge clk_i) !prq_waiting ||
      (prq_valid_i && prq_data_i == prq_waiting_data));

  assume property (@(posedge clk_i) !prq_give || prq_outstanding != '0);

  a_prq_credit_free :
  assert property (@(posedge clk_i) !initialized ||
      u_dut.prq_credit == (prq_outstanding < OUT_W'(PRQ_CREDITS)));

  a_prq_take_limit :
  assert property (@(posedge clk_i) !initialized || !prq_take ||
      prq_outstanding < OUT_W'(PRQ_CREDITS));

  // a waiting page request with its credit free loses at most four taken requests
  always_ff @(posedge clk_i) begin
    if (!rst_ni || !prq_valid_i || prq_take || prq_outstanding == OUT_W'(PRQ_CREDITS)) begin
      prq_lost <= '0;
    end else if (out_ready_i && req_out.valid) begin
      prq_lost <= prq_lost + 1'b1;
    end
  end

  a_prq_bounded_wait :
  assert property (@(posedge clk_i) !initialized || prq_lost <= (PORT_W + 1)'(NUM_PORTS));

  a_prq_take_matches :
  assert property (@(posedge clk_i) !initialized || !prq_take ||
      (out_ready_i && req_out.valid && port_ready == '0 && req_out.data.page_req &&
       !req_out.data.pin && req_out.data.port == prq_data_i.port &&
       req_out.data.req == prq_data_i.req));

  // a refused request stays on the output unchanged
  logic  out_held;
  xreq_t out_held_data;

  always_ff @(posedge clk_i) begin
    out_held <= rst_ni && req_out.valid && !out_ready_i;
    out_held_data <= req_out.data;
  end

  a_out_held :
  assert property (@(posedge clk_i) !initialized || !out_held ||
      (req_out.valid && req_out.data == out_held_data));

  // every accepted response reaches the ports it names in the next cycle, once
  logic                          tlb_taken;
  logic                          ptw_taken;
  logic                          marker_taken;
  crsp_t                         taken_crsp;
  logic          [NUM_PORTS-1:0] expected_ports;
  logic                          expected_pin;
  logic                          expected_outcome;
  logic                          expected_inval;
  logic                          taken_hint;
  logic          [NUM_PORTS-1:0] delivered_ports;
  logic          [NUM_PORTS-1:0] next_ports;
  logic                          next_pin;
  logic                          next_outcome;
  logic                          next_inval;
  logic                          next_hint;
  logic                          next_record;
  logic                          next_stale;
  pin_rsp_t                      next_pin_rsp;
  tbu_rsp_kind_e                 next_kind;
  logic          [ MB_IDX_W-1:0] next_slot;

  assign tlb_taken = tlb_valid_i && tlb_rsp.ready;
  assign ptw_taken = ptw_valid_i && ptw_rsp.ready;
  assign marker_taken = marker_valid_i && marker_in.ready;
  assign taken_crsp = ptw_taken ? ptw_data_i : tlb_data_i;

  assign taken_hint = (tlb_taken || ptw_taken) && taken_crsp.kind == CRSP_XLATE &&
      !taken_crsp.req.pin && !taken_crsp.req.page_req && !taken_crsp.req.req.prefetch &&
      taken_crsp.status == XS_FAULT && taken_crsp.ctx_pre &&
      (taken_crsp.cause == CAUSE_S1_PAGE_FAULT || taken_crsp.cause == CAUSE_GUEST_PAGE_FAULT);

  always_comb begin
    expected_ports   = '0;
    expected_pin     = 1'b0;
    expected_outcome = 1'b0;
    expected_inval   = 1'b0;
    if (marker_taken) begin
      expected_ports = (marker_i.kind == MARK_FLIP) ? '1 : NUM_PORTS'(1) << marker_i.port;
    end else if (tlb_taken || ptw_taken) begin
      if (taken_crsp.kind == CRSP_INVAL) begin
        expected_ports = '1;
        expected_inval = 1'b1;
      end else if (taken_crsp.req.page_req) begin
        expected_outcome = 1'b1;
      end else if (taken_crsp.req.pin) begin
        expected_pin = 1'b1;
      end else begin
        expected_ports = NUM_PORTS'(1) << taken_crsp.req.port;
      end
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_delivered
    assign delivered_ports[port] = ports[port].rsp_valid;
  end

  always_ff @(posedge clk_i) begin
    next_ports <= rst_ni ? expected_ports : '0;
    next_pin <= rst_ni && expected_pin;
    next_outcome <= rst_ni && expected_outcome;
    next_inval <= rst_ni && expected_inval;
    next_hint <= taken_hint;
    next_record <= taken_crsp.status == XS_OK;
    next_stale <= taken_crsp.stale;
    next_pin_rsp <= '{
        pin_done: taken_crsp.pin_done,
        stale: taken_crsp.stale,
        status: taken_crsp.status
    };
    if (marker_taken) begin
      next_kind <= (marker_i.kind == MARK_FLIP) ? TRSP_FLIP : TRSP_RESUME;
      next_slot <= marker_i.slot;
    end else begin
      next_kind <= (taken_crsp.kind == CRSP_INVAL) ? TRSP_INVAL : TRSP_XLATE;
      next_slot <= taken_crsp.req.req.slot;
    end
  end

  a_one_source :
  assert property (@(posedge clk_i) (int'(tlb_taken) + int'(ptw_taken) + int'(marker_taken)) <= 1);

  a_delivered :
  assert property (@(posedge clk_i) !initialized ||
      (delivered_ports == next_ports && pin_rsp.valid == next_pin &&
       prq_path.outcome_valid == next_outcome && prq_path.inval_valid == next_inval));

  a_outcome_fields :
  assert property (@(posedge clk_i) !initialized || !prq_path.outcome_valid ||
      (prq_path.outcome.record == next_record && prq_path.outcome.stale == next_stale));

  a_pin_fields :
  assert property (@(posedge clk_i) !initialized || !pin_rsp.valid || pin_rsp.data == next_pin_rsp);

  // the hint status only under the PRE rule, and never a fault record with it
  a_hint_status :
  assert property (@(posedge clk_i) !initialized || delivered_ports == '0 ||
      next_kind != TRSP_XLATE || ((ports[0].rsp.status == TBU_PAGE_REQ) == next_hint));

  a_no_record :
  assert property (@(posedge clk_i) !fault.valid ||
      (!taken_hint && !taken_crsp.req.page_req && !taken_crsp.req.pin));

  a_delivered_kind :
  assert property (@(posedge clk_i) !initialized || delivered_ports == '0 ||
      (ports[0].rsp.kind == next_kind &&
       (next_kind == TRSP_FLIP || next_kind == TRSP_INVAL || ports[0].rsp.slot == next_slot)));

  // one port taken at a time, and the request carries its port number
  a_one_take :
  assert property (@(posedge clk_i) (port_ready & (port_ready - 1'b1)) == '0 &&
      !(prq_take && port_ready != '0));

  a_take_matches :
  assert property (@(posedge clk_i) !initialized || port_ready == '0 ||
      (out_ready_i && req_out.valid && port_ready[req_out.data.port] && !req_out.data.pin &&
       !req_out.data.page_req && req_out.data.req == port_req_i[req_out.data.port]));

endmodule
