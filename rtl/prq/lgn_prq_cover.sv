module lgn_prq_cover
  import lgn_pkg::*;
  import lgn_prq_pkg::*;
(
    input logic                                       clk_i,
    input logic                                       rst_ni,
    input logic                                       auto_outcome,
    input logic                                       record,
    input logic                                       ring_open,
    input logic                                       stopped,
    input logic                                       disabled,
    input prg_code_e                                  code,
    input logic                                       outcome,
    input logic                                       ring_accept,
    input logic                                       last,
    input logic                                       convert,
    input logic                                       prgr_refused,
    input logic      [NUM_PORTS-1:0]                  reserved,
    input logic      [NUM_PORTS-1:0][RSP_COUNT_W-1:0] rsp_count
);

  // automatic answers by cause
  cp_prq_auto_invalid :
  cover property (@(posedge clk_i) disable iff (!rst_ni) auto_outcome && code == PRG_INVALID);

  cp_prq_auto_failure_disabled :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      auto_outcome && record && code == PRG_FAILURE && disabled);

  cp_prq_auto_failure_werr :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      auto_outcome && record && code == PRG_FAILURE && stopped && !disabled);

  cp_prq_auto_success_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      auto_outcome && record && ring_open && code == PRG_SUCCESS);

  // queued records taken back
  cp_prq_convert_werr :
  cover property (@(posedge clk_i) disable iff (!rst_ni) convert && stopped && !disabled);

  cp_prq_convert_disable :
  cover property (@(posedge clk_i) disable iff (!rst_ni) convert && disabled);

  cp_prq_drop_not_last :
  cover property (@(posedge clk_i) disable iff (!rst_ni) outcome && !ring_accept && !last);

  cp_prq_prgr_refused :
  cover property (@(posedge clk_i) disable iff (!rst_ni) prgr_refused);

  // one entry used and one reserved, the whole buffer of a port
  logic [NUM_PORTS-1:0] port_booked;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_booked
    assign port_booked[p] = reserved[p] && (32'(rsp_count[p]) + 1 == PRQ_RSP_DEPTH);
  end

  cp_prq_port_booked :
  cover property (@(posedge clk_i) disable iff (!rst_ni) port_booked != '0);

endmodule
