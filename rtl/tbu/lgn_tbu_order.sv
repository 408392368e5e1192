module lgn_tbu_order
  import lgn_pkg::*;
  import lgn_tbu_pkg::*;
#(
    parameter int unsigned DS_OUTSTANDING = lgn_pkg::DS_OUTSTANDING,
    parameter int unsigned MB_DEPTH       = lgn_pkg::MB_DEPTH,
    // derived: transaction table entries, their index, a miss-buffer index
    localparam int unsigned TBL_DEPTH     = DS_OUTSTANDING,
    localparam int unsigned TBL_IDX_W     = (TBL_DEPTH > 1) ? $clog2(TBL_DEPTH) : 1,
    localparam int unsigned SLOT_W        = (MB_DEPTH > 1) ? $clog2(MB_DEPTH) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // new transactions and their lookups (AR port 0, AW port 1)
    output logic  [          1:0] accept_room_o,
    output logic  [TBL_IDX_W-1:0] new_index_o     [2],
    input  logic  [          1:0] new_fire_i,
    input  ax_t                   new_ax_i        [2],
    input  logic  [          1:0] new_hit_i,

    // the registered lookup of the handshakes one cycle earlier, and their miss-buffer entries
    input  logic  [          1:0] late_hit_i,
    input  held_t                 late_held_i      [2],
    input  logic  [          1:0] late_match_i,
    input  logic  [ MB_IDX_W-1:0] late_match_slot_i[2],
    input  logic  [          1:0] late_gnt_i,
    input  logic  [ MB_IDX_W-1:0] late_gnt_slot_i  [2],

    // lookup again for a transaction without a translation, and the one of the next cycle
    output logic                    lookup_valid_o,
    output logic                    lookup_next_valid_o,
    output lookup_t                 lookup_next_query_o,
    input  logic                    lookup_hit_i,
    input  held_t                   lookup_held_i,
    input  logic                    lookup_match_i,
    input  logic    [ MB_IDX_W-1:0] lookup_match_slot_i,
    input  logic                    lookup_gnt_i,
    input  logic    [ MB_IDX_W-1:0] lookup_gnt_slot_i,

    // answers, markers and the miss-buffer entry they name
    input logic                          rsp_valid_i,
    input tbu_rsp_kind_e                 rsp_kind_i,
    input logic          [ MB_IDX_W-1:0] rsp_slot_i,
    input tbu_status_e                   rsp_status_i,
    input held_t                         rsp_held_i,
    input perm_t                         rsp_perm_i,
    input logic                          rsp_dirty_i,
    input access_t                       rsp_access_i,
    input logic                          resume_term_i,

    // downstream address registers
    input  logic   [1:0] dn_room_i,
    output logic   [1:0] dn_load_o,
    output logic   [1:0] dn_fast_o,
    output dn_ax_t       dn_table_ax_o[2],
    output dn_ax_t       dn_fast_ax_o [2],

    // completions
    input logic            dn_r_last_i,
    input logic [ID_W-1:0] dn_r_id_i,
    input logic            dn_b_i,
    input logic [ID_W-1:0] dn_b_id_i,

    // local error responses and write data
    output logic                 rd_err_valid_o,
    output logic [     ID_W-1:0] rd_err_id_o,
    output logic [    LEN_W-1:0] rd_err_len_o,
    output logic                 rd_err_hint_o,
    input  logic                 rd_err_take_i,
    input  logic                 rd_err_sent_i,
    input  logic [     ID_W-1:0] rd_err_sent_id_i,
    output logic                 wr_err_valid_o,
    output logic [     ID_W-1:0] wr_err_id_o,
    output logic                 wr_err_hint_o,
    input  logic                 wr_err_take_i,
    output logic [TBL_DEPTH-1:0] sent_o,
    output logic [TBL_DEPTH-1:0] term_o,
    input  logic                 w_drop_done_i,
    input  logic [TBL_IDX_W-1:0] w_drop_index_i,

    output logic prev_epoch_empty_o,
    output logic busy_o
);

  typedef enum logic [2:0] {
    OS_LOOKUP = 3'd0,
    OS_WAIT   = 3'd1,
    OS_READY  = 3'd2,
    OS_ISSUED = 3'd3,
    OS_TERM   = 3'd4,
    OS_ERROR  = 3'd5,
    // accepted, its lookup not yet resolved: the registered lookup decides the next cycle
    OS_NEW    = 3'd6
  } order_state_e;

  typedef logic [TBL_DEPTH-1:0] vec_t;

  vec_t valid_q;
  vec_t write_q;
  vec_t epoch_q;
  vec_t dropped_q;
  // terminated by a page-request answer, so its error response carries the hint
  vec_t hint_q;
  // the entry allocated the miss-buffer entry it waits for, so the answer names it
  vec_t owner_q;
  vec_t [TBL_DEPTH-1:0] dep_id_q;
  vec_t [TBL_DEPTH-1:0] dep_write_q;
  order_state_e [TBL_DEPTH-1:0] state_q;
  order_state_e [TBL_DEPTH-1:0] state_d;
  logic [TBL_DEPTH-1:0][SLOT_W-1:0] slot_q;
  logic [SLOT_W-1:0] rsp_slot;
  // a slot number names one of the miss buffer's entries, so its upper bits are zero
  logic unused_rsp_slot;
  assign rsp_slot = SLOT_W'(rsp_slot_i);
  assign unused_rsp_slot = ^rsp_slot_i;
  held_t [TBL_DEPTH-1:0] held_q;
  logic [1:0] staged_q;
  logic [1:0] late_q;
  logic [1:0] late_fast_q;
  logic late_epoch_q;
  logic [TBL_IDX_W-1:0] staged_index_q[2];
  // the staged index again as one bit an entry, so that no index compare lies ahead of the issue
  // choice and the downstream address
  vec_t staged_entry_q[2];
  ax_t staged_ax_q[2];
  ax_t [TBL_DEPTH-1:0] ax_q;
  ax_t [TBL_DEPTH-1:0] ax_view;

  logic current_epoch_q;
  logic one_free_turn_q;
  logic prev_empty_q;

  // the issue stage, and the hold of the readies behind an entry that yielded there
  logic [1:0] stage_valid;
  vec_t stage_entry[2];
  logic [1:0] accept_hold;
  // a staged read is found by its entry bit
  logic unused_ar_staged;
  assign unused_ar_staged = stage_valid[0];

  vec_t issued;
  // loaded downstream at its handshake, still new until its registered lookup next cycle
  vec_t fast_late;
  vec_t term;
  vec_t passed;
  vec_t eligible;
  vec_t free_now;

  always_comb begin
    for (int i = 0; i < TBL_DEPTH; i++) begin
      fast_late[i] = 1'b0;
      for (int ch = 0; ch < 2; ch++) begin
        fast_late[i] |= late_fast_q[ch] && staged_entry_q[ch][i];
      end
    end
  end

  always_comb begin
    for (int i = 0; i < TBL_DEPTH; i++) begin
      issued[i] = valid_q[i] && ((state_q[i] == OS_ISSUED) || fast_late[i]);
      term[i]   = valid_q[i] && (state_q[i] == OS_TERM);
    end
  end
  assign passed = issued | term;
  assign term_o = term;

  // write data follows only an address that has left the issue stage
  assign sent_o = issued & ~stage_entry[0] & ~stage_entry[1];

  // eligible once same-ID predecessors are issued, and for a write every older write has passed
  always_comb begin
    for (int i = 0; i < TBL_DEPTH; i++) begin
      eligible[i] = !(|(dep_id_q[i] & ~issued)) && !(write_q[i] && (|(dep_write_q[i] & ~passed)));
    end
  end

  // AR takes the lowest free entry and AW the highest, a last one alternates
  vec_t free;
  logic free_any;
  logic free_two;
  assign free = ~valid_q;
  always_comb begin
    new_index_o[0] = '0;
    new_index_o[1] = '0;
    for (int i = TBL_DEPTH - 1; i >= 0; i--) begin
      if (free[i]) begin
        new_index_o[0] = TBL_IDX_W'(i);
      end
    end
    for (int i = 0; i < TBL_DEPTH; i++) begin
      if (free[i]) begin
        new_index_o[1] = TBL_IDX_W'(i);
      end
    end
  end
  assign free_any = |free;
  assign free_two = free_any && (new_index_o[0] != new_index_o[1]);
  assign accept_room_o = {2{free_any}} & ({2{free_two}} | {one_free_turn_q, !one_free_turn_q}) &
      ~accept_hold;

  // answer for the waiting entries
  logic answer;
  logic flip;

  // A lookup that matched the miss-buffer entry answered in this cycle does not wait on it, as
  // the answer passes now: it looks up again, and finds the fill in the micro-TLB.
  function automatic logic answer_on(input logic [SLOT_W-1:0] slot);
    return answer && (slot == rsp_slot);
  endfunction
  vec_t answer_wait;
  vec_t answer_use;
  vec_t answer_owner;
  assign answer = rsp_valid_i && (rsp_kind_i == TRSP_XLATE);
  assign flip   = rsp_valid_i && (rsp_kind_i == TRSP_FLIP);

  // a page-request answer terminates as a fault does, and marks the error response
  logic answer_term;
  logic answer_hint;
  assign answer_hint = (rsp_status_i == TBU_PAGE_REQ);
  assign answer_term = (rsp_status_i == TBU_TERMINATE) || answer_hint;

  always_comb begin
    for (int i = 0; i < TBL_DEPTH; i++) begin
      access_t access;
      access = access_of(write_q[i], ax_q[i].attr.prot[2], ax_q[i].attr.prot[0]);
      answer_wait[i] = answer && valid_q[i] && (state_q[i] == OS_WAIT) && (slot_q[i] == rsp_slot);
      answer_owner[i] = owner_q[i];
      answer_use[i] = answer_wait[i] && (rsp_status_i == TBU_OK) &&
          (answer_owner[i] || (access == rsp_access_i) ||
           access_allowed(rsp_held_i.kind, rsp_perm_i, rsp_dirty_i, rsp_access_i.priv, access));
    end
  end

  // Entries that may issue, per channel: ready entries, and the owner of this cycle's answer,
  // which issues straight from it because its entry is named by the miss buffer. Other users of
  // the answer issue from the ready state.
  vec_t candidate[2];
  vec_t owner_direct[2];
  vec_t issue_now[2];
  logic [1:0] table_load;
  logic [1:0] fast_load;
  vec_t same_id[2];
  vec_t new_dep_id[2];
  vec_t new_dep_write;
  vec_t err_free;
  logic [1:0] new_eligible;

  always_comb begin
    for (int ch = 0; ch < 2; ch++) begin
      for (int i = 0; i < TBL_DEPTH; i++) begin
        candidate[ch][i] = valid_q[i] && (write_q[i] == ch[0]) && eligible[i] &&
            (state_q[i] == OS_READY);
        owner_direct[ch][i] = valid_q[i] && (write_q[i] == ch[0]) && eligible[i] &&
            answer_wait[i] && owner_q[i] && (rsp_status_i == TBU_OK);
      end
    end
  end

  // Completions free only issued entries, which never hold back a new transaction, so its
  // eligibility ignores them and stays off the downstream response IDs.
  // A staged entry is compared by its staged copy, chosen after the compare, so that the staged
  // index does not reach the compares of every entry.
  // A hit passes the issue stage, so a read also waits for a staged read of its ID, and a write
  // for any staged write.
  always_comb begin
    for (int ch = 0; ch < 2; ch++) begin
      logic [1:0] staged_same;
      for (int k = 0; k < 2; k++) begin
        staged_same[k] = (staged_ax_q[k].attr.id == new_ax_i[ch].attr.id);
      end
      for (int i = 0; i < TBL_DEPTH; i++) begin
        logic id_same;
        id_same = (ax_q[i].attr.id == new_ax_i[ch].attr.id);
        for (int k = 0; k < 2; k++) begin
          if (staged_q[k] && staged_entry_q[k][i]) begin
            id_same = staged_same[k];
          end
        end
        same_id[ch][i] = valid_q[i] && (write_q[i] == ch[0]) && id_same;
      end
      new_dep_id[ch] = same_id[ch] & ~free_now;
    end
    new_dep_write   = valid_q & ~free_now & write_q;
    new_eligible[0] = !(|(same_id[0] & (~issued | stage_entry[0]) & ~err_free));
    new_eligible[1] = !(|(same_id[1] & ~issued & ~err_free)) && !(|(valid_q & write_q & ~passed)) &&
        !stage_valid[1];
  end

  // The owner is read by its own flag. It is never a new entry, whose slot may still hold the
  // address before it.
  ax_t owner_ax;
  always_comb begin
    owner_ax = '0;
    for (int i = 0; i < TBL_DEPTH; i++) begin
      if (answer_wait[i] && owner_q[i]) begin
        owner_ax = owner_ax | ax_q[i];
      end
    end
  end

  // issue stage and the downstream choice
  lgn_tbu_issue #(
      .TBL_DEPTH(TBL_DEPTH)
  ) u_issue (
      .clk_i,
      .rst_ni,
      .candidate_i   (candidate),
      .owner_direct_i(owner_direct),
      .table_ax_i    (ax_q),
      .table_held_i  (held_q),
      .owner_ax_i    (owner_ax),
      .owner_held_i  (rsp_held_i),
      .new_fire_i,
      .new_hit_i,
      .new_eligible_i(new_eligible),
      .new_ax_i,
      .issue_o       (issue_now),
      .table_load_o  (table_load),
      .fast_load_o   (fast_load),
      .stage_valid_o (stage_valid),
      .stage_entry_o (stage_entry),
      .accept_hold_o (accept_hold),
      .dn_room_i,
      .dn_load_o,
      .dn_fast_o,
      .dn_table_ax_o,
      .dn_fast_ax_o
  );

  // completions: the oldest issued transaction of the ID
  vec_t r_done;
  vec_t b_done;
  vec_t rd_err;
  vec_t wr_err;
  logic [TBL_IDX_W-1:0] rd_err_index;
  logic [TBL_IDX_W-1:0] wr_err_index;

  // A staged entry is never done, because its downstream address is presented one cycle after
  // its handshake at the earliest and the response follows that. Its slot still holds an older ID.
  always_comb begin
    for (int i = 0; i < TBL_DEPTH; i++) begin
      logic staged;
      staged = 1'b0;
      for (int ch = 0; ch < 2; ch++) begin
        staged = staged || (staged_q[ch] && staged_entry_q[ch][i]);
      end
      r_done[i] = dn_r_last_i && issued[i] && !write_q[i] && (ax_q[i].attr.id == dn_r_id_i) &&
          (dep_id_q[i] == '0) && !staged;
      b_done[i] = dn_b_i && issued[i] && write_q[i] && (ax_q[i].attr.id == dn_b_id_i) &&
          (dep_id_q[i] == '0) && !staged;
      rd_err[i] = term[i] && !write_q[i] && (dep_id_q[i] == '0);
      wr_err[i] = term[i] && write_q[i] && dropped_q[i] && (dep_id_q[i] == '0);
    end
    rd_err_index = '0;
    wr_err_index = '0;
    for (int i = TBL_DEPTH - 1; i >= 0; i--) begin
      if (rd_err[i]) begin
        rd_err_index = TBL_IDX_W'(i);
      end
      if (wr_err[i]) begin
        wr_err_index = TBL_IDX_W'(i);
      end
    end
  end

  assign rd_err_valid_o = |rd_err;
  assign rd_err_id_o = ax_view[rd_err_index].attr.id;
  assign rd_err_len_o = ax_view[rd_err_index].attr.len;
  assign rd_err_hint_o = hint_q[rd_err_index];
  assign wr_err_valid_o = |wr_err;
  assign wr_err_id_o = ax_view[wr_err_index].attr.id;
  assign wr_err_hint_o = hint_q[wr_err_index];

  always_comb begin
    err_free = '0;
    for (int i = 0; i < TBL_DEPTH; i++) begin
      if (rd_err_sent_i && valid_q[i] && !write_q[i] && (state_q[i] == OS_ERROR) &&
          (ax_q[i].attr.id == rd_err_sent_id_i) && (dep_id_q[i] == '0)) begin
        err_free[i] = 1'b1;
      end
    end
    if (wr_err_take_i) begin
      err_free[wr_err_index] = 1'b1;
    end
  end
  assign free_now = r_done | b_done | err_free;

  // Lookup port for entries without a translation. The entry is chosen a cycle ahead, so that
  // its query leaves a register. An entry leaves the lookup state only by its own lookup, so the
  // choice stays good for the next cycle.
  vec_t lookup_wanted;
  vec_t lookup_next;
  vec_t lookup_grant;
  logic [TBL_IDX_W-1:0] unused_lookup_next_index;
  logic lookup_next_any;
  logic lookup_any;
  always_comb begin
    for (int i = 0; i < TBL_DEPTH; i++) begin
      lookup_wanted[i] = valid_q[i] && (state_q[i] == OS_LOOKUP) && !lookup_grant[i];
    end
  end

  lgn_rr_arb #(
      .N(TBL_DEPTH)
  ) u_lookup_arb (
      .clk_i,
      .rst_ni,
      .request_i    (lookup_wanted),
      .advance_i    (1'b1),
      .grant_o      (lookup_next),
      .grant_index_o(unused_lookup_next_index),
      .grant_valid_o(lookup_next_any)
  );

  ax_t  lookup_ax;
  logic lookup_write;
  always_comb begin
    lookup_ax = '0;
    lookup_write = 1'b0;
    for (int i = 0; i < TBL_DEPTH; i++) begin
      if (lookup_next[i]) begin
        lookup_ax = lookup_ax | ax_q[i];
        lookup_write = lookup_write | write_q[i];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      lookup_grant <= '0;
      lookup_any   <= 1'b0;
    end else begin
      lookup_grant <= lookup_next;
      lookup_any   <= lookup_next_any;
    end
  end

  // the query is registered where the table's lookup port meets the prefetches
  assign lookup_next_query_o = lookup_of(
      lookup_write,
      lookup_ax.addr[VA_W-1:PAGE_W],
      lookup_ax.attr.user,
      lookup_ax.attr.prot[2],
      lookup_ax.attr.prot[0]
  );
  assign lookup_next_valid_o = lookup_next_any;
  assign lookup_valid_o = lookup_any;

  order_state_e new_state[2];
  order_state_e late_state[2];
  always_comb begin
    for (int ch = 0; ch < 2; ch++) begin
      if (late_fast_q[ch]) begin
        late_state[ch] = OS_ISSUED;
      end else if (late_hit_i[ch]) begin
        late_state[ch] = flip ? OS_LOOKUP : OS_READY;
      end else if ((late_match_i[ch] && !answer_on(SLOT_W'(late_match_slot_i[ch]))) ||
                   late_gnt_i[ch]) begin
        late_state[ch] = OS_WAIT;
      end else begin
        late_state[ch] = OS_LOOKUP;
      end
    end
  end

  always_comb begin
    for (int ch = 0; ch < 2; ch++) begin
      new_state[ch] = OS_NEW;
    end
  end

  // next state of every entry
  always_comb begin
    for (int i = 0; i < TBL_DEPTH; i++) begin
      state_d[i] = state_q[i];
      unique case (state_q[i])
        OS_LOOKUP: begin
          if (lookup_grant[i]) begin
            if (lookup_hit_i) begin
              state_d[i] = OS_READY;
            end else if ((lookup_match_i && !answer_on(SLOT_W'(lookup_match_slot_i))) ||
                         lookup_gnt_i) begin
              state_d[i] = OS_WAIT;
            end
          end
        end
        OS_WAIT: begin
          if (answer_wait[i]) begin
            if (answer_use[i]) begin
              state_d[i] = OS_READY;
            end else if (answer_owner[i] && answer_term) begin
              state_d[i] = OS_TERM;
            end else if (!(answer_owner[i] && (rsp_status_i == TBU_STALL))) begin
              state_d[i] = OS_LOOKUP;
            end
          end
          if (resume_term_i && answer_owner[i] && (slot_q[i] == rsp_slot)) begin
            state_d[i] = OS_TERM;
          end
        end
        OS_READY: begin
          if (flip) begin
            state_d[i] = OS_LOOKUP;
          end
        end
        // A hit read in the handshake cycle is dropped by a flip of this cycle, as a ready entry
        // would be, because an invalidation marker of the handshake cycle may not have removed
        // it before the compare.
        OS_NEW: begin
          for (int ch = 0; ch < 2; ch++) begin
            if (late_q[ch] && staged_entry_q[ch][i]) begin
              state_d[i] = late_state[ch];
            end
          end
        end
        default: ;
      endcase
      for (int ch = 0; ch < 2; ch++) begin
        if (issue_now[ch][i]) begin
          state_d[i] = OS_ISSUED;
        end
      end
    end

    // a read keeps its entry while its error burst is sent, so that later reads of its ID wait
    if (rd_err_take_i) begin
      state_d[rd_err_index] = OS_ERROR;
    end

    // a new entry takes its state last, selected by its early index
    for (int ch = 0; ch < 2; ch++) begin
      for (int i = 0; i < TBL_DEPTH; i++) begin
        if (new_fire_i[ch] && (new_index_o[ch] == TBL_IDX_W'(i))) begin
          state_d[i] = new_state[ch];
        end
      end
    end
  end

  // epoch counts of the bound transactions
  lgn_tbu_order_epoch #(
      .TBL_DEPTH(TBL_DEPTH)
  ) u_epoch (
      .clk_i,
      .rst_ni,
      .flip_i        (flip),
      .table_load_i  (table_load),
      .new_fire_i    (new_fire_i),
      .late_fast_i   (late_fast_q),
      .late_epoch_i  (late_epoch_q),
      .r_done_i      (r_done),
      .b_done_i      (b_done),
      .epoch_i       (epoch_q),
      .epoch_o       (current_epoch_q),
      .prev_empty_o  (prev_empty_q)
  );

  assign prev_epoch_empty_o = prev_empty_q;

  // AR and AW take the last free entry in turn
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      one_free_turn_q <= 1'b0;
    end else begin
      one_free_turn_q <= !one_free_turn_q;
    end
  end

  // control state of the entries
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      write_q   <= '0;
      epoch_q   <= '0;
      dropped_q <= '0;
      owner_q   <= '0;
      for (int i = 0; i < TBL_DEPTH; i++) begin
        state_q[i] <= OS_LOOKUP;
        slot_q[i] <= '0;
        dep_id_q[i] <= '0;
        dep_write_q[i] <= '0;
      end
    end else begin
      valid_q <= valid_q & ~free_now;
      for (int i = 0; i < TBL_DEPTH; i++) begin
        state_q[i] <= state_d[i];
        dep_id_q[i] <= dep_id_q[i] & ~free_now;
        dep_write_q[i] <= dep_write_q[i] & ~free_now;
        if (lookup_grant[i] && !lookup_hit_i) begin
          slot_q[i]  <= SLOT_W'(lookup_match_i ? lookup_match_slot_i : lookup_gnt_slot_i);
          owner_q[i] <= !lookup_match_i;
        end
        for (int ch = 0; ch < 2; ch++) begin
          if (late_q[ch] && staged_entry_q[ch][i] && !late_hit_i[ch]) begin
            slot_q[i]  <= SLOT_W'(late_match_i[ch] ? late_match_slot_i[ch] : late_gnt_slot_i[ch]);
            owner_q[i] <= !late_match_i[ch];
          end
        end
        for (int ch = 0; ch < 2; ch++) begin
          if (issue_now[ch][i]) begin
            epoch_q[i] <= current_epoch_q;
          end
        end
        // an entry reaches OS_TERM only through its own answer or a RESUME, so the hint is written
        // there and needs no clear at allocation, which would load the allocation's decode
        if (answer_wait[i] && answer_owner[i]) begin
          hint_q[i] <= answer_hint;
        end
        if (valid_q[i] && (state_q[i] == OS_WAIT) && resume_term_i && answer_owner[i] &&
            (slot_q[i] == rsp_slot)) begin
          hint_q[i] <= 1'b0;
        end
      end
      if (w_drop_done_i) begin
        dropped_q[w_drop_index_i] <= 1'b1;
      end
      for (int ch = 0; ch < 2; ch++) begin
        if (new_fire_i[ch]) begin
          valid_q[new_index_o[ch]] <= 1'b1;
          write_q[new_index_o[ch]] <= ch[0];
          dropped_q[new_index_o[ch]] <= 1'b0;
          epoch_q[new_index_o[ch]] <= current_epoch_q;
          dep_id_q[new_index_o[ch]] <= new_dep_id[ch];
          dep_write_q[new_index_o[ch]] <= (ch == 1) ? new_dep_write : '0;
        end
      end
    end
  end

  // payload
  always_ff @(posedge clk_i) begin
    for (int ch = 0; ch < 2; ch++) begin
      if (staged_q[ch]) begin
        held_q[staged_index_q[ch]] <= late_held_i[ch];
      end
    end
    for (int i = 0; i < TBL_DEPTH; i++) begin
      // taken on every lookup grant, because only a ready entry reads it
      if (lookup_grant[i]) begin
        held_q[i] <= lookup_held_i;
      end
      // taken on every answer for the entry, because only an entry that uses it becomes ready
      if (answer_wait[i]) begin
        held_q[i] <= rsp_held_i;
      end
    end
    for (int ch = 0; ch < 2; ch++) begin
      if (staged_q[ch]) begin
        ax_q[staged_index_q[ch]] <= staged_ax_q[ch];
      end
    end
  end

  // A new entry reaches its slot one cycle late, because the micro-TLB gives its translation one
  // cycle after the handshake and its address would load the upstream inputs 32 times over.
  // Until then the staged copy of the address is read in its place where a new entry can be read.
  // The translation is written from the registered lookup and is not read before the entry leaves
  // OS_NEW.
  // late_q: the entry waits in OS_NEW for its registered lookup
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      staged_q <= '0;
      late_q   <= '0;
      late_fast_q <= '0;
    end else begin
      staged_q <= new_fire_i;
      late_q   <= new_fire_i;
      late_fast_q <= fast_load;
    end
  end

  always_ff @(posedge clk_i) begin
    late_epoch_q <= current_epoch_q;
    for (int ch = 0; ch < 2; ch++) begin
      staged_index_q[ch] <= new_index_o[ch];
      staged_ax_q[ch]    <= new_ax_i[ch];
      for (int i = 0; i < TBL_DEPTH; i++) begin
        staged_entry_q[ch][i] <= (new_index_o[ch] == TBL_IDX_W'(i));
      end
    end
  end

  always_comb begin
    for (int i = 0; i < TBL_DEPTH; i++) begin
      ax_view[i] = ax_q[i];
      for (int ch = 0; ch < 2; ch++) begin
        if (staged_q[ch] && staged_entry_q[ch][i]) begin
          ax_view[i] = staged_ax_q[ch];
        end
      end
    end
  end

  assign busy_o = |valid_q;

endmodule
