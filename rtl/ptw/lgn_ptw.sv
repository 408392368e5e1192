module lgn_ptw
  import lgn_pkg::*;
  import lgn_ptw_pkg::*;
#(
    parameter int unsigned WALK_SLOTS       = lgn_pkg::WALK_SLOTS,
    parameter int unsigned WALK_QUEUE_DEPTH = lgn_pkg::WALK_QUEUE_DEPTH
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
           lgn_flow_if.sink        walk_in,
           lgn_stream_if.source    rsp_out,
           lgn_flow_if.source      fill_out,
           lgn_flow_if.sink        inval_in,
           lgn_wc_if.walker        wc,
           lgn_mem_rd_if.requester mem_rd,
           lgn_mem_wr_if.requester mem_wr,
           lgn_sync_status_if.ptw  sync,
           lgn_perf_if.ptw         perf,
    output logic                   busy_o
);

  localparam int unsigned SLOT_W = $clog2(WALK_SLOTS);

  // sizes, never above the package values that fix the shared formats
  if (WALK_SLOTS < 2 || WALK_SLOTS > lgn_pkg::WALK_SLOTS) begin : g_slots_range
    $error("lgn_ptw: WALK_SLOTS %0d is outside 2 to %0d", WALK_SLOTS, lgn_pkg::WALK_SLOTS);
  end
  if (WALK_QUEUE_DEPTH < 2 || WALK_QUEUE_DEPTH > lgn_pkg::WALK_QUEUE_DEPTH) begin : g_queue_range
    $error(
        "lgn_ptw: WALK_QUEUE_DEPTH %0d is outside 2 to %0d",
        WALK_QUEUE_DEPTH,
        lgn_pkg::WALK_QUEUE_DEPTH
    );
  end

  logic inval;
  assign inval = inval_in.valid;

  // request queue
  logic head_valid;
  walk_req_t head;
  logic head_take;
  logic queue_stale;
  logic queue_busy;

  lgn_ptw_queue #(
      .WALK_QUEUE_DEPTH(WALK_QUEUE_DEPTH)
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (walk_in.valid),
      .push_data_i (walk_in.data),
      .inval_i     (inval),
      .head_valid_o(head_valid),
      .head_data_o (head),
      .head_take_i (head_take),
      .stale_o     (queue_stale),
      .busy_o      (queue_busy)
  );

  // walk slots
  walk_slot_t slot_q[WALK_SLOTS];
  walk_slot_t slot_d[WALK_SLOTS];
  waiter_t waiters[WALK_SLOTS][WAITERS];
  logic [WAITER_COUNT_W-1:0] waiter_count[WALK_SLOTS];
  logic [WAITER_W-1:0] respond_index[WALK_SLOTS];

  walk_state_e slot_state[WALK_SLOTS];
  logic [WALK_SLOTS-1:0] slot_active;
  logic [WALK_SLOTS-1:0] slot_stale;
  logic [WALK_SLOTS-1:0] slot_pin;
  logic [WALK_SLOTS-1:0] slot_filled;
  tlb_replace_t slot_replace[WALK_SLOTS];

  always_comb begin
    for (int i = 0; i < WALK_SLOTS; i++) begin
      slot_state[i]  = slot_q[i].state;
      slot_active[i] = slot_state[i] != WS_IDLE;
      slot_stale[i]  = slot_active[i] && slot_q[i].stale;
    end
  end

  // attach the head to a walk of the same key, else start a walk
  walk_key_t head_key;
  waiter_t head_waiter;
  walk_slot_t new_slot;

  always_comb begin
    head_key.mode = head.ctx.mode;
    head_key.s1_fmt = head.ctx.s1_fmt;
    head_key.s2_fmt = head.ctx.s2_fmt;
    head_key.ade = head.ctx.ade;
    head_key.sum = head.ctx.sum;
    head_key.prefetch = head.req.req.prefetch;
    head_key.vmid = head.ctx.vmid;
    head_key.asid = head.ctx.asid;
    head_key.s1_root = head.ctx.s1_root;
    head_key.s2_root = head.ctx.s2_root;
    head_key.vpn = head.req.req.vpn;
    head_key.access = head.req.req.access;
    head_key.ctx_idx = head.ctx_idx;
    head_waiter.req = head.req;
    head_waiter.ctx_stall = head.ctx.stall;
    head_waiter.ctx_suppress = head.ctx.suppress;
    head_waiter.ctx_pide = head.ctx.pide;
    head_waiter.ctx_pre = head.ctx.pre;
  end

  always_comb begin
    new_slot = '0;
    new_slot.key = head_key;
    new_slot.stale = head.stale || inval;
    if (head_key.mode == MODE_S2) begin
      new_slot.final_gppn = head_key.vpn[GPPN_W-1:0];
      new_slot = start_s2(new_slot, head_key.vpn, S2_FINAL);
    end else begin
      new_slot.state = WS_S1_LOOKUP;
    end
  end

  logic [WALK_SLOTS-1:0] attach_match;
  logic [WALK_SLOTS-1:0] attach_one;
  logic [WALK_SLOTS-1:0] free_one;
  logic attach;
  logic allocate;

  // the key holds the privilege, SUM, A/D-update enable and prefetch flag, so every request on a
  // walk is checked as the walk was, and a PIN never joins a prefetch walk, which sets no A bit
  always_comb begin
    for (int i = 0; i < WALK_SLOTS; i++) begin
      walk_key_t slot_key;
      slot_key = slot_q[i].key;
      slot_key.ctx_idx = head_key.ctx_idx;
      attach_match[i] = slot_active[i] && slot_q[i].state != WS_RESPOND &&
          waiter_count[i] != WAITER_COUNT_W'(WAITERS) && slot_q[i].stale == head.stale &&
          slot_key == head_key;
    end
    attach_one = attach_match & ~(attach_match - 1'b1);
    free_one   = ~slot_active & ~(~slot_active - 1'b1);
  end

  assign attach = head_valid && attach_match != '0;
  assign allocate = head_valid && !attach && free_one != '0;
  assign head_take = attach || allocate;

  // walk-cache lookups, one a cycle
  logic [WALK_SLOTS-1:0] lookup_request;
  logic [WALK_SLOTS-1:0] lookup_grant;
  logic [SLOT_W-1:0] lookup_index;
  logic lookup_any;

  always_comb begin
    for (int i = 0; i < WALK_SLOTS; i++) begin
      lookup_request[i] = slot_state[i] inside {WS_S1_LOOKUP, WS_S2_LOOKUP};
    end
  end

  lgn_rr_arb #(
      .N(WALK_SLOTS)
  ) u_lookup_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (lookup_request),
      .advance_i    (1'b1),
      .grant_o      (lookup_grant),
      .grant_index_o(lookup_index),
      .grant_valid_o(lookup_any)
  );

  logic lookup_valid;
  logic lookup_stage2;

  assign lookup_stage2 = slot_q[lookup_index].state == WS_S2_LOOKUP;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      lookup_valid <= 1'b0;
    end else begin
      lookup_valid <= lookup_any;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup_any) begin
      wc.lookup_slot <= WALK_SLOT_W'(lookup_index);
      wc.lookup_stage2 <= lookup_stage2;
      wc.lookup_nested <= slot_q[lookup_index].key.mode == MODE_NESTED;
      wc.lookup_format <= lookup_stage2 ? slot_q[lookup_index].key.s2_fmt :
          slot_q[lookup_index].key.s1_fmt;
      wc.lookup_vmid <= slot_q[lookup_index].key.vmid;
      wc.lookup_asid <= slot_q[lookup_index].key.asid;
      wc.lookup_page <= lookup_stage2 ? slot_q[lookup_index].s2_gppn :
          slot_q[lookup_index].key.vpn[TAG_VPN_W-1:0];
    end
  end

  assign wc.lookup_valid = lookup_valid;

  walk_slot_t looked_up;

  assign looked_up = apply_lookup(
      slot_q[wc.result_slot[SLOT_W-1:0]],
      wc.result_hit,
      wc.result_level,
      wc.result_ppn,
      wc.result_global,
      wc.result_page_hit,
      wc.result_page_ppn,
      wc.result_page_write
  );

  // table reads, one request a cycle
  logic [WALK_SLOTS-1:0] read_request;
  logic [WALK_SLOTS-1:0] read_grant;
  logic [SLOT_W-1:0] read_index;
  logic read_any;
  logic read_load;
  logic read_valid;

  always_comb begin
    for (int i = 0; i < WALK_SLOTS; i++) begin
      read_request[i] = slot_state[i] inside {WS_S1_READ, WS_S2_READ};
    end
  end

  assign read_load = read_any && (!read_valid || mem_rd.req_ready);

  lgn_rr_arb #(
      .N(WALK_SLOTS)
  ) u_read_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (read_request),
      .advance_i    (read_load),
      .grant_o      (read_grant),
      .grant_index_o(read_index),
      .grant_valid_o(read_any)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_valid <= 1'b0;
    end else if (read_load) begin
      read_valid <= 1'b1;
    end else if (mem_rd.req_ready) begin
      read_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_load) begin
      mem_rd.req_addr <= slot_q[read_index].pte_addr;
      mem_rd.req_tag  <= MEM_TAG_W'(read_index);
    end
  end

  assign mem_rd.req_valid = read_valid;
  assign mem_rd.req_beats = '0;

  // PTE stage, one read response a cycle
  logic pte_valid;
  logic [WALK_SLOTS-1:0] pte_hit;
  pte_t pte_data;
  logic pte_err;
  walk_slot_t pte_walk;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pte_valid <= 1'b0;
    end else begin
      pte_valid <= mem_rd.rsp_valid && mem_rd.rsp_last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (mem_rd.rsp_valid) begin
      pte_data <= mem_rd.rsp_data;
      pte_err  <= mem_rd.rsp_err;
      for (int i = 0; i < WALK_SLOTS; i++) begin
        pte_hit[i] <= mem_rd.rsp_tag == MEM_TAG_W'(i);
      end
    end
  end

  // a registered one-hot select keeps the tag decode off the step path
  always_comb begin
    pte_walk = '0;
    for (int i = 0; i < WALK_SLOTS; i++) begin
      if (pte_hit[i]) begin
        pte_walk = pte_walk | slot_q[i];
      end
    end
  end

  walk_slot_t stepped;
  logic step_fill;
  logic step_fill_stage2;
  logic step_fill_table_page;
  logic step_fill_global;
  logic [LEVEL_W-1:0] step_fill_level;
  logic [TAG_VPN_W-1:0] step_fill_page;
  logic [GPPN_W-1:0] step_fill_ppn;
  logic step_fill_write;

  lgn_ptw_step u_step (
      .slot_i           (pte_walk),
      .pte_i            (pte_data),
      .err_i            (pte_err),
      .slot_o           (stepped),
      .fill_o           (step_fill),
      .fill_stage2_o    (step_fill_stage2),
      .fill_table_page_o(step_fill_table_page),
      .fill_global_o    (step_fill_global),
      .fill_level_o     (step_fill_level),
      .fill_page_o      (step_fill_page),
      .fill_ppn_o       (step_fill_ppn),
      .fill_write_o     (step_fill_write)
  );

  // walk-cache fills of walks that are not stale
  logic wc_fill_load;
  logic wc_fill_valid;

  assign wc_fill_load = pte_valid && step_fill && !pte_walk.stale && !inval;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wc_fill_valid <= 1'b0;
    end else begin
      wc_fill_valid <= wc_fill_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wc_fill_load) begin
      wc.fill_stage2 <= step_fill_stage2;
      wc.fill_table_page <= step_fill_table_page;
      wc.fill_nested <= pte_walk.key.mode == MODE_NESTED;
      wc.fill_format <= step_fill_stage2 ? pte_walk.key.s2_fmt : pte_walk.key.s1_fmt;
      wc.fill_vmid <= pte_walk.key.vmid;
      wc.fill_asid <= pte_walk.key.asid;
      wc.fill_global <= step_fill_global;
      wc.fill_level <= step_fill_level;
      wc.fill_page <= step_fill_page;
      wc.fill_ppn <= step_fill_ppn;
      wc.fill_write <= step_fill_write;
    end
  end

  assign wc.fill_valid = wc_fill_valid;

  // accessed/dirty updates
  logic [WALK_SLOTS-1:0] update_request;
  logic [WALK_SLOTS-1:0] update_grant;
  logic [SLOT_W-1:0] update_index;
  logic update_any;
  logic update_load;
  logic update_valid;

  always_comb begin
    for (int i = 0; i < WALK_SLOTS; i++) begin
      update_request[i] = slot_state[i] == WS_UPDATE;
    end
  end

  assign update_load = update_any && (!update_valid || mem_wr.req_ready);

  lgn_rr_arb #(
      .N(WALK_SLOTS)
  ) u_update_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (update_request),
      .advance_i    (update_load),
      .grant_o      (update_grant),
      .grant_index_o(update_index),
      .grant_valid_o(update_any)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      update_valid <= 1'b0;
    end else if (update_load) begin
      update_valid <= 1'b1;
    end else if (mem_wr.req_ready) begin
      update_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (update_load) begin
      mem_wr.req_addr <= slot_q[update_index].update_addr;
      mem_wr.req_tag <= MEM_TAG_W'(update_index);
      mem_wr.req_data <= {
        {(MEM_WR_BEATS - 2) {{MEM_DATA_W{1'b0}}}},
        set_accessed(slot_q[update_index].update_compare, slot_q[update_index].update_dirty),
        slot_q[update_index].update_compare
      };
    end
  end

  assign mem_wr.req_valid  = update_valid;
  assign mem_wr.req_beats  = MEM_WR_BEAT_W'(1);
  assign mem_wr.req_atomic = 1'b1;

  // compare value in beat 0 and swap value in beat 1
  assign mem_wr.req_strb   = {{(MEM_WR_BEATS - 2) {{MEM_STRB_W{1'b0}}}}, {2{{MEM_STRB_W{1'b1}}}}};

  logic updated_valid;
  logic [MEM_TAG_W-1:0] updated_slot;
  logic updated_err;
  logic [MEM_DATA_W-1:0] updated_original;
  walk_slot_t updated;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      updated_valid <= 1'b0;
    end else begin
      updated_valid <= mem_wr.rsp_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (mem_wr.rsp_valid) begin
      updated_slot <= mem_wr.rsp_tag;
      updated_err <= mem_wr.rsp_err;
      updated_original <= mem_wr.rsp_data;
    end
  end

  assign updated = apply_update(slot_q[updated_slot[SLOT_W-1:0]], updated_err, updated_original);

  // answers and main-TLB fills
  logic [WALK_SLOTS-1:0] respond_request;
  logic [WALK_SLOTS-1:0] respond_grant;
  logic [SLOT_W-1:0] respond_slot;
  logic respond_load;
  logic respond_last;
  logic respond_stale;
  logic respond_busy;
  logic fill_sent;
  logic [SLOT_W-1:0] fill_slot;
  walk_result_t responding;

  always_comb begin
    for (int i = 0; i < WALK_SLOTS; i++) begin
      respond_request[i] = slot_state[i] == WS_RESPOND;
    end
  end

  always_comb begin
    responding = '{
        stale: slot_q[respond_slot].stale,
        pin: slot_pin[respond_slot],
        filled: slot_filled[respond_slot],
        replace: slot_replace[respond_slot],
        fault: slot_q[respond_slot].fault,
        cause: slot_q[respond_slot].cause,
        s1_table_fault: slot_q[respond_slot].s1_table_fault,
        fault_gppn: slot_q[respond_slot].fault_gppn,
        mode: slot_q[respond_slot].key.mode,
        vmid: slot_q[respond_slot].key.vmid,
        asid: slot_q[respond_slot].key.asid,
        vpn: slot_q[respond_slot].key.vpn[TAG_VPN_W-1:0],
        ctx_idx: slot_q[respond_slot].key.ctx_idx,
        ppn: slot_q[respond_slot].result_ppn,
        s1_level: slot_q[respond_slot].s1_level,
        s2_level: slot_q[respond_slot].s2_leaf_level,
        s1_perm: '{
            r: slot_q[respond_slot].s1_pte.r,
            w: slot_q[respond_slot].s1_pte.w,
            x: slot_q[respond_slot].s1_pte.x,
            u: slot_q[respond_slot].s1_pte.u
        },
        s2_perm: '{
            r: slot_q[respond_slot].s2_pte.r,
            w: slot_q[respond_slot].s2_pte.w,
            x: slot_q[respond_slot].s2_pte.x,
            u: slot_q[respond_slot].s2_pte.u
        },
        s1_dirty: slot_q[respond_slot].s1_pte.d,
        s2_dirty: slot_q[respond_slot].s2_pte.d,
        s1_global: slot_q[respond_slot].s1_global || slot_q[respond_slot].s1_pte.g
    };
  end

  assign respond_last = WAITER_COUNT_W'(respond_index[respond_slot]) + 1'b1 ==
      waiter_count[respond_slot];

  lgn_ptw_respond #(
      .WALK_SLOTS(WALK_SLOTS)
  ) u_respond (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .inval_i    (inval),
      .request_i  (respond_request),
      .grant_o    (respond_grant),
      .slot_o     (respond_slot),
      .load_o     (respond_load),
      .walk_i     (responding),
      .waiter_i   (waiters[respond_slot][respond_index[respond_slot]]),
      .first_i    (respond_index[respond_slot] == '0),
      .rsp_out    (rsp_out),
      .fill_out   (fill_out),
      .fill_sent_o(fill_sent),
      .fill_slot_o(fill_slot),
      .stale_o    (respond_stale),
      .busy_o     (respond_busy)
  );

  // slot registers
  always_comb begin
    for (int i = 0; i < WALK_SLOTS; i++) begin
      slot_d[i] = slot_q[i];
      if (allocate && free_one[i]) begin
        slot_d[i] = new_slot;
      end
      if (lookup_any && lookup_grant[i]) begin
        slot_d[i].state = (slot_q[i].state == WS_S2_LOOKUP) ? WS_S2_LOOKUP_WAIT : WS_S1_LOOKUP_WAIT;
      end
      if (read_load && read_grant[i]) begin
        slot_d[i].state = (slot_q[i].state == WS_S2_READ) ? WS_S2_READ_WAIT : WS_S1_READ_WAIT;
      end
      if (update_load && update_grant[i]) begin
        slot_d[i].state = WS_UPDATE_WAIT;
      end
      if (wc.result_valid && wc.result_slot == WALK_SLOT_W'(i)) begin
        slot_d[i] = looked_up;
      end
      if (pte_valid && pte_hit[i]) begin
        slot_d[i] = stepped;
      end
      if (updated_valid && updated_slot == MEM_TAG_W'(i)) begin
        slot_d[i] = updated;
      end
      if (respond_load && respond_grant[i] && respond_last) begin
        slot_d[i].state = WS_IDLE;
      end
      if (inval) begin
        slot_d[i].stale = 1'b1;
      end
    end
  end

  // reset only the fields that steer a slot, to keep the late reset out of the payload enables,
  // because addresses, keys, PTEs and fault details are written at allocation and read only
  // while the slot is active
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < WALK_SLOTS; i++) begin
      slot_q[i] <= slot_d[i];
      if (!rst_ni) begin
        slot_q[i].state <= WS_IDLE;
        slot_q[i].stale <= 1'b0;
        slot_q[i].fault <= 1'b0;
        slot_q[i].s2_purpose <= S2_TABLE;
        slot_q[i].update_kind <= UPD_S1_LEAF;
        slot_q[i].s1_update <= 1'b0;
        slot_q[i].s2_update <= 1'b0;
        slot_q[i].table_update <= 1'b0;
        slot_q[i].table_kept <= 1'b0;
        slot_q[i].table_dirty <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < WALK_SLOTS; i++) begin
      if (!rst_ni) begin
        waiter_count[i]  <= '0;
        respond_index[i] <= '0;
      end else begin
        if (allocate && free_one[i]) begin
          waiter_count[i]  <= WAITER_COUNT_W'(1);
          respond_index[i] <= '0;
        end else if (attach && attach_one[i]) begin
          waiter_count[i] <= waiter_count[i] + 1'b1;
        end
        if (respond_load && respond_grant[i]) begin
          respond_index[i] <= respond_index[i] + 1'b1;
        end
      end
    end
  end

  // a PIN on the walk, and whether the walk's fill has left
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < WALK_SLOTS; i++) begin
      if (!rst_ni) begin
        slot_pin[i] <= 1'b0;
        slot_filled[i] <= 1'b0;
      end else if (allocate && free_one[i]) begin
        slot_pin[i] <= head.req.pin;
        slot_filled[i] <= 1'b0;
      end else begin
        if (attach && attach_one[i] && head.req.pin) begin
          slot_pin[i] <= 1'b1;
        end
        if (fill_sent && fill_slot == SLOT_W'(i)) begin
          slot_filled[i] <= 1'b1;
        end
      end
    end
  end

  // the replace hint of the request that started the walk
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < WALK_SLOTS; i++) begin
      if (allocate && free_one[i]) begin
        slot_replace[i] <= head.replace;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < WALK_SLOTS; i++) begin
      if (allocate && free_one[i]) begin
        waiters[i][0] <= head_waiter;
      end else if (attach && attach_one[i]) begin
        waiters[i][waiter_count[i][WAITER_W-1:0]] <= head_waiter;
      end
    end
  end

  // status
  logic perf_start;
  logic perf_read;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      perf_start <= 1'b0;
      perf_read  <= 1'b0;
    end else begin
      perf_start <= allocate;
      perf_read  <= mem_rd.req_valid && mem_rd.req_ready;
    end
  end

  assign perf.walk_start = perf_start;
  assign perf.walk_read = perf_read;

  assign sync.ptw_stale = queue_stale || slot_stale != '0 || respond_stale;

  assign busy_o = queue_busy || slot_active != '0 || lookup_valid || read_valid || pte_valid ||
      wc_fill_valid || update_valid || updated_valid || respond_busy ||
      perf_start || perf_read;

endmodule
