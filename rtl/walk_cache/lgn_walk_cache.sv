module lgn_walk_cache
  import lgn_pkg::*;
#(
    parameter int unsigned WC_ENTRIES = lgn_pkg::WC_ENTRIES
) (
    input  logic            clk_i,
    input  logic            rst_ni,
           lgn_wc_if.cache  wc,
           lgn_flow_if.sink inval_in,
    output logic            busy_o
);

  // the replacement pointers wrap at a power of two
  if (WC_ENTRIES < 2 || WC_ENTRIES > lgn_pkg::WC_ENTRIES || (WC_ENTRIES & (WC_ENTRIES - 1)) != 0)
  begin : g_bad_entries
    $error(
        "lgn_walk_cache: WC_ENTRIES %0d is not a power of two from 2 to %0d",
        WC_ENTRIES,
        lgn_pkg::WC_ENTRIES
    );
  end

  localparam int unsigned LEVEL_W = 2;
  localparam int unsigned ENTRY_W = $clog2(WC_ENTRIES);
  localparam int unsigned INDEX_W = 9;

  typedef struct packed {
    logic nested;
    logic format;
    logic [VMID_W-1:0] vmid;
    logic [ASID_W-1:0] asid;
    logic is_global;
    logic [LEVEL_W-1:0] level;
    logic [TAG_VPN_W-1:0] page;
    logic [GPPN_W-1:0] ppn;
  } s1_entry_t;

  typedef struct packed {
    logic format;
    logic [VMID_W-1:0] vmid;
    logic [LEVEL_W-1:0] level;
    logic [TAG_VPN_W-1:0] page;
    logic [PPN_W-1:0] ppn;
  } s2_entry_t;

  typedef struct packed {
    logic format;
    logic [VMID_W-1:0] vmid;
    logic [TAG_VPN_W-1:0] page;
    logic [PPN_W-1:0] ppn;
    logic write;
  } page_entry_t;

  inval_t inval;
  logic   inval_valid;

  assign inval       = inval_in.data;
  assign inval_valid = inval_in.valid;

  // the walk cache clears by VMID alone
  logic unused_inval_fields;
  assign unused_inval_fields = ^{
    inval.asid_valid, inval.pid_valid, inval.asid, inval.did, inval.pid, inval.vpn
  };

  logic [WC_ENTRIES-1:0] s1_valid;
  logic [WC_ENTRIES-1:0] s2_valid;
  logic [WC_ENTRIES-1:0] page_valid;
  s1_entry_t s1_array[WC_ENTRIES];
  s2_entry_t s2_array[WC_ENTRIES];
  page_entry_t page_array[WC_ENTRIES];

  // page bits covered by a non-leaf entry of a level
  function automatic logic [TAG_VPN_W-1:0] level_mask(input logic [LEVEL_W-1:0] level);
    logic [TAG_VPN_W-1:0] mask;
    mask = '1;
    for (int unsigned l = 1; l < 4; l++) begin
      if (level == LEVEL_W'(l)) begin
        mask = {TAG_VPN_W{1'b1}} << (INDEX_W * l);
      end
    end
    return mask;
  endfunction

  function automatic logic prefix_match(input logic [TAG_VPN_W-1:0] a,
                                        input logic [TAG_VPN_W-1:0] b,
                                        input logic [LEVEL_W-1:0] level);
    return ((a ^ b) & level_mask(level)) == '0;
  endfunction

  // lookup compare
  logic [WC_ENTRIES-1:0] s1_match;
  logic [WC_ENTRIES-1:0] s2_match;
  logic [WC_ENTRIES-1:0] page_match;

  always_comb begin
    for (int i = 0; i < WC_ENTRIES; i++) begin
      s1_match[i] = s1_valid[i] && !wc.lookup_stage2 && s1_array[i].nested == wc.lookup_nested &&
          s1_array[i].format == wc.lookup_format && s1_array[i].vmid == wc.lookup_vmid &&
          (s1_array[i].asid == wc.lookup_asid || s1_array[i].is_global) &&
          prefix_match(s1_array[i].page, wc.lookup_page, s1_array[i].level);
      s2_match[i] = s2_valid[i] && wc.lookup_stage2 && s2_array[i].format == wc.lookup_format &&
          s2_array[i].vmid == wc.lookup_vmid &&
          prefix_match(s2_array[i].page, wc.lookup_page, s2_array[i].level);
      page_match[i] = page_valid[i] && wc.lookup_stage2 &&
          page_array[i].format == wc.lookup_format && page_array[i].vmid == wc.lookup_vmid &&
          page_array[i].page == wc.lookup_page;
    end
  end

  // the deepest match wins, then the lowest index
  logic [WC_ENTRIES-1:0] deep_match;
  logic [LEVEL_W-1:0] deep_level;

  always_comb begin
    deep_match = '0;
    deep_level = '0;
    for (int l = 3; l >= 1; l--) begin
      logic [WC_ENTRIES-1:0] at_level;
      for (int i = 0; i < WC_ENTRIES; i++) begin
        at_level[i] = wc.lookup_stage2 ? (s2_match[i] && s2_array[i].level == LEVEL_W'(l)) :
            (s1_match[i] && s1_array[i].level == LEVEL_W'(l));
      end
      if (|at_level) begin
        deep_match = at_level;
        deep_level = LEVEL_W'(l);
      end
    end
  end

  logic hit;
  logic [GPPN_W-1:0] hit_ppn;
  logic hit_global;
  logic page_hit;
  logic [PPN_W-1:0] page_hit_ppn;
  logic page_hit_write;

  always_comb begin
    hit = |deep_match;
    hit_ppn = '0;
    hit_global = 1'b0;
    for (int i = WC_ENTRIES - 1; i >= 0; i--) begin
      if (deep_match[i]) begin
        hit_ppn = wc.lookup_stage2 ? GPPN_W'(s2_array[i].ppn) : s1_array[i].ppn;
        hit_global = !wc.lookup_stage2 && s1_array[i].is_global;
      end
    end
    page_hit = |page_match;
    page_hit_ppn = '0;
    page_hit_write = 1'b0;
    for (int i = WC_ENTRIES - 1; i >= 0; i--) begin
      if (page_match[i]) begin
        page_hit_ppn   = page_array[i].ppn;
        page_hit_write = page_array[i].write;
      end
    end
  end

  // result register
  logic result_valid;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      result_valid <= 1'b0;
    end else begin
      result_valid <= wc.lookup_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wc.lookup_valid) begin
      wc.result_slot <= wc.lookup_slot;
      wc.result_hit <= hit;
      wc.result_level <= deep_level;
      wc.result_ppn <= hit_ppn;
      wc.result_global <= hit_global;
      wc.result_page_hit <= page_hit;
      wc.result_page_ppn <= page_hit_ppn;
      wc.result_page_write <= page_hit_write;
    end
  end

  assign wc.result_valid = result_valid;

  // invalidation match
  // address and address-space invalidations clear their whole VMID in all three arrays, because a
  // tag does not tell which tables and table pages its entry was read through
  logic vmid_scope;
  logic all_scope;
  logic [WC_ENTRIES-1:0] s1_clear;
  logic [WC_ENTRIES-1:0] s2_clear;
  logic [WC_ENTRIES-1:0] page_clear;

  assign vmid_scope = inval_valid && inval.scope inside {INV_VA, INV_GPA, INV_ASID, INV_VMID};
  assign all_scope  = inval_valid && inval.scope == INV_ALL;

  always_comb begin
    for (int i = 0; i < WC_ENTRIES; i++) begin
      s1_clear[i]   = all_scope || (vmid_scope && s1_array[i].vmid == inval.vmid);
      s2_clear[i]   = all_scope || (vmid_scope && s2_array[i].vmid == inval.vmid);
      page_clear[i] = all_scope || (vmid_scope && page_array[i].vmid == inval.vmid);
    end
  end

  // a fill overwrites its own tag, else a free entry, else the round-robin victim
  s1_entry_t fill_s1;
  s2_entry_t fill_s2;
  page_entry_t fill_page;
  logic fill_s1_valid;
  logic fill_s2_valid;
  logic fill_page_valid;

  always_comb begin
    fill_s1 = '{
        nested: wc.fill_nested,
        format: wc.fill_format,
        vmid: wc.fill_vmid,
        asid: wc.fill_asid,
        is_global: wc.fill_global,
        level: wc.fill_level,
        page: wc.fill_page & level_mask(wc.fill_level),
        ppn: wc.fill_ppn
    };
    fill_s2 = '{
        format: wc.fill_format,
        vmid: wc.fill_vmid,
        level: wc.fill_level,
        page: wc.fill_page & level_mask(wc.fill_level),
        ppn: wc.fill_ppn[PPN_W-1:0]
    };
    fill_page = '{
        format: wc.fill_format,
        vmid: wc.fill_vmid,
        page: wc.fill_page,
        ppn: wc.fill_ppn[PPN_W-1:0],
        write: wc.fill_write
    };
  end

  // a fill in the cycle of an invalidation was read before it, so it is dropped
  assign fill_s1_valid   = wc.fill_valid && !inval_valid && !wc.fill_stage2;
  assign fill_s2_valid   = wc.fill_valid && !inval_valid && wc.fill_stage2 && !wc.fill_table_page;
  assign fill_page_valid = wc.fill_valid && !inval_valid && wc.fill_stage2 && wc.fill_table_page;

  logic [WC_ENTRIES-1:0] s1_same;
  logic [WC_ENTRIES-1:0] s2_same;
  logic [WC_ENTRIES-1:0] page_same;

  always_comb begin
    for (int i = 0; i < WC_ENTRIES; i++) begin
      s1_same[i] = s1_valid[i] && s1_array[i].nested == fill_s1.nested &&
          s1_array[i].format == fill_s1.format && s1_array[i].vmid == fill_s1.vmid &&
          s1_array[i].asid == fill_s1.asid && s1_array[i].level == fill_s1.level &&
          s1_array[i].page == fill_s1.page;
      s2_same[i] = s2_valid[i] && s2_array[i].format == fill_s2.format &&
          s2_array[i].vmid == fill_s2.vmid && s2_array[i].level == fill_s2.level &&
          s2_array[i].page == fill_s2.page;
      page_same[i] = page_valid[i] && page_array[i].format == fill_page.format &&
          page_array[i].vmid == fill_page.vmid && page_array[i].page == fill_page.page;
    end
  end

  logic [ENTRY_W-1:0] s1_victim;
  logic [ENTRY_W-1:0] s2_victim;
  logic [ENTRY_W-1:0] page_victim;
  logic [ENTRY_W-1:0] s1_pointer;
  logic [ENTRY_W-1:0] s2_pointer;
  logic [ENTRY_W-1:0] page_pointer;

  lgn_walk_cache_victim #(
      .WC_ENTRIES(WC_ENTRIES)
  ) u_s1_victim (
      .valid_i  (s1_valid),
      .same_i   (s1_same),
      .pointer_i(s1_pointer),
      .victim_o (s1_victim)
  );

  lgn_walk_cache_victim #(
      .WC_ENTRIES(WC_ENTRIES)
  ) u_s2_victim (
      .valid_i  (s2_valid),
      .same_i   (s2_same),
      .pointer_i(s2_pointer),
      .victim_o (s2_victim)
  );

  lgn_walk_cache_victim #(
      .WC_ENTRIES(WC_ENTRIES)
  ) u_page_victim (
      .valid_i  (page_valid),
      .same_i   (page_same),
      .pointer_i(page_pointer),
      .victim_o (page_victim)
  );

  // valid bits and replacement pointers
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s1_valid <= '0;
      s2_valid <= '0;
      page_valid <= '0;
      s1_pointer <= '0;
      s2_pointer <= '0;
      page_pointer <= '0;
    end else begin
      s1_valid   <= s1_valid & ~s1_clear;
      s2_valid   <= s2_valid & ~s2_clear;
      page_valid <= page_valid & ~page_clear;
      if (fill_s1_valid) begin
        s1_valid[s1_victim] <= 1'b1;
        if (s1_victim == s1_pointer) begin
          s1_pointer <= s1_pointer + 1'b1;
        end
      end
      if (fill_s2_valid) begin
        s2_valid[s2_victim] <= 1'b1;
        if (s2_victim == s2_pointer) begin
          s2_pointer <= s2_pointer + 1'b1;
        end
      end
      if (fill_page_valid) begin
        page_valid[page_victim] <= 1'b1;
        if (page_victim == page_pointer) begin
          page_pointer <= page_pointer + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_s1_valid) begin
      s1_array[s1_victim] <= fill_s1;
    end
    if (fill_s2_valid) begin
      s2_array[s2_victim] <= fill_s2;
    end
    if (fill_page_valid) begin
      page_array[page_victim] <= fill_page;
    end
  end

  assign busy_o = result_valid;

endmodule
