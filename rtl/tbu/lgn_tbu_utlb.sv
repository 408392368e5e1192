module lgn_tbu_utlb
  import lgn_pkg::*;
  import lgn_tbu_pkg::*;
#(
    parameter int unsigned UTLB_ENTRIES = lgn_pkg::UTLB_ENTRIES,
    // contexts ({DID, PID}) that the entries may name at once
    parameter int unsigned CTX_SLOTS    = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // lookups: AR and AW at their handshake, and the table port
    input  lookup_t                    query_i     [LOOKUP_PORTS],
    output logic    [LOOKUP_PORTS-1:0] hit_o,
    output held_t                      table_held_o,

    // handshake of AR (0) and AW (1) that used its lookup
    input logic [1:0] channel_fire_i,

    // the lookup of each handshake, registered: read one cycle after the handshake
    output logic    [      1:0] late_fire_o,
    output logic    [      1:0] late_hit_o,
    output lookup_t             late_query_o[2],
    output held_t               late_held_o [2],
    output logic    [PPN_W-1:0] late_page_o [2],

    // the entry of the page that a lookup found but could not use: AR and AW from the registered
    // lookup, the table port at once
    output utlb_replace_t late_replace_o [2],
    output utlb_replace_t table_replace_o,

    // fill from an answer, the entry its lookup found, and the filter of the channel that asked
    input logic                fill_valid_i,
    input utlb_entry_t         fill_i,
    input utlb_replace_t       fill_replace_i,
    input logic          [1:0] fill_filter_i,
    input access_t             fill_access_i,

    input logic   inval_valid_i,
    input inval_t inval_i,

    // a filter moved to a new 4 KiB page, and the page to prefetch, two cycles after the handshake
    input  logic    [PF_DIST_W-1:0] page_ahead_i,
    output logic    [          1:0] new_page_o,
    output lookup_t                 page_query_o[2],

    // a registered lookup or a staged prefetch trigger is pending
    output logic busy_o
);

  localparam int unsigned IDX_W = (UTLB_ENTRIES > 1) ? $clog2(UTLB_ENTRIES) : 1;
  localparam int unsigned SLOT_IDX_W = (CTX_SLOTS > 1) ? $clog2(CTX_SLOTS) : 1;
  localparam logic [SLOT_IDX_W:0] SLOT_COUNT = (SLOT_IDX_W + 1)'(CTX_SLOTS);

  // sizes the logic supports
  if ((UTLB_ENTRIES < 2) || (UTLB_ENTRIES > lgn_pkg::UTLB_ENTRIES)) begin : g_entries_check
    $error(
        "lgn_tbu_utlb: UTLB_ENTRIES %0d is outside 2 to %0d", UTLB_ENTRIES, lgn_pkg::UTLB_ENTRIES
    );
  end
  if ((CTX_SLOTS < 2) || (CTX_SLOTS > UTLB_ENTRIES)) begin : g_slots_check
    $error("lgn_tbu_utlb: CTX_SLOTS %0d is outside 2 to UTLB_ENTRIES", CTX_SLOTS);
  end

  typedef struct packed {
    logic [DID_W-1:0] did;
    logic [PID_W-1:0] pid;
  } ctx_tag_t;

  // An entry keeps its page and translation, and names its context by a slot. The did and pid
  // are kept once per slot, so that a lookup compares them once and each entry one slot bit.
  typedef struct packed {
    logic [VPN_W-1:0] vpn;
    logic             priv_seen;
    xlate_t           xlate;
  } line_t;

  logic [UTLB_ENTRIES-1:0] valid_q;
  line_t [UTLB_ENTRIES-1:0] entry_q;
  logic [UTLB_ENTRIES-1:0][CTX_SLOTS-1:0] slot_q;
  logic [UTLB_ENTRIES-1:0] bypass_q;
  logic [IDX_W-1:0] victim_ptr_q;
  logic [IDX_W-1:0] victim;
  logic [IDX_W-1:0] replace_index;
  logic [IDX_W-1:0] fill_index;
  ctx_tag_t [CTX_SLOTS-1:0] ctx_q;
  logic [SLOT_IDX_W-1:0] ctx_ptr_q;

  logic [1:0] filter_valid_q;
  utlb_entry_t [1:0] filter_q;

  function automatic ctx_tag_t ctx_of(input logic [DID_W-1:0] did, input logic [PID_W-1:0] pid);
    ctx_tag_t ctx;
    ctx.did = did;
    ctx.pid = pid;
    return ctx;
  endfunction

  // Page-number bits below the page size, in three groups of nine. Each entry keeps its three
  // groups in flops of their own from the fill, so that a size bit does not fan out through a
  // decoder to every compare of every port.
  function automatic logic [2:0] groups_of(input page_size_e size);
    return {size == PAGE_512G, (size == PAGE_1G) || (size == PAGE_512G), size != PAGE_4K};
  endfunction

  function automatic logic [26:0] low_of(input logic [2:0] groups);
    return {{9{groups[2]}}, {9{groups[1]}}, {9{groups[0]}}};
  endfunction

  logic [UTLB_ENTRIES-1:0][2:0] low_q;

  // contexts of the lookups against the slots
  logic [CTX_SLOTS-1:0] ctx_hit[LOOKUP_PORTS];
  always_comb begin
    for (int port = 0; port < LOOKUP_PORTS; port++) begin
      for (int s = 0; s < CTX_SLOTS; s++) begin
        ctx_hit[port][s] = (ctx_q[s] == ctx_of(query_i[port].tag.did, query_i[port].tag.pid));
      end
    end
  end

  // Every port against every entry in parallel. An entry of the page that does not allow the
  // access is no hit, but its index is kept for the fill of the miss.
  logic [UTLB_ENTRIES-1:0] page_match[LOOKUP_PORTS];
  logic [UTLB_ENTRIES-1:0] port_match[LOOKUP_PORTS];
  logic [1:0] filter_match;
  always_comb begin
    for (int port = 0; port < LOOKUP_PORTS; port++) begin
      for (int e = 0; e < UTLB_ENTRIES; e++) begin
        logic same_page;
        if (bypass_q[e]) begin
          same_page = (query_i[port].tag.vpn[VPN_W-1:PA_W-PAGE_W] == '0);
        end else begin
          same_page = ((query_i[port].tag.vpn & ~VPN_W'(low_of(low_q[e]))) == entry_q[e].vpn);
        end
        page_match[port][e] = valid_q[e] && same_page && (|(slot_q[e] & ctx_hit[port]));
        port_match[port][e] = page_match[port][e] && access_allowed(
          entry_q[e].xlate.kind,
          entry_q[e].xlate.perm,
          entry_q[e].xlate.dirty,
          entry_q[e].priv_seen,
          query_i[port].access
        );
      end
    end
  end

  // a filter holds one 4 KiB page of one context
  always_comb begin
    for (int ch = 0; ch < 2; ch++) begin
      filter_match[ch] = filter_valid_q[ch] && (filter_q[ch].tag == query_i[ch].tag) &&
          access_allowed(
        filter_q[ch].xlate.kind,
        filter_q[ch].xlate.perm,
        filter_q[ch].xlate.dirty,
        filter_q[ch].priv_seen,
        query_i[ch].access
      );
    end
  end

  function automatic held_t held_of(input xlate_kind_e kind, input page_size_e size,
                                    input logic [PPN_W-1:0] ppn);
    held_t held;
    held.kind = kind;
    held.size = size;
    held.ppn  = ppn;
    return held;
  endfunction

  // translation of the table port
  logic [IDX_W-1:0] port_index[LOOKUP_PORTS];
  logic [LOOKUP_PORTS-1:0] page_found;
  always_comb begin
    line_t table_entry;
    table_entry = '0;
    for (int e = 0; e < UTLB_ENTRIES; e++) begin
      if (port_match[LP_TBL][e]) begin
        table_entry = table_entry | entry_q[e];
      end
    end
    table_held_o = held_of(table_entry.xlate.kind, table_entry.xlate.size, table_entry.xlate.ppn);

    // The one entry of the page: the entry that AR and AW hit, read from the array one cycle on,
    // or the entry that the fill of a miss overwrites.
    for (int port = 0; port < LOOKUP_PORTS; port++) begin
      port_index[port] = '0;
      for (int e = 0; e < UTLB_ENTRIES; e++) begin
        if (page_match[port][e]) begin
          port_index[port] = port_index[port] | IDX_W'(e);
        end
      end
      page_found[port] = |page_match[port];
    end
  end

  assign table_replace_o.valid = page_found[LP_TBL];
  assign table_replace_o.index = UTLB_INDEX_W'(port_index[LP_TBL]);

  always_comb begin
    hit_o = '0;
    for (int port = 0; port < LOOKUP_PORTS; port++) begin
      hit_o[port] = |port_match[port];
    end
    for (int ch = 0; ch < 2; ch++) begin
      hit_o[ch] = hit_o[ch] || filter_match[ch];
    end
  end

  // Registered lookup of AR and AW: the handshake, its hit, and whether an entry (not the filter)
  // gave it, with the entry for the filter load one cycle later.
  logic [1:0] late_fire_q;
  logic [1:0] late_hit_q;
  logic [1:0] late_entry_hit_q;
  logic late_inval_q;
  lookup_t late_query_q[2];
  logic [IDX_W-1:0] late_index_q[2];
  logic [1:0] late_found_q;
  logic late_fill_q;
  logic [IDX_W-1:0] late_fill_index_q;
  logic [1:0] late_filter_q;
  held_t late_filter_held_q[2];
  logic late_fill_replace_q;
  held_t evicted_victim_q;
  held_t evicted_replaced_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      late_fire_q <= '0;
      late_hit_q <= '0;
      late_entry_hit_q <= '0;
      late_inval_q <= 1'b0;
      late_fill_q <= 1'b0;
    end else begin
      late_fire_q <= channel_fire_i;
      late_hit_q <= channel_fire_i & hit_o[1:0];
      late_entry_hit_q <= channel_fire_i & ~filter_match & {|port_match[1], |port_match[0]};
      late_inval_q <= inval_valid_i;
      late_fill_q <= fill_valid_i;
    end
  end

  // taken every cycle and read only after a handshake, so that the query flops are the same as
  // the table's staged copy of the address and synthesis keeps one of them
  always_ff @(posedge clk_i) begin
    for (int ch = 0; ch < 2; ch++) begin
      late_query_q[ch] <= query_i[ch];
      late_index_q[ch] <= port_index[ch];
      late_found_q[ch] <= page_found[ch];
      late_filter_q[ch] <= filter_match[ch];
      late_filter_held_q[ch] <= held_of(
          filter_q[ch].xlate.kind, filter_q[ch].xlate.size, filter_q[ch].xlate.ppn
      );
    end
    late_fill_index_q   <= fill_index;
    late_fill_replace_q <= fill_replace_i.valid;
  end

  // The translation of AR and AW is read one cycle after the handshake, so that the upstream
  // address only reaches the compare. A fill of the handshake cycle may have written over the
  // entry, whose old translation is kept for that cycle. The victim and the entry named by the
  // lookup are read apart, so that the late index from the miss buffer does not reach the copy
  // through the buffer tree of the write enables.
  always_ff @(posedge clk_i) begin
    if (fill_valid_i) begin
      evicted_victim_q <= held_of(
          entry_q[victim].xlate.kind, entry_q[victim].xlate.size, entry_q[victim].xlate.ppn
      );
      evicted_replaced_q <= held_of(
          entry_q[replace_index].xlate.kind,
          entry_q[replace_index].xlate.size,
          entry_q[replace_index].xlate.ppn
      );
    end
  end

  always_comb begin
    for (int ch = 0; ch < 2; ch++) begin
      logic [PPN_W-1:0] keep;
      logic [PPN_W-1:0] page;
      if (late_filter_q[ch]) begin
        late_held_o[ch] = late_filter_held_q[ch];
      end else if (late_fill_q && (late_fill_index_q == late_index_q[ch])) begin
        late_held_o[ch] = late_fill_replace_q ? evicted_replaced_q : evicted_victim_q;
      end else begin
        late_held_o[ch] = held_of(
          entry_q[late_index_q[ch]].xlate.kind,
          entry_q[late_index_q[ch]].xlate.size,
          entry_q[late_index_q[ch]].xlate.ppn
        );
      end
      // as compose_pa gives it
      keep = ~PPN_W'(low_mask(late_held_o[ch].size));
      page = late_query_q[ch].tag.vpn[PPN_W-1:0];
      late_page_o[ch] = (late_held_o[ch].kind == KIND_BYPASS) ? page :
          ((late_held_o[ch].ppn & keep) | (page & ~keep));
    end
  end

  assign late_fire_o  = late_fire_q;
  assign late_hit_o   = late_hit_q;
  assign late_query_o = late_query_q;

  always_comb begin
    for (int ch = 0; ch < 2; ch++) begin
      late_replace_o[ch].valid = late_found_q[ch];
      late_replace_o[ch].index = UTLB_INDEX_W'(late_index_q[ch]);
    end
  end

  // Context slot of a fill: the slot of its context, else the first slot that no valid entry
  // names. One slot is kept free: while at most one is, the entries of a used slot, taken in
  // turn, are dropped, so that a fill never waits for a slot and never drops entries itself.
  logic [CTX_SLOTS-1:0] slot_used;
  logic [CTX_SLOTS-1:0] fill_ctx_eq;
  logic [CTX_SLOTS-1:0] fill_ctx_hit;
  logic [CTX_SLOTS-1:0] first_free;
  logic [CTX_SLOTS-1:0] fill_slot;
  logic [CTX_SLOTS-1:0] flush_slot;
  logic flush;
  always_comb begin
    ctx_tag_t fill_ctx;
    logic [SLOT_IDX_W:0] free_count;
    fill_ctx   = ctx_of(fill_i.tag.did, fill_i.tag.pid);
    free_count = 0;
    for (int s = 0; s < CTX_SLOTS; s++) begin
      slot_used[s] = 1'b0;
      for (int e = 0; e < UTLB_ENTRIES; e++) begin
        slot_used[s] = slot_used[s] | (valid_q[e] && slot_q[e][s]);
      end
      fill_ctx_eq[s] = (ctx_q[s] == fill_ctx);
      fill_ctx_hit[s] = slot_used[s] && fill_ctx_eq[s];
      free_count = free_count + (SLOT_IDX_W + 1)'(!slot_used[s]);
    end
    first_free = '0;
    for (int s = CTX_SLOTS - 1; s >= 0; s--) begin
      if (!slot_used[s]) begin
        first_free = '0;
        first_free[s] = 1'b1;
      end
    end
    fill_slot  = (|fill_ctx_hit) ? fill_ctx_hit : first_free;

    // the first used slot from the pointer on
    flush_slot = '0;
    for (int k = CTX_SLOTS - 1; k >= 0; k--) begin
      logic [  SLOT_IDX_W:0] sum;
      logic [SLOT_IDX_W-1:0] slot;
      sum  = {1'b0, ctx_ptr_q} + (SLOT_IDX_W + 1)'(k);
      slot = SLOT_IDX_W'((sum >= SLOT_COUNT) ? sum - SLOT_COUNT : sum);
      if (slot_used[slot]) begin
        flush_slot = '0;
        flush_slot[slot] = 1'b1;
      end
    end
    flush = (free_count <= (SLOT_IDX_W + 1)'(1));
  end

  logic [UTLB_ENTRIES-1:0] flush_hit;
  always_comb begin
    for (int e = 0; e < UTLB_ENTRIES; e++) begin
      flush_hit[e] = flush && (|(slot_q[e] & flush_slot));
    end
  end

  // victim: first free entry, else the round-robin pointer
  always_comb begin
    victim = victim_ptr_q;
    for (int e = UTLB_ENTRIES - 1; e >= 0; e--) begin
      if (!valid_q[e]) begin
        victim = IDX_W'(e);
      end
    end
  end

  // A fill whose lookup found an entry of its page writes that entry, so that a write's dirty
  // translation takes the place of the clean one. The index may be stale by now, which only
  // evicts another entry, as the overlap below still drops every other entry of the page.
  assign replace_index = IDX_W'(fill_replace_i.index);
  assign fill_index = fill_replace_i.valid ? replace_index : victim;

  line_t fill_line;
  always_comb begin
    fill_line.vpn = fill_i.tag.vpn & ~VPN_W'(low_mask(fill_i.xlate.size));
    fill_line.priv_seen = fill_i.priv_seen;
    fill_line.xlate = fill_i.xlate;
  end

  // A fill drops every entry of its slot whose pages overlap its own, so that at most one entry
  // of a page matches a query and its index is read without a priority choice. A valid entry
  // names a used slot, so the slot compare is taken without the choice of the fill's slot.
  logic [UTLB_ENTRIES-1:0] overlap;
  always_comb begin
    logic [26:0] fill_low;
    logic fill_bypass;
    fill_low = low_mask(fill_i.xlate.size);
    fill_bypass = (fill_i.xlate.kind == KIND_BYPASS);
    for (int e = 0; e < UTLB_ENTRIES; e++) begin
      logic [VPN_W-1:0] keep;
      keep = ~VPN_W'(low_of(low_q[e]) | fill_low);
      overlap[e] = (|(slot_q[e] & fill_ctx_eq)) && (bypass_q[e] || fill_bypass ||
          ((entry_q[e].vpn & keep) == (fill_line.vpn & keep)));
    end
  end

  // An invalidation lands at the end of its marker cycle. A translation taken from a matching
  // entry in that cycle is either bound before the flip, which the SYNC then waits for, or
  // discarded by the flip. A context invalidation is matched once per slot.
  logic [CTX_SLOTS-1:0] ctx_inval;
  logic [UTLB_ENTRIES-1:0] inval_hit;
  logic [1:0] filter_inval_hit;
  always_comb begin
    for (int s = 0; s < CTX_SLOTS; s++) begin
      ctx_inval[s] = (ctx_q[s].did == inval_i.did) &&
          (!inval_i.pid_valid || (ctx_q[s].pid == inval_i.pid));
    end
    for (int e = 0; e < UTLB_ENTRIES; e++) begin
      logic same_ctx;
      same_ctx = |(slot_q[e] & ctx_inval);
      inval_hit[e] = inval_valid_i && inval_match(
        same_ctx ? inval_i.did : ~inval_i.did,
        inval_i.pid,
        entry_q[e].vpn[TAG_VPN_W-1:0],
        entry_q[e].xlate.kind,
        entry_q[e].xlate.vmid,
        entry_q[e].xlate.asid,
        entry_q[e].xlate.is_global,
        entry_q[e].xlate.size,
        entry_q[e].xlate.s1_size,
        inval_i
      );
    end
    for (int ch = 0; ch < 2; ch++) begin
      filter_inval_hit[ch] = inval_valid_i && inval_match(
        filter_q[ch].tag.did,
        filter_q[ch].tag.pid,
        filter_q[ch].tag.vpn[TAG_VPN_W-1:0],
        filter_q[ch].xlate.kind,
        filter_q[ch].xlate.vmid,
        filter_q[ch].xlate.asid,
        filter_q[ch].xlate.is_global,
        filter_q[ch].xlate.size,
        filter_q[ch].xlate.s1_size,
        inval_i
      );
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q <= '0;
      victim_ptr_q <= '0;
      ctx_ptr_q <= '0;
    end else begin
      valid_q <= valid_q & ~inval_hit & ~flush_hit;
      if (fill_valid_i) begin
        valid_q <= valid_q & ~inval_hit & ~flush_hit & ~overlap;
        valid_q[fill_index] <= 1'b1;
      end
      if (fill_valid_i && !fill_replace_i.valid) begin
        victim_ptr_q <= (victim_ptr_q == IDX_W'(UTLB_ENTRIES - 1)) ? '0 : victim_ptr_q + 1'b1;
      end
      if (flush) begin
        ctx_ptr_q <= (ctx_ptr_q == SLOT_IDX_W'(CTX_SLOTS - 1)) ? '0 : ctx_ptr_q + 1'b1;
      end
    end
  end

  // A free slot takes the context of every fill, which is harmless when the fill names another
  // slot, so that the write does not wait for the compare.
  always_ff @(posedge clk_i) begin
    if (fill_valid_i) begin
      entry_q[fill_index]  <= fill_line;
      slot_q[fill_index]   <= fill_slot;
      bypass_q[fill_index] <= (fill_i.xlate.kind == KIND_BYPASS);
      low_q[fill_index]    <= groups_of(fill_i.xlate.size);
      for (int s = 0; s < CTX_SLOTS; s++) begin
        if (first_free[s]) begin
          ctx_q[s] <= ctx_of(fill_i.tag.did, fill_i.tag.pid);
        end
      end
    end
  end

  // Filter loads, from the registered lookup: a micro-TLB entry hit one cycle after its
  // handshake, or an answer for this channel. A hit load is skipped when a marker of the
  // handshake cycle or of this cycle may have invalidated the entry it read.
  logic [1:0] load_from_hit;
  logic [1:0] load_from_fill;
  always_comb begin
    for (int ch = 0; ch < 2; ch++) begin
      // the entry is read from the array one cycle on, unless a fill of the handshake cycle
      // wrote over it or it is no longer valid, which only skips the load
      load_from_hit[ch]  = late_entry_hit_q[ch] && !late_inval_q && !inval_valid_i &&
          valid_q[late_index_q[ch]] && !(late_fill_q && (late_fill_index_q == late_index_q[ch]));
      load_from_fill[ch] = fill_valid_i && fill_filter_i[ch];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      filter_valid_q <= '0;
    end else begin
      for (int ch = 0; ch < 2; ch++) begin
        filter_valid_q[ch] <= (filter_valid_q[ch] && !filter_inval_hit[ch]) ||
            load_from_hit[ch] || load_from_fill[ch];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int ch = 0; ch < 2; ch++) begin
      if (load_from_hit[ch]) begin
        filter_q[ch].tag <= late_query_q[ch].tag;
        filter_q[ch].priv_seen <= entry_q[late_index_q[ch]].priv_seen;
        filter_q[ch].xlate <= entry_q[late_index_q[ch]].xlate;
      end else if (load_from_fill[ch]) begin
        filter_q[ch] <= fill_i;
      end
    end
  end

  // Page number plus a small distance. The carry of the low part reaches the upper part through
  // a prefix tree of ANDs written out as gates, because synthesis built a plain increment as a
  // chain of one gate a bit, which missed the clock even from a register.
  localparam int unsigned UPPER_W = VPN_W - PF_DIST_W;

  function automatic logic [VPN_W-1:0] page_ahead(input logic [VPN_W-1:0] vpn,
                                                  input logic [PF_DIST_W-1:0] distance);
    logic [PF_DIST_W:0] low;
    logic [UPPER_W-1:0] upper;
    logic [UPPER_W-1:0] ones;
    low   = {1'b0, vpn[PF_DIST_W-1:0]} + {1'b0, distance};
    upper = vpn[VPN_W-1:PF_DIST_W];

    // ones[i] is set while upper[i:0] is all ones
    ones  = upper;
    for (int span = 1; span < int'(UPPER_W); span = span * 2) begin
      for (int i = int'(UPPER_W) - 1; i >= span; i--) begin
        ones[i] = ones[i] & ones[i-span];
      end
    end

    return {upper ^ ({ones[UPPER_W-2:0], 1'b1} & {UPPER_W{low[PF_DIST_W]}}), low[PF_DIST_W-1:0]};
  endfunction

  // Prefetch trigger, with the access of the transaction that entered the page: a hit from the
  // registered lookup, or a fill, which is staged for a cycle first because it comes from the
  // answer at the unit's input. A hit of the same cycle goes ahead of a staged fill.
  logic [1:0] fill_new_page;
  logic [1:0] fill_stage_q;
  lookup_t fill_stage_query_q;
  always_comb begin
    for (int ch = 0; ch < 2; ch++) begin
      fill_new_page[ch] = load_from_fill[ch] && !load_from_hit[ch] &&
          !(filter_valid_q[ch] && (filter_q[ch].tag == fill_i.tag));
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fill_stage_q <= '0;
    end else begin
      fill_stage_q <= fill_new_page;
    end
  end

  always_ff @(posedge clk_i) begin
    if (|fill_new_page) begin
      fill_stage_query_q.tag <= fill_i.tag;
      fill_stage_query_q.access <= fill_access_i;
    end
  end

  logic [1:0] page_trigger;
  logic [1:0] page_source;
  always_comb begin
    for (int ch = 0; ch < 2; ch++) begin
      logic same_as_hit;
      same_as_hit = filter_valid_q[ch] && (filter_q[ch].tag == late_query_q[ch].tag);
      page_source[ch] = load_from_hit[ch] || fill_stage_q[ch];
      page_trigger[ch] = load_from_hit[ch] ? !same_as_hit : fill_stage_q[ch];
    end
  end

  // The page that triggered is registered before the distance is added, so that the add starts
  // from a flop of its own and not from the registered query, whose fan-out made it too slow.
  logic [1:0] ahead_valid_q;
  lookup_t ahead_query_q[2];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ahead_valid_q <= '0;
    end else begin
      ahead_valid_q <= page_trigger;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int ch = 0; ch < 2; ch++) begin
      if (page_source[ch]) begin
        ahead_query_q[ch] <= load_from_hit[ch] ? late_query_q[ch] : fill_stage_query_q;
      end
    end
  end

  assign busy_o = (|late_fire_q) || (|fill_stage_q) || (|ahead_valid_q);

  always_comb begin
    for (int ch = 0; ch < 2; ch++) begin
      new_page_o[ch] = ahead_valid_q[ch];
      page_query_o[ch].tag = ahead_query_q[ch].tag;
      page_query_o[ch].tag.vpn = page_ahead(ahead_query_q[ch].tag.vpn, page_ahead_i);
      page_query_o[ch].access = ahead_query_q[ch].access;
    end
  end

endmodule
