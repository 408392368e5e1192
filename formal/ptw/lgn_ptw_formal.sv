module lgn_ptw_formal
  import lgn_pkg::*;
  import lgn_ptw_pkg::*;
#(
    parameter int unsigned SLOTS       = 2,
    parameter int unsigned QUEUE_DEPTH = 2,
    parameter bit          STEP_FREE   = 1'b0,
    parameter bit          QUEUE_FREE  = 1'b0,
    parameter bit          COVER       = 1'b0
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        walk_valid_i,
    input walk_req_t                   walk_i,
    input logic                        rsp_ready_i,
    input logic                        inval_valid_i,
    input inval_t                      inval_i,
    input logic                        result_valid_i,
    input logic      [WALK_SLOT_W-1:0] result_slot_i,
    input logic                        result_hit_i,
    input logic      [            1:0] result_level_i,
    input logic      [     GPPN_W-1:0] result_ppn_i,
    input logic                        result_global_i,
    input logic                        result_page_hit_i,
    input logic      [      PPN_W-1:0] result_page_ppn_i,
    input logic                        result_page_write_i,
    input logic                        rd_ready_i,
    input logic                        rd_rsp_valid_i,
    input logic      [ MEM_DATA_W-1:0] rd_rsp_data_i,
    input logic                        rd_rsp_err_i,
    input logic      [  MEM_TAG_W-1:0] rd_rsp_tag_i,
    input logic                        wr_ready_i,
    input logic                        wr_rsp_valid_i,
    input logic                        wr_rsp_err_i,
    input logic      [ MEM_DATA_W-1:0] wr_rsp_data_i,
    input logic      [  MEM_TAG_W-1:0] wr_rsp_tag_i,
    input logic                        watch_i
);

  localparam int unsigned READ_COUNT_W = 6;

  lgn_flow_if #(.T(walk_req_t)) walk_in ();
  lgn_stream_if #(.T(crsp_t)) rsp_out ();
  lgn_flow_if #(.T(tlb_fill_t)) fill_out ();
  lgn_flow_if #(.T(inval_t)) inval_in ();
  lgn_wc_if wc ();
  lgn_mem_rd_if mem_rd ();
  lgn_mem_wr_if mem_wr ();
  lgn_sync_status_if sync ();
  lgn_perf_if perf ();
  logic busy;

  assign walk_in.valid = walk_valid_i;
  assign walk_in.data = walk_i;
  assign rsp_out.ready = rsp_ready_i;
  assign inval_in.valid = inval_valid_i;
  assign inval_in.data = inval_i;
  assign wc.result_valid = result_valid_i;
  assign wc.result_slot = result_slot_i;
  assign wc.result_hit = result_hit_i;
  assign wc.result_level = result_level_i;
  assign wc.result_ppn = result_ppn_i;
  assign wc.result_global = result_global_i;
  assign wc.result_page_hit = result_page_hit_i;
  assign wc.result_page_ppn = result_page_ppn_i;
  assign wc.result_page_write = result_page_write_i;
  assign mem_rd.req_ready = rd_ready_i;
  assign mem_rd.rsp_valid = rd_rsp_valid_i;
  assign mem_rd.rsp_data = rd_rsp_data_i;
  assign mem_rd.rsp_err = rd_rsp_err_i;
  assign mem_rd.rsp_last = 1'b1;
  assign mem_rd.rsp_tag = rd_rsp_tag_i;
  assign mem_wr.req_ready = wr_ready_i;
  assign mem_wr.rsp_valid = wr_rsp_valid_i;
  assign mem_wr.rsp_err = wr_rsp_err_i;
  assign mem_wr.rsp_data = wr_rsp_data_i;
  assign mem_wr.rsp_tag = wr_rsp_tag_i;

  lgn_ptw #(
      .WALK_SLOTS      (SLOTS),
      .WALK_QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_dut (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .walk_in (walk_in),
      .rsp_out (rsp_out),
      .fill_out(fill_out),
      .inval_in(inval_in),
      .wc      (wc),
      .mem_rd  (mem_rd),
      .mem_wr  (mem_wr),
      .sync    (sync),
      .perf    (perf),
      .busy_o  (busy)
  );

  // start in reset
  logic initialized = 1'b0;

  always_ff @(posedge clk_i) begin
    initialized <= initialized || !rst_ni;
  end

  assume property (@(posedge clk_i) initialized || !rst_ni);

  // neither the queue nor the walker reads the miss-buffer slot of a request, so its low bit
  // marks the watched request
  function automatic logic marked(input xreq_t req);
    return req.req.slot[0];
  endfunction

  // environment: translating contexts only, and no push into a full queue
  assume property (@(posedge clk_i) !walk_valid_i ||
      walk_i.ctx.mode inside {MODE_S1, MODE_S2, MODE_NESTED});

  assume property (@(posedge clk_i) !walk_valid_i || int'(u_dut.u_queue.count) < int'(QUEUE_DEPTH));

  // environment: one answer for each read, lookup and update
  logic [SLOTS-1:0] read_owed;
  logic [SLOTS-1:0] lookup_owed;
  logic [SLOTS-1:0] update_owed;

  for (genvar i = 0; i < SLOTS; i++) begin : g_owed
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        read_owed[i]   <= 1'b0;
        lookup_owed[i] <= 1'b0;
        update_owed[i] <= 1'b0;
      end else begin
        if (mem_rd.req_valid && rd_ready_i && mem_rd.req_tag == MEM_TAG_W'(i)) begin
          read_owed[i] <= 1'b1;
        end else if (rd_rsp_valid_i && rd_rsp_tag_i == MEM_TAG_W'(i)) begin
          read_owed[i] <= 1'b0;
        end
        if (wc.lookup_valid && wc.lookup_slot == WALK_SLOT_W'(i)) begin
          lookup_owed[i] <= 1'b1;
        end else if (result_valid_i && result_slot_i == WALK_SLOT_W'(i)) begin
          lookup_owed[i] <= 1'b0;
        end
        if (mem_wr.req_valid && wr_ready_i && mem_wr.req_tag == MEM_TAG_W'(i)) begin
          update_owed[i] <= 1'b1;
        end else if (wr_rsp_valid_i && wr_rsp_tag_i == MEM_TAG_W'(i)) begin
          update_owed[i] <= 1'b0;
        end
      end
    end
  end

  assume property (@(posedge clk_i) !rd_rsp_valid_i ||
      (int'(rd_rsp_tag_i) < int'(SLOTS) && read_owed[rd_rsp_tag_i]));
  assume property (@(posedge clk_i) !result_valid_i ||
      (int'(result_slot_i) < int'(SLOTS) && lookup_owed[result_slot_i]));
  assume property (@(posedge clk_i) !wr_rsp_valid_i ||
      (int'(wr_rsp_tag_i) < int'(SLOTS) && update_owed[wr_rsp_tag_i]));

  // a step, lookup or update keeps the walk's key and stale flag and leaves the slot busy; the
  // proof with free steps assumes what the proof with the real steps asserts
  walk_slot_t [SLOTS-1:0] slots;

  for (genvar i = 0; i < SLOTS; i++) begin : g_slots
    assign slots[i] = u_dut.slot_q[i];
  end

  function automatic logic keeps(input walk_slot_t current, input walk_slot_t next);
    return next.key == current.key && next.stale == current.stale && next.state != WS_IDLE &&
        next.state <= WS_RESPOND;
  endfunction

  logic step_kept;
  logic lookup_kept;
  logic update_kept;

  assign step_kept = !u_dut.pte_valid || keeps(u_dut.pte_walk, u_dut.stepped);
  assign lookup_kept = !result_valid_i || keeps(
      slots[result_slot_i[$clog2(SLOTS)-1:0]], u_dut.looked_up
  );
  assign update_kept = !u_dut.updated_valid || keeps(
      slots[u_dut.updated_slot[$clog2(SLOTS)-1:0]], u_dut.updated
  );

  if (STEP_FREE) begin : g_step_free
    assume property (@(posedge clk_i) !initialized || step_kept);
    assume property (@(posedge clk_i) !initialized || lookup_kept);
    assume property (@(posedge clk_i) !initialized || update_kept);
  end else begin : g_step
    a_step_kept :
    assert property (@(posedge clk_i) !initialized || step_kept);
    a_lookup_kept :
    assert property (@(posedge clk_i) !initialized || lookup_kept);
    a_update_kept :
    assert property (@(posedge clk_i) !initialized || update_kept);
  end

  // the most reads a walk can still make, the one already issued from a read state not included
  function automatic int unsigned budget(input walk_slot_t slot);
    int unsigned after;
    int unsigned retranslate;
    unique case (slot.s2_purpose)
      S2_TABLE: after = 5 * slot.s1_level + 5;
      S2_AD_TABLE: after = 4;
      default: after = 0;
    endcase
    retranslate = (slot.key.mode == MODE_NESTED && slot.s1_level == '0 && !slot.table_kept &&
                   !slot.table_dirty) ? 4 : 0;
    unique case (slot.state)
      WS_S1_LOOKUP, WS_S1_LOOKUP_WAIT: return WALK_MAX_READS;
      WS_S1_READ: return 5 * slot.s1_level + 5 + retranslate;
      WS_S1_READ_WAIT: return 5 * slot.s1_level + 4 + retranslate;
      WS_S2_LOOKUP, WS_S2_LOOKUP_WAIT: return 4 + after;
      WS_S2_READ: return slot.s2_level + 1 + after;
      WS_S2_READ_WAIT: return slot.s2_level + after;
      WS_UPDATE, WS_UPDATE_WAIT:
      return (slot.update_kind == UPD_TABLE_A) ? 5 * slot.s1_level + 5 : 0;
      default: return 0;
    endcase
  endfunction

  // slot ownership and the reads of each walk since its start or last restart
  logic [SLOTS-1:0] owned;
  logic [SLOTS-1:0] retire;
  logic [SLOTS-1:0] full_walk;
  logic [SLOTS-1:0][READ_COUNT_W-1:0] reads;

  for (genvar i = 0; i < SLOTS; i++) begin : g_slot
    logic start;
    logic read;
    logic answered;
    logic restart;

    assign start = u_dut.allocate && u_dut.free_one[i];
    assign read = u_dut.read_load && u_dut.read_grant[i];
    assign retire[i] = u_dut.respond_load && u_dut.respond_grant[i] && u_dut.respond_last;
    assign answered = u_dut.updated_valid && u_dut.updated_slot == MEM_TAG_W'(i) &&
        !u_dut.updated_err;
    assign restart = answered && u_dut.updated_original != slots[i].update_compare;

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        owned[i] <= 1'b0;
        reads[i] <= '0;
      end else begin
        if (start) begin
          owned[i] <= 1'b1;
        end else if (retire[i]) begin
          owned[i] <= 1'b0;
        end
        if (start || restart) begin
          reads[i] <= '0;
        end else if (read && reads[i] != '1) begin
          reads[i] <= reads[i] + 1'b1;
        end
      end
    end

    // every read, lookup and update in flight belongs to a slot waiting for it
    a_read_waiting :
    assert property (@(posedge clk_i) !initialized ||
        !(read_owed[i] || (u_dut.read_valid && mem_rd.req_tag == MEM_TAG_W'(i)) ||
          (u_dut.pte_valid && u_dut.pte_hit[i])) ||
        slots[i].state inside {WS_S1_READ_WAIT, WS_S2_READ_WAIT});

    a_lookup_waiting :
    assert property (@(posedge clk_i) !initialized ||
        !(lookup_owed[i] || (wc.lookup_valid && wc.lookup_slot == WALK_SLOT_W'(i))) ||
        slots[i].state inside {WS_S1_LOOKUP_WAIT, WS_S2_LOOKUP_WAIT});

    a_update_waiting :
    assert property (@(posedge clk_i) !initialized ||
        !(update_owed[i] || (u_dut.update_valid && mem_wr.req_tag == MEM_TAG_W'(i)) ||
          (u_dut.updated_valid && u_dut.updated_slot == MEM_TAG_W'(i))) ||
        slots[i].state == WS_UPDATE_WAIT);

    // a slot starts a walk only when free, and holds it until its last answer
    a_start_free :
    assert property (@(posedge clk_i) !initialized || !start || !owned[i]);

    a_owned :
    assert property (@(posedge clk_i) !initialized || owned[i] == u_dut.slot_active[i]);

    a_retire_quiet :
    assert property (@(posedge clk_i) !initialized || !retire[i] ||
        (!read_owed[i] && !lookup_owed[i] && !update_owed[i]));

    // reads made since the start or the last restart plus the most still to come stay within 24
    a_read_bound :
    assert property (@(posedge clk_i) !initialized || !owned[i] || int'(reads[i]) + int'(budget(
        slots[i]
    )) <= int'(WALK_MAX_READS));

    // a nested Sv48x4 walk of 24 reads that sets every A on its way and A and D on both leaves
    if (COVER) begin : g_walk
      logic [2:0] table_accessed;
      logic s1_dirtied;
      logic s2_dirtied;
      logic restarted;
      logic clean_update;

      assign clean_update = answered && !restart && !slots[i].update_compare.a &&
          !slots[i].update_compare.d && slots[i].update_dirty;

      always_ff @(posedge clk_i) begin
        if (!rst_ni || start) begin
          table_accessed <= '0;
          s1_dirtied <= 1'b0;
          s2_dirtied <= 1'b0;
          restarted <= 1'b0;
        end else begin
          if (answered && !restart && slots[i].update_kind == UPD_TABLE_A) begin
            table_accessed <= table_accessed + 1'b1;
          end
          if (clean_update && slots[i].update_kind == UPD_S1_LEAF) begin
            s1_dirtied <= 1'b1;
          end
          if (clean_update && slots[i].update_kind == UPD_S2_FINAL) begin
            s2_dirtied <= 1'b1;
          end
          if (restart) begin
            restarted <= 1'b1;
          end
        end
      end

      assign full_walk[i] = retire[i] && !slots[i].fault && slots[i].key.mode == MODE_NESTED &&
          slots[i].key.s1_fmt == S1_SV48 && slots[i].key.s2_fmt == S2_SV48X4 &&
          int'(reads[i]) == int'(WALK_MAX_READS) && table_accessed == 3'd4 && s1_dirtied &&
          s2_dirtied && !restarted;
    end else begin : g_no_cover
      assign full_walk[i] = 1'b0;
    end
  end

  if (COVER) begin : g_cover
    c_walk_24_reads :
    cover property (@(posedge clk_i) initialized && full_walk != '0);
  end

  // the cover's memory holds a pointer to guest page 1 above level 0 and a leaf without A and D at
  // level 0, at both stages, and every AtomicCompare finds its compare value
  function automatic pte_t cover_pte(input walk_slot_t slot);
    pte_t pte;
    logic [LEVEL_W-1:0] level;
    level = (slot.state == WS_S2_READ_WAIT) ? slot.s2_level : slot.s1_level;
    pte = '0;
    pte.v = 1'b1;
    pte.ppn = 1;
    if (level == '0) begin
      pte.r = 1'b1;
      pte.w = 1'b1;
      pte.u = 1'b1;
    end
    return pte;
  endfunction

  // the cover's environment sends one nested Sv48x4 write walk right after reset, takes every
  // request at once, answers it in the next cycle without an error, misses in the walk cache and
  // sends no invalidation, so the solver has only the path through the walker to find
  if (COVER) begin : g_cover_env
    logic pushed_once;
    walk_req_t walk;
    pte_t table_entry;
    logic [MEM_DATA_W-1:0] compare;

    always_comb begin
      walk = '0;
      walk.ctx.mode = MODE_NESTED;
      walk.ctx.s1_fmt = S1_SV48;
      walk.ctx.s2_fmt = S2_SV48X4;
      walk.ctx.ade = 1'b1;
      walk.ctx.s1_root = PPN_W'(2);
      walk.ctx.s2_root = PPN_W'(4);
      walk.req.req.vpn = VPN_W'(3);
      walk.req.req.access.write = 1'b1;
    end

    assign table_entry = cover_pte(slots[rd_rsp_tag_i[$clog2(SLOTS)-1:0]]);
    assign compare = slots[wr_rsp_tag_i[$clog2(SLOTS)-1:0]].update_compare;

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        pushed_once <= 1'b0;
      end else if (walk_valid_i) begin
        pushed_once <= 1'b1;
      end
    end

    assume property (@(posedge clk_i) !initialized || rst_ni);
    assume property (@(posedge clk_i) walk_valid_i == (initialized && rst_ni && !pushed_once));
    assume property (@(posedge clk_i) !walk_valid_i || walk_i == walk);
    assume property (@(posedge clk_i) !watch_i && rd_ready_i && wr_ready_i && rsp_ready_i &&
        !inval_valid_i);
    assume property (@(posedge clk_i) !result_hit_i && !result_page_hit_i && !rd_rsp_err_i &&
        !wr_rsp_err_i);
    assume property (@(posedge clk_i) rd_rsp_valid_i == (read_owed != '0) &&
        result_valid_i == (lookup_owed != '0) && wr_rsp_valid_i == (update_owed != '0));
    assume property (@(posedge clk_i) !rd_rsp_valid_i || rd_rsp_data_i == table_entry);
    assume property (@(posedge clk_i) !wr_rsp_valid_i || wr_rsp_data_i == compare);
  end

  // copies of the slot arrays, indexed by the watched slot below
  logic [SLOTS-1:0][WAITER_COUNT_W-1:0] waiter_count;
  logic [SLOTS-1:0][WAITER_W-1:0] respond_index;
  logic [SLOTS-1:0][WAITERS-1:0] waiter_mark;

  for (genvar i = 0; i < SLOTS; i++) begin : g_copy
    assign waiter_count[i]  = u_dut.waiter_count[i];
    assign respond_index[i] = u_dut.respond_index[i];
    for (genvar w = 0; w < WAITERS; w++) begin : g_waiter
      assign waiter_mark[i][w] = marked(u_dut.waiters[i][w].req);
    end
  end

  // one request followed from its push to its answer
  typedef enum logic [2:0] {
    W_NONE,
    W_QUEUED,
    W_SLOT,
    W_ANSWER,
    W_DONE
  } watch_e;

  watch_e                   watch;
  logic   [WALK_SLOT_W-1:0] watch_slot;
  logic   [   WAITER_W-1:0] watch_pos;
  logic                     watch_stale;
  logic                     watch_pin;
  logic                     watch_filled;
  logic                     just_loaded;
  logic                     pushed;
  logic                     taken;
  logic                     loaded;
  logic                     answered;
  logic   [WALK_SLOT_W-1:0] take_slot;
  logic   [   WAITER_W-1:0] take_pos;

  assign pushed = walk_valid_i && watch_i && watch == W_NONE;
  assign taken = u_dut.head_take && marked(u_dut.head.req);
  assign loaded = u_dut.respond_load &&
      waiter_mark[u_dut.respond_slot][respond_index[u_dut.respond_slot]];
  assign answered = rsp_out.valid && marked(rsp_out.data.req);

  always_comb begin
    take_slot = '0;
    take_pos  = '0;
    for (int i = 0; i < SLOTS; i++) begin
      if (u_dut.allocate && u_dut.free_one[i]) begin
        take_slot = WALK_SLOT_W'(i);
      end
      if (u_dut.attach && u_dut.attach_one[i]) begin
        take_slot = WALK_SLOT_W'(i);
        take_pos  = waiter_count[i][WAITER_W-1:0];
      end
    end
  end

  assume property (@(posedge clk_i) !walk_valid_i || marked(walk_i.req) == pushed);

  // the slot whose first answer was loaded in the cycle before a fill
  logic                   first_load;
  logic                   fill_owed;
  logic [WALK_SLOT_W-1:0] fill_slot;
  logic                   fill_to_watch;

  assign first_load = u_dut.respond_load && respond_index[u_dut.respond_slot] == '0;
  assign fill_to_watch = fill_out.valid && watch inside {W_SLOT, W_ANSWER} &&
      watch_slot == fill_slot;

  always_ff @(posedge clk_i) begin
    fill_owed   <= rst_ni && first_load;
    just_loaded <= rst_ni && loaded;
    if (first_load) begin
      fill_slot <= WALK_SLOT_W'(u_dut.respond_slot);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      watch <= W_NONE;
      watch_slot <= '0;
      watch_pos <= '0;
      watch_stale <= 1'b0;
      watch_pin <= 1'b0;
      watch_filled <= 1'b0;
    end else begin
      unique case (watch)
        W_NONE: begin
          if (pushed) begin
            watch <= W_QUEUED;
            watch_stale <= walk_i.stale || inval_valid_i;
          end
        end
        W_QUEUED: begin
          if (taken) begin
            watch <= W_SLOT;
            watch_pin <= u_dut.head.req.pin;
            watch_slot <= take_slot;
            watch_pos <= take_pos;
          end
        end
        W_SLOT: begin
          if (loaded) begin
            watch <= W_ANSWER;
          end
        end
        W_ANSWER: begin
          if (answered && rsp_ready_i) begin
            watch <= W_DONE;
          end
        end
        default: ;
      endcase
      if (inval_valid_i && watch != W_NONE) begin
        watch_stale <= 1'b1;
      end
      if (fill_to_watch) begin
        watch_filled <= 1'b1;
      end
    end
  end

  // with the queue's outputs free, what the queue's own proof asserts
  logic at_head;

  assign at_head = u_dut.head_valid && marked(u_dut.head.req);

  if (QUEUE_FREE) begin : g_queue_free
    assume property (@(posedge clk_i) !initialized || !at_head || watch == W_QUEUED);
    assume property (@(posedge clk_i) !initialized || watch != W_QUEUED || u_dut.queue_busy);
    assume property (@(posedge clk_i) !initialized || !at_head || !watch_stale || u_dut.head.stale);
    assume property (@(posedge clk_i) !initialized || watch != W_QUEUED || !watch_stale ||
        u_dut.queue_stale);
  end

  // taken from the queue, loaded into the answer register and answered only once
  a_take_once :
  assert property (@(posedge clk_i) !initialized || !taken || watch == W_QUEUED);

  a_load_once :
  assert property (@(posedge clk_i) !initialized || !loaded ||
      (watch == W_SLOT && u_dut.respond_slot == watch_slot &&
       respond_index[watch_slot] == watch_pos));

  // only a PIN's answer that carries its walk's fill is held, for the cycle after its load
  a_answer_once :
  assert property (@(posedge clk_i) !initialized || (answered ? watch == W_ANSWER :
      (watch != W_ANSWER || (just_loaded && watch_pin))));

  // never lost on the way
  a_kept_queue :
  assert property (@(posedge clk_i) !initialized || watch != W_QUEUED || u_dut.u_queue.busy_o);

  a_kept_slot :
  assert property (@(posedge clk_i) !initialized || watch != W_SLOT ||
      (owned[watch_slot] && WAITER_COUNT_W'(watch_pos) < waiter_count[watch_slot] &&
       respond_index[watch_slot] <= watch_pos && waiter_mark[watch_slot][watch_pos]));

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
    for (int i = 0; i < SLOTS; i++) begin
      if (u_dut.attach && u_dut.attach_one[i] && !same_walk(slots[i], u_dut.head)) begin
        merge_ok = 1'b0;
      end
    end
  end

  a_merge_key :
  assert property (@(posedge clk_i) !initialized || merge_ok);

  // the watched request sits in one waiter entry at a time, which is stale if it was stale
  logic one_place;

  always_comb begin
    one_place = 1'b1;
    for (int i = 0; i < SLOTS; i++) begin
      for (int w = 0; w < WAITERS; w++) begin
        if (owned[i] && WAITER_W'(w) >= respond_index[i] &&
            WAITER_COUNT_W'(w) < waiter_count[i] && waiter_mark[i][w] &&
            !(watch == W_SLOT && watch_slot == WALK_SLOT_W'(i) && watch_pos == WAITER_W'(w))) begin
          one_place = 1'b0;
        end
      end
    end
  end

  a_one_place :
  assert property (@(posedge clk_i) !initialized || one_place);

  a_stale_slot :
  assert property (@(posedge clk_i) !initialized || watch != W_SLOT || !watch_stale ||
      slots[watch_slot].stale);

  // a request that was inside at an invalidation keeps the walker stale and is answered stale
  // except a PIN whose walk's fill has left
  a_stale_held :
  assert property (@(posedge clk_i) !initialized || !watch_stale || (watch_pin && watch_filled) ||
      !(watch inside {W_QUEUED, W_SLOT, W_ANSWER}) || sync.ptw_stale);

  a_stale_answer :
  assert property (@(posedge clk_i) !initialized || !watch_stale || !answered ||
      rsp_out.data.stale || (watch_pin && watch_filled));

  // a fill follows the first answer of its walk, and carries the pin flag exactly when a PIN
  // waits on that walk
  logic pin_waiting;

  always_comb begin
    pin_waiting = 1'b0;
    for (int w = 0; w < WAITERS; w++) begin
      if (WAITER_COUNT_W'(w) < waiter_count[fill_slot] && u_dut.waiters[fill_slot][w].req.pin) begin
        pin_waiting = 1'b1;
      end
    end
  end

  a_fill_first :
  assert property (@(posedge clk_i) !initialized || !fill_out.valid || fill_owed);

  a_pin_fill :
  assert property (@(posedge clk_i) !initialized || !fill_out.valid ||
      fill_out.data.pin == pin_waiting);

  a_pin_watched :
  assert property (@(posedge clk_i) !initialized || !fill_to_watch || !watch_pin || watch_stale ||
      fill_out.data.pin);

  // a PIN on a walk whose fill has left passed the walk's checks, which are its own, so a pinned
  // fill never stays behind a PIN that ends with a fault
  a_pin_fill_ok :
  assert property (@(posedge clk_i) !initialized || !answered || !watch_pin || !watch_filled ||
      rsp_out.data.status == XS_OK);

  // a PIN's OK answer is fresh exactly when its walk's fill has left
  a_pin_answer :
  assert property (@(posedge clk_i) !initialized || !answered || !watch_pin ||
      rsp_out.data.status != XS_OK || rsp_out.data.stale == !watch_filled);

endmodule
