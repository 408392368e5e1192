module lgn_tbu_issue
  import lgn_pkg::*;
  import lgn_tbu_pkg::*;
#(
    parameter  int unsigned TBL_DEPTH = lgn_pkg::DS_OUTSTANDING,
    localparam int unsigned TBL_IDX_W = (TBL_DEPTH > 1) ? $clog2(TBL_DEPTH) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // ready entries and the owner of this cycle's answer, per channel (AR 0, AW 1)
    input logic  [TBL_DEPTH-1:0] candidate_i   [2],
    input logic  [TBL_DEPTH-1:0] owner_direct_i[2],
    input ax_t   [TBL_DEPTH-1:0] table_ax_i,
    input held_t [TBL_DEPTH-1:0] table_held_i,
    input ax_t                   owner_ax_i,
    input held_t                 owner_held_i,

    // handshakes, their micro-TLB hits and whether their order lets them go
    input logic [1:0] new_fire_i,
    input logic [1:0] new_hit_i,
    input logic [1:0] new_eligible_i,
    input ax_t        new_ax_i      [2],

    // entries chosen from the table, and the issue stage
    output logic [TBL_DEPTH-1:0] issue_o      [2],
    output logic [          1:0] table_load_o,
    output logic [          1:0] fast_load_o,
    output logic [          1:0] stage_valid_o,
    output logic [TBL_DEPTH-1:0] stage_entry_o[2],
    output logic [          1:0] accept_hold_o,

    // downstream address registers
    input  logic   [1:0] dn_room_i,
    output logic   [1:0] dn_load_o,
    output logic   [1:0] dn_fast_o,
    output dn_ax_t       dn_table_ax_o[2],
    output dn_ax_t       dn_fast_ax_o [2]
);

  typedef logic [TBL_DEPTH-1:0] vec_t;

  // the registered choice from the table, one-hot, per channel
  logic [1:0] stage_valid_q;
  vec_t stage_entry_q[2];
  // the staged entry gave the address register to a handshake and is taken next
  logic [1:0] yield_q;
  // the owner of an answer that missed the register in its arrival cycle, waiting in the table
  // (only it may be chosen) or in the stage
  logic [1:0] held_wait_q;
  vec_t held_entry_q[2];
  logic [1:0] held_staged_q;

  // A staged entry takes the address register only in a cycle without a handshake on its
  // channel, so the hit of that handshake can take it instead. The yield is decided by the
  // handshake and not by the hit, to keep the micro-TLB compare off the arbiters, the stage and
  // the table state.
  logic [1:0] stage_take;
  logic [1:0] stage_room;
  logic [1:0] stage_load;
  logic [1:0] owner_bypass;
  logic [1:0] ready_any;
  logic [1:0] owner_any;
  logic [1:0] candidate_any;
  logic [1:0] answer_missed;
  logic [1:0] answer_staged;
  logic [1:0] held_chosen;
  vec_t arb_request[2];
  vec_t ready_chosen[2];
  logic [TBL_IDX_W-1:0] unused_chosen_index[2];

  assign stage_take = stage_valid_q & dn_room_i & ~new_fire_i;
  assign stage_room = ~stage_valid_q | stage_take;

  // A held answer is the only entry its channel may choose, so that it enters the stage in the
  // cycle after its arrival whatever else is ready. The selects are registered.
  for (genvar ch = 0; ch < 2; ch++) begin : g_arb
    assign arb_request[ch] = held_wait_q[ch] ? (candidate_i[ch] & held_entry_q[ch]) :
        candidate_i[ch];

    lgn_rr_arb #(
        .N(TBL_DEPTH)
    ) u_arb (
        .clk_i,
        .rst_ni,
        .request_i    (arb_request[ch]),
        .advance_i    (stage_room[ch]),
        .grant_o      (ready_chosen[ch]),
        .grant_index_o(unused_chosen_index[ch]),
        .grant_valid_o(ready_any[ch])
    );
  end

  // Ready entries go first, then the owner of this cycle's answer. The choice is bound here,
  // whether it enters the stage or bypasses it.
  always_comb begin
    for (int ch = 0; ch < 2; ch++) begin
      owner_any[ch] = |owner_direct_i[ch];
      candidate_any[ch] = ready_any[ch] || owner_any[ch];
      for (int i = 0; i < TBL_DEPTH; i++) begin
        issue_o[ch][i] = stage_room[ch] &&
            (ready_any[ch] ? ready_chosen[ch][i] : owner_direct_i[ch][i]);
      end
    end
  end

  // The staged entry is read by its registered one-hot choice. It keeps its fields, because only
  // new, looking-up and waiting entries are written.
  ax_t   stage_ax  [2];
  held_t stage_held[2];
  always_comb begin
    for (int ch = 0; ch < 2; ch++) begin
      stage_ax[ch]   = '0;
      stage_held[ch] = '0;
      for (int i = 0; i < TBL_DEPTH; i++) begin
        if (stage_entry_q[ch][i]) begin
          stage_ax[ch]   = stage_ax[ch] | table_ax_i[i];
          stage_held[ch] = stage_held[ch] | table_held_i[i];
        end
      end
    end
  end

  // Downstream choice. A hit that is free to issue goes straight to the address register,
  // whatever the stage holds. The owner of an answer bypasses an empty stage when no entry is
  // ready and its channel has no handshake.
  always_comb begin
    for (int ch = 0; ch < 2; ch++) begin
      table_load_o[ch] = stage_room[ch] && candidate_any[ch];
      owner_bypass[ch] = dn_room_i[ch] && !stage_valid_q[ch] && !ready_any[ch] &&
          owner_any[ch] && !new_fire_i[ch];
      stage_load[ch] = table_load_o[ch] && !owner_bypass[ch];
      fast_load_o[ch] = dn_room_i[ch] && new_fire_i[ch] && new_hit_i[ch] && new_eligible_i[ch];

      dn_fast_ax_o[ch].attr = new_ax_i[ch].attr;
      // the page follows one cycle later, from the registered lookup
      dn_fast_ax_o[ch].addr = {PPN_W'(0), new_ax_i[ch].addr[PAGE_W-1:0]};
      if (stage_valid_q[ch]) begin
        dn_table_ax_o[ch].attr = stage_ax[ch].attr;
        dn_table_ax_o[ch].addr = compose_pa(stage_held[ch], stage_ax[ch].addr[PA_W-1:0]);
      end else begin
        dn_table_ax_o[ch].attr = owner_ax_i.attr;
        dn_table_ax_o[ch].addr = compose_pa(owner_held_i, owner_ax_i.addr[PA_W-1:0]);
      end
      dn_load_o[ch] = stage_take[ch] || owner_bypass[ch] || fast_load_o[ch];
      dn_fast_o[ch] = fast_load_o[ch];
    end
  end

  // issue stage
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
      for (int ch = 0; ch < 2; ch++) begin
        stage_entry_q[ch] <= '0;
      end
    end else begin
      for (int ch = 0; ch < 2; ch++) begin
        if (stage_room[ch]) begin
          stage_valid_q[ch] <= stage_load[ch];
          stage_entry_q[ch] <= owner_bypass[ch] ? '0 : issue_o[ch];
        end
      end
    end
  end

  // The staged entry yields when a handshake takes the cycle in which it would have been loaded.
  // It then keeps its channel's ready low until it has taken the register, so it yields once and
  // waits beyond the next cycle only while the register is full.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      yield_q <= '0;
    end else begin
      yield_q <= stage_valid_q & ((dn_room_i & new_fire_i) | (yield_q & ~dn_room_i));
    end
  end

  // The owner of an answer that could not take a register with room in its arrival cycle, behind
  // the chosen or staged entry or a handshake, holds its channel's ready low until it has taken
  // the register. It enters the stage in that cycle or, chosen first, in the next, so it is loaded
  // at most two cycles after its arrival. The hold stays set while the register is full.
  always_comb begin
    for (int ch = 0; ch < 2; ch++) begin
      answer_missed[ch] = owner_any[ch] && dn_room_i[ch] && !owner_bypass[ch];
      answer_staged[ch] = answer_missed[ch] && stage_room[ch] && !ready_any[ch];
      held_chosen[ch]   = held_wait_q[ch] && ready_any[ch] && stage_room[ch];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      held_wait_q   <= '0;
      held_staged_q <= '0;
      for (int ch = 0; ch < 2; ch++) begin
        held_entry_q[ch] <= '0;
      end
    end else begin
      for (int ch = 0; ch < 2; ch++) begin
        // a held entry that left the ready state unchosen (a flip) is dropped
        held_wait_q[ch] <= (held_wait_q[ch] && ready_any[ch] && !stage_room[ch]) ||
            (answer_missed[ch] && !answer_staged[ch]);
        if (answer_missed[ch]) begin
          held_entry_q[ch] <= owner_direct_i[ch];
        end
        if (stage_room[ch]) begin
          held_staged_q[ch] <= held_chosen[ch] || answer_staged[ch];
        end
      end
    end
  end

  assign stage_valid_o = stage_valid_q;
  assign stage_entry_o = stage_entry_q;
  assign accept_hold_o = yield_q | held_wait_q | held_staged_q;

endmodule
