module lgn_tbu_order_reset_chk #(
    parameter int unsigned TBL_DEPTH = lgn_pkg::DS_OUTSTANDING
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic [TBL_DEPTH-1:0]                valid_q,
    input logic [TBL_DEPTH-1:0]                write_q,
    input logic [TBL_DEPTH-1:0]                epoch_q,
    input logic [TBL_DEPTH-1:0]                dropped_q,
    input logic [TBL_DEPTH-1:0][TBL_DEPTH-1:0] dep_id_q,
    input logic [TBL_DEPTH-1:0][TBL_DEPTH-1:0] dep_write_q,
    input logic                                current_epoch_q,
    input logic                                prev_empty_q
);

  // control state is defined out of reset, whatever the flops held before it
  assert property (@(posedge clk_i) rst_ni |-> !$isunknown(
      {valid_q, write_q, epoch_q, dropped_q, current_epoch_q, prev_empty_q}
  ));
  assert property (@(posedge clk_i) rst_ni |-> !$isunknown({dep_id_q, dep_write_q}));

endmodule
