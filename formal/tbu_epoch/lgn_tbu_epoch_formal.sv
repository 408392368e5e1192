module lgn_tbu_epoch_formal
  import lgn_pkg::*;
  import lgn_tbu_pkg::*;
#(
    parameter int unsigned DS_OUTSTANDING = 4,
    parameter int unsigned MB_DEPTH       = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // upstream handshakes, two IDs
    input logic [1:0] new_valid_i,
    input logic [1:0] new_id_i,

    // lookups at the handshake, one cycle later, and on the table port
    input logic [1:0] hit_i,
    input logic [1:0] late_hit_i,
    input logic [1:0] late_match_i,
    input logic [1:0] late_gnt_i,
    input logic [1:0] late_match_slot_i,
    input logic [1:0] late_gnt_slot_i,
    input logic       lookup_hit_i,
    input logic       lookup_match_i,
    input logic       lookup_gnt_i,
    input logic       lookup_match_slot_i,
    input logic       lookup_gnt_slot_i,

    // answers and markers
    input logic          rsp_valid_i,
    input tbu_rsp_kind_e rsp_kind_i,
    input logic          rsp_slot_i,
    input tbu_status_e   rsp_status_i,
    input perm_t         rsp_perm_i,
    input logic          rsp_dirty_i,
    input access_t       rsp_access_i,
    input logic          resume_term_i,

    // downstream, completions and local errors
    input logic [1:0] dn_room_i,
    input logic       r_last_i,
    input logic       r_id_i,
    input logic       b_i,
    input logic       b_id_i,
    input logic       rd_err_take_i,
    input logic       rd_err_sent_i,
    input logic       wr_err_take_i,
    input logic       w_drop_done_i,
    input logic [1:0] w_drop_index_i,

    // one bound transaction to watch, the one at the handshake when a read binds two
    input logic watch_i,
    input logic watch_channel_i,
    input logic watch_fast_i
);

  localparam int unsigned DEPTH = DS_OUTSTANDING;
  localparam int unsigned IDX_W = $clog2(DEPTH);
  localparam int unsigned CNT_W = $clog2(DEPTH + 1) + 1;

  // start in reset
  logic initialized = 1'b0;

  always_ff @(posedge clk_i) begin
    initialized <= initialized || !rst_ni;
  end

  assume property (@(posedge clk_i) initialized || !rst_ni);

  // Epoch of the harness, toggled by every flip. A translation handed to the table carries in
  // bit 0 of its page the epoch in force after this cycle's marker, so that one taken before a
  // flip shows the old value at its binding.
  logic flip;
  logic epoch_q;
  logic stamp;
  logic late_stamp_q;

  assign flip  = rsp_valid_i && (rsp_kind_i == TRSP_FLIP);
  assign stamp = epoch_q ^ flip;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      epoch_q <= 1'b0;
    end else begin
      epoch_q <= stamp;
    end
  end

  // the translation of a handshake comes from its compare, one cycle later
  always_ff @(posedge clk_i) begin
    late_stamp_q <= stamp;
  end

  held_t held_stamped;
  held_t late_held_stamped[2];
  ax_t new_ax[2];
  logic [MB_IDX_W-1:0] match_slot[2];
  logic [MB_IDX_W-1:0] gnt_slot[2];

  always_comb begin
    held_stamped = '0;
    held_stamped.kind = KIND_S1;
    held_stamped.size = PAGE_4K;
    held_stamped.ppn[0] = stamp;
    for (int ch = 0; ch < 2; ch++) begin
      late_held_stamped[ch] = held_stamped;
      late_held_stamped[ch].ppn[0] = late_stamp_q;
      new_ax[ch] = '0;
      new_ax[ch].attr.id = ID_W'(new_id_i[ch]);
      match_slot[ch] = MB_IDX_W'(late_match_slot_i[ch]);
      gnt_slot[ch] = MB_IDX_W'(late_gnt_slot_i[ch]);
    end
  end

  logic [1:0] accept_room;
  logic [1:0] new_fire;
  logic [IDX_W-1:0] new_index[2];
  logic lookup_valid;
  lookup_t lookup_query;
  logic [1:0] dn_load;
  logic [1:0] dn_fast;
  dn_ax_t dn_table_ax[2];
  dn_ax_t dn_fast_ax[2];
  logic rd_err_valid;
  logic [ID_W-1:0] rd_err_id;
  logic [LEN_W-1:0] rd_err_len;
  logic wr_err_valid;
  logic [ID_W-1:0] wr_err_id;
  logic [DEPTH-1:0] dispatched;
  logic [DEPTH-1:0] term;
  logic prev_epoch_empty;
  logic busy;
  logic [2:0] err_count_q;
  logic [ID_W-1:0] err_id_q;

  assign new_fire = new_valid_i & accept_room & {2{rst_ni}};

  lgn_tbu_order #(
      .DS_OUTSTANDING(DS_OUTSTANDING),
      .MB_DEPTH      (MB_DEPTH)
  ) u_order (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .accept_room_o      (accept_room),
      .new_index_o        (new_index),
      .new_fire_i         (new_fire),
      .new_ax_i           (new_ax),
      .new_hit_i          (hit_i),
      .late_hit_i         (late_hit_i),
      .late_held_i        (late_held_stamped),
      .late_match_i       (late_match_i),
      .late_match_slot_i  (match_slot),
      .late_gnt_i         (late_gnt_i),
      .late_gnt_slot_i    (gnt_slot),
      .lookup_valid_o     (lookup_valid),
      .lookup_next_valid_o(),
      .lookup_next_query_o(lookup_query),
      .lookup_hit_i       (lookup_hit_i),
      .lookup_held_i      (held_stamped),
      .lookup_match_i     (lookup_match_i),
      .lookup_match_slot_i(MB_IDX_W'(lookup_match_slot_i)),
      .lookup_gnt_i       (lookup_gnt_i),
      .lookup_gnt_slot_i  (MB_IDX_W'(lookup_gnt_slot_i)),
      .rsp_valid_i        (rsp_valid_i),
      .rsp_kind_i         (rsp_kind_i),
      .rsp_slot_i         (MB_IDX_W'(rsp_slot_i)),
      .rsp_status_i       (rsp_status_i),
      .rsp_held_i         (held_stamped),
      .rsp_perm_i         (rsp_perm_i),
      .rsp_dirty_i        (rsp_dirty_i),
      .rsp_access_i       (rsp_access_i),
      .resume_term_i      (resume_term_i),
      .dn_room_i          (dn_room_i),
      .dn_load_o          (dn_load),
      .dn_fast_o          (dn_fast),
      .dn_table_ax_o      (dn_table_ax),
      .dn_fast_ax_o       (dn_fast_ax),
      .dn_r_last_i        (r_last_i),
      .dn_r_id_i          (ID_W'(r_id_i)),
      .dn_b_i             (b_i),
      .dn_b_id_i          (ID_W'(b_id_i)),
      .rd_err_valid_o     (rd_err_valid),
      .rd_err_id_o        (rd_err_id),
      .rd_err_len_o       (rd_err_len),
      .rd_err_hint_o      (),
      .rd_err_take_i      (rd_err_take_i),
      .rd_err_sent_i      (rd_err_sent_i),
      .rd_err_sent_id_i   (err_id_q),
      .wr_err_valid_o     (wr_err_valid),
      .wr_err_id_o        (wr_err_id),
      .wr_err_hint_o      (),
      .wr_err_take_i      (wr_err_take_i),
      .sent_o             (dispatched),
      .term_o             (term),
      .w_drop_done_i      (w_drop_done_i),
      .w_drop_index_i     (IDX_W'(w_drop_index_i)),
      .prev_epoch_empty_o (prev_epoch_empty),
      .busy_o             (busy)
  );

  // miss-buffer slots, kept as the translation port keeps them
  lgn_tbu_slot_env u_slot_env (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .late_match_i       (late_match_i),
      .late_gnt_i         (late_gnt_i),
      .late_match_slot_i  (late_match_slot_i),
      .late_gnt_slot_i    (late_gnt_slot_i),
      .lookup_match_i     (lookup_match_i),
      .lookup_gnt_i       (lookup_gnt_i),
      .lookup_match_slot_i(lookup_match_slot_i),
      .lookup_gnt_slot_i  (lookup_gnt_slot_i),
      .rsp_valid_i        (rsp_valid_i),
      .rsp_kind_i         (rsp_kind_i),
      .rsp_slot_i         (rsp_slot_i),
      .rsp_status_i       (rsp_status_i),
      .resume_term_i      (resume_term_i)
  );

  // the address register takes the handshake or the table, and the ID with it
  dn_ax_t loaded[2];
  logic [1:0] loaded_id;

  always_comb begin
    for (int ch = 0; ch < 2; ch++) begin
      loaded[ch] = dn_fast[ch] ? dn_fast_ax[ch] : dn_table_ax[ch];
      loaded_id[ch] = loaded[ch].attr.id[0];
    end
  end

  // bound and not yet complete, per channel and ID
  logic [3:0][CNT_W-1:0] bound;
  logic [1:0] done;
  logic [1:0] done_id;

  assign done    = {b_i, r_last_i};
  assign done_id = {b_id_i, r_id_i};

  // a binding counts here from the next cycle, because its address handshake comes one cycle
  // after the dispatch at the earliest and its response after that
  logic [1:0] load_q;
  logic [1:0] load_id_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      bound <= '0;
      load_q <= '0;
      load_id_q <= '0;
    end else begin
      load_q <= dn_load;
      load_id_q <= loaded_id;
      for (int ch = 0; ch < 2; ch++) begin
        for (int id = 0; id < 2; id++) begin
          bound[2*ch+id] <= bound[2*ch+id] + CNT_W'(load_q[ch] && (load_id_q[ch] == id[0])) -
              CNT_W'(done[ch] && (done_id[ch] == id[0]));
        end
      end
    end
  end

  // neighbours: downstream completes only bound transactions, an error is taken only when
  // offered, error bursts are sent in the order taken, and a write drops its data only once
  // terminated
  assume property (@(posedge clk_i) !r_last_i || bound[{1'b0, r_id_i}] != '0);
  assume property (@(posedge clk_i) !b_i || bound[{1'b1, b_id_i}] != '0);
  assume property (@(posedge clk_i) !rd_err_take_i || (rd_err_valid && err_count_q != 3'd4));
  assume property (@(posedge clk_i) !rd_err_sent_i || err_count_q != '0);
  assume property (@(posedge clk_i) !wr_err_take_i || wr_err_valid);
  assume property (@(posedge clk_i) !w_drop_done_i || term[IDX_W'(w_drop_index_i)]);

  // error bursts taken and not yet sent, oldest first: the last beat of one may still wait
  // upstream while the next ones are taken
  logic [3:0] err_ids_q;
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      err_count_q <= '0;
      err_ids_q   <= '0;
    end else begin
      if (rd_err_sent_i) begin
        err_ids_q <= err_ids_q >> 1;
      end
      if (rd_err_take_i) begin
        err_ids_q[err_count_q[1:0]-2'(rd_err_sent_i)] <= rd_err_id[0];
      end
      err_count_q <= err_count_q + 3'(rd_err_take_i) - 3'(rd_err_sent_i);
    end
  end

  assign err_id_q = ID_W'(err_ids_q[0]);

  // The events that the epoch counts take, as the table gives them: a direct dispatch follows a
  // handshake of the last cycle and takes its epoch, at most one read and one write complete in
  // a cycle, each in an epoch with a transaction bound two cycles before or earlier, and at most
  // DEPTH are bound. The proof of lgn_tbu_order_epoch assumes exactly these.
  logic [1:0] ev_table_load;
  logic [1:0] ev_late_fast;
  logic ev_late_epoch;
  logic [DEPTH-1:0] ev_r_done;
  logic [DEPTH-1:0] ev_b_done;
  logic [DEPTH-1:0] ev_epoch;
  logic ev_current;
  logic [1:0] fire_q;
  logic current_q;
  logic [1:0][CNT_W-1:0] ev_bound;
  logic [1:0][CNT_W-1:0] ev_bound_d;
  logic [1:0][1:0] ev_done;
  logic [1:0][1:0] ev_recent;

  assign ev_table_load = u_order.u_epoch.table_load_i;
  assign ev_late_fast  = u_order.u_epoch.late_fast_i;
  assign ev_late_epoch = u_order.u_epoch.late_epoch_i;
  assign ev_r_done     = u_order.u_epoch.r_done_i;
  assign ev_b_done     = u_order.u_epoch.b_done_i;
  assign ev_epoch      = u_order.u_epoch.epoch_i;
  assign ev_current    = u_order.u_epoch.epoch_o;

  always_comb begin
    for (int e = 0; e < 2; e++) begin
      ev_done[e] = 2'(|(ev_r_done & (e[0] ? ev_epoch : ~ev_epoch))) +
          2'(|(ev_b_done & (e[0] ? ev_epoch : ~ev_epoch)));
      ev_bound_d[e] = ev_bound[e] - CNT_W'(ev_done[e]);
      if (ev_current == e[0]) begin
        ev_bound_d[e] = ev_bound_d[e] + CNT_W'(ev_table_load[0]) + CNT_W'(ev_table_load[1]);
      end
      if (ev_late_epoch == e[0]) begin
        ev_bound_d[e] = ev_bound_d[e] + CNT_W'(ev_late_fast[0]) + CNT_W'(ev_late_fast[1]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ev_bound <= '0;
      ev_recent <= '0;
      fire_q <= '0;
      current_q <= 1'b0;
    end else begin
      ev_bound <= ev_bound_d;
      ev_recent[ev_current] <= 2'(ev_table_load[0]) + 2'(ev_table_load[1]);
      ev_recent[!ev_current] <= '0;
      fire_q <= new_fire;
      current_q <= ev_current;
    end
  end

  a_ev_late :
  assert property (@(posedge clk_i) !initialized ||
      ((ev_late_fast & ~fire_q) == '0 && (ev_late_fast == '0 || ev_late_epoch == current_q) &&
       ev_current == epoch_q));

  a_ev_one_done :
  assert property (@(posedge clk_i) !initialized ||
      ((ev_r_done & (ev_r_done - 1'b1)) == '0 && (ev_b_done & (ev_b_done - 1'b1)) == '0));

  a_ev_done_bound :
  assert property (@(posedge clk_i) !initialized ||
      (CNT_W'(ev_done[0]) + CNT_W'(ev_recent[0]) <= ev_bound[0] &&
       CNT_W'(ev_done[1]) + CNT_W'(ev_recent[1]) <= ev_bound[1]));

  a_ev_capacity :
  assert property (@(posedge clk_i) !initialized || ev_bound_d[0] + ev_bound_d[1] <= CNT_W'(DEPTH));

  // The entries each channel binds, and the bindings of the last cycle. An issue from the table
  // binds when it is chosen, and reaches the address register then or from the issue stage. A
  // hit at the handshake binds then too, so a read can bind two in one cycle.
  logic [1:0] bind_load;
  logic [IDX_W-1:0] load_index[2];
  logic [IDX_W-1:0] table_index[2];
  logic [1:0] bind_q;
  logic [1:0] fast_q;
  logic [IDX_W-1:0] load_index_q[2];
  logic [IDX_W-1:0] fast_index_q[2];
  logic [DEPTH-1:0] prior_q;
  logic [1:0] watch_fast;

  assign bind_load = u_order.table_load | dn_fast;

  always_comb begin
    for (int ch = 0; ch < 2; ch++) begin
      table_index[ch] = '0;
      for (int i = 0; i < DEPTH; i++) begin
        if (u_order.issue_now[ch][i]) begin
          table_index[ch] = table_index[ch] | IDX_W'(i);
        end
      end
      watch_fast[ch] = dn_fast[ch] && (!u_order.table_load[ch] || watch_fast_i);
      load_index[ch] = watch_fast[ch] ? new_index[ch] : table_index[ch];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      bind_q  <= '0;
      fast_q  <= '0;
      prior_q <= '0;
    end else begin
      bind_q  <= u_order.table_load;
      fast_q  <= dn_fast;
      prior_q <= u_order.issued & ~u_order.free_now;
    end
    load_index_q <= table_index;
    fast_index_q <= new_index;
  end

  // the entry in each channel's issue stage, bound and not yet loaded
  logic [IDX_W-1:0] stage_index[2];
  logic [1:0] stage_id;
  always_comb begin
    for (int ch = 0; ch < 2; ch++) begin
      stage_index[ch] = '0;
      for (int i = 0; i < DEPTH; i++) begin
        if (u_order.stage_entry[ch][i]) begin
          stage_index[ch] = stage_index[ch] | IDX_W'(i);
        end
      end
      stage_id[ch] = u_order.ax_view[stage_index[ch]].attr.id[0];
    end
  end

  // the entry each channel loads into its address register, from the stage or as it binds
  logic [IDX_W-1:0] dn_index[2];
  logic [IDX_W-1:0] dn_index_q[2];
  logic [1:0] direct;
  logic [1:0] direct_q;
  always_comb begin
    for (int ch = 0; ch < 2; ch++) begin
      direct[ch] = dn_fast[ch] || !u_order.stage_valid[ch];
      dn_index[ch] = dn_fast[ch] ? new_index[ch] :
          (u_order.stage_valid[ch] ? stage_index[ch] : table_index[ch]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      direct_q <= '0;
    end else begin
      direct_q <= dn_load & direct;
    end
    dn_index_q <= dn_index;
  end

  // ID of the watched binding: of the handshake, or of the chosen table entry
  logic [1:0] bind_id;
  always_comb begin
    for (int ch = 0; ch < 2; ch++) begin
      bind_id[ch] = new_id_i[ch];
      if (!watch_fast[ch]) begin
        bind_id[ch] = u_order.ax_view[load_index[ch]].attr.id[0];
      end
    end
  end

  // the watched binding: its channel, ID and epoch, and the bound ones of its ID ahead of it
  logic             watching;
  logic             watch_channel;
  logic             watch_id;
  logic             watch_epoch;
  logic [CNT_W-1:0] watch_ahead;
  logic [IDX_W-1:0] watch_index;
  logic             watch_done;

  assign watch_done = done[watch_channel] && (done_id[watch_channel] == watch_id);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      watching <= 1'b0;
      watch_channel <= 1'b0;
      watch_id <= 1'b0;
      watch_epoch <= 1'b0;
      watch_ahead <= '0;
      watch_index <= '0;
    end else if (!watching) begin
      if (watch_i && bind_load[watch_channel_i]) begin
        watching <= 1'b1;
        watch_channel <= watch_channel_i;
        watch_id <= bind_id[watch_channel_i];
        watch_epoch <= epoch_q;
        watch_index <= load_index[watch_channel_i];
        watch_ahead <= bound[{watch_channel_i, bind_id[watch_channel_i]}] +
            CNT_W'(load_q[watch_channel_i] && (load_id_q[watch_channel_i] ==
            bind_id[watch_channel_i])) +
            CNT_W'(u_order.stage_valid[watch_channel_i] &&
            (stage_id[watch_channel_i] == bind_id[watch_channel_i])) -
            CNT_W'(done[watch_channel_i] && (done_id[watch_channel_i] == bind_id[watch_channel_i]));
      end
    end else if (watch_done) begin
      if (watch_ahead == '0) begin
        watching <= 1'b0;
      end else begin
        watch_ahead <= watch_ahead - 1'b1;
      end
    end
  end

  // Invariants that tie the trackers above to the table and the epoch counts. They hold in every
  // reachable state and make the properties inductive.
  localparam logic [2:0] STATE_NEW = 3'd6;
  localparam logic [2:0] STATE_WAIT = 3'd1;
  localparam logic [2:0] STATE_LOOKUP = 3'd0;

  logic [DEPTH-1:0] valid;
  logic [DEPTH-1:0] write;
  logic [DEPTH-1:0] issued;
  logic [DEPTH-1:0] entry_epoch;
  logic [DEPTH-1:0] entry_id;
  logic [DEPTH-1:0] fast_late;
  logic [DEPTH-1:0] free_now;
  logic [DEPTH-1:0][DEPTH-1:0] depend;
  logic [DEPTH-1:0][2:0] state;

  always_comb begin
    valid = u_order.valid_q;
    write = u_order.write_q;
    issued = u_order.issued;
    entry_epoch = u_order.epoch_q;
    fast_late = u_order.fast_late;
    free_now = u_order.free_now;
    for (int i = 0; i < DEPTH; i++) begin
      entry_id[i] = u_order.ax_view[i].attr.id[0];
      depend[i] = u_order.dep_id_q[i];
      state[i] = u_order.state_q[i];
    end
  end

  function automatic logic [CNT_W-1:0] ones(input logic [DEPTH-1:0] bits);
    ones = '0;
    for (int i = 0; i < DEPTH; i++) begin
      ones = ones + CNT_W'(bits[i]);
    end
  endfunction

  // states, staged entries and lookups
  logic inv_entries;
  always_comb begin
    inv_entries = (u_order.staged_q == u_order.late_q) && (fire_q == u_order.late_q) &&
        ((u_order.late_fast_q & ~u_order.late_q) == '0) && (fast_q == u_order.late_fast_q) &&
        ((fast_q & ~load_q) == '0) && ((fast_q & ~direct_q) == '0) &&
        ((u_order.lookup_grant & (u_order.lookup_grant - 1'b1)) == '0) &&
        (!(u_order.late_q[0] && u_order.late_q[1]) ||
         u_order.staged_index_q[0] != u_order.staged_index_q[1]);
    for (int ch = 0; ch < 2; ch++) begin
      for (int i = 0; i < DEPTH; i++) begin
        if (u_order.staged_entry_q[ch][i] != (u_order.staged_index_q[ch] == IDX_W'(i))) begin
          inv_entries = 1'b0;
        end
      end
      if (u_order.late_q[ch]) begin
        inv_entries = inv_entries && valid[u_order.staged_index_q[ch]] &&
            state[u_order.staged_index_q[ch]] == STATE_NEW &&
            write[u_order.staged_index_q[ch]] == ch[0];
      end
    end
    for (int i = 0; i < DEPTH; i++) begin
      logic staged;
      staged = 1'b0;
      for (int ch = 0; ch < 2; ch++) begin
        staged = staged || (u_order.late_q[ch] && u_order.staged_index_q[ch] == IDX_W'(i));
      end
      if (state[i] == 3'd7 || (valid[i] && (state[i] == STATE_NEW) != staged)) begin
        inv_entries = 1'b0;
      end
      if (u_order.lookup_grant[i] && !(valid[i] && state[i] == STATE_LOOKUP)) begin
        inv_entries = 1'b0;
      end
    end
  end

  // Fields that the harness ties to zero stay zero, in the registers without a reset too: IDs
  // are 0 or 1, and a translation holds only the epoch bit of its page.
  ax_t   ax_used;
  held_t held_used;
  logic  inv_ids;

  always_comb begin
    ax_used = '0;
    ax_used.attr.id[0] = 1'b1;
    held_used = '0;
    held_used.ppn[0] = 1'b1;
    inv_ids = 1'b1;
    for (int i = 0; i < DEPTH; i++) begin
      if ((u_order.ax_q[i] & ~ax_used) != '0 || (u_order.held_q[i] & ~held_used) != '0) begin
        inv_ids = 1'b0;
      end
    end
    for (int ch = 0; ch < 2; ch++) begin
      if ((u_order.staged_ax_q[ch] & ~ax_used) != '0) begin
        inv_ids = 1'b0;
      end
    end
  end

  // Same-ID order: the older entries of a valid entry's channel and ID, a strict total order.
  // An entry staged in the last cycle is younger than every other.
  logic inv_order;
  always_comb begin
    inv_order = 1'b1;
    for (int i = 0; i < DEPTH; i++) begin
      for (int j = 0; j < DEPTH; j++) begin
        if (valid[i] && depend[i][j]) begin
          if (!valid[j] || write[j] != write[i] || entry_id[j] != entry_id[i] || i == j ||
              depend[j][i] || state[j] == STATE_NEW) begin
            inv_order = 1'b0;
          end
          for (int k = 0; k < DEPTH; k++) begin
            if (depend[j][k] && !depend[i][k]) begin
              inv_order = 1'b0;
            end
          end
        end
        if (valid[i] && valid[j] && i != j && write[i] == write[j] &&
            entry_id[i] == entry_id[j] && !depend[i][j] && !depend[j][i]) begin
          inv_order = 1'b0;
        end
      end
    end
  end

  // Bound entries: their older entries were bound before them, and the only ones bound in the
  // last cycle are the loads of that cycle.
  logic [9:0] inv_bound_clause;
  logic inv_bound;
  assign inv_bound = &inv_bound_clause;
  always_comb begin
    inv_bound_clause = '1;
    for (int i = 0; i < DEPTH; i++) begin
      logic loaded;
      loaded = 1'b0;
      for (int ch = 0; ch < 2; ch++) begin
        loaded = loaded || (bind_q[ch] && load_index_q[ch] == IDX_W'(i)) ||
            (fast_q[ch] && fast_index_q[ch] == IDX_W'(i));
      end
      if (prior_q[i] && !issued[i]) begin
        inv_bound_clause[0] = 1'b0;
      end
      if ((issued[i] || loaded) && (prior_q[i] == loaded)) begin
        inv_bound_clause[1] = 1'b0;
      end
      if (issued[i] && ((depend[i] & ~(issued & prior_q)) != '0)) begin
        inv_bound_clause[2] = 1'b0;
      end
      if (fast_late[i] && entry_epoch[i] != u_order.late_epoch_q) begin
        inv_bound_clause[3] = 1'b0;
      end
    end
    for (int ch = 0; ch < 2; ch++) begin
      if (bind_q[ch] && (write[load_index_q[ch]] != ch[0] || fast_late[load_index_q[ch]])) begin
        inv_bound_clause[4] = 1'b0;
      end
      if (fast_q[ch] && (write[fast_index_q[ch]] != ch[0] || !fast_late[fast_index_q[ch]] ||
                         fast_index_q[ch] != u_order.staged_index_q[ch])) begin
        inv_bound_clause[5] = 1'b0;
      end
      if (load_q[ch] && (!issued[dn_index_q[ch]] || write[dn_index_q[ch]] != ch[0] ||
                         entry_id[dn_index_q[ch]] != load_id_q[ch])) begin
        inv_bound_clause[6] = 1'b0;
      end
      if (direct_q[ch] && !(load_q[ch] && (fast_q[ch] ? (dn_index_q[ch] == fast_index_q[ch]) :
                                           (bind_q[ch] && dn_index_q[ch] == load_index_q[ch]))))
      begin
        inv_bound_clause[7] = 1'b0;
      end
      if (bind_q[ch] && !(direct_q[ch] && !fast_q[ch]) &&
          !(u_order.stage_valid[ch] && stage_index[ch] == load_index_q[ch])) begin
        inv_bound_clause[8] = 1'b0;
      end
      for (int id = 0; id < 2; id++) begin
        logic [CNT_W-1:0] bound_entries;
        bound_entries = ones(issued & (ch[0] ? write : ~write) & (id[0] ? entry_id : ~entry_id));
        if (bound[2*ch+id] > CNT_W'(DEPTH) ||
            bound[2*ch+id] + CNT_W'(load_q[ch] && load_id_q[ch] == id[0]) +
            CNT_W'(u_order.stage_valid[ch] && stage_id[ch] == id[0]) != bound_entries) begin
          inv_bound_clause[9] = 1'b0;
        end
      end
    end
  end

  // epoch counts against the bound entries of each epoch
  logic [1:0] table_loads_q;
  logic inv_count;
  always_comb begin
    inv_count = (ev_current == epoch_q) &&
        (u_order.late_q == '0 || current_q == u_order.late_epoch_q);
    table_loads_q = bind_q;
    for (int e = 0; e < 2; e++) begin
      logic [DEPTH-1:0] in_epoch;
      logic [DEPTH-1:0] loaded_in_epoch;
      logic [CNT_W-1:0] late_count;
      logic [CNT_W-1:0] counted;
      logic [CNT_W-1:0] completed;
      logic [CNT_W-1:0] bound_entries;
      logic [CNT_W-1:0] loaded_entries;
      in_epoch = issued & (e[0] ? entry_epoch : ~entry_epoch);
      loaded_in_epoch = '0;
      for (int ch = 0; ch < 2; ch++) begin
        if (table_loads_q[ch]) begin
          loaded_in_epoch[load_index_q[ch]] = in_epoch[load_index_q[ch]];
        end
      end
      late_count = (u_order.late_epoch_q == e[0]) ?
          CNT_W'(u_order.late_fast_q[0]) + CNT_W'(u_order.late_fast_q[1]) : '0;
      counted = CNT_W'(u_order.u_epoch.count_q[e]) + CNT_W'(u_order.u_epoch.pending_q[e]);
      completed = CNT_W'(u_order.u_epoch.done_q[e]);
      bound_entries = ones(in_epoch);
      loaded_entries = ones(loaded_in_epoch);
      if (counted + late_count != bound_entries + completed ||
          CNT_W'(u_order.u_epoch.pending_q[e]) != loaded_entries ||
          CNT_W'(ev_recent[e]) != CNT_W'(u_order.u_epoch.pending_q[e]) ||
          ev_bound[e] + completed != counted) begin
        inv_count = 1'b0;
      end
    end
    if (u_order.u_epoch.prev_empty_q != (u_order.u_epoch.count_q[!ev_current] == '0 &&
        u_order.u_epoch.pending_q[!ev_current] == '0 &&
        !(u_order.late_q != '0 && u_order.late_epoch_q != ev_current))) begin
      inv_count = 1'b0;
    end
  end

  // miss-buffer owners: a waiting owner keeps its slot busy, and no two share one
  logic inv_owner;
  always_comb begin
    inv_owner = 1'b1;
    for (int i = 0; i < DEPTH; i++) begin
      if (valid[i] && state[i] == STATE_WAIT && u_order.owner_q[i]) begin
        if (!u_slot_env.slot_busy_q[u_order.slot_q[i]]) begin
          inv_owner = 1'b0;
        end
        for (int j = 0; j < DEPTH; j++) begin
          if (j != i && valid[j] && state[j] == STATE_WAIT && u_order.owner_q[j] &&
              u_order.slot_q[j] == u_order.slot_q[i]) begin
            inv_owner = 1'b0;
          end
        end
      end
    end
  end

  // the watched entry
  logic [CNT_W-1:0] watch_older;
  logic inv_watch;
  assign watch_older = ones(depend[watch_index]);
  assign inv_watch = !watching || (valid[watch_index] && issued[watch_index] &&
      write[watch_index] == watch_channel && entry_id[watch_index] == watch_id &&
      entry_epoch[watch_index] == watch_epoch && watch_older == watch_ahead);

  // The issue stage holds one issued entry of its channel, the newest issued one of its ID. A
  // write is never staged beside one loaded at its handshake, and a read only beside one of
  // another ID. The hold of the readies is set only behind a staged entry.
  logic inv_stage;
  always_comb begin
    inv_stage = 1'b1;
    for (int ch = 0; ch < 2; ch++) begin
      if (((u_order.stage_entry[ch] & (u_order.stage_entry[ch] - 1'b1)) != '0) ||
          (u_order.stage_valid[ch] != (u_order.stage_entry[ch] != '0)) ||
          (ch[0] && u_order.stage_valid[ch] && u_order.late_fast_q[ch]) ||
          (u_order.accept_hold[ch] && !u_order.stage_valid[ch])) begin
        inv_stage = 1'b0;
      end
      for (int i = 0; i < DEPTH; i++) begin
        if (u_order.stage_entry[ch][i]) begin
          if (!valid[i] || write[i] != ch[0] || state[i] != 3'd3) begin
            inv_stage = 1'b0;
          end
          if (u_order.late_fast_q[ch] && entry_id[i] == entry_id[u_order.staged_index_q[ch]]) begin
            inv_stage = 1'b0;
          end
          for (int j = 0; j < DEPTH; j++) begin
            if (issued[j] && depend[j][i]) begin
              inv_stage = 1'b0;
            end
          end
        end
      end
    end
  end

  a_inv_ids :
  assert property (@(posedge clk_i) inv_ids);

  a_inv_stage :
  assert property (@(posedge clk_i) !initialized || inv_stage);

  a_inv_entries :
  assert property (@(posedge clk_i) !initialized || inv_entries);

  a_inv_order :
  assert property (@(posedge clk_i) !initialized || inv_order);

  a_inv_bound :
  assert property (@(posedge clk_i) !initialized || inv_bound);

  a_inv_count :
  assert property (@(posedge clk_i) !initialized || inv_count);

  a_inv_owner :
  assert property (@(posedge clk_i) !initialized || inv_owner);

  a_inv_watch :
  assert property (@(posedge clk_i) !initialized || inv_watch);

  // Reach of the proof: a flip that leaves an ID with bound transactions in both epochs, and the
  // previous epoch reported empty two cycles after its last transaction completes, one that
  // waited behind an earlier one of its ID, while a later one of that ID stays bound.
  logic [DEPTH-1:0] crossed;
  logic [DEPTH-1:0] queued;
  logic [DEPTH-1:0] crossed_q;
  logic [DEPTH-1:0] queued_q;
  logic [1:0] queued_done_q;
  logic prev_empty_last_q;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      crossed[i] = issued[i] && entry_epoch[i] == epoch_q &&
          ((depend[i] & issued & (epoch_q ? ~entry_epoch : entry_epoch)) != '0);
      queued[i] = issued[i] &&
          ((depend[i] & issued & (entry_epoch[i] ? entry_epoch : ~entry_epoch)) != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      crossed_q <= '0;
      queued_q <= '0;
      queued_done_q <= '0;
      prev_empty_last_q <= 1'b1;
    end else begin
      crossed_q <= (crossed_q | crossed) & valid & ~free_now;
      queued_q <= (queued_q | queued) & valid & ~free_now;
      queued_done_q[0] <= ((queued_q | queued) & free_now & issued &
                           (epoch_q ? ~entry_epoch : entry_epoch)) != '0;
      queued_done_q[1] <= queued_done_q[0];
      prev_empty_last_q <= prev_epoch_empty;
    end
  end

  c_both_epochs :
  cover property (@(posedge clk_i) initialized && crossed != '0);

  c_prev_empty :
  cover property (@(posedge clk_i) initialized && prev_epoch_empty && !prev_empty_last_q &&
      queued_done_q[1] && (crossed_q & issued) != '0);

  // the previous epoch is reported empty only once its every bound transaction has completed
  a_prev_epoch_empty :
  assert property (@(posedge clk_i) !initialized || !watching || watch_epoch == epoch_q ||
      !prev_epoch_empty);

  // A translation taken before a flip is never bound after it. A load at the handshake binds
  // the compare of its own cycle, and its page reaches the slave one cycle later. An issue from
  // the table binds the translation of the entry it chooses, or the answer for an owner.
  logic [1:0] bound_stamp;
  always_comb begin
    for (int ch = 0; ch < 2; ch++) begin
      bound_stamp[ch] = 1'b0;
      for (int i = 0; i < DEPTH; i++) begin
        if (u_order.issue_now[ch][i]) begin
          bound_stamp[ch] |= u_order.u_issue.ready_any[ch] ? u_order.held_q[i].ppn[0] :
              held_stamped.ppn[0];
        end
      end
    end
  end

  a_bind_fresh :
  assert property (@(posedge clk_i) !initialized || flip ||
      ((!u_order.table_load[0] || bound_stamp[0] == epoch_q) &&
       (!u_order.table_load[1] || bound_stamp[1] == epoch_q)));

endmodule
