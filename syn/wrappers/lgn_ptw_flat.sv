module lgn_ptw_flat
  import lgn_pkg::*;
#(
    // layout sizes, the largest that keep the unit under 40,000 cells
    parameter int unsigned WALK_SLOTS       = 4,
    parameter int unsigned WALK_QUEUE_DEPTH = lgn_pkg::WALK_QUEUE_DEPTH
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   walk_in_valid,
    input  walk_req_t              walk_in_data,
    output logic                   rsp_out_valid,
    input  logic                   rsp_out_ready,
    output crsp_t                  rsp_out_data,
    output logic                   fill_out_valid,
    output tlb_fill_t              fill_out_data,
    input  logic                   inval_in_valid,
    input  inval_t                 inval_in_data,
           lgn_wc_if.walker        wc,
           lgn_mem_rd_if.requester mem_rd,
           lgn_mem_wr_if.requester mem_wr,
           lgn_sync_status_if.ptw  sync,
           lgn_perf_if.ptw         perf,
    output logic                   busy_o
);

  lgn_flow_if #(.T(walk_req_t)) walk_in ();
  lgn_stream_if #(.T(crsp_t)) rsp_out ();
  lgn_flow_if #(.T(tlb_fill_t)) fill_out ();
  lgn_flow_if #(.T(inval_t)) inval_in ();

  assign walk_in.valid  = walk_in_valid;
  assign walk_in.data   = walk_in_data;
  assign rsp_out_valid  = rsp_out.valid;
  assign rsp_out.ready  = rsp_out_ready;
  assign rsp_out_data   = rsp_out.data;
  assign fill_out_valid = fill_out.valid;
  assign fill_out_data  = fill_out.data;
  assign inval_in.valid = inval_in_valid;
  assign inval_in.data  = inval_in_data;

  lgn_ptw #(
      .WALK_SLOTS      (WALK_SLOTS),
      .WALK_QUEUE_DEPTH(WALK_QUEUE_DEPTH)
  ) u_unit (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .walk_in (walk_in),
      .rsp_out (rsp_out),
      .fill_out(fill_out),
      .inval_in(inval_in),
      .wc      (wc),
      .mem_rd  (mem_rd),
      .mem_wr  (mem_wr),
      .sync    (sync),
      .perf    (perf),
      .busy_o  (busy_o)
  );

endmodule
