module lgn_main_tlb_ind_tb;
  import lgn_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned NUM_CTX = 16;
  localparam int unsigned INVAL_LIMIT = 6000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  lgn_stream_if #(.T(pipe_op_t)) op_in ();
  lgn_stream_if #(.T(crsp_t)) rsp_out ();
  lgn_flow_if #(.T(walk_req_t)) walk_out ();
  lgn_flow_if #(.T(tlb_fill_t)) fill_in ();
  lgn_flow_if #(.T(pin_fill_t)) pin_fill ();
  lgn_flow_if #(.T(credit_t)) credit_out ();
  lgn_flow_if #(.T(pred_update_t)) pred_out ();
  lgn_flow_if #(.T(inval_t)) inval_out ();
  lgn_sync_status_if sync ();
  lgn_perf_if perf ();
  logic busy;

  lgn_main_tlb dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .op_in     (op_in),
      .rsp_out   (rsp_out),
      .walk_out  (walk_out),
      .fill_in   (fill_in),
      .pin_fill  (pin_fill),
      .credit_out(credit_out),
      .pred_out  (pred_out),
      .inval_out (inval_out),
      .sync      (sync),
      .perf      (perf),
      .busy_o    (busy)
  );

  // bookkeeping types
  typedef struct {
    tlb_entry_t  e;
    int unsigned ctx_idx;
    int unsigned fill_cycle;
    int unsigned fill_number;
    int unsigned idle_mark;
    bit          dead;
    int unsigned dead_cycle;
    bit          unsure;
    bit          pinned;
  } model_entry_t;

  typedef struct {
    pipe_op_t    op;
    int unsigned seq;
    int unsigned offer;
    int unsigned accept;
    int unsigned fill_level;
    bit          done;
    bit          hit;
    bit          walked;
    int unsigned out_cycle;
    crsp_t       rsp;
    walk_req_t   walk;
  } op_record_t;

  typedef struct {
    inval_t      inval;
    int unsigned seq;
    int unsigned accept;
  } inval_record_t;

  typedef struct {
    pipe_op_t op;
    bit       live_pred;
  } queued_op_t;

  typedef struct {
    tlb_fill_t   fill;
    int unsigned due;
  } queued_fill_t;

  // state
  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned op_seq = 0;
  int unsigned fill_total = 0;
  int unsigned idle_total = 0;

  ctx_t ctxs[NUM_CTX];
  ctx_pred_t pred_state[NUM_CTX];

  model_entry_t entries[$];
  op_record_t records[int unsigned];
  int unsigned open_seqs[$];
  inval_record_t invals[$];
  queued_op_t op_queue[$];
  queued_fill_t fill_queue[$];

  int unsigned op_offer = 0;
  int unsigned fill_level = 0;
  int unsigned inval_out_count = 0;
  int unsigned marker_count = 0;
  int unsigned inval_done_count = 0;
  int unsigned last_marker_cycle = 0;
  int unsigned credits_expected[NUM_PORTS];
  int unsigned credits_seen[NUM_PORTS];
  int unsigned seen_4k_updates[NUM_CTX];
  int unsigned seen_2m_updates[NUM_CTX];
  int unsigned first_updates = 0;

  // update port: second-probe hits, predictor-lane updates seen, and the sticky lane due next cycle
  typedef struct {
    int unsigned seq;
    int unsigned idx;
    bit          first_2m;
    int unsigned hit_first;
    int unsigned hit_last;
    bit          optional;
    bit          stale;
  } probe_hit_t;
  typedef struct {
    int unsigned cycle;
    int unsigned idx;
    bit          first_2m;
  } pred_seen_t;
  typedef struct {
    bit          valid;
    int unsigned idx;
    bit          set_seen_4k;
    bit          set_seen_2m;
  } sticky_want_t;
  probe_hit_t probe_hits[$];
  pred_seen_t pred_seen[$];
  sticky_want_t sticky_want;

  // response path, for the cycle in which a response left the compare stage
  bit rsp_held = 1'b0;
  bit rsp_path_empty = 1'b1;
  int unsigned rsp_first = 0;
  bit rsp_first_exact = 1'b0;
  int unsigned sram_reads = 0;
  int unsigned lookups_seen = 0;
  int unsigned hits_seen = 0;
  int unsigned stat_hits = 0;
  int unsigned stat_walks = 0;
  int unsigned stat_invals = 0;
  int unsigned stat_fills = 0;
  int unsigned stat_pins = 0;

  // PIN fills: the command queue lets one wait at a time, and each ends in one report
  int unsigned pin_waiting = 0;
  tlb_fill_t pin_fill_data;
  int unsigned pin_fill_cycle = 0;
  int unsigned last_inval_out = 0;
  bit inval_out_seen = 0;
  int unsigned stat_pin_fills[pin_fill_status_e] = '{
      PIN_FILL_PINNED: 0,
      PIN_FILL_LIMIT: 0,
      PIN_FILL_DROPPED: 0
  };
  int unsigned stat_hints = 0;

  function automatic bit pin_fill_queued();
    foreach (fill_queue[i]) if (fill_queue[i].fill.pin) return 1;
    return 0;
  endfunction
  int unsigned stat_pred_updates = 0;
  int unsigned stat_lanes_same_idx = 0;
  int unsigned stat_lanes_other_idx = 0;
  int unsigned stat_loose_hits = 0;
  int unsigned stat_optional_hits = 0;

  // stimulus knobs
  int unsigned op_gap_pct = 0;
  int unsigned rsp_ready_pct = 100;
  bit walker_fills = 1'b0;
  bit hold_rsp = 1'b0;

  task automatic fail(input string msg);
    errors++;
    $display("FAIL t=%0d %s", cycle, msg);
    $error("%s", msg);
  endtask

  // helpers on entries
  function automatic int unsigned size_shift(page_size_e size);
    case (size)
      PAGE_4K: return 0;
      PAGE_2M: return 9;
      PAGE_1G: return 18;
      default: return 27;
    endcase
  endfunction

  function automatic bit page_covers(logic [TAG_VPN_W-1:0] base, page_size_e size,
                                     logic [TAG_VPN_W-1:0] vpn);
    return (base >> size_shift(size)) == (vpn >> size_shift(size));
  endfunction

  function automatic xlate_kind_e kind_of(ctx_t ctx);
    case (ctx.mode)
      MODE_S2: return KIND_S2;
      MODE_NESTED: return KIND_NESTED;
      default: return KIND_S1;
    endcase
  endfunction

  function automatic bit tag_match(pipe_op_t op, tlb_entry_t e);
    if (e.kind != kind_of(op.ctx) || e.vmid != op.ctx.vmid) return 0;
    if (e.kind != KIND_S2 && !e.is_global && e.asid != op.ctx.asid) return 0;
    return page_covers(e.vpn, e.size, op.req.req.vpn[TAG_VPN_W-1:0]);
  endfunction

  function automatic bit perm_ok(pipe_op_t op, tlb_entry_t e);
    access_t access = op.req.req.access;
    bit ok;
    if (access.write) ok = e.perm.w && e.dirty;
    else if (access.exec) ok = e.perm.x;
    else ok = e.perm.r;
    if (e.kind != KIND_S2) begin
      if (!access.priv) ok &= e.perm.u;
      else ok &= !e.perm.u || (op.ctx.sum && (access.write || !access.exec));
    end
    return ok;
  endfunction

  function automatic bit size_probed(pipe_op_t op, page_size_e size);
    case (size)
      PAGE_4K: return op.pred.seen_4k;
      PAGE_2M: return op.pred.seen_2m;
      default: return 1'b1;
    endcase
  endfunction

  function automatic bit inval_covers(inval_t iv, tlb_entry_t e);
    page_size_e s1_size = (e.kind == KIND_NESTED) ? e.s1_size : e.size;
    case (iv.scope)
      INV_VA:
      return (e.kind == KIND_S1 || e.kind == KIND_NESTED) && e.vmid == iv.vmid && page_covers(
          e.vpn, s1_size, iv.vpn
      ) && (!iv.asid_valid || (!e.is_global && e.asid == iv.asid));
      INV_GPA:
      return e.vmid == iv.vmid && ((e.kind == KIND_S2 && page_covers(
          e.vpn, e.size, iv.vpn
      )) || e.kind == KIND_NESTED);
      INV_ASID:
      return (e.kind == KIND_S1 || e.kind == KIND_NESTED) && e.vmid == iv.vmid && !e.is_global &&
          e.asid == iv.asid;
      INV_VMID: return e.vmid == iv.vmid;
      INV_ALL: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic int unsigned set_of(tlb_entry_t e);
    return (e.size == PAGE_4K) ? int'(e.vpn[8:0]) : int'(e.vpn[17:9]);
  endfunction

  function automatic bit sets_alias(logic [TAG_VPN_W-1:0] vpn);
    return vpn[8:0] == vpn[17:9];
  endfunction

  function automatic bit is_superpage(tlb_entry_t e);
    return e.size == PAGE_1G || e.size == PAGE_512G;
  endfunction

  function automatic bit settled(model_entry_t m);
    return !m.dead && !m.unsure && (fill_total - m.fill_number >= TLB_FILLQ_DEPTH + 1 ||
                                    idle_total - m.idle_mark >= 4);
  endfunction

  function automatic int unsigned pinned_in_group(tlb_entry_t e);
    int unsigned count = 0;
    foreach (entries[i]) begin
      if (entries[i].dead || !entries[i].pinned) continue;
      if (is_superpage(e) != is_superpage(entries[i].e)) continue;
      if (!is_superpage(e) && set_of(e) != set_of(entries[i].e)) continue;
      if (entries[i].e == e) continue;
      count++;
    end
    return count;
  endfunction

  // contexts and op builders
  function automatic ctx_t make_ctx(ctx_mode_e mode, int vmid, int asid, bit sum);
    ctx_t c = '0;
    c.mode  = mode;
    c.vmid  = VMID_W'(vmid);
    c.asid  = ASID_W'(asid);
    c.sum   = sum;
    c.stall = 1'b1;
    c.pide  = 1'b1;
    return c;
  endfunction

  function automatic pipe_op_t make_lookup(int ci, logic [TAG_VPN_W-1:0] vpn, access_t access,
                                           int port, int slot, bit pin = 0);
    pipe_op_t op = '0;
    op.kind = POP_REQ;
    op.req.port = PORT_W'(port);
    op.req.pin = pin;
    op.req.req.slot = MB_IDX_W'(slot);
    op.req.req.did = DID_W'(ci);
    op.req.req.pid = PID_W'(ci * 3);
    op.req.req.vpn = VPN_W'(vpn);
    op.req.req.access = access;
    op.ctx = ctxs[ci];
    op.pred = pred_state[ci];
    op.pred.idx = CTX_IDX_W'(ci);
    return op;
  endfunction

  function automatic access_t acc(bit write, bit exec, bit priv);
    access_t a;
    a.write = write;
    a.exec  = exec;
    a.priv  = priv;
    return a;
  endfunction

  function automatic tlb_entry_t make_entry(int ci, logic [TAG_VPN_W-1:0] vpn, page_size_e size,
                                            logic [PPN_W-1:0] ppn, bit is_global_page = 0);
    tlb_entry_t e = '0;
    logic [TAG_VPN_W-1:0] mask = ~((TAG_VPN_W'(1) << size_shift(size)) - 1);
    e.kind = kind_of(ctxs[ci]);
    e.vmid = ctxs[ci].vmid;
    e.asid = ctxs[ci].asid;
    e.is_global = is_global_page;
    e.size = size;
    e.s1_size = size;
    e.vpn = vpn & mask;
    e.ppn = ppn & PPN_W'(mask);
    e.perm = 4'b1111;
    e.dirty = 1'b1;
    return e;
  endfunction

  // expected answer of a resolved op
  function automatic crsp_t resolved_rsp(pipe_op_t op);
    crsp_t r = '0;
    r.kind = CRSP_XLATE;
    r.req = op.req;
    r.status = op.status;
    r.cause = op.cause;
    if (op.status == XS_OK) begin
      r.entry.kind  = KIND_BYPASS;
      r.entry.ppn   = op.req.req.vpn[PPN_W-1:0];
      r.entry.size  = PAGE_512G;
      r.entry.perm  = '1;
      r.entry.dirty = 1'b1;
    end
    if (op.status == XS_FAULT && op.cause == CAUSE_GUEST_PAGE_FAULT) begin
      r.gppn = op.req.req.vpn;
    end
    return r;
  endfunction

  function automatic int unsigned invals_before(int unsigned seq);
    int unsigned count = 0;
    foreach (invals[i]) if (invals[i].seq < seq) count++;
    return count;
  endfunction

  // stale is required once an invalidation behind the op has left the stage, and free while it is in it
  function automatic void stale_rule(op_record_t r, int unsigned out_cycle, output bit must,
                                     output bit may);
    must = r.op.stale;
    may  = r.op.stale;
    foreach (invals[i]) begin
      if (invals[i].seq <= r.seq) continue;
      if (invals[i].accept + 1 < out_cycle) must = 1;
      if (invals[i].accept <= out_cycle) may = 1;
    end
  endfunction

  function automatic int find_open(xreq_t req);
    foreach (open_seqs[i]) begin
      op_record_t r = records[open_seqs[i]];
      if (r.op.req.port == req.port && r.op.req.pin == req.pin && r.op.req.req.slot == req.req.slot)
        return i;
    end
    return -1;
  endfunction

  // hit legality against the model
  function automatic bit legal_hit(op_record_t r, tlb_entry_t got);
    foreach (entries[i]) begin
      model_entry_t m = entries[i];
      if (m.e != got) continue;
      if (!tag_match(r.op, m.e) || !perm_ok(r.op, m.e) || !size_probed(r.op, m.e.size)) continue;
      if (m.fill_cycle > cycle) continue;
      if (m.dead && m.dead_cycle < r.accept) continue;
      return 1;
    end
    return 0;
  endfunction

  function automatic int pinned_match(op_record_t r);
    foreach (entries[i]) begin
      model_entry_t m = entries[i];
      if (!m.pinned || m.dead || !settled(m)) continue;
      if (tag_match(r.op, m.e) && perm_ok(r.op, m.e) && size_probed(r.op, m.e.size)) return i;
    end
    return -1;
  endfunction

  function automatic int entry_index(tlb_entry_t e);
    foreach (entries[i]) if (!entries[i].dead && entries[i].e == e) return i;
    return -1;
  endfunction

  // reference truth for the walker stand-in
  function automatic tlb_entry_t truth(int ci, logic [TAG_VPN_W-1:0] vpn);
    page_size_e size;
    logic [31:0] h;
    tlb_entry_t e;
    if (vpn >= TAG_VPN_W'(32'h1000_0000)) size = PAGE_512G;
    else if (vpn >= TAG_VPN_W'(32'h0100_0000)) size = PAGE_1G;
    else if (vpn >= TAG_VPN_W'(32'h0040_0000)) size = PAGE_2M;
    else size = PAGE_4K;
    h = (vpn >> size_shift(size)) * 32'h9E37_79B1 ^ (ci * 32'h85EB_CA6B);
    e = make_entry(ci, vpn, size, PPN_W'({h, 4'h3} << size_shift(size)), h[3:0] == 4'h5);
    e.perm.w = h[5:4] != 2'b00;
    e.perm.x = h[6];
    e.perm.u = h[7] | h[8];
    e.dirty = h[9] | h[10];
    if (e.kind == KIND_S2) e.is_global = 1'b0;
    if (e.kind == KIND_NESTED && size == PAGE_4K && h[11]) e.s1_size = PAGE_2M;
    return e;
  endfunction

  function automatic int unsigned pick(int unsigned top);
    return $urandom_range(top);
  endfunction

  function automatic logic [TAG_VPN_W-1:0] random_vpn();
    int unsigned which;
    which = pick(3);
    case (which)
      0: return TAG_VPN_W'(32'h0001_0000 + $urandom_range(63) + 512 * $urandom_range(3));
      // offsets from 16 keep the 4 KiB and 2 MiB set indices apart
      1: return TAG_VPN_W'(32'h0040_0000 + 512 * $urandom_range(15) + $urandom_range(16, 511));
      2: return TAG_VPN_W'(32'h0100_0000 + (1 << 18) * $urandom_range(11) + $urandom_range(4095));
      default: return TAG_VPN_W'((64'h1000_0000 << $urandom_range(1)) + $urandom_range(99999));
    endcase
  endfunction

  // model updates
  function automatic void model_fill(tlb_fill_t f);
    model_entry_t m;
    m.e = f.entry;
    m.ctx_idx = f.ctx_idx;
    m.fill_cycle = cycle;
    m.fill_number = fill_total;
    m.idle_mark = idle_total;
    m.dead = 0;
    m.dead_cycle = 0;
    m.unsure = 0;
    m.pinned = 0;
    // a fill beside an invalidation may be dropped with the queued fills
    foreach (invals[i]) if (invals[i].accept + 2 >= cycle) m.unsure = 1;
    entries.push_back(m);
    fill_total++;
    stat_fills++;
  endfunction

  function automatic void model_inval(inval_t iv);
    foreach (entries[i]) begin
      if (entries[i].dead) continue;
      if (inval_covers(iv, entries[i].e)) begin
        entries[i].dead = 1;
        entries[i].dead_cycle = cycle;
      end else if (!settled(entries[i])) begin
        entries[i].unsure = 1;
      end
    end
  endfunction

  function automatic void model_reset();
    entries.delete();
    records.delete();
    open_seqs.delete();
    invals.delete();
    op_queue.delete();
    fill_queue.delete();
    pin_waiting = 0;
    inval_out_seen = 0;
    inval_out_count = 0;
    marker_count = 0;
    inval_done_count = 0;
    fill_level = 0;
    first_updates = 0;
    probe_hits.delete();
    pred_seen.delete();
    sticky_want = '{default: 0};
    rsp_held = 1'b0;
    rsp_path_empty = 1'b1;
    foreach (credits_expected[p]) begin
      credits_expected[p] = 0;
      credits_seen[p] = 0;
    end
    foreach (pred_state[i]) begin
      pred_state[i] = '0;
      seen_4k_updates[i] = 0;
      seen_2m_updates[i] = 0;
    end
  endfunction

  // second-probe hits and the predictor queue
  function automatic void record_probe_hit(op_record_t r);
    probe_hit_t h;
    bit first_seen = r.op.pred.first_2m ? r.op.pred.seen_2m : r.op.pred.seen_4k;
    h.seq = r.seq;
    h.idx = r.op.pred.idx;
    h.first_2m = (r.rsp.entry.size == PAGE_2M);
    h.hit_last = rsp_first;
    h.hit_first = rsp_first_exact ? rsp_first : r.accept + 3;
    if (h.hit_first > h.hit_last) h.hit_first = h.hit_last;
    // an unseen predicted size is probed only while some way is pinned, which the model does not track to the cycle
    h.optional = !first_seen;

    // aliasing set indices put both sizes in the first probe's set
    if (sets_alias(r.op.req.req.vpn[TAG_VPN_W-1:0])) begin
      if (!rsp_first_exact) h.optional = 1;
      else if (rsp_first < r.accept + 3) return;
    end

    h.stale = r.op.stale;
    foreach (invals[i]) begin
      if (invals[i].seq < r.seq) continue;
      if (invals[i].accept < h.hit_first) h.stale = 1;
      else if (invals[i].accept <= h.hit_last) h.optional = 1;
    end
    if (!rsp_first_exact) stat_loose_hits++;
    probe_hits.push_back(h);
  endfunction

  // an update on the predictor lane belongs to a hit whose response left the compare stage in the cycle before
  function automatic bit update_fits(probe_hit_t h, pred_seen_t u);
    return u.idx == h.idx && u.first_2m == h.first_2m && u.cycle >= h.hit_first + 1 &&
        u.cycle <= h.hit_last + 1;
  endfunction

  // an update that fits an optional or stale hit is left to the next hit when only that one can explain it
  function automatic bit update_for_next(int i, int next);
    if (i + 1 >= probe_hits.size() || probe_hits[i+1].stale) return 0;
    if (!update_fits(probe_hits[i+1], pred_seen[next])) return 0;
    return !(next + 1 < pred_seen.size() && update_fits(probe_hits[i+1], pred_seen[next+1]));
  endfunction

  task automatic check_updates(string name, int unsigned cut_cycle);
    int next = 0;
    foreach (probe_hits[i]) begin
      probe_hit_t h = probe_hits[i];
      bit fits;

      // hits leave the compare stage in response order, so an update before this hit's range belongs to none
      while (next < pred_seen.size() && pred_seen[next].cycle <= h.hit_first) begin
        fail($sformatf("%s: predictor update %p without a second-probe hit", name, pred_seen[next]
             ));
        next++;
      end

      fits = next < pred_seen.size() && update_fits(h, pred_seen[next]);
      if (fits && (h.optional || h.stale) && update_for_next(i, next)) fits = 0;
      if (fits) begin
        if (h.stale)
          fail($sformatf(
               "%s: second-probe hit of stale op %0d (cycles %0d to %0d) moved the predictor in cycle %0d",
               name,
               h.seq,
               h.hit_first,
               h.hit_last,
               pred_seen[next].cycle
               ));
        next++;
      end else if (h.optional) begin
        stat_optional_hits++;
      end else if (!h.stale) begin
        if (cut_cycle != 0 && h.hit_last + 1 >= cut_cycle) continue;
        fail($sformatf(
             "%s: second-probe hit of op %0d (context %0d, %s, response left the compare stage in cycles %0d to %0d) wants its predictor update one cycle later, next seen %s",
             name,
             h.seq,
             h.idx,
             h.first_2m ? "2 MiB" : "4 KiB",
             h.hit_first,
             h.hit_last,
             (next < pred_seen.size()) ? $sformatf(
                 "%p", pred_seen[next]
             ) : "none"
             ));
      end
    end

    // across a reset, a hit whose response was still held may have sent its update
    for (int k = next; k < pred_seen.size(); k++) begin
      bit explained = 0;
      if (cut_cycle != 0)
        foreach (open_seqs[i])
        if (!records[open_seqs[i]].op.resolved && !records[open_seqs[i]].op.stale &&
              records[open_seqs[i]].op.pred.idx == pred_seen[k].idx &&
              records[open_seqs[i]].accept + 3 < pred_seen[k].cycle)
          explained = 1;
      if (!explained)
        fail($sformatf("%s: predictor update %p without a second-probe hit", name, pred_seen[k]));
    end
    probe_hits.delete();
    pred_seen.delete();
  endtask

  // drivers and monitors
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      op_in.valid <= 1'b0;
      op_in.data <= '0;
      fill_in.valid <= 1'b0;
      fill_in.data <= '0;
      rsp_out.ready <= 1'b0;
    end else begin
      if (!op_in.valid) idle_total <= idle_total + 1;

      // op accepted
      if (op_in.valid && op_in.ready) begin
        automatic pipe_op_t op = op_in.data;
        op_seq++;
        if (op.kind == POP_INVAL) begin
          automatic inval_record_t iv;
          iv.inval = op.inval;
          iv.seq = op_seq;
          iv.accept = cycle;
          invals.push_back(iv);
          model_inval(op.inval);
          stat_invals++;
        end else begin
          automatic op_record_t r;
          r.op = op;
          r.seq = op_seq;
          r.offer = op_offer;
          r.accept = cycle;
          r.fill_level = fill_level;
          r.done = 0;
          r.hit = 0;
          r.walked = 0;
          r.out_cycle = 0;
          r.rsp = '0;
          r.walk = '0;
          records[op_seq] = r;
          open_seqs.push_back(op_seq);
          if (!op.req.pin) credits_expected[op.req.port]++;
        end
      end

      // response stream
      if (rsp_out.valid && !busy) fail("busy_o low while a response is offered");
      if (rsp_out.valid && rsp_out.data.stale && !sync.tlb_stale)
        fail("tlb_stale low while a stale response is held");
      if (rsp_out.valid && !rsp_held) begin
        rsp_first = cycle;
        rsp_first_exact = rsp_path_empty;
      end
      if (rsp_out.valid && rsp_out.ready) begin
        automatic crsp_t c = rsp_out.data;
        if (c.kind == CRSP_INVAL) begin
          if (marker_count >= invals.size()) fail("invalidation marker without an invalidation");
          else if (c.inval != invals[marker_count].inval)
            fail("marker carries the wrong invalidation");
          marker_count++;
          last_marker_cycle = cycle;
        end else begin
          automatic int k = find_open(c.req);
          if (k < 0) begin
            fail($sformatf(
                 "response for no open request (port %0d slot %0d pin %0d)",
                 c.req.port,
                 c.req.req.slot,
                 c.req.pin
                 ));
          end else begin
            automatic op_record_t r = records[open_seqs[k]];
            automatic bit must, may;
            open_seqs.delete(k);
            r.done = 1;
            r.hit = 1;
            r.out_cycle = cycle;
            r.rsp = c;
            records[r.seq] = r;
            if (c.req != r.op.req) fail("response request fields differ from the op");
            stale_rule(r, cycle, must, may);
            if (must && !c.stale) fail($sformatf("response of op %0d not marked stale", r.seq));
            if (!may && c.stale) fail($sformatf("response of op %0d marked stale", r.seq));
            // a response may follow the marker of a later invalidation only as a stale one
            if (invals_before(r.seq) > marker_count)
              fail($sformatf(
                   "response of op %0d overtook the marker of an earlier invalidation", r.seq));
            if (marker_count > invals_before(r.seq) && !c.stale)
              fail($sformatf("response of op %0d behind a later marker and not stale", r.seq));
            if (c.pin_done != (r.op.req.pin && !r.op.resolved))
              fail($sformatf("pin_done %0d on op %0d", c.pin_done, r.seq));
            if (r.op.resolved) begin
              automatic crsp_t want = resolved_rsp(r.op);
              if (c.status != want.status || c.cause != want.cause)
                fail($sformatf("resolved op %0d: status %0d cause %0h", r.seq, c.status, c.cause));
              if (want.status == XS_OK && (c.entry.kind != want.entry.kind ||
                                           c.entry.ppn != want.entry.ppn ||
                                           c.entry.size != want.entry.size ||
                                           c.entry.perm != want.entry.perm ||
                                           c.entry.dirty != want.entry.dirty))
                fail($sformatf("bypass entry of op %0d: %p", r.seq, c.entry));
              if (want.status == XS_FAULT && c.cause == CAUSE_GUEST_PAGE_FAULT && c.gppn != want.gppn)
                fail($sformatf("gppn of op %0d: %h", r.seq, c.gppn));
              if (want.status == XS_FAULT && (c.ctx_stall != r.op.ctx.stall ||
                                              c.ctx_suppress != r.op.ctx.suppress ||
                                              c.ctx_pide != r.op.ctx.pide))
                fail($sformatf("context fields of fault op %0d", r.seq));
            end else begin
              if (!(c.status == XS_OK || (r.op.req.pin && c.status == XS_PIN_LIMIT)))
                fail($sformatf("lookup op %0d answered with status %0d", r.seq, c.status));
              if (!legal_hit(r, c.entry))
                fail($sformatf("op %0d hit an entry the model does not hold: %p", r.seq, c.entry));
              stat_hits++;
              if (!is_superpage(c.entry) && ((c.entry.size == PAGE_2M) != r.op.pred.first_2m))
                record_probe_hit(r);
              if (r.op.req.pin) begin
                automatic int k2 = entry_index(c.entry);
                stat_pins++;
                if (k2 >= 0 && !entries[k2].pinned && c.status == XS_OK && pinned_in_group(
                        c.entry
                    ) >= (is_superpage(
                        c.entry
                    ) ? SP_PIN_MAX : TLB_PIN_WAYS_MAX) && !sync.inval_busy &&
                        invals.size() == inval_done_count)
                  fail($sformatf("pin op %0d beyond the limit answered OK", r.seq));
                if (k2 >= 0 && c.status == XS_PIN_LIMIT && (entries[k2].pinned || pinned_in_group(
                        c.entry
                    ) < (is_superpage(
                        c.entry
                    ) ? SP_PIN_MAX : TLB_PIN_WAYS_MAX)) && !sync.inval_busy &&
                        invals.size() == inval_done_count)
                  fail($sformatf("pin op %0d under the limit answered LIMIT", r.seq));
                if (k2 >= 0 && c.status == XS_OK) entries[k2].pinned = 1;
              end
            end
          end
        end
      end

      rsp_path_empty = !rsp_out.valid || (rsp_out.ready && rsp_path_empty);
      rsp_held = rsp_out.valid && !rsp_out.ready;

      // misses to the walker
      if (walk_out.valid) begin
        automatic walk_req_t w = walk_out.data;
        automatic int k = find_open(w.req);
        if (k < 0) begin
          fail($sformatf(
               "walk request for no open op (port %0d slot %0d)", w.req.port, w.req.req.slot));
        end else begin
          automatic op_record_t r = records[open_seqs[k]];
          automatic bit must, may;
          automatic int pm;
          open_seqs.delete(k);
          r.done = 1;
          r.walked = 1;
          r.out_cycle = cycle;
          r.walk = w;
          records[r.seq] = r;
          stat_walks++;
          if (r.op.resolved) fail($sformatf("resolved op %0d sent to the walker", r.seq));
          if (w.req != r.op.req || w.ctx != r.op.ctx || w.ctx_idx != r.op.pred.idx)
            fail($sformatf("walk request of op %0d differs from the op", r.seq));
          stale_rule(r, cycle, must, may);
          if (must && !w.stale) fail($sformatf("walk of op %0d not marked stale", r.seq));
          if (!may && w.stale) fail($sformatf("walk of op %0d marked stale", r.seq));
          pm = pinned_match(r);
          if (pm >= 0 && !entries[pm].dead)
            fail($sformatf("op %0d missed a pinned entry %p", r.seq, entries[pm].e));
          // a named copy is one the model holds, of the page, clean, and allowing the write with D
          if (w.replace.valid) begin
            automatic bit named = 0;
            stat_hints++;
            if (!r.op.req.req.access.write) fail($sformatf("read op %0d named a copy", r.seq));
            foreach (entries[i]) begin
              automatic tlb_entry_t d = entries[i].e;
              d.dirty = 1'b1;
              if (!entries[i].dead && tag_match(r.op, entries[i].e) && !entries[i].e.dirty &&
                  perm_ok(r.op, d) && (is_superpage(entries[i].e) == w.replace.superpage))
                named = 1;
            end
            if (!named) fail($sformatf("op %0d named a copy the model does not hold", r.seq));
          end
          // results may come one a cycle, and one that finds the fill queue full is dropped, which the model allows
          if (walker_fills && !w.stale && $urandom_range(99) < 70) begin
            automatic queued_fill_t qf;
            qf.fill = '0;
            qf.fill.entry = truth(int'(w.ctx_idx), w.req.req.vpn[TAG_VPN_W-1:0]);
            qf.fill.ctx_idx = w.ctx_idx;
            qf.fill.pin = w.req.pin && pin_waiting == 0 && !pin_fill_queued() &&
                !(fill_in.valid && fill_in.data.pin);
            qf.fill.replace = w.replace;
            qf.due = cycle + $urandom_range(3, 40);
            fill_queue.push_back(qf);
          end
        end
      end

      // PIN fills: arrival, then exactly one report
      if (pin_fill.valid) begin
        automatic int k3 = entry_index(pin_fill_data.entry);
        automatic int unsigned limit = is_superpage(pin_fill_data.entry) ? SP_PIN_MAX :
            TLB_PIN_WAYS_MAX;
        automatic bit unsure = pin_fill_data.replace.valid || sync.inval_busy ||
            (inval_out_seen && last_inval_out + 2 >= pin_fill_cycle);
        if (pin_waiting == 0) fail("PIN fill report without a PIN fill");
        else pin_waiting--;
        stat_pin_fills[pin_fill.data.status]++;
        case (pin_fill.data.status)
          PIN_FILL_DROPPED: begin
            if (!sync.inval_busy && (!inval_out_seen || last_inval_out < pin_fill_cycle))
              fail("PIN fill reported dropped with no invalidation active or since it arrived");
          end
          PIN_FILL_PINNED: begin
            if (inval_out_seen && last_inval_out >= pin_fill_cycle)
              fail("PIN fill reported pinned after an invalidation dropped it");
            if (!unsure && pinned_in_group(pin_fill_data.entry) >= limit)
              fail($sformatf("PIN fill pinned beyond the limit: %p", pin_fill_data.entry));
            if (k3 >= 0) entries[k3].pinned = 1;
          end
          PIN_FILL_LIMIT: begin
            if (inval_out_seen && last_inval_out >= pin_fill_cycle)
              fail("PIN fill reported written after an invalidation dropped it");
            if (!unsure && pinned_in_group(pin_fill_data.entry) < limit)
              fail($sformatf("PIN fill under the limit written unpinned: %p", pin_fill_data.entry));
          end
          default: fail("PIN fill report of no known status");
        endcase
      end
      if (fill_in.valid && fill_in.data.pin) begin
        if (pin_waiting != 0) fail("PIN fill sent while another waits");
        pin_waiting++;
        pin_fill_data = fill_in.data;
        pin_fill_cycle = cycle;
      end

      // invalidation side effects
      if (inval_out.valid) begin
        inval_out_seen = 1;
        last_inval_out = cycle;
        if (inval_out_count >= invals.size()) fail("inval_out without an invalidation op");
        else if (inval_out.data != invals[inval_out_count].inval)
          fail("inval_out carries the wrong scope");
        else if (inval_out_count > inval_done_count)
          fail("inval_out of a second invalidation before the first finished");
        inval_out_count++;
      end
      if (sync.inval_done) begin
        if (inval_done_count >= marker_count) fail("inval_done before its marker was accepted");
        if (inval_done_count >= inval_out_count) fail("inval_done before its inval_out");
        inval_done_count++;
      end
      if (inval_done_count < invals.size() && cycle > invals[inval_done_count].accept + INVAL_LIMIT &&
          cycle > last_marker_cycle + INVAL_LIMIT)
        fail("invalidation not finished in time");

      // credits and predictor updates
      if (credit_out.valid) begin
        credits_seen[credit_out.data.port]++;
        if (credits_seen[credit_out.data.port] > credits_expected[credit_out.data.port])
          fail($sformatf("extra credit on port %0d", credit_out.data.port));
      end
      if (pred_out.valid != (pred_out.data.sticky.valid || pred_out.data.predictor.valid))
        fail($sformatf("pred_out valid %0d with lanes %p", pred_out.valid, pred_out.data));
      if (!pred_out.valid && pred_out.data != '0)
        fail($sformatf("pred_out not 0 without an update: %p", pred_out.data));
      if (!pred_out.data.sticky.valid && pred_out.data.sticky != '0)
        fail($sformatf("idle sticky lane not 0: %p", pred_out.data.sticky));
      if (!pred_out.data.predictor.valid && pred_out.data.predictor != '0)
        fail($sformatf("idle predictor lane not 0: %p", pred_out.data.predictor));

      // sticky lane, exactly one cycle after its fill
      if (sticky_want.valid) begin
        if (!pred_out.data.sticky.valid)
          fail($sformatf(
               "no sticky update for the fill of context %0d in the cycle before", sticky_want.idx
               ));
        else if (pred_out.data.sticky.idx != sticky_want.idx ||
                 pred_out.data.sticky.set_seen_4k != sticky_want.set_seen_4k ||
                 pred_out.data.sticky.set_seen_2m != sticky_want.set_seen_2m)
          fail($sformatf("sticky lane %p, expected %p", pred_out.data.sticky, sticky_want));
      end else if (pred_out.data.sticky.valid) begin
        fail($sformatf("sticky update %p without a fill in the cycle before", pred_out.data.sticky
             ));
      end
      if (pred_out.data.sticky.valid) begin
        if (pred_out.data.sticky.set_seen_4k) begin
          seen_4k_updates[pred_out.data.sticky.idx]++;
          pred_state[pred_out.data.sticky.idx].seen_4k <= 1'b1;
        end
        if (pred_out.data.sticky.set_seen_2m) begin
          seen_2m_updates[pred_out.data.sticky.idx]++;
          pred_state[pred_out.data.sticky.idx].seen_2m <= 1'b1;
        end
      end

      // predictor lane, matched to second-probe hits by check_updates
      if (pred_out.data.predictor.valid) begin
        automatic pred_seen_t seen;
        seen.cycle = cycle;
        seen.idx = pred_out.data.predictor.idx;
        seen.first_2m = pred_out.data.predictor.first_2m;
        pred_seen.push_back(seen);
        first_updates++;
        stat_pred_updates++;
        if (pred_out.data.sticky.valid) begin
          if (pred_out.data.sticky.idx == pred_out.data.predictor.idx) stat_lanes_same_idx++;
          else stat_lanes_other_idx++;
        end
        pred_state[pred_out.data.predictor.idx].first_2m <= pred_out.data.predictor.first_2m;
      end

      // a 4 KiB or 2 MiB fill sets its sticky bit in the next cycle unless an invalidation passes now
      sticky_want = '{default: 0};
      if (fill_in.valid && !inval_out.valid &&
          (fill_in.data.entry.size == PAGE_4K || fill_in.data.entry.size == PAGE_2M)) begin
        sticky_want.valid = 1'b1;
        sticky_want.idx = fill_in.data.ctx_idx;
        sticky_want.set_seen_4k = (fill_in.data.entry.size == PAGE_4K);
        sticky_want.set_seen_2m = (fill_in.data.entry.size == PAGE_2M);
      end

      // fill queue level, one fill written in each cycle without an SRAM read
      if (op_in.valid && op_in.ready && op_in.data.kind == POP_INVAL) fill_level = 0;
      else begin
        if (!perf.tlb_sram_read && fill_level > 0) fill_level--;
        if (fill_in.valid && (fill_in.data.entry.size == PAGE_4K || fill_in.data.entry.size == PAGE_2M))
          fill_level++;
      end

      // perf
      if (perf.tlb_sram_read) sram_reads++;
      if (perf.tlb_lookup) lookups_seen++;
      if (perf.tlb_hit) hits_seen++;

      // next op
      if (!op_in.valid || op_in.ready) begin
        if (op_queue.size() > 0 && $urandom_range(99) >= op_gap_pct) begin
          automatic queued_op_t q = op_queue.pop_front();
          if (q.live_pred) begin
            q.op.pred = pred_state[q.op.pred.idx];
            q.op.pred.idx = CTX_IDX_W'(q.op.req.req.did);
          end
          op_in.valid <= 1'b1;
          op_in.data  <= q.op;
          op_offer = cycle + 1;
        end else begin
          op_in.valid <= 1'b0;
        end
      end

      // fills, at most one a cycle
      fill_in.valid <= 1'b0;
      if (fill_queue.size() > 0 && fill_queue[0].due <= cycle + 1) begin
        automatic queued_fill_t qf = fill_queue.pop_front();
        fill_in.valid <= 1'b1;
        fill_in.data  <= qf.fill;
      end
      if (fill_in.valid) model_fill(fill_in.data);

      rsp_out.ready <= !hold_rsp && ($urandom_range(99) < rsp_ready_pct);
    end
  end

  // event trace on +trace
  always @(posedge clk) begin
    if ($test$plusargs("trace") && rst_n) begin
      if (op_in.valid) $display("%0d op rdy=%0b %p", cycle, op_in.ready, op_in.data);
      if (rsp_out.valid) $display("%0d rsp rdy=%0b %p", cycle, rsp_out.ready, rsp_out.data);
      if (walk_out.valid) $display("%0d walk %p", cycle, walk_out.data);
      if (fill_in.valid) $display("%0d fill %p", cycle, fill_in.data);
      if (pred_out.valid) $display("%0d pred %p", cycle, pred_out.data);
      if (credit_out.valid) $display("%0d credit %p", cycle, credit_out.data);
      if (inval_out.valid) $display("%0d inval_out %p", cycle, inval_out.data);
      if (sync.inval_done) $display("%0d inval_done", cycle);
    end
  end

  // watchdog
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      fail("watchdog: the test did not finish");
      $finish;
    end
  end

  // directed helpers
  task automatic tick(int n = 1);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_quiet();
    int unsigned guard = 0;
    while ((op_queue.size() != 0 || op_in.valid || open_seqs.size() != 0 || fill_queue.size() != 0 ||
            fill_in.valid || inval_done_count != invals.size()) && guard < 20000) begin
      tick();
      guard++;
    end
    if (guard >= 20000) fail("pipeline did not drain");
    tick(6);
  endtask

  task automatic send(pipe_op_t op, bit live_pred = 0);
    queued_op_t q;
    q.op = op;
    q.live_pred = live_pred;
    op_queue.push_back(q);
  endtask

  task automatic fill(int ci, tlb_entry_t e, int unsigned due = 0);
    queued_fill_t qf;
    qf.fill = '0;
    qf.fill.entry = e;
    qf.fill.ctx_idx = CTX_IDX_W'(ci);
    qf.due = due;
    fill_queue.push_back(qf);
  endtask

  task automatic send_inval(inval_t iv);
    pipe_op_t op = '0;
    op.kind  = POP_INVAL;
    op.inval = iv;
    send(op);
  endtask

  function automatic inval_t make_inval(inval_scope_e scope, int vmid, int asid, bit asid_valid,
                                        logic [TAG_VPN_W-1:0] vpn);
    inval_t iv = '0;
    iv.scope = scope;
    iv.vmid = VMID_W'(vmid);
    iv.asid = ASID_W'(asid);
    iv.asid_valid = asid_valid;
    iv.vpn = vpn;
    return iv;
  endfunction

  // expect: 0 miss, 1 first-probe hit, 2 second-probe hit, 3 either hit; reads < 0 skips the SRAM count
  task automatic expect_lookup(string name, pipe_op_t op, int expect_kind, tlb_entry_t want,
                               int reads = -1);
    int unsigned seq;
    int unsigned reads_before;
    int unsigned lookups_before;
    int unsigned hits_before;
    int unsigned firsts_before;
    int unsigned guard = 0;
    wait_quiet();
    reads_before = sram_reads;
    lookups_before = lookups_seen;
    hits_before = hits_seen;
    firsts_before = first_updates;
    seq = op_seq + 1;
    send(op);
    while (!(records.exists(
        seq
    ) && records[seq].done) && guard < 200) begin
      tick();
      guard++;
    end
    tick(4);
    if (!records.exists(seq) || !records[seq].done) begin
      fail($sformatf("%s: no answer", name));
      return;
    end
    if (expect_kind == 0) begin
      if (!records[seq].walked) fail($sformatf("%s: expected a miss, got a hit", name));
    end else begin
      int unsigned latency = records[seq].out_cycle - records[seq].accept;
      if (expect_kind == 3) expect_kind = (latency == 3) ? 2 : 1;
      if (!records[seq].hit) fail($sformatf("%s: expected a hit, got a miss", name));
      else begin
        if (records[seq].rsp.entry != want)
          fail($sformatf("%s: entry %p, expected %p", name, records[seq].rsp.entry, want));
        if (latency != ((expect_kind == 1) ? 1 : 3))
          fail($sformatf(
               "%s: response %0d cycles after the op, expected %0d",
               name,
               latency,
               (expect_kind == 1) ? 1 : 3
               ));
        if (hits_seen - hits_before != 1)
          fail($sformatf("%s: %0d hit pulses", name, hits_seen - hits_before));
        if ((expect_kind == 2 && !op.stale) != (first_updates != firsts_before))
          fail($sformatf(
               "%s: predictor update %0d, expected %0d",
               name,
               first_updates - firsts_before,
               expect_kind == 2 && !op.stale
               ));
      end
    end
    if (lookups_seen - lookups_before != 1)
      fail($sformatf("%s: %0d lookup pulses", name, lookups_seen - lookups_before));
    if (reads >= 0 && int'(sram_reads - reads_before) != reads)
      fail($sformatf("%s: %0d SRAM reads, expected %0d", name, sram_reads - reads_before, reads));
  endtask

  task automatic expect_pin(string name, pipe_op_t op, xlate_status_e want);
    int unsigned seq;
    int unsigned guard = 0;
    wait_quiet();
    seq = op_seq + 1;
    send(op);
    while (!(records.exists(
        seq
    ) && records[seq].done) && guard < 200) begin
      tick();
      guard++;
    end
    if (!records.exists(seq) || !records[seq].hit) fail($sformatf("%s: pin did not hit", name));
    else if (records[seq].rsp.status != want || !records[seq].rsp.pin_done)
      fail($sformatf("%s: pin status %0d, expected %0d", name, records[seq].rsp.status, want));
  endtask

  task automatic end_phase_checks(string name);
    wait_quiet();
    if (pin_waiting != 0) fail($sformatf("%s: a PIN fill was never reported", name));
    foreach (credits_expected[p])
      if (credits_expected[p] != credits_seen[p])
        fail($sformatf(
             "%s: port %0d credits %0d of %0d", name, p, credits_seen[p], credits_expected[p]));
    if (inval_out_count != invals.size() || marker_count != invals.size())
      fail($sformatf(
           "%s: %0d invalidations, %0d inval_out, %0d markers",
           name,
           invals.size(),
           inval_out_count,
           marker_count
           ));
    check_updates(name, 0);
    first_updates = 0;
    if (busy) fail($sformatf("%s: busy_o high when idle", name));
    if (sync.tlb_stale || sync.inval_busy)
      fail($sformatf("%s: sync status not clear when idle", name));
  endtask

  // directed parts
  task automatic test_sizes_and_probes();
    logic [TAG_VPN_W-1:0] va4k = 38'h0001_0005;
    logic [TAG_VPN_W-1:0] va2m = 38'h0040_0200;
    logic [TAG_VPN_W-1:0] va1g = 38'h0100_0000;
    logic [TAG_VPN_W-1:0] va512g = 38'h1000_0000;
    tlb_entry_t e4k = make_entry(0, va4k, PAGE_4K, 36'h0_1234_5);
    tlb_entry_t e2m = make_entry(0, va2m, PAGE_2M, 36'h0_7700_0);
    tlb_entry_t e1g = make_entry(0, va1g, PAGE_1G, 36'h0_8000_0);
    tlb_entry_t e512g = make_entry(0, va512g, PAGE_512G, 36'h8_0000_0);
    pipe_op_t op;

    fill(0, e4k);
    fill(0, e2m);
    fill(0, e1g);
    fill(0, e512g);
    wait_quiet();
    if (!pred_state[0].seen_4k || !pred_state[0].seen_2m)
      fail("fills of 4 KiB and 2 MiB did not set the sticky bits");
    if (seen_4k_updates[0] != 1 || seen_2m_updates[0] != 1)
      fail($sformatf(
           "sticky updates %0d and %0d, one each expected", seen_4k_updates[0], seen_2m_updates[0]
           ));

    // 4 KiB predicted first
    op = make_lookup(0, va4k, acc(0, 0, 0), 0, 1);
    op.pred.first_2m = 0;
    expect_lookup("4K first probe", op, 1, e4k, 1);
    op = make_lookup(0, va2m + 7, acc(0, 0, 0), 0, 2);
    op.pred.first_2m = 0;
    expect_lookup("2M second probe", op, 2, e2m, 2);
    if (!pred_state[0].first_2m) fail("second-probe hit on 2 MiB did not move the predictor");

    // 2 MiB predicted first
    op = make_lookup(0, va2m + 100, acc(0, 0, 0), 1, 3);
    op.pred.first_2m = 1;
    expect_lookup("2M first probe", op, 1, e2m, 1);
    op = make_lookup(0, va4k, acc(0, 0, 0), 1, 4);
    op.pred.first_2m = 1;
    expect_lookup("4K second probe", op, 2, e4k, 2);
    if (pred_state[0].first_2m) fail("second-probe hit on 4 KiB did not move the predictor");

    // a stale request's second-probe hit moves nothing
    op = make_lookup(0, va2m + 9, acc(0, 0, 0), 1, 7);
    op.pred.first_2m = 0;
    op.stale = 1;
    expect_lookup("stale 2M second probe", op, 2, e2m, 2);
    if (pred_state[0].first_2m) fail("stale second-probe hit moved the predictor");

    // aliasing set indices: a 2 MiB entry in the set that the 4 KiB probe reads
    begin
      logic [TAG_VPN_W-1:0] va_alias = 38'h0040_2a15;
      tlb_entry_t e_alias = make_entry(0, va_alias, PAGE_2M, 36'h0_6600_0);
      fill(0, e_alias);
      wait_quiet();
      op = make_lookup(0, va_alias, acc(0, 0, 0), 1, 5);
      op.pred.first_2m = 0;
      expect_lookup("2M in the aliasing 4K set", op, 3, e_alias);
      op = make_lookup(0, va_alias, acc(0, 0, 0), 1, 6);
      op.pred.first_2m = 1;
      expect_lookup("2M predicted in the aliasing set", op, 1, e_alias);
      pred_state[0].first_2m = 1'b0;
    end

    // superpages beside the first probe
    op = make_lookup(0, va1g + 38'h3_0001, acc(0, 0, 0), 2, 5);
    expect_lookup("1G", op, 1, e1g, 1);
    op = make_lookup(0, va512g + 38'h12_3456, acc(0, 0, 0), 2, 6);
    expect_lookup("512G", op, 1, e512g, 1);

    // sticky bits skip sizes
    op = make_lookup(0, va4k, acc(0, 0, 0), 3, 7);
    op.pred.seen_4k = 0;
    op.pred.seen_2m = 1;
    op.pred.first_2m = 0;
    expect_lookup("4K skipped", op, 0, e4k, 1);
    op = make_lookup(0, va2m, acc(0, 0, 0), 3, 8);
    op.pred.seen_4k = 0;
    op.pred.seen_2m = 1;
    op.pred.first_2m = 0;
    expect_lookup("2M alone", op, 1, e2m, 1);
    op = make_lookup(0, va2m, acc(0, 0, 0), 3, 9);
    op.pred.seen_4k = 0;
    op.pred.seen_2m = 0;
    expect_lookup("no size seen", op, 0, e2m, 0);
    op = make_lookup(0, va1g, acc(0, 0, 0), 3, 10);
    op.pred.seen_4k = 0;
    op.pred.seen_2m = 0;
    expect_lookup("1G with no size seen", op, 1, e1g, 0);

    // permission misses
    op = make_lookup(0, va4k, acc(1, 0, 0), 0, 11);
    op.pred.first_2m = 0;
    expect_lookup("write to a dirty page", op, 1, e4k);
    e4k.dirty = 0;
    e4k.ppn   = 36'h0_2222_2;
    e4k.vpn   = va4k + 1;
    fill(0, e4k);
    op = make_lookup(0, va4k + 1, acc(1, 0, 0), 0, 12);
    op.pred.first_2m = 0;
    expect_lookup("write to a clean page", op, 0, e4k);
    op = make_lookup(0, va4k + 1, acc(0, 0, 0), 0, 13);
    op.pred.first_2m = 0;
    expect_lookup("read of a clean page", op, 1, e4k);
    e4k.perm  = 4'b1001;
    e4k.dirty = 1;
    e4k.vpn   = va4k + 2;
    fill(0, e4k);
    op = make_lookup(0, va4k + 2, acc(0, 1, 0), 0, 14);
    op.pred.first_2m = 0;
    expect_lookup("fetch without X", op, 0, e4k);
    op = make_lookup(0, va4k + 2, acc(0, 0, 1), 0, 15);
    op.pred.first_2m = 0;
    expect_lookup("privileged read of a user page", op, 0, e4k);
    op = make_lookup(1, va4k + 2, acc(0, 0, 0), 0, 0);
    op.pred = '0;
    op.pred.idx = 1;
    op.pred.seen_4k = 1;
    expect_lookup("other ASID", op, 0, e4k);
    end_phase_checks("sizes and probes");
  endtask

  // short runs of fills beside second-probe hits, both lanes of pred_out in one cycle
  task automatic test_update_port();
    tlb_entry_t e4k = make_entry(1, 38'h0001_2005, PAGE_4K, 36'h0_1500_5);
    tlb_entry_t e2m = make_entry(1, 38'h0041_0000, PAGE_2M, 36'h0_7100_0);
    int unsigned start;
    pipe_op_t op;

    fill(1, e4k);
    fill(1, e2m);
    wait_quiet();

    // one hit against fills of another context, of its own context, and of both in turn
    for (int round = 0; round < 6; round++) begin
      op = make_lookup(1, (round % 2) ? e4k.vpn : e2m.vpn + round, acc(0, 0, 0), round % 4, 8);
      op.pred.seen_4k = 1;
      op.pred.seen_2m = 1;
      op.pred.first_2m = round % 2;
      send(op);
      start = cycle;
      for (int k = 0; k < 10; k++) begin
        int ci = (round < 2) ? 2 : (round < 4) ? 1 : 1 + (k % 2);
        fill(ci, make_entry(ci, 38'h0003_0000 + 64 * round + k, PAGE_4K, 36'h0_3000_0 + k),
             start + round + k);
      end
      wait_quiet();
    end

    // back-to-back second probes while another context fills
    for (int round = 0; round < 3; round++) begin
      start = cycle;
      for (int i = 0; i < 4; i++) begin
        op = make_lookup(1, (i % 2) ? e4k.vpn : e2m.vpn + i, acc(0, 0, 0), i, 9 + round);
        op.pred.seen_4k = 1;
        op.pred.seen_2m = 1;
        op.pred.first_2m = i % 2;
        send(op);
      end
      for (int k = 0; k < 12 + 4 * round; k++)
      fill(3, make_entry(
           3, 38'h0003_8000 + 64 * round + k, (k % 3) ? PAGE_4K : PAGE_2M, 36'h0_3800_0 + k),
           start + 2 * round + k);
      wait_quiet();
    end
    end_phase_checks("update port");
  endtask

  // hit of context 1 in a run of fills, its update checked to the cycle
  task automatic expect_in_run(string name, int unsigned seq, int max_level, bit second,
                               bit first_2m, inout int unsigned checked);
    op_record_t r;
    bit found = 0;
    if (!records.exists(seq) || !records[seq].done || !records[seq].hit) begin
      fail($sformatf("%s: op %0d did not hit", name, seq));
      return;
    end
    r = records[seq];

    // a forced fill may take the SRAM, so timing is checked only well below that level. The level
    // at acceptance does not yet count the reads of this op or of the ops just ahead of it.
    if (max_level >= 0 && r.fill_level <= max_level) begin
      checked++;
      if (r.accept != r.offer)
        fail($sformatf(
             "%s: op %0d offered in cycle %0d and accepted in cycle %0d, fill queue at about %0d",
             name,
             seq,
             r.offer,
             r.accept,
             r.fill_level
             ));
      if (r.out_cycle != r.accept + (second ? 3 : 1))
        fail($sformatf(
             "%s: op %0d accepted in cycle %0d answered in cycle %0d",
             name,
             seq,
             r.accept,
             r.out_cycle
             ));
    end

    foreach (pred_seen[i]) begin
      if (pred_seen[i].cycle != r.out_cycle + 1) continue;
      found = 1;
      if (!second)
        fail($sformatf(
             "%s: first-probe hit of op %0d moved the predictor: %p", name, seq, pred_seen[i]));
      else if (pred_seen[i].idx != 1 || pred_seen[i].first_2m != first_2m)
        fail($sformatf("%s: op %0d predictor update %p", name, seq, pred_seen[i]));
    end
    if (second && !found)
      fail($sformatf(
           "%s: op %0d answered in cycle %0d, no predictor update in cycle %0d",
           name,
           seq,
           r.out_cycle,
           r.out_cycle + 1
           ));
  endtask

  // long runs of fills, one every cycle and mostly of other contexts, beside second-probe hits
  task automatic test_fill_runs();
    localparam int ROUNDS = 8;
    tlb_entry_t e4k = make_entry(1, 38'h0001_4007, PAGE_4K, 36'h0_1600_7);
    tlb_entry_t e2m = make_entry(1, 38'h0042_0000, PAGE_2M, 36'h0_7200_0);
    int fill_ctx[4] = '{2, 3, 4, 7};
    int unsigned checked = 0;
    int unsigned same_before = stat_lanes_same_idx;
    int unsigned other_before = stat_lanes_other_idx;
    int unsigned first_seq;
    int unsigned start;
    int unsigned longest = 0;
    pipe_op_t op;

    fill(1, e4k);
    fill(1, e2m);
    wait_quiet();

    // spaced 2 MiB second probe, 4 KiB second probe and first probe, each into an idle stage
    for (int round = 0; round < ROUNDS; round++) begin
      int unsigned length = 48 + 8 * round;
      start = cycle + 2;
      for (int k = 0; k < length; k++) begin
        int ci = (round == ROUNDS - 1 || (round == ROUNDS - 2 && k % 2 == 0)) ? 1 :
            fill_ctx[(round + k) % 4];
        page_size_e size = (k % 5 == 2) ? PAGE_2M : (k % 11 == 7) ? PAGE_1G : PAGE_4K;
        logic [TAG_VPN_W-1:0] vpn;
        case (size)
          PAGE_4K: vpn = 38'h0003_0110 + 38'(k) + 38'(512 * round);
          PAGE_2M: vpn = 38'h0050_0000 + 38'(512 * (384 + k)) + 38'(1 << 18) * 38'(round);
          default: vpn = 38'h0100_0000 + 38'(k << 18);
        endcase
        fill(ci, make_entry(ci, vpn, size, 36'h0_3a00_0 + 36'(k)), start + k);
      end
      first_seq = op_seq + 1;
      for (int i = 0; i < 3; i++) begin
        while (cycle + 1 < start + 8 + 12 * i) tick();
        op = make_lookup(1, (i == 1) ? e4k.vpn : e2m.vpn + 1 + i + 4 * round, acc(0, 0, 0), i,
                         round % 16);
        op.pred.seen_4k = 1;
        op.pred.seen_2m = 1;
        op.pred.first_2m = (i != 0);
        send(op);
      end
      wait_quiet();
      for (int i = 0; i < 3; i++)
      expect_in_run($sformatf("fill run %0d op %0d", round, i), first_seq + i,
                    int'(TLB_FILLQ_DEPTH) - 5, i < 2, i == 0, checked);
    end
    $display("fill runs: %0d of %0d spaced ops offered below the forced-fill level", checked,
             3 * ROUNDS);
    if (checked < 2 * ROUNDS)
      fail($sformatf("fill runs: only %0d ops offered below the forced-fill level", checked));
    if (stat_lanes_other_idx == other_before)
      fail("fill runs: no predictor update beside a sticky update of another context");
    if (stat_lanes_same_idx == same_before)
      fail("fill runs: no predictor update beside a sticky update of its own context");

    // back-to-back second probes through a long run, where forced fills may hold ops but never updates
    for (int round = 0; round < 3; round++) begin
      start = cycle + 2;
      for (int k = 0; k < 80; k++) begin
        int ci = fill_ctx[k%4];
        fill(ci, make_entry(
             ci,
             38'h0003_4110 + 38'(k) + 38'(512 * round),
             (k % 4 == 1) ? PAGE_2M : PAGE_4K,
             36'h0_3b00_0 + 36'(k)
             ), start + k);
      end
      while (cycle + 1 < start + 6 + 10 * round) tick();
      first_seq = op_seq + 1;
      for (int i = 0; i < 8; i++) begin
        op = make_lookup(1, (i % 2) ? e4k.vpn : e2m.vpn + 40 + i + 8 * round, acc(0, 0, 0), i % 4,
                         8 + i);
        op.pred.seen_4k = 1;
        op.pred.seen_2m = 1;
        op.pred.first_2m = i % 2;
        send(op);
      end
      wait_quiet();
      for (int i = 0; i < 8; i++) begin
        expect_in_run($sformatf("dense run %0d op %0d", round, i), first_seq + i, -1, 1, !(i % 2),
                      checked);
        if (records.exists(
                first_seq + i
            ) && records[first_seq+i].out_cycle - records[first_seq+i].offer > longest)
          longest = records[first_seq+i].out_cycle - records[first_seq+i].offer;
      end
    end
    $display("fill runs: longest answer of a back-to-back op in a run %0d cycles after its offer",
             longest);
    end_phase_checks("fill runs");
  endtask

  task automatic test_pinning();
    tlb_entry_t set_entries[ 8];
    tlb_entry_t sp_entries [12];
    pipe_op_t   op;
    for (int i = 0; i < 4; i++) begin
      set_entries[i] = make_entry(0, 38'h0002_0033 + 512 * i, PAGE_4K, 36'h0_5000_0 + i);
      fill(0, set_entries[i]);
    end
    wait_quiet();
    for (int i = 0; i < 4; i++) begin
      op = make_lookup(0, set_entries[i].vpn, acc(0, 0, 0), 0, i, 1);
      op.pred.first_2m = 0;
      expect_pin($sformatf("pin way %0d", i), op, (i < TLB_PIN_WAYS_MAX) ? XS_OK : XS_PIN_LIMIT);
    end
    op = make_lookup(0, set_entries[0].vpn, acc(0, 0, 0), 0, 5, 1);
    op.pred.first_2m = 0;
    expect_pin("pin a pinned way again", op, XS_OK);

    // pressure on the set keeps pinned ways
    for (int i = 4; i < 8; i++) begin
      set_entries[i] = make_entry(0, 38'h0002_0033 + 512 * (i + 8), PAGE_4K, 36'h0_5100_0 + i);
      fill(0, set_entries[i]);
    end
    wait_quiet();
    for (int i = 0; i < 2; i++) begin
      op = make_lookup(0, set_entries[i].vpn, acc(0, 0, 0), 1, i);
      op.pred.first_2m = 0;
      expect_lookup($sformatf("pinned way %0d after pressure", i), op, 1, set_entries[i]);
    end

    for (int i = 0; i < 12; i++) begin
      sp_entries[i] = make_entry(0, 38'h0180_0000 + (i << 18), PAGE_1G, 36'h0_4000_0 + (i << 18));
      fill(0, sp_entries[i]);
    end
    wait_quiet();
    for (int i = 0; i < 10; i++) begin
      op = make_lookup(0, sp_entries[i].vpn, acc(0, 0, 0), 2, i, 1);
      expect_pin($sformatf("pin superpage %0d", i), op, (i < SP_PIN_MAX) ? XS_OK : XS_PIN_LIMIT);
    end
    for (int i = 0; i < 12; i++) begin
      fill(0, make_entry(0, 38'h0200_0000 + (i << 18), PAGE_1G, 36'h0_6000_0 + (i << 18)));
    end
    wait_quiet();
    for (int i = 0; i < SP_PIN_MAX; i++) begin
      op = make_lookup(0, sp_entries[i].vpn + 9, acc(0, 0, 0), 3, i);
      expect_lookup($sformatf("pinned superpage %0d after pressure", i), op, 1, sp_entries[i]);
    end

    // a pin that misses walks and returns no credit
    op = make_lookup(0, 38'h0003_0000, acc(0, 0, 0), 0, 9, 1);
    expect_lookup("pin miss", op, 0, '0);

    // invalidation removes pinned entries and frees the limit
    send_inval(make_inval(INV_VA, 1, 0, 0, set_entries[0].vpn));
    wait_quiet();
    op = make_lookup(0, set_entries[0].vpn, acc(0, 0, 0), 0, 10);
    op.pred.first_2m = 0;
    expect_lookup("invalidated pinned way", op, 0, '0);
    fill(0, set_entries[2]);
    wait_quiet();
    op = make_lookup(0, set_entries[2].vpn, acc(0, 0, 0), 0, 11, 1);
    op.pred.first_2m = 0;
    expect_pin("pin after a pinned way was invalidated", op, XS_OK);
    send_inval(make_inval(INV_ALL, 0, 0, 0, 0));
    wait_quiet();
    op = make_lookup(0, sp_entries[1].vpn, acc(0, 0, 0), 0, 12);
    expect_lookup("pinned superpage after INV_ALL", op, 0, '0);
    end_phase_checks("pinning");
  endtask

  task automatic test_fill_queue();
    tlb_entry_t es [12];
    pipe_op_t   op;
    // lookups every cycle keep the SRAM busy, so fills only go in when the queue is full
    for (int i = 0; i < 12; i++)
      es[i] = make_entry(0, 38'h0005_0000 + i * 3, PAGE_4K, 36'h0_9000_0 + i);
    for (int i = 0; i < 40; i++) begin
      op = make_lookup(0, 38'h0006_0000 + i, acc(0, 0, 0), i % 4, i / 4);
      op.pred.first_2m = 0;
      send(op);
    end
    tick(8);
    for (int i = 0; i < 12; i++) fill(0, es[i]);
    tick(16);
    for (int i = 0; i < 4; i++) begin
      op = make_lookup(0, es[i].vpn, acc(0, 0, 0), i, 12 + i % 4);
      op.pred.first_2m = 0;
      send(op);
    end
    wait_quiet();
    for (int i = 0; i < 4; i++) begin
      int unsigned seq = op_seq - 3 + i;
      if (!records[seq].hit)
        fail($sformatf("fill %0d not forced in while lookups held the SRAM", i));
    end
    end_phase_checks("fill queue");
  endtask

  task automatic test_invalidation();
    tlb_entry_t e;
    tlb_entry_t split[6];
    pipe_op_t op;
    inval_t iv;

    // split nested entries: 2 MiB stage 1 over 4 KiB stage 2, in six sets
    for (int i = 0; i < 6; i++) begin
      split[i] = make_entry(3, 38'h0044_0000 + 37 * i, PAGE_4K, 36'h0_a000_0 + i);
      split[i].s1_size = PAGE_2M;
      fill(3, split[i]);
    end
    wait_quiet();
    for (int i = 0; i < 6; i++) begin
      op = make_lookup(3, split[i].vpn, acc(0, 0, 0), 0, i);
      op.pred.seen_4k = 1;
      op.pred.first_2m = 0;
      expect_lookup($sformatf("split entry %0d", i), op, 1, split[i]);
    end
    send_inval(make_inval(INV_VA, 3, 0, 0, 38'h0044_01ff));
    wait_quiet();
    for (int i = 0; i < 6; i++) begin
      op = make_lookup(3, split[i].vpn, acc(0, 0, 0), 0, i);
      op.pred.seen_4k = 1;
      op.pred.first_2m = 0;
      expect_lookup($sformatf("split entry %0d after one address", i), op, 0, '0);
    end

    // duplicates: both copies go with one invalidation
    e = make_entry(0, 38'h0007_0001, PAGE_4K, 36'h0_b000_1);
    fill(0, e);
    fill(0, e);
    wait_quiet();
    op = make_lookup(0, e.vpn, acc(0, 0, 0), 1, 0);
    op.pred.first_2m = 0;
    expect_lookup("duplicate", op, 1, e);
    send_inval(make_inval(INV_VA, 1, 10, 1, e.vpn));
    wait_quiet();
    expect_lookup("duplicate after invalidation", op, 0, e);

    // filter: a lookup right behind the invalidation must miss while the scan runs
    e = make_entry(2, 38'h0008_0002, PAGE_4K, 36'h0_c000_2);
    fill(2, e);
    wait_quiet();
    hold_rsp = 1;
    send_inval(make_inval(INV_VMID, 2, 0, 0, 0));
    op = make_lookup(2, e.vpn, acc(0, 0, 0), 2, 0);
    op.pred.seen_4k = 1;
    op.pred.first_2m = 0;
    send(op);
    tick(30);
    hold_rsp = 0;
    wait_quiet();
    if (!records[op_seq].walked) fail("lookup behind an invalidation hit a covered entry");

    // a hit held by the router becomes stale when an invalidation passes behind it
    e = make_entry(0, 38'h000A_0001, PAGE_4K, 36'h0_c100_1);
    fill(0, e);
    wait_quiet();
    hold_rsp = 1;
    op = make_lookup(0, e.vpn, acc(0, 0, 0), 3, 0);
    op.pred.seen_4k = 1;
    op.pred.first_2m = 0;
    send(op);
    send_inval(make_inval(INV_CTX, 0, 0, 0, 0));
    tick(20);
    hold_rsp = 0;
    wait_quiet();
    hold_rsp = 1;
    op.req.req.slot = 1;
    send(op);
    tick(4);
    send_inval(make_inval(INV_CTX, 0, 0, 0, 0));
    tick(20);
    hold_rsp = 0;
    wait_quiet();

    // each scope against a populated array, with covered and uncovered entries
    for (int scope = 0; scope < 6; scope++) begin
      tlb_entry_t pop[8];
      int ctx_of[8];
      ctx_of = '{0, 1, 0, 2, 3, 4, 0, 3};
      for (int i = 0; i < 8; i++) begin
        pop[i] = make_entry(ctx_of[i], 38'h0009_0000 + 64 * i + scope, PAGE_4K, 36'h0_d000_0 + i);
        if (i == 6) pop[i].is_global = 1;
        fill(ctx_of[i], pop[i]);
      end
      wait_quiet();
      case (scope)
        0: iv = make_inval(INV_VA, 1, 10, 1, pop[0].vpn);
        1: iv = make_inval(INV_GPA, 2, 0, 0, pop[3].vpn);
        2: iv = make_inval(INV_ASID, 1, 10, 0, 0);
        3: iv = make_inval(INV_VMID, 1, 0, 0, 0);
        4: iv = make_inval(INV_CTX, 0, 0, 0, 0);
        default: iv = make_inval(INV_ALL, 0, 0, 0, 0);
      endcase
      iv.did = 16'd0;
      send_inval(iv);
      wait_quiet();
      for (int i = 0; i < 8; i++) begin
        op = make_lookup(ctx_of[i], pop[i].vpn, acc(0, 0, 0), i % 4, 4 + i);
        op.pred.seen_4k = 1;
        op.pred.seen_2m = 0;
        expect_lookup($sformatf("scope %0d entry %0d", scope, i), op, inval_covers(iv, pop[i]
                      ) ? 0 : 1, pop[i]);
      end
    end
    end_phase_checks("invalidation");
  endtask

  // tree-PLRU of one set, as the ways that the victims seen so far allow
  typedef struct {
    int       entry[4];
    bit [2:0] bits;
  } plru_state_t;

  plru_state_t plru_states[$];
  bit plru_pinned[int];

  // bits[0] picks the pair (0 ways 0 and 1), bits[1] and bits[2] the way in each pair; an access points them away
  function automatic plru_state_t plru_touch(plru_state_t s, int way);
    s.bits[0] = (way < 2);
    if (way < 2) s.bits[1] = (way == 0);
    else s.bits[2] = (way == 2);
    return s;
  endfunction

  function automatic int plru_tree_way(plru_state_t s);
    return s.bits[0] ? 2 + s.bits[2] : s.bits[1];
  endfunction

  // a pinned tree way gives way to the lowest unpinned one
  function automatic int plru_victim(plru_state_t s);
    int way = plru_tree_way(s);
    if (!plru_pinned.exists(s.entry[way])) return way;
    foreach (s.entry[w]) if (!plru_pinned.exists(s.entry[w])) return w;
    return -1;
  endfunction

  function automatic void plru_hit(int id);
    if ($test$plusargs("plru_trace")) $display("plru_trace hit %0d", id);
    foreach (plru_states[i])
    foreach (plru_states[i].entry[w])
    if (plru_states[i].entry[w] == id) plru_states[i] = plru_touch(plru_states[i], w);
  endfunction

  function automatic tlb_entry_t plru_entry(int id);
    return make_entry(0, 38'h0008_01a7 + 512 * id, PAGE_4K, 36'h0_e000_0 + id);
  endfunction

  task automatic plru_lookup(int id, int unsigned slot, output bit hit);
    pipe_op_t op = make_lookup(0, plru_entry(id).vpn, acc(0, 0, 0), 0, slot % 16);
    int unsigned seq;
    int unsigned guard = 0;
    op.pred.first_2m = 0;
    op.pred.seen_4k  = 1;
    op.pred.seen_2m  = 0;
    wait_quiet();
    seq = op_seq + 1;
    send(op);
    while (!(records.exists(
        seq
    ) && records[seq].done) && guard < 200) begin
      tick();
      guard++;
    end
    hit = records.exists(seq) && records[seq].hit;
    if (!records.exists(seq) || !records[seq].done)
      fail($sformatf("plru: no answer for entry %0d", id));
    else if (hit && records[seq].rsp.entry != plru_entry(id))
      fail($sformatf("plru: entry %0d answered with %p", id, records[seq].rsp.entry));
  endtask

  task automatic test_plru();
    localparam int ROUNDS = 72;
    int present[$];
    int order[$];
    int victims[$];
    int next_id;
    int checked = 0;
    int pinned_tree_ways = 0;
    int unsigned slot = 0;
    bit hit;

    // four fills into an empty set take the lowest invalid way each
    plru_pinned.delete();
    for (int id = 0; id < 4; id++) begin
      fill(0, plru_entry(id));
      wait_quiet();
      present.push_back(id);
    end
    next_id = 4;
    plru_states.delete();
    begin
      plru_state_t s;
      s.bits = '0;
      for (int way = 0; way < 4; way++) begin
        s.entry[way] = way;
        s = plru_touch(s, way);
      end
      plru_states.push_back(s);
    end
    foreach (present[i]) begin
      plru_lookup(present[i], slot++, hit);
      if (!hit)
        fail($sformatf("plru: entry %0d missing after four fills into an empty set", present[i]));
      plru_hit(present[i]);
    end

    for (int round = 0; round < ROUNDS; round++) begin
      int predicted = -1;
      bit agreed = 1;
      plru_state_t kept[$];

      // a few hits move the tree
      repeat ($urandom_range(
          3
      )) begin
        int id = present[$urandom_range(present.size()-1)];
        plru_lookup(id, slot++, hit);
        if (!hit) fail($sformatf("plru: entry %0d missed before the fill of round %0d", id, round));
        plru_hit(id);
      end

      // one pinned way from a third of the rounds on, two from two thirds
      if (round == ROUNDS / 3 || round == 2 * ROUNDS / 3) begin
        int id;
        do id = present[$urandom_range(present.size()-1)]; while (plru_pinned.exists(id));
        begin
          pipe_op_t op = make_lookup(0, plru_entry(id).vpn, acc(0, 0, 0), 1, slot++ % 16, 1);
          op.pred.first_2m = 0;
          op.pred.seen_4k  = 1;
          op.pred.seen_2m  = 0;
          expect_pin($sformatf("plru: pin entry %0d", id), op, XS_OK);
        end
        plru_pinned[id] = 1;
        if ($test$plusargs("plru_trace")) $display("plru_trace pin %0d", id);
        plru_hit(id);
      end

      foreach (plru_states[i])
      if (plru_pinned.exists(plru_states[i].entry[plru_tree_way(plru_states[i])]))
        pinned_tree_ways++;
      foreach (plru_states[i]) begin
        int guess = plru_states[i].entry[plru_victim(plru_states[i])];
        if (predicted < 0) predicted = guess;
        else if (guess != predicted) agreed = 0;
      end

      // fill into the full set, then find the entry it replaced
      fill(0, plru_entry(next_id));
      wait_quiet();
      order = present;
      order.push_back(next_id);
      order.shuffle();
      victims.delete();
      foreach (order[i]) begin
        plru_lookup(order[i], slot++, hit);
        if (!hit) victims.push_back(order[i]);
      end
      if (victims.size() != 1 || victims[0] == next_id) begin
        fail($sformatf(
             "plru: round %0d fill of entry %0d left misses on entries %p", round, next_id, victims
             ));
        break;
      end
      if (plru_pinned.exists(victims[0]))
        fail($sformatf("plru: round %0d evicted pinned entry %0d", round, victims[0]));
      if (agreed && predicted >= 0) begin
        checked++;
        if (victims[0] != predicted)
          fail($sformatf(
               "plru: round %0d fill of entry %0d replaced entry %0d, tree-PLRU replaces entry %0d",
               round,
               next_id,
               victims[0],
               predicted
               ));
      end

      if ($test$plusargs("plru_trace"))
        $display("plru_trace fill %0d victim %0d", next_id, victims[0]);
      foreach (plru_states[i]) begin
        plru_state_t s = plru_states[i];
        int way = plru_victim(s);
        if (s.entry[way] != victims[0]) continue;
        s.entry[way] = next_id;
        kept.push_back(plru_touch(s, way));
      end
      if (kept.size() == 0 && plru_states.size() != 0)
        fail($sformatf(
             "plru: no way assignment under tree-PLRU explains the victim of round %0d", round));
      plru_states = kept;
      foreach (present[i]) if (present[i] == victims[0]) present[i] = next_id;
      next_id++;
      foreach (order[i]) if (order[i] != victims[0]) plru_hit(order[i]);
    end

    $display("plru: %0d of %0d victims predicted, %0d of them for a pinned tree way", checked,
             ROUNDS, pinned_tree_ways);
    if (checked != ROUNDS)
      fail($sformatf("plru: only %0d of %0d victims were predicted", checked, ROUNDS));
    send_inval(make_inval(INV_ALL, 0, 0, 0, 0));
    end_phase_checks("plru");
  endtask

  // victim rule of one set-associative set, as the ports see it
  typedef struct {
    int       id[4];
    bit [3:0] valid;
    bit [3:0] pinned;
    bit [2:0] plru;
  } row_t;

  typedef enum int {
    RACE_TOUCH,
    RACE_PIN,
    RACE_PROBE,
    RACE_SCAN,
    RACE_ALL
  } race_kind_e;

  typedef enum int {
    ORDER_BEFORE,
    ORDER_SAME,
    ORDER_AFTER,
    ORDER_DROPPED
  } race_order_e;

  localparam int RACE_FILL_ID = 8;
  localparam int ALIAS_4K_ID = 6;
  localparam int SECOND_FILL_ID = 10;
  localparam int ALIAS_2M_ID = 7;
  localparam int RACE_SETS = 480;
  localparam int JUNK_SET = 496;

  typedef int race_ids_t[$];

  int race_set = 0;
  bit scan_stream = 0;
  int race_slot = 0;
  int race_ctx[32];
  int fill_delay = -1;
  int second_delay = -1;
  bit hit_victim = 0;
  int fill_lag = 0;
  int op_lag = 0;
  int read_lag = -1;
  int unsigned read_log[$];
  int unsigned last_pass_cycle = 0;

  // cover counts
  int unsigned cov_touch[5];
  int unsigned cov_pin[5];
  int unsigned cov_pin_refused = 0;
  int unsigned cov_pin_count_freed = 0;
  int unsigned cov_probe_before = 0;
  int unsigned cov_probe_victim_cycle = 0;
  int unsigned cov_probe_dropped = 0;
  int unsigned cov_scan_taken = 0;
  int unsigned cov_scan_missed = 0;
  int unsigned cov_scan_dropped = 0;
  int unsigned cov_scan_full = 0;
  int unsigned cov_all_kept = 0;
  int unsigned cov_all_dropped = 0;
  int unsigned cov_fill_pairs = 0;
  int unsigned cov_fill_runs = 0;
  int unsigned cov_forced_runs = 0;
  int unsigned cov_decisive = 0;
  int unsigned cov_double_victim = 0;
  int unsigned cov_pin_victim_write = 0;
  int unsigned pins_as_earlier = 0;
  int unsigned cov_victim_decisive = 0;
  int unsigned cov_held_and_merged = 0;
  int unsigned pins_in_write = 0;
  int unsigned cov_two_first_write = 0;
  int unsigned cov_two_second_write = 0;
  int unsigned cov_two_after = 0;
  int unsigned cov_double_early = 0;
  int unsigned cov_double_decisive = 0;
  int unsigned race_runs = 0;

  always @(posedge clk) begin
    if (rst_n && perf.tlb_sram_read) read_log.push_back(cycle);
    if (rst_n && inval_out.valid) last_pass_cycle = cycle;
  end

  function automatic row_t row_touch(row_t r, int way);
    r.plru[2] = (way < 2);
    if (way < 2) r.plru[1] = (way == 0);
    else r.plru[0] = (way == 2);
    return r;
  endfunction

  function automatic int row_victim(row_t r, bit [3:0] held = '0);
    int way;
    for (int w = 0; w < 4; w++) if (!r.valid[w]) return w;
    way = r.plru[2] ? (r.plru[0] ? 3 : 2) : (r.plru[1] ? 1 : 0);
    if (!r.pinned[way] && !held[way]) return way;
    for (int w = 0; w < 4; w++) if (!r.pinned[w] && !held[w]) return w;
    return -1;
  endfunction

  function automatic row_t row_fill(row_t r, int id);
    int way = row_victim(r);
    r.id[way] = id;
    r.valid[way] = 1'b1;
    r.pinned[way] = 1'b0;
    return row_touch(r, way);
  endfunction

  function automatic int row_way(row_t r, int id);
    for (int w = 0; w < 4; w++) if (r.valid[w] && r.id[w] == id) return w;
    return -1;
  endfunction

  // 0 for a miss, 1 for a hit, 2 for a refused pin, which still touches its way
  function automatic int row_access(inout row_t r, input int id, input bit pin);
    int way = row_way(r, id);
    int result = 1;
    if (way < 0) return 0;
    if (pin && !r.pinned[way]) begin
      if ($countones(r.pinned) >= TLB_PIN_WAYS_MAX) result = 2;
      else r.pinned[way] = 1'b1;
    end
    r = row_touch(r, way);
    return result;
  endfunction

  function automatic row_t row_clear(row_t r, int id);
    int way = row_way(r, id);
    if (way >= 0) begin
      r.valid[way]  = 1'b0;
      r.pinned[way] = 1'b0;
    end
    return r;
  endfunction

  function automatic row_t row_update(row_t r, race_kind_e kind, int target, output int result);
    result = -1;
    case (kind)
      RACE_TOUCH: result = row_access(r, target, 0);
      RACE_PIN: result = row_access(r, target, 1);
      RACE_ALL: begin
        r.valid  = '0;
        r.pinned = '0;
      end
      default: r = row_clear(r, target);
    endcase
    return r;
  endfunction

  // the fill chooses from the row before the update, then wins its own way and the PLRU bits
  function automatic row_t race_same(row_t pre, race_kind_e kind, int target, int fill_id,
                                     output int result);
    row_t r;
    row_t victim_row;
    int way = row_way(pre, target);
    bit [3:0] held = '0;
    int victim;
    r = row_update(pre, kind, target, result);
    if (kind == RACE_PIN && result == 1 && !pre.pinned[way]) held[way] = 1'b1;
    victim = row_victim(pre, held);
    r.id[victim] = fill_id;
    r.valid[victim] = 1'b1;
    r.pinned[victim] = 1'b0;
    victim_row = row_touch(pre, victim);
    r.plru = victim_row.plru;
    return r;
  endfunction

  // a hit or PIN against two fills of its set, all placed in lookup-accept time
  function automatic row_t race_sequence(row_t pre, race_kind_e kind, int target, int compare,
                                         int first_write, int second_write, bit pin_before,
                                         output int result);
    row_t r = pre;
    bit done = 0;
    int writes[2];
    int fill_ids[2];
    writes   = '{first_write, second_write};
    fill_ids = '{RACE_FILL_ID, SECOND_FILL_ID};
    result   = -1;
    for (int j = 0; j < 2; j++) begin
      if (!done && compare < writes[j]) begin
        r = row_update(r, kind, target, result);
        done = 1;
      end
      if (!done && compare == writes[j]) begin
        if (pin_before) r = row_fill(row_update(r, kind, target, result), fill_ids[j]);
        else r = race_same(r, kind, target, fill_ids[j], result);
        done = 1;
      end else begin
        r = row_fill(r, fill_ids[j]);
      end
    end
    if (!done) r = row_update(r, kind, target, result);
    return r;
  endfunction

  // the set after an update and a fill that meet in the given order
  function automatic row_t race_predict(row_t pre, race_kind_e kind, int target, race_order_e order,
                                        output int result);
    row_t r = pre;
    case (order)
      ORDER_DROPPED: r = row_update(r, kind, target, result);
      ORDER_BEFORE: r = row_fill(row_update(r, kind, target, result), RACE_FILL_ID);
      ORDER_AFTER: r = row_update(row_fill(r, RACE_FILL_ID), kind, target, result);
      default: r = race_same(pre, kind, target, RACE_FILL_ID, result);
    endcase
    return r;
  endfunction

  function automatic bit has_order(race_order_e orders[$], race_order_e order);
    foreach (orders[i]) if (orders[i] == order) return 1;
    return 0;
  endfunction

  // both probes of an address invalidation at this page read the same set
  function automatic logic [TAG_VPN_W-1:0] race_alias_vpn(int set);
    return 38'h0080_0000 + 38'(set << 9) + 38'(set);
  endfunction

  function automatic tlb_entry_t race_entry(int set, int id);
    tlb_entry_t e;
    if (id == ALIAS_4K_ID)
      return make_entry(0, race_alias_vpn(set), PAGE_4K, 36'h0_d000_0 + 36'(set));
    if (id == ALIAS_2M_ID) begin
      // no fetch, so a fetch of the 4 KiB page never finds the 2 MiB entry
      e = make_entry(0, race_alias_vpn(set), PAGE_2M, 36'h0_8000_0 + 36'(set << 9));
      e.perm.x = 1'b0;
      return e;
    end
    return make_entry(
        race_ctx[id],
        38'h0010_0000 + 38'(id << 9) + 38'(set),
        PAGE_4K,
        36'h0_f000_0 + 36'(set << 4) + 36'(id)
    );
  endfunction

  function automatic pipe_op_t race_op(int set, int id, bit pin);
    logic [TAG_VPN_W-1:0] vpn = race_entry(set, id).vpn;
    pipe_op_t op;

    // the 2 MiB entry is looked up in a 4 KiB page that holds no entry, even in set 0
    if (id == ALIAS_2M_ID) vpn[8:0] = 9'(set + 1);
    op = make_lookup(race_ctx[id], vpn, acc(0, id == ALIAS_4K_ID, 0), 1 + race_slot / 16,
                     race_slot % 16, pin);
    race_slot = (race_slot + 1) % 48;
    op.pred = '0;
    op.pred.idx = CTX_IDX_W'(race_ctx[id]);
    op.pred.seen_4k = 1'b1;
    op.pred.seen_2m = (id == ALIAS_2M_ID);
    op.pred.first_2m = (id == ALIAS_2M_ID);
    return op;
  endfunction

  function automatic int race_result(int unsigned seq);
    if (!records.exists(seq) || !records[seq].done) return -1;
    if (!records[seq].hit) return 0;
    return (records[seq].rsp.status == XS_PIN_LIMIT) ? 2 : 1;
  endfunction

  // a lookup or PIN of one entry, alone in the pipeline
  task automatic race_access(int set, int id, bit pin, output int result);
    int unsigned seq;
    int unsigned guard = 0;
    wait_quiet();
    seq = op_seq + 1;
    send(race_op(set, id, pin));
    while (!(records.exists(
        seq
    ) && records[seq].done) && guard < 200) begin
      tick();
      guard++;
    end
    result = race_result(seq);
    if (result < 0) fail($sformatf("race set %0d: no answer for entry %0d", set, id));
    else if (result > 0 && records[seq].rsp.entry != race_entry(set, id))
      fail($sformatf("race set %0d: entry %0d answered with %p", set, id, records[seq].rsp.entry));
  endtask

  task automatic race_fill_one(int set, int id);
    wait_quiet();
    fill(race_ctx[id], race_entry(set, id));
    wait_quiet();
  endtask

  function automatic int fill_cycle_of(tlb_entry_t e);
    for (int i = entries.size() - 1; i >= 0; i--)
    if (entries[i].e == e) return entries[i].fill_cycle;
    return -1;
  endfunction

  task automatic next_race_set(output int set);
    if (race_set >= RACE_SETS) begin
      send_inval(make_inval(INV_ALL, 0, 0, 0, 0));
      wait_quiet();
      race_set = 0;
    end
    set = race_set;
    race_set++;
    foreach (race_ctx[i]) race_ctx[i] = 0;
  endtask

  function automatic race_ids_t first_ids(int ways);
    race_ids_t ids;
    for (int id = 0; id < ways; id++) ids.push_back(id);
    return ids;
  endfunction

  // start state from fills into an empty set, then hits and pins
  task automatic race_start(int set, race_ids_t ids, int touches, int pins, output row_t r,
                            input int pin_first = -1);
    int result;
    r = '{default: 0};
    foreach (ids[i]) begin
      race_fill_one(set, ids[i]);
      r = row_fill(r, ids[i]);
    end
    repeat (touches) begin
      int id = ids[$urandom_range(ids.size()-1)];
      race_access(set, id, 0, result);
      if (result != row_access(r, id, 0))
        fail($sformatf("race set %0d: start hit %0d missed", set, id));
    end
    for (int k = 0; k < pins; k++) begin
      int id;
      if (k == 0 && pin_first >= 0) id = pin_first;
      else do id = ids[$urandom_range(ids.size()-1)]; while (r.pinned[row_way(r, id)]);
      race_access(set, id, 1, result);
      if (result != row_access(r, id, 1))
        fail($sformatf("race set %0d: start pin %0d answered %0d", set, id, result));
    end
  endtask

  function automatic bit [31:0] row_found(row_t r, int last_id);
    bit [31:0] found = '0;
    for (int w = 0; w < 4; w++) if (r.valid[w] && r.id[w] <= last_id) found[r.id[w]] = 1'b1;
    return found;
  endfunction

  // after the race, a PIN of an unpinned entry tells the set's pin count
  task automatic race_pin_check(int set, string name, inout row_t r, input bit freed);
    int result;
    int id = -1;
    for (int w = 0; w < 4; w++)
      if (r.valid[w] && !r.pinned[w] && r.id[w] < RACE_FILL_ID) id = r.id[w];
    if (id < 0) return;
    race_access(set, id, 1, result);
    if (result != row_access(r, id, 1))
      fail($sformatf(
           "%s: pin of entry %0d answered %0d with %0d ways pinned",
           name,
           id,
           result,
           $countones(
               r.pinned
           )
           ));
    if (result == 2) cov_pin_refused++;
    if (result == 1 && freed) cov_pin_count_freed++;
  endtask

  // probe reads of an invalidation, in lookup-accept time
  function automatic void probe_reads(int unsigned accept, output int first, output int count);
    first = -1;
    count = 0;
    foreach (read_log[i]) begin
      if (read_log[i] < accept || read_log[i] > accept + 8) continue;
      if (first < 0) first = int'(read_log[i]) - read_lag;
      count++;
    end
  endfunction

  // an update of a fresh set and a fill of it, lead cycles apart
  task automatic race_run(race_kind_e kind, int ways, int touches, int pins, int lead);
    int scan_id = -1;
    int set;
    row_t pre;
    row_t r;
    int target;
    int unsigned seq;
    int unsigned start;
    int accept;
    int fill_at;
    int delta;
    int result;
    int seen_result;
    race_order_e allowed[$];
    race_order_e matched[$];
    bit [31:0] found;
    bit [31:0] found_first;
    bit [31:0] want[4];
    bit [31:0] want_first[4];
    row_t rows_after[4];
    race_order_e chosen;
    bit fits;
    bit lookup_first;
    int last_id;
    int first_order[$];
    int last_order[$];
    int want_result[4];
    tlb_entry_t fill_entry;
    string name;

    next_race_set(set);
    if (kind == RACE_SCAN) begin
      scan_id = $urandom_range(ways - 1);
      race_ctx[scan_id] = 4;
    end

    // with two pins the entry to be cleared holds one of them, so the clear must free it
    race_start(set, first_ids(ways), touches, pins, pre, (pins == 2) ? scan_id : -1);
    begin
      int way;
      do
      way = $urandom_range(3);
      while (!pre.valid[way] || (kind == RACE_SCAN && race_ctx[pre.id[way]] != 4) ||
             (kind == RACE_PIN && pre.pinned[way] && $urandom_range(
          3
      ) != 0));
      // a hit or PIN of the way that the fill would take on its own
      if (hit_victim && (kind == RACE_TOUCH || kind == RACE_PIN)) way = row_victim(pre);
      target = pre.id[way];
    end
    fill_entry = race_entry(set, RACE_FILL_ID);
    name = $sformatf("race %0d (set %0d, kind %0d, lead %0d)", race_runs, set, kind, lead);
    race_runs++;

    // update and fill, timed against the fill's own lag and the op's lag
    wait_quiet();
    read_log.delete();
    start = cycle + 8;
    seq   = op_seq + 1;
    if (kind == RACE_TOUCH || kind == RACE_PIN) begin
      int unsigned send_at = start + fill_lag + lead - op_lag;
      fill(0, fill_entry, start);
      while (cycle < send_at) tick();
      send(race_op(set, target, kind == RACE_PIN));
    end else begin
      inval_t iv;
      case (kind)
        RACE_PROBE: iv = make_inval(INV_VA, 1, 0, 0, race_entry(set, target).vpn);
        RACE_SCAN: iv = make_inval(INV_VMID, 4, 0, 0, 0);
        default: iv = make_inval(INV_ALL, 0, 0, 0, 0);
      endcase
      while (cycle < start) tick();

      // a hit just ahead of an invalidate-all leaves its update of the set behind it
      if (kind == RACE_ALL) send(race_op(set, target, 0));
      send_inval(iv);
      if (kind == RACE_SCAN && scan_stream) begin
        // queued fills wait for the scan, so fills of another context hold the queue at the forced level
        for (int k = 0; k < 60; k++) begin
          int unsigned due = start + op_lag + 1 + k + k / 2 - fill_lag;
          if (k == lead) fill(0, fill_entry, due);
          else
            fill(2, make_entry(
                 2,
                 38'h0078_0000 + 38'((race_runs * 64 + k) << 9) + 38'(JUNK_SET + k % 8),
                 PAGE_4K,
                 36'h0_7800_0 + 36'(k)
                 ), due);
        end
      end else begin
        fill(0, fill_entry, start + op_lag + lead - fill_lag);
      end
    end
    wait_quiet();
    fill_at = fill_cycle_of(fill_entry);
    accept  = (kind == RACE_TOUCH || kind == RACE_PIN) ? int'(records[seq].accept) :
        int'(invals[$].accept);
    if (kind == RACE_ALL && race_result(seq) != 1)
      fail($sformatf("%s: hit ahead of the invalidate-all answered %0d", name, race_result(seq)));
    if (fill_at < 0) begin
      fail($sformatf("%s: fill not seen", name));
      return;
    end

    // orders that the spacing allows
    if (kind == RACE_TOUCH || kind == RACE_PIN) begin
      seen_result = race_result(seq);
      // cycles from the fill's write to the update's compare stage
      delta = accept - fill_at - fill_delay + 2;
      if (delta <= -1) begin
        allowed.push_back(ORDER_BEFORE);
      end else if (delta <= 1) begin
        allowed.push_back(ORDER_SAME);
        // a PIN in the write cycle may also be taken as the earlier write, since either keeps its pin
        if (kind == RACE_PIN) allowed.push_back(ORDER_BEFORE);
      end else begin
        allowed.push_back(ORDER_AFTER);
      end
      if (kind == RACE_PIN && (delta == 0 || delta == 1) && seen_result == 1 && !pre.pinned[row_way(
              pre, target
          )] && row_way(
              pre, target
          ) == row_victim(
              pre
          ))
        cov_pin_victim_write++;
      if (delta >= -2 && delta <= 2) begin
        if (kind == RACE_TOUCH) cov_touch[delta+2]++;
        else cov_pin[delta+2]++;
      end
    end else begin
      seen_result = -1;
      delta = 0;
      if (fill_at <= int'(last_pass_cycle)) begin
        allowed.push_back(ORDER_DROPPED);
      end else if (kind == RACE_ALL) begin
        allowed.push_back(ORDER_BEFORE);
      end else if (kind == RACE_SCAN) begin
        allowed.push_back(ORDER_BEFORE);
        allowed.push_back(ORDER_AFTER);
        // at the forced level a fill that meets a full queue and a due scan step is dropped
        if (scan_stream) allowed.push_back(ORDER_DROPPED);
      end else begin
        // the write waits for the probe reads, and either read may be the one of the entry's set
        int first_read, reads, write;
        bit victim_cycle = 0;
        probe_reads(accept, first_read, reads);
        write = fill_at + fill_delay - 1;
        while (write >= first_read && write < first_read + reads) write++;
        for (int k = 0; k < reads; k++) begin
          race_order_e o = (first_read + k + 1 < write) ? ORDER_BEFORE :
              (first_read + k + 1 == write) ? ORDER_SAME : ORDER_AFTER;
          if (!has_order(allowed, o)) allowed.push_back(o);
          if (first_read + k + 1 == write - 1) victim_cycle = 1;
        end
        if (victim_cycle) cov_probe_victim_cycle++;
        if (reads == 0) fail($sformatf("%s: no probe read seen", name));
        delta = write - first_read;
      end
    end

    // clears are read back at once, hits and pins first meet one more fill so that their PLRU bits count
    lookup_first = (kind == RACE_PROBE || kind == RACE_SCAN || kind == RACE_ALL);
    last_id = RACE_FILL_ID + ((kind == RACE_ALL) ? 4 : 1);
    for (int id = 0; id <= last_id; id++) begin
      if (id <= RACE_FILL_ID) first_order.push_back(id);
      last_order.push_back(id);
    end
    first_order.shuffle();
    last_order.shuffle();
    found_first = '0;
    if (lookup_first)
      foreach (first_order[i]) begin
        race_access(set, first_order[i], 0, result);
        found_first[first_order[i]] = (result != 0);
      end
    for (int id = RACE_FILL_ID + 1; id <= last_id; id++) race_fill_one(set, id);
    found = '0;
    foreach (last_order[i]) begin
      race_access(set, last_order[i], 0, result);
      found[last_order[i]] = (result != 0);
    end

    foreach (want[o]) begin
      r = race_predict(pre, kind, target, race_order_e'(o), want_result[o]);
      want_first[o] = row_found(r, RACE_FILL_ID);
      if (lookup_first) foreach (first_order[i]) void'(row_access(r, first_order[i], 0));
      for (int id = RACE_FILL_ID + 1; id <= last_id; id++) r = row_fill(r, id);
      want[o] = row_found(r, last_id);
      rows_after[o] = r;
      if (want[o] == found && (!lookup_first || want_first[o] == found_first) &&
          (seen_result == want_result[o] || seen_result < 0))
        matched.push_back(race_order_e'(o));
    end
    if ($test$plusargs("race_trace"))
      $display(
          "race_trace %s target %0d delta %0d allowed %p matched %p pre %p result %0d",
          name,
          target,
          delta,
          allowed,
          matched,
          pre,
          seen_result
      );
    chosen = ORDER_DROPPED;
    fits   = 0;
    foreach (allowed[i])
      if (!fits && has_order(matched, allowed[i])) begin
        chosen = allowed[i];
        fits   = 1;
      end
    if (!fits) begin
      fail($sformatf(
           "%s: update accepted in cycle %0d, fill in cycle %0d (delta %0d), allowed %p, result %0d, entries %b then %b, fit %p, start %p",
           name,
           accept,
           fill_at,
           delta,
           allowed,
           seen_result,
           found_first,
           found,
           matched,
           pre
           ));
      return;
    end
    if (allowed.size() == 1 && matched.size() == 1) cov_decisive++;

    r = race_predict(pre, kind, target, chosen, result);
    if ((kind == RACE_TOUCH || kind == RACE_PIN) && delta == -1 && !has_order(matched, ORDER_SAME))
      cov_victim_decisive++;
    if (kind == RACE_PIN && allowed.size() == 2) begin
      if (!has_order(matched, ORDER_SAME)) pins_as_earlier++;
      else if (!has_order(matched, ORDER_BEFORE)) pins_in_write++;
    end
    case (kind)
      RACE_PROBE: begin
        if (allowed[0] == ORDER_DROPPED) cov_probe_dropped++;
        else if (row_way(r, RACE_FILL_ID) == row_way(pre, target)) cov_probe_before++;
      end
      RACE_SCAN: begin
        if (allowed[0] == ORDER_DROPPED) cov_scan_dropped++;
        else if (chosen == ORDER_DROPPED) cov_scan_full++;
        else if (!has_order(matched, ORDER_AFTER)) cov_scan_taken++;
        else if (!has_order(matched, ORDER_BEFORE)) cov_scan_missed++;
      end
      RACE_ALL: begin
        if (allowed[0] == ORDER_DROPPED) cov_all_dropped++;
        else cov_all_kept++;
      end
      default: ;
    endcase
    race_pin_check(set, name, rows_after[chosen], kind == RACE_SCAN && pre.pinned[row_way(
                   pre, target)]);
  endtask

  // two clears of one set, in known order relative to the write (negative before it, 0 in it)
  function automatic row_t race_clears(row_t pre, int first_id, int first_time, int second_id,
                                       int second_time);
    row_t r = pre;
    row_t touched;
    int   way;
    if (first_time < 0) r = row_clear(r, first_id);
    if (second_time < 0) r = row_clear(r, second_id);
    way = row_victim(r);
    if (first_time == 0 && row_way(r, first_id) != way) r = row_clear(r, first_id);
    if (second_time == 0 && row_way(r, second_id) != way) r = row_clear(r, second_id);
    touched = row_touch(r, way);
    r.id[way] = RACE_FILL_ID;
    r.valid[way] = 1'b1;
    r.pinned[way] = 1'b0;
    r.plru = touched.plru;
    if (first_time > 0) r = row_clear(r, first_id);
    if (second_time > 0) r = row_clear(r, second_id);
    return r;
  endfunction

  // an address invalidation whose two probes each clear one way of the fill's set
  task automatic race_double(int lead, int touches, int pins);
    int set;
    row_t pre;
    row_t r;
    race_ids_t ids;
    tlb_entry_t fill_entry;
    int unsigned start;
    int accept;
    int fill_at;
    int first_read;
    int reads;
    int write;
    int result;
    bit dropped;
    bit [31:0] found_first;
    bit [31:0] found;
    bit [31:0] want_first[3];
    bit [31:0] want[3];
    row_t rows_after[3];
    int first_order[$];
    int last_order[$];
    int fit = -1;
    string name;

    next_race_set(set);
    ids = '{0, 1, ALIAS_4K_ID, ALIAS_2M_ID};
    ids.shuffle();
    race_start(set, ids, touches, pins, pre);
    fill_entry = race_entry(set, RACE_FILL_ID);
    name = $sformatf("race %0d (set %0d, two probes, lead %0d)", race_runs, set, lead);
    race_runs++;

    wait_quiet();
    read_log.delete();
    start = cycle + 8;
    while (cycle < start) tick();
    send_inval(make_inval(INV_VA, 1, 0, 0, race_alias_vpn(set)));
    fill(0, fill_entry, start + op_lag + lead - fill_lag);
    wait_quiet();
    fill_at = fill_cycle_of(fill_entry);
    accept  = int'(invals[$].accept);
    dropped = fill_at <= int'(last_pass_cycle);
    probe_reads(accept, first_read, reads);
    write = fill_at + fill_delay - 1;
    while (write >= first_read && write < first_read + reads) write++;
    if (reads != 2) begin
      fail($sformatf("%s: %0d probe reads, two expected", name, reads));
      return;
    end

    ids.push_back(RACE_FILL_ID);
    first_order = ids;
    first_order.shuffle();
    found_first = '0;
    foreach (first_order[i]) begin
      race_access(set, first_order[i], 0, result);
      found_first[first_order[i]] = (result != 0);
    end
    race_fill_one(set, RACE_FILL_ID + 1);
    ids.push_back(RACE_FILL_ID + 1);
    last_order = ids;
    last_order.shuffle();
    found = '0;
    foreach (last_order[i]) begin
      race_access(set, last_order[i], 0, result);
      found[last_order[i]] = (result != 0);
    end

    // either probe may be the one of the 4 KiB page, and the third row ignores a clear one cycle before the write
    for (int k = 0; k < 3; k++) begin
      int time_4k = first_read + 1 + (k % 2) - write;
      int time_2m = first_read + 2 - (k % 2) - write;
      if (k == 2) begin
        if (time_4k == -1) time_4k = 0;
        else if (time_2m == -1) time_2m = 0;
      end
      if (dropped) r = row_clear(row_clear(pre, ALIAS_4K_ID), ALIAS_2M_ID);
      else r = race_clears(pre, ALIAS_4K_ID, time_4k, ALIAS_2M_ID, time_2m);
      want_first[k] = row_found(r, RACE_FILL_ID);
      foreach (first_order[i]) void'(row_access(r, first_order[i], 0));
      r = row_fill(r, RACE_FILL_ID + 1);
      want[k] = row_found(r, RACE_FILL_ID + 1);
      rows_after[k] = r;
      if (k < 2 && fit < 0 && want_first[k] == found_first && want[k] == found) fit = k;
    end
    if ($test$plusargs("race_trace"))
      $display(
          "race_trace %s reads %0d write %0d dropped %0d fit %0d pre %p",
          name,
          first_read,
          write,
          dropped,
          fit,
          pre
      );
    if (fit < 0) begin
      fail($sformatf(
           "%s: probes read in cycles %0d and %0d, fill written in cycle %0d, entries %b then %b, expected %b then %b or %b then %b, start %p",
           name,
           first_read,
           first_read + 1,
           write,
           found_first,
           found,
           want_first[0],
           want[0],
           want_first[1],
           want[1],
           pre
           ));
      return;
    end

    if (!dropped && first_read + 2 == write) cov_double_victim++;
    if (!dropped && (first_read + 2 == write || first_read + 3 == write) &&
        (want_first[2] != want_first[0] ||
                                                 want[2] != want[0]) &&
        (want_first[2] != want_first[1] || want[2] != want[1]))
      cov_double_decisive++;
    if (!dropped && first_read + 3 == write) cov_double_early++;
    race_pin_check(set, name, rows_after[fit], 0);
  endtask

  // two updates of the set on consecutive cycles around one fill, in lookup-accept time
  function automatic row_t race_updates(row_t pre, race_kind_e kinds[2], int targets[2], int accept,
                                        int write, bit pin_before, output int results[2]);
    row_t r = pre;
    bit   filled = 0;
    for (int j = 0; j < 2; j++) begin
      int compare = accept + j + 1;
      if (!filled && compare == write) begin
        if (pin_before) r = row_fill(row_update(r, kinds[j], targets[j], results[j]), RACE_FILL_ID);
        else r = race_same(r, kinds[j], targets[j], RACE_FILL_ID, results[j]);
        filled = 1;
      end else begin
        if (!filled && compare > write) begin
          r = row_fill(r, RACE_FILL_ID);
          filled = 1;
        end
        r = row_update(r, kinds[j], targets[j], results[j]);
      end
    end
    if (!filled) r = row_fill(r, RACE_FILL_ID);
    return r;
  endfunction

  // two hits or PINs of the set, one in the fill's victim cycle and one in its write cycle
  task automatic race_two_updates(int lead, int touches, int pins);
    int set;
    row_t pre;
    row_t r;
    race_kind_e kinds[2];
    int targets[2];
    int unsigned seq;
    int unsigned start;
    int unsigned send_at;
    int accept;
    int write;
    int result;
    int seen[2];
    int want_result[2];
    bit [31:0] found;
    bit [31:0] want;
    row_t row_fit;
    bit fits = 0;
    race_ids_t ids;
    tlb_entry_t fill_entry;
    string name;

    next_race_set(set);
    race_start(set, first_ids(4), touches, pins, pre);
    for (int j = 0; j < 2; j++) begin
      kinds[j]   = $urandom_range(1) ? RACE_PIN : RACE_TOUCH;
      targets[j] = pre.id[$urandom_range(3)];
    end
    fill_entry = race_entry(set, RACE_FILL_ID);
    name = $sformatf(
        "race %0d (set %0d, two updates %0d %0d, lead %0d)",
        race_runs,
        set,
        kinds[0],
        kinds[1],
        lead
    );
    race_runs++;

    wait_quiet();
    start = cycle + 8;
    seq   = op_seq + 1;
    fill(0, fill_entry, start);
    send_at = start + fill_lag + lead - op_lag;
    while (cycle < send_at) tick();
    send(race_op(set, targets[0], kinds[0] == RACE_PIN));
    send(race_op(set, targets[1], kinds[1] == RACE_PIN));
    wait_quiet();
    accept  = int'(records[seq].accept);
    seen[0] = race_result(seq);
    seen[1] = race_result(seq + 1);
    if (int'(records[seq+1].accept) != accept + 1) begin
      fail($sformatf("%s: second update not accepted in the next cycle", name));
      return;
    end

    // each read of a write cycle moves the write by one
    write = fill_cycle_of(fill_entry) + fill_delay - 1;
    for (int j = 0; j < 2; j++) if (accept + j == write) write++;

    race_fill_one(set, RACE_FILL_ID + 1);
    ids = '{0, 1, 2, 3, RACE_FILL_ID, RACE_FILL_ID + 1};
    ids.shuffle();
    found = '0;
    foreach (ids[i]) begin
      race_access(set, ids[i], 0, result);
      found[ids[i]] = (result != 0);
    end

    for (int v = 0; v < 2 && !fits; v++) begin
      r = race_updates(pre, kinds, targets, accept, write, v, want_result);
      r = row_fill(r, RACE_FILL_ID + 1);
      want = row_found(r, RACE_FILL_ID + 1);
      // only a PIN in the write cycle may count as the earlier write
      if (v == 1 && !((accept + 1 == write && kinds[0] == RACE_PIN) ||
                      (accept + 2 == write && kinds[1] == RACE_PIN)))
        continue;
      if (want == found && want_result == seen) begin
        fits = 1;
        row_fit = r;
      end
    end
    if ($test$plusargs("race_trace"))
      $display(
          "race_trace %s accept %0d write %0d fit %0d pre %p results %p",
          name,
          accept,
          write,
          fits,
          pre,
          seen
      );
    if (!fits) begin
      r = race_updates(pre, kinds, targets, accept, write, 0, want_result);
      fail($sformatf(
           "%s: updates compared in cycles %0d and %0d, fill written in cycle %0d, results %p and entries %b, expected %p, start %p",
           name,
           accept + 1,
           accept + 2,
           write,
           seen,
           found,
           want_result,
           pre
           ));
      return;
    end

    if (accept + 2 == write) cov_held_and_merged++;
    race_pin_check(set, name, row_fit, 0);
  endtask

  // a hit or PIN of a set that two fills take on consecutive cycles
  task automatic race_two(race_kind_e kind, int lead, int touches, int pins);
    int set;
    row_t pre;
    row_t r;
    int target;
    int unsigned seq;
    int unsigned start;
    int unsigned send_at;
    int accept;
    int first_write;
    int second_write;
    int result;
    int seen_result;
    bit [31:0] found;
    bit [31:0] want[2];
    row_t rows_after[2];
    int want_result[2];
    int fit = -1;
    race_ids_t ids;
    tlb_entry_t first_entry;
    tlb_entry_t second_entry;
    string name;

    next_race_set(set);
    race_start(set, first_ids(4), touches, pins, pre);
    begin
      int way;
      do
      way = $urandom_range(3);
      while (kind == RACE_PIN && pre.pinned[way] && $urandom_range(
          3
      ) != 0);
      target = pre.id[way];
    end
    first_entry = race_entry(set, RACE_FILL_ID);
    second_entry = race_entry(set, SECOND_FILL_ID);
    name =
        $sformatf("race %0d (set %0d, kind %0d, two fills, lead %0d)", race_runs, set, kind, lead);
    race_runs++;

    wait_quiet();
    start = cycle + 8;
    seq   = op_seq + 1;
    fill(0, first_entry, start);
    fill(0, second_entry, start + 1);
    send_at = start + fill_lag + lead - op_lag;
    while (cycle < send_at) tick();
    send(race_op(set, target, kind == RACE_PIN));
    wait_quiet();
    accept = int'(records[seq].accept);
    seen_result = race_result(seq);

    // the update's own read moves a write that it meets
    first_write = fill_cycle_of(first_entry) + fill_delay - 1;
    second_write = fill_cycle_of(second_entry) + second_delay - 1;
    if (accept == first_write) first_write++;
    if (second_write <= first_write) second_write = first_write + 1;
    if (accept == second_write) second_write++;

    race_fill_one(set, RACE_FILL_ID + 1);
    ids = '{0, 1, 2, 3, RACE_FILL_ID, RACE_FILL_ID + 1, SECOND_FILL_ID};
    ids.shuffle();
    found = '0;
    foreach (ids[i]) begin
      race_access(set, ids[i], 0, result);
      found[ids[i]] = (result != 0);
    end

    // a PIN in a write cycle may also count as the earlier write
    for (int v = 0; v < ((kind == RACE_PIN) ? 2 : 1); v++) begin
      r = race_sequence(pre, kind, target, accept + 1, first_write, second_write, v,
                        want_result[v]);
      r = row_fill(r, RACE_FILL_ID + 1);
      want[v] = row_found(r, SECOND_FILL_ID);
      rows_after[v] = r;
      if (fit < 0 && want[v] == found && want_result[v] == seen_result) fit = v;
    end
    if ($test$plusargs("race_trace"))
      $display(
          "race_trace %s compare %0d writes %0d %0d fit %0d pre %p result %0d",
          name,
          accept + 1,
          first_write,
          second_write,
          fit,
          pre,
          seen_result
      );
    if (fit < 0) begin
      fail($sformatf(
           "%s: update compared in cycle %0d, fills written in cycles %0d and %0d, result %0d and entries %b, expected %0d and %b, start %p",
           name,
           accept + 1,
           first_write,
           second_write,
           seen_result,
           found,
           want_result[0],
           want[0],
           pre
           ));
      return;
    end

    if (accept + 1 == first_write) cov_two_first_write++;
    if (accept + 1 == second_write) cov_two_second_write++;
    if (accept + 1 > second_write) cov_two_after++;
    race_pin_check(set, name, rows_after[fit], 0);
  endtask

  // fills of one set on consecutive cycles, optionally at the forced level behind a lookup stream
  task automatic race_fill_run(int count, bit forced, int ways, int touches, int pins);
    int set;
    row_t r;
    row_t check;
    int unsigned start;
    int first_fill;
    int result;
    int level_seen = 0;
    string name;

    next_race_set(set);
    race_start(set, first_ids(ways), touches, pins, r);
    name = $sformatf("fill run %0d (set %0d, %0d fills%s)", race_runs, set, count,
                     forced ? ", forced" : "");
    race_runs++;
    wait_quiet();
    start = cycle + 8;
    if (forced) begin
      // misses of another context hold the SRAM, so only forced fills are written
      for (int i = 0; i < 44; i++) begin
        pipe_op_t op = make_lookup(
            2, 38'h0060_0000 + 38'(i << 9) + 38'(JUNK_SET + 8), acc(0, 0, 0), i % 4, i / 4
        );
        op.pred = '0;
        op.pred.idx = 2;
        op.pred.seen_4k = 1'b1;
        send(op);
      end
      for (int k = 0; k < int'(TLB_FILLQ_DEPTH) + 2; k++)
      fill(2, make_entry(
           2,
           38'h0070_0000 + 38'((race_runs * 16 + k) << 9) + 38'(JUNK_SET + k % 8),
           PAGE_4K,
           36'h0_7700_0 + 36'(k)
           ), start + 4 + k);
      start += 4 + TLB_FILLQ_DEPTH + 2;
    end
    for (int k = 0; k < count; k++) begin
      race_ctx[RACE_FILL_ID+2+k] = 0;
      fill(0, race_entry(set, RACE_FILL_ID + 2 + k), start + k);
      r = row_fill(r, RACE_FILL_ID + 2 + k);
    end
    while (cycle < start + count + 2) begin
      if (fill_in.valid && fill_level > level_seen) level_seen = fill_level;
      tick();
    end
    wait_quiet();

    first_fill = fill_cycle_of(race_entry(set, RACE_FILL_ID + 2));
    for (int k = 1; k < count; k++)
      if (fill_cycle_of(race_entry(set, RACE_FILL_ID + 2 + k)) != first_fill + k)
        fail($sformatf("%s: fill %0d not on the cycle after the one before", name, k));

    // every entry found or not as the sequential victim rule says
    race_fill_one(set, RACE_FILL_ID + 1);
    r = row_fill(r, RACE_FILL_ID + 1);
    check = r;
    for (int id = 0; id < RACE_FILL_ID + 2 + count; id++) begin
      if (id >= 4 && id < RACE_FILL_ID + 1) continue;
      race_access(set, id, 0, result);
      if ((result != 0) != (row_way(check, id) >= 0))
        fail($sformatf(
             "%s: entry %0d %s, start with %0d ways and %0d pins",
             name,
             id,
             result ? "found" : "missing",
             ways,
             pins
             ));
      void'(row_access(r, id, 0));
    end
    race_pin_check(set, name, r, 0);

    if (count == 2) cov_fill_pairs++;
    else cov_fill_runs++;
    if (forced && level_seen >= int'(TLB_FILLQ_DEPTH) - 2) cov_forced_runs++;
    if ($test$plusargs("race_trace")) $display("race_trace %s level %0d", name, level_seen);
  endtask

  // the first lookup offset that finds a lone fill places the write
  task automatic race_calibrate();
    int set;
    int first_hit = -1;
    bit last_hit = 0;
    int unsigned seq;
    int unsigned start;
    int result;
    for (int lead = -1; lead <= 7; lead++) begin
      int offset;
      next_race_set(set);
      wait_quiet();
      read_log.delete();
      start = cycle + 8;
      seq   = op_seq + 1;
      fill(0, race_entry(set, 0), start);
      while (cycle < start + lead) tick();
      send(race_op(set, 0, 0));
      wait_quiet();
      fill_lag = fill_cycle_of(race_entry(set, 0)) - int'(start);
      op_lag   = int'(records[seq].accept) - int'(start + lead);
      offset   = int'(records[seq].accept) - fill_cycle_of(race_entry(set, 0));
      result   = race_result(seq);
      if (read_log.size() > 0 && read_lag < 0)
        read_lag = int'(read_log[0]) - int'(records[seq].accept);
      if (result != 0 && first_hit < 0) first_hit = offset;
      if (result == 0 && last_hit)
        fail($sformatf(
             "fill races: lookup %0d cycles after a lone fill missed after an earlier one hit",
             offset
             ));
      last_hit = (result != 0);
    end
    fill_delay = first_hit;
    $display("fill races: a lone fill is found by a lookup accepted %0d cycles later", fill_delay);

    // the second of two fills on consecutive cycles
    first_hit = -1;
    last_hit  = 0;
    for (int lead = -1; lead <= 7; lead++) begin
      int offset;
      next_race_set(set);
      wait_quiet();
      start = cycle + 8;
      seq   = op_seq + 1;
      fill(0, race_entry(set, 0), start);
      fill(0, race_entry(set, 1), start + 1);
      while (cycle < start + 1 + lead) tick();
      send(race_op(set, 1, 0));
      wait_quiet();
      offset = int'(records[seq].accept) - fill_cycle_of(race_entry(set, 1));
      result = race_result(seq);
      if (result != 0 && first_hit < 0) first_hit = offset;
      if (result == 0 && last_hit)
        fail($sformatf(
             "fill races: lookup %0d cycles after a second fill missed after an earlier one hit",
             offset
             ));
      last_hit = (result != 0);
    end
    second_delay = first_hit;
    $display("fill races: the second of two fills is found by a lookup accepted %0d cycles later",
             second_delay);
    if (second_delay < 1 || second_delay > 8)
      fail($sformatf("fill races: second fill seen after %0d cycles", second_delay));
    if (fill_delay < 1 || fill_delay > 6)
      fail($sformatf("fill races: fill seen after %0d cycles", fill_delay));
    if (read_lag < 0) fail("fill races: no SRAM read seen for a lookup");
  endtask

  task automatic test_fill_races();
    race_set = RACE_SETS;
    race_calibrate();

    // hits and pins around the write
    for (int lead = fill_delay - 6; lead <= fill_delay + 1; lead++) begin
      race_run(RACE_TOUCH, 4, 0, 0, lead);
      race_run(RACE_TOUCH, 4, 3, $urandom_range(1), lead);
      race_run(RACE_PIN, 4, 0, 0, lead);
      race_run(RACE_PIN, 4, 2, 1, lead);
      race_run(RACE_PIN, 4, 1, 2, lead);
      race_run(RACE_TOUCH, 3, 2, 0, lead);
    end

    // hits and pins of the way that the fill would take
    hit_victim = 1;
    for (int lead = fill_delay - 3; lead <= fill_delay; lead++) begin
      race_run(RACE_PIN, 4, $urandom_range(3), 0, lead);
      race_run(RACE_PIN, 4, $urandom_range(3), 1, lead);
      race_run(RACE_TOUCH, 4, $urandom_range(3), $urandom_range(1), lead);
    end
    hit_victim = 0;

    // more updates in the victim cycle, where a lost forward looks like an update in the write cycle
    for (int i = 0; i < 24; i++) begin
      hit_victim = i % 3 == 0;
      race_run((i % 2) ? RACE_PIN : RACE_TOUCH, 4, $urandom_range(3), $urandom_range(2),
               fill_delay - 3);
    end
    hit_victim = 0;

    // two updates on consecutive cycles, the first in the victim cycle and the second in the write cycle
    for (int i = 0; i < 24; i++)
      race_two_updates(fill_delay - 5 + i % 6, $urandom_range(3), $urandom_range(2));

    // hits and pins against two fills of the set on consecutive cycles
    for (int lead = fill_delay - 4; lead <= fill_delay + 2; lead++) begin
      race_two(RACE_TOUCH, lead, $urandom_range(3), $urandom_range(1));
      race_two(RACE_PIN, lead, $urandom_range(3), $urandom_range(2));
      race_two(RACE_PIN, lead, $urandom_range(3), 0);
    end

    // invalidations around the write
    for (int lead = -2; lead <= 5; lead++) begin
      race_run(RACE_PROBE, 4, 2, $urandom_range(2), lead);
      race_run(RACE_PROBE, 3, 1, 0, lead);
      race_run(RACE_ALL, 4, 1, 1, lead + 2);
    end
    for (int lead = -1; lead <= 5; lead++) begin
      race_double(lead, $urandom_range(3), 0);
      race_double(lead, $urandom_range(3), $urandom_range(1, 2));
    end
    for (int i = 0; i < 12; i++) race_double(2 + i % 3, $urandom_range(3), i % 3);
    race_run(RACE_SCAN, 4, 1, 2, -1);
    race_run(RACE_SCAN, 4, 2, 1, 0);
    // the scan step of a set cannot be seen, so fills go in early and at random points of the scan
    for (int i = 0; i < 12; i++)
      race_run(RACE_SCAN, 4, 2, 2 - i % 3, (i < 6) ? 1 + 2 * i : $urandom_range(1, 700));
    scan_stream = 1;
    for (int i = 0; i < 8; i++) race_run(RACE_SCAN, 3 + i % 2, 2, 2 - i % 3, 8 + 4 * i);
    scan_stream = 0;

    // fills of one set back to back
    for (int i = 0; i < 6; i++) race_fill_run(2, 0, 3 + i % 2, i % 3, i % 3);
    for (int count = 3; count <= 8; count++) race_fill_run(count, 0, 4, 2, count % 3);
    for (int i = 0; i < 4; i++) race_fill_run(2 + 2 * i, 1, 4, 1, i % 3);
    end_phase_checks("fill races");
  endtask

  task automatic random_fill_races(int unsigned runs);
    race_set = RACE_SETS;
    repeat (runs) begin
      int pick_kind = $urandom_range(99);
      int ways = $urandom_range(3, 4);
      int touches = $urandom_range(3);
      int pins = $urandom_range(2);
      hit_victim = $urandom_range(1);
      if (pick_kind < 20)
        race_run(RACE_TOUCH, ways, touches, pins, fill_delay + $urandom_range(0, 6) - 5);
      else if (pick_kind < 24)
        race_two_updates(fill_delay + $urandom_range(0, 6) - 6, touches, pins);
      else if (pick_kind < 30)
        race_two(pick_kind < 25 ? RACE_TOUCH : RACE_PIN, fill_delay + $urandom_range(0, 7) - 5,
                 touches, pins);
      else if (pick_kind < 55)
        race_run(RACE_PIN, ways, touches, pins, fill_delay + $urandom_range(0, 6) - 5);
      else if (pick_kind < 62) race_double($urandom_range(0, 5), touches, pins);
      else if (pick_kind < 68) race_run(RACE_PROBE, ways, touches, pins, $urandom_range(0, 6) - 1);
      else if (pick_kind < 76) race_run(RACE_ALL, ways, touches, pins, $urandom_range(0, 7) - 1);
      else if (pick_kind < 80) begin
        scan_stream = $urandom_range(1);
        race_run(RACE_SCAN, ways, touches, pins, scan_stream ? $urandom_range(8, 40
                 ) : $urandom_range(1, 100));
        scan_stream = 0;
      end else if (pick_kind < 92) race_fill_run($urandom_range(2, 8), 0, ways, touches, pins);
      else race_fill_run($urandom_range(2, 8), 1, ways, touches, pins);
    end
    hit_victim = 0;
    end_phase_checks("random fill races");
  endtask

  task automatic report_fill_races();
    string names[$];
    int unsigned counts[$];
    names = '{
        "touch two before the write",
        "touch in the victim cycle",
        "touch in the write cycle",
        "touch that moves the write",
        "touch after the write",
        "pin two before the write",
        "pin in the victim cycle",
        "pin in the write cycle",
        "pin that moves the write",
        "pin after the write",
        "refused pin",
        "pin freed by a scan clear",
        "probe clear taken by the fill",
        "probe clear in the victim cycle",
        "fill dropped by a probe",
        "scan clear taken by the fill",
        "scan clear behind the fill",
        "fill dropped by a scan",
        "fill kept after invalidate-all",
        "fill dropped by invalidate-all",
        "fill pairs",
        "fill runs",
        "forced fill runs",
        "races decided by one order",
        "two probes, victim and write cycles",
        "two probes, two cycles before the write",
        "two probes, lost forward ruled out",
        "pin of the victim way in the write cycle",
        "update in the first of two writes",
        "update in the second of two writes",
        "update after two writes",
        "victim-cycle update unlike a merge",
        "updates in the victim and write cycles"
    };
    counts = '{
        cov_touch[0],
        cov_touch[1],
        cov_touch[2],
        cov_touch[3],
        cov_touch[4],
        cov_pin[0],
        cov_pin[1],
        cov_pin[2],
        cov_pin[3],
        cov_pin[4],
        cov_pin_refused,
        cov_pin_count_freed,
        cov_probe_before,
        cov_probe_victim_cycle,
        cov_probe_dropped,
        cov_scan_taken,
        cov_scan_missed,
        cov_scan_dropped,
        cov_all_kept,
        cov_all_dropped,
        cov_fill_pairs,
        cov_fill_runs,
        cov_forced_runs,
        cov_decisive,
        cov_double_victim,
        cov_double_early,
        cov_double_decisive,
        cov_pin_victim_write,
        cov_two_first_write,
        cov_two_second_write,
        cov_two_after,
        cov_victim_decisive,
        cov_held_and_merged
    };
    $display("fill races: %0d runs, %0d racing fills dropped by a full queue during a scan",
             race_runs, cov_scan_full);
    $display("fill races: PINs in the write cycle taken as the earlier write %0d, as a merge %0d",
             pins_as_earlier, pins_in_write);
    foreach (names[i]) begin
      $display("fill races: %-34s %0d", names[i], counts[i]);
      if (counts[i] == 0) fail($sformatf("fill races: never reached: %s", names[i]));
    end
  endtask

  task automatic run_random(int unsigned ops, bit with_reset);
    int unsigned which;
    int unsigned issued = 0;
    int unsigned reset_cycle;
    walker_fills = 1;
    op_gap_pct = 20;
    rsp_ready_pct = 70;
    while (issued < ops) begin
      if (op_queue.size() < 4) begin
        int ci = $urandom_range(4);
        int roll = $urandom_range(99);
        pipe_op_t op;
        // keep the tags of open ops unique
        int port = $urandom_range(3);
        int slot = $urandom_range(15);
        bit pin = (roll >= 90 && roll < 93);
        bit write;
        xreq_t probe = '0;
        probe.port = PORT_W'(port);
        probe.pin = pin;
        probe.req.slot = MB_IDX_W'(slot);
        if (find_open(
                probe
            ) >= 0 || (op_in.valid && op_in.data.kind == POP_REQ &&
                       op_in.data.req.port == probe.port && op_in.data.req.pin == probe.pin &&
                       op_in.data.req.req.slot == probe.req.slot)) begin
          tick();
          continue;
        end
        begin
          bit busy_tag = 0;
          foreach (op_queue[i])
          if (op_queue[i].op.req.port == port && op_queue[i].op.req.req.slot == slot &&
                op_queue[i].op.req.pin == pin)
            busy_tag = 1;
          if (busy_tag) begin
            tick();
            continue;
          end
        end
        write = ($urandom_range(3) == 0);
        op = make_lookup(
            ci,
            random_vpn(),
            acc(
                write, !write && ($urandom_range(7) == 0), $urandom_range(1)
            ),
            port,
            slot,
            pin
        );
        op.stale = ($urandom_range(19) == 0);
        if (roll >= 93) begin
          bit use_inval = (roll >= 96);
          if (use_inval) begin
            inval_t iv;
            which = pick(5);
            case (which)
              0:
              iv = make_inval(INV_VA, 1, $urandom_range(10, 11), $urandom_range(1), random_vpn());
              1: iv = make_inval(INV_GPA, 2, 0, 0, random_vpn());
              2: iv = make_inval(INV_ASID, 1, $urandom_range(10, 11), 1, 0);
              3: iv = make_inval(INV_VMID, $urandom_range(1, 4), 0, 0, 0);
              4: iv = make_inval(INV_CTX, 0, 0, 0, 0);
              default: iv = make_inval(INV_VA, 3, 12, 0, random_vpn());
            endcase
            if ($urandom_range(30) == 0) iv = make_inval(INV_ALL, 0, 0, 0, 0);
            send_inval(iv);
            issued++;
            continue;
          end
          op = make_lookup(5, random_vpn(), acc(0, 0, 0), port, slot, 0);
          op.resolved = 1;
          which = pick(3);
          case (which)
            0: begin
              op.status = XS_OK;
            end
            1: begin
              op.status = XS_FAULT;
              op.cause  = CAUSE_GUEST_PAGE_FAULT;
            end
            2: begin
              op.status = XS_FAULT;
              op.cause  = CAUSE_S1_PAGE_FAULT;
            end
            default: op.status = XS_TERMINATE;
          endcase
          send(op);
        end else begin
          send(op, 1);
        end
        issued++;
        if (with_reset && issued == ops / 2) begin
          tick($urandom_range(1, 5));
          rst_n <= 0;
          reset_cycle = cycle + 1;
          tick(3);
          check_updates("random before reset", reset_cycle);
          model_reset();
          rst_n <= 1;
          tick(1);
          if (rsp_out.valid || walk_out.valid || credit_out.valid || inval_out.valid)
            fail("outputs active in the cycle after reset");
        end
      end
      tick();
    end
    walker_fills = 0;
    end_phase_checks("random");
    op_gap_pct = 0;
    rsp_ready_pct = 100;
  endtask

  initial begin
    ctxs[0] = make_ctx(MODE_S1, 1, 10, 0);
    ctxs[1] = make_ctx(MODE_S1, 1, 11, 1);
    ctxs[2] = make_ctx(MODE_S2, 2, 0, 0);
    ctxs[3] = make_ctx(MODE_NESTED, 3, 12, 0);
    ctxs[4] = make_ctx(MODE_S1, 4, 10, 0);
    ctxs[5] = make_ctx(MODE_BYPASS, 5, 0, 0);
    ctxs[6] = make_ctx(MODE_S1, 1, 10, 0);
    ctxs[7] = make_ctx(MODE_S1, 6, 1, 0);
    ctxs[5].suppress = 1;
    model_reset();
    rst_n = 0;
    tick(5);
    rst_n <= 1;
    tick(2);
    if (busy || rsp_out.valid || sync.inval_busy) fail("unit not idle after reset");

    test_sizes_and_probes();
    test_update_port();
    test_fill_runs();
    test_pinning();
    test_fill_queue();
    test_invalidation();
    test_plru();
    test_fill_races();
    random_fill_races(60);
    run_random(3000, 1);
    run_random(3000, 0);

    $display("main TLB: %0d hits, %0d walks, %0d fills, %0d invalidations, %0d pin hits",
             stat_hits, stat_walks, stat_fills, stat_invals, stat_pins);
    $display(
        "main TLB: %0d predictor updates, %0d beside a sticky update of their own context, %0d beside one of another",
        stat_pred_updates, stat_lanes_same_idx, stat_lanes_other_idx);
    $display(
        "main TLB: %0d second-probe hits placed within a range of cycles, %0d optional hits without an update",
        stat_loose_hits, stat_optional_hits);
    report_fill_races();
    $display("main TLB: PIN fills %0d pinned, %0d at the limit, %0d dropped, %0d write misses named a copy",
             stat_pin_fills[PIN_FILL_PINNED], stat_pin_fills[PIN_FILL_LIMIT],
             stat_pin_fills[PIN_FILL_DROPPED], stat_hints);
    if (stat_pin_fills[PIN_FILL_PINNED] == 0) fail("no PIN completed from its fill");
    if (errors == 0) $display("PASS");
    else $display("FAIL %0d errors", errors);
    $finish;
  end

endmodule
