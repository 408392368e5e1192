module lgn_ptw_formal_chk
  import lgn_pkg::*;
  import lgn_ptw_pkg::*;
#(
    parameter int unsigned WALK_SLOTS = lgn_pkg::WALK_SLOTS,
    parameter int unsigned SLOT_W     = $clog2(WALK_SLOTS)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic      walk_valid,
    input walk_req_t walk_req,
    input logic      inval,
    input logic      rsp_valid,
    input logic      rsp_ready,
    input crsp_t     rsp_data,
    input logic      answer_valid,
    input logic      fill_valid,
    input logic      fill_pin,
    input logic      ptw_stale,
    input logic      queue_busy,
    input logic      queue_stale,
    input logic      head_valid,

    input logic                            head_take,
    input walk_req_t                       head,
    input logic                            allocate,
    input logic                            attach,
    input logic       [    WALK_SLOTS-1:0] free_one,
    input logic       [    WALK_SLOTS-1:0] attach_one,
    input logic       [    WALK_SLOTS-1:0] slot_active,
    input walk_slot_t                      slot_q       [WALK_SLOTS],
    input waiter_t                         waiters      [WALK_SLOTS][WAITERS],
    input logic       [WAITER_COUNT_W-1:0] waiter_count [WALK_SLOTS],
    input logic       [      WAITER_W-1:0] respond_index[WALK_SLOTS],
    input logic                            respond_load,
    input logic       [    WALK_SLOTS-1:0] respond_grant,
    input logic       [        SLOT_W-1:0] respond_slot,
    input logic                            respond_last,

    input logic                         pte_valid,
    input logic       [ WALK_SLOTS-1:0] pte_hit,
    input walk_slot_t                   stepped,
    input logic                         result_valid,
    input logic       [WALK_SLOT_W-1:0] result_slot,
    input walk_slot_t                   looked_up,
    input logic                         updated_valid,
    input logic       [  MEM_TAG_W-1:0] updated_slot,
    input logic                         updated_err,
    input logic       [ MEM_DATA_W-1:0] updated_original,
    input walk_slot_t                   updated,

    input logic                   read_load,
    input logic [ WALK_SLOTS-1:0] read_grant,
    input logic                   lookup_valid,
    input logic [WALK_SLOT_W-1:0] lookup_slot,
    input logic                   rd_valid,
    input logic                   rd_ready,
    input logic [  MEM_TAG_W-1:0] rd_tag,
    input logic                   rd_rsp_valid,
    input logic                   rd_rsp_last,
    input logic [  MEM_TAG_W-1:0] rd_rsp_tag,
    input logic                   wr_valid,
    input logic                   wr_ready,
    input logic [  MEM_TAG_W-1:0] wr_tag,
    input logic                   wr_rsp_valid,
    input logic [  MEM_TAG_W-1:0] wr_rsp_tag
);

  localparam int unsigned TAG_W = STALL_TAG_W + 1;
  localparam int unsigned TAGS = 1 << TAG_W;

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  function automatic logic [TAG_W-1:0] tag_of(input xreq_t req);
    return {req.pin, req.port, req.req.slot};
  endfunction

  function automatic logic keeps(input walk_slot_t current, input walk_slot_t next);
    return next.key == current.key && next.stale == current.stale && next.state != WS_IDLE &&
        next.state <= WS_RESPOND;
  endfunction

  // the most reads a walk can still make, the one already issued from a read state not included
  function automatic int budget(input walk_slot_t slot);
    int after;
    int retranslate;
    case (slot.s2_purpose)
      S2_TABLE: after = 5 * int'(slot.s1_level) + 5;
      S2_AD_TABLE: after = 4;
      default: after = 0;
    endcase
    retranslate = (slot.key.mode == MODE_NESTED && slot.s1_level == '0 && !slot.table_kept &&
                   !slot.table_dirty) ? 4 : 0;
    case (slot.state)
      WS_S1_LOOKUP, WS_S1_LOOKUP_WAIT: return int'(WALK_MAX_READS);
      WS_S1_READ: return 5 * int'(slot.s1_level) + 5 + retranslate;
      WS_S1_READ_WAIT: return 5 * int'(slot.s1_level) + 4 + retranslate;
      WS_S2_LOOKUP, WS_S2_LOOKUP_WAIT: return 4 + after;
      WS_S2_READ: return int'(slot.s2_level) + 1 + after;
      WS_S2_READ_WAIT: return int'(slot.s2_level) + after;
      WS_UPDATE, WS_UPDATE_WAIT:
      return (slot.update_kind == UPD_TABLE_A) ? 5 * int'(slot.s1_level) + 5 : 0;
      default: return 0;
    endcase
  endfunction

  // the proofs assume one answer for each read, lookup and update
  logic [WALK_SLOTS-1:0] read_owed;
  logic [WALK_SLOTS-1:0] lookup_owed;
  logic [WALK_SLOTS-1:0] update_owed;
  logic [WALK_SLOTS-1:0] owned;
  int                    reads       [WALK_SLOTS];
  logic [WALK_SLOTS-1:0] full_walk;

  for (genvar i = 0; i < WALK_SLOTS; i++) begin : g_slot
    logic start;
    logic read;
    logic retire;
    logic load;
    logic restart;

    assign start = allocate && free_one[i];
    assign read = rd_valid && rd_ready && rd_tag == MEM_TAG_W'(i);
    assign retire = respond_load && respond_grant[i] && respond_last;
    assign load = read_load && read_grant[i];
    assign restart = updated_valid && updated_slot == MEM_TAG_W'(i) && !updated_err &&
        updated_original != slot_q[i].update_compare;

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        read_owed[i] <= 1'b0;
        lookup_owed[i] <= 1'b0;
        update_owed[i] <= 1'b0;
        owned[i] <= 1'b0;
        reads[i] <= 0;
      end else begin
        if (read) begin
          read_owed[i] <= 1'b1;
        end else if (rd_rsp_valid && rd_rsp_tag == MEM_TAG_W'(i)) begin
          read_owed[i] <= 1'b0;
        end
        if (lookup_valid && lookup_slot == WALK_SLOT_W'(i)) begin
          lookup_owed[i] <= 1'b1;
        end else if (result_valid && result_slot == WALK_SLOT_W'(i)) begin
          lookup_owed[i] <= 1'b0;
        end
        if (wr_valid && wr_ready && wr_tag == MEM_TAG_W'(i)) begin
          update_owed[i] <= 1'b1;
        end else if (wr_rsp_valid && wr_rsp_tag == MEM_TAG_W'(i)) begin
          update_owed[i] <= 1'b0;
        end
        if (start) begin
          owned[i] <= 1'b1;
        end else if (retire) begin
          owned[i] <= 1'b0;
        end
        if (start || restart) begin
          reads[i] <= 0;
        end else if (load) begin
          reads[i] <= reads[i] + 1;
        end
      end
    end

    // every read, lookup and update in flight belongs to a slot waiting for it
    a_read_waiting :
    assert property (read_owed[i] || (rd_valid && rd_tag == MEM_TAG_W'(i)) ||
        (pte_valid && pte_hit[i]) |->
        slot_q[i].state inside {WS_S1_READ_WAIT, WS_S2_READ_WAIT})
    else $error("table read in flight for walk slot %0d, which waits for none", i);

    a_lookup_waiting :
    assert property (lookup_owed[i] || (lookup_valid && lookup_slot == WALK_SLOT_W'(i)) |->
        slot_q[i].state inside {WS_S1_LOOKUP_WAIT, WS_S2_LOOKUP_WAIT})
    else $error("walk-cache lookup in flight for walk slot %0d, which waits for none", i);

    a_update_waiting :
    assert property (update_owed[i] || (wr_valid && wr_tag == MEM_TAG_W'(i)) ||
        (updated_valid && updated_slot == MEM_TAG_W'(i)) |->
        slot_q[i].state == WS_UPDATE_WAIT)
    else $error("update in flight for walk slot %0d, which waits for none", i);

    a_start_free :
    assert property (start |-> !owned[i])
    else $error("walk slot %0d started while it held a walk", i);

    a_owned :
    assert property (owned[i] == slot_active[i])
    else $error("walk slot %0d busy without a walk, or idle with one", i);

    a_retire_quiet :
    assert property (retire |-> !read_owed[i] && !lookup_owed[i] && !update_owed[i])
    else $error("walk slot %0d retired with a read, lookup or update outstanding", i);

    // reads made since the start or the last restart plus the most still to come stay within 24
    a_read_bound :
    assert property (owned[i] |-> reads[i] + budget(slot_q[i]) <= int'(WALK_MAX_READS))
    else $error("walk in slot %0d may read more than %0d entries", i, WALK_MAX_READS);

    // a nested Sv48x4 walk of 24 reads that sets every A on its way and A and D on both leaves
    logic answered;
    logic clean_update;
    logic [2:0] table_accessed;
    logic s1_dirtied;
    logic s2_dirtied;
    logic restarted;

    assign answered = updated_valid && updated_slot == MEM_TAG_W'(i) && !updated_err && !restart;
    assign clean_update = answered && !slot_q[i].update_compare.a && !slot_q[i].update_compare.d &&
        slot_q[i].update_dirty;

    always_ff @(posedge clk_i) begin
      if (!rst_ni || start) begin
        table_accessed <= '0;
        s1_dirtied <= 1'b0;
        s2_dirtied <= 1'b0;
        restarted <= 1'b0;
      end else begin
        if (answered && slot_q[i].update_kind == UPD_TABLE_A) begin
          table_accessed <= table_accessed + 1'b1;
        end
        if (clean_update && slot_q[i].update_kind == UPD_S1_LEAF) begin
          s1_dirtied <= 1'b1;
        end
        if (clean_update && slot_q[i].update_kind == UPD_S2_FINAL) begin
          s2_dirtied <= 1'b1;
        end
        if (restart) begin
          restarted <= 1'b1;
        end
      end
    end

    assign full_walk[i] = retire && !slot_q[i].fault && slot_q[i].key.mode == MODE_NESTED &&
        slot_q[i].key.s1_fmt == S1_SV48 && slot_q[i].key.s2_fmt == S2_SV48X4 &&
        reads[i] == int'(WALK_MAX_READS) && table_accessed == 3'd4 && s1_dirtied && s2_dirtied &&
        !restarted;
  end

  c_walk_24_reads :
  cover property (full_walk != '0);

  a_rd_rsp_owed :
  assert property (rd_rsp_valid |-> rd_rsp_last && int'(rd_rsp_tag) < int'(WALK_SLOTS) &&
      read_owed[rd_rsp_tag[SLOT_W-1:0]])
  else $error("table read answered without a read outstanding");

  a_result_owed :
  assert property (result_valid |-> int'(result_slot) < int'(WALK_SLOTS) &&
      lookup_owed[result_slot[SLOT_W-1:0]])
  else $error("walk-cache result without a lookup outstanding");

  a_update_owed :
  assert property (wr_rsp_valid |-> int'(wr_rsp_tag) < int'(WALK_SLOTS) &&
      update_owed[wr_rsp_tag[SLOT_W-1:0]])
  else $error("update answered without an update outstanding");

  logic [SLOT_W-1:0] pte_index;

  always_comb begin
    pte_index = '0;
    for (int i = 0; i < WALK_SLOTS; i++) begin
      if (pte_hit[i]) begin
        pte_index = SLOT_W'(i);
      end
    end
  end

  // the proof with free steps assumes these
  a_step_kept :
  assert property (pte_valid |-> keeps(slot_q[pte_index], stepped))
  else $error("table step changed the walk's key or stale flag, or freed its slot");

  a_lookup_kept :
  assert property (result_valid |-> keeps(slot_q[result_slot[SLOT_W-1:0]], looked_up))
  else $error("walk-cache result changed the walk's key or stale flag, or freed its slot");

  a_update_kept :
  assert property (updated_valid |-> keeps(slot_q[updated_slot[SLOT_W-1:0]], updated))
  else $error("update result changed the walk's key or stale flag, or freed its slot");

  // a request joins only a walk of its kind, VMID, ASID, page and access, with its stale flag,
  // and with the privilege, SUM, A/D-update enable and prefetch flag that decide its own checks
  function automatic logic same_walk(input walk_slot_t slot, input walk_req_t req);
    return slot.key.mode == req.ctx.mode && slot.key.vmid == req.ctx.vmid &&
        slot.key.asid == req.ctx.asid && slot.key.vpn == req.req.req.vpn &&
        slot.key.access == req.req.req.access && slot.key.sum == req.ctx.sum &&
        slot.key.ade == req.ctx.ade && slot.key.prefetch == req.req.req.prefetch &&
        slot.stale == req.stale;
  endfunction

  logic merge_ok;

  always_comb begin
    merge_ok = 1'b1;
    for (int i = 0; i < WALK_SLOTS; i++) begin
      if (attach && attach_one[i] && !same_walk(slot_q[i], head)) begin
        merge_ok = 1'b0;
      end
    end
  end

  a_merge_key :
  assert property (merge_ok)
  else $error("request joined a walk of another key or stale flag");

  // every request from its push to its answer, by port, pin flag and miss-buffer slot
  typedef enum logic [2:0] {
    T_NONE,
    T_QUEUED,
    T_SLOT,
    T_ANSWER
  } place_e;

  place_e                place        [TAGS];
  logic   [  SLOT_W-1:0] place_slot   [TAGS];
  logic   [WAITER_W-1:0] place_pos    [TAGS];
  logic   [    TAGS-1:0] place_stale;

  logic   [    TAGS-1:0] place_filled;
  logic   [   TAG_W-1:0] push_tag;
  logic   [   TAG_W-1:0] head_tag;
  logic   [   TAG_W-1:0] load_tag;
  logic   [   TAG_W-1:0] answer_tag;
  logic   [  SLOT_W-1:0] take_slot;
  logic   [WAITER_W-1:0] take_pos;

  assign push_tag   = tag_of(walk_req.req);
  assign head_tag   = tag_of(head.req);
  assign load_tag   = tag_of(waiters[respond_slot][respond_index[respond_slot]].req);
  assign answer_tag = tag_of(rsp_data.req);

  always_comb begin
    take_slot = '0;
    take_pos  = '0;
    for (int i = 0; i < WALK_SLOTS; i++) begin
      if (allocate && free_one[i]) begin
        take_slot = SLOT_W'(i);
      end
      if (attach && attach_one[i]) begin
        take_slot = SLOT_W'(i);
        take_pos  = waiter_count[i][WAITER_W-1:0];
      end
    end
  end

  // the slot whose first answer was loaded in the cycle before a fill
  logic              first_load;
  logic              fill_owed;
  logic [SLOT_W-1:0] fill_slot;

  assign first_load = respond_load && respond_index[respond_slot] == '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fill_owed <= 1'b0;
    end else begin
      fill_owed <= first_load;
    end
    if (first_load) begin
      fill_slot <= respond_slot;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int t = 0; t < TAGS; t++) begin
        place[t] <= T_NONE;
      end
      place_stale  <= '0;
      place_filled <= '0;
    end else begin
      if (fill_valid) begin
        for (int t = 0; t < TAGS; t++) begin
          if (place[t] inside {T_SLOT, T_ANSWER} && place_slot[t] == fill_slot) begin
            place_filled[t] <= 1'b1;
          end
        end
      end
      if (inval) begin
        for (int t = 0; t < TAGS; t++) begin
          if (place[t] != T_NONE) begin
            place_stale[t] <= 1'b1;
          end
        end
      end
      if (rsp_valid && rsp_ready) begin
        place[answer_tag] <= T_NONE;
      end
      if (respond_load) begin
        place[load_tag] <= T_ANSWER;
      end
      if (head_take) begin
        place[head_tag] <= T_SLOT;
        place_slot[head_tag] <= take_slot;
        place_pos[head_tag] <= take_pos;
      end
      if (walk_valid) begin
        place[push_tag] <= T_QUEUED;
        place_stale[push_tag] <= walk_req.stale || inval;
        place_filled[push_tag] <= 1'b0;
      end
    end
  end

  logic kept;
  logic one_place;
  logic stale_slot;
  logic stale_inside;
  logic stale_queued;
  logic fresh_pin;

  always_comb begin
    kept = 1'b1;
    one_place = 1'b1;
    stale_slot = 1'b1;
    stale_inside = 1'b0;
    stale_queued = 1'b0;
    fresh_pin = 1'b0;
    for (int i = 0; i < WALK_SLOTS; i++) begin
      for (int w = 0; w < WAITERS; w++) begin
        logic [TAG_W-1:0] tag;
        tag = tag_of(waiters[i][w].req);
        if (owned[i] && WAITER_W'(w) >= respond_index[i] &&
            WAITER_COUNT_W'(w) < waiter_count[i] &&
            !(place[tag] == T_SLOT && place_slot[tag] == SLOT_W'(i) &&
              place_pos[tag] == WAITER_W'(w))) begin
          one_place = 1'b0;
        end
      end
    end
    for (int t = 0; t < TAGS; t++) begin
      if (place[t] == T_QUEUED && !queue_busy) begin
        kept = 1'b0;
      end
      if (place[t] == T_SLOT) begin
        if (!owned[place_slot[t]] ||
            WAITER_COUNT_W'(place_pos[t]) >= waiter_count[place_slot[t]] ||
            respond_index[place_slot[t]] > place_pos[t] ||
            tag_of(
                waiters[place_slot[t]][place_pos[t]].req
            ) != TAG_W'(t)) begin
          kept = 1'b0;
        end
      end
      if (place[t] == T_SLOT && place_stale[t] && !slot_q[place_slot[t]].stale) begin
        stale_slot = 1'b0;
      end
      if (place[t] == T_ANSWER && !(answer_valid && answer_tag == TAG_W'(t))) begin
        kept = 1'b0;
      end
      if (place[t] != T_NONE && place_stale[t] && !(t[TAG_W-1] && place_filled[t])) begin
        stale_inside = 1'b1;
      end
      if (t[TAG_W-1] && place[t] inside {T_SLOT, T_ANSWER} && place_slot[t] == fill_slot &&
          !place_stale[t]) begin
        fresh_pin = 1'b1;
      end
      if (place[t] == T_QUEUED && place_stale[t]) begin
        stale_queued = 1'b1;
      end
    end
  end

  // the proof assumes requests of one tag never overlap
  a_push_unique :
  assert property (walk_valid |-> place[push_tag] == T_NONE)
  else $error("walk request pushed while another of its port and slot is inside");

  a_take_once :
  assert property (head_take |-> place[head_tag] == T_QUEUED)
  else $error("walk request taken from the queue twice or without a push");

  a_load_once :
  assert property (respond_load |-> place[load_tag] == T_SLOT &&
      place_slot[load_tag] == respond_slot &&
      place_pos[load_tag] == respond_index[respond_slot])
  else $error("walk answer loaded twice or for a request that no walk holds");

  a_answer_once :
  assert property (rsp_valid |-> place[answer_tag] == T_ANSWER)
  else $error("walk answer for a request that is not owed one");

  a_kept :
  assert property (kept)
  else $error("walk request lost between push and answer");

  a_one_place :
  assert property (one_place)
  else $error("walk request in two waiter entries, or in one that is not its own");

  a_stale_slot :
  assert property (stale_slot)
  else $error("request inside at an invalidation waits in a walk that is not stale");

  a_stale_held :
  assert property (stale_inside |-> ptw_stale)
  else $error("walker reports no stale request while one is inside");

  // the proof of the slots assumes these of the queue, whose own proof asserts them
  a_head_once :
  assert property (head_valid |-> place[head_tag] == T_QUEUED)
  else $error("walk request at the queue head twice or without a push");

  a_head_stale :
  assert property (head_valid && place_stale[head_tag] |-> head.stale)
  else $error("request queued at an invalidation reached the head fresh");

  a_queue_stale :
  assert property (stale_queued |-> queue_stale)
  else $error("queue reports no stale request while one is queued");

  a_stale_answer :
  assert property (rsp_valid && place_stale[answer_tag] &&
      !(rsp_data.req.pin && place_filled[answer_tag]) |-> rsp_data.stale)
  else $error("request inside at an invalidation answered fresh");

  // a fill follows the first answer of its walk, and carries the pin flag exactly when a fresh
  // PIN waits on that walk
  a_fill_first :
  assert property (fill_valid |-> fill_owed)
  else $error("main-TLB fill without the first answer of a walk");

  a_pin_fill :
  assert property (fill_valid |-> fill_pin == fresh_pin)
  else $error("fill pin flag differs from a fresh PIN on its walk");

  // a PIN on a walk whose fill has left passed the walk's checks, which are its own, so a pinned
  // fill never stays behind a PIN that ends with a fault
  a_pin_fill_ok :
  assert property (rsp_valid && rsp_data.req.pin && place_filled[answer_tag] |->
      rsp_data.status == XS_OK)
  else $error("PIN answered with a fault after its walk's fill");

  // a PIN's OK answer is fresh exactly when its walk's fill has left
  a_pin_answer :
  assert property (rsp_valid && rsp_data.req.pin && rsp_data.status == XS_OK |->
      rsp_data.stale == !place_filled[answer_tag])
  else $error("PIN answer stale flag differs from its walk's fill");

endmodule
