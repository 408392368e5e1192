module lgn_main_tlb
  import lgn_pkg::*;
  import lgn_main_tlb_pkg::*;
#(
    parameter int unsigned TLB_SETS        = lgn_pkg::TLB_SETS,
    parameter int unsigned SP_ENTRIES      = lgn_pkg::SP_ENTRIES,
    parameter int unsigned TLB_FILLQ_DEPTH = lgn_pkg::TLB_FILLQ_DEPTH
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
           lgn_stream_if.sink     op_in,
           lgn_stream_if.source   rsp_out,
           lgn_flow_if.source     walk_out,
           lgn_flow_if.sink       fill_in,
           lgn_flow_if.source     pin_fill,
           lgn_flow_if.source     credit_out,
           lgn_flow_if.source     pred_out,
           lgn_flow_if.source     inval_out,
           lgn_sync_status_if.tlb sync,
           lgn_perf_if.tlb        perf,
    output logic                  busy_o
);

  localparam int unsigned TLB_SET_W = $clog2(TLB_SETS);
  localparam int unsigned SP_COUNT_W = $clog2(SP_ENTRIES + 1);
  localparam int unsigned FILL_COUNT_W = $clog2(TLB_FILLQ_DEPTH + 3);

  // a reduced superpage array pins at most half of its entries, so a fill always finds a victim
  localparam int unsigned SP_HALF = SP_ENTRIES / 2;
  localparam int unsigned SP_PIN_LIMIT = (SP_HALF < SP_PIN_MAX) ? SP_HALF : SP_PIN_MAX;

  // unit sizes are never above the package values, whose widths the shared formats keep
  if (TLB_SETS < 2 || TLB_SETS > lgn_pkg::TLB_SETS || (TLB_SETS & (TLB_SETS - 1)) != 0)
  begin : g_bad_sets
    $error(
        "lgn_main_tlb: TLB_SETS %0d is not a power of two from 2 to %0d",
        TLB_SETS,
        lgn_pkg::TLB_SETS
    );
  end
  if (SP_ENTRIES < 4 || SP_ENTRIES > lgn_pkg::SP_ENTRIES) begin : g_bad_superpages
    $error("lgn_main_tlb: SP_ENTRIES %0d is not from 4 to %0d", SP_ENTRIES, lgn_pkg::SP_ENTRIES);
  end
  if (TLB_FILLQ_DEPTH < 2 || TLB_FILLQ_DEPTH > lgn_pkg::TLB_FILLQ_DEPTH) begin : g_bad_fill_queue
    $error(
        "lgn_main_tlb: TLB_FILLQ_DEPTH %0d is not from 2 to %0d",
        TLB_FILLQ_DEPTH,
        lgn_pkg::TLB_FILLQ_DEPTH
    );
  end

  typedef logic [TLB_SET_W-1:0] set_idx_t;

  // fill queue slot, the set found on arrival and the way named by a write's lookup
  typedef struct packed {
    set_idx_t set;
    tlb_entry_t entry;
    logic pin;
    logic replace;
    logic [TLB_WAY_W-1:0] replace_way;
    logic replace_pinned;
  } fill_slot_t;

  // incoming op
  pipe_op_t in_op;
  logic in_inval;
  logic in_lookup;
  logic in_probe;
  logic in_second;
  page_size_e in_size;
  set_idx_t in_set;

  assign in_op = op_in.data;
  assign in_inval = (in_op.kind == POP_INVAL);
  assign in_lookup = (in_op.kind == POP_REQ) && !in_op.resolved;

  // probe plan from the predictor and the sticky size bits; while any way is pinned both sizes are
  // probed, because a pinned entry must be found by a context loaded after it was pinned
  logic any_pinned;
  logic probe_4k;
  logic probe_2m;

  assign probe_4k = in_op.pred.seen_4k || any_pinned;
  assign probe_2m = in_op.pred.seen_2m || any_pinned;

  always_comb begin
    in_probe  = in_lookup && (probe_4k || probe_2m);
    in_second = in_lookup && probe_4k && probe_2m;
    if (probe_4k && probe_2m) begin
      in_size = in_op.pred.first_2m ? PAGE_2M : PAGE_4K;
    end else begin
      in_size = probe_2m ? PAGE_2M : PAGE_4K;
    end
  end

  assign in_set = TLB_SET_W'(set_index(in_op.req.req.vpn[$bits(index_vpn_t)-1:0], in_size));

  // compare stage, second-probe slots and queues
  logic s4_valid_q;
  pipe_op_t s4_op_q;
  logic s4_read_q;
  page_size_e s4_size_q;
  logic s4_second_q;
  logic s4_more_q;
  set_idx_t s4_set_q;
  tlb_replace_t s4_replace_q;
  logic s4_pin;

  assign s4_pin = s4_op_q.req.pin;

  logic [PROBE_SLOTS-1:0] probe_valid_q;
  pipe_op_t probe_op_q[PROBE_SLOTS];
  page_size_e probe_size_q[PROBE_SLOTS];
  tlb_replace_t probe_replace_q[PROBE_SLOTS];
  set_idx_t probe_set;

  logic rsp_empty;
  logic rsp_full;
  logic [RSP_COUNT_W-1:0] rsp_count;
  logic fill_empty;
  logic [FILL_COUNT_W-1:0] fill_count;
  logic fill_pin_queued;
  logic fill_pin_lost;
  logic set_fill_pinned;
  logic fill_filtered;
  fill_slot_t fill_head;
  set_idx_t fill_set;
  set_idx_t fill_next_set;

  logic inval_now;
  logic inval_busy;
  logic inval_done;
  logic step_request;
  logic step_forced;
  set_idx_t step_set;
  logic filter;
  inval_key_t filter_key;
  inval_key_t s4_inval_key;

  assign inval_now = s4_valid_q && (s4_op_q.kind == POP_INVAL);
  assign probe_set = TLB_SET_W'(set_index(
      probe_op_q[0].req.req.vpn[$bits(index_vpn_t)-1:0], probe_size_q[0]
  ));
  assign fill_set = fill_head.set;

  // array slot, one user a cycle
  logic fill_due;
  logic fill_forced;
  logic scan_forced;
  logic s4_request;
  logic probe_go;
  logic op_fire;
  logic op_read;
  logic scan_go;
  logic fill_go;
  logic array_read;
  set_idx_t array_read_set;

  // a fill is forced with one free entry left, so a due scan step can win and the fill that
  // arrives meanwhile still has room
  assign fill_due = (fill_count >= FILL_COUNT_W'(TLB_FILLQ_DEPTH - 1)) && !inval_now;
  assign scan_forced = step_forced;
  assign fill_forced = fill_due && !scan_forced;
  assign probe_go = probe_valid_q[0] && !fill_due && !scan_forced && !rsp_full;

  // an invalidation waits until the request ahead of it has left the compare stage and its
  // response has left the buffer, so no answer of an earlier request is still held when it passes
  assign s4_request = s4_valid_q && (s4_op_q.kind == POP_REQ);
  logic op_open;
  logic op_select;

  assign op_open = (rsp_count == '0) && !probe_valid_q[0] && !fill_due && !scan_forced &&
      !(in_inval && (inval_busy || s4_request));
  // The handshake is closed in reset, but the stages take an operation by op_open alone, so that
  // rst_ni, which arrives late through its port delay, stays off the SRAM and fill choice. An
  // operation taken in reset changes only flops that the reset clears or that are read later.
  assign op_in.ready = rst_ni && op_open;
  assign op_fire = op_in.valid && op_open;
  assign op_read = op_fire && in_probe;

  // The read set is selected without the reset term of the ready, because the reset input arrives
  // late and the set goes on through the 512-way state select. In reset the set read is unused.
  assign op_select = op_in.valid && op_open && in_probe;

  assign scan_go = step_request && !fill_forced && !probe_go && !op_read;
  // a fill in a free slot waits while a PIN compares in its set, so the PIN never loses its way
  logic fill_hold;

  assign fill_hold = s4_valid_q && s4_pin && s4_read_q && (fill_set == s4_set_q);
  assign fill_go = !fill_empty && !inval_now &&
      (fill_forced || (!fill_hold && !(probe_go || op_read || scan_go)));

  assign array_read = probe_go || op_read || scan_go;
  always_comb begin
    if (probe_go) begin
      array_read_set = probe_set;
    end else if (op_select) begin
      array_read_set = in_set;
    end else begin
      array_read_set = step_set;
    end
  end

  // set-associative array
  tlb_entry_t [TLB_WAYS-1:0] way_data;
  logic [TLB_WAYS-1:0] way_valid;
  logic [TLB_WAYS-1:0] way_pinned;
  logic scan_compare;
  set_idx_t unused_scan_compare_set;
  logic [TLB_WAYS-1:0] scan_clear;
  logic set_touch;
  logic set_pin;
  logic [TLB_WAY_W-1:0] set_way;
  logic clear_all;

  assign clear_all = inval_now && (s4_op_q.inval.scope == INV_ALL);

  // the compare stage and the scan compare both look at the set read in the cycle before
  lgn_main_tlb_sets #(
      .TLB_SETS(TLB_SETS)
  ) u_sets (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .read_i          (array_read),
      .read_set_i      (array_read_set),
      .read_data_o     (way_data),
      .read_valid_o    (way_valid),
      .read_pinned_o   (way_pinned),
      .fill_i          (fill_go),
      .fill_set_i      (fill_set),
      .fill_entry_i    (fill_head.entry),
      .fill_pin_i      (fill_head.pin && !fill_filtered),
      .replace_i       (fill_head.replace),
      .replace_way_i   (fill_head.replace_way),
      .replace_pinned_i(fill_head.replace_pinned),
      .fill_pinned_o   (set_fill_pinned),
      .head_valid_i    (!fill_empty),
      .next_set_i      (fill_next_set),
      .touch_i         (set_touch),
      .touch_way_i     (set_way),
      .pin_i           (set_pin),
      .pin_way_i       (set_way),
      .clear_i         (scan_compare),
      .clear_ways_i    (scan_clear),
      .clear_all_i     (clear_all),
      .any_pinned_o    (any_pinned)
  );

  // compare stage
  lookup_key_t s4_key;
  logic s4_lookup;
  logic [TLB_WAYS-1:0] way_hit;
  tlb_entry_t set_entry;
  logic set_ok;

  logic sp_hit_ok;
  logic sp_ok;
  tlb_entry_t sp_entry;
  logic sp_pinned;
  logic [SP_COUNT_W-1:0] sp_pinned_count;
  logic sp_fill;
  logic sp_pin;

  assign s4_key = '{
          kind: mode_kind(s4_op_q.ctx.mode),
          vmid: s4_op_q.ctx.vmid,
          asid: s4_op_q.ctx.asid,
          vpn: s4_op_q.req.req.vpn[TAG_VPN_W-1:0]
      };
  assign s4_inval_key = '{
          scope: s4_op_q.inval.scope,
          asid_valid: s4_op_q.inval.asid_valid,
          vmid: s4_op_q.inval.vmid,
          asid: s4_op_q.inval.asid,
          vpn: s4_op_q.inval.vpn
      };
  assign s4_lookup = s4_valid_q && (s4_op_q.kind == POP_REQ) && !s4_op_q.resolved;

  // entries that the active invalidation covers are misses
  entry_tag_t way_tag[TLB_WAYS];

  always_comb begin
    for (int w = 0; w < TLB_WAYS; w++) begin
      way_tag[w] = '{
          kind: way_data[w].kind,
          vmid: way_data[w].vmid,
          asid: way_data[w].asid,
          is_global: way_data[w].is_global,
          size: way_data[w].size,
          vpn: way_data[w].vpn
      };
      way_hit[w] = s4_read_q && way_valid[w] && entry_match(way_tag[w], s4_key) &&
          !(filter && inval_match(way_tag[w], way_data[w].s1_size, filter_key));
    end
  end

  // the lowest matching way that allows the access, so an entry refilled with D set wins
  logic [TLB_WAYS-1:0] way_ok;

  always_comb begin
    for (int w = 0; w < TLB_WAYS; w++) begin
      way_ok[w] = way_hit[w] && perm_ok(
        way_data[w].perm,
        way_data[w].dirty,
        way_data[w].kind,
        s4_op_q.req.req.access,
        s4_op_q.ctx.sum
      );
    end
  end

  assign set_ok = |way_ok;
  assign set_way = lowest_way(way_ok);
  assign set_entry = way_data[set_way];
  assign sp_ok = !s4_second_q && sp_hit_ok;

  // pin answer
  logic pin_clash;
  logic hit;
  logic pin_already;
  logic pin_limit;
  logic [WAY_COUNT_W-1:0] way_pinned_count;
  tlb_entry_t hit_entry;
  logic to_probe;
  logic to_walk;

  always_comb begin
    way_pinned_count = '0;
    for (int w = 0; w < TLB_WAYS; w++) begin
      way_pinned_count = way_pinned_count + WAY_COUNT_W'(way_pinned[w]);
    end
  end

  // A forced fill into the set of a PIN that would pin a way may take that way, so the PIN walks
  // instead and its own fill pins the page. A PIN that changes no pin bit answers at once.
  assign pin_clash = s4_pin && set_ok && !pin_already && !pin_limit && fill_forced &&
      (fill_set == s4_set_q);

  assign hit = s4_lookup && (set_ok || sp_ok) && !pin_clash;
  assign hit_entry = set_ok ? set_entry : sp_entry;
  assign to_probe = s4_lookup && !hit && s4_more_q;
  assign to_walk = s4_lookup && !hit && !s4_more_q;

  always_comb begin
    if (set_ok) begin
      pin_already = way_pinned[set_way];
      pin_limit   = !pin_already && (way_pinned_count >= WAY_COUNT_W'(TLB_PIN_WAYS_MAX));
    end else begin
      pin_already = sp_pinned;
      pin_limit   = !pin_already && (sp_pinned_count >= SP_COUNT_W'(SP_PIN_LIMIT));
    end
  end

  assign set_touch = hit && set_ok;
  assign set_pin = hit && set_ok && s4_pin && !pin_already && !pin_limit;
  assign sp_pin = hit && !set_ok && s4_pin && !pin_already && !pin_limit;

  // clean copy that a write's miss names, so its fill overwrites it; the one found by the first
  // probe waits in the second-probe slot
  logic [TLB_WAYS-1:0] way_clean;
  logic [TLB_WAY_W-1:0] clean_way;
  logic sp_clean;
  logic [TLB_REPLACE_IDX_W-1:0] sp_clean_index;
  logic sp_clean_pinned;
  tlb_replace_t s4_replace;

  always_comb begin
    for (int w = 0; w < TLB_WAYS; w++) begin
      way_clean[w] = way_hit[w] && s4_op_q.req.req.access.write && !way_data[w].dirty && perm_ok(
          way_data[w].perm, 1'b1, way_data[w].kind, s4_op_q.req.req.access, s4_op_q.ctx.sum);
    end
  end

  assign clean_way = lowest_way(way_clean);

  always_comb begin
    s4_replace = s4_replace_q;
    if (|way_clean) begin
      s4_replace = '{
          valid: 1'b1,
          superpage: 1'b0,
          index: set_replace_index(way_data[clean_way].size == PAGE_2M, clean_way),
          pinned: way_pinned[clean_way]
      };
    end else if (sp_clean && !s4_second_q) begin
      s4_replace = '{
          valid: 1'b1,
          superpage: 1'b1,
          index: sp_clean_index,
          pinned: sp_clean_pinned
      };
    end
  end

  // superpage array
  tlb_fill_t fill_data;
  logic fill_arrive;
  logic fill_small;
  logic sp_written;
  logic sp_fill_pinned;

  assign fill_data = fill_in.data;
  assign fill_arrive = fill_in.valid && !inval_now;
  assign fill_small = (fill_data.entry.size == PAGE_4K) || (fill_data.entry.size == PAGE_2M);
  assign sp_fill = fill_arrive && !fill_small;

  lgn_main_tlb_superpage #(
      .SP_ENTRIES  (SP_ENTRIES),
      .SP_PIN_LIMIT(SP_PIN_LIMIT)
  ) u_superpage (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .key_i           (s4_key),
      .access_i        (s4_op_q.req.req.access),
      .sum_i           (s4_op_q.ctx.sum),
      .hit_ok_o        (sp_hit_ok),
      .hit_entry_o     (sp_entry),
      .hit_pinned_o    (sp_pinned),
      .pinned_count_o  (sp_pinned_count),
      .clean_o         (sp_clean),
      .clean_index_o   (sp_clean_index),
      .clean_pinned_o  (sp_clean_pinned),
      .pin_i           (sp_pin),
      .fill_i          (sp_fill),
      .fill_entry_i    (fill_data.entry),
      .fill_pin_i      (fill_data.pin),
      .replace_i       (fill_data.replace.valid && fill_data.replace.superpage),
      .replace_index_i (fill_data.replace.index),
      .replace_pinned_i(fill_data.replace.valid && fill_data.replace.pinned),
      .protect_i       (s4_lookup && s4_pin),
      .fill_written_o  (sp_written),
      .fill_pinned_o   (sp_fill_pinned),
      .inval_i         (inval_now),
      .inval_key_i     (s4_inval_key)
  );

  // responses
  crsp_t s4_rsp;
  logic  s4_rsp_valid;
  logic  s4_fault_walker_cause;

  assign s4_fault_walker_cause = (s4_op_q.cause == CAUSE_S1_PAGE_FAULT) ||
      (s4_op_q.cause == CAUSE_GUEST_PAGE_FAULT) || (s4_op_q.cause == CAUSE_ACCESS_FAULT);

  always_comb begin
    s4_rsp = '0;
    s4_rsp.req = s4_op_q.req;
    s4_rsp.stale = s4_op_q.stale;
    s4_rsp.pin_done = s4_pin;
    if (s4_op_q.kind == POP_INVAL) begin
      s4_rsp.kind = CRSP_INVAL;
      s4_rsp.stale = 1'b0;
      s4_rsp.pin_done = 1'b0;
      s4_rsp.inval = s4_op_q.inval;
    end else if (s4_op_q.resolved) begin
      s4_rsp.kind = CRSP_XLATE;
      s4_rsp.status = s4_op_q.status;
      s4_rsp.cause = s4_op_q.cause;
      s4_rsp.ctx_pide = s4_op_q.ctx.pide;
      s4_rsp.ctx_pre = s4_op_q.ctx.pre;
      s4_rsp.ctx_stall = s4_fault_walker_cause && s4_op_q.ctx.stall;
      s4_rsp.ctx_suppress = s4_op_q.ctx.suppress;
      if (s4_op_q.status == XS_OK) begin
        s4_rsp.entry.kind = KIND_BYPASS;
        s4_rsp.entry.vpn = s4_op_q.req.req.vpn[TAG_VPN_W-1:0];
        s4_rsp.entry.ppn = s4_op_q.req.req.vpn[PPN_W-1:0];
        s4_rsp.entry.size = PAGE_512G;
        s4_rsp.entry.s1_size = PAGE_512G;
        s4_rsp.entry.perm = '1;
        s4_rsp.entry.dirty = 1'b1;
      end
      if (s4_op_q.cause == CAUSE_GUEST_PAGE_FAULT) begin
        s4_rsp.gppn = s4_op_q.req.req.vpn;
      end
    end else begin
      s4_rsp.kind = CRSP_XLATE;
      s4_rsp.status = (s4_pin && pin_limit) ? XS_PIN_LIMIT : XS_OK;
      s4_rsp.entry = hit_entry;
      s4_rsp.ctx_pide = s4_op_q.ctx.pide;
      s4_rsp.ctx_pre = s4_op_q.ctx.pre;
    end
  end

  assign s4_rsp_valid = s4_valid_q && ((s4_op_q.kind == POP_INVAL) || s4_op_q.resolved || hit);

  // response buffer, used only while the router holds off
  crsp_t rsp_head;
  logic rsp_push;
  logic rsp_pop;
  logic [RSP_COUNT_W-1:0] rsp_stale_q;

  assign rsp_push = s4_rsp_valid && (!rsp_empty || !rsp_out.ready);
  assign rsp_pop  = !rsp_empty && rsp_out.ready;

  lgn_fifo #(
      .DEPTH(RSP_BUF_DEPTH),
      .T    (crsp_t)
  ) u_rsp_buf (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .push_i     (rsp_push),
      .push_data_i(s4_rsp),
      .full_o     (rsp_full),
      .pop_i      (rsp_pop),
      .pop_data_o (rsp_head),
      .empty_o    (rsp_empty),
      .count_o    (rsp_count)
  );

  crsp_t rsp_data;

  assign rsp_data = rsp_empty ? s4_rsp : rsp_head;
  assign rsp_out.valid = !rsp_empty || s4_rsp_valid;
  assign rsp_out.data = rsp_data;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rsp_stale_q <= '0;
    end else begin
      rsp_stale_q <= rsp_stale_q + RSP_COUNT_W'(rsp_push && s4_rsp.stale) -
          RSP_COUNT_W'(rsp_pop && rsp_head.stale);
    end
  end

  // walker requests, credits, invalidation strobe
  walk_req_t walk_data;
  credit_t   credit_data;

  always_comb begin
    walk_data = '0;
    walk_data.req = s4_op_q.req;
    walk_data.ctx = s4_op_q.ctx;
    walk_data.ctx_idx = s4_op_q.pred.idx;
    walk_data.stale = s4_op_q.stale;
    walk_data.replace = (set_ok || sp_ok) ? '0 : s4_replace;
  end

  assign walk_out.valid = to_walk;
  assign walk_out.data = walk_data;

  assign credit_data.port = s4_op_q.req.port;
  assign credit_data.page_req = s4_op_q.req.page_req;
  assign credit_out.valid = s4_valid_q && (s4_op_q.kind == POP_REQ) && !s4_pin &&
      (s4_op_q.resolved || hit || to_walk);
  assign credit_out.data = credit_data;

  assign inval_out.valid = inval_now;
  assign inval_out.data = s4_op_q.inval;

  // stage register
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
    end else begin
      s4_valid_q <= probe_go || op_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (probe_go) begin
      s4_op_q <= probe_op_q[0];
      s4_read_q <= 1'b1;
      s4_size_q <= probe_size_q[0];
      s4_second_q <= 1'b1;
      s4_more_q <= 1'b0;
      s4_set_q <= probe_set;
      s4_replace_q <= probe_replace_q[0];
    end else if (op_fire) begin
      s4_op_q <= in_op;
      s4_read_q <= in_probe;
      s4_size_q <= in_size;
      s4_second_q <= 1'b0;
      s4_more_q <= in_second;
      s4_set_q <= in_set;
      s4_replace_q <= '0;
    end
  end

  // second probes wait here
  logic [PROBE_SLOTS-1:0] probe_valid_next;
  pipe_op_t probe_op_next[PROBE_SLOTS];
  page_size_e probe_size_next[PROBE_SLOTS];
  tlb_replace_t probe_replace_next[PROBE_SLOTS];
  page_size_e other_size;

  assign other_size = (s4_size_q == PAGE_4K) ? PAGE_2M : PAGE_4K;

  always_comb begin
    probe_valid_next = probe_valid_q;
    probe_op_next = probe_op_q;
    probe_size_next = probe_size_q;
    probe_replace_next = probe_replace_q;
    if (probe_go) begin
      probe_valid_next[0] = probe_valid_next[1];
      probe_op_next[0] = probe_op_next[1];
      probe_size_next[0] = probe_size_next[1];
      probe_replace_next[0] = probe_replace_next[1];
      probe_valid_next[1] = 1'b0;
    end
    if (to_probe) begin
      if (!probe_valid_next[0]) begin
        probe_valid_next[0] = 1'b1;
        probe_op_next[0] = s4_op_q;
        probe_size_next[0] = other_size;
        probe_replace_next[0] = s4_replace;
      end else begin
        probe_valid_next[1] = 1'b1;
        probe_op_next[1] = s4_op_q;
        probe_size_next[1] = other_size;
        probe_replace_next[1] = s4_replace;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      probe_valid_q <= '0;
    end else begin
      probe_valid_q <= probe_valid_next;
    end
  end

  always_ff @(posedge clk_i) begin
    probe_op_q <= probe_op_next;
    probe_size_q <= probe_size_next;
    probe_replace_q <= probe_replace_next;
  end

  // fill queue
  logic split_q;
  fill_slot_t fill_slot;

  assign fill_slot.set = TLB_SET_W'(set_index(
      fill_data.entry.vpn[$bits(index_vpn_t)-1:0], fill_data.entry.size
  ));
  assign fill_slot.entry = fill_data.entry;
  assign fill_slot.pin = fill_data.pin;
  assign fill_slot.replace = fill_data.replace.valid && !fill_data.replace.superpage &&
      (fill_data.replace.index >> (REPLACE_2M_BIT + 1)) == '0 &&
      (fill_data.replace.index[REPLACE_2M_BIT] == (fill_data.entry.size == PAGE_2M));
  assign fill_slot.replace_way = fill_data.replace.index[TLB_WAY_W-1:0];
  assign fill_slot.replace_pinned = fill_data.replace.valid && fill_data.replace.pinned;

  lgn_main_tlb_fill_queue #(
      .TLB_FILLQ_DEPTH(TLB_FILLQ_DEPTH),
      .T              (fill_slot_t),
      .SET_W          (TLB_SET_W)
  ) u_fill_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (inval_now),
      .arrive_i    (fill_arrive && fill_small),
      .pin_i       (fill_data.pin),
      .slot_i      (fill_slot),
      .slot_set_i  (fill_slot.set),
      .pop_i       (fill_go),
      .head_pin_i  (fill_head.pin),
      .head_o      (fill_head),
      .empty_o     (fill_empty),
      .count_o     (fill_count),
      .next_set_o  (fill_next_set),
      .pin_queued_o(fill_pin_queued),
      .pin_lost_o  (fill_pin_lost)
  );

  // A fill that the active invalidation covers may still be cleared by its scan, so a PIN fill
  // among them pins nothing and is reported dropped, and the command queue sends the PIN again.
  entry_tag_t fill_head_tag;

  assign fill_head_tag = '{
          kind: fill_head.entry.kind,
          vmid: fill_head.entry.vmid,
          asid: fill_head.entry.asid,
          is_global: fill_head.entry.is_global,
          size: fill_head.entry.size,
          vpn: fill_head.entry.vpn
      };
  assign fill_filtered = filter && inval_match(fill_head_tag, fill_head.entry.s1_size, filter_key);

  lgn_main_tlb_pin_report u_pin_report (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .drop_arrive_i (inval_now && fill_in.valid && fill_data.pin),
      .drop_queued_i (inval_now && fill_pin_queued),
      .set_written_i (fill_go && fill_head.pin),
      .set_filtered_i(fill_filtered),
      .set_pinned_i  (set_fill_pinned),
      .sp_arrive_i   (sp_fill && fill_data.pin),
      .sp_written_i  (sp_written),
      .sp_pinned_i   (sp_fill_pinned),
      .lost_i        (fill_pin_lost),
      .pin_fill      (pin_fill)
  );

  // split nested entries since the last full clear
  logic fill_split;

  assign fill_split = (fill_head.entry.kind == KIND_NESTED) &&
      (fill_head.entry.s1_size > fill_head.entry.size);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_all) begin
      split_q <= 1'b0;
    end else if (fill_go && fill_split) begin
      split_q <= 1'b1;
    end
  end

  // invalidation filter and scan
  logic marker_done;

  assign marker_done = rsp_out.valid && rsp_out.ready && (rsp_data.kind == CRSP_INVAL);

  lgn_main_tlb_inval #(
      .TLB_SETS(TLB_SETS)
  ) u_inval (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .accept_i       (op_fire && in_inval),
      .start_i        (inval_now),
      .start_key_i    (s4_inval_key),
      .split_i        (split_q),
      .marker_done_i  (marker_done),
      .filter_o       (filter),
      .filter_key_o   (filter_key),
      .step_request_o (step_request),
      .step_forced_o  (step_forced),
      .step_set_o     (step_set),
      .step_grant_i   (scan_go),
      .compare_o      (scan_compare),
      .compare_set_o  (unused_scan_compare_set),
      .compare_data_i (way_data),
      .compare_valid_i(way_valid),
      .clear_ways_o   (scan_clear),
      .busy_o         (inval_busy),
      .done_o         (inval_done)
  );

  // size predictor updates
  logic sticky_new;
  logic predictor_new;

  // a dropped fill still sets its size's bit, because the walk after its next miss fills the page
  assign sticky_new = fill_arrive && fill_small;
  // a stale request may name an entry since loaded for another context, so its hit moves nothing
  assign predictor_new = hit && s4_second_q && !s4_op_q.stale;

  lgn_main_tlb_update u_update (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .sticky_i       (sticky_new),
      .sticky_idx_i   (fill_data.ctx_idx),
      .sticky_size_i  (fill_data.entry.size),
      .predictor_i    (predictor_new),
      .predictor_idx_i(s4_op_q.pred.idx),
      .predictor_2m_i (s4_size_q == PAGE_2M),
      .pred_out       (pred_out)
  );

  // status
  logic [PROBE_SLOTS-1:0] probe_stale;

  always_comb begin
    for (int i = 0; i < PROBE_SLOTS; i++) begin
      probe_stale[i] = probe_valid_q[i] && probe_op_q[i].stale;
    end
  end

  assign sync.inval_busy = inval_busy;
  assign sync.inval_done = inval_done;
  assign sync.tlb_stale = (s4_valid_q && (s4_op_q.kind == POP_REQ) && s4_op_q.stale) ||
      (|probe_stale) || (rsp_stale_q != '0);

  assign perf.tlb_lookup = s4_lookup && !s4_second_q;
  assign perf.tlb_hit = hit;
  assign perf.tlb_sram_read = (s4_valid_q && s4_read_q) || scan_compare;

  assign busy_o = s4_valid_q || (|probe_valid_q) || !rsp_empty || !fill_empty || inval_busy ||
      inval_done || pred_out.valid || pin_fill.valid;

endmodule
