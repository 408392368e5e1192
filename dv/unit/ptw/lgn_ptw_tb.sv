module lgn_ptw_tb #(
    parameter int unsigned WALK_SLOTS       = lgn_pkg::WALK_SLOTS,
    parameter int unsigned WALK_QUEUE_DEPTH = lgn_pkg::WALK_QUEUE_DEPTH
);

  import lgn_pkg::*;
  import lgn_ptw_tb_model::*;

  localparam longint unsigned PTE_V = 64'h01;
  localparam longint unsigned PTE_R = 64'h02;
  localparam longint unsigned PTE_W = 64'h04;
  localparam longint unsigned PTE_X = 64'h08;
  localparam longint unsigned PTE_U = 64'h10;
  localparam longint unsigned PTE_G = 64'h20;
  localparam longint unsigned PTE_A = 64'h40;
  localparam longint unsigned PTE_D = 64'h80;
  localparam longint unsigned LEAF_RW = PTE_V | PTE_R | PTE_W | PTE_U | PTE_A | PTE_D;
  localparam longint unsigned GUEST_TABLE_BASE = 64'h10000;  // guest page number

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;

  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  lgn_flow_if #(.T(walk_req_t)) walk ();
  lgn_stream_if #(.T(crsp_t)) rsp ();
  lgn_flow_if #(.T(tlb_fill_t)) fill ();
  lgn_flow_if #(.T(inval_t)) inval ();
  lgn_wc_if wc ();
  lgn_mem_rd_if rd ();
  lgn_mem_wr_if wr ();
  lgn_sync_status_if sync ();
  lgn_perf_if perf ();

  logic ptw_busy;
  logic wc_busy;

  lgn_walk_cache u_walk_cache (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .wc      (wc),
      .inval_in(inval),
      .busy_o  (wc_busy)
  );

  lgn_ptw #(
      .WALK_SLOTS      (WALK_SLOTS),
      .WALK_QUEUE_DEPTH(WALK_QUEUE_DEPTH)
  ) u_ptw (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .walk_in (walk),
      .rsp_out (rsp),
      .fill_out(fill),
      .inval_in(inval),
      .wc      (wc),
      .mem_rd  (rd),
      .mem_wr  (wr),
      .sync    (sync),
      .perf    (perf),
      .busy_o  (ptw_busy)
  );

  task automatic fail(string message);
    $display("FAIL t=%0d %s", cycle, message);
    $error("%s", message);
    errors++;
  endtask

  // system memory and page-table builder
  memory_c memory = new();
  longint unsigned next_page = 64'h100;
  longint unsigned guest_next[int];
  longint unsigned guest_stride = 1;
  longint unsigned guest_to_system[longint unsigned];

  function automatic longint unsigned alloc_pages(int count, int align);
    longint unsigned page;
    page = (next_page + align - 1) / align * align;
    next_page = page + count;
    return page;
  endfunction

  function automatic void s2_map(ctx_t ctx, longint unsigned gppn, longint unsigned spa, int level,
                                 longint unsigned flags);
    int top;
    longint unsigned table_ppn;
    top = (ctx.s2_fmt == S2_SV48X4) ? 3 : 2;
    table_ppn = ctx.s2_root;
    for (int l = top; l > level; l--) begin
      longint unsigned addr;
      longint unsigned pte;
      addr = table_ppn * 4096 + ((gppn >> (9 * l)) & ((l == top) ? 64'h7ff : 64'h1ff)) * 8;
      pte  = memory.peek(addr);
      if (!pte[0]) memory.poke(addr, (alloc_pages(1, 1) << 10) | PTE_V);
      table_ppn = (memory.peek(addr) >> 10) & PPN_FIELD;
    end
    memory.poke(
        table_ppn * 4096 + ((gppn >> (9 * level)) & ((level == top) ? 64'h7ff : 64'h1ff)) * 8,
        (spa << 10) | flags);
  endfunction

  function automatic longint unsigned s2_entry_addr(ctx_t ctx, longint unsigned gppn, int level);
    int top;
    longint unsigned table_ppn;
    top = (ctx.s2_fmt == S2_SV48X4) ? 3 : 2;
    table_ppn = ctx.s2_root;
    for (int l = top; l > level; l--) begin
      longint unsigned addr;
      addr = table_ppn * 4096 + ((gppn >> (9 * l)) & ((l == top) ? 64'h7ff : 64'h1ff)) * 8;
      table_ppn = (memory.peek(addr) >> 10) & PPN_FIELD;
    end
    return table_ppn * 4096 + ((gppn >> (9 * level)) & ((level == top) ? 64'h7ff : 64'h1ff)) * 8;
  endfunction

  // stage-1 tables of a nested context sit in guest memory mapped 4 KiB at a time
  function automatic longint unsigned alloc_table(ctx_t ctx, longint unsigned s2_flags);
    longint unsigned system_page;
    longint unsigned guest_page;
    system_page = alloc_pages(1, 1);
    if (ctx.mode != MODE_NESTED) return system_page;
    if (!guest_next.exists(ctx.vmid)) guest_next[ctx.vmid] = GUEST_TABLE_BASE;
    guest_page = guest_next[ctx.vmid];
    guest_next[ctx.vmid] += guest_stride;
    s2_map(ctx, guest_page, system_page, 0, s2_flags);
    guest_to_system[{ctx.vmid, guest_page[43:0]}] = system_page;
    return guest_page;
  endfunction

  function automatic longint unsigned table_system_page(ctx_t ctx, longint unsigned table_ppn);
    if (ctx.mode != MODE_NESTED) return table_ppn;
    return guest_to_system[{ctx.vmid, table_ppn[43:0]}];
  endfunction

  function automatic longint unsigned s1_entry_addr(ctx_t ctx, longint unsigned vpn, int level);
    int top;
    longint unsigned table_ppn;
    top = (ctx.s1_fmt == S1_SV48) ? 3 : 2;
    table_ppn = ctx.s1_root;
    for (int l = top; l > level; l--) begin
      longint unsigned addr;
      longint unsigned pte;
      addr = table_system_page(ctx, table_ppn) * 4096 + ((vpn >> (9 * l)) & 64'h1ff) * 8;
      pte  = memory.peek(addr);
      if (!pte[0]) memory.poke(addr, (alloc_table(ctx, LEAF_RW) << 10) | PTE_V);
      table_ppn = (memory.peek(addr) >> 10) & PPN_FIELD;
    end
    return table_system_page(ctx, table_ppn) * 4096 + ((vpn >> (9 * level)) & 64'h1ff) * 8;
  endfunction

  function automatic void s1_map(ctx_t ctx, longint unsigned vpn, longint unsigned out_page,
                                 int level, longint unsigned flags);
    memory.poke(s1_entry_addr(ctx, vpn, level), (out_page << 10) | flags);
  endfunction

  function automatic ctx_t make_ctx(ctx_mode_e mode, bit s1_fmt, bit s2_fmt, bit ade,
                                    logic [15:0] vmid, logic [15:0] asid);
    ctx_t ctx;
    ctx = '0;
    ctx.mode = mode;
    ctx.s1_fmt = s1_fmt_e'(s1_fmt);
    ctx.s2_fmt = s2_fmt_e'(s2_fmt);
    ctx.ade = ade;
    ctx.vmid = vmid;
    ctx.asid = asid;
    ctx.stall = vmid[0];
    ctx.suppress = vmid[1];
    ctx.pide = asid[0];
    ctx.pre = asid[1];
    if (mode != MODE_S1) ctx.s2_root = alloc_pages(4, 4);
    if (mode != MODE_S2) ctx.s1_root = alloc_table(ctx, LEAF_RW);
    return ctx;
  endfunction

  // requests and their expected answers
  typedef struct {
    walk_req_t request;
    longint push_cycle;
    longint stale_cycle;
    longint atomic_errors;
    bit pin_filled;
  } pending_t;

  pending_t pending[longint unsigned];
  walk_req_t send_queue[$];
  longint unsigned next_id = 1;
  longint inval_cycles[$];
  int answered = 0;
  int unanswered = 0;
  int answered_ok = 0;
  int answered_stale = 0;
  int causes[fault_cause_e];
  int table_faults = 0;
  int compare_failures = 0;
  int walk_starts = 0;
  int walk_reads = 0;
  int read_requests = 0;
  int atomics = 0;
  longint atomic_errors = 0;
  tlb_fill_t fills[$];
  crsp_t answers[longint unsigned];
  crsp_t fresh_ok[$];
  crsp_t all_ok[$];
  crsp_t fresh_pin_ok[$];
  bit replace_seen[string];
  // PINs inside by context, at most one each, so that a pinned fill names its PIN
  int pins_inside[longint unsigned];
  int pin_fresh_answers = 0;
  int pin_stale_answers = 0;

  function automatic walk_req_t make_request(ctx_t ctx, longint unsigned vpn, bit write, bit exec,
                                             bit priv, bit prefetch = 0, bit stale = 0,
                                             bit pin = 0);
    walk_req_t request;
    request = '0;
    request.req.pin = pin;
    request.replace = tlb_replace_t'($urandom);
    request.req.port = PORT_W'(next_id);
    request.req.req.slot = MB_IDX_W'(next_id >> 2);
    request.req.req.did = next_id[15:0];
    request.req.req.pid = next_id[35:16];
    request.req.req.vpn = vpn;
    request.req.req.access = '{write: write, exec: exec, priv: priv};
    request.req.req.prefetch = prefetch;
    request.ctx = ctx;
    request.ctx_idx = CTX_IDX_W'(ctx.vmid);
    request.stale = stale;
    next_id++;
    return request;
  endfunction

  function automatic longint unsigned request_id(xreq_t req);
    return {req.req.pid, req.req.did};
  endfunction

  // request driver
  int push_percent = 100;

  // a port's miss-buffer slot holds one request at a time, so a request waits while its port
  // and slot are in use, and at most one request per slot is past the main TLB
  localparam int unsigned PUSH_LIMIT = (WALK_QUEUE_DEPTH < NUM_PORTS * MB_DEPTH) ?
      WALK_QUEUE_DEPTH : NUM_PORTS * MB_DEPTH;

  function automatic bit slot_in_use(walk_req_t request);
    foreach (pending[id]) begin
      if (pending[id].request.req.port == request.req.port &&
          pending[id].request.req.req.slot == request.req.req.slot) begin
        return 1;
      end
    end
    return 0;
  endfunction

  always @(negedge clk) begin
    walk.valid <= 1'b0;
    if (rst_n && send_queue.size() != 0 && pending.size() < PUSH_LIMIT && !slot_in_use(
            send_queue[0]
        ) && $urandom_range(
            99
        ) < push_percent) begin
      walk.valid <= 1'b1;
      walk.data  <= send_queue.pop_front();
    end
  end

  // invalidation driver
  inval_t inval_next;
  bit inval_pending = 0;

  always @(negedge clk) begin
    inval.valid <= inval_pending;
    inval.data  <= inval_next;
    inval_pending = 0;
  end

  task automatic invalidate(inval_scope_e scope, logic [15:0] vmid = 0, logic [15:0] asid = 0,
                            bit asid_valid = 0);
    @(posedge clk);
    inval_next = '0;
    inval_next.scope = scope;
    inval_next.vmid = vmid;
    inval_next.asid = asid;
    inval_next.asid_valid = asid_valid;
    inval_pending = 1;
    @(posedge clk);
    @(posedge clk);
  endtask

  // response and fill monitor
  int ready_percent = 100;

  always @(negedge clk) rsp.ready <= ($urandom_range(99) < ready_percent);

  // a PIN whose walk's fill has left is no longer held by a later invalidation
  function automatic bit held_at_inval(pending_t entry, longint accept_cycle);
    if (entry.pin_filled) return 0;
    if (entry.request.stale) return 1;
    foreach (inval_cycles[i]) begin
      if (inval_cycles[i] >= entry.push_cycle && inval_cycles[i] < accept_cycle) return 1;
    end
    return 0;
  endfunction

  function automatic bit inval_at(longint at);
    foreach (inval_cycles[i]) if (inval_cycles[i] == at) return 1;
    return 0;
  endfunction

  function automatic bit same_result(crsp_t got, result_t want);
    if (!want.ok) begin
      return got.status == XS_FAULT && got.cause == want.cause &&
          got.s1_table == want.s1_table && got.gppn == VPN_W'(want.gppn);
    end
    return got.status == XS_OK && got.entry == want.entry;
  endfunction

  task automatic check_response(crsp_t got);
    longint unsigned id;
    pending_t entry;
    result_t then_result;
    result_t now_result;
    bit stale_expected;
    id = request_id(got.req);
    if (!pending.exists(id)) begin
      fail($sformatf("answer for unknown request %0d", id));
      return;
    end
    entry = pending[id];
    pending.delete(id);
    answers[id] = got;
    answered++;
    unanswered--;
    if (got.req != entry.request.req) fail($sformatf("request %0d: req field changed", id));
    if (got.kind != CRSP_XLATE || got.pin_done)
      fail($sformatf("request %0d: kind or pin_done", id));
    if (entry.request.req.pin) pins_inside[entry.request.ctx.vmid]--;
    if (got.ctx_stall != entry.request.ctx.stall || got.ctx_suppress != entry.request.ctx.suppress ||
        got.ctx_pide != entry.request.ctx.pide || got.ctx_pre != entry.request.ctx.pre) begin
      fail($sformatf("request %0d: context fields", id));
    end
    stale_expected = held_at_inval(entry, cycle);
    if (entry.request.req.pin && got.status == XS_OK) begin
      // a PIN's OK answer is fresh exactly when a pinned fill left while it was inside
      if (got.stale == entry.pin_filled)
        fail(
            $sformatf(
            "PIN %0d: stale %0b after %0s pinned fill", id, got.stale, entry.pin_filled ? "a" : "no"
            ));
      if (got.stale && !stale_expected)
        fail($sformatf("PIN %0d: stale answer without an invalidation", id));
      if (!got.stale) fresh_pin_ok.push_back(got);
      if (got.stale) pin_stale_answers++;
      else pin_fresh_answers++;
    end else if (got.stale != stale_expected && !(inval_at(cycle) && got.stale)) begin
      fail($sformatf("request %0d: stale %0b expected %0b", id, got.stale, stale_expected));
    end
    if (got.stale) answered_stale++;
    if (got.status == XS_FAULT) begin
      causes[got.cause]++;
      if (got.s1_table) table_faults++;
    end
    then_result = translate(
        memory,
        entry.request.ctx,
        entry.request.req.req.vpn,
        entry.request.req.req.access,
        entry.request.req.req.prefetch,
        entry.push_cycle
    );
    now_result = translate(
        memory,
        entry.request.ctx,
        entry.request.req.req.vpn,
        entry.request.req.req.access,
        entry.request.req.req.prefetch,
        64'h7fffffffffffffff
    );
    if (got.status == XS_FAULT && got.cause == CAUSE_ACCESS_FAULT && now_result.ok &&
        now_result.missing && atomic_errors > entry.atomic_errors) begin
      return;
    end
    if (!same_result(got, now_result) && !same_result(got, then_result)) begin
      fail($sformatf(
           "request %0d mode %0d vpn %h acc %b: got status %0d cause %h s1t %0b gppn %h entry %p, want ok %0b cause %h s1t %0b gppn %h entry %p",
           id,
           entry.request.ctx.mode,
           entry.request.req.req.vpn,
           entry.request.req.req.access,
           got.status,
           got.cause,
           got.s1_table,
           got.gppn,
           got.entry,
           now_result.ok,
           now_result.cause,
           now_result.s1_table,
           now_result.gppn,
           now_result.entry
           ));
    end
    if (got.status == XS_OK) begin
      answered_ok++;
      if (now_result.missing && entry.request.ctx.ade && !entry.request.req.req.prefetch) begin
        fail($sformatf("request %0d: answered before its accessed/dirty update", id));
      end
      all_ok.push_back(got);
      replace_seen[$sformatf("%h %h", got.entry, entry.request.replace)] = 1;
      if (!got.stale && !inval_at(cycle) && !entry.request.req.pin) fresh_ok.push_back(got);
    end
  endtask

  // stale status follows the requests held, one cycle behind
  task automatic check_stale_status();
    bit held;
    held = 0;
    foreach (pending[id]) if (held_at_inval(pending[id], cycle)) held = 1;
    if (sync.ptw_stale !== held)
      fail($sformatf("ptw_stale %0b expected %0b", sync.ptw_stale, held));
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      check_stale_status();
      if (inval.valid) inval_cycles.push_back(cycle);
      if (walk.valid) begin
        pending[request_id(
          walk.data.req
        )] =
        '{
            request: walk.data,
            push_cycle: cycle,
            stale_cycle: walk.data.stale ? cycle : -1,
            atomic_errors: atomic_errors,
            pin_filled: 0
        };
      end
      if (fill.valid) begin
        fills.push_back(fill.data);
        if (fill.data.pin)
          foreach (pending[id]) begin
            if (pending[id].request.req.pin && pending[id].request.ctx.vmid == fill.data.entry.vmid)
              pending[id].pin_filled = 1;
          end
      end
      if (rsp.valid && rsp.ready) check_response(rsp.data);
      if (perf.walk_start) walk_starts++;
      if (perf.walk_read) walk_reads++;
    end
  end

  // table reads: random acceptance and latency, responses one a cycle in any slot order
  typedef struct {
    longint due;
    logic [MEM_TAG_W-1:0] tag;
    longint unsigned addr;
  } read_t;

  read_t reads[$];
  longint unsigned read_log[$];
  int read_ready_percent = 100;
  int latency_min = 2;
  int latency_max = 12;
  bit tag_busy[8];
  int outstanding = 0;
  int max_outstanding = 0;

  always @(negedge clk) rd.req_ready <= ($urandom_range(99) < read_ready_percent);

  always @(posedge clk) begin
    if (!rst_n) begin
      reads.delete();
      foreach (tag_busy[i]) tag_busy[i] = 0;
      outstanding = 0;
    end else if (rd.req_valid && rd.req_ready) begin
      read_requests++;
      read_log.push_back(rd.req_addr);
      if (rd.req_beats != 0) fail("table read longer than one doubleword");
      if (tag_busy[rd.req_tag]) fail($sformatf("second read outstanding on slot %0d", rd.req_tag));
      tag_busy[rd.req_tag] = 1;
      outstanding++;
      if (outstanding > max_outstanding) max_outstanding = outstanding;
      reads.push_back('{due: cycle + $urandom_range(latency_max, latency_min), tag: rd.req_tag,
                      addr: rd.req_addr});
    end
  end

  always @(negedge clk) begin
    rd.rsp_valid <= 1'b0;
    rd.rsp_last  <= 1'b1;
    if (rst_n && reads.size() != 0) begin
      int pick;
      pick = -1;
      foreach (reads[i]) begin
        if (reads[i].due <= cycle && (pick < 0 || $urandom_range(1))) pick = i;
      end
      if (pick >= 0) begin
        bit err;
        rd.rsp_valid <= 1'b1;
        rd.rsp_tag   <= reads[pick].tag;
        rd.rsp_data  <= memory.read_as_of(reads[pick].addr, 64'h7fffffffffffffff, err);
        rd.rsp_err   <= err;
        tag_busy[reads[pick].tag] = 0;
        outstanding--;
        reads.delete(pick);
      end
    end
  end

  // AtomicCompare server
  typedef struct {
    longint due;
    logic [MEM_TAG_W-1:0] tag;
    longint unsigned addr;
    longint unsigned compare;
    longint unsigned swap;
  } atomic_t;

  atomic_t atomic_queue[$];
  atomic_t atomic_log[$];
  bit interfere[longint unsigned];
  bit atomic_error[longint unsigned];

  always @(negedge clk) wr.req_ready <= ($urandom_range(99) < read_ready_percent);

  always @(posedge clk) begin
    if (!rst_n) begin
      atomic_queue.delete();
    end else if (wr.req_valid && wr.req_ready) begin
      atomics++;
      if (!wr.req_atomic || wr.req_beats != 1 || wr.req_strb[0] != 8'hff ||
          wr.req_strb[1] != 8'hff || wr.req_addr[2:0] != 0) begin
        fail("AtomicCompare request format");
      end
      if ((wr.req_data[0] ^ wr.req_data[1]) & ~(PTE_A | PTE_D))
        fail("swap changes more than A and D");
      if (!wr.req_data[1][6]) fail("swap value without A");
      atomic_queue.push_back('{due: cycle + $urandom_range(latency_max, latency_min),
                             tag: wr.req_tag, addr: wr.req_addr, compare: wr.req_data[0],
                             swap: wr.req_data[1]});
      atomic_log.push_back(atomic_queue[$]);
    end
  end

  always @(negedge clk) begin
    wr.rsp_valid <= 1'b0;
    if (rst_n && atomic_queue.size() != 0 && atomic_queue[0].due <= cycle) begin
      atomic_t op;
      longint unsigned original;
      op = atomic_queue.pop_front();
      if (interfere.exists(op.addr)) begin
        memory.update(cycle, op.addr, memory.peek(op.addr) ^ 64'h100);
        interfere.delete(op.addr);
      end
      original = memory.peek(op.addr);
      if (original != op.compare) compare_failures++;
      wr.rsp_valid <= 1'b1;
      wr.rsp_tag   <= op.tag;
      wr.rsp_data  <= original;
      wr.rsp_err   <= atomic_error.exists(op.addr);
      if (atomic_error.exists(op.addr)) begin
        atomic_errors++;
      end else if (original == op.compare) begin
        memory.update(cycle, op.addr, op.swap);
      end
    end
  end

  // helpers for the tests
  task automatic send(walk_req_t request);
    if (request.req.pin) begin
      if (pins_inside.exists(request.ctx.vmid) && pins_inside[request.ctx.vmid] != 0)
        fail("testbench sent a second PIN of one context");
      pins_inside[request.ctx.vmid] = 1;
    end
    send_queue.push_back(request);
    unanswered++;
  endtask

  task automatic drain(int limit = 20000);
    int waited;
    waited = 0;
    while (unanswered != 0 && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit) fail($sformatf("%0d requests never answered", unanswered));
    repeat (4) @(posedge clk);
    if (ptw_busy) fail("walker busy after the last answer");
  endtask

  task automatic check_fills();
    foreach (fills[i]) begin
      bit found;
      found = 0;
      foreach (all_ok[j]) begin
        if (all_ok[j].entry == fills[i].entry &&
            fills[i].ctx_idx == CTX_IDX_W'(all_ok[j].entry.vmid)) begin
          found = 1;
        end
      end
      if (!found) fail($sformatf("fill of %p without a fresh answer", fills[i].entry));
    end
    foreach (fresh_ok[j]) begin
      bit found;
      found = 0;
      foreach (fills[i]) if (fills[i].entry == fresh_ok[j].entry) found = 1;
      if (!found) fail($sformatf("fresh answer %p never filled", fresh_ok[j].entry));
    end
    foreach (fills[i]) begin
      if (!replace_seen.exists($sformatf("%h %h", fills[i].entry, fills[i].replace)))
        fail($sformatf("fill of %p with a replace hint of no request", fills[i].entry));
    end

    // one pinned fill for each fresh PIN answer, and none other
    foreach (fresh_pin_ok[j]) begin
      int found;
      found = -1;
      foreach (fills[i]) begin
        if (found < 0 && fills[i].pin && fills[i].entry == fresh_pin_ok[j].entry) found = i;
      end
      if (found < 0)
        fail($sformatf("fresh PIN answer %p without a pinned fill", fresh_pin_ok[j].entry));
      else fills.delete(found);
    end
    foreach (fills[i]) begin
      if (fills[i].pin)
        fail($sformatf("pinned fill of %p without a fresh PIN answer", fills[i].entry));
    end
    fills.delete();
    fresh_ok.delete();
    all_ok.delete();
    fresh_pin_ok.delete();
    replace_seen.delete();
  endtask

  task automatic expect_reads(string name, int want);
    if (walk_reads != want)
      fail($sformatf("%s: %0d table reads, expected %0d", name, walk_reads, want));
  endtask

  task automatic clear_counts();
    walk_reads = 0;
    walk_starts = 0;
    read_requests = 0;
    atomics = 0;
    read_log.delete();
    atomic_log.delete();
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    pending.delete();
    send_queue.delete();
    unanswered = 0;
    fills.delete();
    fresh_ok.delete();
    all_ok.delete();
    fresh_pin_ok.delete();
    replace_seen.delete();
    pins_inside.delete();
    rst_n = 1'b1;
    @(posedge clk);
  endtask

  `include "lgn_ptw_tb_tests.svh"

  initial begin
    walk.valid   = 1'b0;
    inval.valid  = 1'b0;
    rd.rsp_valid = 1'b0;
    wr.rsp_valid = 1'b0;
    reset_dut();
    run_tests();
    if (errors == 0) begin
      $display(
          "answers %0d: ok %0d, stale %0d, stage-1 faults %0d, guest faults %0d (%0d on tables), access faults %0d, failed compares %0d",
          answered, answered_ok, answered_stale, causes[CAUSE_S1_PAGE_FAULT],
          causes[CAUSE_GUEST_PAGE_FAULT], table_faults, causes[CAUSE_ACCESS_FAULT],
          compare_failures);
      $display("PIN answers: %0d fresh with a pinned fill, %0d stale", pin_fresh_answers,
               pin_stale_answers);
      $display("PASS");
    end else begin
      $display("FAIL %0d errors", errors);
    end
    $finish;
  end

  initial begin
    #50ms;
    fail("timeout");
    $finish;
  end

endmodule
