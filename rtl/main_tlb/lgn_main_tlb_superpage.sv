module lgn_main_tlb_superpage
  import lgn_pkg::*;
  import lgn_main_tlb_pkg::*;
#(
    parameter int unsigned SP_ENTRIES = lgn_pkg::SP_ENTRIES,
    parameter int unsigned SP_COUNT_W = $clog2(SP_ENTRIES + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // lookup, compared in parallel
    input  lookup_key_t                  key_i,
    input  access_t                      access_i,
    input  logic                         sum_i,
    output logic                         hit_ok_o,
    output tlb_entry_t                   hit_entry_o,
    output logic                         hit_pinned_o,
    output logic        [SP_COUNT_W-1:0] pinned_count_o,

    // pin of the hit entry
    input logic pin_i,

    // fill, entry chosen here
    input logic       fill_i,
    input tlb_entry_t fill_entry_i,
    input logic       protect_i,

    // invalidation in one cycle
    input logic       inval_i,
    input inval_key_t inval_key_i
);

  localparam int unsigned SP_IDX_W = $clog2(SP_ENTRIES);

  tlb_entry_t entry_q[SP_ENTRIES];
  logic [SP_IDX_W-1:0] hit_index;
  logic [SP_ENTRIES-1:0] valid_q;
  logic [SP_ENTRIES-1:0] pinned_q;

  // compare, the lowest entry that allows the access
  entry_tag_t tag[SP_ENTRIES];
  logic [SP_ENTRIES-1:0] match;
  logic [SP_ENTRIES-1:0] inval_hit;

  always_comb begin
    for (int i = 0; i < SP_ENTRIES; i++) begin
      tag[i] = '{
          kind: entry_q[i].kind,
          vmid: entry_q[i].vmid,
          asid: entry_q[i].asid,
          is_global: entry_q[i].is_global,
          size: entry_q[i].size,
          vpn: entry_q[i].vpn
      };
      match[i] = valid_q[i] && entry_match(tag[i], key_i) &&
          perm_ok(entry_q[i].perm, entry_q[i].dirty, entry_q[i].kind, access_i, sum_i);
      inval_hit[i] = valid_q[i] && inval_match(tag[i], entry_q[i].s1_size, inval_key_i);
    end
  end

  always_comb begin
    hit_index = '0;
    for (int i = SP_ENTRIES - 1; i >= 0; i--) begin
      if (match[i]) begin
        hit_index = SP_IDX_W'(i);
      end
    end
  end

  assign hit_entry_o = entry_q[hit_index];
  assign hit_ok_o = |match;
  assign hit_pinned_o = pinned_q[hit_index];

  always_comb begin
    pinned_count_o = '0;
    for (int i = 0; i < SP_ENTRIES; i++) begin
      pinned_count_o = pinned_count_o + SP_COUNT_W'(pinned_q[i]);
    end
  end

  // replacement: free entries first, then round robin over unpinned ones
  logic [SP_ENTRIES-1:0] candidates;
  logic [SP_ENTRIES-1:0] protected_entry;
  logic [SP_ENTRIES-1:0] grant;
  logic [SP_IDX_W-1:0] grant_index;
  logic grant_valid;

  // the entry that a PIN is hitting now is never the victim
  always_comb begin
    protected_entry = '0;
    protected_entry[hit_index] = protect_i && hit_ok_o;
  end

  assign candidates = ((&valid_q) ? ~pinned_q : ~valid_q) & ~protected_entry;

  lgn_rr_arb #(
      .N(SP_ENTRIES)
  ) u_victim (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (candidates),
      .advance_i    (fill_i),
      .grant_o      (grant),
      .grant_index_o(grant_index),
      .grant_valid_o(grant_valid)
  );

  logic [SP_ENTRIES-1:0] valid_next;
  logic [SP_ENTRIES-1:0] pinned_next;

  always_comb begin
    valid_next  = valid_q;
    pinned_next = pinned_q;
    if (inval_i) begin
      valid_next  = valid_next & ~inval_hit;
      pinned_next = pinned_next & ~inval_hit;
    end
    if (fill_i && grant_valid) begin
      valid_next  = valid_next | grant;
      pinned_next = pinned_next & ~grant;
    end
    if (pin_i) begin
      pinned_next[hit_index] = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      pinned_q <= '0;
    end else begin
      valid_q  <= valid_next;
      pinned_q <= pinned_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_i && grant_valid) begin
      entry_q[grant_index] <= fill_entry_i;
    end
  end

endmodule
