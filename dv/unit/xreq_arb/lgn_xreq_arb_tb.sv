module lgn_xreq_arb_tb;

  import lgn_pkg::*;

  localparam int unsigned CYCLES = 20000;
  localparam int unsigned RESET_AT = 9000;
  localparam int unsigned NUM_REQUESTERS = NUM_PORTS + 1;
  localparam int unsigned REQUESTER_PRQ = NUM_PORTS;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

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
  logic busy;

  lgn_xreq_arb u_dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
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

  // port signals as arrays
  logic     [NUM_PORTS-1:0] port_valid;
  tbu_req_t                 port_req   [NUM_PORTS];
  logic     [NUM_PORTS-1:0] port_ready;
  logic     [NUM_PORTS-1:0] rsp_valid;
  tbu_rsp_t                 rsp        [NUM_PORTS];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign ports[p].req_valid = port_valid[p];
    assign ports[p].req = port_req[p];
    assign port_ready[p] = ports[p].req_ready;
    assign rsp_valid[p] = ports[p].rsp_valid;
    assign rsp[p] = ports[p].rsp;
  end

  int errors = 0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("FAIL t=%0t %s", $time, msg);
  endfunction

  // stimulus knobs, changed per phase
  int req_rate = 60;
  int ready_rate = 70;
  int credit_rate = 40;
  int rsp_rate = 50;
  int accept_rate = 50;
  int room_rate = 100;
  int prq_rate = 30;

  // random payloads
  function automatic tbu_req_t random_req();
    tbu_req_t r;
    r.prefetch = 1'($urandom_range(0, 1));
    r.slot = MB_IDX_W'($urandom);
    r.did = DID_W'($urandom);
    r.pid = PID_W'($urandom);
    r.vpn = {20'($urandom), 32'($urandom)};
    r.access = 3'($urandom);
    return r;
  endfunction

  function automatic crsp_t random_crsp(bit allow_page_req);
    crsp_t c;
    fault_cause_e causes[10] = '{
        CAUSE_NONE,
        CAUSE_DDT_INVALID,
        CAUSE_CTX_INVALID,
        CAUSE_CTX_MISCONFIG,
        CAUSE_PT_INVALID,
        CAUSE_DIR_ACCESS,
        CAUSE_FAULT_ALL,
        CAUSE_S1_PAGE_FAULT,
        CAUSE_GUEST_PAGE_FAULT,
        CAUSE_ACCESS_FAULT
    };
    c = '0;
    c.kind = ($urandom_range(0, 9) == 0) ? CRSP_INVAL : CRSP_XLATE;
    c.req.port = PORT_W'($urandom);
    c.req.pin = ($urandom_range(0, 7) == 0);
    c.req.page_req = allow_page_req && !c.req.pin && ($urandom_range(0, 5) == 0);
    c.req.req = random_req();
    c.stale = 1'($urandom);
    c.status = xlate_status_e'($urandom_range(0, 3));
    c.entry = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    c.cause = causes[$urandom_range(0, 9)];
    c.s1_table = 1'($urandom);
    c.gppn = {6'($urandom), 32'($urandom)};
    c.ctx_stall = 1'($urandom);
    c.ctx_suppress = ($urandom_range(0, 3) == 0);
    c.ctx_pide = 1'($urandom);
    c.ctx_pre = 1'($urandom);
    c.pin_done = 1'($urandom);
    c.inval = {$urandom, $urandom, $urandom, $urandom};
    return c;
  endfunction

  function automatic xreq_t random_page_req();
    xreq_t x;
    x = '0;
    x.port = PORT_W'($urandom);
    x.page_req = 1'b1;
    x.req.did = DID_W'($urandom);
    x.req.pid = PID_W'($urandom);
    x.req.vpn = {20'($urandom), 32'($urandom)};
    x.req.access = 3'($urandom);
    return x;
  endfunction

  function automatic marker_t random_marker();
    marker_t m;
    m.kind  = marker_kind_e'($urandom_range(0, 1));
    m.port  = PORT_W'($urandom);
    m.slot  = MB_IDX_W'($urandom);
    m.retry = 1'($urandom);
    return m;
  endfunction

  // reference model of the arbiter
  int model_credits[NUM_PORTS];
  int model_prq_credits;
  int model_last;
  bit model_lock;
  int model_lock_port;
  int outstanding[$];

  // reference model of the router
  int model_source_last;
  bit exp_valid;
  bit [NUM_PORTS-1:0] exp_ports;
  tbu_rsp_t exp_rsp;
  bit exp_pin_valid;
  pin_rsp_t exp_pin;
  bit exp_outcome_valid;
  prq_outcome_t exp_outcome;
  bit exp_inval;

  // source side drivers
  logic credit_valid;
  credit_t credit_data;
  logic prq_valid;
  xreq_t prq_data;
  int grants[NUM_REQUESTERS];
  int accepted[3];
  bit [NUM_PORTS-1:0] port_taken;
  bit prq_taken;
  bit [2:0] source_taken;

  // cases that the run must reach
  int hints;
  int outcomes;
  int invals;
  int tlb_room_holds;
  int ptw_room_holds;
  int prq_credit_waits;
  int prq_locks;


  assign prq_req.valid = prq_valid;
  assign prq_req.data = prq_data;

  assign credit_in.valid = credit_valid;
  assign credit_in.data = credit_data;

  task automatic model_reset();
    for (int p = 0; p < NUM_PORTS; p++) model_credits[p] = PORT_CREDITS;
    model_prq_credits = PRQ_CREDITS;
    model_last = NUM_REQUESTERS - 1;
    model_lock = 0;
    model_source_last = 2;
    exp_valid = 0;
    exp_ports = '0;
    exp_pin_valid = 0;
    exp_outcome_valid = 0;
    exp_inval = 0;
    outstanding.delete();
  endtask

  task automatic drive_idle();
    port_valid = '0;
    prq_valid = 1'b0;
    prq_data = '0;
    req_out.ready = 1'b0;
    credit_valid = 1'b0;
    credit_data = '0;
    tlb_rsp.valid = 1'b0;
    ptw_rsp.valid = 1'b0;
    marker_in.valid = 1'b0;
    fault.accept = 1'b0;
    fault.room = 1'b1;
    for (int p = 0; p < NUM_PORTS; p++) port_req[p] = '0;
    tlb_rsp.data   = '0;
    ptw_rsp.data   = '0;
    marker_in.data = '0;
  endtask

  // fault rules of the router
  function automatic bit demand_fault(crsp_t c);
    return (c.kind == CRSP_XLATE) && !c.req.pin && !c.req.page_req && (c.status == XS_FAULT) &&
        !c.req.req.prefetch;
  endfunction

  function automatic bit page_hint(crsp_t c);
    return demand_fault(c) && c.ctx_pre &&
        ((c.cause == CAUSE_S1_PAGE_FAULT) || (c.cause == CAUSE_GUEST_PAGE_FAULT));
  endfunction

  function automatic bit needs_record(crsp_t c);
    return demand_fault(c) && !c.ctx_suppress && !page_hint(c);
  endfunction

  // expected TBU answer for an accepted crsp
  function automatic void expect_crsp(crsp_t c, bit accept, output bit fault_offer,
                                      output fault_rec_t rec);
    bit walker;
    walker = (c.cause == CAUSE_S1_PAGE_FAULT) || (c.cause == CAUSE_GUEST_PAGE_FAULT) ||
        (c.cause == CAUSE_ACCESS_FAULT);
    fault_offer = 0;
    rec = '0;
    exp_rsp = '0;
    exp_ports = '0;
    exp_pin_valid = 0;
    exp_pin = '0;
    exp_outcome_valid = 0;
    exp_outcome = '0;
    exp_inval = 0;
    if (c.kind == CRSP_INVAL) begin
      exp_rsp.kind = TRSP_INVAL;
      exp_rsp.inval = c.inval;
      exp_ports = '1;
      exp_inval = 1;
      invals++;
    end else if (c.req.page_req) begin
      exp_outcome_valid  = 1;
      exp_outcome.port   = c.req.port;
      exp_outcome.record = c.status == XS_OK;
      exp_outcome.stale  = c.stale;
      outcomes++;
    end else if (c.req.pin) begin
      exp_pin_valid = 1;
      exp_pin.pin_done = c.pin_done;
      exp_pin.stale = c.stale;
      exp_pin.status = c.status;
    end else begin
      exp_rsp.kind = TRSP_XLATE;
      exp_rsp.slot = c.req.req.slot;
      exp_rsp.stale = c.stale;
      exp_rsp.entry = c.entry;
      exp_ports[c.req.port] = 1'b1;
      fault_offer = needs_record(c);
      if (c.status == XS_OK) exp_rsp.status = TBU_OK;
      else if (page_hint(c)) exp_rsp.status = TBU_PAGE_REQ;
      else if (fault_offer && accept && c.ctx_stall && walker) exp_rsp.status = TBU_STALL;
      else exp_rsp.status = TBU_TERMINATE;
      if (page_hint(c)) hints++;
      rec.cause = c.cause;
      rec.access = c.req.req.access;
      rec.s1_table = c.s1_table;
      rec.stalled = c.ctx_stall && walker;
      rec.pide = c.ctx_pide;
      rec.stall_tag = {c.req.port, c.req.req.slot};
      rec.did = c.req.req.did;
      rec.pid = c.req.req.pid;
      rec.iova_page = c.req.req.vpn;
      rec.gpa_page = (c.cause == CAUSE_GUEST_PAGE_FAULT) ? c.gppn : '0;
    end
  endfunction

  // checks on the sampled state just before each rising edge
  task automatic check_cycle();
    bit [NUM_REQUESTERS-1:0] eligible;
    int expect_port;
    xreq_t expect_req;
    bit [2:0] src_valid;
    int expect_src;
    bit fault_offer;
    fault_rec_t rec;

    // router register from the previous acceptance
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (rsp_valid[p] != exp_ports[p]) fail($sformatf("port %0d rsp_valid %0b", p, rsp_valid[p]));
      else if (rsp_valid[p] && rsp[p] != exp_rsp)
        fail($sformatf("port %0d rsp %p expected %p", p, rsp[p], exp_rsp));
    end
    if (pin_rsp.valid != exp_pin_valid) fail("pin_rsp valid");
    else if (pin_rsp.valid && pin_rsp.data != exp_pin) fail("pin_rsp payload");
    if (prq_path.outcome_valid != exp_outcome_valid) fail("prq_path outcome_valid");
    else if (prq_path.outcome_valid && prq_path.outcome != exp_outcome)
      fail($sformatf("prq_path outcome %p expected %p", prq_path.outcome, exp_outcome));
    if (prq_path.inval_valid != exp_inval) fail("prq_path inval_valid");

    // arbiter grant
    for (int p = 0; p < NUM_PORTS; p++) eligible[p] = port_valid[p] && (model_credits[p] > 0);
    eligible[REQUESTER_PRQ] = prq_valid && (model_prq_credits > 0);
    if (prq_valid && model_prq_credits == 0) prq_credit_waits++;
    expect_port = -1;
    if (model_lock) begin
      expect_port = model_lock_port;
      if (!eligible[model_lock_port]) fail("locked requester lost its request");
      if (model_lock_port == REQUESTER_PRQ) prq_locks++;
    end else begin
      for (int k = 1; k <= NUM_REQUESTERS; k++) begin
        int p;
        p = (model_last + k) % NUM_REQUESTERS;
        if (eligible[p] && expect_port < 0) expect_port = p;
      end
    end
    expect_req = '0;
    if (expect_port == REQUESTER_PRQ) begin
      expect_req = prq_data;
      expect_req.page_req = 1'b1;
      expect_req.pin = 1'b0;
    end else if (expect_port >= 0) begin
      expect_req.port = PORT_W'(expect_port);
      expect_req.req  = port_req[expect_port];
    end
    if (req_out.valid != (expect_port >= 0)) fail("req_out.valid");
    if (expect_port >= 0 && req_out.valid && req_out.data != expect_req)
      fail($sformatf("requester %0d granted %p", expect_port, req_out.data));
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (port_ready[p] != (req_out.ready && p == expect_port)) fail($sformatf("req_ready %0d", p));
    end
    if (prq_req.ready != (req_out.ready && expect_port == REQUESTER_PRQ)) fail("prq_req.ready");

    // router acceptance under the room rule
    if (!fault.room && tlb_rsp.valid && needs_record(tlb_rsp.data)) begin
      tlb_room_holds++;
      if (tlb_rsp.ready) fail("tlb fault that needs a record taken without room");
    end
    if (!fault.room && ptw_rsp.valid && needs_record(ptw_rsp.data)) begin
      ptw_room_holds++;
      if (ptw_rsp.ready) fail("walker fault that needs a record taken without room");
    end
    src_valid[0] = tlb_rsp.valid && (fault.room || !needs_record(tlb_rsp.data));
    src_valid[1] = ptw_rsp.valid && (fault.room || !needs_record(ptw_rsp.data));
    src_valid[2] = marker_in.valid;
    expect_src   = -1;
    for (int k = 1; k <= 3; k++) begin
      int s;
      s = (model_source_last + k) % 3;
      if (src_valid[s] && expect_src < 0) expect_src = s;
    end
    if (tlb_rsp.ready != (expect_src == 0) || ptw_rsp.ready != (expect_src == 1) ||
        marker_in.ready != (expect_src == 2))
      fail($sformatf("router choice expected source %0d", expect_src));

    // expected contents of the register in the next cycle
    fault_offer = 0;
    rec = '0;
    exp_ports = '0;
    exp_pin_valid = 0;
    exp_outcome_valid = 0;
    exp_inval = 0;
    if (expect_src == 0) expect_crsp(tlb_rsp.data, fault.accept, fault_offer, rec);
    else if (expect_src == 1) expect_crsp(ptw_rsp.data, fault.accept, fault_offer, rec);
    else if (expect_src == 2) begin
      exp_rsp = '0;
      if (marker_in.data.kind == MARK_FLIP) begin
        exp_rsp.kind = TRSP_FLIP;
        exp_ports = '1;
      end else begin
        exp_rsp.kind = TRSP_RESUME;
        exp_rsp.slot = marker_in.data.slot;
        exp_rsp.resume_retry = marker_in.data.retry;
        exp_ports[marker_in.data.port] = 1'b1;
      end
    end
    if (fault.valid != fault_offer) fail("fault offer");
    else if (fault.valid && fault.rec != rec)
      fail($sformatf("fault record %p expected %p", fault.rec, rec));

    // model state updates at the edge
    source_taken = '0;
    port_taken   = '0;
    prq_taken    = 0;
    if (expect_src >= 0) begin
      source_taken[expect_src] = 1'b1;
      model_source_last = expect_src;
      accepted[expect_src]++;
    end
    if (credit_valid && credit_data.page_req) model_prq_credits++;
    else if (credit_valid) model_credits[credit_data.port]++;
    if (expect_port >= 0 && req_out.ready) begin
      if (expect_port == REQUESTER_PRQ) begin
        model_prq_credits--;
        prq_taken = 1;
      end else begin
        model_credits[expect_port]--;
        port_taken[expect_port] = 1'b1;
      end
      model_last = expect_port;
      outstanding.push_back(expect_port);
      grants[expect_port]++;
    end
    model_lock = (expect_port >= 0) && !req_out.ready;
    model_lock_port = expect_port;
  endtask

  // new stimulus after each rising edge
  task automatic drive_cycle();
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (port_taken[p]) port_valid[p] = 1'b0;
      if (!port_valid[p] && $urandom_range(0, 99) < req_rate) begin
        port_valid[p] = 1'b1;
        port_req[p]   = random_req();
      end
    end
    if (prq_taken) prq_valid = 1'b0;
    if (!prq_valid && $urandom_range(0, 99) < prq_rate) begin
      prq_valid = 1'b1;
      prq_data  = random_page_req();
    end
    req_out.ready = $urandom_range(0, 99) < ready_rate;

    // the port field of a page-request credit is random because it must not be looked at
    credit_valid  = 1'b0;
    if (outstanding.size() > 0 && $urandom_range(0, 99) < credit_rate) begin
      int pick;
      pick = $urandom_range(0, outstanding.size() - 1);
      credit_valid = 1'b1;
      credit_data.page_req = outstanding[pick] == REQUESTER_PRQ;
      credit_data.port = credit_data.page_req ? PORT_W'($urandom) : PORT_W'(outstanding[pick]);
      outstanding.delete(pick);
    end

    if (source_taken[0]) tlb_rsp.valid = 1'b0;
    if (!tlb_rsp.valid && $urandom_range(0, 99) < rsp_rate) begin
      tlb_rsp.valid = 1'b1;
      tlb_rsp.data  = random_crsp(1);
    end
    if (source_taken[1]) ptw_rsp.valid = 1'b0;
    if (!ptw_rsp.valid && $urandom_range(0, 99) < rsp_rate) begin
      ptw_rsp.valid = 1'b1;
      ptw_rsp.data  = random_crsp(0);
    end
    if (source_taken[2]) marker_in.valid = 1'b0;
    if (!marker_in.valid && $urandom_range(0, 99) < rsp_rate / 2) begin
      marker_in.valid = 1'b1;
      marker_in.data  = random_marker();
    end
    fault.accept = $urandom_range(0, 99) < accept_rate;
    fault.room   = $urandom_range(0, 99) < room_rate;
  endtask

  initial begin
    drive_idle();
    model_reset();
    port_taken   = '0;
    prq_taken    = 0;
    source_taken = '0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % 2000 == 0) begin
        req_rate = $urandom_range(10, 100);
        ready_rate = $urandom_range(20, 100);
        credit_rate = $urandom_range(5, 80);
        rsp_rate = $urandom_range(10, 100);
        accept_rate = $urandom_range(0, 100);
        room_rate = $urandom_range(20, 100);
        prq_rate = $urandom_range(5, 100);
      end
      if (cycle == RESET_AT) begin
        rst_n = 1'b0;
        drive_idle();
        repeat (3) @(negedge clk);
        model_reset();
        port_taken = '0;
        prq_taken = 0;
        source_taken = '0;
        rst_n = 1'b1;
      end
      @(posedge clk);
      check_cycle();
      @(negedge clk);
      drive_cycle();
    end

    // drain and idle
    req_rate = 0;
    prq_rate = 0;
    rsp_rate = 0;
    ready_rate = 100;
    credit_rate = 100;
    room_rate = 100;
    repeat (60) begin
      @(posedge clk);
      check_cycle();
      @(negedge clk);
      drive_cycle();
    end
    if (busy) fail("busy_o while idle");

    for (int p = 0; p < NUM_REQUESTERS; p++) begin
      if (grants[p] == 0) fail($sformatf("requester %0d never granted", p));
    end
    for (int s = 0; s < 3; s++) begin
      if (accepted[s] == 0) fail($sformatf("source %0d never accepted", s));
    end
    if (hints == 0) fail("no page-request hint");
    if (outcomes == 0) fail("no page-request outcome");
    if (invals == 0) fail("no invalidation marker");
    if (tlb_room_holds == 0) fail("no main-TLB fault held back by room");
    if (ptw_room_holds == 0) fail("no walker fault held back by room");
    if (prq_credit_waits == 0) fail("page request never waited for its credit");
    if (prq_locks == 0) fail("page request never held by a refused grant");
    $display("grants %0d %0d %0d %0d prq %0d, accepted tlb %0d ptw %0d marker %0d", grants[0],
             grants[1], grants[2], grants[3], grants[REQUESTER_PRQ], accepted[0], accepted[1],
             accepted[2]);
    $display(
        "hints %0d, outcomes %0d, invalidations %0d, room holds %0d %0d, credit waits %0d, locks %0d",
        hints, outcomes, invals, tlb_room_holds, ptw_room_holds, prq_credit_waits, prq_locks);
    if (errors == 0) $display("PASS");
    else $error("FAIL %0d errors", errors);
    $finish;
  end

endmodule
