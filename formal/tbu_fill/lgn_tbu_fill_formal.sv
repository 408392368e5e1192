module lgn_tbu_fill_formal
  import lgn_pkg::*;
#(
    parameter int unsigned UTLB_ENTRIES   = 4,
    parameter int unsigned MB_DEPTH       = 2,
    parameter int unsigned DS_OUTSTANDING = 4
) (
    input logic clk_i,
    input logic rst_ni
);

  // every input of the unit is left open, so the proof takes each as free
  lgn_axi_if #(
      .ADDR_W(VA_W),
      .DATA_W(UP_DATA_W),
      .ID_W  (ID_W),
      .USER_W(USER_W)
  ) up ();

  lgn_axi_if #(
      .ADDR_W(PA_W),
      .DATA_W(UP_DATA_W),
      .ID_W  (ID_W),
      .USER_W(USER_W)
  ) dn ();

  lgn_xreq_if xreq ();
  lgn_tbu_ctl_if ctl ();

  lgn_tbu #(
      .UTLB_ENTRIES  (UTLB_ENTRIES),
      .MB_DEPTH      (MB_DEPTH),
      .DS_OUTSTANDING(DS_OUTSTANDING)
  ) u_dut (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .up    (up),
      .dn    (dn),
      .xreq  (xreq),
      .ctl   (ctl)
  );

  // start in reset
  logic initialized = 1'b0;

  always_ff @(posedge clk_i) begin
    initialized <= initialized || !rst_ni;
  end

  assume property (@(posedge clk_i) initialized || !rst_ni);

  // a stale answer fills neither the micro-TLB nor a filter, which load from fills and hits only
  a_stale_no_fill :
  assert property (@(posedge clk_i) !initialized || !(xreq.rsp_valid &&
      xreq.rsp.kind == TRSP_XLATE && xreq.rsp.stale && u_dut.u_utlb.fill_valid_i));

endmodule
