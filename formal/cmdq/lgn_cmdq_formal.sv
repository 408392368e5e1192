module lgn_cmdq_formal
  import lgn_pkg::*;
  import lgn_cmdq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // registers
    input logic [       PPN_W-1:0] base_ppn_i,
    input logic [QUEUE_SIZE_W-1:0] size_log2_i,
    input logic [ QUEUE_IDX_W-1:0] tail_i,
    input logic                    enable_i,
    input logic                    err_clear_i,
    input logic                    resume_valid_i,
    input logic [ STALL_TAG_W-1:0] resume_tag_i,
    input logic                    resume_retry_i,
    input logic                    watch_i,

    // command reads
    input logic                  rd_ready_i,
    input logic                  rd_rsp_valid_i,
    input logic [MEM_DATA_W-1:0] rd_rsp_data_i,
    input logic                  rd_rsp_err_i,
    input logic                  rd_rsp_last_i,

    // sync write
    input logic wr_ready_i,
    input logic wr_rsp_valid_i,
    input logic wr_rsp_err_i,

    // pipeline
    input logic                      op_ready_i,
    input logic                      marker_ready_i,
    input logic                      pin_valid_i,
    input pin_rsp_t                  pin_rsp_i,
    input logic                      pin_fill_valid_i,
    input pin_fill_t                 pin_fill_i,
    input logic                      inval_done_i,
    input logic                      inval_busy_i,
    input logic                      tlb_stale_i,
    input logic                      ctx_stale_i,
    input logic                      ptw_stale_i,
    input logic                      prq_stale_i,
    input logic      [NUM_PORTS-1:0] prev_epoch_empty_i,
    input logic                      prgr_accept_i,
    input logic                      hold_i,
    input logic                      flush_req_i
);

  // cycles from the flip marker handshake until a port's report covers the new epoch
  localparam int unsigned FLIP_REPORT = 2;

  lgn_cq_csr_if csr ();
  lgn_mem_rd_if mem_rd ();
  lgn_mem_wr_if mem_wr ();
  lgn_stream_if #(.T(cmd_op_t)) op_out ();
  lgn_stream_if #(.T(marker_t)) marker_out ();
  lgn_flow_if #(.T(pin_rsp_t)) pin_rsp_in ();
  lgn_flow_if #(.T(pin_fill_t)) pin_fill_in ();
  assign pin_fill_in.valid = pin_fill_valid_i;
  assign pin_fill_in.data  = pin_fill_i;
  lgn_sync_status_if sync ();
  lgn_prgr_if prgr_out ();

  logic flush_done;
  logic pending;
  logic busy;

  assign csr.base_ppn = base_ppn_i;
  assign csr.size_log2 = size_log2_i;
  assign csr.tail = tail_i;
  assign csr.enable = enable_i;
  assign csr.err_clear = err_clear_i;
  assign csr.resume_valid = resume_valid_i;
  assign csr.resume_tag = resume_tag_i;
  assign csr.resume_retry = resume_retry_i;

  assign mem_rd.req_ready = rd_ready_i;
  assign mem_rd.rsp_valid = rd_rsp_valid_i;
  assign mem_rd.rsp_data = rd_rsp_data_i;
  assign mem_rd.rsp_err = rd_rsp_err_i;
  assign mem_rd.rsp_last = rd_rsp_last_i;
  assign mem_rd.rsp_tag = '0;

  assign mem_wr.req_ready = wr_ready_i;
  assign mem_wr.rsp_valid = wr_rsp_valid_i;
  assign mem_wr.rsp_err = wr_rsp_err_i;
  assign mem_wr.rsp_data = '0;
  assign mem_wr.rsp_tag = '0;

  assign op_out.ready = op_ready_i;
  assign marker_out.ready = marker_ready_i;
  assign pin_rsp_in.valid = pin_valid_i;
  assign pin_rsp_in.data = pin_rsp_i;
  assign prgr_out.accept = prgr_accept_i;

  assign sync.inval_done = inval_done_i;
  assign sync.inval_busy = inval_busy_i;
  assign sync.tlb_stale = tlb_stale_i;
  assign sync.ctx_stale = ctx_stale_i;
  assign sync.ptw_stale = ptw_stale_i;
  assign sync.prq_stale = prq_stale_i;
  assign sync.prev_epoch_empty = prev_epoch_empty_i;

  lgn_cmdq u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .csr         (csr),
      .mem_rd      (mem_rd),
      .mem_wr      (mem_wr),
      .op_out      (op_out),
      .marker_out  (marker_out),
      .pin_rsp_in  (pin_rsp_in),
      .pin_fill_in (pin_fill_in),
      .prgr_out    (prgr_out),
      .sync        (sync),
      .hold_i      (hold_i),
      .flush_req_i (flush_req_i),
      .flush_done_o(flush_done),
      .pending_o   (pending),
      .busy_o      (busy)
  );

  // start in reset
  logic initialized = 1'b0;

  always_ff @(posedge clk_i) begin
    initialized <= initialized || !rst_ni;
  end

  assume property (@(posedge clk_i) initialized || !rst_ni);

  // ring registers change only while disabled and idle
  logic                    enable_past;
  logic                    busy_past;
  logic [       PPN_W-1:0] base_past;
  logic [QUEUE_SIZE_W-1:0] size_past;
  logic                    flush_past;

  always_ff @(posedge clk_i) begin
    enable_past <= enable_i;
    busy_past   <= csr.busy;
    base_past   <= base_ppn_i;
    size_past   <= size_log2_i;
    flush_past  <= u_dut.fetch_flush;
  end

  assume property (@(posedge clk_i) size_log2_i <= QUEUE_SIZE_W'(QUEUE_SIZE_MAX));
  assume property (@(posedge clk_i) !initialized || !(enable_past || busy_past) ||
      (base_ppn_i == base_past && size_log2_i == size_past));

  // the command buffer is a cut point, held to what its own proof shows: the head command stays
  // until it retires or the buffer is flushed, and the look-ahead runs only when asked
  logic       head_kept;
  cmd_words_t kept_cmd;
  logic       kept_err;
  logic       kept_legal;
  logic       kept_marked;

  always_ff @(posedge clk_i) begin
    head_kept   <= rst_ni && u_dut.head_valid && !u_dut.retire && !u_dut.fetch_flush;
    kept_cmd    <= u_dut.head_cmd;
    kept_err    <= u_dut.head_fetch_err;
    kept_legal  <= u_dut.head_legal;
    kept_marked <= u_dut.head_marked;
  end

  assume property (@(posedge clk_i) !initialized || !head_kept ||
      (u_dut.head_valid && u_dut.head_cmd == kept_cmd && u_dut.head_fetch_err == kept_err &&
       u_dut.head_legal == kept_legal && u_dut.head_marked == kept_marked));
  assume property (@(posedge clk_i) !u_dut.ahead_valid ||
      (u_dut.ahead_en && u_dut.ahead_marker.kind == MARK_RESUME));
  assume property (@(posedge clk_i) !u_dut.prgr_ahead_valid || u_dut.prgr_ahead_en);

  // what the buffer's proof assumes of the executor
  a_retire_head :
  assert property (@(posedge clk_i) !initialized || !u_dut.retire ||
      (u_dut.head_valid && !u_dut.fetch_flush));

  a_run_in_ring :
  assert property (@(posedge clk_i) !initialized || !u_dut.run ||
      (u_dut.head_q & ~u_dut.mask) == '0);

  a_ring_flushed :
  assert property (@(posedge clk_i) !initialized ||
      (base_ppn_i == base_past && size_log2_i == size_past) ||
      (u_dut.fetch_flush && flush_past));

  // sync write: a response only for an accepted write
  logic wr_taken;
  logic wr_open;

  assign wr_taken = mem_wr.req_valid && wr_ready_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wr_open <= 1'b0;
    end else if (wr_taken) begin
      wr_open <= 1'b1;
    end else if (wr_rsp_valid_i) begin
      wr_open <= 1'b0;
    end
  end

  assume property (@(posedge clk_i) !wr_rsp_valid_i || wr_open);

  a_one_write :
  assert property (@(posedge clk_i) !initialized || !mem_wr.req_valid || !wr_open);

  // operations: a pin answer only for a pin taken, inval_done only for an invalidation taken
  logic       op_taken;
  logic       pin_open;
  logic [1:0] inval_open;

  assign op_taken = op_out.valid && op_ready_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pin_open   <= 1'b0;
      inval_open <= '0;
    end else begin
      if (op_taken && op_out.data.kind == COP_PIN) begin
        pin_open <= 1'b1;
      end else if (pin_valid_i) begin
        pin_open <= 1'b0;
      end
      inval_open <= inval_open + 2'(op_taken && op_out.data.kind == COP_INVAL) - 2'(inval_done_i);
    end
  end

  assume property (@(posedge clk_i) !pin_valid_i || pin_open);
  assume property (@(posedge clk_i) !inval_done_i || inval_open != '0);

  a_one_pin :
  assert property (@(posedge clk_i) !initialized || !op_taken || op_out.data.kind != COP_PIN ||
      !pin_open);

  a_one_inval :
  assert property (@(posedge clk_i) !initialized || inval_open <= 2'd1);

  // a PIN ends at its answer, or at its fill report after a fresh walker answer
  logic pin_live;
  logic pin_fresh_q;
  logic pin_filled_q;
  pin_fill_status_e pin_fill_q;
  logic pin_fresh;
  logic pin_filled;
  pin_fill_status_e pin_fill;
  logic pin_fresh_now;
  logic decide_answer;
  logic decide_fill;
  logic pin_end;
  logic pin_again;
  pin_status_e pin_expect;
  logic pin_exec;

  assign pin_fresh_now = pin_valid_i && !pin_rsp_i.pin_done && !pin_rsp_i.stale &&
      pin_rsp_i.status == XS_OK;
  assign pin_fresh = pin_fresh_q || pin_fresh_now;
  assign pin_filled = pin_filled_q || pin_fill_valid_i;
  assign pin_fill = pin_filled_q ? pin_fill_q : pin_fill_i.status;
  assign decide_answer = pin_live && pin_valid_i && !pin_fresh_now;
  assign decide_fill = pin_live && pin_fresh && pin_filled;
  assign pin_end = decide_answer ? !(pin_rsp_i.stale && !pin_rsp_i.pin_done) :
      decide_fill && pin_fill != PIN_FILL_DROPPED;
  assign pin_again = (decide_answer || decide_fill) && !pin_end;
  assign pin_exec = u_dut.exec_q inside {X_PIN, X_PIN_WAIT, X_PIN_FILL};

  always_comb begin
    if (decide_fill) begin
      pin_expect = (pin_fill == PIN_FILL_LIMIT) ? PIN_LIMIT : PIN_OK;
    end else if (pin_rsp_i.status == XS_PIN_LIMIT) begin
      pin_expect = PIN_LIMIT;
    end else if (pin_rsp_i.status == XS_OK && pin_rsp_i.pin_done) begin
      pin_expect = PIN_OK;
    end else begin
      pin_expect = PIN_FAULT;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pin_live <= 1'b0;
      pin_fresh_q <= 1'b0;
      pin_filled_q <= 1'b0;
    end else if (op_taken && op_out.data.kind == COP_PIN) begin
      pin_live <= 1'b1;
      pin_fresh_q <= 1'b0;
      pin_filled_q <= 1'b0;
    end else begin
      if (pin_fresh_now) begin
        pin_fresh_q <= 1'b1;
      end
      if (pin_fill_valid_i) begin
        pin_filled_q <= 1'b1;
        pin_fill_q   <= pin_fill_i.status;
      end
      if (decide_answer || decide_fill) begin
        pin_live <= 1'b0;
      end
    end
  end

  // the main TLB reports one fill for each PIN sent, and only after a fresh walk
  assume property (@(posedge clk_i) !pin_fill_valid_i || (pin_live && !pin_filled_q &&
      pin_fill_i.status inside {PIN_FILL_PINNED, PIN_FILL_LIMIT, PIN_FILL_DROPPED}));
  assume property (@(posedge clk_i) !pin_valid_i || pin_fresh_now ||
      (!pin_filled_q && !pin_fill_valid_i));

  a_pin_retire :
  assert property (@(posedge clk_i) !initialized || !rst_ni || !pin_exec ||
      u_dut.retire == pin_end);

  a_pin_decided :
  assert property (@(posedge clk_i) !initialized || !rst_ni || !(pin_end || pin_again) || pin_exec);

  logic        pin_ended;
  logic        pin_sent_again;
  pin_status_e pin_expected;

  always_ff @(posedge clk_i) begin
    pin_ended <= rst_ni && pin_end;
    pin_sent_again <= rst_ni && pin_again;
    pin_expected <= pin_expect;
  end

  a_pin_status :
  assert property (@(posedge clk_i) !initialized || !pin_ended || csr.pin_status == pin_expected);

  // a PIN that ends from a fill report that came before the walker's answer
  c_pin_fill_first :
  cover property (@(posedge clk_i) initialized && rst_ni && decide_fill && pin_end &&
      pin_filled_q && pin_fill == PIN_FILL_PINNED);

  a_pin_again :
  assert property (@(posedge clk_i) !initialized || !pin_sent_again || u_dut.exec_q == X_PIN);

  // no PIN leaves while an invalidation taken earlier has not finished its scan
  a_pin_inval_finished :
  assert property (@(posedge clk_i) !initialized || !op_out.valid ||
      op_out.data.kind != COP_PIN || inval_open == '0);

  // the register block writes a resume only while there is room
  assume property (@(posedge clk_i) !resume_valid_i || !u_dut.register_full);

  // sync progress, counted from the cycle the executor takes the sync at the head
  logic       sync_head;
  logic       sync_msi;
  logic       sync_irq;
  logic       sync_retire;
  logic       flip_taken;
  logic [2:0] progress_q;
  logic [2:0] progress_d;
  logic [1:0] since_flip;
  logic       msi_sent;
  logic       step_inval;
  logic       step_stale;
  logic       step_epoch;
  logic       step_msi;

  assign sync_head = u_dut.head_valid && u_dut.head_legal && !u_dut.head_fetch_err &&
      u_dut.head_opcode == OP_SYNC;
  assign sync_msi = u_dut.head_cmd.dw0[CMD_FLAG0];
  assign sync_irq = u_dut.head_cmd.dw0[CMD_FLAG1];
  assign sync_retire = sync_head && u_dut.retire;
  assign flip_taken = marker_out.valid && marker_ready_i && marker_out.data.kind == MARK_FLIP;

  assign step_inval = inval_open == '0 && !inval_busy_i && !op_out.valid;
  assign step_stale = !tlb_stale_i && !ctx_stale_i && !ptw_stale_i && !prq_stale_i;
  assign step_epoch = since_flip >= 2'(FLIP_REPORT) && (&prev_epoch_empty_i);
  assign step_msi = msi_sent && wr_rsp_valid_i && !wr_rsp_err_i;

  always_comb begin
    progress_d = progress_q;
    case (progress_q)
      3'd0: if (step_inval) progress_d = 3'd1;
      3'd1: if (step_stale) progress_d = 3'd2;
      3'd2: if (flip_taken) progress_d = 3'd3;
      3'd3: if (step_epoch) progress_d = 3'd4;
      3'd4: if (step_msi) progress_d = 3'd5;
      default: ;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !sync_head || u_dut.idle || u_dut.err_q || u_dut.retire) begin
      progress_q <= '0;
      since_flip <= '0;
      msi_sent   <= 1'b0;
    end else begin
      progress_q <= progress_d;
      if (flip_taken) begin
        since_flip <= 2'd1;
      end else if (since_flip != '0 && since_flip != 2'd3) begin
        since_flip <= since_flip + 1'b1;
      end
      msi_sent <= msi_sent || (wr_taken && progress_q == 3'd4);
    end
  end

  // a sync retires only after every step, and raises the interrupt exactly as it asks
  a_sync_steps :
  assert property (@(posedge clk_i) !initialized || !sync_retire ||
      progress_d == (sync_msi ? 3'd5 : 3'd4));

  a_sync_irq :
  assert property (@(posedge clk_i) !initialized || csr.sync_irq == (sync_retire && sync_irq));

  // each step waits for the one before
  a_flip_step :
  assert property (@(posedge clk_i) !initialized || !marker_out.valid ||
      marker_out.data.kind != MARK_FLIP || (sync_head && progress_q == 3'd2));

  a_msi_step :
  assert property (@(posedge clk_i) !initialized || !mem_wr.req_valid ||
      (sync_head && sync_msi && progress_q == 3'd4 && !msi_sent));

  a_msi_write :
  assert property (@(posedge clk_i) !initialized || !mem_wr.req_valid ||
      (mem_wr.req_addr == {u_dut.head_cmd.dw1[PA_W-1:2], 2'b00} &&
       mem_wr.req_data[0] == {2{u_dut.head_cmd.dw0[63:32]}} &&
       mem_wr.req_strb[0] == (u_dut.head_cmd.dw1[2] ? 8'hF0 : 8'h0F)));

  // one sync step in progress at a time, by the executor's state encoding; the ports' reports
  // may be seen before the executor stops waiting for them to settle
  localparam logic [3:0] SYNC_INVAL = X_SYNC_INVAL;
  localparam logic [3:0] SYNC_STALE = X_SYNC_STALE;
  localparam logic [3:0] SYNC_FLIP = X_SYNC_FLIP;
  localparam logic [3:0] SYNC_SETTLE = X_SYNC_SETTLE;
  localparam logic [3:0] SYNC_EPOCH = X_SYNC_EPOCH;
  localparam logic [3:0] SYNC_MSI_WAIT = X_SYNC_MSI_WAIT;

  logic one_step;

  always_comb begin
    case (u_dut.exec_q)
      SYNC_INVAL:    one_step = progress_q == 3'd0;
      SYNC_STALE:    one_step = progress_q == 3'd1;
      SYNC_FLIP:     one_step = progress_q == 3'd2;
      SYNC_SETTLE:   one_step = progress_q == 3'd3 || progress_q == 3'd4;
      SYNC_EPOCH:    one_step = progress_q == 3'd3 || progress_q == 3'd4;
      SYNC_MSI_WAIT: one_step = progress_q == 3'd4;
      default:       one_step = 1'b1;
    endcase
  end

  a_one_step :
  assert property (@(posedge clk_i) !initialized || u_dut.exec_q < SYNC_INVAL ||
      (sync_head && one_step));

  // while a sync waits, a resume offered by the look-ahead takes a free marker register unless a
  // register resume is queued
  a_ahead_served :
  assert property (@(posedge clk_i) !initialized || u_dut.exec_q < SYNC_INVAL ||
      !u_dut.ahead_valid || marker_out.valid || !u_dut.register_empty || u_dut.ahead_take);

  // page responses: one valid cycle for every PRGR executed, and a refusal flagged in that cycle
  logic prgr_loaded;

  always_ff @(posedge clk_i) begin
    prgr_loaded <= rst_ni && u_dut.prgr_load;
  end

  a_prgr_pulse :
  assert property (@(posedge clk_i) !initialized || prgr_out.valid == prgr_loaded);

  a_prgr_full :
  assert property (@(posedge clk_i) !initialized ||
      csr.prgr_full == (prgr_out.valid && !prgr_accept_i));

  // a PRGR at the head is executed once, unless the look-ahead has already executed it
  logic head_prgr;
  logic head_prgr_sent;

  assign head_prgr = u_dut.head_valid && u_dut.head_legal && !u_dut.head_fetch_err &&
      u_dut.head_opcode == OP_PRGR;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || u_dut.retire || u_dut.fetch_flush) begin
      head_prgr_sent <= 1'b0;
    end else if (u_dut.prgr_start) begin
      head_prgr_sent <= 1'b1;
    end
  end

  a_prgr_head_once :
  assert property (@(posedge clk_i) !initialized || !u_dut.prgr_start ||
      (head_prgr && !u_dut.head_marked && !head_prgr_sent && !u_dut.prgr_ahead_take));

  a_prgr_head_retire :
  assert property (@(posedge clk_i) !initialized || !u_dut.retire || !head_prgr ||
      (u_dut.head_marked ? !prgr_out.valid : head_prgr_sent));

  a_prgr_head_data :
  assert property (@(posedge clk_i) !initialized || !prgr_out.valid || !head_prgr_sent ||
      prgr_out.data == cmd_prgr(
      u_dut.head_cmd.dw0
  ));

  // an early PRGR only while the sync at the head is past its flip marker, with the look-ahead's
  // command
  prgr_t offered;

  always_ff @(posedge clk_i) begin
    offered <= u_dut.prgr_ahead;
  end

  a_prgr_early_flip :
  assert property (@(posedge clk_i) !initialized || !u_dut.prgr_ahead_take ||
      (sync_head && progress_q >= 3'd3 && !u_dut.err_q));

  a_prgr_early_data :
  assert property (@(posedge clk_i) !initialized || !prgr_out.valid || head_prgr_sent ||
      prgr_out.data == offered);

  // a watched resume register write leaves behind at most the markers queued before it
  logic                   watching;
  logic [STALL_TAG_W-1:0] watched_tag;
  logic                   watched_retry;
  logic [            2:0] watched_ahead;
  logic                   marker_taken;
  logic                   watched_out;

  assign marker_taken = marker_out.valid && marker_ready_i;
  assign watched_out  = marker_taken && watched_ahead == '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      watching <= 1'b0;
      watched_ahead <= '0;
    end else if (!watching) begin
      if (resume_valid_i && watch_i) begin
        watching <= 1'b1;
        watched_tag <= resume_tag_i;
        watched_retry <= resume_retry_i;
        watched_ahead <= u_dut.register_count + 3'(marker_out.valid && !marker_ready_i) +
            3'(u_dut.marker_load && u_dut.register_empty);
      end
    end else if (marker_taken) begin
      if (watched_ahead == '0) begin
        watching <= 1'b0;
      end else begin
        watched_ahead <= watched_ahead - 1'b1;
      end
    end
  end

  a_resume_order :
  assert property (@(posedge clk_i) !initialized || !watched_out || !watching ||
      (marker_out.data.kind == MARK_RESUME &&
       {marker_out.data.port, marker_out.data.slot} == watched_tag &&
       marker_out.data.retry == watched_retry));

  a_resume_ahead :
  assert property (@(posedge clk_i) !initialized || !watching || watched_ahead <= 3'd4);

  // the marker output never idles two cycles in a row while a register resume waits
  logic watched_queued;
  logic marker_was_valid;

  always_ff @(posedge clk_i) begin
    watched_queued   <= rst_ni && watching && !watched_out;
    marker_was_valid <= marker_out.valid;
  end

  a_resume_pressed :
  assert property (@(posedge clk_i) !initialized || !watched_queued || !watching ||
      marker_out.valid || marker_was_valid);

endmodule
