module lgn_main_tlb_chk
  import lgn_pkg::*;
  import lgn_main_tlb_pkg::*;
#(
    parameter int unsigned TLB_SET_W = lgn_pkg::TLB_SET_W,
    parameter int unsigned TLB_FILLQ_DEPTH = lgn_pkg::TLB_FILLQ_DEPTH,
    parameter int unsigned SP_PIN_LIMIT = SP_PIN_MAX,
    parameter int unsigned SP_COUNT_W = $clog2(lgn_pkg::SP_ENTRIES + 1),
    parameter int unsigned FILL_COUNT_W = $clog2(TLB_FILLQ_DEPTH + 3),
    parameter int unsigned FILL_PTR_W = $clog2(TLB_FILLQ_DEPTH + 2)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic  rsp_valid,
    input logic  rsp_ready,
    input crsp_t rsp_data,
    input logic  op_fire,
    input logic  in_inval,

    input logic probe_go,
    input logic op_read,
    input logic scan_go,
    input logic fill_go,
    input logic [TLB_SET_W-1:0] fill_set,
    input logic step_request,
    input logic step_forced,
    input logic fill_forced,

    input logic [   TLB_WAYS-1:0] fill_set_pinned,
    input logic [  TLB_WAY_W-1:0] fill_way,
    input logic                   fill_replace_take,
    input logic                   fill_pinned,
    input logic                   fill_pin_added,
    input logic [WAY_COUNT_W-1:0] fill_set_pinned_count,
    input logic                   sp_fill_pin_added,
    input logic                   sp_fill_on_pinned,
    input logic                   sp_fill_pin_kept,

    // victim stage: state the write stage uses, the row of the head's set, and the set behind
    // the head
    input logic fill_empty,
    input logic [TLB_WAYS-1:0] head_state_valid,
    input logic [TLB_WAYS-1:0] head_state_pinned,
    input logic [PLRU_W-1:0] head_state_plru,
    input logic [TLB_WAYS-1:0] head_row_valid,
    input logic [TLB_WAYS-1:0] head_row_pinned,
    input logic [PLRU_W-1:0] head_row_plru,
    input logic [TLB_SET_W-1:0] behind_set,
    input logic [TLB_SET_W-1:0] behind_slot_set,
    input logic [FILL_PTR_W-1:0] fill_read_ptr,
    input logic [FILL_PTR_W-1:0] fill_write_ptr,
    input logic [FILL_PTR_W-1:0] set_write_ptr,
    input logic [FILL_PTR_W-1:0] behind_ptr,
    input logic set_pin,
    input logic [WAY_COUNT_W-1:0] way_pinned_count,
    input logic sp_pin,
    input logic [SP_COUNT_W-1:0] sp_pinned_count,

    input logic array_read,
    input logic [TLB_SET_W-1:0] array_read_set,
    input logic s4_read,
    input logic [TLB_SET_W-1:0] s4_set,
    input logic scan_compare,
    input logic [TLB_SET_W-1:0] scan_compare_set,

    input logic fill_arrive,
    input logic fill_small,
    input logic fill_full,
    input logic [FILL_COUNT_W-1:0] fill_count,
    input logic fill_push,
    input logic pin_fill,
    input logic sp_fill,
    input logic sp_victim,
    input logic rsp_push,
    input logic rsp_full,
    input logic rsp_held,
    input logic to_probe,
    input logic to_walk,
    input logic probe_go_slot,
    input logic [PROBE_SLOTS-1:0] probe_valid,

    input logic inval_busy,
    input logic inval_done,
    input logic inval_strobe,

    // PIN fills: arrivals, their ends at the write stage, and the report to the command queue
    input logic pin_arrive,
    input logic pin_drop_arrive,
    input logic pin_drop_queued,
    input logic pin_written,
    input logic pin_sp_written,
    input logic pin_lost,
    input logic pin_report,

    input logic s4_valid,
    input logic s4_request,
    input logic s4_pin,
    input logic s4_rsp_valid,
    input logic credit_valid,

    input logic op_in_valid,
    input logic op_in_request,
    input logic op_in_page_req,
    input logic op_in_resolved,
    input logic s4_lookup,
    input logic s4_page_req,
    input logic s4_resolved,
    input logic credit_page_req,
    input logic walk_page_req,
    input logic rsp_ctx_pre,
    input logic s4_ctx_pre,
    input logic lookup_count,
    input logic predictor_update
);

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // response stream
  rsp_hold_a :
  assert property (rsp_valid && !rsp_ready |=> rsp_valid && $stable(rsp_data))
  else $error("rsp_out dropped or changed before ready");

  // one array user a cycle, one access per macro
  array_single_a :
  assert property ($onehot0({probe_go, op_read, scan_go, fill_go}))
  else $error("two users of the set array in one cycle");

  scan_period_a :
  assert property (step_forced |-> scan_go)
  else $error("forced scan step did not get the array");

  fill_forced_a :
  assert property (fill_forced |-> fill_go)
  else $error("forced fill did not get the array");

  scan_not_twice_a :
  assert property (step_forced |=> !step_forced)
  else $error("scan step forced in two cycles in a row");

  scan_starved_a :
  assert property ((step_request && !scan_go) [* (SCAN_MIN_PERIOD - 1)] |=> scan_go)
  else $error("scan went a fourth cycle without the array");

  // the compare stages see the set read in the cycle before
  lookup_set_a :
  assert property (s4_valid && s4_read |-> $past(array_read) && s4_set == $past(array_read_set))
  else $error("compare stage holds a set that was not read");

  scan_set_a :
  assert property (scan_compare |-> $past(array_read) && scan_compare_set == $past(array_read_set))
  else $error("scan compare of a set that was not read");

  // pinning: a fill takes a pinned way only when its lookup named it pinned, and keeps the pin
  fill_not_pinned_a :
  assert property (fill_go && fill_set_pinned[fill_way] |-> fill_replace_take && fill_pinned)
  else $error("fill chose a pinned way");

  fill_pin_limit_a :
  assert property (fill_pin_added |-> fill_set_pinned_count < WAY_COUNT_W'(TLB_PIN_WAYS_MAX))
  else $error("fill pinned a third way of its set");

  sp_fill_pin_limit_a :
  assert property (sp_fill_pin_added |->
                   sp_pinned_count + SP_COUNT_W'(sp_pin) < SP_COUNT_W'(SP_PIN_LIMIT))
  else $error("superpage fill pinned beyond the limit");

  // PIN fills: the command queue lets one wait at a time, and each ends in exactly one report
  int pin_waiting;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pin_waiting <= 0;
    end else begin
      pin_waiting <= pin_waiting + int'(pin_arrive) - int'(pin_report);
    end
  end

  pin_one_a :
  assert property (pin_arrive |-> pin_waiting == 0)
  else $error("PIN fill arrived while another one waits for its report");

  pin_report_owed_a :
  assert property (pin_report |-> pin_waiting == 1)
  else $error("PIN fill report without a PIN fill");

  pin_end_once_a :
  assert property ($onehot0(
      {pin_drop_arrive, pin_drop_queued, pin_written, pin_sp_written, pin_lost}
  ))
  else $error("two PIN fills ended in one cycle");

  pin_not_lost_a :
  assert property (!pin_lost)
  else $error("PIN fill found no room in the fill queue");

  // victim stage
  victim_state_a :
  assert property (!fill_empty |-> head_state_valid == head_row_valid &&
                   head_state_pinned == head_row_pinned && head_state_plru == head_row_plru)
  else $error("victim stage holds other state than the row of the head's set");

  behind_ptr_a :
  assert property (set_write_ptr == fill_write_ptr && behind_ptr == ((fill_read_ptr == FILL_PTR_W'(
                   TLB_FILLQ_DEPTH + 1)) ? '0 : fill_read_ptr + 1'b1))
  else $error("set copy of the fill queue lost its pointers");

  behind_set_a :
  assert property (fill_count >= FILL_COUNT_W'(2) |-> behind_set == behind_slot_set)
  else $error("set behind the fill queue's head is not the queued one");

  // the sets count pinned ways only from PINs and scan clears
  pin_alone_a :
  assert property (set_pin |-> !scan_compare && !(fill_go && fill_set == s4_set))
  else $error("PIN beside a scan clear or a fill of its set");

  set_pin_limit_a :
  assert property (set_pin |-> way_pinned_count < WAY_COUNT_W'(TLB_PIN_WAYS_MAX))
  else $error("third pinned way in a set");

  sp_pin_limit_a :
  assert property (sp_pin |-> sp_pinned_count < SP_COUNT_W'(SP_PIN_LIMIT))
  else $error("superpage pin beyond the limit");

  sp_fill_not_pinned_a :
  assert property (sp_fill_on_pinned |-> sp_fill_pin_kept)
  else $error("superpage fill took a pinned entry");

  sp_pin_count_a :
  assert property (sp_pinned_count <= SP_COUNT_W'(SP_PIN_LIMIT))
  else $error("too many pinned superpage entries");

  // fills: a drop is legal, but never of a PIN fill
  pin_fill_kept_a :
  assert property (fill_arrive && fill_small && pin_fill |-> fill_push)
  else $error("fill of a waiting PIN dropped");

  sp_fill_kept_a :
  assert property (sp_fill |-> sp_victim)
  else $error("superpage fill found no victim");

  fill_queue_depth_a :
  assert property (fill_push && !pin_fill |=> fill_count <= FILL_COUNT_W'(TLB_FILLQ_DEPTH))
  else $error("fill queue holds more than its depth");

  fill_queue_spare_a :
  assert property (fill_count > FILL_COUNT_W'(TLB_FILLQ_DEPTH) |-> fill_go || inval_strobe)
  else $error("fill queue past its depth without a write");

  fill_queue_max_a :
  assert property (fill_count <= FILL_COUNT_W'(TLB_FILLQ_DEPTH + 1))
  else $error("fill queue past its spare entry");

  fill_queue_room_a :
  assert property (!fill_full)
  else $error("fill queue spare slots used up");

  rsp_buffer_room_a :
  assert property (rsp_push |-> !rsp_full)
  else $error("response buffer overflow");

  probe_room_a :
  assert property (to_probe && !probe_go_slot |-> !(&probe_valid))
  else $error("second-probe slots overflow");

  // nothing of an earlier request is left in the stage when an invalidation passes
  probe_drained_a :
  assert property (inval_strobe |-> probe_valid == '0)
  else $error("second probe left behind an invalidation");

  rsp_drained_a :
  assert property (inval_strobe |-> !rsp_held)
  else $error("response held when an invalidation passed");

  // invalidation protocol
  inval_one_a :
  assert property (op_fire && in_inval |-> !inval_busy)
  else $error("second invalidation accepted while one is active");

  inval_done_pulse_a :
  assert property (inval_done |=> !inval_done)
  else $error("inval_done longer than one cycle");

  inval_done_after_busy_a :
  assert property (inval_done |-> $past(inval_busy) && !inval_busy)
  else $error("inval_done without a finished invalidation");

  inval_strobe_busy_a :
  assert property (inval_strobe |-> inval_busy)
  else $error("inval_out strobe outside an active invalidation");

  // credits and exits
  credit_owner_a :
  assert property (credit_valid |-> s4_valid && s4_request && !s4_pin)
  else $error("credit without a request leaving the stage");

  credit_every_a :
  assert property (s4_valid && s4_request && !s4_pin && !to_probe |-> credit_valid)
  else $error("request left the stage without its credit");

  credit_not_probe_a :
  assert property (to_probe |-> !credit_valid)
  else $error("credit returned before the second probe");

  // page requests pass through resolved, never looked up nor walked
  page_req_resolved_a :
  assert property (op_in_valid && op_in_request && op_in_page_req |-> op_in_resolved)
  else $error("page request reached the main TLB unresolved");

  page_req_no_lookup_a :
  assert property (s4_valid && s4_request && s4_page_req |->
      s4_resolved && !s4_lookup && !lookup_count && !to_walk && !to_probe)
  else $error("page request looked up in the main TLB");

  page_req_no_predictor_a :
  assert property (s4_valid && s4_request && s4_page_req |=> !predictor_update)
  else $error("page request updated the size predictor");

  page_req_not_walked_a :
  assert property (to_walk |-> !walk_page_req)
  else $error("page request sent to the walker");

  credit_page_req_a :
  assert property (credit_valid |-> credit_page_req == s4_page_req)
  else $error("credit of a page request returned to a port, or the reverse");

  ctx_pre_a :
  assert property (s4_rsp_valid && s4_request |-> rsp_ctx_pre == s4_ctx_pre)
  else $error("response does not carry PRE of its context");

  one_exit_a :
  assert property (!(to_walk && s4_rsp_valid) && !(to_walk && to_probe))
  else $error("request answered and walked in the same cycle");

endmodule
