module lgn_ctx_cache_formal
  import lgn_pkg::*;
#(
    parameter int unsigned ENTRIES  = 2,
    parameter int unsigned MB_DEPTH = 2
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input cfg_t                          cfg_i,
    input logic                          req_valid_i,
    input xreq_t                         req_i,
    input logic                          cmd_valid_i,
    input cmd_op_t                       cmd_i,
    input logic                          op_ready_i,
    input logic                          pred_valid_i,
    input pred_update_t                  pred_i,
    input logic                          rd_ready_i,
    input logic                          rd_rsp_valid_i,
    input logic         [MEM_DATA_W-1:0] rd_rsp_data_i,
    input logic                          rd_rsp_err_i
);

  localparam int unsigned MB_W = $clog2(MB_DEPTH);
  localparam int unsigned LOST_W = MB_W + 2;
  localparam int unsigned WALK_READS = 3;
  localparam int unsigned MISS_WALKS = MB_DEPTH;
  localparam int unsigned WALKS_W = $clog2(MISS_WALKS + 2);
  localparam int unsigned REQ_PASSED_MAX = 4;
  localparam int unsigned CMD_PASSED_MAX = 2;

  lgn_cfg_if cfg ();
  lgn_stream_if #(.T(xreq_t)) req_in ();
  lgn_stream_if #(.T(cmd_op_t)) cmd_in ();
  lgn_stream_if #(.T(pipe_op_t)) op_out ();
  lgn_flow_if #(.T(pred_update_t)) pred_in ();
  lgn_mem_rd_if mem_rd ();
  lgn_sync_status_if sync ();
  logic busy;

  assign cfg.cfg = cfg_i;
  assign req_in.valid = req_valid_i;
  assign req_in.data = req_i;
  assign cmd_in.valid = cmd_valid_i;
  assign cmd_in.data = cmd_i;
  assign op_out.ready = op_ready_i;
  assign pred_in.valid = pred_valid_i;
  assign pred_in.data = pred_i;
  assign mem_rd.req_ready = rd_ready_i;
  assign mem_rd.rsp_valid = rd_rsp_valid_i;
  assign mem_rd.rsp_data = rd_rsp_data_i;
  assign mem_rd.rsp_err = rd_rsp_err_i;
  assign mem_rd.rsp_tag = '0;

  lgn_ctx_cache #(
      .CTX_ENTRIES (ENTRIES),
      .CTX_MB_DEPTH(MB_DEPTH)
  ) u_dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .cfg    (cfg),
      .req_in (req_in),
      .cmd_in (cmd_in),
      .op_out (op_out),
      .pred_in(pred_in),
      .mem_rd (mem_rd),
      .sync   (sync),
      .busy_o (busy)
  );

  // start in reset
  logic initialized = 1'b0;

  always_ff @(posedge clk_i) begin
    initialized <= initialized || !rst_ni;
  end

  assume property (@(posedge clk_i) initialized || !rst_ni);

  // the context cache never reads the miss-buffer slot of a request, so its low bit marks the
  // watched request
  function automatic logic marked(input xreq_t req);
    return req.req.slot[0];
  endfunction

  // memory: the beats of one read at a time, the last one marked
  logic                     reading;
  logic [MEM_RD_BEAT_W-1:0] beats_left;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reading <= 1'b0;
      beats_left <= '0;
    end else if (mem_rd.req_valid && rd_ready_i) begin
      reading <= 1'b1;
      beats_left <= mem_rd.req_beats;
    end else if (rd_rsp_valid_i) begin
      if (beats_left == '0) begin
        reading <= 1'b0;
      end else begin
        beats_left <= beats_left - 1'b1;
      end
    end
  end

  assign mem_rd.rsp_last = beats_left == '0;

  assume property (@(posedge clk_i) !rd_rsp_valid_i || reading);

  // invalidations and directory-walk fills
  logic inval;
  logic walk_stale;

  assign inval = cmd_valid_i && cmd_in.ready && cmd_i.kind == COP_INVAL;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !u_dut.walk_busy) begin
      walk_stale <= 1'b0;
    end else if (inval) begin
      walk_stale <= 1'b1;
    end
  end

  // a page request leaves resolved, and passes only with a context that enables it
  a_page_req_resolved :
  assert property (@(posedge clk_i) !initialized || !op_out.valid ||
      op_out.data.kind != POP_REQ || !op_out.data.req.page_req ||
      (op_out.data.resolved && (op_out.data.status == XS_FAULT ||
       (op_out.data.status == XS_OK && op_out.data.ctx.pre))));

  // a walk that an invalidation passed while it was reading never fills
  a_no_stale_fill :
  assert property (@(posedge clk_i) !initialized || !u_dut.walk_fill || !(walk_stale || inval));

  // one request followed from the arbiter or the command queue until it leaves
  typedef enum logic [1:0] {
    W_NONE,
    W_PARKED,
    W_DONE
  } watch_e;

  watch_e               watch;
  logic   [   MB_W-1:0] watch_idx;
  logic   [  DID_W-1:0] watch_did;
  logic                 walk_ended;
  logic   [ LOST_W-1:0] lost_replay;
  logic   [ LOST_W-1:0] lost_start;
  logic                 entering;
  logic                 in_stage;
  logic                 parks;
  logic                 replayed;
  logic   [WALKS_W-1:0] miss_walks;
  logic   [        2:0] walk_reads;

  // the mark is set on one request only, taken from the arbiter or the command queue
  assign entering = (req_valid_i && req_in.ready && marked(
      req_i
  )) || (cmd_valid_i && cmd_in.ready && cmd_i.kind == COP_PIN && marked(
      cmd_i.pin_req
  ));
  assign in_stage = u_dut.stage_valid && marked(u_dut.stage_req);
  assign parks = in_stage && u_dut.stage_miss;
  assign replayed = u_dut.take_replay && u_dut.replay_idx == watch_idx;

  logic marked_once;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      marked_once <= 1'b0;
    end else if (entering) begin
      marked_once <= 1'b1;
    end
  end

  assume property (@(posedge clk_i) !entering || !marked_once);

  logic [MB_DEPTH-1:0] mb_mark;
  logic [MB_DEPTH-1:0][1:0] mb_state;
  logic [MB_DEPTH-1:0] starts;

  for (genvar i = 0; i < MB_DEPTH; i++) begin : g_copy
    assign mb_mark[i]  = marked(u_dut.mb_req[i]);
    assign mb_state[i] = u_dut.mb_state[i];
    assign starts[i]   = u_dut.g_mb[i].starts_here;
  end

  localparam logic [1:0] MB_FREE = 2'd0;
  localparam logic [1:0] MB_WAIT = 2'd1;
  localparam logic [1:0] MB_READY = 2'd3;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      watch <= W_NONE;
      watch_idx <= '0;
      watch_did <= '0;
      walk_ended <= 1'b0;
    end else begin
      unique case (watch)
        W_NONE: begin
          if (parks) begin
            watch <= W_PARKED;
            watch_idx <= u_dut.park_idx;
            watch_did <= u_dut.stage_req.req.did;
          end else if (in_stage) begin
            watch <= W_DONE;
          end
        end
        W_PARKED: begin
          if (replayed && !parks) begin
            watch <= W_DONE;
          end
        end
        default: ;
      endcase
      if (parks || replayed) begin
        walk_ended <= u_dut.walk_done && u_dut.walk_did == u_dut.stage_req.req.did;
      end else if (watch == W_PARKED && u_dut.walk_done && u_dut.walk_did == watch_did) begin
        walk_ended <= 1'b1;
      end
    end
  end

  // a parked request stays in its entry, and is ready once a walk of its device ends
  a_parked_kept :
  assert property (@(posedge clk_i) !initialized || watch != W_PARKED ||
      (mb_state[watch_idx] != MB_FREE && mb_mark[watch_idx]));

  a_ready_after_walk :
  assert property (@(posedge clk_i) !initialized || watch != W_PARKED || !walk_ended ||
      mb_state[watch_idx] == MB_READY);

  a_parks_once :
  assert property (@(posedge clk_i) !initialized || !parks || watch == W_NONE ||
      (watch == W_PARKED && replayed && u_dut.park_idx == watch_idx));

  // a ready request loses at most MB_DEPTH-1 replays, a waiting one at most MB_DEPTH-1 walk starts
  always_ff @(posedge clk_i) begin
    if (!rst_ni || watch != W_PARKED || mb_state[watch_idx] != MB_READY || replayed) begin
      lost_replay <= '0;
    end else if (u_dut.take_replay) begin
      lost_replay <= lost_replay + 1'b1;
    end
    if (!rst_ni || watch != W_PARKED || mb_state[watch_idx] != MB_WAIT) begin
      lost_start <= '0;
    end else if (u_dut.walk_start && !starts[watch_idx]) begin
      lost_start <= lost_start + 1'b1;
    end
  end

  // the registered replay grant names one ready entry, its index and the entries above it
  function automatic logic [MB_DEPTH-1:0] above_grant(input logic [MB_DEPTH-1:0] grant);
    logic [MB_DEPTH-1:0] above;
    above[0] = 1'b0;
    for (int i = 1; i < MB_DEPTH; i++) begin
      above[i] = above[i-1] | grant[i-1];
    end
    return above;
  endfunction

  a_inv_grant_onehot :
  assert property (@(posedge clk_i) !initialized ||
      (u_dut.replay_grant & (u_dut.replay_grant - 1'b1)) == '0);

  a_inv_grant_ready :
  assert property (@(posedge clk_i) !initialized || (u_dut.replay_grant & ~u_dut.mb_ready) == '0);

  a_inv_grant_index :
  assert property (@(posedge clk_i) !initialized || u_dut.replay_grant == '0 ||
      u_dut.replay_grant[u_dut.replay_idx]);

  a_inv_grant_above :
  assert property (@(posedge clk_i) !initialized || u_dut.replay_grant == '0 ||
      u_dut.replay_above_q == above_grant(
      u_dut.replay_grant
  ));

  // an entry that is ready and not replayed holds a grant or has one in the next cycle
  logic ready_left;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ready_left <= 1'b0;
    end else begin
      ready_left <= (u_dut.mb_ready & ~(u_dut.take_replay ? u_dut.replay_grant : '0)) != '0;
    end
  end

  a_grant_prompt :
  assert property (@(posedge clk_i) !initialized || !ready_left || u_dut.replay_grant != '0);

  // a directory walk reads at most three entries, and a miss waits for at most MB_DEPTH walks, the
  // one running when it parks included, so it is answered before 3 x (MB_DEPTH + 1) directory
  // reads
  always_ff @(posedge clk_i) begin
    if (!rst_ni || u_dut.walk_start) begin
      walk_reads <= '0;
    end else if (mem_rd.req_valid && rd_ready_i && walk_reads != '1) begin
      walk_reads <= walk_reads + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || (watch == W_NONE && !parks) || watch == W_DONE) begin
      miss_walks <= '0;
    end else if (watch == W_NONE) begin
      miss_walks <= WALKS_W'((u_dut.walk_busy && !u_dut.walk_done) || u_dut.walk_start);
    end else if (u_dut.walk_start && miss_walks != '1) begin
      miss_walks <= miss_walks + 1'b1;
    end
  end

  a_walk_reads :
  assert property (@(posedge clk_i) !initialized || int'(walk_reads) <= int'(WALK_READS));

  a_miss_walks :
  assert property (@(posedge clk_i) !initialized || watch != W_PARKED ||
      int'(miss_walks) <= int'(MISS_WALKS));

  a_replay_wait :
  assert property (@(posedge clk_i) !initialized || int'(lost_replay) < int'(MB_DEPTH));

  a_start_wait :
  assert property (@(posedge clk_i) !initialized || int'(lost_start) < int'(MB_DEPTH));

  // operations taken past a waiting port request or command while the miss buffer has room
  logic [2:0] req_passed;
  logic [1:0] cmd_passed;
  logic       cmd_room;
  logic       passes_req;
  logic       passes_cmd;

  assign cmd_room   = cmd_i.kind == COP_INVAL || u_dut.mb_free_any;
  assign passes_req = u_dut.take_cmd || u_dut.take_replay;
  assign passes_cmd = u_dut.take_replay || u_dut.take_req;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !req_valid_i || req_in.ready || !u_dut.mb_free_any) begin
      req_passed <= '0;
    end else if (passes_req && req_passed != '1) begin
      req_passed <= req_passed + 1'b1;
    end
    if (!rst_ni || !cmd_valid_i || cmd_in.ready || !cmd_room) begin
      cmd_passed <= '0;
    end else if (passes_cmd && cmd_passed != '1) begin
      cmd_passed <= cmd_passed + 1'b1;
    end
  end

  a_req_wait :
  assert property (@(posedge clk_i) !initialized || int'(req_passed) <= int'(REQ_PASSED_MAX));

  a_cmd_wait :
  assert property (@(posedge clk_i) !initialized || int'(cmd_passed) <= int'(CMD_PASSED_MAX));

endmodule
