module lgn_pwr_ctrl_chk
  import lgn_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 qacceptn_o,
    input logic                 qdeny_o,
    input logic [NUM_GATED-1:0] clk_en_o,
    input logic [NUM_GATED-1:0] unit_busy_i,
    input logic [NUM_GATED-1:0] unit_wake_i,
    input logic                 quiesced_o,
    input logic                 tbu_hold_o,
    input logic [          2:0] state,
    input logic                 qreqn_sync,
    input logic                 drained,
    input logic [NUM_PORTS-1:0] tbu_stalled_i,
    input logic [NUM_PORTS-1:0] upstream_addr_valid_i,
    input logic                 apb_select_i,
    input logic                 cmdq_pending_i,
    input logic                 prq_pending_i,
    input logic                 prq_valid_i,
    input logic                 qactive_o,
    input logic [   HYST_W-1:0] idle_hyst
);

  localparam logic [2:0] STATE_RUN = 3'd0;
  localparam logic [2:0] STATE_DRAIN = 3'd1;
  localparam logic [2:0] STATE_DENIED = 3'd4;

  // accept and deny are never given together
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(!qacceptn_o && qdeny_o));

  // every enable is on in reset, and on whenever its unit is busy or woken
  assert property (@(posedge clk_i) !rst_ni |-> (clk_en_o == '1));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ((unit_busy_i | unit_wake_i) & ~clk_en_o) == '0);

  // cycles since reset and since the hold ended, counted up to the start-up count
  localparam int unsigned SINCE_W = WAKE_W + 1;

  logic [SINCE_W-1:0] run_cycles;
  logic [SINCE_W-1:0] free_cycles;
  logic hold_q;
  logic hold_fell;
  logic start_up;

  assign hold_fell = hold_q && !tbu_hold_o;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      run_cycles <= '0;
      free_cycles <= '1;
      hold_q <= 1'b0;
    end else begin
      hold_q <= tbu_hold_o;
      if (run_cycles < SINCE_W'(WAKE_CYCLES)) begin
        run_cycles <= run_cycles + 1'b1;
      end
      if (hold_fell) begin
        free_cycles <= SINCE_W'(1);
      end else if (free_cycles < SINCE_W'(WAKE_CYCLES)) begin
        free_cycles <= free_cycles + 1'b1;
      end
    end
  end

  assign start_up = (run_cycles < SINCE_W'(WAKE_CYCLES)) || hold_fell ||
      (free_cycles < SINCE_W'(WAKE_CYCLES));

  // every enable is on in the start-up count once rst_ni is high and once the hold has ended
  a_wake_reset :
  assert property (@(posedge clk_i) rst_ni && run_cycles < SINCE_W'(WAKE_CYCLES) |-> clk_en_o == '1)
  else $error("clock enable off in the start-up count after reset");

  a_wake_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   hold_fell || free_cycles < SINCE_W'(WAKE_CYCLES) |-> clk_en_o == '1)
  else $error("clock enable off in the start-up count after a hold");

  // Outside reset, an enable is on exactly when its unit is active, in the IDLE_HYST cycles that
  // followed its last active cycle (the value of that cycle), or in a start-up count.
  for (genvar unit = 0; unit < NUM_GATED; unit++) begin : g_enable
    logic [  HYST_W:0] idle_cycles;
    logic [HYST_W-1:0] last_hyst;

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        idle_cycles <= '1;
        last_hyst   <= '0;
      end else if (unit_busy_i[unit] || unit_wake_i[unit]) begin
        idle_cycles <= (HYST_W + 1)'(1);
        last_hyst   <= idle_hyst;
      end else if (idle_cycles != '1) begin
        idle_cycles <= idle_cycles + 1'b1;
      end
    end

    a_enable_rule :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     clk_en_o[unit] == (unit_busy_i[unit] || unit_wake_i[unit] ||
                                        idle_cycles <= {1'b0, last_hyst} || start_up))
    else $error("clock enable %0d is %0b against its rule", unit, clk_en_o[unit]);
  end

  // enables are defined out of reset, so an idle unit's clock is known to be off
  assert property (@(posedge clk_i) rst_ni |-> !$isunknown({clk_en_o, qacceptn_o, qdeny_o}));

  // a quiesced block holds its ports
  assert property (@(posedge clk_i) disable iff (!rst_ni) quiesced_o |-> tbu_hold_o);

  // a page request waiting or presented during the drain denies, and one presented while
  // quiesced raises QACTIVE in the same cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   state == STATE_DRAIN && (prq_valid_i || prq_pending_i) |=> state == STATE_DENIED);
  assert property (@(posedge clk_i) disable iff (!rst_ni) quiesced_o && prq_valid_i |-> qactive_o);

  // while stopped, QACTIVE is the OR of the wake inputs and the pending command flag, so no enable
  // count is left holding it high
  logic stopped_wake;

  assign stopped_wake = (|upstream_addr_valid_i) || prq_valid_i || apb_select_i || cmdq_pending_i;

  a_qactive_stopped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) quiesced_o |-> qactive_o == stopped_wake)
  else $error("qactive_o is %0b while stopped, its wake terms are %0b", qactive_o, stopped_wake);

  // quiesce seen while a page-table or directory walk and a command are in progress, and each
  // reason to deny
  cp_quiesce_walks_and_sync :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  state == STATE_RUN && !qreqn_sync && (unit_busy_i[GU_PTW] || unit_busy_i[GU_CTX]) &&
                  unit_busy_i[GU_CMDQ]);

  cp_quiesce_deny_stall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) state == STATE_DRAIN && (|tbu_stalled_i));

  cp_quiesce_deny_valid :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  state == STATE_DRAIN && (|upstream_addr_valid_i));

  cp_quiesce_deny_ring :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  state == STATE_DRAIN && drained && cmdq_pending_i);

endmodule
