module lgn_cmdq
  import lgn_pkg::*;
  import lgn_cmdq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

           lgn_cq_csr_if.cmdq      csr,
           lgn_mem_rd_if.requester mem_rd,
           lgn_mem_wr_if.requester mem_wr,
           lgn_stream_if.source    op_out,
           lgn_stream_if.source    marker_out,
           lgn_flow_if.sink        pin_rsp_in,
           lgn_flow_if.sink        pin_fill_in,
           lgn_prgr_if.cmdq        prgr_out,
           lgn_sync_status_if.cmdq sync,
    input  logic                   hold_i,
    input  logic                   flush_req_i,
    output logic                   flush_done_o,
    output logic                   pending_o,
    output logic                   busy_o
);

  typedef enum logic [2:0] {
    F_IDLE,
    F_ISSUE,
    F_SENT,
    F_STALE,
    F_DONE
  } flush_state_e;

  typedef enum logic [1:0] {
    M_REGISTER,
    M_HEAD,
    M_AHEAD,
    M_FLIP
  } marker_source_e;

  exec_state_e exec_q;
  flush_state_e flush_q;

  logic [QUEUE_IDX_W-1:0] head_q;
  logic [QUEUE_IDX_W-1:0] head_next;
  logic [QUEUE_IDX_W-1:0] mask;
  logic enable_q;
  logic enable_rise;
  logic restart_q;
  logic restart;
  logic err_q;
  cq_err_e err_code_q;
  pin_status_e pin_status_q;
  logic pin_fill_q;
  pin_fill_status_e pin_fill_status_q;
  logic [1:0] inval_count_q;
  logic [FLIP_SETTLE_W-1:0] settle_q;
  logic flush_done_q;

  logic retire;
  logic raise_err;
  cq_err_e raise_code;
  logic run;
  logic idle;

  assign mask = ~({QUEUE_IDX_W{1'b1}} << csr.size_log2);
  assign enable_rise = csr.enable && !enable_q;

  // enabling restarts the ring at entry 0 once the command in execution has retired
  assign restart = (enable_rise || restart_q) && idle;
  assign idle = (exec_q == X_IDLE);
  assign run = csr.enable && enable_q && !restart_q && !err_q && !hold_i && (flush_q == F_IDLE);

  // command buffer
  logic head_valid;
  cmd_words_t head_cmd;
  logic head_fetch_err;
  logic head_legal;
  logic head_marked;
  logic ahead_en;
  logic ahead_valid;
  marker_t ahead_marker;
  logic ahead_take;
  logic prgr_ahead_en;
  logic prgr_ahead_valid;
  prgr_t prgr_ahead;
  logic prgr_ahead_take;
  logic [CMDQ_COUNT_W-1:0] buffered;
  logic reading;
  logic fetch_flush;
  logic [QUEUE_IDX_W-1:0] flush_index;

  assign fetch_flush = restart || (csr.err_clear && err_q) || (!csr.enable && idle);
  assign flush_index = restart ? '0 : head_q;

  lgn_cmdq_fetch u_fetch (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .base_ppn_i      (csr.base_ppn),
      .mask_i          (mask),
      .tail_i          (csr.tail),
      .head_slot_i     (head_q[CMDQ_SLOT_W-1:0]),
      .fetch_en_i      (run),
      .flush_i         (fetch_flush),
      .flush_index_i   (flush_index),
      .clear_marks_i   (restart),
      .retire_i        (retire),
      .mem_rd          (mem_rd),
      .head_valid_o    (head_valid),
      .head_cmd_o      (head_cmd),
      .head_fetch_err_o(head_fetch_err),
      .head_legal_o    (head_legal),
      .head_marked_o   (head_marked),
      .ahead_en_i      (ahead_en),
      .ahead_valid_o   (ahead_valid),
      .ahead_marker_o  (ahead_marker),
      .ahead_take_i    (ahead_take),
      .prgr_en_i       (prgr_ahead_en),
      .prgr_valid_o    (prgr_ahead_valid),
      .prgr_o          (prgr_ahead),
      .prgr_take_i     (prgr_ahead_take),
      .count_o         (buffered),
      .reading_o       (reading)
  );

  logic [7:0] head_opcode;
  logic head_is_inval;
  logic sync_msi;
  logic sync_irq;

  assign head_opcode = head_cmd.dw0[7:0];
  assign head_is_inval = (head_opcode >= OP_INVAL_VA) && (head_opcode <= OP_INVAL_ALL);
  assign sync_msi = head_cmd.dw0[CMD_FLAG0];
  assign sync_irq = head_cmd.dw0[CMD_FLAG1];

  // operations to the context stage
  logic op_valid_q;
  cmd_op_t op_q;
  logic op_load;
  cmd_op_t op_next;
  logic op_done;
  logic flush_load;

  assign op_done = op_valid_q && op_out.ready;

  always_comb begin
    op_next = '0;
    if (flush_load) begin
      op_next.kind = COP_INVAL;
      op_next.inval.scope = INV_ALL;
    end else if (exec_q == X_PIN) begin
      op_next.kind = COP_PIN;
      op_next.pin_req = cmd_pin(head_cmd);
    end else begin
      op_next.kind  = COP_INVAL;
      op_next.inval = cmd_inval(head_cmd);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      op_valid_q <= 1'b0;
    end else if (op_load) begin
      op_valid_q <= 1'b1;
    end else if (op_done) begin
      op_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (op_load) begin
      op_q <= op_next;
    end
  end

  assign op_out.valid = op_valid_q;
  assign op_out.data  = op_q;

  // invalidations issued and not yet finished in the main TLB
  logic inval_issued;

  assign inval_issued = op_done && (op_q.kind == COP_INVAL);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      inval_count_q <= '0;
    end else begin
      inval_count_q <= inval_count_q + 2'(inval_issued) - 2'(sync.inval_done);
    end
  end

  // resume register writes
  logic register_push;
  logic register_pop;
  logic register_empty;
  logic register_full;
  resume_req_t register_resume;
  logic [2:0] register_count;

  assign register_push = csr.resume_valid && !register_full;

  lgn_fifo #(
      .DEPTH(4),
      .T    (resume_req_t)
  ) u_resume_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .push_i     (register_push),
      .push_data_i('{tag: csr.resume_tag, retry: csr.resume_retry}),
      .full_o     (register_full),
      .pop_i      (register_pop),
      .pop_data_o (register_resume),
      .empty_o    (register_empty),
      .count_o    (register_count)
  );

  // markers, one source loaded at a time
  logic marker_valid_q;
  marker_t marker_q;
  marker_source_e marker_source_q;
  logic marker_done;
  logic marker_load;
  marker_source_e marker_source;
  marker_t marker_next;
  logic head_resume_req;
  logic flip_req;
  logic ahead_loaded;

  assign marker_done = marker_valid_q && marker_out.ready;

  // an early resume retires at the head only once its marker has been taken
  assign ahead_loaded = marker_valid_q && (marker_source_q == M_AHEAD);
  assign head_resume_req = (exec_q == X_RESUME);
  assign flip_req = (exec_q == X_SYNC_FLIP);

  always_comb begin
    marker_load = !marker_valid_q;
    marker_source = M_REGISTER;
    marker_next = '0;
    marker_next.kind = MARK_RESUME;
    register_pop = 1'b0;
    ahead_take = 1'b0;
    if (!register_empty) begin
      {marker_next.port, marker_next.slot} = register_resume.tag;
      marker_next.retry = register_resume.retry;
      register_pop = marker_load;
    end else if (head_resume_req) begin
      marker_source = M_HEAD;
      marker_next   = cmd_resume(head_cmd.dw0);
    end else if (ahead_valid) begin
      marker_source = M_AHEAD;
      marker_next = ahead_marker;
      ahead_take = marker_load;
    end else if (flip_req) begin
      marker_source = M_FLIP;
      marker_next.kind = MARK_FLIP;
    end else begin
      marker_load = 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      marker_valid_q  <= 1'b0;
      marker_source_q <= M_REGISTER;
    end else if (marker_load) begin
      marker_valid_q  <= 1'b1;
      marker_source_q <= marker_source;
    end else if (marker_done) begin
      marker_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (marker_load) begin
      marker_q <= marker_next;
    end
  end

  assign marker_out.valid = marker_valid_q;
  assign marker_out.data  = marker_q;

  // sync write
  logic msi_valid_q;
  logic [PA_W-1:0] msi_addr_q;
  logic [MSI_DATA_W-1:0] msi_data_q;
  logic msi_load;

  assign msi_load = (exec_q == X_SYNC_EPOCH) && (&sync.prev_epoch_empty) && sync_msi;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      msi_valid_q <= 1'b0;
    end else if (msi_load) begin
      msi_valid_q <= 1'b1;
    end else if (mem_wr.req_ready) begin
      msi_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (msi_load) begin
      msi_addr_q <= {head_cmd.dw1[PA_W-1:2], 2'b00};
      msi_data_q <= head_cmd.dw0[63:32];
    end
  end

  assign mem_wr.req_valid = msi_valid_q;
  assign mem_wr.req_addr = msi_addr_q;
  assign mem_wr.req_beats = '0;
  assign mem_wr.req_atomic = 1'b0;
  assign mem_wr.req_tag = '0;

  always_comb begin
    mem_wr.req_data = '0;
    mem_wr.req_strb = '0;
    mem_wr.req_data[0] = {msi_data_q, msi_data_q};
    mem_wr.req_strb[0] = msi_addr_q[2] ? 8'hF0 : 8'h0F;
  end

  // page responses, in ring order or early behind a waiting sync
  logic  prgr_valid_q;
  prgr_t prgr_q;
  logic  prgr_start;
  logic  prgr_load;

  assign prgr_start = (exec_q == X_IDLE) && run && head_valid && head_legal && !head_fetch_err &&
      (head_opcode == OP_PRGR) && !head_marked;
  assign prgr_ahead_en = (exec_q == X_SYNC_SETTLE) || (exec_q == X_SYNC_EPOCH) ||
      (exec_q == X_SYNC_MSI_WAIT);
  assign prgr_ahead_take = prgr_ahead_valid;
  assign prgr_load = prgr_start || prgr_ahead_take;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      prgr_valid_q <= 1'b0;
    end else begin
      prgr_valid_q <= prgr_load;
    end
  end

  // The response is loaded in every cycle and read only behind prgr_valid_q, so that neither the
  // head's decode nor the look-ahead's match reaches the register's enable. An early PRGR is
  // offered only while a sync waits, never in an idle cycle.
  always_ff @(posedge clk_i) begin
    prgr_q <= (exec_q == X_IDLE) ? cmd_prgr(head_cmd.dw0) : prgr_ahead;
  end

  assign prgr_out.valid = prgr_valid_q;
  assign prgr_out.data  = prgr_q;

  // executor
  logic pin_answer;
  logic pin_filled;
  pin_fill_status_e pin_fill_status;
  logic fill_wait;
  logic fill_decides;
  logic pin_again;
  logic pin_end;
  pin_status_e pin_result;
  logic sync_done;

  assign pin_answer = (exec_q == X_PIN_WAIT) && pin_rsp_in.valid;
  assign pin_filled = pin_fill_q || pin_fill_in.valid;
  assign pin_fill_status = pin_fill_q ? pin_fill_status_q : pin_fill_in.data.status;

  // a fresh walker answer leaves the outcome to the main TLB's report of the fill
  assign fill_wait = pin_answer && !pin_rsp_in.data.pin_done && !pin_rsp_in.data.stale &&
      (pin_rsp_in.data.status == XS_OK);
  assign fill_decides = (fill_wait || (exec_q == X_PIN_FILL)) && pin_filled;

  always_comb begin
    pin_again  = 1'b0;
    pin_end    = 1'b0;
    pin_result = PIN_FAULT;
    if (fill_decides) begin
      case (pin_fill_status)
        PIN_FILL_PINNED: begin
          pin_end = 1'b1;
          pin_result = PIN_OK;
        end
        PIN_FILL_LIMIT: begin
          pin_end = 1'b1;
          pin_result = PIN_LIMIT;
        end
        default: pin_again = 1'b1;
      endcase
    end else if (pin_answer && !fill_wait) begin
      if (!pin_rsp_in.data.pin_done && pin_rsp_in.data.stale) begin
        pin_again = 1'b1;
      end else begin
        pin_end = 1'b1;
        case (pin_rsp_in.data.status)
          XS_OK: pin_result = PIN_OK;
          XS_PIN_LIMIT: pin_result = PIN_LIMIT;
          default: pin_result = PIN_FAULT;
        endcase
      end
    end
  end

  // the fill report may come before the walker's answer
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pin_fill_q <= 1'b0;
      pin_fill_status_q <= PIN_FILL_PINNED;
    end else if (!(exec_q inside {X_PIN_WAIT, X_PIN_FILL}) || pin_again || pin_end) begin
      pin_fill_q <= 1'b0;
    end else if (pin_fill_in.valid) begin
      pin_fill_q <= 1'b1;
      pin_fill_status_q <= pin_fill_in.data.status;
    end
  end

  assign sync_done = ((exec_q == X_SYNC_EPOCH) && (&sync.prev_epoch_empty) && !sync_msi) ||
      ((exec_q == X_SYNC_MSI_WAIT) && mem_wr.rsp_valid && !mem_wr.rsp_err);
  assign ahead_en = (exec_q >= X_SYNC_INVAL);

  // a PIN waits for the last invalidation's scan like the next invalidation does, because the
  // main TLB misses on entries that an active scan covers and the scan would clear its fill
  assign op_load = flush_load || (exec_q inside {X_INVAL, X_PIN} && !op_valid_q &&
                                  inval_count_q == '0);

  always_comb begin
    retire = 1'b0;
    raise_err = 1'b0;
    raise_code = CQ_ERR_NONE;
    case (exec_q)
      X_IDLE: begin
        if (run && head_valid) begin
          if (head_fetch_err) begin
            raise_err  = 1'b1;
            raise_code = CQ_ERR_FETCH;
          end else if (!head_legal) begin
            raise_err  = 1'b1;
            raise_code = CQ_ERR_ILLEGAL;
          end else if (head_opcode == OP_RESUME && head_marked && !ahead_loaded) begin
            retire = 1'b1;
          end else if (head_opcode == OP_PRGR && head_marked && !prgr_valid_q) begin
            retire = 1'b1;
          end
        end
      end
      X_INVAL: retire = op_done;
      X_PIN_WAIT, X_PIN_FILL: retire = pin_end;
      X_RESUME: retire = marker_done && (marker_source_q == M_HEAD);
      X_PRGR: retire = 1'b1;
      X_SYNC_MSI_WAIT: begin
        if (mem_wr.rsp_valid && mem_wr.rsp_err) begin
          raise_err  = 1'b1;
          raise_code = CQ_ERR_MSI;
        end
      end
      default: ;
    endcase
    if (sync_done) begin
      retire = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      exec_q   <= X_IDLE;
      settle_q <= '0;
    end else begin
      case (exec_q)
        X_IDLE: begin
          if (run && head_valid && head_legal && !head_fetch_err) begin
            case (head_opcode)
              OP_PIN: exec_q <= X_PIN;
              OP_RESUME: exec_q <= (head_marked || ahead_loaded) ? X_IDLE : X_RESUME;
              OP_PRGR: exec_q <= head_marked ? X_IDLE : X_PRGR;
              OP_SYNC: exec_q <= X_SYNC_INVAL;
              default: exec_q <= head_is_inval ? X_INVAL : X_IDLE;
            endcase
          end
        end
        X_INVAL: if (op_done) exec_q <= X_IDLE;
        X_PIN: if (op_load) exec_q <= X_PIN_WAIT;
        X_PIN_WAIT, X_PIN_FILL: begin
          if (pin_again) begin
            exec_q <= X_PIN;
          end else if (pin_end) begin
            exec_q <= X_IDLE;
          end else if (fill_wait) begin
            exec_q <= X_PIN_FILL;
          end
        end
        X_RESUME: if (retire) exec_q <= X_IDLE;
        X_PRGR: exec_q <= X_IDLE;
        X_SYNC_INVAL: begin
          if (inval_count_q == '0 && !sync.inval_busy && !op_valid_q) begin
            exec_q <= X_SYNC_STALE;
          end
        end
        X_SYNC_STALE: begin
          if (!sync.tlb_stale && !sync.ctx_stale && !sync.ptw_stale && !sync.prq_stale) begin
            exec_q <= X_SYNC_FLIP;
          end
        end
        X_SYNC_FLIP: begin
          if (marker_done && marker_source_q == M_FLIP) begin
            settle_q <= FLIP_SETTLE_W'(FLIP_SETTLE - 1);
            exec_q   <= X_SYNC_SETTLE;
          end
        end
        X_SYNC_SETTLE: begin
          settle_q <= settle_q - 1'b1;
          if (settle_q == '0) begin
            exec_q <= X_SYNC_EPOCH;
          end
        end
        X_SYNC_EPOCH: begin
          if (&sync.prev_epoch_empty) begin
            exec_q <= sync_msi ? X_SYNC_MSI_WAIT : X_IDLE;
          end
        end
        X_SYNC_MSI_WAIT: if (mem_wr.rsp_valid) exec_q <= X_IDLE;
        default: exec_q <= X_IDLE;
      endcase
    end
  end

  // head, error and status
  assign head_next = retire ? ((head_q + 1'b1) & mask) : head_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      head_q <= '0;
      err_q <= 1'b0;
      err_code_q <= CQ_ERR_NONE;
      pin_status_q <= PIN_OK;
      restart_q <= 1'b0;
    end else begin
      enable_q <= csr.enable;
      head_q <= restart ? '0 : head_next;
      restart_q <= (enable_rise || restart_q) && !restart;
      if (raise_err) begin
        err_q <= 1'b1;
        err_code_q <= raise_code;
      end else if (csr.err_clear) begin
        err_q <= 1'b0;
        err_code_q <= CQ_ERR_NONE;
      end
      if (pin_end) begin
        pin_status_q <= pin_result;
      end
    end
  end

  // quiesce in invalidate mode
  assign flush_load = (flush_q == F_ISSUE) && idle && !op_valid_q && (inval_count_q == '0);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      flush_q <= F_IDLE;
      flush_done_q <= 1'b0;
    end else begin
      flush_done_q <= 1'b0;
      case (flush_q)
        F_IDLE:  if (flush_req_i && hold_i) flush_q <= F_ISSUE;
        F_ISSUE: if (flush_load) flush_q <= F_SENT;
        F_SENT: begin
          if (!op_valid_q && inval_count_q == '0 && !sync.inval_busy) begin
            flush_q <= F_STALE;
          end
        end
        F_STALE: begin
          if (!sync.tlb_stale && !sync.ctx_stale && !sync.ptw_stale) begin
            flush_q <= F_DONE;
            flush_done_q <= 1'b1;
          end
        end
        F_DONE:  if (!flush_req_i) flush_q <= F_IDLE;
        default: flush_q <= F_IDLE;
      endcase
    end
  end

  assign flush_done_o = flush_done_q;

  // status outputs
  logic ring_pending;

  assign ring_pending = csr.enable && (head_q != csr.tail);
  assign pending_o = ring_pending;

  assign csr.head = head_q;
  assign csr.busy = !idle || (buffered != '0) || (ring_pending && !err_q);
  assign csr.err = err_q;
  assign csr.err_code = err_code_q;
  assign csr.pin_status = pin_status_q;
  assign csr.sync_irq = sync_done && sync_irq;
  assign csr.err_irq = raise_err;
  assign csr.prgr_full = prgr_valid_q && !prgr_out.accept;

  // pending commands alone wake the unit through pending_o, so a held queue with commands left
  // reads as drained and the quiesce is denied instead of waiting forever
  assign busy_o = !idle || reading || op_valid_q || marker_valid_q || msi_valid_q || prgr_valid_q ||
      (register_count != '0) || (inval_count_q != '0) || (flush_q != F_IDLE) ||
      (csr.enable != enable_q) || restart_q || flush_done_q || (!csr.enable && buffered != '0);

endmodule
