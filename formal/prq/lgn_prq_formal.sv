module lgn_prq_formal
  import lgn_pkg::*;
  import lgn_prq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // devices
    input logic      [NUM_PORTS-1:0] dev_valid_i,
    input page_req_t [NUM_PORTS-1:0] dev_req_i,
    input logic      [NUM_PORTS-1:0] dev_take_i,

    // central path
    input logic req_ready_i,
    input logic outcome_valid_i,
    input logic outcome_record_i,
    input logic outcome_stale_i,
    input logic inval_valid_i,

    // command queue
    input logic  prgr_valid_i,
    input prgr_t prgr_i,

    // memory
    input logic wr_ready_i,
    input logic wr_rsp_valid_i,
    input logic wr_rsp_err_i,

    // registers
    input logic [       PPN_W-1:0] base_ppn_i,
    input logic [QUEUE_SIZE_W-1:0] size_log2_i,
    input logic [ QUEUE_IDX_W-1:0] head_i,
    input logic                    enable_i,
    input logic                    werr_i,
    input logic                    msi_enable_i,
    input logic [        PA_W-1:0] msi_addr_i,
    input logic [  MSI_DATA_W-1:0] msi_data_i,
    input logic                    msi_send_i,

    input logic              hold_i,
    input logic              watch_i,
    input logic [PORT_W-1:0] watch_port_i
);

  lgn_prq_port_if ports[NUM_PORTS] ();
  lgn_stream_if #(.T(xreq_t)) req_out ();
  lgn_prq_path_if path ();
  lgn_prgr_if prgr ();
  lgn_mem_wr_if mem_wr ();
  lgn_pq_csr_if csr ();
  lgn_sync_status_if sync ();
  lgn_perf_if perf ();
  logic pending;
  logic busy;
  logic granted;
  logic [PORT_W-1:0] granted_port;

  logic [NUM_PORTS-1:0] dev_ready;
  logic [NUM_PORTS-1:0] rsp_valid;
  logic [NUM_PORTS-1:0][RSP_COUNT_W-1:0] rsp_count;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign ports[p].req_valid = dev_valid_i[p];
    assign ports[p].req = dev_req_i[p];
    assign ports[p].rsp_ready = dev_take_i[p];
    assign dev_ready[p] = ports[p].req_ready;
    assign rsp_valid[p] = ports[p].rsp_valid;
    assign rsp_count[p] = u_dut.g_rsp[p].u_rsp_buf.count_q;
  end

  assign req_out.ready = req_ready_i;
  assign path.outcome_valid = outcome_valid_i;
  assign path.outcome.port = granted_port;
  assign path.outcome.record = outcome_record_i;
  assign path.outcome.stale = outcome_stale_i;
  assign path.inval_valid = inval_valid_i;
  assign prgr.valid = prgr_valid_i;
  assign prgr.data = prgr_i;
  assign mem_wr.req_ready = wr_ready_i;
  assign mem_wr.rsp_valid = wr_rsp_valid_i;
  assign mem_wr.rsp_err = wr_rsp_err_i;
  assign mem_wr.rsp_data = '0;
  assign mem_wr.rsp_tag = '0;
  assign csr.base_ppn = base_ppn_i;
  assign csr.size_log2 = size_log2_i;
  assign csr.head = head_i;
  assign csr.enable = enable_i;
  assign csr.werr = werr_i;
  assign csr.msi_enable = msi_enable_i;
  assign csr.msi_addr = msi_addr_i;
  assign csr.msi_data = msi_data_i;
  assign csr.msi_send = msi_send_i;

  lgn_prq u_dut (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .ports    (ports),
      .req_out  (req_out),
      .path_in  (path),
      .prgr_in  (prgr),
      .mem_wr   (mem_wr),
      .csr      (csr),
      .sync     (sync),
      .perf     (perf),
      .hold_i   (hold_i),
      .pending_o(pending),
      .busy_o   (busy)
  );

  // start in reset
  logic initialized = 1'b0;

  always_ff @(posedge clk_i) begin
    initialized <= initialized || !rst_ni;
  end

  assume property (@(posedge clk_i) initialized || !rst_ni);

  // devices hold a request until it is taken
  logic      [NUM_PORTS-1:0] dev_waiting;
  page_req_t [NUM_PORTS-1:0] dev_held;

  always_ff @(posedge clk_i) begin
    dev_waiting <= rst_ni ? (dev_valid_i & ~dev_ready) : '0;
    dev_held    <= dev_req_i;
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_dev
    assume property (@(posedge clk_i) !dev_waiting[p] ||
        (dev_valid_i[p] && dev_req_i[p] == dev_held[p]));
  end

  // the central path answers the one request the arbiter took, on its port

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      granted <= 1'b0;
    end else if (req_out.valid && req_ready_i) begin
      granted <= 1'b1;
      granted_port <= req_out.data.port;
    end else if (outcome_valid_i) begin
      granted <= 1'b0;
    end
  end

  assume property (@(posedge clk_i) !outcome_valid_i || granted);

  // memory answers writes in order, one response per write taken
  logic [1:0] writes_open;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      writes_open <= '0;
    end else begin
      writes_open <= writes_open + 2'(mem_wr.req_valid && wr_ready_i) - 2'(wr_rsp_valid_i);
    end
  end

  assume property (@(posedge clk_i) !wr_rsp_valid_i || writes_open != '0);

  // registers: ring layout changes only while disabled and idle, WERR is set only by the unit
  logic                    enable_past;
  logic                    busy_past;
  logic [       PPN_W-1:0] base_past;
  logic [QUEUE_SIZE_W-1:0] size_past;
  logic                    werr_past;
  logic                    error_past;

  always_ff @(posedge clk_i) begin
    enable_past <= enable_i;
    busy_past   <= csr.busy;
    base_past   <= base_ppn_i;
    size_past   <= size_log2_i;
    werr_past   <= werr_i;
    error_past  <= rst_ni && (csr.write_error || csr.msi_error);
  end

  assume property (@(posedge clk_i) size_log2_i <= QUEUE_SIZE_W'(12));
  assume property (@(posedge clk_i) !initialized || !(enable_past || busy_past) ||
      (base_ppn_i == base_past && size_log2_i == size_past));
  assume property (@(posedge clk_i) !initialized || !werr_i || werr_past || error_past);
  assume property (@(posedge clk_i) !initialized || rst_ni || !werr_i);

  // at most one request in the central path
  logic path_open;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      path_open <= 1'b0;
    end else if (req_out.valid && req_ready_i) begin
      path_open <= 1'b1;
    end else if (outcome_valid_i) begin
      path_open <= 1'b0;
    end
  end

  a_one_in_path :
  assert property (@(posedge clk_i) !initialized || !rst_ni || !req_out.valid || !path_open);

  // no response buffer overflows
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_room
    a_rsp_room :
    assert property (@(posedge clk_i) !initialized || !rst_ni ||
        32'(rsp_count[p]) + 32'(u_dut.reserved_q[p]) <= PRQ_RSP_DEPTH);

    logic [2:0] pushes;

    assign pushes = 3'(u_dut.auto_valid && u_dut.auto_port == PORT_W'(p)) + 3'(u_dut.prgr_push[p]);

    a_rsp_push_room :
    assert property (@(posedge clk_i) !initialized || !rst_ni ||
        32'(rsp_count[p]) + 32'(pushes) - 32'(rsp_valid[p] && dev_take_i[p]) <= PRQ_RSP_DEPTH);
  end

  // every empty buffer is ready from the first cycle after reset on, unless held
  logic running;

  always_ff @(posedge clk_i) begin
    running <= rst_ni;
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_ready
    a_ready_idle :
    assert property (@(posedge clk_i) !initialized || !rst_ni || !running || hold_i ||
        u_dut.in_full_q[p] || dev_ready[p]);
  end

  // a PRGR is refused only when the entries and the reservations left fill its buffer
  logic [PORT_W-1:0] prgr_port;
  logic prgr_acknowledged;

  assign prgr_port = prgr_i.port;
  assign prgr_acknowledged = u_dut.done_valid && u_dut.done_port == prgr_port;

  a_prgr_refused :
  assert property (@(posedge clk_i) !initialized || !rst_ni || !prgr_valid_i || prgr.accept ||
      32'(rsp_count[prgr_port]) + 32'(u_dut.reserved_q[prgr_port] && !prgr_acknowledged) +
      32'(u_dut.picked[prgr_port]) >= PRQ_RSP_DEPTH);

  // watched request: one accepted request chosen freely, followed to its end
  typedef enum logic [2:0] {
    WATCH_NONE,
    WATCH_BUFFER,
    WATCH_FLIGHT,
    WATCH_HELD,
    WATCH_ENDED
  } watch_e;

  typedef struct packed {
    logic [1:0] page;
    logic [1:0] group;
    logic [1:0] did;
    logic last;
  } tag_t;

  function automatic tag_t tag_of(input page_req_t req);
    tag_t tag;
    tag.page  = req.page[1:0];
    tag.group = req.group[1:0];
    tag.did   = req.did[1:0];
    tag.last  = req.last;
    return tag;
  endfunction

  watch_e watch_q;
  logic [PORT_W-1:0] wport;
  tag_t wtag;
  logic ahead_q;
  logic [NUM_PORTS-1:0] accepted;
  logic start;
  logic [PORT_W-1:0] wport_pick;

  assign wport_pick = watch_port_i;

  assign accepted = dev_valid_i & dev_ready;
  assign start = watch_i && watch_q == WATCH_NONE && accepted[wport_pick];


  // ends of the watched port's requests, by kind
  logic w_outcome;
  logic w_recorded;
  logic w_taken_back;
  logic w_answered;
  logic w_end;
  logic w_picked;
  logic w_record_load;

  assign w_outcome = outcome_valid_i && granted_port == wport;
  assign w_recorded = u_dut.done_valid && u_dut.done_port == wport;
  assign w_taken_back = u_dut.convert_valid && u_dut.convert_entry.port == wport;
  assign w_answered = u_dut.auto_valid && u_dut.auto_port == wport;
  assign w_end = u_dut.release_port[wport];
  assign w_picked = u_dut.picked[wport];
  assign w_record_load = u_dut.u_ring.record_load && u_dut.u_ring.record_head.port == wport;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      watch_q <= WATCH_NONE;
    end else begin
      case (watch_q)
        WATCH_NONE: if (start) watch_q <= WATCH_BUFFER;
        WATCH_BUFFER: if (w_picked) watch_q <= WATCH_FLIGHT;
        WATCH_FLIGHT: begin
          if (w_outcome) watch_q <= u_dut.ring_accept ? WATCH_HELD : WATCH_ENDED;
        end
        WATCH_HELD: if (w_end) watch_q <= WATCH_ENDED;
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      wport <= wport_pick;
      wtag  <= tag_of(dev_req_i[wport_pick]);
    end
  end

  // an earlier request of the watched port still owed an end
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ahead_q <= 1'b0;
    end else if (start) begin
      ahead_q <= u_dut.reserved_q[wport_pick] && !u_dut.release_port[wport_pick];
    end else if (watch_q == WATCH_BUFFER && w_end) begin
      ahead_q <= 1'b0;
    end
  end

  logic watching;

  assign watching = initialized && rst_ni;

  // the watched request stays where it is until it moves on, with its fields
  a_watch_buffer :
  assert property (@(posedge clk_i) !watching || watch_q != WATCH_BUFFER ||
      (u_dut.in_full_q[wport] && tag_of(
      u_dut.in_buf_q[wport]
  ) == wtag));

  a_watch_flight :
  assert property (@(posedge clk_i) !watching || watch_q != WATCH_FLIGHT ||
      (u_dut.flight_q && u_dut.flight_port_q == wport && tag_of(
      u_dut.flight_req_q
  ) == wtag && u_dut.reserved_q[wport]));

  a_watch_held :
  assert property (@(posedge clk_i) !watching || watch_q != WATCH_HELD ||
      (u_dut.reserved_q[wport] && !u_dut.flight_onehot[wport]));

  // port order: taken into the central path only after every earlier request of its port ended
  a_watch_order :
  assert property (@(posedge clk_i) !watching || watch_q != WATCH_BUFFER || !w_picked ||
      (!ahead_q && !u_dut.reserved_q[wport]));

  // a record written for the watched port while the watched request is held is that request
  a_watch_record :
  assert property (@(posedge clk_i) !watching || watch_q != WATCH_HELD || !w_record_load || tag_of(
      u_dut.u_ring.record_head.req
  ) == wtag);

  // exactly one end: recorded, answered or (last=0 only) dropped
  logic w_ends;
  logic w_dropped;

  assign w_ends = (watch_q == WATCH_FLIGHT && w_outcome && !u_dut.ring_accept) ||
      (watch_q == WATCH_HELD && w_end);
  assign w_dropped = w_end && !w_recorded && !w_answered;

  a_watch_end :
  assert property (@(posedge clk_i) !watching || !w_ends ||
      (w_end && 2'(w_recorded) + 2'(w_answered) + 2'(w_dropped) == 2'd1));

  a_watch_drop :
  assert property (@(posedge clk_i) !watching || !w_ends || !w_dropped || !wtag.last);

  a_watch_answer :
  assert property (@(posedge clk_i) !watching || !w_ends || !w_answered ||
      (wtag.last && u_dut.auto_rsp.group[1:0] == wtag.group &&
       u_dut.auto_rsp.did[1:0] == wtag.did));

  a_watch_recorded :
  assert property (@(posedge clk_i) !watching || !w_ends || !w_recorded || watch_q == WATCH_HELD);

  // no other end of the watched port while the watched request is in the central path or held
  a_watch_alone :
  assert property (@(posedge clk_i) !watching ||
      !(watch_q == WATCH_FLIGHT || watch_q == WATCH_HELD) || !w_end || w_ends ||
      (watch_q == WATCH_FLIGHT && w_outcome));

  a_watch_no_outcome :
  assert property (@(posedge clk_i) !watching || watch_q != WATCH_HELD || !w_outcome);

  // a reservation is given back only by an end
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_release
    a_release_reserved :
    assert property (@(posedge clk_i) !initialized || !rst_ni || !u_dut.release_port[p] ||
        u_dut.reserved_q[p]);
  end

  // helper invariants of the record buffer for the induction of the data task
  localparam int unsigned REC_PTR_W = $clog2(PRQ_REC_DEPTH);

  logic [REC_PTR_W-1:0] rec_read;
  logic [REC_PTR_W-1:0] rec_write;
  logic [RECORD_COUNT_W-1:0] rec_count;
  logic [PRQ_REC_DEPTH-1:0] rec_valid;
  prq_entry_t rec_entry[PRQ_REC_DEPTH];

  assign rec_read  = u_dut.u_ring.u_records.read_ptr;
  assign rec_write = u_dut.u_ring.u_records.write_ptr;
  assign rec_count = u_dut.u_ring.u_records.count;

  for (genvar i = 0; i < PRQ_REC_DEPTH; i++) begin : g_rec
    assign rec_entry[i] = u_dut.u_ring.u_records.mem[i];
    assign rec_valid[i] = 32'(REC_PTR_W'(REC_PTR_W'(i) - rec_read)) < 32'(rec_count);
  end

  h_rec_pointers :
  assert property (@(posedge clk_i) !initialized || !rst_ni ||
      (rec_write == REC_PTR_W'(rec_read + REC_PTR_W'(rec_count)) &&
       32'(rec_count) <= PRQ_REC_DEPTH));

  h_rec_reservations :
  assert property (@(posedge clk_i) !initialized || !rst_ni || 32'($countones(
      u_dut.reserved_q
  )) == 32'(rec_count) + 32'(u_dut.flight_q));

  h_rec_doomed :
  assert property (@(posedge clk_i) !initialized || !rst_ni || u_dut.u_ring.doomed_q <= rec_count);

  h_path :
  assert property (@(posedge clk_i) !initialized || !rst_ni ||
      (granted == (u_dut.flight_q && !u_dut.present_q) &&
       (!granted || granted_port == u_dut.flight_port_q) &&
       (!u_dut.present_q || u_dut.flight_q) &&
       (!u_dut.present_q || req_out.data.port == u_dut.flight_port_q)));

  // writer states, by the encoding of the ring side
  localparam logic [2:0] STATE_RECORD_WAIT = 3'd2;
  localparam logic [2:0] STATE_RECORD = 3'd1;
  localparam logic [2:0] STATE_MSI = 3'd3;
  localparam logic [2:0] STATE_MSI_WAIT = 3'd4;

  h_writer :
  assert property (@(posedge clk_i) !initialized || !rst_ni ||
      ((!u_dut.u_ring.head_in_flight || rec_count != '0) &&
       u_dut.u_ring.state_q <= STATE_MSI_WAIT &&
       u_dut.u_ring.req_valid_q == (u_dut.u_ring.state_q == STATE_RECORD ||
                                    u_dut.u_ring.state_q == STATE_MSI) &&
       writes_open == 2'(u_dut.u_ring.state_q == STATE_RECORD_WAIT ||
                         u_dut.u_ring.state_q == STATE_MSI_WAIT)));

  h_flight_reserved :
  assert property (@(posedge clk_i) !initialized || !rst_ni || !u_dut.flight_q ||
      u_dut.reserved_q[u_dut.flight_port_q]);

  for (genvar i = 0; i < PRQ_REC_DEPTH; i++) begin : g_rec_held
    h_rec_port_held :
    assert property (@(posedge clk_i) !initialized || !rst_ni || !rec_valid[i] ||
        u_dut.held[rec_entry[i].port]);

    for (genvar j = i + 1; j < PRQ_REC_DEPTH; j++) begin : g_rec_pair
      h_rec_ports_differ :
      assert property (@(posedge clk_i) !initialized || !rst_ni || !rec_valid[i] ||
          !rec_valid[j] || rec_entry[i].port != rec_entry[j].port);
    end
  end

  logic [PRQ_REC_DEPTH-1:0] rec_watched;

  for (genvar i = 0; i < PRQ_REC_DEPTH; i++) begin : g_rec_watch
    assign rec_watched[i] = rec_valid[i] && rec_entry[i].port == wport && tag_of(
        rec_entry[i].req
    ) == wtag;
  end

  h_watch_entry :
  assert property (@(posedge clk_i) !watching || watch_q != WATCH_HELD || rec_watched != '0);

endmodule
