module lgn_ctx_cache_chk
  import lgn_pkg::*;
#(
    parameter int unsigned CTX_ENTRIES  = lgn_pkg::CTX_ENTRIES,
    parameter int unsigned CTX_MB_DEPTH = lgn_pkg::CTX_MB_DEPTH,
    parameter int unsigned MB_W         = $clog2(CTX_MB_DEPTH),
    parameter int unsigned ENTRY_W      = $clog2(CTX_ENTRIES)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic     req_valid,
    input logic     req_ready,
    input xreq_t    new_req,
    input logic     cmd_valid,
    input logic     cmd_ready,
    input cmd_op_t  cmd,
    input logic     op_valid,
    input logic     op_ready,
    input pipe_op_t op,

    input logic                     mem_req_valid,
    input logic                     mem_req_ready,
    input logic [         PA_W-1:0] mem_req_addr,
    input logic [MEM_RD_BEAT_W-1:0] mem_req_beats,
    input logic                     mem_rsp_valid,
    input logic                     mem_rsp_last,

    input logic                     take_cmd,
    input logic                     take_replay,
    input logic                     take_req,
    input logic  [CTX_MB_DEPTH-1:0] replay_grant,
    input logic  [        MB_W-1:0] replay_idx,
    input logic                     park,
    input logic                     mb_free_any,
    input logic  [CTX_MB_DEPTH-1:0] mb_used,
    input logic  [CTX_MB_DEPTH-1:0] mb_attached,
    input logic  [CTX_MB_DEPTH-1:0] mb_stale,
    input logic  [CTX_MB_DEPTH-1:0] mb_ready,
    input logic  [CTX_MB_DEPTH-1:0] mb_direct,
    input xreq_t [CTX_MB_DEPTH-1:0] mb_req,
    input logic                     walk_busy,
    input logic                     walk_start,
    input logic  [       DID_W-1:0] walk_did,
    input logic  [       PID_W-1:0] walk_pid,
    input logic                     ctx_stale,

    input logic [CTX_ENTRIES-1:0]            entry_valid,
    input logic [CTX_ENTRIES-1:0][DID_W-1:0] entry_did,
    input logic [CTX_ENTRIES-1:0][PID_W-1:0] entry_pid,
    input ctx_t [CTX_ENTRIES-1:0]            entry_ctx,
    input logic                              fill,
    input logic [    ENTRY_W-1:0]            fill_idx,
    input logic                              fill_pide
);

  // handshakes
  a_op_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      op_valid && !op_ready |=> op_valid && $stable(
      op
  ))
  else $error("context stage output changed before it was accepted");

  a_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid && !req_ready |=> req_valid && $stable(
      new_req
  ))
  else $error("arbiter request changed before it was accepted");

  a_cmd_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      cmd
  ))
  else $error("command operation changed before it was accepted");

  a_mem_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mem_req_valid && !mem_req_ready |=> mem_req_valid && $stable(
      mem_req_addr
  ) && $stable(
      mem_req_beats
  ))
  else $error("directory read request changed before it was accepted");

  a_mem_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mem_rsp_valid |-> walk_busy)
  else $error("directory read data without a walk");

  logic reading;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reading <= 1'b0;
    end else if (mem_req_valid && mem_req_ready) begin
      reading <= 1'b1;
    end else if (mem_rsp_valid && mem_rsp_last) begin
      reading <= 1'b0;
    end
  end

  a_one_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reading |-> !mem_req_valid)
  else $error("second directory read before the first completed");

  // page requests leave the stage resolved, and pass only with a context that enables them
  a_page_req_resolved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      op_valid && op.kind == POP_REQ && op.req.page_req |->
      op.resolved && op.status inside {XS_OK, XS_FAULT} && !op.req.pin)
  else $error("page request left the context stage unresolved or with another status");

  a_page_req_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      op_valid && op.kind == POP_REQ && op.req.page_req && op.status == XS_OK |->
      op.ctx.pre && op.cause == CAUSE_NONE && op.ctx.mode != MODE_FAULT_ALL)
  else $error("page request passed without a context that enables page requests");

  // op selection and miss buffer
  a_one_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {take_cmd, take_replay, take_req}
  ))
  else $error("two operations entered the context stage");

  // registered replay grant
  a_grant_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(replay_grant))
  else $error("replay grant names two miss-buffer entries");

  a_grant_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (replay_grant & ~mb_ready) == '0)
  else $error("replay grant names a miss-buffer entry that is not ready");

  a_grant_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      replay_grant != '0 |-> replay_grant[replay_idx])
  else $error("replay index does not match the replay grant");

  a_grant_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      replay_grant != '0 && !take_replay |=> $stable(
      replay_grant
  ))
  else $error("replay grant moved before its replay was taken");

  a_grant_moves :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_replay |=> (replay_grant & $past(
      replay_grant
  )) == '0)
  else $error("miss-buffer entry granted again in the cycle after its replay");

  a_grant_loaded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (mb_ready & ~(take_replay ? replay_grant : '0)) != '0 |=> replay_grant != '0)
  else $error("ready miss-buffer entry left without a replay grant");

  a_mb_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) park && !take_replay |-> mb_free_any)
  else $error("miss buffer overflow");

  // A stale per-PID entry and a PID-less entry of one device can both match once its context
  // changed in memory, until an invalidation covers them. The cache itself never loads one key
  // twice: the device ID, PIDE, and the PID where PIDE is set.
  function automatic logic same_key(input logic [DID_W-1:0] did_a, input logic pide_a,
                                    input logic [PID_W-1:0] pid_a, input logic [DID_W-1:0] did_b,
                                    input logic pide_b, input logic [PID_W-1:0] pid_b);
    return (did_a == did_b) && (pide_a == pide_b) && (!pide_a || (pid_a == pid_b));
  endfunction

  logic [CTX_ENTRIES-1:0] fill_key_held;
  logic [CTX_ENTRIES-1:0] key_repeated;

  always_comb begin
    for (int e = 0; e < CTX_ENTRIES; e++) begin
      fill_key_held[e] = entry_valid[e] && (fill_idx != ENTRY_W'(e)) &&
          same_key(entry_did[e], entry_ctx[e].pide, entry_pid[e], walk_did, fill_pide, walk_pid);
      key_repeated[e] = 1'b0;
      for (int other = e + 1; other < CTX_ENTRIES; other++) begin
        key_repeated[e] |= entry_valid[e] && entry_valid[other] && same_key(
            entry_did[e],
            entry_ctx[e].pide,
            entry_pid[e],
            entry_did[other],
            entry_ctx[other].pide,
            entry_pid[other]
        );
      end
    end
  end

  a_fill_key_new :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill |-> fill_key_held == '0)
  else $error("context-cache fill writes a key that another valid entry holds");

  a_key_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni) key_repeated == '0)
  else $error("two valid context-cache entries hold one key");

  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_start |-> !walk_busy)
  else $error("directory walk started while another is active");

  for (genvar i = 0; i < CTX_MB_DEPTH; i++) begin : g_mb
    a_attached_walk :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        mb_attached[i] |-> walk_busy && (mb_req[i].req.did == walk_did) &&
        (mb_req[i].req.pid == walk_pid))
    else $error("miss-buffer entry %0d attached to no matching walk", i);

    a_stale_parked :
    assert property (@(posedge clk_i) disable iff (!rst_ni) mb_stale[i] |-> mb_used[i])
    else $error("free miss-buffer entry %0d marked stale", i);
  end

  a_ctx_stale :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctx_stale == ((|(mb_stale & mb_used)) || (op_valid && op.stale)))
  else $error("ctx_stale does not reflect the parked requests and the stage output");

  // walk outcomes held for their waiters
  a_start_after_replays :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_start |-> mb_ready == '0)
  else $error("directory walk started before the waiters of the last one replayed");

  a_direct_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (mb_direct & ~mb_ready) == '0)
  else $error("miss-buffer entry holds a walk outcome while not ready");

  a_stale_op_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      op_valid && op.stale |-> op.kind == POP_REQ)
  else $error("stale invalidation leaves the context stage");

  // the main-TLB proof assumes this: only the main TLB answers a PIN with its limit
  a_no_pin_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      op_valid && op.kind == POP_REQ && op.resolved |-> op.status != XS_PIN_LIMIT)
  else $error("context stage resolves a request with the PIN limit");

endmodule
