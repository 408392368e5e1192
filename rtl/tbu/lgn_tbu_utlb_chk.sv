module lgn_tbu_utlb_chk
  import lgn_pkg::*;
  import lgn_tbu_pkg::*;
#(
    parameter int unsigned UTLB_ENTRIES = lgn_pkg::UTLB_ENTRIES
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [UTLB_ENTRIES-1:0] page_match[LOOKUP_PORTS],

    // a fill and the entry it writes, as that entry was before the fill
    input logic          fill_valid,
    input logic          fill_write,
    input logic          fill_dirty,
    input utlb_replace_t fill_replace,
    input logic          target_valid,
    input logic          target_same_page,
    input logic          target_dirty
);

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // at most one entry of a page, whether or not it allows the access
  for (genvar port = 0; port < LOOKUP_PORTS; port++) begin : g_page
    assert property ($onehot0(page_match[port]))
    else $error("lookup port %0d found several micro-TLB entries of its page", port);
  end

  assert property (fill_valid && fill_replace.valid |->
                   {1'b0, fill_replace.index} < (UTLB_INDEX_W + 1)'(UTLB_ENTRIES))
  else $error("fill names micro-TLB entry %0d of %0d", fill_replace.index, UTLB_ENTRIES);

  // a write's dirty fill takes the place of the clean entry of its page
  cp_utlb_dirty_over_clean :
  cover property (fill_valid && fill_write && fill_dirty && fill_replace.valid && target_valid &&
                  target_same_page && !target_dirty);

endmodule
