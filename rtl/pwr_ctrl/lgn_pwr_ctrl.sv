module lgn_pwr_ctrl
  import lgn_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
           lgn_cfg_if.unit                 cfg,
    input  logic                           qreqn_i,
    output logic                           qacceptn_o,
    output logic                           qdeny_o,
    output logic                           qactive_o,
    input  logic           [NUM_GATED-1:0] unit_busy_i,
    input  logic           [NUM_GATED-1:0] unit_wake_i,
    output logic           [NUM_GATED-1:0] clk_en_o,
    input  logic           [NUM_PORTS-1:0] tbu_stalled_i,
    input  logic           [NUM_PORTS-1:0] tbu_addr_pending_i,
    input  logic           [NUM_PORTS-1:0] upstream_addr_valid_i,
    input  logic                           apb_select_i,
    input  logic                           cmdq_pending_i,
    input  logic                           prq_pending_i,
    input  logic                           prq_valid_i,
    output logic                           tbu_hold_o,
    output logic                           cmdq_hold_o,
    output logic                           flush_req_o,
    input  logic                           flush_done_i,
           lgn_perf_if.pwr                 perf,
    output logic                           quiesced_o
);

  typedef enum logic [2:0] {
    Q_RUN,
    Q_DRAIN,
    Q_FLUSH,
    Q_STOPPED,
    Q_DENIED
  } q_state_e;

  q_state_e state;
  logic qreqn_sync;
  logic [NUM_GATED-1:0] active;
  logic [NUM_GATED-1:0] hyst_running;
  logic [HYST_W-1:0] hyst_count[NUM_GATED];
  logic drained;
  logic deny;
  logic busy_q;
  logic hold_end;
  logic [WAKE_W-1:0] wake_count;
  logic wake;

  lgn_sync #(
      .STAGES     (2),
      .RESET_VALUE(1'b1)
  ) u_qreq_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (qreqn_i),
      .q_o   (qreqn_sync)
  );

  // clock enables with idle hysteresis
  assign active = unit_busy_i | unit_wake_i;

  for (genvar unit = 0; unit < NUM_GATED; unit++) begin : g_hyst
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        hyst_count[unit] <= '0;
      end else if (active[unit]) begin
        hyst_count[unit] <= cfg.cfg.idle_hyst;
      end else if (hyst_count[unit] != '0) begin
        hyst_count[unit] <= hyst_count[unit] - 1'b1;
      end
    end

    assign hyst_running[unit] = (hyst_count[unit] != '0);
  end

  // start-up count after reset and after a hold, apart from IDLE_HYST
  always_ff @(posedge clk_i) begin
    if (!rst_ni || hold_end) begin
      wake_count <= WAKE_W'(WAKE_CYCLES);
    end else if (wake_count != '0) begin
      wake_count <= wake_count - 1'b1;
    end
  end

  assign wake = (wake_count != '0);
  assign clk_en_o = (!rst_ni) ? '1 : (active | hyst_running | {NUM_GATED{wake}});
  assign perf.gated_idle = (clk_en_o == '0);

  // quiesce handshake
  assign drained = (unit_busy_i == '0) && !flush_req_o;
  // A page request denies like an upstream address, because its device can owe a bound write
  // that the drain waits for and that needs the page-request answer first.
  assign deny = (|tbu_stalled_i) || (|upstream_addr_valid_i) || (|tbu_addr_pending_i) ||
      prq_valid_i || prq_pending_i;

  q_state_e state_next;

  always_comb begin
    state_next = state;
    unique case (state)
      Q_RUN: begin
        if (!qreqn_sync) begin
          state_next = Q_DRAIN;
        end
      end
      Q_DRAIN: begin
        if (deny || (drained && cmdq_pending_i)) begin
          state_next = Q_DENIED;
        end else if (drained) begin
          state_next = cfg.cfg.quiesce_invalidate ? Q_FLUSH : Q_STOPPED;
        end
      end
      Q_FLUSH: begin
        if (flush_done_i) begin
          state_next = Q_STOPPED;
        end
      end
      Q_STOPPED, Q_DENIED: begin
        if (qreqn_sync) begin
          state_next = Q_RUN;
        end
      end
      default: state_next = Q_RUN;
    endcase
  end

  // the hold ends as the state goes to run or denied
  assign hold_end = tbu_hold_o && (state_next != Q_DRAIN) && (state_next != Q_FLUSH) &&
      (state_next != Q_STOPPED);

  // the handshake outputs are registered copies of the next state
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state <= Q_RUN;
      flush_req_o <= 1'b0;
      qacceptn_o <= 1'b1;
      qdeny_o <= 1'b0;
      busy_q <= 1'b0;
    end else begin
      state <= state_next;
      flush_req_o <= (state_next == Q_FLUSH);
      qacceptn_o <= (state_next != Q_STOPPED);
      qdeny_o <= (state_next == Q_DENIED);
      // Leave the enables out as the state goes to stopped. Their IDLE_HYST, start-up and flush
      // counts still run at the accept and would hold QACTIVE high with the clock stopped.
      busy_q <= (clk_en_o != '0) && (state_next != Q_STOPPED);
    end
  end

  assign tbu_hold_o = (state == Q_DRAIN) || (state == Q_FLUSH) || (state == Q_STOPPED);
  assign cmdq_hold_o = tbu_hold_o;
  assign quiesced_o = (state == Q_STOPPED);

  // QACTIVE is not registered, because it must wake a block whose clock is stopped. The pending
  // flag is taken as it is, not through busy_q, so that a CQ_TAIL write while stopped raises it in
  // the cycle after its access, before a controller could stop the clock again.
  assign qactive_o = (|upstream_addr_valid_i) | prq_valid_i | apb_select_i | cmdq_pending_i |
      busy_q;

endmodule
