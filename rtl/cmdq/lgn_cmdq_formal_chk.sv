module lgn_cmdq_formal_chk
  import lgn_pkg::*;
  import lgn_cmdq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // registers
    input logic [       PPN_W-1:0] base_ppn,
    input logic [QUEUE_SIZE_W-1:0] size_log2,
    input logic [ QUEUE_IDX_W-1:0] tail,
    input logic                    enable,
    input logic                    busy,
    input logic                    resume_valid,
    input logic [ STALL_TAG_W-1:0] resume_tag,
    input logic                    resume_retry,
    input logic                    sync_irq,

    // memory
    input logic                     rd_valid,
    input logic                     rd_ready,
    input logic [MEM_RD_BEAT_W-1:0] rd_beats,
    input logic                     rd_rsp_valid,
    input logic                     rd_rsp_last,
    input logic                     wr_valid,
    input logic                     wr_ready,
    input logic [         PA_W-1:0] wr_addr,
    input logic [   MEM_DATA_W-1:0] wr_data,
    input logic [   MEM_STRB_W-1:0] wr_strb,
    input logic                     wr_rsp_valid,
    input logic                     wr_rsp_err,

    // pipeline
    input logic                         op_valid,
    input logic                         op_ready,
    input cmd_op_kind_e                 op_kind,
    input logic                         pin_valid,
    input logic                         inval_done,
    input logic                         inval_busy,
    input logic                         tlb_stale,
    input logic                         ctx_stale,
    input logic                         ptw_stale,
    input logic                         prq_stale,
    input logic         [NUM_PORTS-1:0] prev_epoch_empty,
    input logic                         marker_valid,
    input logic                         marker_ready,
    input marker_t                      marker,

    // executor and buffer
    input logic         [            3:0] exec_state,
    input logic                           idle,
    input logic                           err,
    input logic                           retire,
    input logic                           run,
    input logic         [QUEUE_IDX_W-1:0] head,
    input logic         [QUEUE_IDX_W-1:0] mask,
    input logic                           fetch_flush,
    input logic                           head_valid,
    input cmd_words_t                     head_cmd,
    input logic                           head_fetch_err,
    input logic                           head_legal,
    input logic                           ahead_en,
    input logic                           ahead_valid,
    input marker_kind_e                   ahead_kind,
    input logic                           ahead_take,
    input logic         [            2:0] register_count,
    input logic                           register_empty,
    input logic                           marker_load
);

  // executor states of a sync
  localparam logic [3:0] SYNC_INVAL = X_SYNC_INVAL;
  localparam logic [3:0] SYNC_STALE = X_SYNC_STALE;
  localparam logic [3:0] SYNC_FLIP = X_SYNC_FLIP;
  localparam logic [3:0] SYNC_SETTLE = X_SYNC_SETTLE;
  localparam logic [3:0] SYNC_EPOCH = X_SYNC_EPOCH;
  localparam logic [3:0] SYNC_MSI_WAIT = X_SYNC_MSI_WAIT;

  // cycles from the flip marker handshake until a port's report covers the new epoch
  localparam int unsigned FLIP_REPORT = 2;

  // register rules
  a_size_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) size_log2 <= QUEUE_SIZE_W'(QUEUE_SIZE_MAX))
  else $error("ring size above the largest");

  a_ring_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$stable(
      {base_ppn, size_log2}
  ) |-> $past(
      !enable && !busy
  ))
  else $error("ring base or size changed while the queue was enabled or busy");

  a_tail_in_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (tail & ~mask) == '0)
  else $error("tail outside the ring");

  a_tail_advance :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !fetch_flush |-> ((tail - $past(
      tail
  )) & mask) <= ((head - $past(
      tail
  ) - 1'b1) & mask))
  else $error("tail moved onto entries that are not free");

  // command reads: beats only for an accepted read, the last one flagged
  int rd_left;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_left <= 0;
    end else if (rd_valid && rd_ready) begin
      rd_left <= int'(rd_beats) + 1;
    end else if (rd_rsp_valid) begin
      rd_left <= rd_left - 1;
    end
  end

  a_read_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_rsp_valid |-> rd_left != 0)
  else $error("command read beat beyond the burst");

  a_read_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_rsp_valid |-> rd_rsp_last == (rd_left == 1))
  else $error("command read last flag on another beat than the last");

  a_one_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid |-> rd_left == 0)
  else $error("second command read before the first ended");

  // sync write and operations outstanding
  logic wr_open;
  logic pin_open;
  int   inval_open;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wr_open <= 1'b0;
      pin_open <= 1'b0;
      inval_open <= 0;
    end else begin
      if (wr_valid && wr_ready) begin
        wr_open <= 1'b1;
      end else if (wr_rsp_valid) begin
        wr_open <= 1'b0;
      end
      if (op_valid && op_ready && op_kind == COP_PIN) begin
        pin_open <= 1'b1;
      end else if (pin_valid) begin
        pin_open <= 1'b0;
      end
      inval_open <= inval_open + int'(op_valid && op_ready && op_kind == COP_INVAL) -
          int'(inval_done);
    end
  end

  a_write_answer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_rsp_valid |-> wr_open)
  else $error("sync write response without a write taken");

  a_pin_answer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pin_valid |-> pin_open)
  else $error("pin answer without a pin taken");

  a_inval_answer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inval_done |-> inval_open != 0)
  else $error("inval_done without an invalidation taken");

  a_one_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid |-> !wr_open)
  else $error("second sync write before the first was answered");

  a_one_pin :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      op_valid && op_ready && op_kind == COP_PIN |-> !pin_open)
  else $error("second pin before the first was answered");

  a_pin_inval_finished :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      op_valid && op_kind == COP_PIN |-> inval_open == 0)
  else $error("PIN operation while an invalidation has not finished");

  a_one_inval :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inval_open <= 1)
  else $error("more than one invalidation outstanding");

  // what the buffer's proof assumes of the executor
  a_retire_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retire |-> head_valid && !fetch_flush)
  else $error("retired without a valid head, or while flushing");

  a_run_in_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni) run |-> (head & ~mask) == '0)
  else $error("buffer running with the head outside the ring");

  a_ring_flushed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$stable(
      {base_ppn, size_log2}
  ) |-> fetch_flush && $past(
      fetch_flush
  ))
  else $error("ring changed while the buffer was not flushed");

  // buffer behaviour that the executor's proof assumes
  a_head_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_valid && !retire && !fetch_flush |=> head_valid && $stable(
      head_cmd
  ) && $stable(
      head_fetch_err
  ) && $stable(
      head_legal
  ))
  else $error("head command changed before it retired");

  a_ahead_resume :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ahead_valid |-> ahead_en && ahead_kind == MARK_RESUME)
  else $error("look-ahead offered without a sync or offered another marker");

  // sync steps, counted from the cycle the executor takes the sync at the head
  logic sync_head;
  logic sync_msi;
  logic sync_irq_asked;
  logic sync_retire;
  logic flip_taken;
  logic step_inval;
  logic step_stale;
  logic step_epoch;
  logic step_msi;
  logic msi_sent;
  int   since_flip;
  int   progress_q;
  int   progress_d;

  assign sync_head = head_valid && head_legal && !head_fetch_err && head_cmd.dw0[7:0] == OP_SYNC;
  assign sync_msi = head_cmd.dw0[CMD_FLAG0];
  assign sync_irq_asked = head_cmd.dw0[CMD_FLAG1];
  assign sync_retire = sync_head && retire;
  assign flip_taken = marker_valid && marker_ready && marker.kind == MARK_FLIP;

  assign step_inval = inval_open == 0 && !inval_busy && !op_valid;
  assign step_stale = !tlb_stale && !ctx_stale && !ptw_stale && !prq_stale;
  assign step_epoch = since_flip >= FLIP_REPORT && (&prev_epoch_empty);
  assign step_msi = msi_sent && wr_rsp_valid && !wr_rsp_err;

  always_comb begin
    progress_d = progress_q;
    case (progress_q)
      0: if (step_inval) progress_d = 1;
      1: if (step_stale) progress_d = 2;
      2: if (flip_taken) progress_d = 3;
      3: if (step_epoch) progress_d = 4;
      4: if (step_msi) progress_d = 5;
      default: ;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !sync_head || idle || err || retire) begin
      progress_q <= 0;
      since_flip <= 0;
      msi_sent   <= 1'b0;
    end else begin
      progress_q <= progress_d;
      if (flip_taken) begin
        since_flip <= 1;
      end else if (since_flip != 0 && since_flip < FLIP_REPORT) begin
        since_flip <= since_flip + 1;
      end
      msi_sent <= msi_sent || (wr_valid && wr_ready && progress_q == 4);
    end
  end

  a_sync_steps :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sync_retire |-> progress_d == (sync_msi ? 5 : 4))
  else $error("sync retired before all of its steps, at step %0d", progress_d);

  a_sync_irq :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sync_irq == (sync_retire && sync_irq_asked))
  else $error("sync interrupt differs from the retiring sync's request");

  a_flip_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      marker_valid && marker.kind == MARK_FLIP |-> sync_head && progress_q == 2)
  else $error("flip marker before the stale requests had left");

  a_msi_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_valid |-> sync_head && sync_msi && progress_q == 4 && !msi_sent)
  else $error("sync write before every port reported its previous epoch empty");

  a_msi_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_valid |-> wr_addr == {head_cmd.dw1[PA_W-1:2], 2'b00} &&
      wr_data == {2{head_cmd.dw0[63:32]}} &&
      wr_strb == (head_cmd.dw1[2] ? 8'hF0 : 8'h0F))
  else $error("sync write address or data differs from the command");

  // one sync step in progress at a time; the ports' reports may be seen while the executor
  // still waits for them to settle
  logic one_step;

  always_comb begin
    case (exec_state)
      SYNC_INVAL:    one_step = progress_q == 0;
      SYNC_STALE:    one_step = progress_q == 1;
      SYNC_FLIP:     one_step = progress_q == 2;
      SYNC_SETTLE:   one_step = progress_q == 3 || progress_q == 4;
      SYNC_EPOCH:    one_step = progress_q == 3 || progress_q == 4;
      SYNC_MSI_WAIT: one_step = progress_q == 4;
      default:       one_step = 1'b1;
    endcase
  end

  a_one_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      exec_state >= SYNC_INVAL |-> sync_head && one_step)
  else $error("sync step %0d in executor state %0d", progress_q, exec_state);

  // a waiting sync never blocks a look-ahead resume
  a_ahead_served :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      exec_state >= SYNC_INVAL && ahead_valid && !marker_valid && register_empty |-> ahead_take)
  else $error("look-ahead resume held back by the sync");

  // every resume register write leaves behind the markers queued before it, with its own tag
  localparam int unsigned WAIT_MAX = 8;

  typedef struct packed {
    logic [STALL_TAG_W-1:0] tag;
    logic                   retry;
    logic [3:0]             ahead;
    logic                   late;
  } waiting_t;

  waiting_t [WAIT_MAX-1:0] waiting_q;
  waiting_t [WAIT_MAX-1:0] waiting_d;
  logic [3:0] waiting_count_q;
  logic [3:0] waiting_count_d;
  logic marker_taken;
  logic first_out;
  logic marker_was_valid;
  logic [3:0] new_ahead;

  assign marker_taken = marker_valid && marker_ready;
  assign first_out = marker_taken && waiting_count_q != '0 && waiting_q[0].ahead == '0;
  assign new_ahead = 4'(register_count) + 4'(marker_valid && !marker_ready) +
      4'(marker_load && register_empty);

  always_comb begin
    waiting_d = waiting_q;
    waiting_count_d = waiting_count_q;
    for (int i = 0; i < WAIT_MAX; i++) begin
      waiting_d[i].late = 1'b1;
      if (marker_taken && waiting_d[i].ahead != '0) begin
        waiting_d[i].ahead = waiting_d[i].ahead - 1'b1;
      end
    end
    if (first_out) begin
      waiting_d = waiting_d >> $bits(waiting_t);
      waiting_count_d = waiting_count_d - 1'b1;
    end
    if (resume_valid && waiting_count_d != 4'(WAIT_MAX)) begin
      waiting_d[waiting_count_d] = '{
          tag: resume_tag,
          retry: resume_retry,
          ahead: new_ahead,
          late: 1'b0
      };
      waiting_count_d = waiting_count_d + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      waiting_q <= '0;
      waiting_count_q <= '0;
      marker_was_valid <= 1'b0;
    end else begin
      waiting_q <= waiting_d;
      waiting_count_q <= waiting_count_d;
      marker_was_valid <= marker_valid;
    end
  end

  a_resume_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      first_out |-> marker.kind == MARK_RESUME && {marker.port, marker.slot} == waiting_q[0].tag &&
      marker.retry == waiting_q[0].retry)
  else $error("resume register write left out of order or changed");

  a_resume_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      resume_valid |-> new_ahead <= 4'd4 && waiting_count_q < 4'(WAIT_MAX - 1))
  else $error("resume register write queued behind more than four markers");

  a_resume_pressed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      waiting_count_q != '0 && waiting_q[0].late |-> marker_valid || marker_was_valid)
  else $error("marker output idle while a resume register write waits");

endmodule
