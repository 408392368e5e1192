module lgn_walk_cache_chk
  import lgn_pkg::*;
#(
    parameter int unsigned WC_ENTRIES = lgn_pkg::WC_ENTRIES,
    localparam int unsigned ENTRY_W = $clog2(WC_ENTRIES)
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          lookup_valid,
    input logic                          result_valid,
    input logic                          inval_valid,
    input inval_scope_e                  inval_scope,
    input logic         [    VMID_W-1:0] inval_vmid,
    input logic                          fill_valid,
    input logic         [    VMID_W-1:0] fill_vmid,
    input logic                          fill_s1_valid,
    input logic                          fill_s2_valid,
    input logic                          fill_page_valid,
    input logic         [   ENTRY_W-1:0] s1_victim,
    input logic         [   ENTRY_W-1:0] s2_victim,
    input logic         [   ENTRY_W-1:0] page_victim,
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

  // VMID of each entry, as filled
  logic [VMID_W-1:0] s1_vmid[WC_ENTRIES];
  logic [VMID_W-1:0] s2_vmid[WC_ENTRIES];
  logic [VMID_W-1:0] page_vmid[WC_ENTRIES];
  logic [WC_ENTRIES-1:0] s1_of_vmid;
  logic [WC_ENTRIES-1:0] s2_of_vmid;
  logic [WC_ENTRIES-1:0] page_of_vmid;

  always_ff @(posedge clk_i) begin
    if (fill_s1_valid) s1_vmid[s1_victim] <= fill_vmid;
    if (fill_s2_valid) s2_vmid[s2_victim] <= fill_vmid;
    if (fill_page_valid) page_vmid[page_victim] <= fill_vmid;
  end

  always_comb begin
    for (int i = 0; i < WC_ENTRIES; i++) begin
      s1_of_vmid[i]   = s1_vmid[i] == inval_vmid;
      s2_of_vmid[i]   = s2_vmid[i] == inval_vmid;
      page_of_vmid[i] = page_vmid[i] == inval_vmid;
    end
  end

  // address, address-space and VMID invalidations empty their VMID in every array and keep the rest
  logic vmid_scope;
  logic [WC_ENTRIES-1:0] s1_kept;
  logic [WC_ENTRIES-1:0] s2_kept;
  logic [WC_ENTRIES-1:0] page_kept;

  assign vmid_scope = inval_valid && inval_scope inside {INV_VA, INV_GPA, INV_ASID, INV_VMID};

  always_ff @(posedge clk_i) begin
    s1_kept   <= s1_valid & ~s1_of_vmid;
    s2_kept   <= s2_valid & ~s2_of_vmid;
    page_kept <= page_valid & ~page_of_vmid;
  end

  a_inval_vmid :
  assert property (vmid_scope |=> s1_valid == s1_kept && s2_valid == s2_kept &&
      page_valid == page_kept);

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
