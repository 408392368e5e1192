module lgn_main_tlb_flat
  import lgn_pkg::*;
#(
    // layout sizes, the largest that keep the unit under 40,000 cells
    parameter int unsigned TLB_SETS        = 256,
    parameter int unsigned SP_ENTRIES      = 8,
    parameter int unsigned TLB_FILLQ_DEPTH = lgn_pkg::TLB_FILLQ_DEPTH
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  op_in_valid,
    output logic                  op_in_ready,
    input  pipe_op_t              op_in_data,
    output logic                  rsp_out_valid,
    input  logic                  rsp_out_ready,
    output crsp_t                 rsp_out_data,
    output logic                  walk_out_valid,
    output walk_req_t             walk_out_data,
    input  logic                  fill_in_valid,
    input  tlb_fill_t             fill_in_data,
    output logic                  pin_fill_valid,
    output pin_fill_t             pin_fill_data,
    output logic                  credit_out_valid,
    output credit_t               credit_out_data,
    output logic                  pred_out_valid,
    output pred_update_t          pred_out_data,
    output logic                  inval_out_valid,
    output inval_t                inval_out_data,
           lgn_sync_status_if.tlb sync,
           lgn_perf_if.tlb        perf,
    output logic                  busy_o
);

  lgn_stream_if #(.T(pipe_op_t)) op_in ();
  lgn_stream_if #(.T(crsp_t)) rsp_out ();
  lgn_flow_if #(.T(walk_req_t)) walk_out ();
  lgn_flow_if #(.T(tlb_fill_t)) fill_in ();
  lgn_flow_if #(.T(pin_fill_t)) pin_fill ();
  lgn_flow_if #(.T(credit_t)) credit_out ();
  lgn_flow_if #(.T(pred_update_t)) pred_out ();
  lgn_flow_if #(.T(inval_t)) inval_out ();

  assign op_in.valid = op_in_valid;
  assign op_in_ready = op_in.ready;
  assign op_in.data = op_in_data;
  assign rsp_out_valid = rsp_out.valid;
  assign rsp_out.ready = rsp_out_ready;
  assign rsp_out_data = rsp_out.data;
  assign walk_out_valid = walk_out.valid;
  assign walk_out_data = walk_out.data;
  assign fill_in.valid = fill_in_valid;
  assign fill_in.data = fill_in_data;
  assign pin_fill_valid = pin_fill.valid;
  assign pin_fill_data = pin_fill.data;
  assign credit_out_valid = credit_out.valid;
  assign credit_out_data = credit_out.data;
  assign pred_out_valid = pred_out.valid;
  assign pred_out_data = pred_out.data;
  assign inval_out_valid = inval_out.valid;
  assign inval_out_data = inval_out.data;

  lgn_main_tlb #(
      .TLB_SETS       (TLB_SETS),
      .SP_ENTRIES     (SP_ENTRIES),
      .TLB_FILLQ_DEPTH(TLB_FILLQ_DEPTH)
  ) u_unit (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .op_in     (op_in),
      .rsp_out   (rsp_out),
      .walk_out  (walk_out),
      .fill_in   (fill_in),
      .pin_fill  (pin_fill),
      .credit_out(credit_out),
      .pred_out  (pred_out),
      .inval_out (inval_out),
      .sync      (sync),
      .perf      (perf),
      .busy_o    (busy_o)
  );

endmodule
