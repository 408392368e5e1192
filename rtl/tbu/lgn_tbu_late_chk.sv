// Rules of the registered lookup: AR and AW are compared at their handshake, and the miss buffer,
// the table state and translation, the downstream page of a hit, the filters, the prefetch trigger
// and the events take the registered copy one cycle later.
module lgn_tbu_late_chk
  import lgn_pkg::*;
  import lgn_tbu_pkg::*;
#(
    parameter  int unsigned DS_OUTSTANDING = lgn_pkg::DS_OUTSTANDING,
    parameter  int unsigned UTLB_ENTRIES   = lgn_pkg::UTLB_ENTRIES,
    parameter  int unsigned CTX_SLOTS      = 4,
    parameter  int unsigned MB_DEPTH       = lgn_pkg::MB_DEPTH,
    localparam int unsigned TBL_DEPTH      = DS_OUTSTANDING,
    localparam int unsigned TBL_IDX_W      = (TBL_DEPTH > 1) ? $clog2(TBL_DEPTH) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // transaction table
    input logic [TBL_DEPTH-1:0]                table_valid,
    input logic [TBL_DEPTH-1:0][          2:0] table_state,
    input logic [          1:0]                late_pending,
    input logic [TBL_IDX_W-1:0]                late_index     [2],
    input logic [          1:0]                late_hit,
    input logic [          1:0]                late_fast,
    input logic [TBL_DEPTH-1:0]                issued,
    input logic                                flip,
    input logic [TBL_DEPTH-1:0]                chosen         [2],
    input logic [          1:0]                fast_load,
    input logic [TBL_DEPTH-1:0]                same_id        [2],
    input logic [TBL_DEPTH-1:0]                table_write,
    input logic [TBL_DEPTH-1:0][TBL_DEPTH-1:0] table_depend,
    input logic [TBL_DEPTH-1:0][TBL_DEPTH-1:0] table_dep_write,

    // issue stage and the downstream address registers
    input logic [          1:0] stage_valid,
    input logic [TBL_DEPTH-1:0] stage_entry [2],
    input logic [          1:0] owner_bypass,
    input logic [TBL_DEPTH-1:0] answer_owner[2],
    input logic [          1:0] new_fire,
    input logic [          1:0] new_ready,
    input logic [          1:0] dn_room,
    input logic [          1:0] dn_load,
    input logic [          1:0] dn_fast,

    // registered lookup and miss-buffer allocation
    input logic [         1:0]      late_fire,
    input logic [         1:0]      alloc_gnt,
    input logic [         1:0]      match,
    input logic [MB_IDX_W-1:0]      match_slot      [2],
    input logic                     answer,
    input logic [MB_IDX_W-1:0]      rsp_slot,
    input logic                     table_alloc,
    input logic [MB_IDX_W-1:0]      table_alloc_slot,
    input logic [MB_DEPTH-1:0][1:0] mb_state,

    // micro-TLB
    input logic [             1:0]                filter_load_hit,
    input logic                                   inval_valid,
    input logic [UTLB_ENTRIES-1:0]                utlb_valid,
    input logic [UTLB_ENTRIES-1:0][CTX_SLOTS-1:0] utlb_slot,
    input logic [UTLB_ENTRIES-1:0]                port_match     [3],
    input logic                                   fill_valid,
    input logic [   CTX_SLOTS-1:0]                fill_slot,
    input logic [   CTX_SLOTS-1:0]                first_free
);

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // states of the table, as lgn_tbu_order encodes them
  localparam logic [2:0] OS_LOOKUP = 3'd0;
  localparam logic [2:0] OS_READY = 3'd2;
  localparam logic [2:0] OS_ISSUED = 3'd3;
  localparam logic [2:0] OS_NEW = 3'd6;
  // queued state of a miss-buffer entry, as lgn_tbu_miss_buffer encodes it
  localparam logic [1:0] MB_QUEUED = 2'd1;

  logic [TBL_DEPTH-1:0] table_new;
  logic [TBL_DEPTH-1:0] table_lookup_state;
  always_comb begin
    for (int i = 0; i < TBL_DEPTH; i++) begin
      table_new[i] = table_valid[i] && (table_state[i] == OS_NEW);
      table_lookup_state[i] = table_state[i] == OS_LOOKUP;
    end
  end

  // the entry a registered lookup named, one cycle on
  logic [TBL_IDX_W-1:0] fast_index_q[2];
  logic [1:0] issued_q_prev_index_ok;
  always_comb begin
    for (int ch = 0; ch < 2; ch++) begin
      issued_q_prev_index_ok[ch] = issued[fast_index_q[ch]] &&
          (table_state[fast_index_q[ch]] == OS_ISSUED);
    end
  end

  for (genvar ch = 0; ch < 2; ch++) begin : g_channel
    // a miss waits in OS_NEW exactly one cycle, and its registered lookup names it
    assert property (late_pending[ch] |-> table_valid[late_index[ch]] && table_new[late_index[ch]])
    else $error("registered lookup of channel %0d names an entry that is not new", ch);

    // a hit read in the handshake cycle is not used across a flip of the next cycle, because an
    // invalidation marker of the handshake cycle may not have removed it before the compare
    logic dropped_q;
    logic [TBL_IDX_W-1:0] dropped_index_q;
    always_ff @(posedge clk_i) begin
      fast_index_q[ch] <= late_index[ch];
      dropped_q <= late_pending[ch] && late_hit[ch] && !late_fast[ch] && flip;
      dropped_index_q <= late_index[ch];
    end

    assert property (dropped_q |-> table_lookup_state[dropped_index_q])
    else $error("registered hit of channel %0d used across a flip", ch);

    // an entry loaded downstream at its handshake is issued once its lookup is resolved
    assert property (late_pending[ch] && late_fast[ch] |=> issued_q_prev_index_ok[ch])
    else $error("channel %0d: an entry loaded at its handshake did not become issued", ch);

    // an entry whose lookup is not resolved never issues downstream
    assert property ((chosen[ch] & table_new) == '0)
    else $error("channel %0d issued an entry before its registered lookup", ch);

    // a same-ID transaction of the next cycle does not pass one whose lookup is not resolved,
    // unless that one went downstream at its handshake
    assert property (fast_load[ch] |-> ((same_id[ch] & table_new & ~issued) == '0))
    else $error("channel %0d passed a same-ID transaction before its registered lookup", ch);

    // AR and AW allocate in the miss buffer only from their registered miss
    assert property (alloc_gnt[ch] |-> late_fire[ch] && !late_hit[ch])
    else $error("channel %0d allocated without a registered miss", ch);

    // a filter loads from a hit only when no marker came in the handshake cycle or this one
    assert property (filter_load_hit[ch] |-> !inval_valid && !$past(inval_valid))
    else $error("filter %0d loaded from a hit across an invalidation marker", ch);
  end

  // The issue stage holds one issued entry of its channel, one-hot, until the downstream address
  // register has room, and nothing else loads that register while it holds one.
  logic [TBL_DEPTH-1:0] table_issued_state;
  always_comb begin
    for (int i = 0; i < TBL_DEPTH; i++) begin
      table_issued_state[i] = table_valid[i] && (table_state[i] == OS_ISSUED);
    end
  end

  logic [1:0] yield_taken;
  logic [1:0] answer_second;
  // ready or issued, where a held answer waits
  logic [TBL_DEPTH-1:0] table_ready_issued;
  always_comb begin
    for (int i = 0; i < TBL_DEPTH; i++) begin
      table_ready_issued[i] = table_valid[i] &&
          ((table_state[i] == OS_READY) || (table_state[i] == OS_ISSUED));
    end
  end

  for (genvar ch = 0; ch < 2; ch++) begin : g_stage
    assert property ($onehot0(stage_entry[ch]) && (stage_valid[ch] == (stage_entry[ch] != '0)))
    else $error("issue stage of channel %0d holds no single entry", ch);

    assert property (stage_valid[ch] |->
                     ((stage_entry[ch] & table_issued_state &
                       (ch[0] ? table_write : ~table_write)) == stage_entry[ch]))
    else $error("issue stage of channel %0d holds an entry that is not issued on its channel", ch);

    // nothing issued depends on the staged entry, so it is the newest issued of its order
    logic stage_newest;
    always_comb begin
      stage_newest = 1'b1;
      for (int i = 0; i < TBL_DEPTH; i++) begin
        for (int j = 0; j < TBL_DEPTH; j++) begin
          if (stage_entry[ch][i] && issued[j] &&
              (ch[0] ? table_dep_write[j][i] : table_depend[j][i])) begin
            stage_newest = 1'b0;
          end
        end
      end
    end

    assert property (stage_valid[ch] |-> stage_newest)
    else $error("issue stage of channel %0d holds an entry that a later issued one depends on", ch);

    // the entry is kept in a register here, as Verilator takes no $stable of an array element
    logic stage_held_q;
    logic [TBL_DEPTH-1:0] stage_entry_q;
    always_ff @(posedge clk_i) begin
      stage_held_q  <= stage_valid[ch] && (!dn_room[ch] || new_fire[ch]);
      stage_entry_q <= stage_entry[ch];
    end

    assert property (stage_held_q |-> stage_valid[ch] && (stage_entry[ch] == stage_entry_q))
    else $error("issue stage of channel %0d lost its entry before it was loaded", ch);

    assert property (stage_valid[ch] && dn_room[ch] && !new_fire[ch] |-> dn_load[ch] &&
                     !dn_fast[ch] && !owner_bypass[ch])
    else $error("channel %0d did not load the entry of its issue stage", ch);

    // the staged entry gives the register to a handshake of its channel
    assert property (stage_valid[ch] && new_fire[ch] |-> !dn_load[ch] || dn_fast[ch])
    else $error("channel %0d loaded its issue stage in a cycle with a handshake", ch);

    assert property (owner_bypass[ch] |-> !stage_valid[ch] && dn_room[ch] && !new_fire[ch])
    else $error("channel %0d passed its issue stage with an answer", ch);

    // a hit passes a staged read, never a staged write
    assert property (dn_fast[ch] |-> dn_room[ch] && new_fire[ch] && !(ch[0] && stage_valid[ch]))
    else $error("channel %0d loaded a hit past a staged write or without room", ch);

    // A staged entry yields when a handshake takes the cycle in which it would have been loaded.
    // After a yield the entry takes the register in the next cycle, or later only while the
    // register is full, and the channel accepts no address until then.
    logic yield_wait_q;
    logic [TBL_DEPTH-1:0] yield_entry_q;
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        yield_wait_q <= 1'b0;
      end else begin
        yield_wait_q <= (stage_valid[ch] && dn_room[ch] && new_fire[ch]) ||
            (yield_wait_q && !dn_room[ch]);
      end
      if (stage_valid[ch] && dn_room[ch] && new_fire[ch]) begin
        yield_entry_q <= stage_entry[ch];
      end
    end

    a_yield_bound :
    assert property (yield_wait_q |-> stage_valid[ch] && (stage_entry[ch] == yield_entry_q) &&
                     (!dn_room[ch] || (dn_load[ch] && !dn_fast[ch])))
    else $error("channel %0d: a yielded staged entry was not loaded within its bound", ch);

    a_yield_ready :
    assert property (yield_wait_q |-> !new_ready[ch])
    else $error("channel %0d accepted an address while a yielded entry waited", ch);

    assign yield_taken[ch] = yield_wait_q && dn_room[ch];

    // An answer whose owner is free to issue but misses a register with room in its arrival
    // cycle is held. Its channel accepts no address while the entry waits ready or in the stage,
    // and with room in the next two cycles the entry is loaded in one of them.
    logic answer_missed;
    logic [TBL_DEPTH-1:0] stage_taken;
    logic [TBL_DEPTH-1:0] held_live;
    logic [TBL_DEPTH-1:0] held_q;
    logic first_q;
    logic second_q;
    logic [TBL_DEPTH-1:0] first_entry_q;
    logic [TBL_DEPTH-1:0] second_entry_q;
    assign answer_missed = (answer_owner[ch] != '0) && dn_room[ch] && !owner_bypass[ch];
    assign stage_taken = (stage_valid[ch] && dn_load[ch] && !dn_fast[ch]) ? stage_entry[ch] : '0;
    assign held_live = held_q & table_ready_issued;

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        held_q   <= '0;
        first_q  <= 1'b0;
        second_q <= 1'b0;
      end else begin
        held_q   <= (held_live & ~stage_taken) | (answer_missed ? answer_owner[ch] : '0);
        first_q  <= answer_missed;
        second_q <= first_q && dn_room[ch] && ((stage_taken & first_entry_q) == '0);
      end
      first_entry_q  <= answer_owner[ch];
      second_entry_q <= first_entry_q;
    end

    a_answer_ready :
    assert property ((held_live != '0) |-> !new_ready[ch])
    else $error("channel %0d accepted an address while a held answer waited", ch);

    a_answer_bound :
    assert property (second_q && dn_room[ch] |-> (stage_taken == second_entry_q))
    else $error("channel %0d: a held answer was not loaded within two cycles of its arrival", ch);

    assign answer_second[ch] = second_q && dn_room[ch] && (stage_taken == second_entry_q);
  end

  // a hit passes a staged read, and a staged entry yields and then takes the register
  cp_hit_past_stage :
  cover property (dn_fast[0] && stage_valid[0]);

  cp_stage_yield_taken :
  cover property (yield_taken != '0);

  // a held answer is loaded in the second cycle after its arrival
  cp_answer_held :
  cover property (answer_second != '0);

  // a miss of the table port is queued in the miss buffer before its request is sent
  logic table_alloc_q;
  logic [MB_IDX_W-1:0] table_alloc_slot_q;
  always_ff @(posedge clk_i) begin
    table_alloc_q <= table_alloc;
    table_alloc_slot_q <= table_alloc_slot;
  end

  assert property (table_alloc_q |-> mb_state[table_alloc_slot_q] == MB_QUEUED)
  else $error("miss-buffer entry of the table port was not queued");

  // every new entry is named by a registered lookup
  for (genvar i = 0; i < TBL_DEPTH; i++) begin : g_entry
    assert property (table_valid[i] && table_new[i] |->
                     (late_pending[0] && (late_index[0] == TBL_IDX_W'(i))) ||
                     (late_pending[1] && (late_index[1] == TBL_IDX_W'(i))))
    else $error("table entry %0d is new with no registered lookup", i);
  end

  // A registered lookup never waits on a miss-buffer entry that this cycle's answer frees, as a
  // fill for the same page may land between the handshake and the registered stage: it goes back
  // to its lookup.
  for (genvar ch = 0; ch < 2; ch++) begin : g_answered
    logic requeued_q;
    logic [TBL_IDX_W-1:0] requeued_index_q;
    always_ff @(posedge clk_i) begin
      requeued_q <= late_pending[ch] && !late_hit[ch] && match[ch] && answer &&
          (match_slot[ch] == rsp_slot);
      requeued_index_q <= late_index[ch];
    end

    assert property (requeued_q |-> table_lookup_state[requeued_index_q])
    else $error("channel %0d waits on the miss-buffer entry answered with its lookup", ch);
  end

  for (genvar port = 0; port < 3; port++) begin : g_match
    // at most one micro-TLB entry matches a lookup
    assert property ($onehot0(port_match[port]))
    else $error("lookup port %0d matched several micro-TLB entries", port);
  end

  // context slots: a valid entry names one slot, a free slot is always there for a fill
  for (genvar e = 0; e < UTLB_ENTRIES; e++) begin : g_utlb
    assert property (utlb_valid[e] |-> $onehot(utlb_slot[e]))
    else $error("micro-TLB entry %0d names %0d context slots", e, $countones(utlb_slot[e]));
  end

  assert property (first_free != '0)
  else $error("no free context slot");

  assert property (fill_valid |-> $onehot(fill_slot))
  else $error("fill without one context slot");

  // the registered stage is empty out of reset
  assert property (@(posedge clk_i) disable iff (1'b0) $rose(
      rst_ni
  ) |-> (late_fire == '0) && (late_pending == '0) && (stage_valid == '0))
  else $error("registered lookup or issue stage not cleared by reset");

endmodule
