module lgn_tbu_formal_chk
  import lgn_pkg::*;
  import lgn_tbu_pkg::*;
#(
    parameter  int unsigned DS_OUTSTANDING = lgn_pkg::DS_OUTSTANDING,
    parameter  int unsigned UTLB_ENTRIES   = lgn_pkg::UTLB_ENTRIES,
    parameter  int unsigned MB_DEPTH       = lgn_pkg::MB_DEPTH,
    localparam int unsigned TBL_DEPTH      = DS_OUTSTANDING,
    localparam int unsigned TBL_IDX_W      = (TBL_DEPTH > 1) ? $clog2(TBL_DEPTH) : 1,
    localparam int unsigned UTLB_IDX_W     = (UTLB_ENTRIES > 1) ? $clog2(UTLB_ENTRIES) : 1,
    localparam int unsigned SLOT_W         = (MB_DEPTH > 1) ? $clog2(MB_DEPTH) : 1,
    localparam int unsigned TBL_COUNT_W    = $clog2(TBL_DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // upstream
    input logic              up_ar_fire,
    input logic [  ID_W-1:0] up_ar_id,
    input logic [ LEN_W-1:0] up_ar_len,
    input logic [PAGE_W-1:0] up_ar_offset,
    input logic              up_aw_fire,
    input logic [  ID_W-1:0] up_aw_id,
    input logic [ LEN_W-1:0] up_aw_len,
    input logic [PAGE_W-1:0] up_aw_offset,
    input logic              up_r_valid,
    input logic              up_r_ready,
    input logic [  ID_W-1:0] up_r_id,
    input logic              up_r_last,
    input logic              up_b_valid,
    input logic              up_b_ready,
    input logic [  ID_W-1:0] up_b_id,

    // downstream addresses
    input logic              dn_ar_fire,
    input logic [  ID_W-1:0] dn_ar_id,
    input logic [ LEN_W-1:0] dn_ar_len,
    input logic [PAGE_W-1:0] dn_ar_offset,
    input logic              dn_aw_fire,
    input logic [  ID_W-1:0] dn_aw_id,
    input logic [ LEN_W-1:0] dn_aw_len,
    input logic [PAGE_W-1:0] dn_aw_offset,

    // transaction table
    input logic [TBL_IDX_W-1:0] new_index       [2],
    input logic [TBL_DEPTH-1:0] table_valid,
    input logic [TBL_DEPTH-1:0] dispatched,
    input logic [TBL_DEPTH-1:0] term,
    input logic [TBL_DEPTH-1:0] lookup_grant,
    input logic [TBL_DEPTH-1:0] answer_wait,
    input logic                 prev_epoch_empty,

    // table order, bound entries and epoch counts
    input logic [  TBL_DEPTH-1:0]                table_write,
    input logic [  TBL_DEPTH-1:0][          2:0] table_state,
    input logic [  TBL_DEPTH-1:0]                table_epoch,
    input logic [  TBL_DEPTH-1:0][TBL_DEPTH-1:0] table_depend,
    input ax_t  [  TBL_DEPTH-1:0]                table_ax,
    input logic [  TBL_DEPTH-1:0]                table_owner,
    input logic [  TBL_DEPTH-1:0][   SLOT_W-1:0] table_slot,
    input logic [  TBL_DEPTH-1:0]                table_free,
    input logic [  TBL_DEPTH-1:0]                fast_late,
    input logic [  TBL_DEPTH-1:0]                issue_now    [2],
    input logic [            1:0]                late_pending,
    input logic [            1:0]                staged,
    input logic [  TBL_IDX_W-1:0]                late_index   [2],
    input logic [  TBL_DEPTH-1:0]                late_entry   [2],
    input logic [            1:0]                late_fast,
    input logic                                  late_epoch,
    input logic [            1:0]                table_load,
    input logic [            1:0]                dn_fast,
    input logic                                  dn_r_last,
    input logic [       ID_W-1:0]                dn_r_id,
    input logic                                  dn_b,
    input logic [       ID_W-1:0]                dn_b_id,
    input logic                                  epoch,
    input logic [TBL_COUNT_W-1:0]                epoch_count  [2],
    input logic [            1:0]                epoch_pending[2],
    input logic [            1:0]                epoch_done   [2],
    input logic [  TBL_DEPTH-1:0][TBL_DEPTH-1:0] dep_write,
    input logic [  TBL_DEPTH-1:0]                issued,
    input logic [  TBL_DEPTH-1:0]                sent,
    input logic                                  lookup_any,
    input logic [            1:0]                dn_valid,
    input logic [       ID_W-1:0]                dn_ar_id_out,
    input logic [      LEN_W-1:0]                dn_ar_len_out,
    input logic [       ID_W-1:0]                dn_aw_id_out,

    // response buffers and the error burst being sent
    input logic            r_main_valid,
    input logic [ID_W-1:0] r_main_id,
    input logic            r_main_last,
    input logic            r_main_err,
    input logic            r_spare_valid,
    input logic [ID_W-1:0] r_spare_id,
    input logic            r_spare_last,
    input logic            r_spare_err,
    input logic            b_main_valid,
    input logic [ID_W-1:0] b_main_id,
    input logic            b_spare_valid,
    input logic [ID_W-1:0] b_spare_id,
    input logic            err_active,
    input logic [ID_W-1:0] err_id,

    // miss-buffer slots and their grants and matches (AR, AW, table)
    input logic [MB_DEPTH-1:0][1:0] mb_state,
    input logic [         2:0]      alloc_gnt,
    input logic [MB_IDX_W-1:0]      alloc_slot [3],
    input logic [         2:0]      match,
    input logic [MB_IDX_W-1:0]      match_slot [3],
    input logic                     resume_term,

    // local errors and dropped write data
    input logic                 rd_err_valid,
    input logic                 rd_err_take,
    input logic                 rd_err_sent,
    input logic                 wr_err_valid,
    input logic                 wr_err_take,
    input logic                 w_drop_done,
    input logic [TBL_IDX_W-1:0] w_drop_index,

    // answers and markers
    input logic                         rsp_valid,
    input logic          [MB_IDX_W-1:0] rsp_slot,
    input tbu_rsp_kind_e                rsp_kind,
    input logic                         rsp_stale,
    input inval_t                       inval,

    // micro-TLB
    input logic                                                   fill_valid,
    input logic        [       DID_W-1:0]                         fill_did,
    input logic        [       PID_W-1:0]                         fill_pid,
    input xlate_kind_e                                            fill_kind,
    input page_size_e                                             fill_size,
    input page_size_e                                             fill_s1_size,
    input logic        [  UTLB_IDX_W-1:0]                         fill_index,
    input logic        [UTLB_ENTRIES-1:0]                         utlb_valid,
    input logic        [UTLB_ENTRIES-1:0][VPN_W+$bits(xlate_t):0] utlb_entry,
    input logic        [             1:0]                         filter_valid,
    input utlb_entry_t [             1:0]                         filter
);

  typedef struct {
    logic [ID_W-1:0]      id;
    logic [LEN_W-1:0]     len;
    logic [PAGE_W-1:0]    offset;
    logic [TBL_IDX_W-1:0] index;
  } record_t;

  typedef struct {
    logic [ID_W-1:0]  id;
    logic [LEN_W-1:0] len;
  } burst_t;

  // accepted transactions of each channel while in the table, and reads until their last beat
  record_t records[2][$];
  record_t unsent[2][$];
  burst_t bursts[$];
  int unsigned r_beats[2**ID_W];
  int unsigned rd_open[2**ID_W];
  int unsigned wr_open[2**ID_W];

  logic r_last_fire;
  logic b_fire;
  logic [TBL_DEPTH-1:0] sent_q;
  logic [TBL_DEPTH-1:0] ended_q;
  logic [TBL_DEPTH-1:0] ended;
  assign ended = ended_q | term;
  logic [TBL_DEPTH-1:0] valid_prev;
  logic [TBL_DEPTH-1:0] freed;
  assign r_last_fire = up_r_valid && up_r_ready && up_r_last;
  assign b_fire = up_b_valid && up_b_ready;
  assign freed = valid_prev & ~table_valid;

  function automatic int find(input logic ch, input logic [TBL_IDX_W-1:0] index);
    for (int k = 0; k < records[ch].size(); k++) begin
      if (records[ch][k].index == index) begin
        return k;
      end
    end
    return -1;
  endfunction

  // the oldest pending record of the channel, of the given ID for reads
  function automatic int first_pending(input logic ch, input logic [ID_W-1:0] id);
    for (int k = 0; k < records[ch].size(); k++) begin
      if (!sent_q[records[ch][k].index] && !ended[records[ch][k].index] &&
          (ch || (records[ch][k].id == id))) begin
        return k;
      end
    end
    return -1;
  endfunction

  logic r_burst_ok;
  logic r_freed_in_order_q;
  logic b_freed_in_order_q;
  logic dn_ar_ok_q;
  logic dn_aw_ok_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      records[0].delete();
      records[1].delete();
      unsent[0].delete();
      unsent[1].delete();
      bursts.delete();
      for (int id = 0; id < 2 ** ID_W; id++) begin
        r_beats[id] <= 0;
        rd_open[id] <= 0;
        wr_open[id] <= 0;
      end
      valid_prev <= '0;
      sent_q <= '0;
      ended_q <= '0;
      r_freed_in_order_q <= 1'b1;
      b_freed_in_order_q <= 1'b1;
      dn_ar_ok_q <= 1'b1;
      dn_aw_ok_q <= 1'b1;
    end else begin
      automatic logic r_in_order = 1'b1;
      automatic logic b_in_order = 1'b1;
      automatic logic ar_ok = 1'b1;
      automatic logic aw_ok = 1'b1;
      valid_prev <= table_valid;
      ended_q <= ended;

      // entries leave the table oldest first within their ID
      for (int i = 0; i < TBL_DEPTH; i++) begin
        if (freed[i]) begin
          for (int ch = 0; ch < 2; ch++) begin
            int k;
            k = find(ch[0], TBL_IDX_W'(i));
            if (k >= 0) begin
              for (int j = 0; j < k; j++) begin
                if (records[ch][j].id == records[ch][k].id) begin
                  if (ch == 0) begin
                    r_in_order = 1'b0;
                  end else begin
                    b_in_order = 1'b0;
                  end
                end
              end
              // a slave may answer before taking the address, which then still has to come
              if (!sent_q[i] && !ended[i]) begin
                unsent[ch].push_back(records[ch][k]);
              end
              records[ch].delete(k);
            end
          end
        end
      end

      // downstream addresses match the oldest pending transaction of the channel (of the ID for
      // reads), in length and page offset
      if (dn_ar_fire) begin
        int k;
        int u;
        u = -1;
        for (int j = unsent[0].size() - 1; j >= 0; j--) begin
          if (unsent[0][j].id == dn_ar_id) begin
            u = j;
          end
        end
        if (u >= 0) begin
          ar_ok = (unsent[0][u].len == dn_ar_len) && (unsent[0][u].offset == dn_ar_offset);
          unsent[0].delete(u);
        end else begin
          k = first_pending(0, dn_ar_id);
          ar_ok = (k >= 0) && (records[0][k].len == dn_ar_len) &&
              (records[0][k].offset == dn_ar_offset);
          if (k >= 0) begin
            sent_q[records[0][k].index] <= 1'b1;
          end
        end
      end
      if (dn_aw_fire) begin
        int k;
        if (unsent[1].size() != 0) begin
          aw_ok = (unsent[1][0].id == dn_aw_id) && (unsent[1][0].len == dn_aw_len) &&
              (unsent[1][0].offset == dn_aw_offset);
          void'(unsent[1].pop_front());
        end else begin
          k = first_pending(1, dn_aw_id);
          aw_ok = (k >= 0) && (records[1][k].id == dn_aw_id) &&
              (records[1][k].len == dn_aw_len) && (records[1][k].offset == dn_aw_offset);
          if (k >= 0) begin
            sent_q[records[1][k].index] <= 1'b1;
          end
        end
      end

      // beats of the open burst of each ID, and transactions open per ID
      if (up_r_valid && up_r_ready) begin
        r_beats[up_r_id] <= up_r_last ? 0 : r_beats[up_r_id] + 1;
      end
      if (up_ar_fire && !(r_last_fire && (up_r_id == up_ar_id))) begin
        rd_open[up_ar_id] <= rd_open[up_ar_id] + 1;
      end
      if (r_last_fire && !(up_ar_fire && (up_ar_id == up_r_id)) && (rd_open[up_r_id] != 0)) begin
        rd_open[up_r_id] <= rd_open[up_r_id] - 1;
      end
      if (up_aw_fire && !(b_fire && (up_b_id == up_aw_id))) begin
        wr_open[up_aw_id] <= wr_open[up_aw_id] + 1;
      end
      if (b_fire && !(up_aw_fire && (up_aw_id == up_b_id)) && (wr_open[up_b_id] != 0)) begin
        wr_open[up_b_id] <= wr_open[up_b_id] - 1;
      end

      if (r_last_fire) begin
        for (int k = 0; k < bursts.size(); k++) begin
          if (bursts[k].id == up_r_id) begin
            bursts.delete(k);
            break;
          end
        end
      end
      if (up_ar_fire) begin
        records[0].push_back('{up_ar_id, up_ar_len, up_ar_offset, new_index[0]});
        sent_q[new_index[0]]  <= 1'b0;
        ended_q[new_index[0]] <= 1'b0;
        bursts.push_back('{up_ar_id, up_ar_len});
      end
      if (up_aw_fire) begin
        records[1].push_back('{up_aw_id, up_aw_len, up_aw_offset, new_index[1]});
        sent_q[new_index[1]]  <= 1'b0;
        ended_q[new_index[1]] <= 1'b0;
      end

      r_freed_in_order_q <= r_in_order;
      b_freed_in_order_q <= b_in_order;
      dn_ar_ok_q <= ar_ok;
      dn_aw_ok_q <= aw_ok;
    end
  end

  // expected length of the upstream burst on the R channel now
  int unsigned r_expected;
  always_comb begin
    r_expected = 0;
    r_burst_ok = 1'b1;
    if (up_r_valid) begin
      r_expected = 0;
      for (int k = bursts.size() - 1; k >= 0; k--) begin
        if (bursts[k].id == up_r_id) begin
          r_expected = int'(bursts[k].len) + 1;
        end
      end
      r_burst_ok = (r_beats[up_r_id] < r_expected) &&
          (up_r_last == (r_beats[up_r_id] + 1 == r_expected));
    end
  end

  // every response answers an accepted transaction of its ID
  a_r_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) up_r_valid |-> rd_open[up_r_id] != 0)
  else $error("lgn_tbu: read data for ID %0h with no read open", up_r_id);

  a_b_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) up_b_valid |-> wr_open[up_b_id] != 0)
  else $error("lgn_tbu: write response for ID %0h with no write open", up_b_id);

  // read bursts of an ID in AR order, error bursts included
  a_r_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) up_r_valid && up_r_ready |-> r_burst_ok)
  else $error("lgn_tbu: read burst of ID %0h is not the length of its oldest read", up_r_id);

  // table entries of an ID leave in order, which is the order of their responses
  a_r_free_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_freed_in_order_q)
  else $error("lgn_tbu: a read completed ahead of an older read of its ID");

  a_b_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_freed_in_order_q)
  else $error("lgn_tbu: a write completed ahead of an older write of its ID");

  // downstream: reads of an ID and every write in their upstream order, each once
  a_dn_rd_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dn_ar_ok_q)
  else $error("lgn_tbu: downstream read out of order, repeated or not accepted upstream");

  a_aw_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dn_aw_ok_q)
  else $error("lgn_tbu: downstream write out of AW order, repeated or not accepted upstream");

  // epochs: the epoch each bound entry took, from the flips seen at the port
  logic epoch_q;
  logic epoch_last_q;
  logic flip;
  logic [TBL_DEPTH-1:0] dispatched_prev;
  logic [TBL_DEPTH-1:0] bound_epoch_q;
  logic [TBL_DEPTH-1:0] bound_epoch;
  assign flip = rsp_valid && (rsp_kind == TRSP_FLIP);

  always_comb begin
    for (int i = 0; i < TBL_DEPTH; i++) begin
      bound_epoch[i] = (dispatched[i] && !dispatched_prev[i]) ? epoch_last_q : bound_epoch_q[i];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      epoch_q <= 1'b0;
      epoch_last_q <= 1'b0;
      dispatched_prev <= '0;
      bound_epoch_q <= '0;
    end else begin
      epoch_q <= epoch_q ^ flip;
      epoch_last_q <= epoch_q;
      dispatched_prev <= dispatched;
      bound_epoch_q <= bound_epoch;
    end
  end

  a_prev_epoch_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prev_epoch_empty |-> (dispatched & (bound_epoch ^ {TBL_DEPTH{epoch_q}})) == '0)
  else $error("lgn_tbu: previous epoch reported empty with a bound transaction of it open");

  // A transaction unbound at a flip holds nothing that it may bind with: it binds only after a
  // lookup of the flip cycle or later, or an answer of a later cycle.
  logic flip_q;
  logic [TBL_DEPTH-1:0] grant_prev;
  logic [TBL_DEPTH-1:0] held_old_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      flip_q <= 1'b0;
      grant_prev <= '0;
      held_old_q <= '0;
    end else begin
      flip_q <= flip;
      grant_prev <= lookup_grant;
      held_old_q <= (held_old_q | ({TBL_DEPTH{flip_q}} & valid_prev & ~dispatched & ~grant_prev)) &
          ~lookup_grant & ~answer_wait & table_valid;
    end
  end

  a_bind_fresh :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (dispatched & ~dispatched_prev & held_old_q) == '0)
  else $error("lgn_tbu: a translation held across a flip was bound");

  // The report in the cycle after a flip marker already covers the epoch it closed: every
  // transaction bound up to the marker's cycle must have completed.
  logic [TBL_DEPTH-1:0] before_flip_q;
  logic [TBL_DEPTH-1:0] before_flip;
  assign before_flip = flip_q ? dispatched : before_flip_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      before_flip_q <= '0;
    end else begin
      before_flip_q <= before_flip & table_valid & ~table_free;
    end
  end

  a_flip_report :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prev_epoch_empty |-> (before_flip & dispatched) == '0)
  else $error("lgn_tbu: previous epoch reported empty with a transaction bound before the flip");

  // table order and epoch count invariants: the entries each channel binds, from the table and
  // at the handshake (both on AR in one cycle when a hit passes the issue stage), and the entries
  // bound before the last cycle
  localparam logic [2:0] STATE_LOOKUP = 3'd0;
  localparam logic [2:0] STATE_WAIT = 3'd1;
  localparam logic [2:0] STATE_NEW = 3'd6;

  logic [TBL_IDX_W-1:0] load_index[2];
  logic [TBL_IDX_W-1:0] load_index_q[2];
  logic [TBL_IDX_W-1:0] fast_index_q[2];
  logic [1:0] load_q;
  logic [1:0] fast_q;
  logic [1:0] fire_q;
  logic [TBL_DEPTH-1:0] prior_q;
  logic [TBL_DEPTH-1:0][ID_W-1:0] table_id;

  always_comb begin
    for (int i = 0; i < TBL_DEPTH; i++) begin
      table_id[i] = table_ax[i].attr.id;
    end
    for (int ch = 0; ch < 2; ch++) begin
      load_index[ch] = '0;
      for (int i = 0; i < TBL_DEPTH; i++) begin
        if (issue_now[ch][i]) begin
          load_index[ch] = load_index[ch] | TBL_IDX_W'(i);
        end
      end
    end
  end

  // bound transactions per channel and ID, from the loads of the address registers and the
  // downstream completions
  int unsigned bound_count[2][2**ID_W];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      load_q  <= '0;
      fast_q  <= '0;
      fire_q  <= '0;
      prior_q <= '0;
      for (int id = 0; id < 2 ** ID_W; id++) begin
        bound_count[0][id] <= 0;
        bound_count[1][id] <= 0;
      end
    end else begin
      load_q  <= table_load;
      fast_q  <= dn_fast;
      fire_q  <= {up_aw_fire, up_ar_fire};
      prior_q <= dispatched & ~table_free;
      for (int ch = 0; ch < 2; ch++) begin
        for (int id = 0; id < 2 ** ID_W; id++) begin
          logic done;
          done = (ch == 0) ? (dn_r_last && (dn_r_id == ID_W'(id))) : (dn_b && (dn_b_id == ID_W'(id)));
          bound_count[ch][id] <= bound_count[ch][id] +
              int'(load_q[ch] && (table_id[load_index_q[ch]] == ID_W'(id))) +
              int'(fast_q[ch] && (table_id[fast_index_q[ch]] == ID_W'(id))) - int'(done);
        end
      end
    end
    load_index_q <= load_index;
    fast_index_q <= new_index;
  end

  // a completion comes only for a transaction of its channel and ID bound two or more cycles before
  a_done_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!dn_r_last || bound_count[0][dn_r_id] != 0) && (!dn_b || bound_count[1][dn_b_id] != 0))
  else $error("lgn_tbu: downstream completion with no transaction of its ID bound");

  // state encodings, staged entries and lookups
  logic inv_entries;
  always_comb begin
    inv_entries = (staged == late_pending) && ((late_fast & ~late_pending) == '0) &&
        (fast_q == late_fast) && (fire_q == late_pending) &&
        $onehot0(lookup_grant) &&
        (!(late_pending[0] && late_pending[1]) || late_index[0] != late_index[1]);
    for (int ch = 0; ch < 2; ch++) begin
      if (late_pending[ch] && !(table_valid[late_index[ch]] &&
                                table_state[late_index[ch]] == STATE_NEW &&
                                table_write[late_index[ch]] == ch[0])) begin
        inv_entries = 1'b0;
      end
    end
    for (int i = 0; i < TBL_DEPTH; i++) begin
      logic is_staged;
      is_staged = 1'b0;
      for (int ch = 0; ch < 2; ch++) begin
        is_staged = is_staged || (late_pending[ch] && late_index[ch] == TBL_IDX_W'(i));
      end
      if (table_state[i] == 3'd7 || (table_valid[i] && (table_state[i] == STATE_NEW) != is_staged)) begin
        inv_entries = 1'b0;
      end
      if (lookup_grant[i] && !(table_valid[i] && table_state[i] == STATE_LOOKUP)) begin
        inv_entries = 1'b0;
      end
    end
  end

  a_inv_entries :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_entries)
  else $error("lgn_tbu: table state, staged entry or lookup grant out of step");

  // the one-hot copy of each staged index
  logic inv_late_entry;
  always_comb begin
    inv_late_entry = 1'b1;
    for (int ch = 0; ch < 2; ch++) begin
      for (int i = 0; i < TBL_DEPTH; i++) begin
        inv_late_entry &= late_entry[ch][i] == (late_index[ch] == TBL_IDX_W'(i));
      end
    end
  end

  a_late_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_late_entry)
  else $error("lgn_tbu: one-hot staged entry differs from the staged index");

  // the older entries of each valid entry's channel and ID form a strict total order, with a staged
  // entry youngest
  logic inv_order;
  always_comb begin
    inv_order = 1'b1;
    for (int i = 0; i < TBL_DEPTH; i++) begin
      for (int j = 0; j < TBL_DEPTH; j++) begin
        if (table_valid[i] && table_depend[i][j]) begin
          if (!table_valid[j] || table_write[j] != table_write[i] || table_id[j] != table_id[i] ||
              i == j || table_depend[j][i] || table_state[j] == STATE_NEW ||
              (table_depend[j] & ~table_depend[i]) != '0) begin
            inv_order = 1'b0;
          end
        end
        if (table_valid[i] && table_valid[j] && i != j && table_write[i] == table_write[j] &&
            table_id[i] == table_id[j] && !table_depend[i][j] && !table_depend[j][i]) begin
          inv_order = 1'b0;
        end
      end
    end
  end

  a_inv_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_order)
  else $error("lgn_tbu: same-ID order of the table entries broken");

  // bound entries: their older entries were bound before them, the only ones bound in the last
  // cycle are its loads, and the bound entries of a channel and ID match the count above
  logic inv_bound;
  always_comb begin
    inv_bound = 1'b1;
    for (int i = 0; i < TBL_DEPTH; i++) begin
      logic loaded;
      int unsigned same;
      loaded = 1'b0;
      same   = 0;
      for (int ch = 0; ch < 2; ch++) begin
        loaded = loaded || (load_q[ch] && load_index_q[ch] == TBL_IDX_W'(i)) ||
            (fast_q[ch] && fast_index_q[ch] == TBL_IDX_W'(i));
      end
      if ((prior_q[i] && !dispatched[i]) || ((dispatched[i] || loaded) && (prior_q[i] == loaded)) ||
          (dispatched[i] && ((table_depend[i] & ~(dispatched & prior_q)) != '0)) ||
          (fast_late[i] && table_epoch[i] != late_epoch)) begin
        inv_bound = 1'b0;
      end
      if (dispatched[i]) begin
        for (int j = 0; j < TBL_DEPTH; j++) begin
          same += int'(dispatched[j] && table_write[j] == table_write[i] &&
                       table_id[j] == table_id[i]);
        end
        for (int ch = 0; ch < 2; ch++) begin
          if (table_write[i] == ch[0] && same != bound_count[ch][table_id[i]] +
              int'(load_q[ch] && table_id[load_index_q[ch]] == table_id[i]) +
              int'(fast_q[ch] && table_id[fast_index_q[ch]] == table_id[i])) begin
            inv_bound = 1'b0;
          end
        end
      end
    end
    for (int ch = 0; ch < 2; ch++) begin
      if ((load_q[ch] && (table_write[load_index_q[ch]] != ch[0] ||
                          fast_late[load_index_q[ch]])) ||
          (fast_q[ch] && (table_write[fast_index_q[ch]] != ch[0] ||
                          !fast_late[fast_index_q[ch]] || (fast_index_q[ch] != late_index[ch])))) begin
        inv_bound = 1'b0;
      end
    end
  end

  a_inv_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_bound)
  else $error("lgn_tbu: bound table entries out of step with their loads and completions");

  // epoch counts against the bound entries of each epoch, and the report against the counts. The
  // counts still hold the completions of the last cycle, whose entries are free already.
  logic inv_count;
  always_comb begin
    inv_count = (epoch == epoch_q) && (late_pending == '0 || late_epoch == epoch_last_q);
    for (int e = 0; e < 2; e++) begin
      int unsigned in_epoch;
      int unsigned loaded_in_epoch;
      int unsigned late_count;
      in_epoch = 0;
      loaded_in_epoch = 0;
      for (int i = 0; i < TBL_DEPTH; i++) begin
        in_epoch += int'(dispatched[i] && table_epoch[i] == e[0]);
      end
      for (int ch = 0; ch < 2; ch++) begin
        loaded_in_epoch += int'(load_q[ch] && dispatched[load_index_q[ch]] &&
                                table_epoch[load_index_q[ch]] == e[0]);
      end
      late_count = (late_epoch == e[0]) ? int'(late_fast[0]) + int'(late_fast[1]) : 0;
      if (int'(epoch_count[e]) + int'(epoch_pending[e]) + late_count !=
          in_epoch + int'(epoch_done[e]) ||
          int'(epoch_pending[e]) != loaded_in_epoch) begin
        inv_count = 1'b0;
      end
    end
    if (prev_epoch_empty != (epoch_count[!epoch] == '0 && epoch_pending[!epoch] == '0 &&
                             !(late_pending != '0 && late_epoch != epoch))) begin
      inv_count = 1'b0;
    end
  end

  a_inv_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_count)
  else $error("lgn_tbu: epoch counts differ from the bound entries of each epoch");

  // A nested fill is no larger than its stage-1 page, which the micro-TLB proof assumes.
  a_nested_size :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_valid && (fill_kind == KIND_NESTED) |-> fill_s1_size >= fill_size)
  else
    $error("lgn_tbu: nested fill of size %0d over its stage-1 size %0d", fill_size, fill_s1_size);

  // a stale answer fills neither the micro-TLB nor a filter
  a_stale_no_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_valid && (rsp_kind == TRSP_XLATE) && rsp_stale |-> !fill_valid)
  else $error("lgn_tbu: a stale answer filled the micro-TLB");

  // Entries and filters that a marker covers are gone after its cycle. The context of each entry
  // is kept here from its fill, because the micro-TLB keeps it by slot.
  logic [UTLB_ENTRIES-1:0][DID_W-1:0] entry_did_q;
  logic [UTLB_ENTRIES-1:0][PID_W-1:0] entry_pid_q;
  logic [UTLB_ENTRIES-1:0] entry_covered;
  logic [1:0] filter_covered;
  logic [UTLB_ENTRIES-1:0] entry_covered_q;
  logic [1:0] filter_covered_q;
  logic inval_valid;
  assign inval_valid = rsp_valid && (rsp_kind == TRSP_INVAL);

  // an entry is its page, the privileged-use flag and the translation, packed in that order
  logic [UTLB_ENTRIES-1:0][VPN_W-1:0] utlb_vpn;
  xlate_t [UTLB_ENTRIES-1:0] utlb_xlate;

  always_comb begin
    for (int e = 0; e < UTLB_ENTRIES; e++) begin
      utlb_vpn[e] = utlb_entry[e][VPN_W+$bits(xlate_t):$bits(xlate_t)+1];
      utlb_xlate[e] = utlb_entry[e][$bits(xlate_t)-1:0];
      entry_covered[e] = inval_valid && utlb_valid[e] && inval_match(
        entry_did_q[e],
        entry_pid_q[e],
        utlb_vpn[e][TAG_VPN_W-1:0],
        utlb_xlate[e].kind,
        utlb_xlate[e].vmid,
        utlb_xlate[e].asid,
        utlb_xlate[e].is_global,
        utlb_xlate[e].size,
        utlb_xlate[e].s1_size,
        inval
      );
    end
    for (int ch = 0; ch < 2; ch++) begin
      filter_covered[ch] = inval_valid && filter_valid[ch] && inval_match(
        filter[ch].tag.did,
        filter[ch].tag.pid,
        filter[ch].tag.vpn[TAG_VPN_W-1:0],
        filter[ch].xlate.kind,
        filter[ch].xlate.vmid,
        filter[ch].xlate.asid,
        filter[ch].xlate.is_global,
        filter[ch].xlate.size,
        filter[ch].xlate.s1_size,
        inval
      );
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_valid) begin
      entry_did_q[fill_index] <= fill_did;
      entry_pid_q[fill_index] <= fill_pid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      entry_covered_q  <= '0;
      filter_covered_q <= '0;
    end else begin
      entry_covered_q  <= entry_covered;
      filter_covered_q <= filter_covered;
    end
  end

  a_covered_gone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (entry_covered_q & utlb_valid) == '0 && (filter_covered_q & filter_valid) == '0)
  else $error("lgn_tbu: a micro-TLB entry or filter covered by a marker outlived its cycle");

  // Neighbours as the proofs of the transaction table assume them. A grant takes a free
  // miss-buffer slot, two grants of a cycle differ, a match names a queued or sent slot, the
  // central path answers only a slot in use, and a terminating resume frees a stalled one.
  localparam logic [1:0] MB_FREE = 2'd0;
  localparam logic [1:0] MB_STALLED = 2'd3;
  logic answer;
  assign answer = rsp_valid && (rsp_kind == TRSP_XLATE);

  a_mb_grant_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!alloc_gnt[0] || mb_state[alloc_slot[0]] == MB_FREE) &&
      (!alloc_gnt[1] || mb_state[alloc_slot[1]] == MB_FREE) &&
      (!alloc_gnt[2] || mb_state[alloc_slot[2]] == MB_FREE))
  else $error("lgn_tbu: a miss-buffer grant names a slot in use");

  a_mb_grant_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!(alloc_gnt[0] && alloc_gnt[1]) || alloc_slot[0] != alloc_slot[1]) &&
      (!(alloc_gnt[0] && alloc_gnt[2]) || alloc_slot[0] != alloc_slot[2]) &&
      (!(alloc_gnt[1] && alloc_gnt[2]) || alloc_slot[1] != alloc_slot[2]))
  else $error("lgn_tbu: two miss-buffer grants of one cycle name one slot");

  a_mb_match_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!match[0] || mb_state[match_slot[0]] inside {2'd1, 2'd2}) &&
      (!match[1] || mb_state[match_slot[1]] inside {2'd1, 2'd2}) &&
      (!match[2] || mb_state[match_slot[2]] inside {2'd1, 2'd2}))
  else $error("lgn_tbu: a miss-buffer match names a slot not pending");

  a_mb_answer_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) answer |-> mb_state[rsp_slot] != MB_FREE)
  else $error("lgn_tbu: an answer for a free miss-buffer slot");

  a_mb_resume_stalled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      resume_term |-> rsp_valid && (rsp_kind == TRSP_RESUME) && (mb_state[rsp_slot] == MB_STALLED))
  else $error("lgn_tbu: a terminating resume for a slot not stalled");

  // a waiting owner keeps its miss-buffer slot in use, and no two owners wait on one slot
  logic inv_owner;
  always_comb begin
    inv_owner = 1'b1;
    for (int i = 0; i < TBL_DEPTH; i++) begin
      if (table_valid[i] && table_state[i] == STATE_WAIT && table_owner[i]) begin
        if (mb_state[table_slot[i]] == MB_FREE) begin
          inv_owner = 1'b0;
        end
        for (int j = 0; j < TBL_DEPTH; j++) begin
          if (j != i && table_valid[j] && table_state[j] == STATE_WAIT && table_owner[j] &&
              table_slot[j] == table_slot[i]) begin
            inv_owner = 1'b0;
          end
        end
      end
    end
  end

  a_inv_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_owner)
  else $error("lgn_tbu: a waiting owner's miss-buffer slot is free or shared");

  // local errors are taken only when offered, read error bursts are sent only once taken, at
  // most four at a time, and write data is dropped only for a terminated write
  int err_count;
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      err_count <= 0;
    end else begin
      err_count <= err_count + int'(rd_err_take) - int'(rd_err_sent);
    end
  end

  a_err_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!rd_err_take || (rd_err_valid && err_count < 4)) && (!rd_err_sent || err_count > 0) &&
      (!wr_err_take || wr_err_valid))
  else $error("lgn_tbu: a local error taken without an offer, or sent without one taken");

  a_drop_terminated :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_drop_done |-> term[w_drop_index])
  else $error("lgn_tbu: write data dropped for a transaction not terminated");

  // Invariants of the transaction table that the order proof needs for its induction, at the
  // unit's own size: legal states, dependencies only toward older valid entries of the channel
  // (and ID) in a strict order, issue in that order, one waiting owner a miss-buffer slot, and
  // the downstream address register holding the newest issued entry.
  localparam logic [2:0] OS_LOOKUP = 3'd0;
  localparam logic [2:0] OS_WAIT = 3'd1;
  localparam logic [2:0] OS_NEW = 3'd6;
  localparam logic [2:0] OS_ERROR = 3'd5;

  logic [TBL_DEPTH-1:0] staged_entry;
  logic [TBL_DEPTH-1:0] passed;
  logic [TBL_DEPTH-1:0] owner_wait;
  logic table_states_ok;
  logic table_deps_ok;
  logic table_issue_ok;
  logic table_slots_ok;
  logic [1:0] dn_newest;

  assign passed = issued | term;

  always_comb begin
    for (int i = 0; i < TBL_DEPTH; i++) begin
      staged_entry[i] = 1'b0;
      for (int ch = 0; ch < 2; ch++) begin
        staged_entry[i] |= staged[ch] && (late_index[ch] == TBL_IDX_W'(i));
      end
      owner_wait[i] = table_valid[i] && (table_state[i] == OS_WAIT) && table_owner[i];
    end

    table_states_ok = (staged == late_pending) && ((late_fast & ~staged) == '0) &&
        !(staged[0] && staged[1] && (late_index[0] == late_index[1]));
    for (int ch = 0; ch < 2; ch++) begin
      if (staged[ch]) begin
        table_states_ok &= table_valid[late_index[ch]] &&
            (table_write[late_index[ch]] == ch[0]) && (table_state[late_index[ch]] == OS_NEW);
      end
    end
    table_deps_ok = 1'b1;
    table_issue_ok = 1'b1;
    table_slots_ok = ((lookup_grant & (lookup_grant - 1'b1)) == '0) &&
        (lookup_any == (lookup_grant != '0));
    for (int i = 0; i < TBL_DEPTH; i++) begin
      table_states_ok &= (table_state[i] <= OS_NEW) &&
          ((table_state[i] != OS_NEW) || (table_valid[i] && staged_entry[i])) &&
          !(table_valid[i] && table_write[i] && (table_state[i] == OS_ERROR));
      table_deps_ok &= (table_valid[i] || (table_depend[i] == '0)) && !table_depend[i][i] &&
          !dep_write[i][i] && (!table_valid[i] || table_write[i] || (dep_write[i] == '0));
      table_issue_ok &= (!issued[i] || (((table_depend[i] & ~issued) == '0) &&
          ((dep_write[i] & ~passed) == '0))) &&
          (!(table_valid[i] && (table_state[i] == OS_ERROR)) || (table_depend[i] == '0));
      table_slots_ok &= (!lookup_grant[i] || (table_valid[i] && (table_state[i] == OS_LOOKUP))) &&
          (!owner_wait[i] || (mb_state[table_slot[i]] != MB_FREE));
      for (int j = 0; j < TBL_DEPTH; j++) begin
        if (table_depend[i][j]) begin
          table_deps_ok &= table_valid[j] && !staged_entry[j] &&
              (table_write[j] == table_write[i]) &&
              (table_ax[j].attr.id == table_ax[i].attr.id) && (!table_write[i] || dep_write[i][j]) &&
              ((table_depend[j] & ~table_depend[i]) == '0);
        end
        if (dep_write[i][j]) begin
          table_deps_ok &= table_valid[j] && table_write[j] && !staged_entry[j] &&
              ((dep_write[j] & ~dep_write[i]) == '0);
        end
        if (table_valid[i] && table_valid[j] && (i != j) && (table_write[i] == table_write[j])) begin
          if (table_ax[i].attr.id == table_ax[j].attr.id) begin
            table_deps_ok &= table_depend[i][j] != table_depend[j][i];
          end
          if (table_write[i]) begin
            table_deps_ok &= dep_write[i][j] != dep_write[j][i];
          end
        end
        table_slots_ok &= !(owner_wait[i] && owner_wait[j] && (i != j) && (table_slot[i] == table_slot[j]));
      end
    end

    dn_newest = '0;
    for (int i = 0; i < TBL_DEPTH; i++) begin
      logic newest;
      newest = 1'b1;
      for (int j = 0; j < TBL_DEPTH; j++) begin
        newest &= !(sent[j] && (table_write[i] ? dep_write[j][i] : table_depend[j][i]));
      end
      if (table_valid[i] && sent[i] && newest) begin
        dn_newest[0] |= !table_write[i] && (table_ax[i].attr.id == dn_ar_id_out) &&
            (table_ax[i].attr.len == dn_ar_len_out);
        dn_newest[1] |= table_write[i] && (table_ax[i].attr.id == dn_aw_id_out);
      end
    end
  end

  a_table_states :
  assert property (@(posedge clk_i) disable iff (!rst_ni) table_states_ok)
  else $error("lgn_tbu: transaction table state or staged entry out of its legal set");

  a_table_deps :
  assert property (@(posedge clk_i) disable iff (!rst_ni) table_deps_ok)
  else $error("lgn_tbu: a dependency that is not on an older valid entry of the channel and ID");

  a_table_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) table_issue_ok)
  else $error("lgn_tbu: an entry issued or sent an error ahead of an older one it depends on");

  a_table_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni) table_slots_ok)
  else
    $error("lgn_tbu: a lookup grant or a waiting table_owner's miss-buffer slot is inconsistent");

  a_dn_newest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (dn_valid & ~dn_newest) == '0)
  else
    $error("lgn_tbu: the downstream address register holds no newest entry past the issue stage");

  // Open transactions of an ID equal its valid table entries plus its completed responses still
  // in the response buffers, and its error-state reads equal its error bursts under way. One ID
  // is checked a cycle in turn, besides the ID on the upstream R channel, to keep the cost low.
  logic [ID_W-1:0] count_id_q;
  logic [ID_W-1:0] count_ids[2];
  logic [1:0] counts_ok;
  logic [1:0] r_buffer_valid;
  logic [1:0][ID_W-1:0] r_buffer_id;
  logic [1:0] r_buffer_last;
  logic [1:0] r_buffer_err;
  logic [1:0] b_buffer_valid;
  logic [1:0][ID_W-1:0] b_buffer_id;

  assign r_buffer_valid = {r_spare_valid, r_main_valid};
  assign r_buffer_id = {r_spare_id, r_main_id};
  assign r_buffer_last = {r_spare_last, r_main_last};
  assign r_buffer_err = {r_spare_err, r_main_err};
  assign b_buffer_valid = {b_spare_valid, b_main_valid};
  assign b_buffer_id = {b_spare_id, b_main_id};

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      count_id_q <= '0;
    end else begin
      count_id_q <= count_id_q + 1'b1;
    end
  end

  assign count_ids[0] = count_id_q;
  assign count_ids[1] = up_r_id;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      int unsigned reads;
      int unsigned writes;
      int unsigned errors;
      int unsigned error_bursts;
      reads = 0;
      writes = 0;
      errors = 0;
      error_bursts = int'(err_active && (err_id == count_ids[k]));
      for (int i = 0; i < TBL_DEPTH; i++) begin
        if (table_valid[i] && (table_ax[i].attr.id == count_ids[k])) begin
          if (table_write[i]) begin
            writes++;
          end else begin
            reads++;
            errors += int'(table_state[i] == OS_ERROR);
          end
        end
      end
      for (int beat = 0; beat < 2; beat++) begin
        if (r_buffer_valid[beat] && r_buffer_last[beat] && (r_buffer_id[beat] == count_ids[k])) begin
          if (r_buffer_err[beat]) begin
            error_bursts++;
          end else begin
            reads++;
          end
        end
        writes += int'(b_buffer_valid[beat] && (b_buffer_id[beat] == count_ids[k]));
      end
      counts_ok[k] = (rd_open[count_ids[k]] == reads) && (wr_open[count_ids[k]] == writes) &&
          (errors == error_bursts);
    end
  end

  a_open_counts :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &counts_ok)
  else $error("lgn_tbu: open transactions of an ID differ from its entries and buffered responses");

endmodule
