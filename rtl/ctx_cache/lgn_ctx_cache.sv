module lgn_ctx_cache
  import lgn_pkg::*;
#(
    parameter int unsigned CTX_ENTRIES  = lgn_pkg::CTX_ENTRIES,
    parameter int unsigned CTX_MB_DEPTH = lgn_pkg::CTX_MB_DEPTH
) (
    input logic clk_i,
    input logic rst_ni,

    lgn_cfg_if.unit         cfg,
    lgn_stream_if.sink      req_in,
    lgn_stream_if.sink      cmd_in,
    lgn_stream_if.source    op_out,
    lgn_flow_if.sink        pred_in,
    lgn_mem_rd_if.requester mem_rd,
    lgn_sync_status_if.ctx  sync,

    output logic busy_o
);

  localparam int unsigned MB_W = $clog2(CTX_MB_DEPTH);
  localparam int unsigned ENTRY_W = $clog2(CTX_ENTRIES);
  localparam int unsigned REQ_PASSED_MAX = 4;
  localparam int unsigned REQ_PASSED_W = $clog2(REQ_PASSED_MAX + 1);

  // sizes, never above the package values that fix the shared formats
  if (CTX_ENTRIES < 2 || CTX_ENTRIES > lgn_pkg::CTX_ENTRIES) begin : g_entries_range
    $error("lgn_ctx_cache: CTX_ENTRIES %0d is outside 2 to %0d", CTX_ENTRIES, lgn_pkg::CTX_ENTRIES);
  end
  if (CTX_MB_DEPTH < 2 || CTX_MB_DEPTH > lgn_pkg::CTX_MB_DEPTH) begin : g_mb_range
    $error(
        "lgn_ctx_cache: CTX_MB_DEPTH %0d is outside 2 to %0d", CTX_MB_DEPTH, lgn_pkg::CTX_MB_DEPTH
    );
  end

  typedef enum logic [1:0] {
    MB_FREE,
    MB_WAIT,
    MB_ATTACHED,
    MB_READY
  } mb_state_e;

  dir_mode_e                dir_mode;
  logic         [PPN_W-1:0] ddt_ppn;
  xreq_t                    new_req;
  cmd_op_t                  cmd;
  pred_update_t             pred_update;

  assign dir_mode = cfg.cfg.dir_mode;
  assign ddt_ppn = cfg.cfg.ddt_ppn;
  assign new_req = req_in.data;
  assign cmd = cmd_in.data;
  assign pred_update = pred_in.data;

  // miss buffer
  mb_state_e                       mb_state    [CTX_MB_DEPTH];
  xreq_t        [CTX_MB_DEPTH-1:0] mb_req;
  logic         [CTX_MB_DEPTH-1:0] mb_stale;
  logic         [CTX_MB_DEPTH-1:0] mb_err;
  logic         [CTX_MB_DEPTH-1:0] mb_direct;
  fault_cause_e                    mb_cause    [CTX_MB_DEPTH];
  logic         [CTX_MB_DEPTH-1:0] mb_pide;
  logic         [CTX_MB_DEPTH-1:0] mb_suppress;
  logic         [CTX_MB_DEPTH-1:0] mb_used;
  logic         [CTX_MB_DEPTH-1:0] mb_wait;
  logic         [CTX_MB_DEPTH-1:0] mb_ready;
  logic         [CTX_MB_DEPTH-1:0] mb_attached;
  logic                            mb_free_any;
  logic         [        MB_W-1:0] mb_free_idx;

  always_comb begin
    mb_free_any = 1'b0;
    mb_free_idx = '0;
    for (int i = CTX_MB_DEPTH - 1; i >= 0; i--) begin
      mb_used[i] = mb_state[i] != MB_FREE;
      mb_wait[i] = mb_state[i] == MB_WAIT;
      mb_ready[i] = mb_state[i] == MB_READY;
      mb_attached[i] = mb_state[i] == MB_ATTACHED;
      if (mb_state[i] == MB_FREE) begin
        mb_free_any = 1'b1;
        mb_free_idx = MB_W'(i);
      end
    end
  end

  // context cache entries
  logic     [ CTX_ENTRIES-1:0]            cc_valid;
  logic     [ CTX_ENTRIES-1:0][DID_W-1:0] cc_did;
  logic     [ CTX_ENTRIES-1:0][PID_W-1:0] cc_pid;
  ctx_t     [ CTX_ENTRIES-1:0]            cc_ctx;
  logic     [ CTX_ENTRIES-1:0]            cc_first_2m;
  logic     [ CTX_ENTRIES-1:0]            cc_seen_4k;
  logic     [ CTX_ENTRIES-1:0]            cc_seen_2m;

  // op selection: commands, then replays, then new requests
  logic                                   stage_ready;
  logic                                   out_valid;
  pipe_op_t                               out_op;
  logic                                   replay_any;
  logic     [CTX_MB_DEPTH-1:0]            replay_grant;
  logic     [        MB_W-1:0]            replay_idx;
  logic                                   take_cmd;
  logic                                   cmd_room;
  logic                                   take_replay;
  logic                                   pick_replay;
  logic                                   pick_cmd;
  logic                                   pick_inval;
  logic                                   take_req;
  logic                                   replay_turn;
  logic     [REQ_PASSED_W-1:0]            req_passed;
  logic                                   req_turn;
  logic                                   req_first;
  logic                                   pick_req;

  assign stage_ready = !out_valid || op_out.ready;

  // Replays take turns from above the last one. The grant is chosen a cycle ahead and held in
  // flops, so the replayed request leaves a register into the lookup and the output operation.
  // An entry leaves the ready state only by its own replay, which also reloads the grant, so a
  // held grant always names a ready entry.
  logic [CTX_MB_DEPTH-1:0] replay_above_q;
  logic [CTX_MB_DEPTH-1:0] replay_candidates;
  logic [CTX_MB_DEPTH-1:0] replay_masked;
  logic [CTX_MB_DEPTH-1:0] replay_choice;
  logic [CTX_MB_DEPTH-1:0] replay_next;
  logic [        MB_W-1:0] replay_next_idx;

  function automatic logic [CTX_MB_DEPTH-1:0] above_first(input logic [CTX_MB_DEPTH-1:0] bits);
    logic [CTX_MB_DEPTH-1:0] above;
    above = bits << 1;
    for (int shift = 1; shift < CTX_MB_DEPTH; shift = shift * 2) begin
      above = above | (above << shift);
    end
    return above;
  endfunction

  assign replay_any = |replay_grant;
  assign replay_candidates = mb_ready & ~replay_grant;
  assign replay_masked = replay_candidates & replay_above_q;

  always_comb begin
    if (|replay_masked) begin
      replay_choice = replay_masked & ~above_first(replay_masked);
    end else begin
      replay_choice = replay_candidates & ~above_first(replay_candidates);
    end
    if (take_replay || !replay_any) begin
      replay_next = replay_choice;
    end else begin
      replay_next = replay_grant;
    end
    replay_next_idx = '0;
    for (int i = 0; i < CTX_MB_DEPTH; i++) begin
      if (replay_next[i]) begin
        replay_next_idx = replay_next_idx | MB_W'(i);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      replay_grant   <= '0;
      replay_idx     <= '0;
      replay_above_q <= '0;
    end else begin
      replay_grant <= replay_next;
      replay_idx   <= replay_next_idx;
      if (|replay_next) begin
        replay_above_q <= above_first(replay_next);
      end
    end
  end

  // a pin request may park, so it needs a free miss-buffer entry like a new request; the
  // source is chosen without op_out.ready, which only enables the updates and may come late
  assign cmd_room = (cmd.kind == COP_INVAL) || mb_free_any;

  // after a command a waiting replay goes first, so a stream of commands cannot hold back the
  // answers of a directory walk
  assign pick_cmd = cmd_in.valid && cmd_room && !(replay_turn && replay_any) && !req_first;
  assign pick_replay = !pick_cmd && replay_any && !req_first;
  assign pick_inval = pick_cmd && (cmd.kind == COP_INVAL);

  // port request after REQ_PASSED_MAX others in a row. req_turn is decoded from the counter flops
  // alone, to keep the counter off the path from the replay arbiter to the output register. The
  // count is cleared when the arbiter drops its request, and a request is held until taken, so
  // req_first leaves out the late req_in.valid.
  assign req_turn = req_passed == REQ_PASSED_W'(REQ_PASSED_MAX);
  assign req_first = req_turn && mb_free_any;

  assign take_cmd = pick_cmd && stage_ready;
  assign take_replay = pick_replay && stage_ready;
  assign pick_req = mb_free_any && (req_turn || (!cmd_in.valid && !replay_any));
  assign take_req = pick_req && req_in.valid && stage_ready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      replay_turn <= 1'b0;
    end else if (take_cmd) begin
      replay_turn <= 1'b1;
    end else if (take_replay) begin
      replay_turn <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !req_in.valid || take_req) begin
      req_passed <= '0;
    end else if ((take_cmd || take_replay) && !req_turn) begin
      req_passed <= req_passed + 1'b1;
    end
  end

  assign cmd_in.ready = stage_ready && cmd_room && !(replay_turn && replay_any) && !req_first;
  assign req_in.ready = stage_ready && pick_req;

  // context stage
  logic  inval_now;
  logic  stage_valid;
  xreq_t stage_req;
  logic  stage_err;

  assign inval_now   = take_cmd && pick_inval;
  assign stage_valid = take_replay || take_req || (take_cmd && (cmd.kind == COP_PIN));

  // replayed entry
  xreq_t       replay_req;
  logic        replay_err;
  logic        replay_direct;
  logic        replay_stale;
  logic  [7:0] replay_cause;
  logic        replay_pide;
  logic        replay_suppress;

  always_comb begin
    replay_req = '0;
    replay_err = 1'b0;
    replay_direct = 1'b0;
    replay_stale = 1'b0;
    replay_cause = '0;
    replay_pide = 1'b0;
    replay_suppress = 1'b0;
    for (int i = 0; i < CTX_MB_DEPTH; i++) begin
      if (replay_grant[i]) begin
        replay_req |= mb_req[i];
        replay_err |= mb_err[i];
        replay_direct |= mb_direct[i];
        replay_stale |= mb_stale[i];
        replay_cause |= mb_cause[i];
        replay_pide |= mb_pide[i];
        replay_suppress |= mb_suppress[i];
      end
    end
  end

  always_comb begin
    if (pick_cmd) begin
      stage_req = cmd.pin_req;
    end else if (pick_replay) begin
      stage_req = replay_req;
    end else begin
      stage_req = new_req;
    end
  end

  // a waiter of a directory walk takes the walk's outcome, not a second lookup
  logic               use_walk;
  ctx_t               walk_ctx;
  logic [ENTRY_W-1:0] walk_fill_idx;

  assign stage_err = pick_replay && replay_err;
  assign use_walk  = pick_replay && replay_direct;

  // lookup
  logic [CTX_ENTRIES-1:0] hit_vec;
  logic                   hit;
  logic [    ENTRY_W-1:0] hit_idx;
  ctx_t                   hit_ctx;

  always_comb begin
    hit = 1'b0;
    hit_idx = '0;
    for (int e = CTX_ENTRIES - 1; e >= 0; e--) begin
      hit_vec[e] = cc_valid[e] && (cc_did[e] == stage_req.req.did) &&
          (!cc_ctx[e].pide || (cc_pid[e] == stage_req.req.pid));
      if (hit_vec[e]) begin
        hit = 1'b1;
        hit_idx = ENTRY_W'(e);
      end
    end
  end

  logic      found;
  ctx_t      found_ctx;
  ctx_pred_t found_pred;

  assign hit_ctx = cc_ctx[hit_idx];
  assign found = use_walk || hit;
  assign found_ctx = use_walk ? walk_ctx : hit_ctx;

  // a waiter of the walk sees the clear bits of the entry just filled; after a stopped walk the
  // index names no entry of its context, which costs at most a wrong size guess
  always_comb begin
    if (use_walk) begin
      found_pred = '{idx: CTX_IDX_W'(walk_fill_idx), default: 1'b0};
    end else begin
      found_pred = '{
          idx: CTX_IDX_W'(hit_idx),
          first_2m: cc_first_2m[hit_idx],
          seen_4k: cc_seen_4k[hit_idx],
          seen_2m: cc_seen_2m[hit_idx]
      };
    end
  end

  // address checks
  logic [VPN_W-1:38-PAGE_W] vpn;
  logic                     high_zero;
  logic                     sv39_ok;
  logic                     sv48_ok;
  logic                     s1_ok;
  logic                     s2_ok;

  assign vpn = stage_req.req.vpn[VPN_W-1:38-PAGE_W];
  assign high_zero = vpn[VPN_W-1:PA_W-PAGE_W] == '0;
  assign sv39_ok = (vpn[VPN_W-1:38-PAGE_W] == '0) || (vpn[VPN_W-1:38-PAGE_W] == '1);
  assign sv48_ok = (vpn[VPN_W-1:47-PAGE_W] == '0) || (vpn[VPN_W-1:47-PAGE_W] == '1);
  assign s1_ok = (found_ctx.s1_fmt == S1_SV48) ? sv48_ok : sv39_ok;
  assign s2_ok = (found_ctx.s2_fmt == S2_SV48X4) ? (vpn[VPN_W-1:50-PAGE_W] == '0) :
      (vpn[VPN_W-1:41-PAGE_W] == '0);

  // outcome of a page request: recorded only for a valid context with PRE set
  logic         page_ok;
  fault_cause_e page_cause;

  always_comb begin
    page_ok    = 1'b0;
    page_cause = CAUSE_NONE;
    if (dir_mode != DIR_TWO_LEVEL) begin
      page_cause = CAUSE_NONE;
    end else if (stage_err) begin
      page_cause = fault_cause_e'(replay_cause);
    end else if (!(found_ctx.mode inside {MODE_BYPASS, MODE_S1, MODE_S2, MODE_NESTED})) begin
      page_cause = CAUSE_FAULT_ALL;
    end else begin
      page_ok = found_ctx.pre;
    end
  end

  // outcome of the stage
  pipe_op_t stage_op;
  logic     stage_miss;

  always_comb begin
    stage_op     = '0;
    stage_miss   = 1'b0;
    stage_op.req = stage_req;
    if (pick_inval) begin
      stage_op.kind  = POP_INVAL;
      stage_op.req   = '0;
      stage_op.inval = cmd.inval;
    end else begin
      stage_op.kind  = POP_REQ;
      stage_op.stale = pick_replay && (replay_direct || replay_err) && replay_stale;
      if (dir_mode == DIR_BARE) begin
        stage_op.resolved = 1'b1;
        stage_op.ctx.mode = MODE_BYPASS;
        stage_op.status   = high_zero ? XS_OK : XS_TERMINATE;
      end else if (dir_mode != DIR_TWO_LEVEL) begin
        stage_op.resolved = 1'b1;
        stage_op.status   = XS_TERMINATE;
      end else if (stage_err) begin
        stage_op.resolved = 1'b1;
        stage_op.status   = XS_FAULT;
        stage_op.cause    = fault_cause_e'(replay_cause);
        stage_op.ctx.pide = replay_pide;
        stage_op.ctx.suppress = replay_suppress;
      end else if (!found) begin
        stage_miss = 1'b1;
      end else begin
        stage_op.ctx  = found_ctx;
        stage_op.pred = found_pred;
        unique case (found_ctx.mode)
          MODE_BYPASS: begin
            stage_op.resolved = 1'b1;
            stage_op.status   = high_zero ? XS_OK : XS_FAULT;
            stage_op.cause    = high_zero ? CAUSE_NONE : CAUSE_ACCESS_FAULT;
            stage_op.ctx.stall = stage_op.ctx.stall && high_zero;
          end
          MODE_S1, MODE_NESTED: begin
            if (!s1_ok) begin
              stage_op.resolved = 1'b1;
              stage_op.status   = XS_FAULT;
              stage_op.cause    = CAUSE_S1_PAGE_FAULT;
            end
          end
          MODE_S2: begin
            if (!s2_ok) begin
              stage_op.resolved = 1'b1;
              stage_op.status   = XS_FAULT;
              stage_op.cause    = CAUSE_GUEST_PAGE_FAULT;
            end
          end
          default: begin
            stage_op.resolved = 1'b1;
            stage_op.status   = XS_FAULT;
            stage_op.cause    = CAUSE_FAULT_ALL;
            stage_op.ctx.stall = 1'b0;
          end
        endcase
      end

      // A page request takes the context, the miss and the error of a translation and only its
      // outcome of its own. The request's kind selects these few fields last, because it comes
      // late from the arbiter's multiplexer.
      if (stage_req.page_req && !stage_miss) begin
        stage_op.resolved = 1'b1;
        stage_op.status   = page_ok ? XS_OK : XS_FAULT;
        stage_op.cause    = page_cause;
      end
    end
  end

  // registered output to the main TLB
  logic stage_emit;

  assign stage_emit = inval_now || (stage_valid && !stage_miss);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      out_valid <= 1'b0;
    end else if (stage_ready) begin
      out_valid <= stage_emit;
    end
  end

  // out_op loads with every step of the stage, so the lookup result stays off the enable of
  // the wide register; out_valid says whether it holds an operation
  always_ff @(posedge clk_i) begin
    if (stage_ready) begin
      out_op <= stage_op;
    end
  end

  assign op_out.valid = out_valid;
  assign op_out.data  = out_op;

  // directory walker
  logic                            walk_busy;
  logic                            walk_done;
  logic                            walk_ok;
  fault_cause_e                    walk_cause;
  logic                            walk_pide;
  logic                            walk_suppress;
  logic                            walk_killed;
  logic         [       DID_W-1:0] walk_did;
  logic         [       PID_W-1:0] walk_pid;
  logic                            walk_start;
  logic         [        MB_W-1:0] start_idx;
  logic                            start_any;
  logic         [CTX_MB_DEPTH-1:0] start_grant;
  logic         [       DID_W-1:0] start_did;
  logic         [       PID_W-1:0] start_pid;
  logic                            walk_deliver;
  logic                            walk_fill;

  lgn_rr_arb #(
      .N(CTX_MB_DEPTH)
  ) u_start_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (mb_wait),
      .advance_i    (walk_start),
      .grant_o      (start_grant),
      .grant_index_o(start_idx),
      .grant_valid_o(start_any)
  );

  // the next walk waits until every replay of the last one has left, because a waiter of the
  // walk reads its outcome from the walker
  assign walk_start = start_any && !walk_busy && (mb_ready == '0);

  always_comb begin
    start_did = '0;
    start_pid = '0;
    for (int i = 0; i < CTX_MB_DEPTH; i++) begin
      if (start_grant[i]) begin
        start_did |= mb_req[i].req.did;
        start_pid |= mb_req[i].req.pid;
      end
    end
  end

  lgn_ctx_dir_walker u_walker (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (walk_start),
      .did_i     (start_did),
      .pid_i     (start_pid),
      .ddt_ppn_i (ddt_ppn),
      .mem_rd    (mem_rd),
      .busy_o    (walk_busy),
      .done_o    (walk_done),
      .ok_o      (walk_ok),
      .cause_o   (walk_cause),
      .pide_o    (walk_pide),
      .suppress_o(walk_suppress),
      .ctx_o     (walk_ctx)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      walk_killed <= 1'b0;
    end else if (walk_start) begin
      walk_killed <= 1'b0;
    end else if (inval_now) begin
      walk_killed <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_start) begin
      walk_did <= start_did;
      walk_pid <= start_pid;
    end
  end

  // an invalidation in the completion cycle still stops the fill; the waiters of a stopped walk
  // take its outcome marked stale, so they end after a bounded number of walks
  assign walk_deliver = walk_done && !walk_killed && !inval_now;
  assign walk_fill = walk_deliver && walk_ok;

  // where a miss parks
  logic                 park;
  logic      [MB_W-1:0] park_idx;
  mb_state_e            park_state;
  logic                 park_err;
  logic                 key_is_walk;
  logic                 key_is_start;

  assign park = stage_valid && stage_miss;
  assign park_idx = pick_replay ? replay_idx : mb_free_idx;
  assign key_is_walk = (stage_req.req.did == walk_did) && (stage_req.req.pid == walk_pid);
  assign key_is_start = (stage_req.req.did == start_did) && (stage_req.req.pid == start_pid);

  always_comb begin
    park_err = 1'b0;
    if (walk_done && (stage_req.req.did == walk_did)) begin
      park_state = MB_READY;
      park_err   = walk_deliver && !walk_ok && key_is_walk;
    end else if ((walk_busy && !walk_killed && key_is_walk) || (walk_start && key_is_start)) begin
      park_state = MB_ATTACHED;
    end else begin
      park_state = MB_WAIT;
    end
  end

  // miss buffer state
  for (genvar i = 0; i < CTX_MB_DEPTH; i++) begin : g_mb
    logic may_park;
    logic parks_here;
    logic leaves;
    logic same_did;
    logic same_key;
    logic start_key;
    logic starts_here;

    assign may_park = stage_valid && (park_idx == MB_W'(i));
    assign parks_here = park && (park_idx == MB_W'(i));
    assign leaves = take_replay && replay_grant[i];
    assign same_did = mb_req[i].req.did == walk_did;
    assign same_key = same_did && (mb_req[i].req.pid == walk_pid);
    assign start_key = (mb_req[i].req.did == start_did) && (mb_req[i].req.pid == start_pid);
    assign starts_here = walk_start && (mb_state[i] == MB_WAIT) &&
        ((start_idx == MB_W'(i)) || start_key);

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        mb_state[i]  <= MB_FREE;
        mb_stale[i]  <= 1'b0;
        mb_err[i]    <= 1'b0;
        mb_direct[i] <= 1'b0;
      end else if (parks_here) begin
        mb_state[i]  <= park_state;
        mb_stale[i]  <= 1'b0;
        mb_err[i]    <= park_err;
        mb_direct[i] <= 1'b0;
      end else if (leaves) begin
        mb_state[i]  <= MB_FREE;
        mb_stale[i]  <= 1'b0;
        mb_err[i]    <= 1'b0;
        mb_direct[i] <= 1'b0;
      end else begin
        if (walk_done && mb_attached[i]) begin
          mb_state[i]  <= MB_READY;
          mb_err[i]    <= !walk_ok && same_key;
          mb_direct[i] <= walk_ok && same_key;
        end else if (walk_done && (mb_state[i] == MB_WAIT) && same_did) begin
          mb_state[i] <= MB_READY;
        end else if (starts_here) begin
          mb_state[i] <= MB_ATTACHED;
        end
        if (inval_now && mb_used[i]) begin
          mb_stale[i] <= 1'b1;
        end
      end
    end

    // The payload is written whenever the request could park here, and only the state waits
    // for the lookup. The entry is free or being replayed then, so nothing reads the payload.
    always_ff @(posedge clk_i) begin
      if (may_park) begin
        mb_req[i] <= stage_req;
        mb_cause[i] <= walk_cause;
        mb_pide[i] <= walk_pide;
        mb_suppress[i] <= walk_suppress;
      end else if (walk_done && mb_attached[i]) begin
        mb_cause[i] <= walk_cause;
        mb_pide[i] <= walk_pide;
        mb_suppress[i] <= walk_suppress;
      end
    end
  end

  // fills and invalidation of the cache
  logic [CTX_ENTRIES-1:0] fill_match;
  logic                   fill_match_any;
  logic [    ENTRY_W-1:0] fill_match_idx;
  logic                   free_any;
  logic [    ENTRY_W-1:0] free_idx;
  logic [    ENTRY_W-1:0] victim_ptr;
  logic [    ENTRY_W-1:0] fill_idx;
  logic [CTX_ENTRIES-1:0] inval_hit;

  always_comb begin
    fill_match_any = 1'b0;
    fill_match_idx = '0;
    free_any = 1'b0;
    free_idx = '0;
    for (int e = CTX_ENTRIES - 1; e >= 0; e--) begin
      fill_match[e] = cc_valid[e] && (cc_did[e] == walk_did) &&
          (!cc_ctx[e].pide || (cc_pid[e] == walk_pid));
      if (fill_match[e]) begin
        fill_match_any = 1'b1;
        fill_match_idx = ENTRY_W'(e);
      end
      if (!cc_valid[e]) begin
        free_any = 1'b1;
        free_idx = ENTRY_W'(e);
      end
    end
  end

  always_comb begin
    if (fill_match_any) begin
      fill_idx = fill_match_idx;
    end else if (free_any) begin
      fill_idx = free_idx;
    end else begin
      fill_idx = victim_ptr;
    end
  end

  always_comb begin
    for (int e = 0; e < CTX_ENTRIES; e++) begin
      inval_hit[e] = 1'b0;
      if (inval_now && (cmd.inval.scope == INV_ALL)) begin
        inval_hit[e] = 1'b1;
      end else if (inval_now && (cmd.inval.scope == INV_CTX)) begin
        inval_hit[e] = (cc_did[e] == cmd.inval.did) &&
            (!cmd.inval.pid_valid || !cc_ctx[e].pide || (cc_pid[e] == cmd.inval.pid));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_done) begin
      walk_fill_idx <= fill_idx;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      victim_ptr <= '0;
    end else if (walk_fill && !fill_match_any && !free_any) begin
      victim_ptr <= (victim_ptr == ENTRY_W'(CTX_ENTRIES - 1)) ? '0 : victim_ptr + 1'b1;
    end
  end

  for (genvar e = 0; e < CTX_ENTRIES; e++) begin : g_entry
    logic fills_here;
    logic sticky_here;
    logic predictor_here;

    assign fills_here = walk_fill && (fill_idx == ENTRY_W'(e));
    assign sticky_here = pred_update.sticky.valid && (pred_update.sticky.idx == CTX_IDX_W'(e));
    assign predictor_here = pred_update.predictor.valid &&
        (pred_update.predictor.idx == CTX_IDX_W'(e));

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        cc_valid[e]    <= 1'b0;
        cc_first_2m[e] <= 1'b0;
        cc_seen_4k[e]  <= 1'b0;
        cc_seen_2m[e]  <= 1'b0;
      end else if (inval_hit[e]) begin
        cc_valid[e] <= 1'b0;
      end else if (fills_here) begin
        cc_valid[e]    <= 1'b1;
        cc_first_2m[e] <= 1'b0;
        cc_seen_4k[e]  <= 1'b0;
        cc_seen_2m[e]  <= 1'b0;
      end else begin
        if (predictor_here) begin
          cc_first_2m[e] <= pred_update.predictor.first_2m;
        end
        if (sticky_here && pred_update.sticky.set_seen_4k) begin
          cc_seen_4k[e] <= 1'b1;
        end
        if (sticky_here && pred_update.sticky.set_seen_2m) begin
          cc_seen_2m[e] <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (fills_here) begin
        cc_did[e] <= walk_did;
        cc_pid[e] <= walk_pid;
        cc_ctx[e] <= walk_ctx;
      end
    end
  end

  assign sync.ctx_stale = (|(mb_stale & mb_used)) || (out_valid && out_op.stale);
  assign busy_o = out_valid || (|mb_used) || walk_busy;

endmodule
