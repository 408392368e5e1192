module lgn_walk_cache_chk
  import lgn_pkg::*;
#(
    parameter int unsigned WC_ENTRIES = lgn_pkg::WC_ENTRIES
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          lookup_valid,
    input logic                          result_valid,
    input logic                          inval_valid,
    input inval_scope_e                  inval_scope,
    input logic                          fill_valid,
    input logic         [WC_ENTRIES-1:0] s1_valid,
    input logic         [WC_ENTRIES-1:0] s2_valid,
    input logic         [WC_ENTRIES-1:0] page_valid,
    input logic         [WC_ENTRIES-1:0] s1_same,
    input logic         [WC_ENTRIES-1:0] s2_same,
    input logic         [WC_ENTRIES-1:0] page_same
);

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_answer_next_cycle :
  assert property (lookup_valid |=> result_valid);
  a_no_unasked_answer :
  assert property (!lookup_valid |=> !result_valid);

  // invalidate-all empties every array at once
  a_inval_all :
  assert property (inval_valid && inval_scope == INV_ALL |=>
      s1_valid == '0 && s2_valid == '0 && page_valid == '0);

  // a context invalidation leaves the walk cache alone
  a_inval_ctx :
  assert property (inval_valid && inval_scope == INV_CTX && !fill_valid |=> $stable(
      s1_valid
  ) && $stable(
      s2_valid
  ) && $stable(
      page_valid
  ));

  // a fill overwrites its own tag, so a tag is never held twice
  a_unique_s1 :
  assert property ($onehot0(s1_same));
  a_unique_s2 :
  assert property ($onehot0(s2_same));
  a_unique_page :
  assert property ($onehot0(page_same));

endmodule
