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
    input logic                 cmdq_pending_i,
    input logic                 prq_pending_i,
    input logic                 prq_valid_i,
    input logic                 qactive_o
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

  // enables are defined out of reset, so an idle unit's clock is known to be off
  assert property (@(posedge clk_i) rst_ni |-> !$isunknown({clk_en_o, qacceptn_o, qdeny_o}));

  // a quiesced block holds its ports
  assert property (@(posedge clk_i) disable iff (!rst_ni) quiesced_o |-> tbu_hold_o);

  // a page request waiting or presented during the drain denies, and one presented while
  // quiesced raises QACTIVE in the same cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   state == STATE_DRAIN && (prq_valid_i || prq_pending_i) |=> state == STATE_DENIED);
  assert property (@(posedge clk_i) disable iff (!rst_ni) quiesced_o && prq_valid_i |-> qactive_o);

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
