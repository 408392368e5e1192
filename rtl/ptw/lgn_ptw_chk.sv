module lgn_ptw_chk
  import lgn_pkg::*;
  import lgn_ptw_pkg::*;
#(
    parameter int unsigned WALK_SLOTS = lgn_pkg::WALK_SLOTS,
    parameter int unsigned SLOT_W     = $clog2(WALK_SLOTS)
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             inval,
    input logic                             rsp_valid,
    input logic                             rsp_ready,
    input crsp_t                            rsp_data,
    input logic                             fill_valid,
    input tlb_fill_t                        fill_data,
    input logic                             rd_valid,
    input logic                             rd_ready,
    input logic        [          PA_W-1:0] rd_addr,
    input logic        [     MEM_TAG_W-1:0] rd_tag,
    input logic                             rd_rsp_valid,
    input logic        [     MEM_TAG_W-1:0] rd_rsp_tag,
    input logic                             pte_valid,
    input logic        [    WALK_SLOTS-1:0] pte_hit,
    input logic                             wr_valid,
    input logic                             wr_ready,
    input logic        [          PA_W-1:0] wr_addr,
    input logic        [     MEM_TAG_W-1:0] wr_tag,
    input logic        [    MEM_DATA_W-1:0] wr_compare,
    input logic        [    MEM_DATA_W-1:0] wr_swap,
    input logic                             wr_rsp_valid,
    input logic        [     MEM_TAG_W-1:0] wr_rsp_tag,
    input logic                             result_valid,
    input logic        [   WALK_SLOT_W-1:0] result_slot,
    input logic                             lookup_valid,
    input walk_state_e                      slot_state  [WALK_SLOTS],
    input logic        [WAITER_COUNT_W-1:0] waiter_count[WALK_SLOTS],
    input logic                             attach,
    input logic                             allocate,
    input logic                             head_valid,
    input logic                             walk_valid,
    input ctx_mode_e                        walk_mode,
    input logic                             busy,
    input logic                             ptw_stale
);

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  function automatic crsp_t without_stale(input crsp_t data);
    crsp_t masked;
    masked = data;
    masked.stale = 1'b0;
    return masked;
  endfunction

  // response held until taken, stable but for the stale flag
  a_rsp_held :
  assert property (rsp_valid && !rsp_ready |=> rsp_valid);
  a_rsp_stable :
  assert property (rsp_valid && !rsp_ready |=> without_stale(
      rsp_data
  ) == without_stale(
      $past(rsp_data)
  ));
  a_rsp_stale_sticky :
  assert property (rsp_valid && !rsp_ready && rsp_data.stale |=> rsp_data.stale);
  a_rsp_stale_on_inval :
  assert property (rsp_valid && !rsp_ready && inval &&
      !(rsp_data.req.pin && rsp_data.status == XS_OK) |=> rsp_data.stale);

  // a PIN's OK answer keeps the stale flag that its walk's fill decided
  a_rsp_pin_kept :
  assert property (rsp_valid && !rsp_ready && rsp_data.req.pin && rsp_data.status == XS_OK |=>
      rsp_data.stale == $past(
      rsp_data.stale
  ));
  a_rsp_pin_done :
  assert property (rsp_valid |-> !rsp_data.pin_done && rsp_data.kind == CRSP_XLATE);

  // fills never in the cycle of an invalidation
  a_fill_not_on_inval :
  assert property (fill_valid |-> !inval);

  // memory requests held and stable until accepted
  a_rd_held :
  assert property (rd_valid && !rd_ready |=> rd_valid && $stable(rd_addr) && $stable(rd_tag));
  a_rd_aligned :
  assert property (rd_valid |-> rd_addr[2:0] == '0);
  a_wr_held :
  assert property (wr_valid && !wr_ready |=> wr_valid && $stable(
      wr_addr
  ) && $stable(
      wr_tag
  ) && $stable(
      wr_compare
  ) && $stable(
      wr_swap
  ));

  // every answer finds its slot waiting for it
  a_rd_tag_range :
  assert property (rd_valid |-> 32'(rd_tag) < WALK_SLOTS);
  a_wr_tag_range :
  assert property (wr_valid |-> 32'(wr_tag) < WALK_SLOTS);
  a_rd_rsp_slot :
  assert property (rd_rsp_valid |-> 32'(rd_rsp_tag) < WALK_SLOTS &&
      slot_state[rd_rsp_tag[SLOT_W-1:0]] inside {WS_S1_READ_WAIT, WS_S2_READ_WAIT});
  a_wr_rsp_slot :
  assert property (wr_rsp_valid |-> 32'(wr_rsp_tag) < WALK_SLOTS &&
      slot_state[wr_rsp_tag[SLOT_W-1:0]] == WS_UPDATE_WAIT);
  a_pte_one_hot :
  assert property (pte_valid |-> $onehot(pte_hit));
  a_lookup_answered :
  assert property (lookup_valid |=> result_valid);
  a_result_slot :
  assert property (result_valid |-> 32'(result_slot) < WALK_SLOTS &&
      slot_state[result_slot[SLOT_W-1:0]] inside {WS_S1_LOOKUP_WAIT, WS_S2_LOOKUP_WAIT});

  // idle slots hold unknown payload, which must reach no output and no decision
  a_control_known :
  assert property (!$isunknown(
      {rsp_valid, fill_valid, rd_valid, wr_valid, lookup_valid, attach, allocate, busy, ptw_stale}
  ));
  a_rsp_known :
  assert property (rsp_valid |-> !$isunknown(rsp_data));
  a_fill_known :
  assert property (fill_valid |-> !$isunknown(fill_data));
  a_rd_known :
  assert property (rd_valid |-> !$isunknown({rd_addr, rd_tag}));
  a_wr_known :
  assert property (wr_valid |-> !$isunknown({wr_addr, wr_tag, wr_compare, wr_swap}));

  // only translating contexts reach the walker
  a_walk_mode :
  assert property (walk_valid |-> walk_mode inside {MODE_S1, MODE_S2, MODE_NESTED});

  // dispatch
  a_dispatch_one_way :
  assert property (!(attach && allocate));
  a_dispatch_head :
  assert property ((attach || allocate) |-> head_valid);

  for (genvar i = 0; i < WALK_SLOTS; i++) begin : g_slot
    a_waiters_bounded :
    assert property (waiter_count[i] <= WAITER_COUNT_W'(WAITERS));
    a_idle_empty :
    assert property (slot_state[i] != WS_IDLE |-> waiter_count[i] != '0);
  end

endmodule
