module lgn_tbu_miss_buffer
  import lgn_pkg::*;
  import lgn_tbu_pkg::*;
#(
    parameter int unsigned MB_DEPTH = lgn_pkg::MB_DEPTH,
    // derived: the index of an entry; slot numbers outside keep the width of the interface
    localparam int unsigned SLOT_W  = (MB_DEPTH > 1) ? $clog2(MB_DEPTH) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // new entries, one port each for AR, AW and the table
    input  logic   [LOOKUP_PORTS-1:0] alloc_active_i,
    input  logic   [LOOKUP_PORTS-1:0] alloc_req_i,
    input  alloc_t                    alloc_i        [LOOKUP_PORTS],
    output logic   [LOOKUP_PORTS-1:0] alloc_gnt_o,
    output logic   [    MB_IDX_W-1:0] alloc_slot_o   [LOOKUP_PORTS],
    output logic                      prefetch_room_o,

    // requests already pending for a page
    input  tag_t                    match_tag_i [LOOKUP_PORTS],
    output logic [LOOKUP_PORTS-1:0] match_hit_o,
    output logic [    MB_IDX_W-1:0] match_slot_o[LOOKUP_PORTS],

    output logic     req_valid_o,
    output tbu_req_t req_o,
    input  logic     req_ready_i,

    // answers and resumes
    input logic                         rsp_valid_i,
    input tbu_rsp_kind_e                rsp_kind_i,
    input logic          [MB_IDX_W-1:0] rsp_slot_i,
    input tbu_status_e                  rsp_status_i,
    input logic                         rsp_retry_i,

    // the entry named by the answer or by a resume
    output alloc_t rsp_entry_o,
    output logic   resume_term_o,

    output logic stalled_o,
    output logic busy_o
);

  typedef enum logic [1:0] {
    MB_FREE    = 2'd0,
    MB_QUEUED  = 2'd1,
    MB_SENT    = 2'd2,
    MB_STALLED = 2'd3
  } mb_state_e;

  mb_state_e [MB_DEPTH-1:0] state_q;
  mb_state_e [MB_DEPTH-1:0] state_d;
  alloc_t [MB_DEPTH-1:0] entry_q;

  logic req_valid_q;
  tbu_req_t req_q;

  logic answer;
  logic resume;
  logic [SLOT_W-1:0] rsp_slot;
  // a slot number names one of this unit's entries, so its upper bits are zero
  logic unused_rsp_slot;
  assign rsp_slot = SLOT_W'(rsp_slot_i);
  assign unused_rsp_slot = ^rsp_slot_i;
  assign answer = rsp_valid_i && (rsp_kind_i == TRSP_XLATE);
  assign resume = rsp_valid_i && (rsp_kind_i == TRSP_RESUME) && (state_q[rsp_slot] == MB_STALLED);

  // candidates: the lowest free slots, one-hot, from the registered states
  logic [MB_DEPTH-1:0] free;
  logic [MB_DEPTH-1:0] candidate[LOOKUP_PORTS];
  logic [SLOT_W-1:0] candidate_index[LOOKUP_PORTS];
  logic [LOOKUP_PORTS-1:0] candidate_valid;
  always_comb begin
    for (int s = 0; s < MB_DEPTH; s++) begin
      free[s] = (state_q[s] == MB_FREE);
    end
  end

  // Each free slot's rank among the free slots below it, by a prefix tree of counts saturated at
  // LOOKUP_PORTS. The k-th candidate is the free slot of rank k. Unlike a chain of first-free
  // searches, the tree keeps the depth and the fan-out of the free flags low, because this logic
  // steers the write of every entry.
  localparam int unsigned RANK_W = $clog2(LOOKUP_PORTS + 1);

  function automatic logic [RANK_W-1:0] count_add(input logic [RANK_W-1:0] a,
                                                  input logic [RANK_W-1:0] b);
    logic [RANK_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return (sum > (RANK_W + 1)'(LOOKUP_PORTS)) ? RANK_W'(LOOKUP_PORTS) : sum[RANK_W-1:0];
  endfunction

  logic [RANK_W-1:0] rank[MB_DEPTH];
  logic [RANK_W-1:0] free_total;

  always_comb begin
    logic [RANK_W-1:0] level[MB_DEPTH];
    logic [RANK_W-1:0] next_level[MB_DEPTH];
    for (int s = 0; s < MB_DEPTH; s++) begin
      level[s] = RANK_W'(free[s]);
    end
    for (int shift = 1; shift < MB_DEPTH; shift = shift * 2) begin
      for (int s = 0; s < MB_DEPTH; s++) begin
        next_level[s] = (s >= shift) ? count_add(level[s], level[s-shift]) : level[s];
      end
      level = next_level;
    end
    rank[0] = '0;
    for (int s = 1; s < MB_DEPTH; s++) begin
      rank[s] = level[s-1];
    end
    free_total = level[MB_DEPTH-1];
  end

  always_comb begin
    for (int k = 0; k < LOOKUP_PORTS; k++) begin
      candidate_valid[k] = free_total > RANK_W'(k);
      candidate_index[k] = '0;
      for (int s = 0; s < MB_DEPTH; s++) begin
        candidate[k][s] = free[s] && (rank[s] == RANK_W'(k));
        if (candidate[k][s]) begin
          candidate_index[k] = candidate_index[k] | SLOT_W'(s);
        end
      end
    end
  end

  // Port p takes the candidate counted by the active ports before it, whether or not they
  // allocate, so that the late hits and matches only decide the grants and never move an entry.
  logic [1:0] position[LOOKUP_PORTS];
  logic [LOOKUP_PORTS-1:0] candidate_taken;
  always_comb begin
    position[0] = '0;
    for (int port = 1; port < LOOKUP_PORTS; port++) begin
      position[port] = position[port-1] + 2'(alloc_active_i[port-1]);
    end
    candidate_taken = '0;
    for (int port = 0; port < LOOKUP_PORTS; port++) begin
      alloc_gnt_o[port]  = alloc_req_i[port] && candidate_valid[position[port]];
      alloc_slot_o[port] = MB_IDX_W'(candidate_index[position[port]]);
      if (alloc_gnt_o[port]) begin
        candidate_taken[position[port]] = 1'b1;
      end
    end
  end

  // entry of each candidate: the first, second and third active port
  alloc_t landing[LOOKUP_PORTS];
  always_comb begin
    landing[0] = alloc_active_i[0] ? alloc_i[0] : (alloc_active_i[1] ? alloc_i[1] : alloc_i[2]);
    landing[1] = (alloc_active_i[0] && alloc_active_i[1]) ? alloc_i[1] : alloc_i[2];
    landing[2] = alloc_i[2];
  end

  // keep one entry back for demand misses
  assign prefetch_room_o = free_total > RANK_W'(1);

  // A pending entry for the page, matched from registers alone: an entry answered in this cycle
  // still matches, and the table sends a transaction that matched it back to its lookup.
  always_comb begin
    for (int port = 0; port < LOOKUP_PORTS; port++) begin
      match_hit_o[port]  = 1'b0;
      match_slot_o[port] = '0;
      for (int s = MB_DEPTH - 1; s >= 0; s--) begin
        if (((state_q[s] == MB_QUEUED) || (state_q[s] == MB_SENT)) &&
            (entry_q[s].query.tag == match_tag_i[port])) begin
          match_hit_o[port]  = 1'b1;
          match_slot_o[port] = MB_IDX_W'(s);
        end
      end
    end
  end

  // request register: queued entries first, then a new miss of AR or AW of this cycle
  logic [MB_DEPTH-1:0] queued;
  logic [MB_DEPTH-1:0] unused_queued_grant;
  logic [SLOT_W-1:0] queued_index;
  logic queued_any;
  logic req_load;
  logic alloc_any;
  logic alloc_direct;

  always_comb begin
    for (int s = 0; s < MB_DEPTH; s++) begin
      queued[s] = (state_q[s] == MB_QUEUED);
    end
  end

  assign req_load = !req_valid_q || req_ready_i;

  lgn_rr_arb #(
      .N(MB_DEPTH)
  ) u_queued_arb (
      .clk_i,
      .rst_ni,
      .request_i    (queued),
      .advance_i    (req_load),
      .grant_o      (unused_queued_grant),
      .grant_index_o(queued_index),
      .grant_valid_o(queued_any)
  );

  // The first candidate taken by AR or AW goes straight to the request register when nothing is
  // queued. An entry of the table port is always queued first and sent a cycle later, because its
  // grant follows the micro-TLB compare of the table's lookup in the same cycle.
  logic [LOOKUP_PORTS-1:0] direct_candidate;
  logic [LOOKUP_PORTS-1:0] channel_taken;
  always_comb begin
    channel_taken = '0;
    for (int port = 0; port < 2; port++) begin
      if (alloc_gnt_o[port]) begin
        channel_taken[position[port]] = 1'b1;
      end
    end
  end

  assign alloc_any = |channel_taken;
  assign alloc_direct = req_load && !queued_any;
  always_comb begin
    direct_candidate = '0;
    for (int k = LOOKUP_PORTS - 1; k >= 0; k--) begin
      if (channel_taken[k]) begin
        direct_candidate = '0;
        direct_candidate[k] = 1'b1;
      end
    end
  end

  // The queued request goes first, else the first taken candidate. The lookups of AR and AW
  // come from registers, so the choice is made here.
  function automatic tbu_req_t request_of(input logic prefetch, input logic [SLOT_W-1:0] slot,
                                          input lookup_t source);
    tbu_req_t request;
    request.prefetch = prefetch;
    request.slot = MB_IDX_W'(slot);
    request.did = source.tag.did;
    request.pid = source.tag.pid;
    request.vpn = source.tag.vpn;
    request.access = source.access;
    return request;
  endfunction

  tbu_req_t req_d;
  always_comb begin
    req_d = '0;
    for (int k = 0; k < LOOKUP_PORTS; k++) begin
      if (direct_candidate[k]) begin
        req_d = req_d | request_of(landing[k].prefetch, candidate_index[k], landing[k].query);
      end
    end
    if (queued_any) begin
      req_d =
          request_of(entry_q[queued_index].prefetch, queued_index, entry_q[queued_index].query);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else if (req_load) begin
      req_valid_q <= queued_any || alloc_any;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_load) begin
      req_q <= req_d;
    end
  end

  assign req_valid_o = req_valid_q;
  assign req_o = req_q;

  // entry states, answers and resumes first, then the new entries
  mb_state_e [MB_DEPTH-1:0] state_kept;

  always_comb begin
    for (int s = 0; s < MB_DEPTH; s++) begin
      state_kept[s] = state_q[s];
    end
    if (req_load && queued_any) begin
      state_kept[queued_index] = MB_SENT;
    end
    if (answer) begin
      state_kept[rsp_slot] = ((rsp_status_i == TBU_STALL) && entry_q[rsp_slot].owner_valid) ?
          MB_STALLED : MB_FREE;
    end
    if (resume) begin
      state_kept[rsp_slot] = rsp_retry_i ? MB_QUEUED : MB_FREE;
    end
  end

  always_comb begin
    for (int s = 0; s < MB_DEPTH; s++) begin
      state_d[s] = state_kept[s];
      for (int k = 0; k < LOOKUP_PORTS; k++) begin
        if (candidate[k][s] && candidate_taken[k]) begin
          state_d[s] = (direct_candidate[k] && alloc_direct) ? MB_SENT : MB_QUEUED;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int s = 0; s < MB_DEPTH; s++) begin
        state_q[s] <= MB_FREE;
      end
    end else begin
      for (int s = 0; s < MB_DEPTH; s++) begin
        state_q[s] <= state_d[s];
      end
    end
  end

  // a candidate is written whether or not it is taken, because an untaken one stays free
  always_ff @(posedge clk_i) begin
    for (int s = 0; s < MB_DEPTH; s++) begin
      for (int k = 0; k < LOOKUP_PORTS; k++) begin
        if (candidate[k][s]) begin
          entry_q[s] <= landing[k];
        end
      end
    end
  end

  assign rsp_entry_o   = entry_q[rsp_slot];
  assign resume_term_o = resume && !rsp_retry_i && entry_q[rsp_slot].owner_valid;

  // new entries are never stalled, so the flag is taken before the allocations
  logic stalled_q;
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stalled_q <= 1'b0;
    end else begin
      stalled_q <= 1'b0;
      for (int s = 0; s < MB_DEPTH; s++) begin
        if (state_kept[s] == MB_STALLED) begin
          stalled_q <= 1'b1;
        end
      end
    end
  end

  assign stalled_o = stalled_q;

  always_comb begin
    busy_o = req_valid_q;
    for (int s = 0; s < MB_DEPTH; s++) begin
      busy_o |= (state_q[s] != MB_FREE);
    end
  end

endmodule
