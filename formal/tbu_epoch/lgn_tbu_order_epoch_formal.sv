module lgn_tbu_order_epoch_formal #(
    parameter int unsigned TBL_DEPTH = 4
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 flip_i,
    input logic [          1:0] table_load_i,
    input logic [          1:0] new_fire_i,
    input logic [          1:0] late_fast_i,
    input logic [TBL_DEPTH-1:0] r_done_i,
    input logic [TBL_DEPTH-1:0] b_done_i,
    input logic [TBL_DEPTH-1:0] epoch_i
);

  localparam int unsigned CNT_W = $clog2(TBL_DEPTH + 1) + 1;

  // start in reset
  logic initialized = 1'b0;

  always_ff @(posedge clk_i) begin
    initialized <= initialized || !rst_ni;
  end

  assume property (@(posedge clk_i) initialized || !rst_ni);

  logic epoch;
  logic prev_empty;
  logic late_epoch_q;
  logic [1:0] fire_q;

  lgn_tbu_order_epoch #(
      .TBL_DEPTH(TBL_DEPTH)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flip_i      (flip_i),
      .table_load_i(table_load_i),
      .new_fire_i  (new_fire_i),
      .late_fast_i (late_fast_i),
      .late_epoch_i(late_epoch_q),
      .r_done_i    (r_done_i),
      .b_done_i    (b_done_i),
      .epoch_i     (epoch_i),
      .epoch_o     (epoch),
      .prev_empty_o(prev_empty)
  );

  // Bound and not yet complete, per epoch: dispatches from the table in the current epoch, dispatches
  // straight from a handshake one cycle later in the epoch of the handshake, completions in the
  // epoch their entry took.
  logic [1:0][CNT_W-1:0] bound;
  logic [1:0][CNT_W-1:0] bound_d;
  logic [1:0][1:0] done;
  logic [1:0][1:0] done_q;
  logic [1:0][1:0] recent;

  always_comb begin
    for (int e = 0; e < 2; e++) begin
      done[e] = 2'(|(r_done_i & (e[0] ? epoch_i : ~epoch_i))) +
          2'(|(b_done_i & (e[0] ? epoch_i : ~epoch_i)));
      bound_d[e] = bound[e] - CNT_W'(done[e]);
      if (epoch == e[0]) begin
        bound_d[e] = bound_d[e] + CNT_W'(table_load_i[0]) + CNT_W'(table_load_i[1]);
      end
      if (late_epoch_q == e[0]) begin
        bound_d[e] = bound_d[e] + CNT_W'(late_fast_i[0]) + CNT_W'(late_fast_i[1]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      bound <= '0;
      done_q <= '0;
      recent <= '0;
      fire_q <= '0;
      late_epoch_q <= 1'b0;
    end else begin
      bound <= bound_d;
      done_q <= done;
      recent[epoch] <= 2'(table_load_i[0]) + 2'(table_load_i[1]);
      recent[!epoch] <= '0;
      fire_q <= new_fire_i;
      late_epoch_q <= epoch;
    end
  end

  // Events as the table gives them: a direct dispatch follows a handshake, at most one read and one
  // write complete in a cycle, each in an epoch with a transaction bound two cycles before or
  // earlier (the address handshake comes at least one cycle after the dispatch and the response
  // after that), and the table holds at most TBL_DEPTH transactions.
  assume property (@(posedge clk_i) (late_fast_i & ~fire_q) == '0);
  assume property (@(posedge clk_i) (r_done_i & (r_done_i - 1'b1)) == '0);
  assume property (@(posedge clk_i) (b_done_i & (b_done_i - 1'b1)) == '0);
  assume property (@(posedge clk_i) CNT_W'(done[0]) + CNT_W'(recent[0]) <= bound[0] &&
      CNT_W'(done[1]) + CNT_W'(recent[1]) <= bound[1]);
  assume property (@(posedge clk_i) bound_d[0] + bound_d[1] <= CNT_W'(TBL_DEPTH));

  // The previous epoch is reported empty exactly when none of its transactions is bound and
  // incomplete, none completed in the last cycle, and no handshake of the last cycle in it may
  // have gone downstream directly.
  a_prev_empty :
  assert property (@(posedge clk_i) !initialized ||
      prev_empty == (bound[!epoch] == '0 && done_q[!epoch] == '0 &&
                     !((fire_q != '0) && late_epoch_q != epoch)));

endmodule
