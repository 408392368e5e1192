module lgn_tbu_utlb_formal
  import lgn_pkg::*;
  import lgn_tbu_pkg::*;
#(
    parameter int unsigned UTLB_ENTRIES = 4,
    parameter int unsigned CTX_SLOTS    = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // lookups: context, two page bits (4 KiB and 2 MiB apart) and the access
    input logic    [2:0] query_did_i,
    input logic    [2:0] query_pid_i,
    input logic    [2:0] query_page_i,
    input logic    [2:0] query_page_2m_i,
    input access_t [2:0] query_access_i,
    input logic    [1:0] fire_i,

    // fills
    input logic                fill_valid_i,
    input logic                fill_did_i,
    input logic                fill_pid_i,
    input logic                fill_page_i,
    input logic                fill_page_2m_i,
    input xlate_kind_e         fill_kind_i,
    input logic                fill_vmid_i,
    input logic                fill_asid_i,
    input logic                fill_global_i,
    input page_size_e          fill_size_i,
    input page_size_e          fill_s1_size_i,
    input perm_t               fill_perm_i,
    input logic                fill_dirty_i,
    input logic                fill_priv_seen_i,
    input utlb_replace_t       fill_replace_i,
    input logic          [1:0] fill_filter_i,
    input access_t             fill_access_i,

    // invalidation markers
    input logic         inval_valid_i,
    input inval_scope_e inval_scope_i,
    input logic         inval_asid_valid_i,
    input logic         inval_pid_valid_i,
    input logic         inval_vmid_i,
    input logic         inval_asid_i,
    input logic         inval_did_i,
    input logic         inval_pid_i,
    input logic         inval_page_i,
    input logic         inval_page_2m_i,

    input logic [PF_DIST_W-1:0] page_ahead_i,

    // the fill to watch
    input logic watch_i
);

  // start in reset
  logic initialized = 1'b0;

  always_ff @(posedge clk_i) begin
    initialized <= initialized || !rst_ni;
  end

  assume property (@(posedge clk_i) initialized || !rst_ni);

  // an answer and a marker never share a cycle, and a nested translation is no larger than its
  // stage-1 page
  assume property (@(posedge clk_i) !(fill_valid_i && inval_valid_i));
  assume property (@(posedge clk_i) fill_kind_i != KIND_NESTED || fill_s1_size_i >= fill_size_i);

  // The watched fill is the only translation with bit 0 of its page set, so that a hit shows
  // whether it came from the watched entry or from a filter loaded from it.
  logic watched_q;
  logic watch_now;
  assign watch_now = fill_valid_i && watch_i && !watched_q;

  lookup_t query[LOOKUP_PORTS];
  utlb_entry_t fill;
  inval_t inval;

  always_comb begin
    for (int port = 0; port < LOOKUP_PORTS; port++) begin
      query[port] = '0;
      query[port].tag.did = DID_W'(query_did_i[port]);
      query[port].tag.pid = PID_W'(query_pid_i[port]);
      query[port].tag.vpn[0] = query_page_i[port];
      query[port].tag.vpn[9] = query_page_2m_i[port];
      query[port].access = query_access_i[port];
    end

    fill = '0;
    fill.tag.did = DID_W'(fill_did_i);
    fill.tag.pid = PID_W'(fill_pid_i);
    fill.tag.vpn[0] = fill_page_i;
    fill.tag.vpn[9] = fill_page_2m_i;
    fill.priv_seen = fill_priv_seen_i;
    fill.xlate.kind = fill_kind_i;
    fill.xlate.vmid = VMID_W'(fill_vmid_i);
    fill.xlate.asid = ASID_W'(fill_asid_i);
    fill.xlate.is_global = fill_global_i;
    fill.xlate.size = fill_size_i;
    fill.xlate.s1_size = fill_s1_size_i;
    fill.xlate.ppn[0] = watch_now;
    fill.xlate.perm = fill_perm_i;
    fill.xlate.dirty = fill_dirty_i;

    inval = '0;
    inval.scope = inval_scope_i;
    inval.asid_valid = inval_asid_valid_i;
    inval.pid_valid = inval_pid_valid_i;
    inval.vmid = VMID_W'(inval_vmid_i);
    inval.asid = ASID_W'(inval_asid_i);
    inval.did = DID_W'(inval_did_i);
    inval.pid = PID_W'(inval_pid_i);
    inval.vpn[0] = inval_page_i;
    inval.vpn[9] = inval_page_2m_i;
  end

  logic [LOOKUP_PORTS-1:0] hit;
  held_t table_held;
  logic [1:0] late_fire;
  logic [1:0] late_hit;
  lookup_t late_query[2];
  held_t late_held[2];
  logic [PPN_W-1:0] late_page[2];
  utlb_replace_t late_replace[2];
  utlb_replace_t table_replace;
  logic [1:0] new_page;
  lookup_t page_query[2];
  logic busy;

  lgn_tbu_utlb #(
      .UTLB_ENTRIES(UTLB_ENTRIES),
      .CTX_SLOTS   (CTX_SLOTS)
  ) u_utlb (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .query_i        (query),
      .hit_o          (hit),
      .table_held_o   (table_held),
      .channel_fire_i (fire_i),
      .late_fire_o    (late_fire),
      .late_hit_o     (late_hit),
      .late_query_o   (late_query),
      .late_held_o    (late_held),
      .late_page_o    (late_page),
      .late_replace_o (late_replace),
      .table_replace_o(table_replace),
      .fill_valid_i   (fill_valid_i),
      .fill_i         (fill),
      .fill_replace_i (fill_replace_i),
      .fill_filter_i  (fill_filter_i),
      .fill_access_i  (fill_access_i),
      .inval_valid_i  (inval_valid_i),
      .inval_i        (inval),
      .page_ahead_i   (page_ahead_i),
      .new_page_o     (new_page),
      .page_query_o   (page_query),
      .busy_o         (busy)
  );

  // the watched entry as it is written, and whether a marker has covered it
  utlb_entry_t watched_entry;
  logic covered_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      watched_q <= 1'b0;
      covered_q <= 1'b0;
      watched_entry <= '0;
    end else begin
      if (watch_now) begin
        watched_q <= 1'b1;
        watched_entry <= fill;
        watched_entry.tag.vpn <= fill.tag.vpn & ~VPN_W'(low_mask(fill.xlate.size));
      end
      if (watched_q && inval_valid_i && inval_match(
              watched_entry.tag.did,
              watched_entry.tag.pid,
              watched_entry.tag.vpn[TAG_VPN_W-1:0],
              watched_entry.xlate.kind,
              watched_entry.xlate.vmid,
              watched_entry.xlate.asid,
              watched_entry.xlate.is_global,
              watched_entry.xlate.size,
              watched_entry.xlate.s1_size,
              inval
          )) begin
        covered_q <= 1'b1;
      end
    end
  end

  // AR and AW read their translation one cycle after the compare, the table port at once
  logic covered_prev_q;
  logic [LOOKUP_PORTS-1:0] hit_watched;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      covered_prev_q <= 1'b0;
    end else begin
      covered_prev_q <= covered_q;
    end
  end

  always_comb begin
    for (int ch = 0; ch < 2; ch++) begin
      hit_watched[ch] = covered_prev_q && late_hit[ch] && late_held[ch].ppn[0];
    end
    hit_watched[LP_TBL] = covered_q && hit[LP_TBL] && table_held.ppn[0];
  end

  // after the marker cycle no port hits the covered translation, in an entry or a filter
  a_covered_no_hit :
  assert property (@(posedge clk_i) !initialized || hit_watched == '0);

  // No two valid entries that one lookup could both match, whatever entry a fill is told to
  // overwrite: the same context and overlapping pages, or a bypass entry beside any other.
  function automatic logic [VPN_W-1:0] low_pages(input logic [2:0] groups);
    return VPN_W'({{9{groups[2]}}, {9{groups[1]}}, {9{groups[0]}}});
  endfunction

  logic [UTLB_ENTRIES-1:0][UTLB_ENTRIES-1:0] shared_page;
  always_comb begin
    for (int a = 0; a < UTLB_ENTRIES; a++) begin
      for (int b = 0; b < UTLB_ENTRIES; b++) begin
        logic [VPN_W-1:0] keep;
        logic same_ctx;
        keep = ~(low_pages(u_utlb.low_q[a]) | low_pages(u_utlb.low_q[b]));
        same_ctx = 1'b0;
        for (int s = 0; s < CTX_SLOTS; s++) begin
          for (int t = 0; t < CTX_SLOTS; t++) begin
            same_ctx |= u_utlb.slot_q[a][s] && u_utlb.slot_q[b][t] &&
                (u_utlb.ctx_q[s] == u_utlb.ctx_q[t]);
          end
        end
        shared_page[a][b] = (a != b) && u_utlb.valid_q[a] && u_utlb.valid_q[b] && same_ctx &&
            (u_utlb.bypass_q[a] || u_utlb.bypass_q[b] ||
             ((u_utlb.entry_q[a].vpn & keep) == (u_utlb.entry_q[b].vpn & keep)));
      end
    end
  end

  a_one_entry_a_page :
  assert property (@(posedge clk_i) !initialized || shared_page == '0);

endmodule
