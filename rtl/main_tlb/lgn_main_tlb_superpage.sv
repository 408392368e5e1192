module lgn_main_tlb_superpage
  import lgn_pkg::*;
  import lgn_main_tlb_pkg::*;
#(
    parameter int unsigned SP_ENTRIES   = lgn_pkg::SP_ENTRIES,
    parameter int unsigned SP_PIN_LIMIT = lgn_pkg::SP_PIN_MAX,
    parameter int unsigned SP_COUNT_W   = $clog2(SP_ENTRIES + 1)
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

    // entry that a write would hit with D set
    output logic                         clean_o,
    output logic [TLB_REPLACE_IDX_W-1:0] clean_index_o,
    output logic                         clean_pinned_o,

    // pin of the hit entry
    input logic pin_i,

    // fill, entry chosen here unless the fill names one
    input  logic                               fill_i,
    input  tlb_entry_t                         fill_entry_i,
    input  logic                               fill_pin_i,
    input  logic                               replace_i,
    input  logic       [TLB_REPLACE_IDX_W-1:0] replace_index_i,
    input  logic                               replace_pinned_i,
    input  logic                               protect_i,
    output logic                               fill_written_o,
    output logic                               fill_pinned_o,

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
  logic [SP_ENTRIES-1:0] clean;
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
      clean[i] = valid_q[i] && entry_match(tag[i], key_i) && access_i.write && !entry_q[i].dirty &&
          perm_ok(entry_q[i].perm, 1'b1, entry_q[i].kind, access_i, sum_i);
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

  logic [SP_IDX_W-1:0] clean_index;

  always_comb begin
    clean_index = '0;
    for (int i = SP_ENTRIES - 1; i >= 0; i--) begin
      if (clean[i]) begin
        clean_index = SP_IDX_W'(i);
      end
    end
  end

  assign clean_o = |clean;
  assign clean_index_o = TLB_REPLACE_IDX_W'(clean_index);
  assign clean_pinned_o = pinned_q[clean_index];

  always_comb begin
    pinned_count_o = '0;
    for (int i = 0; i < SP_ENTRIES; i++) begin
      pinned_count_o = pinned_count_o + SP_COUNT_W'(pinned_q[i]);
    end
  end

  // replacement: free entries first, then round robin over unpinned ones
  logic [SP_ENTRIES-1:0] candidates;
  logic [SP_ENTRIES-1:0] protected_entry;
  logic [SP_ENTRIES-1:0] unused_grant;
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
      .grant_o      (unused_grant),
      .grant_index_o(grant_index),
      .grant_valid_o(grant_valid)
  );

  // The named entry is overwritten while its pin bit is still the one that the lookup saw and no
  // PIN is hitting it. The pin limit counts a PIN of the lookup in the same cycle.
  logic [SP_IDX_W-1:0] replace_index;
  logic replace_take;
  logic [SP_IDX_W-1:0] write_index;
  logic [SP_ENTRIES-1:0] write_entry;
  logic write;
  logic pin_room;
  logic fill_pinned;

  assign replace_index = SP_IDX_W'(replace_index_i);
  logic replace_in_range;

  if (SP_ENTRIES < 2 ** TLB_REPLACE_IDX_W) begin : g_replace_range
    assign replace_in_range = replace_index_i < TLB_REPLACE_IDX_W'(SP_ENTRIES);
  end else begin : g_replace_full
    assign replace_in_range = 1'b1;
  end

  assign replace_take = replace_i && replace_in_range &&
      (pinned_q[replace_index] == replace_pinned_i) && !protected_entry[replace_index];
  assign write_index = replace_take ? replace_index : grant_index;
  assign write = fill_i && (replace_take || grant_valid);
  assign pin_room = (pinned_count_o + SP_COUNT_W'(pin_i)) < SP_COUNT_W'(SP_PIN_LIMIT);
  assign fill_pinned = replace_take ? replace_pinned_i :
      (fill_pin_i && !replace_pinned_i && pin_room);

  always_comb begin
    write_entry = '0;
    write_entry[write_index] = write;
  end

  assign fill_written_o = write;
  assign fill_pinned_o  = write && fill_pinned;

  logic [SP_ENTRIES-1:0] valid_next;
  logic [SP_ENTRIES-1:0] pinned_next;

  always_comb begin
    valid_next  = valid_q;
    pinned_next = pinned_q;
    if (inval_i) begin
      valid_next  = valid_next & ~inval_hit;
      pinned_next = pinned_next & ~inval_hit;
    end
    if (write) begin
      valid_next  = valid_next | write_entry;
      pinned_next = (pinned_next & ~write_entry) | (fill_pinned ? write_entry : '0);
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
    if (write) begin
      entry_q[write_index] <= fill_entry_i;
    end
  end

endmodule
