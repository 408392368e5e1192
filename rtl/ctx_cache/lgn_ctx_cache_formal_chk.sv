module lgn_ctx_cache_formal_chk
  import lgn_pkg::*;
#(
    parameter int unsigned CTX_MB_DEPTH = lgn_pkg::CTX_MB_DEPTH,
    parameter int unsigned MB_W         = $clog2(CTX_MB_DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                      inval_now,
    input logic                      walk_busy,
    input logic                      walk_start,
    input logic                      walk_done,
    input logic                      walk_fill,
    input logic  [        DID_W-1:0] walk_did,
    input logic                      rd_valid,
    input logic                      rd_ready,
    input logic  [MEM_RD_BEAT_W-1:0] rd_beats,
    input logic                      rd_rsp_valid,
    input logic                      rd_rsp_last,
    input logic                      stage_valid,
    input logic                      stage_miss,
    input xreq_t                     stage_req,
    input logic  [         MB_W-1:0] park_idx,
    input logic                      take_replay,
    input logic  [         MB_W-1:0] replay_idx,
    input logic  [ CTX_MB_DEPTH-1:0] mb_used,
    input logic  [ CTX_MB_DEPTH-1:0] mb_wait,
    input logic  [ CTX_MB_DEPTH-1:0] mb_ready,
    input logic  [         MB_W-1:0] start_idx,
    input logic  [        DID_W-1:0] start_did,
    input logic  [        PID_W-1:0] start_pid,
    input xreq_t [ CTX_MB_DEPTH-1:0] mb_req,
    input logic                      req_valid,
    input logic                      req_ready,
    input logic                      cmd_valid,
    input logic                      cmd_ready,
    input logic                      cmd_inval,
    input logic                      take_cmd,
    input logic                      take_req,
    input logic                      mb_free_any
);

  localparam int unsigned TAG_W = STALL_TAG_W + 2;
  localparam int unsigned TAGS = 1 << TAG_W;
  localparam int unsigned WALK_READS = 3;
  localparam int unsigned MISS_WALKS = CTX_MB_DEPTH;
  localparam int unsigned REQ_PASSED_MAX = 4;
  localparam int unsigned CMD_PASSED_MAX = 2;

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  function automatic logic [TAG_W-1:0] tag_of(input xreq_t req);
    return {req.page_req, req.pin, req.port, req.req.slot};
  endfunction

  // a walk that an invalidation passed while it was reading never fills
  logic walk_stale;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !walk_busy) begin
      walk_stale <= 1'b0;
    end else if (inval_now) begin
      walk_stale <= 1'b1;
    end
  end

  a_no_stale_fill :
  assert property (walk_fill |-> !walk_stale && !inval_now)
  else $error("context cache filled by a directory walk that an invalidation passed");

  // the proof assumes read beats only for an accepted read, the last one marked
  logic                     reading;
  logic [MEM_RD_BEAT_W-1:0] beats_left;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reading <= 1'b0;
      beats_left <= '0;
    end else if (rd_valid && rd_ready) begin
      reading <= 1'b1;
      beats_left <= rd_beats;
    end else if (rd_rsp_valid) begin
      if (beats_left == '0) begin
        reading <= 1'b0;
      end else begin
        beats_left <= beats_left - 1'b1;
      end
    end
  end

  a_read_beats :
  assert property (rd_rsp_valid |-> reading && rd_rsp_last == (beats_left == '0))
  else $error("directory read beat without a read, or its last beat misplaced");

  // every parked request
  logic park;
  logic read;
  int   walk_reads;

  assign park = stage_valid && stage_miss;
  assign read = rd_valid && rd_ready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || walk_start) begin
      walk_reads <= 0;
    end else if (read) begin
      walk_reads <= walk_reads + 1;
    end
  end

  a_walk_reads :
  assert property (walk_reads <= int'(WALK_READS))
  else $error("directory walk made %0d reads", walk_reads);

  for (genvar i = 0; i < CTX_MB_DEPTH; i++) begin : g_mb
    logic parks_here;
    logic replayed;
    logic starts_here;
    logic ended;
    int   lost_replay;
    int   lost_start;
    int   miss_reads;
    int   miss_walks;

    assign parks_here = park && park_idx == MB_W'(i);
    assign replayed = take_replay && replay_idx == MB_W'(i);
    assign starts_here = walk_start && mb_wait[i] && (start_idx == MB_W'(i) ||
        (mb_req[i].req.did == start_did && mb_req[i].req.pid == start_pid));

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        ended <= 1'b0;
        miss_reads <= 0;
        miss_walks <= 0;
      end else begin
        if (parks_here || replayed) begin
          ended <= walk_done && walk_did == stage_req.req.did;
        end else if (mb_used[i] && walk_done && walk_did == mb_req[i].req.did) begin
          ended <= 1'b1;
        end
        if (parks_here && !replayed) begin
          miss_reads <= 0;
          miss_walks <= int'((walk_busy && !walk_done) || walk_start);
        end else begin
          if (read) begin
            miss_reads <= miss_reads + 1;
          end
          if (walk_start) begin
            miss_walks <= miss_walks + 1;
          end
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni || !mb_ready[i] || replayed) begin
        lost_replay <= 0;
      end else if (take_replay) begin
        lost_replay <= lost_replay + 1;
      end
      if (!rst_ni || !mb_wait[i]) begin
        lost_start <= 0;
      end else if (walk_start && !starts_here) begin
        lost_start <= lost_start + 1;
      end
    end

    a_ready_after_walk :
    assert property (mb_used[i] && ended |-> mb_ready[i])
    else $error("miss-buffer entry %0d not ready after a walk of its device ended", i);

    a_replay_wait :
    assert property (lost_replay < int'(CTX_MB_DEPTH))
    else $error("ready miss-buffer entry %0d passed over by %0d replays", i, lost_replay);

    a_start_wait :
    assert property (lost_start < int'(CTX_MB_DEPTH))
    else $error("waiting miss-buffer entry %0d passed over by %0d walks", i, lost_start);

    // at most CTX_MB_DEPTH walks of at most three reads each
    a_miss_walks :
    assert property (mb_used[i] |-> miss_walks <= int'(MISS_WALKS))
    else $error("miss in entry %0d waited for %0d directory walks", i, miss_walks);

    a_miss_reads :
    assert property (mb_used[i] |-> miss_reads <= int'(WALK_READS * MISS_WALKS))
    else $error("miss in entry %0d waited for %0d directory reads", i, miss_reads);
  end

  // waits at the context stage while the miss buffer has room
  logic cmd_room;
  int   req_passed;
  int   cmd_passed;

  assign cmd_room = cmd_inval || mb_free_any;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !req_valid || req_ready || !mb_free_any) begin
      req_passed <= 0;
    end else if (take_cmd || take_replay) begin
      req_passed <= req_passed + 1;
    end
    if (!rst_ni || !cmd_valid || cmd_ready || !cmd_room) begin
      cmd_passed <= 0;
    end else if (take_replay || take_req) begin
      cmd_passed <= cmd_passed + 1;
    end
  end

  a_req_wait :
  assert property (req_valid && mb_free_any && req_passed == int'(REQ_PASSED_MAX) |->
      !take_cmd && !take_replay)
  else $error("port request passed over by more than %0d commands or replays", REQ_PASSED_MAX);

  a_cmd_wait :
  assert property (cmd_valid && cmd_room && cmd_passed == int'(CMD_PASSED_MAX) |->
      !take_replay && !take_req)
  else $error("command passed over by more than %0d other operations", CMD_PASSED_MAX);

  // a request parks in one entry at a time
  logic [ TAGS-1:0] parked;
  logic [TAG_W-1:0] stage_tag;

  assign stage_tag = tag_of(stage_req);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      parked <= '0;
    end else begin
      if (take_replay) begin
        parked[tag_of(mb_req[replay_idx])] <= 1'b0;
      end
      if (park) begin
        parked[stage_tag] <= 1'b1;
      end
    end
  end

  a_parks_once :
  assert property (park && parked[stage_tag] |-> take_replay && park_idx == replay_idx && tag_of(
      mb_req[replay_idx]
  ) == stage_tag)
  else $error("request parked while it was parked already");

endmodule
