module lgn_prq_tb;

  import lgn_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  lgn_prq_port_if ports[NUM_PORTS] ();
  lgn_stream_if #(.T(xreq_t)) req_out ();
  lgn_prq_path_if path ();
  lgn_prgr_if prgr ();
  lgn_mem_wr_if mem ();
  lgn_pq_csr_if csr ();
  lgn_sync_status_if sync ();
  lgn_perf_if perf ();
  logic hold;
  logic pending;
  logic busy;

  lgn_prq dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .ports    (ports),
      .req_out  (req_out),
      .path_in  (path),
      .prgr_in  (prgr),
      .mem_wr   (mem),
      .csr      (csr),
      .sync     (sync),
      .perf     (perf),
      .hold_i   (hold),
      .pending_o(pending),
      .busy_o   (busy)
  );

  int errors = 0;

  function automatic void fail(input string msg);
    errors++;
    if (errors <= 30) $display("FAIL t=%0t %s", $time, msg);
  endfunction

  // knobs of the current phase
  int offer_pct = 30;
  int last_pct = 50;
  int grant_pct = 70;
  int record_pct = 70;
  int stale_pct = 10;
  int inval_pct = 3;
  int path_delay_max = 12;
  int ready_pct = 70;
  int error_pct = 0;
  int latency_max = 8;
  int msi_pct = 0;
  int prgr_pct = 5;
  int take_pct = 80;
  int consume_pct = 30;
  int hold_pct = 0;
  logic software_on = 1'b1;
  logic head_clear = 1'b0;

  // statistics
  int recorded = 0;
  int answered = 0;
  int dropped = 0;
  int overflows = 0;
  int write_errors = 0;
  int taken_back = 0;
  int prgr_refused = 0;
  int prgr_accepted = 0;
  int msis = 0;
  int codes_seen[16];

  // record layout, from the field positions of the record format
  typedef logic [3:0][63:0] record_words_t;

  function automatic record_words_t layout(input int port, input page_req_t req);
    record_words_t words;
    words = '0;
    words[0][0] = req.read;
    words[0][1] = req.write;
    words[0][2] = req.exec;
    words[0][3] = req.priv;
    words[0][4] = req.last;
    words[0][5] = req.pid_valid;
    words[0][9:8] = 2'(port);
    words[0][31:16] = req.did;
    words[0][51:32] = req.pid;
    words[0][60:52] = req.group;
    words[1] = {req.page, 12'd0};
    return words;
  endfunction

  function automatic page_rsp_t answer_of(input page_req_t req, input int code);
    page_rsp_t rsp;
    rsp.did = req.did;
    rsp.pid = req.pid_valid ? req.pid : '0;
    rsp.pid_valid = req.pid_valid;
    rsp.group = req.group;
    rsp.code = prg_code_e'(code);
    return rsp;
  endfunction

  function automatic page_req_t random_request();
    page_req_t req;
    req.did = 16'($urandom_range(0, 3));
    req.pid = 20'($urandom);
    req.pid_valid = $urandom_range(0, 1);
    req.read = $urandom_range(0, 1);
    req.write = $urandom_range(0, 1);
    req.exec = $urandom_range(0, 1);
    req.priv = $urandom_range(0, 1);
    req.page = {20'($urandom), 32'($urandom)};
    req.group = 9'($urandom);
    req.last = ($urandom_range(0, 99) < last_pct);
    return req;
  endfunction

  // device side: requests held until taken, responses taken at random
  page_req_t dev_req[NUM_PORTS];
  logic dev_valid[NUM_PORTS];
  logic dev_take[NUM_PORTS];
  logic devices_on = 1'b1;
  logic dev_ready[NUM_PORTS];
  logic rsp_valid[NUM_PORTS];
  page_rsp_t rsp[NUM_PORTS];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_dev
    assign ports[p].req_valid = dev_valid[p];
    assign ports[p].req = dev_req[p];
    assign ports[p].rsp_ready = dev_take[p];
    assign dev_ready[p] = ports[p].req_ready;
    assign rsp_valid[p] = ports[p].rsp_valid;
    assign rsp[p] = ports[p].rsp;

    always @(negedge clk) begin
      if (!rst_n) begin
        dev_valid[p] <= 1'b0;
      end else if (!dev_valid[p] || dev_ready[p]) begin
        dev_valid[p] <= devices_on && ($urandom_range(0, 99) < offer_pct);
        dev_req[p]   <= random_request();
      end
      dev_take[p] <= ($urandom_range(0, 99) < take_pct);
    end
  end

  // central path: the one request taken is answered after a random delay
  logic path_busy = 1'b0;
  int flight_port;
  int unsigned path_due;
  int unsigned cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  always @(negedge clk) begin
    req_out.ready <= rst_n && ($urandom_range(0, 99) < grant_pct);
    path.outcome_valid <= 1'b0;
    path.inval_valid <= rst_n && ($urandom_range(0, 99) < inval_pct);
    if (rst_n && path_busy && cycle >= path_due) begin
      path.outcome_valid <= 1'b1;
      path.outcome.port <= flight_port;
      path.outcome.record <= ($urandom_range(0, 99) < record_pct);
      path.outcome.stale <= ($urandom_range(0, 99) < stale_pct);
      path_busy <= 1'b0;
    end
  end

  // memory: writes taken with random ready, answered in order after a random delay
  typedef struct {
    logic is_msi;
    logic err;
    int unsigned due;
  } pending_t;

  pending_t mem_pending[$];
  logic [63:0] memory[logic [PA_W-1:0]];

  always @(negedge clk) begin
    mem.req_ready <= rst_n && ($urandom_range(0, 99) < ready_pct);
    mem.rsp_valid <= 1'b0;
    mem.rsp_err   <= 1'b0;
    if (rst_n && mem_pending.size() > 0 && mem_pending[0].due <= cycle && $urandom_range(
            0, 1
        )) begin
      mem.rsp_valid <= 1'b1;
      mem.rsp_err   <= mem_pending[0].err;
    end
  end

  assign mem.rsp_data = '0;
  assign mem.rsp_tag  = '0;

  // register block: WERR is set by a write error and cleared by software
  logic werr_reg;
  logic werr_clear;

  always @(posedge clk) begin
    if (!rst_n) werr_reg <= 1'b0;
    else if (csr.write_error || csr.msi_error) werr_reg <= 1'b1;
    else if (werr_clear) werr_reg <= 1'b0;
  end

  assign csr.werr = werr_reg;

  // reference model
  typedef struct {
    int port;
    page_req_t req;
    logic stale;
    logic doomed;
  } record_t;

  page_req_t port_queue[NUM_PORTS][$];
  page_rsp_t prgr_owed[NUM_PORTS][$];
  page_rsp_t auto_owed[NUM_PORTS][$];
  int maybe_reserved[NUM_PORTS];
  logic reserved_m[NUM_PORTS];
  record_t records[$];
  record_t committed[$];
  logic flight_m;
  logic granted_m;
  page_req_t flight_req;
  logic [QUEUE_IDX_W-1:0] tail_m;
  logic [QUEUE_IDX_W-1:0] head_sw;
  logic enable_prev;
  logic stop_m;
  int free_prev;
  int msi_owed;
  int autos_expected;
  int autos_seen;
  logic write_open;
  logic write_is_msi;
  logic present_prev;
  logic handshake_prev;
  logic hold_prev;

  function automatic logic [QUEUE_IDX_W-1:0] ring_mask();
    return ~(12'hFFF << csr.size_log2);
  endfunction

  function automatic int free_count(input logic [QUEUE_IDX_W-1:0] tail,
                                    input logic [QUEUE_IDX_W-1:0] head, input int held);
    int ring_free;
    ring_free = int'(ring_mask()) - int'((tail - head) & ring_mask());
    return (ring_free > held) ? ring_free - held : 0;
  endfunction

  function automatic int booked(input int p);
    return prgr_owed[p].size() + auto_owed[p].size() + int'(reserved_m[p]);
  endfunction

  task automatic reset_model();
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_queue[p].delete();
      prgr_owed[p].delete();
      auto_owed[p].delete();
      maybe_reserved[p] = 0;
      reserved_m[p] = 1'b0;
    end
    records.delete();
    committed.delete();
    mem_pending.delete();
    flight_m = 1'b0;
    granted_m = 1'b0;
    path_busy = 1'b0;
    tail_m = '0;
    enable_prev = 1'b0;
    stop_m = 1'b0;
    free_prev = 0;
    msi_owed = 0;
    write_open = 1'b0;
    present_prev = 1'b0;
    handshake_prev = 1'b0;
    autos_expected = 0;
    autos_seen = 0;
  endtask

  // an answer owed to the device for the request in flight or a record
  function automatic void owe(input int p, input page_req_t req, input int code);
    auto_owed[p].push_back(answer_of(req, code));
    autos_expected++;
    answered++;
    codes_seen[code]++;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_model();
    end else begin
      logic open;
      logic error_now;
      logic any_held_stale;
      logic any_candidate_stale;
      logic outcome_auto;
      logic ended_stale;
      int prgr_limit[NUM_PORTS];

      ended_stale = 1'b0;
      open = csr.enable && enable_prev && !werr_reg && !stop_m;
      error_now = 1'b0;
      outcome_auto = 1'b0;

      if (csr.tail !== tail_m) fail($sformatf("PQ_TAIL %0d, model %0d", csr.tail, tail_m));
      foreach (records[i]) begin
        if (!records[i].doomed && !csr.busy) fail("PQ_STATUS.BUSY clear with records held");
      end

      // no ready during a hold
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (hold && dev_ready[p]) fail($sformatf("port %0d ready during a hold", p));
      end

      // requests accepted from the devices
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (dev_valid[p] && dev_ready[p]) port_queue[p].push_back(dev_req[p]);
      end

      // a new request presented to the arbiter: the oldest of its port, one at a time
      if (req_out.valid && (!present_prev || handshake_prev)) begin
        int p;
        p = int'(req_out.data.port);
        if (flight_m) fail("second page request in the central path");
        if (hold_prev) fail("page request taken during a hold");
        if (reserved_m[p]) fail($sformatf("port %0d presented with a reservation held", p));
        if (port_queue[p].size() == 0) begin
          fail($sformatf("request presented for port %0d with none accepted", p));
        end else begin
          page_req_t expected;
          expected = port_queue[p].pop_front();
          if (!req_out.data.page_req || req_out.data.pin || req_out.data.req.prefetch ||
              req_out.data.req.slot != '0 || req_out.data.req.did != expected.did ||
              req_out.data.req.pid != (expected.pid_valid ? expected.pid : 20'd0) ||
              req_out.data.req.vpn != expected.page ||
              req_out.data.req.access != {expected.write, expected.exec, expected.priv})
            fail($sformatf("request of port %0d differs from the one the device sent", p));
          flight_req = expected;
        end
        flight_m = 1'b1;
        granted_m = 1'b0;
        flight_port = p;
        reserved_m[p] = 1'b1;
        if (booked(p) > PRQ_RSP_DEPTH) fail($sformatf("port %0d taken without room", p));
      end
      if (req_out.valid && req_out.ready) begin
        granted_m = 1'b1;
        path_busy = 1'b1;
        path_due  = cycle + $urandom_range(1, path_delay_max);
      end
      present_prev   = req_out.valid;
      handshake_prev = req_out.valid && req_out.ready;

      // room as the unit sees it in this cycle, before any end or delivery
      for (int p = 0; p < NUM_PORTS; p++) begin
        prgr_limit[p] = booked(p) + maybe_reserved[p] +
            int'(port_queue[p].size() > 0 && !reserved_m[p]);
      end

      // write requests
      if (mem.req_valid && mem.req_ready) begin
        pending_t item;
        if (write_open) fail("second write while one is outstanding");
        item.err = ($urandom_range(0, 99) < error_pct);
        item.due = cycle + $urandom_range(0, latency_max);
        if (mem.req_beats == '0) begin
          item.is_msi = 1'b1;
          msis++;
          if (msi_owed == 0) fail("MSI write without a request from the register block");
          else msi_owed--;
          if (mem.req_addr !== csr.msi_addr || mem.req_data[0] !== {csr.msi_data, csr.msi_data} ||
              mem.req_strb[0] !== (csr.msi_addr[2] ? 8'hF0 : 8'h0F))
            fail("MSI write wrong");
        end else begin
          item.is_msi = 1'b0;
          if (records.size() == 0) begin
            fail("record write with no record to write");
          end else if (mem.req_addr !== ({csr.base_ppn, 12'd0} + 48'(tail_m) * 32) ||
                       mem.req_beats !== 2'd3 || mem.req_strb !== '1 ||
                       mem.req_data !== layout(
                  records[0].port, records[0].req
              )) begin
            fail($sformatf(
                 "record write wrong: addr %h tail %0d data %h expected %h",
                 mem.req_addr,
                 tail_m,
                 mem.req_data,
                 layout(
                     records[0].port, records[0].req
                 )
                 ));
          end
        end
        if (mem.req_atomic !== 1'b0) fail("ring write marked atomic");
        write_open   = 1'b1;
        write_is_msi = item.is_msi;
        mem_pending.push_back(item);
      end

      // write responses
      if (mem.rsp_valid) begin
        pending_t item;
        item = mem_pending.pop_front();
        write_open = 1'b0;
        if (item.is_msi) begin
          if (csr.msi_error !== item.err || csr.write_error || csr.record_written)
            fail("MSI response reported wrongly");
          if (item.err) error_now = 1'b1;
        end else if (item.err) begin
          if (!csr.write_error || csr.record_written || perf.prq_record)
            fail("record write error not reported");
          error_now = 1'b1;
          write_errors++;
        end else if (open && records.size() > 0 && !records[0].doomed) begin
          record_t rec;
          rec = records.pop_front();
          ended_stale = rec.stale || path.inval_valid;
          if (!csr.record_written || !perf.prq_record) fail("record write not reported");
          tail_m = (tail_m + 1'b1) & ring_mask();
          reserved_m[rec.port] = 1'b0;
          committed.push_back(rec);
          recorded++;
        end else begin
          if (csr.record_written || perf.prq_record) fail("tail moved for a record taken back");
        end
      end else if (csr.record_written || csr.write_error || csr.msi_error || perf.prq_record) begin
        fail("completion pulse without a response");
      end

      // outcome of the request in flight
      if (path.outcome_valid) begin
        int   p;
        logic last;
        p = flight_port;
        last = flight_req.last;
        if (!flight_m || !granted_m) fail("outcome delivered without a request taken");
        flight_m = 1'b0;
        if (!path.outcome.record) begin
          if (last) owe(p, flight_req, 1);
        end else if (open && free_prev > 0) begin
          record_t rec;
          rec.port = p;
          rec.req = flight_req;
          rec.stale = path.outcome.stale || path.inval_valid;
          rec.doomed = 1'b0;
          records.push_back(rec);
        end else if (open) begin
          overflows++;
          if (last) owe(p, flight_req, 0);
        end else begin
          if (last) owe(p, flight_req, 15);
        end
        if (path.outcome.record && open && free_prev == 0 && !csr.overflow)
          fail("overflow not reported");
        if (csr.overflow && !(path.outcome.record && open && free_prev == 0))
          fail("overflow reported without a full ring");
        if (!(path.outcome.record && open && free_prev > 0)) begin
          reserved_m[p] = 1'b0;
          if (!last) dropped++;
          outcome_auto = last;
        end
      end else if (csr.overflow) begin
        fail("overflow without an outcome");
      end
      if (outcome_auto && !perf.prq_auto) fail("automatic answer of an outcome not counted");

      // records taken back while the ring is closed: answers owed, reservations released
      if (!open || error_now) begin
        foreach (records[i]) begin
          if (!records[i].doomed) begin
            records[i].doomed = 1'b1;
            taken_back++;
            if (records[i].req.last) begin
              owe(records[i].port, records[i].req, 15);
              reserved_m[records[i].port] = 1'b0;
            end else begin
              maybe_reserved[records[i].port]++;
              reserved_m[records[i].port] = 1'b0;
              dropped++;
            end
          end
        end
      end
      if (error_now) stop_m = 1'b1;
      else if (werr_reg) stop_m = 1'b0;
      if (perf.prq_auto) autos_seen++;

      // stale page requests must be reported
      any_held_stale = 1'b0;
      any_candidate_stale = ended_stale ||
          (path.outcome_valid && (path.outcome.stale || path.inval_valid));
      foreach (records[i]) begin
        if (path.inval_valid) records[i].stale = 1'b1;
        if (records[i].stale && !records[i].doomed) any_held_stale = 1'b1;
        if (records[i].stale) any_candidate_stale = 1'b1;
      end
      if (path.outcome_valid && path.outcome.record && (path.outcome.stale || path.inval_valid))
        any_held_stale = 1'b1;
      if (any_held_stale && !sync.prq_stale) fail("stale record not reported");
      if (sync.prq_stale && !any_candidate_stale) fail("stale reported with none held");

      // PRGR: taken while the port has room, else refused
      if (prgr.valid) begin
        int p;
        p = int'(prgr.data.port);
        if (prgr.accept) begin
          prgr_owed[p].push_back(prgr.data.rsp);
          prgr_accepted++;
        end else begin
          prgr_refused++;
          if (prgr_limit[p] < PRQ_RSP_DEPTH)
            fail($sformatf("PRGR for port %0d refused with room", p));
        end
      end else if (prgr.accept) begin
        fail("PRGR accept without a command");
      end

      // responses received by the devices
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (rsp_valid[p] && dev_take[p]) begin
          if (prgr_owed[p].size() > 0 && rsp[p] == prgr_owed[p][0]) begin
            void'(prgr_owed[p].pop_front());
          end else if (auto_owed[p].size() > 0 && rsp[p] == auto_owed[p][0]) begin
            void'(auto_owed[p].pop_front());
          end else begin
            fail($sformatf("port %0d got a response that nothing owed: %p", p, rsp[p]));
          end
        end
        if (booked(p) > PRQ_RSP_DEPTH) fail($sformatf("port %0d overbooked", p));
      end

      // the register block asks for one MSI per pulse
      if (csr.msi_send) msi_owed++;


      if (csr.enable && !enable_prev) tail_m = '0;
      enable_prev = csr.enable;
      free_prev   = csr.enable ? free_count(tail_m, csr.head, records.size()) : 0;
    end
    hold_prev = hold;
  end

  // taken-back records leave once the unit reports none held
  always @(posedge clk) begin
    if (rst_n && !csr.busy && records.size() > 0) begin
      logic all_doomed;
      all_doomed = 1'b1;
      foreach (records[i]) if (!records[i].doomed) all_doomed = 1'b0;
      if (all_doomed) begin
        records.delete();
        for (int p = 0; p < NUM_PORTS; p++) maybe_reserved[p] = 0;
      end
    end
  end

  // PRGR commands, one-cycle pulses
  always @(negedge clk) begin
    prgr.valid <= rst_n && ($urandom_range(0, 99) < prgr_pct);
    prgr.data.port <= 2'($urandom);
    prgr.data.rsp.did <= 16'($urandom);
    prgr.data.rsp.pid_valid <= $urandom_range(0, 1);
    prgr.data.rsp.pid <= 20'($urandom);
    prgr.data.rsp.group <= 9'($urandom);
    prgr.data.rsp.code <= ($urandom_range(0, 1) != 0) ? PRG_SUCCESS : PRG_INVALID;
  end

  // register-block MSI pulses, at most one owed at a time
  always @(negedge clk) begin
    csr.msi_send <= rst_n && csr.msi_enable && (msi_owed == 0) && !write_open &&
        ($urandom_range(0, 99) < msi_pct);
  end

  // holds
  always @(negedge clk) begin
    if (hold_pct == 0) hold <= 1'b0;
    else if ($urandom_range(0, 99) < 5) hold <= ($urandom_range(0, 99) < hold_pct);
  end

  // software consumer: checks the record at the head and moves it on
  always @(negedge clk) begin
    if (!rst_n || head_clear) begin
      head_sw <= '0;
    end else if (software_on && csr.enable && enable_prev && head_sw != tail_m && $urandom_range(
            0, 99
        ) < consume_pct) begin
      if (committed.size() == 0) begin
        fail($sformatf("software sees a record never written (head %0d tail %0d)", head_sw, tail_m
             ));
      end else begin
        record_words_t expected;
        expected = layout(committed[0].port, committed[0].req);
        for (int i = 0; i < 4; i++) begin
          logic [PA_W-1:0] addr;
          addr = {csr.base_ppn, 12'd0} + 48'(head_sw) * 32 + 8 * i;
          if (!memory.exists(addr) || memory[addr] !== expected[i])
            fail($sformatf("record %0d word %0d in memory differs", head_sw, i));
        end
        void'(committed.pop_front());
      end
      head_sw <= (head_sw + 1'b1) & ring_mask();
    end
  end

  assign csr.head = head_sw;

  // memory contents, written when the write is taken and kept unless it fails
  record_words_t last_data;
  logic [PA_W-1:0] last_addr;

  always @(posedge clk) begin
    if (mem.req_valid && mem.req_ready && mem.req_beats != '0) begin
      last_data <= mem.req_data;
      last_addr <= mem.req_addr;
    end
    if (mem.rsp_valid && !mem.rsp_err && !write_is_msi) begin
      for (int i = 0; i < 4; i++) memory[last_addr+8*i] = last_data[i];
    end
  end

  task automatic configure(input int size, input logic msi, input logic [47:0] base);
    @(negedge clk);
    csr.enable = 1'b0;
    wait_idle();
    head_clear = 1'b1;
    @(negedge clk);
    head_clear = 1'b0;
    committed.delete();
    csr.size_log2  = 4'(size);
    csr.base_ppn   = base[47:12];
    csr.msi_enable = msi;
    csr.msi_addr   = {16'($urandom), 30'($urandom), 2'b00};
    csr.msi_data   = $urandom;
    repeat (2) @(negedge clk);
    clear_werr();
    csr.enable = 1'b1;
  endtask

  // software waits for BUSY=0 before it reuses the ring
  task automatic wait_idle();
    int guard;
    guard = 0;
    while (csr.busy && guard < 2000) begin
      @(negedge clk);
      guard++;
    end
    if (csr.busy) fail("PQ_STATUS.BUSY never cleared");
  endtask

  // software restarts the ring from its first slot
  task automatic restart_ring();
    head_clear = 1'b1;
    @(negedge clk);
    head_clear = 1'b0;
    committed.delete();
    csr.enable = 1'b1;
  endtask

  task automatic clear_werr();
    wait_idle();
    werr_clear = 1'b1;
    @(negedge clk);
    werr_clear = 1'b0;
  endtask

  task automatic drain();
    int guard;
    devices_on = 1'b0;
    prgr_pct = 0;
    msi_pct = 0;
    hold_pct = 0;
    take_pct = 100;
    software_on = 1'b1;
    consume_pct = 100;
    error_pct = 0;
    guard = 0;
    while ((busy || path_busy) && guard < 3000) begin
      @(negedge clk);
      guard++;
    end
    repeat (20) @(negedge clk);
    if (busy) fail("busy with nothing to do");
    if (pending) fail("pending with nothing to do");
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (port_queue[p].size() != 0) fail($sformatf("port %0d requests never taken", p));
      if (prgr_owed[p].size() != 0 || auto_owed[p].size() != 0)
        fail($sformatf("port %0d responses never delivered", p));
      if (reserved_m[p]) fail($sformatf("port %0d reservation never released", p));
    end
    if (records.size() != 0 || mem_pending.size() != 0) fail("records left after the drain");
    if (flight_m) fail("page request left in the central path");
    if (msi_owed != 0) fail("requested MSI never sent");
    if (autos_seen != autos_expected)
      fail($sformatf("PRQ_AUTO counted %0d, expected %0d", autos_seen, autos_expected));
    devices_on = 1'b1;
  endtask

  // reset values of every output, checked in the cycles after reset
  task automatic check_reset_outputs();
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (dev_ready[p] !== 1'b0 || rsp_valid[p] !== 1'b0)
        fail($sformatf("port %0d channel active in reset", p));
    end
    if (req_out.valid !== 1'b0 || mem.req_valid !== 1'b0) fail("request valid in reset");
  endtask

  initial begin
    csr.enable = 1'b0;
    csr.size_log2 = '0;
    csr.base_ppn = '0;
    csr.msi_enable = 1'b0;
    csr.msi_addr = '0;
    csr.msi_data = '0;
    werr_clear = 1'b0;
    hold = 1'b0;
    repeat (3) @(negedge clk);
    check_reset_outputs();
    rst_n = 1'b1;

    // records only, no errors, software keeps up
    configure(4, 1'b0, 48'h0000_1234_5000);
    record_pct = 100;
    prgr_pct   = 0;
    repeat (1500) @(negedge clk);
    drain();

    // disabled ring: response failure or drop
    configure(3, 1'b0, 48'h0000_2000_0000);
    csr.enable = 1'b0;
    record_pct = 80;
    repeat (800) @(negedge clk);
    drain();

    // full ring: success and overflow, no software
    configure(2, 1'b0, 48'h0000_8000_0000);
    software_on = 1'b0;
    record_pct  = 100;
    repeat (1000) @(negedge clk);
    software_on = 1'b1;
    consume_pct = 10;
    repeat (500) @(negedge clk);
    drain();

    // devices that stop taking responses: PRGRs refused
    configure(4, 1'b0, 48'h0000_3000_0000);
    take_pct   = 0;
    prgr_pct   = 30;
    record_pct = 50;
    repeat (600) @(negedge clk);
    take_pct = 50;
    repeat (400) @(negedge clk);
    drain();

    // disable with records queued behind a slow memory
    for (int round = 0; round < 8; round++) begin
      configure(4, 1'b0, {4'd0, 32'($urandom), 12'd0});
      record_pct  = 100;
      latency_max = 60;
      ready_pct   = 30;
      offer_pct   = 60;
      repeat ($urandom_range(100, 300)) @(negedge clk);
      csr.enable = 1'b0;
      repeat (200) @(negedge clk);
      latency_max = 8;
      ready_pct   = 70;
      offer_pct   = 30;
      drain();
    end

    // write errors with records queued
    for (int round = 0; round < 8; round++) begin
      configure(5, 1'b0, {4'd0, 32'($urandom), 12'd0});
      record_pct  = 100;
      latency_max = 40;
      offer_pct   = 60;
      error_pct   = 0;
      repeat ($urandom_range(50, 200)) @(negedge clk);
      error_pct = 100;
      repeat (100) @(negedge clk);
      error_pct = 0;
      repeat (200) @(negedge clk);
      clear_werr();
      repeat (300) @(negedge clk);
      latency_max = 8;
      offer_pct   = 30;
      drain();
    end

    // random traffic with backpressure, errors, disables, holds, PRGRs and MSIs
    for (int phase = 0; phase < 16; phase++) begin
      configure($urandom_range(1, 6), $urandom_range(0, 1), {4'd0, 32'($urandom), 12'd0});
      offer_pct = $urandom_range(5, 80);
      last_pct = $urandom_range(20, 90);
      grant_pct = $urandom_range(20, 100);
      record_pct = $urandom_range(30, 100);
      stale_pct = $urandom_range(0, 40);
      inval_pct = $urandom_range(0, 10);
      path_delay_max = $urandom_range(1, 30);
      ready_pct = $urandom_range(20, 100);
      error_pct = (phase % 4 == 1) ? 10 : 0;
      latency_max = $urandom_range(0, 30);
      msi_pct = $urandom_range(0, 10);
      prgr_pct = $urandom_range(0, 30);
      take_pct = $urandom_range(10, 100);
      consume_pct = $urandom_range(5, 60);
      hold_pct = (phase % 3 == 2) ? 40 : 0;
      for (int step = 0; step < 4; step++) begin
        repeat ($urandom_range(200, 500)) @(negedge clk);
        if (phase % 4 == 3) begin
          csr.enable = 1'b0;
          repeat ($urandom_range(10, 100)) @(negedge clk);
          wait_idle();
          restart_ring();
        end
        if (werr_reg) begin
          error_pct = 0;
          clear_werr();
        end
      end
      drain();
    end

    // reset in the middle of traffic
    for (int round = 0; round < 4; round++) begin
      configure(4, 1'b1, 48'h0000_4000_0000);
      offer_pct = 50;
      prgr_pct = 10;
      msi_pct = 5;
      record_pct = 70;
      repeat ($urandom_range(100, 400)) @(negedge clk);
      rst_n = 1'b0;
      repeat (2) @(negedge clk);
      check_reset_outputs();
      rst_n = 1'b1;
      csr.enable = 1'b0;
      clear_werr();
      head_clear = 1'b1;
      @(negedge clk);
      head_clear = 1'b0;
      csr.enable = 1'b1;
      repeat (600) @(negedge clk);
      drain();
    end

    if (recorded < 200 || answered < 200 || dropped < 50 || overflows < 20 ||
        write_errors < 8 || taken_back < 20 || prgr_refused < 10 || prgr_accepted < 100 ||
        codes_seen[0] < 10 || codes_seen[1] < 10 || codes_seen[15] < 10 || msis < 10)
      fail($sformatf(
           "too little traffic: %0d recorded, %0d answered, %0d dropped, %0d overflows, %0d write errors, %0d taken back, PRGR %0d/%0d refused, %0d MSIs",
           recorded,
           answered,
           dropped,
           overflows,
           write_errors,
           taken_back,
           prgr_refused,
           prgr_accepted + prgr_refused,
           msis
           ));
    $display(
        "prq: %0d recorded, %0d answered (success %0d, invalid %0d, failure %0d), %0d dropped, %0d overflows, %0d write errors, %0d taken back, PRGR %0d accepted %0d refused, %0d MSIs",
        recorded, answered, codes_seen[0], codes_seen[1], codes_seen[15], dropped, overflows,
        write_errors, taken_back, prgr_accepted, prgr_refused, msis);
    if (errors == 0) $display("PASS");
    else begin
      $display("FAIL %0d errors", errors);
      $error("unit test failed");
    end
    $finish;
  end

endmodule
