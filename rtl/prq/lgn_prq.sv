module lgn_prq
  import lgn_pkg::*;
  import lgn_prq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

           lgn_prq_port_if.prq     ports    [NUM_PORTS],
           lgn_stream_if.source    req_out,
           lgn_prq_path_if.prq     path_in,
           lgn_prgr_if.prq         prgr_in,
           lgn_mem_wr_if.requester mem_wr,
           lgn_pq_csr_if.prq       csr,
           lgn_sync_status_if.prq  sync,
           lgn_perf_if.prq         perf,
    input  logic                   hold_i,
    output logic                   pending_o,
    output logic                   busy_o
);

  // port channels, flattened
  logic      [NUM_PORTS-1:0] in_valid;
  page_req_t [NUM_PORTS-1:0] in_req;
  logic      [NUM_PORTS-1:0] out_ready;
  logic      [NUM_PORTS-1:0] out_valid;
  page_rsp_t [NUM_PORTS-1:0] out_rsp;
  logic      [NUM_PORTS-1:0] in_ready_q;
  logic      [NUM_PORTS-1:0] in_ready;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_io
    assign in_valid[p] = ports[p].req_valid;
    assign in_req[p] = ports[p].req;
    assign out_ready[p] = ports[p].rsp_ready;
    assign ports[p].req_ready = in_ready[p];
    assign ports[p].rsp_valid = out_valid[p];
    assign ports[p].rsp = out_rsp[p];
  end

  // one-entry request buffers
  logic      [NUM_PORTS-1:0] in_full_q;
  logic      [NUM_PORTS-1:0] in_full_d;
  page_req_t [NUM_PORTS-1:0] in_buf_q;
  logic      [NUM_PORTS-1:0] taken;
  logic      [NUM_PORTS-1:0] picked;

  // the ready flop is not cleared by a hold, so that it is still set when the hold ends with the
  // unit clock off
  assign in_ready = in_ready_q & {NUM_PORTS{!hold_i}};
  assign taken = in_valid & in_ready;
  assign in_full_d = (in_full_q & ~picked) | taken;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      in_full_q  <= '0;
      in_ready_q <= '0;
    end else begin
      in_full_q  <= in_full_d;
      in_ready_q <= ~in_full_d;
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_in_buf
    always_ff @(posedge clk_i) begin
      if (taken[p]) begin
        in_buf_q[p] <= in_req[p];
      end
    end
  end

  // response buffer state, reservations and the request in the central path
  logic [NUM_PORTS-1:0][RSP_COUNT_W-1:0] rsp_count;
  logic [NUM_PORTS-1:0] reserved_q;
  logic [NUM_PORTS-1:0] reserved_d;
  logic flight_q;
  logic [PORT_W-1:0] flight_port_q;
  page_req_t flight_req_q;
  logic present_q;
  xreq_t present_data_q;

  // round-robin pick of a full buffer whose port can take an automatic answer
  logic [NUM_PORTS-1:0] eligible;
  logic [NUM_PORTS-1:0] grant;
  logic [PORT_W-1:0] grant_index;
  logic grant_valid;
  logic pick;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_eligible
    assign eligible[p] = in_full_q[p] && !reserved_q[p] &&
        (rsp_count[p] < RSP_COUNT_W'(PRQ_RSP_DEPTH));
  end

  lgn_rr_arb #(
      .N(NUM_PORTS)
  ) u_pick (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (eligible),
      .advance_i    (pick),
      .grant_o      (grant),
      .grant_index_o(grant_index),
      .grant_valid_o(grant_valid)
  );

  assign pick   = grant_valid && !flight_q && !hold_i;
  assign picked = pick ? grant : '0;

  // the request into the arbiter
  xreq_t pick_xreq;

  always_comb begin
    pick_xreq = '0;
    pick_xreq.port = grant_index;
    pick_xreq.pin = 1'b0;
    pick_xreq.page_req = 1'b1;
    pick_xreq.req.prefetch = 1'b0;
    pick_xreq.req.slot = '0;
    pick_xreq.req.did = in_buf_q[grant_index].did;
    pick_xreq.req.pid = in_buf_q[grant_index].pid_valid ? in_buf_q[grant_index].pid : '0;
    pick_xreq.req.vpn = in_buf_q[grant_index].page;
    pick_xreq.req.access.write = in_buf_q[grant_index].write;
    pick_xreq.req.access.exec = in_buf_q[grant_index].exec;
    pick_xreq.req.access.priv = in_buf_q[grant_index].priv;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      present_q <= 1'b0;
      flight_q  <= 1'b0;
    end else begin
      present_q <= pick || (present_q && !req_out.ready);
      flight_q  <= pick || (flight_q && !path_in.outcome_valid);
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick) begin
      present_data_q <= pick_xreq;
      flight_port_q  <= grant_index;
      flight_req_q   <= in_buf_q[grant_index];
    end
  end

  assign req_out.valid = present_q;
  assign req_out.data  = present_data_q;

  // outcome of the request in flight
  logic outcome;
  logic last;
  logic ring_open;
  logic ring_accept;
  logic auto_outcome;
  prg_code_e outcome_code;

  logic [PORT_W-1:0] outcome_port;

  assign outcome = path_in.outcome_valid;
  assign outcome_port = path_in.outcome.port;
  assign last = flight_req_q.last;

  always_comb begin
    if (!path_in.outcome.record) begin
      outcome_code = PRG_INVALID;
    end else if (ring_open) begin
      outcome_code = PRG_SUCCESS;
    end else begin
      outcome_code = PRG_FAILURE;
    end
  end

  assign auto_outcome = outcome && last && !ring_accept;

  // ring side
  logic done_valid;
  logic [PORT_W-1:0] done_port;
  logic convert_valid;
  prq_entry_t convert_entry;
  logic ring_busy;
  prq_entry_t offer_entry;

  assign offer_entry.port = outcome_port;
  assign offer_entry.req  = flight_req_q;

  lgn_prq_ring u_ring (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .csr            (csr),
      .mem_wr         (mem_wr),
      .offer_i        (outcome && path_in.outcome.record),
      .entry_i        (offer_entry),
      .open_o         (ring_open),
      .accept_o       (ring_accept),
      .done_valid_o   (done_valid),
      .done_port_o    (done_port),
      .convert_allow_i(!auto_outcome),
      .convert_valid_o(convert_valid),
      .convert_o      (convert_entry),
      .busy_o         (ring_busy)
  );

  // automatic answers, at most one a cycle
  logic auto_valid;
  logic [PORT_W-1:0] auto_port;
  page_rsp_t auto_rsp;

  assign auto_valid = auto_outcome || (convert_valid && convert_entry.req.last);
  assign auto_port  = auto_outcome ? outcome_port : convert_entry.port;

  always_comb begin
    if (auto_outcome) begin
      auto_rsp.did = flight_req_q.did;
      auto_rsp.pid = flight_req_q.pid;
      auto_rsp.pid_valid = flight_req_q.pid_valid;
      auto_rsp.group = flight_req_q.group;
      auto_rsp.code = outcome_code;
    end else begin
      auto_rsp.did = convert_entry.req.did;
      auto_rsp.pid = convert_entry.req.pid;
      auto_rsp.pid_valid = convert_entry.req.pid_valid;
      auto_rsp.group = convert_entry.req.group;
      auto_rsp.code = PRG_FAILURE;
    end

    // a response without a valid process ID carries PID 0, as a PRGR does
    if (!auto_rsp.pid_valid) begin
      auto_rsp.pid = '0;
    end
  end

  // reservations per port
  logic [NUM_PORTS-1:0] release_port;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_reserve
    assign release_port[p] =
        (outcome && !ring_accept && outcome_port == PORT_W'(p)) ||
        (done_valid && done_port == PORT_W'(p)) ||
        (convert_valid && convert_entry.port == PORT_W'(p));
  end

  assign reserved_d = (reserved_q & ~release_port) | picked;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reserved_q <= '0;
    end else begin
      reserved_q <= reserved_d;
    end
  end

  // PRGR accept, counting a reservation taken or acknowledged in the same cycle
  localparam int unsigned BOOKED_W = RSP_COUNT_W + 1;

  logic [NUM_PORTS-1:0] prgr_push;
  logic [NUM_PORTS-1:0] booked;
  logic [BOOKED_W-1:0] prgr_booked;
  logic prgr_room;
  logic [PORT_W-1:0] prgr_port;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_booked
    assign booked[p] = (reserved_q[p] && !(done_valid && done_port == PORT_W'(p))) || picked[p];
  end

  assign prgr_port = prgr_in.data.port;
  assign prgr_booked = BOOKED_W'(rsp_count[prgr_port]) + BOOKED_W'(booked[prgr_port]);
  assign prgr_room = prgr_booked < BOOKED_W'(PRQ_RSP_DEPTH);
  assign prgr_in.accept = prgr_in.valid && prgr_room;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_rsp
    assign prgr_push[p] = prgr_in.accept && (prgr_port == PORT_W'(p));

    lgn_prq_rsp_buf u_rsp_buf (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .auto_valid_i(auto_valid && (auto_port == PORT_W'(p))),
        .auto_i      (auto_rsp),
        .prgr_valid_i(prgr_push[p]),
        .prgr_i      (prgr_in.data.rsp),
        .rsp_valid_o (out_valid[p]),
        .rsp_o       (out_rsp[p]),
        .rsp_ready_i (out_ready[p]),
        .count_o     (rsp_count[p])
    );
  end

  // stale tracking of held records, one per port at most
  logic [NUM_PORTS-1:0] flight_onehot;
  logic [NUM_PORTS-1:0] held;
  logic [NUM_PORTS-1:0] stale_q;
  logic [NUM_PORTS-1:0] stale_d;
  logic inval;

  assign inval = path_in.inval_valid;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_stale
    assign flight_onehot[p] = flight_q && (flight_port_q == PORT_W'(p));
    assign held[p] = reserved_q[p] && !flight_onehot[p];
    assign stale_d[p] = (outcome && ring_accept && outcome_port == PORT_W'(p)) ?
        (path_in.outcome.stale || inval) : (held[p] && !release_port[p] && (stale_q[p] || inval));
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stale_q <= '0;
    end else begin
      stale_q <= stale_d;
    end
  end

  assign sync.prq_stale = (|(held & (stale_q | {NUM_PORTS{inval}}))) ||
      (outcome && (path_in.outcome.stale || inval));

  // events and activity
  assign perf.prq_record = done_valid;
  assign perf.prq_auto = auto_valid;

  assign pending_o = (|in_full_q) || (|out_valid);
  assign busy_o = present_q || flight_q || (|reserved_q) || ring_busy || pending_o;

endmodule
