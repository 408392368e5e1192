module lgn_main_tlb_update
  import lgn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // events of the cycle: a 4 KiB or 2 MiB fill, and a second-probe hit
    input logic                       sticky_i,
    input logic       [CTX_IDX_W-1:0] sticky_idx_i,
    input page_size_e                 sticky_size_i,
    input logic                       predictor_i,
    input logic       [CTX_IDX_W-1:0] predictor_idx_i,
    input logic                       predictor_2m_i,

    lgn_flow_if.source pred_out
);

  pred_update_t update_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      update_q <= '0;
    end else begin
      update_q <= '0;
      if (sticky_i) begin
        update_q.sticky.valid <= 1'b1;
        update_q.sticky.idx <= sticky_idx_i;
        update_q.sticky.set_seen_4k <= (sticky_size_i == PAGE_4K);
        update_q.sticky.set_seen_2m <= (sticky_size_i == PAGE_2M);
      end
      if (predictor_i) begin
        update_q.predictor.valid <= 1'b1;
        update_q.predictor.idx <= predictor_idx_i;
        update_q.predictor.first_2m <= predictor_2m_i;
      end
    end
  end

  assign pred_out.valid = update_q.sticky.valid || update_q.predictor.valid;
  assign pred_out.data  = update_q;

endmodule
