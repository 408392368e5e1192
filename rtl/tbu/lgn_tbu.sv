module lgn_tbu
  import lgn_pkg::*;
  import lgn_tbu_pkg::*;
#(
    parameter int unsigned UTLB_ENTRIES   = lgn_pkg::UTLB_ENTRIES,
    parameter int unsigned MB_DEPTH       = lgn_pkg::MB_DEPTH,
    parameter int unsigned DS_OUTSTANDING = lgn_pkg::DS_OUTSTANDING
) (
    input logic clk_i,
    input logic rst_ni,

    lgn_axi_if.slave up,
    lgn_axi_if.master dn,
    lgn_xreq_if.tbu xreq,
    lgn_tbu_ctl_if.tbu ctl
);

  // derived from the sizes: transaction table entries and their index
  localparam int unsigned TBL_DEPTH = DS_OUTSTANDING;
  localparam int unsigned TBL_IDX_W = (TBL_DEPTH > 1) ? $clog2(TBL_DEPTH) : 1;
  // contexts ({DID, PID}) that the micro-TLB entries may name at once
  localparam int unsigned UTLB_CTX_SLOTS = 4;

  // Sizes the logic supports: two micro-TLB entries, one miss-buffer entry kept for demand
  // misses beside one for a prefetch, one table entry for each channel, and no more than the
  // package sizes, which the interfaces and the central path are built for.
  if ((UTLB_ENTRIES < 2) || (UTLB_ENTRIES > lgn_pkg::UTLB_ENTRIES)) begin : g_utlb_size_check
    $error("lgn_tbu: UTLB_ENTRIES %0d is outside 2 to %0d", UTLB_ENTRIES, lgn_pkg::UTLB_ENTRIES);
  end
  if ((MB_DEPTH < 2) || (MB_DEPTH > lgn_pkg::MB_DEPTH) || (MB_DEPTH > (1 << MB_IDX_W)))
  begin : g_mb_size_check
    $error("lgn_tbu: MB_DEPTH %0d is outside 2 to %0d", MB_DEPTH, lgn_pkg::MB_DEPTH);
  end
  if ((DS_OUTSTANDING < 2) || (DS_OUTSTANDING > lgn_pkg::DS_OUTSTANDING)) begin : g_ds_size_check
    $error("lgn_tbu: DS_OUTSTANDING %0d is outside 2 to %0d", DS_OUTSTANDING,
           lgn_pkg::DS_OUTSTANDING);
  end

  // upstream address handshakes
  ax_t new_ax[2];
  logic [1:0] new_valid;
  logic [1:0] new_ready;
  logic [1:0] new_fire;
  logic [1:0] accept_room;
  logic [TBL_IDX_W-1:0] new_index[2];

  always_comb begin
    new_ax[0].attr.id = up.ar_id;
    new_ax[0].attr.len = up.ar_len;
    new_ax[0].attr.size = up.ar_size;
    new_ax[0].attr.burst = up.ar_burst;
    new_ax[0].attr.lock = up.ar_lock;
    new_ax[0].attr.cache = up.ar_cache;
    new_ax[0].attr.prot = up.ar_prot;
    new_ax[0].attr.qos = up.ar_qos;
    new_ax[0].attr.region = up.ar_region;
    new_ax[0].attr.user = up.ar_user;
    new_ax[0].attr.atop = '0;
    new_ax[0].addr = up.ar_addr;

    new_ax[1].attr.id = up.aw_id;
    new_ax[1].attr.len = up.aw_len;
    new_ax[1].attr.size = up.aw_size;
    new_ax[1].attr.burst = up.aw_burst;
    new_ax[1].attr.lock = up.aw_lock;
    new_ax[1].attr.cache = up.aw_cache;
    new_ax[1].attr.prot = up.aw_prot;
    new_ax[1].attr.qos = up.aw_qos;
    new_ax[1].attr.region = up.aw_region;
    new_ax[1].attr.user = up.aw_user;
    new_ax[1].attr.atop = up.aw_atop;
    new_ax[1].addr = up.aw_addr;
  end

  // The readies take a flop that is clear in reset, so nothing is accepted in reset and the first
  // cycle after it can.
  logic run_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  assign new_valid = {up.aw_valid, up.ar_valid};
  assign new_ready = accept_room & {2{run_q && !ctl.hold}};
  assign new_fire = new_valid & new_ready;
  assign up.ar_ready = new_ready[0];
  assign up.aw_ready = new_ready[1];

  // lookup ports: AR, AW, and the table or a prefetch
  lookup_t query[LOOKUP_PORTS];
  tag_t query_tag[LOOKUP_PORTS];
  logic [LOOKUP_PORTS-1:0] hit;
  held_t table_held;
  logic [LOOKUP_PORTS-1:0] match;
  logic [MB_IDX_W-1:0] match_slot[LOOKUP_PORTS];
  logic [LOOKUP_PORTS-1:0] alloc_active;
  logic [LOOKUP_PORTS-1:0] alloc_req;
  alloc_t alloc[LOOKUP_PORTS];
  logic [LOOKUP_PORTS-1:0] alloc_gnt;
  logic [MB_IDX_W-1:0] alloc_slot[LOOKUP_PORTS];
  logic prefetch_room;

  logic table_lookup;
  logic table_next_valid;
  lookup_t table_next_query;
  // query of the table's lookup port, chosen a cycle ahead between the table and the prefetches
  lookup_t port_query_q;

  logic [1:0] prefetch_valid_q;
  lookup_t prefetch_q[2];
  // the prefetch that the table's lookup port takes, registered beside its query
  logic [1:0] prefetch_take;
  logic [1:0] new_page;
  lookup_t page_query[2];

  // the registered lookup of AR and AW, one cycle after their handshake
  logic utlb_busy;
  logic [PF_DIST_W-1:0] pf_dist_q;
  logic [1:0] late_fire;
  logic [1:0] late_hit;
  lookup_t late_query[2];
  held_t late_held[2];
  logic [PPN_W-1:0] late_page[2];
  utlb_replace_t late_replace[2];
  utlb_replace_t table_replace;

  always_comb begin
    query[LP_AR] =
        lookup_of(1'b0, up.ar_addr[VA_W-1:PAGE_W], up.ar_user, up.ar_prot[2], up.ar_prot[0]);
    query[LP_AW] =
        lookup_of(1'b1, up.aw_addr[VA_W-1:PAGE_W], up.aw_user, up.aw_prot[2], up.aw_prot[0]);
    query[LP_TBL] = port_query_q;
    // the miss buffer is matched by the registered lookup of AR and AW
    query_tag[LP_AR] = late_query[0].tag;
    query_tag[LP_AW] = late_query[1].tag;
    query_tag[LP_TBL] = query[LP_TBL].tag;
  end

  always_comb begin
    // AR and AW allocate from their registered lookup, one cycle after the handshake
    alloc_active = {table_lookup || (|prefetch_take), late_fire};
    for (int ch = 0; ch < 2; ch++) begin
      alloc_req[ch] = late_fire[ch] && !late_hit[ch] && !match[ch];
      alloc[ch].owner_valid = 1'b1;
      alloc[ch].prefetch = 1'b0;
      alloc[ch].query = late_query[ch];
      alloc[ch].replace = late_replace[ch];
    end
    alloc_req[LP_TBL] = !hit[LP_TBL] && !match[LP_TBL] &&
        (table_lookup || ((|prefetch_take) && prefetch_room));
    alloc[LP_TBL].owner_valid = table_lookup;
    alloc[LP_TBL].prefetch = !table_lookup;
    alloc[LP_TBL].query = query[LP_TBL];
    alloc[LP_TBL].replace = table_replace;
  end

  // answers and markers
  logic answer;
  logic answer_fill;
  logic inval;
  alloc_t rsp_entry;
  logic resume_term;
  utlb_entry_t fill;
  logic [1:0] fill_filter;

  assign answer = xreq.rsp_valid && (xreq.rsp.kind == TRSP_XLATE);
  assign answer_fill = answer && (xreq.rsp.status == TBU_OK) && !xreq.rsp.stale;
  assign inval = xreq.rsp_valid && (xreq.rsp.kind == TRSP_INVAL);

  held_t rsp_held;
  logic  unused_rsp_vpn;

  always_comb begin
    fill.tag = rsp_entry.query.tag;
    fill.priv_seen = rsp_entry.query.access.priv;
    fill.xlate.kind = xreq.rsp.entry.kind;
    fill.xlate.vmid = xreq.rsp.entry.vmid;
    fill.xlate.asid = xreq.rsp.entry.asid;
    fill.xlate.is_global = xreq.rsp.entry.is_global;
    fill.xlate.size = xreq.rsp.entry.size;
    fill.xlate.s1_size = xreq.rsp.entry.s1_size;
    fill.xlate.ppn = xreq.rsp.entry.ppn;
    fill.xlate.perm = xreq.rsp.entry.perm;
    fill.xlate.dirty = xreq.rsp.entry.dirty;
    fill_filter = '0;
    if (!rsp_entry.prefetch) begin
      fill_filter[rsp_entry.query.access.write] = 1'b1;
    end
    rsp_held.kind = xreq.rsp.entry.kind;
    rsp_held.size = xreq.rsp.entry.size;
    rsp_held.ppn  = xreq.rsp.entry.ppn;
  end

  // the tag page number of the answer is not needed, the miss buffer keeps the full one, and
  // the owner flag is read inside the miss buffer
  assign unused_rsp_vpn = ^{xreq.rsp.entry.vpn, rsp_entry.owner_valid};

  lgn_tbu_utlb #(
      .UTLB_ENTRIES(UTLB_ENTRIES),
      .CTX_SLOTS   (UTLB_CTX_SLOTS)
  ) u_utlb (
      .clk_i,
      .rst_ni,
      .query_i        (query),
      .hit_o          (hit),
      .table_held_o   (table_held),
      .channel_fire_i (new_fire),
      .late_fire_o    (late_fire),
      .late_hit_o     (late_hit),
      .late_query_o   (late_query),
      .late_held_o    (late_held),
      .late_page_o    (late_page),
      .late_replace_o (late_replace),
      .table_replace_o(table_replace),
      .fill_valid_i   (answer_fill),
      .fill_i         (fill),
      .fill_replace_i (rsp_entry.replace),
      .fill_filter_i  (fill_filter),
      .fill_access_i  (rsp_entry.query.access),
      .inval_valid_i  (inval),
      .inval_i        (xreq.rsp.inval),
      .page_ahead_i   (pf_dist_q),
      .new_page_o     (new_page),
      .page_query_o   (page_query),
      .busy_o         (utlb_busy)
  );

  logic mb_stalled;
  logic mb_busy;

  lgn_tbu_miss_buffer #(
      .MB_DEPTH(MB_DEPTH)
  ) u_miss_buffer (
      .clk_i,
      .rst_ni,
      .alloc_active_i (alloc_active),
      .alloc_req_i    (alloc_req),
      .alloc_i        (alloc),
      .alloc_gnt_o    (alloc_gnt),
      .alloc_slot_o   (alloc_slot),
      .prefetch_room_o(prefetch_room),
      .match_tag_i    (query_tag),
      .match_hit_o    (match),
      .match_slot_o   (match_slot),
      .req_valid_o    (xreq.req_valid),
      .req_o          (xreq.req),
      .req_ready_i    (xreq.req_ready),
      .rsp_valid_i    (xreq.rsp_valid),
      .rsp_kind_i     (xreq.rsp.kind),
      .rsp_slot_i     (xreq.rsp.slot),
      .rsp_status_i   (xreq.rsp.status),
      .rsp_retry_i    (xreq.rsp.resume_retry),
      .rsp_entry_o    (rsp_entry),
      .resume_term_o  (resume_term),
      .stalled_o      (mb_stalled),
      .busy_o         (mb_busy)
  );

  // the prefetch distance, a configuration, taken through a register ahead of the page adders
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pf_dist_q <= '0;
    end else begin
      pf_dist_q <= ctl.pf_dist;
    end
  end

  // Next-page prefetch, one pending per channel, triggered by the registered lookup or a fill.
  logic [1:0] prefetch_valid_d;
  lookup_t prefetch_d[2];
  always_comb begin
    for (int ch = 0; ch < 2; ch++) begin
      prefetch_valid_d[ch] = prefetch_valid_q[ch];
      if (new_page[ch] && (pf_dist_q != '0)) begin
        prefetch_valid_d[ch] = 1'b1;
      end else if (prefetch_take[ch]) begin
        prefetch_valid_d[ch] = 1'b0;
      end
      prefetch_d[ch] = new_page[ch] ? page_query[ch] : prefetch_q[ch];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      prefetch_valid_q <= '0;
    end else begin
      prefetch_valid_q <= prefetch_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    prefetch_q <= prefetch_d;
  end

  // The table's lookup port takes the table's query, else the waiting prefetch of AR, else of AW.
  // The choice is made a cycle ahead from the next state of the same registers, so that no select
  // on the lookup grant lies ahead of the micro-TLB compare.
  logic [1:0] prefetch_next;
  assign prefetch_next[0] = !table_next_valid && prefetch_valid_d[0];
  assign prefetch_next[1] = !table_next_valid && !prefetch_valid_d[0] && prefetch_valid_d[1];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      prefetch_take <= '0;
    end else begin
      prefetch_take <= prefetch_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (prefetch_next[0]) begin
      port_query_q <= prefetch_d[0];
    end else if (prefetch_next[1]) begin
      port_query_q <= prefetch_d[1];
    end else begin
      port_query_q <= table_next_query;
    end
  end

  // transaction table and downstream
  logic [1:0] dn_room;
  logic [1:0] dn_load;
  logic [1:0] dn_fast;
  dn_ax_t dn_table_ax[2];
  dn_ax_t dn_fast_ax[2];
  logic r_last;
  logic [ID_W-1:0] r_id;
  logic b_done;
  logic [ID_W-1:0] b_id;
  logic rd_err_valid;
  logic [ID_W-1:0] rd_err_id;
  logic [LEN_W-1:0] rd_err_len;
  logic rd_err_hint;
  logic rd_err_take;
  logic rd_err_sent;
  logic [ID_W-1:0] rd_err_sent_id;
  logic wr_err_valid;
  logic [ID_W-1:0] wr_err_id;
  logic wr_err_hint;
  logic wr_err_take;
  logic [TBL_DEPTH-1:0] sent;
  logic [TBL_DEPTH-1:0] term;
  logic w_drop_done;
  logic [TBL_IDX_W-1:0] w_drop_index;
  logic order_busy;
  logic dn_busy;
  logic err_busy;
  logic prev_epoch_empty;

  lgn_tbu_order #(
      .DS_OUTSTANDING(DS_OUTSTANDING),
      .MB_DEPTH      (MB_DEPTH)
  ) u_order (
      .clk_i,
      .rst_ni,
      .accept_room_o      (accept_room),
      .new_index_o        (new_index),
      .new_fire_i         (new_fire),
      .new_ax_i           (new_ax),
      .new_hit_i          (hit[1:0]),
      .late_hit_i         (late_hit),
      .late_held_i        (late_held),
      .late_match_i       (match[1:0]),
      .late_match_slot_i  (match_slot[0:1]),
      .late_gnt_i         (alloc_gnt[1:0]),
      .late_gnt_slot_i    (alloc_slot[0:1]),
      .lookup_valid_o     (table_lookup),
      .lookup_next_valid_o(table_next_valid),
      .lookup_next_query_o(table_next_query),
      .lookup_hit_i       (hit[LP_TBL]),
      .lookup_held_i      (table_held),
      .lookup_match_i     (match[LP_TBL]),
      .lookup_match_slot_i(match_slot[LP_TBL]),
      .lookup_gnt_i       (alloc_gnt[LP_TBL]),
      .lookup_gnt_slot_i  (alloc_slot[LP_TBL]),
      .rsp_valid_i        (xreq.rsp_valid),
      .rsp_kind_i         (xreq.rsp.kind),
      .rsp_slot_i         (xreq.rsp.slot),
      .rsp_status_i       (xreq.rsp.status),
      .rsp_held_i         (rsp_held),
      .rsp_perm_i         (xreq.rsp.entry.perm),
      .rsp_dirty_i        (xreq.rsp.entry.dirty),
      .rsp_access_i       (rsp_entry.query.access),
      .resume_term_i      (resume_term),
      .dn_room_i          (dn_room),
      .dn_load_o          (dn_load),
      .dn_fast_o          (dn_fast),
      .dn_table_ax_o      (dn_table_ax),
      .dn_fast_ax_o       (dn_fast_ax),
      .dn_r_last_i        (r_last),
      .dn_r_id_i          (r_id),
      .dn_b_i             (b_done),
      .dn_b_id_i          (b_id),
      .rd_err_valid_o     (rd_err_valid),
      .rd_err_id_o        (rd_err_id),
      .rd_err_len_o       (rd_err_len),
      .rd_err_hint_o      (rd_err_hint),
      .rd_err_take_i      (rd_err_take),
      .rd_err_sent_i      (rd_err_sent),
      .rd_err_sent_id_i   (rd_err_sent_id),
      .wr_err_valid_o     (wr_err_valid),
      .wr_err_id_o        (wr_err_id),
      .wr_err_hint_o      (wr_err_hint),
      .wr_err_take_i      (wr_err_take),
      .sent_o             (sent),
      .term_o             (term),
      .w_drop_done_i      (w_drop_done),
      .w_drop_index_i     (w_drop_index),
      .prev_epoch_empty_o (prev_epoch_empty),
      .busy_o             (order_busy)
  );

  lgn_tbu_downstream #(
      .DS_OUTSTANDING(DS_OUTSTANDING)
  ) u_downstream (
      .clk_i,
      .rst_ni,
      .dn,
      .room_o        (dn_room),
      .load_i        (dn_load),
      .fast_i        (dn_fast),
      .table_ax_i    (dn_table_ax),
      .fast_ax_i     (dn_fast_ax),
      .fast_page_i   (late_page),
      .aw_fire_i     (new_fire[1]),
      .aw_index_i    (new_index[1]),
      .w_data_i      (up.w_data),
      .w_strb_i      (up.w_strb),
      .w_last_i      (up.w_last),
      .w_valid_i     (up.w_valid),
      .w_ready_o     (up.w_ready),
      .issued_i      (sent),
      .term_i        (term),
      .w_drop_done_o (w_drop_done),
      .w_drop_index_o(w_drop_index),
      .busy_o        (dn_busy)
  );

  lgn_tbu_error_resp u_error_resp (
      .clk_i,
      .rst_ni,
      .dn_r_valid_i    (dn.r_valid),
      .dn_r_ready_o    (dn.r_ready),
      .dn_r_id_i       (dn.r_id),
      .dn_r_data_i     (dn.r_data),
      .dn_r_resp_i     (dn.r_resp),
      .dn_r_last_i     (dn.r_last),
      .dn_b_valid_i    (dn.b_valid),
      .dn_b_ready_o    (dn.b_ready),
      .dn_b_id_i       (dn.b_id),
      .dn_b_resp_i     (dn.b_resp),
      .up_r_valid_o    (up.r_valid),
      .up_r_ready_i    (up.r_ready),
      .up_r_id_o       (up.r_id),
      .up_r_data_o     (up.r_data),
      .up_r_resp_o     (up.r_resp),
      .up_r_last_o     (up.r_last),
      .up_r_user_o     (up.r_user),
      .up_b_valid_o    (up.b_valid),
      .up_b_ready_i    (up.b_ready),
      .up_b_id_o       (up.b_id),
      .up_b_resp_o     (up.b_resp),
      .up_b_user_o     (up.b_user),
      .rd_err_valid_i  (rd_err_valid),
      .rd_err_id_i     (rd_err_id),
      .rd_err_len_i    (rd_err_len),
      .rd_err_hint_i   (rd_err_hint),
      .rd_err_take_o   (rd_err_take),
      .rd_err_sent_o   (rd_err_sent),
      .rd_err_sent_id_o(rd_err_sent_id),
      .wr_err_valid_i  (wr_err_valid),
      .wr_err_id_i     (wr_err_id),
      .wr_err_hint_i   (wr_err_hint),
      .wr_err_take_o   (wr_err_take),
      .r_last_o        (r_last),
      .r_id_o          (r_id),
      .b_o             (b_done),
      .b_id_o          (b_id),
      .busy_o          (err_busy)
  );

  // status
  logic addr_pending_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      addr_pending_q <= 1'b0;
    end else begin
      addr_pending_q <= ctl.hold && (up.ar_valid || up.aw_valid);
    end
  end

  // the counters take the events of a cycle as a count, straight from the registered lookup
  assign ctl.perf_xlate_count = 2'(late_fire[0]) + 2'(late_fire[1]);
  assign ctl.perf_utlb_hit_count = 2'(late_hit[0]) + 2'(late_hit[1]);
  assign ctl.addr_pending = addr_pending_q;
  assign ctl.stalled = mb_stalled;
  assign ctl.prev_epoch_empty = prev_epoch_empty;
  assign ctl.idle = !(order_busy || mb_busy || dn_busy || err_busy || (|prefetch_valid_q) ||
                      utlb_busy);

endmodule
