// Epoch counts of the transaction table: the current one-bit epoch, the bound transactions of
// each epoch until their last response, and whether the previous epoch is empty.
module lgn_tbu_order_epoch #(
    parameter int unsigned TBL_DEPTH   = lgn_pkg::DS_OUTSTANDING,
    localparam int unsigned TBL_COUNT_W = $clog2(TBL_DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                 flip_i,
    // issues from the table this cycle, and handshakes of this cycle
    input logic [          1:0] table_load_i,
    input logic [          1:0] new_fire_i,
    // issues straight from a handshake, from its registered lookup, and the handshake's epoch
    input logic [          1:0] late_fast_i,
    input logic                 late_epoch_i,
    // completions, and the epoch of every entry
    input logic [TBL_DEPTH-1:0] r_done_i,
    input logic [TBL_DEPTH-1:0] b_done_i,
    input logic [TBL_DEPTH-1:0] epoch_i,

    output logic epoch_o,
    output logic prev_empty_o
);

  // At most one read and one write complete in a cycle, the oldest of their ID. The issues of a
  // cycle are added in the next one and held apart in the pending counts until then; those
  // straight from the handshake are taken from the registered lookup, with the epoch of their
  // handshake, so that the hit reaches no count. Completions are registered per epoch and taken
  // off a cycle later, to keep the downstream response IDs off the counts and the empty flag. The
  // previous epoch then reads empty in the second cycle after its last response.
  logic current_epoch_q;
  logic [TBL_COUNT_W-1:0] count_q[2];
  logic prev_empty_q;
  logic [TBL_COUNT_W-1:0] count_d[2];
  logic epoch_d;
  logic [1:0] r_done_epoch;
  logic [1:0] b_done_epoch;
  logic [TBL_COUNT_W-1:0] count_left[2];
  logic [1:0] pending_q[2];
  logic [1:0] pending_d[2];
  logic [1:0] done_q[2];
  logic [1:0] done_d[2];
  logic prev_empty_d;
  always_comb begin
    epoch_d = current_epoch_q ^ flip_i;
    for (int e = 0; e < 2; e++) begin
      r_done_epoch[e] = |(r_done_i & (e[0] ? epoch_i : ~epoch_i));
      b_done_epoch[e] = |(b_done_i & (e[0] ? epoch_i : ~epoch_i));
      done_d[e] = 2'(r_done_epoch[e]) + 2'(b_done_epoch[e]);
      count_left[e] = count_q[e] + TBL_COUNT_W'(pending_q[e]) - TBL_COUNT_W'(done_q[e]);
      if (late_epoch_i == e[0]) begin
        count_left[e] = count_left[e] + TBL_COUNT_W'(late_fast_i[0]) +
            TBL_COUNT_W'(late_fast_i[1]);
      end
      count_d[e] = count_left[e];
      pending_d[e] = '0;
      if (current_epoch_q == e[0]) begin
        pending_d[e] = 2'(table_load_i[0]) + 2'(table_load_i[1]);
      end
    end

    // After a flip the previous epoch is the one that took this cycle's issues. An issue at a
    // handshake of this cycle is counted next cycle, so a handshake makes the answer wait a cycle.
    if (flip_i) begin
      prev_empty_d = (table_load_i == '0) && (new_fire_i == '0) &&
          (count_left[current_epoch_q] == '0);
    end else begin
      prev_empty_d = count_left[!current_epoch_q] == '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      current_epoch_q <= 1'b0;
      count_q[0] <= '0;
      count_q[1] <= '0;
      pending_q[0] <= '0;
      pending_q[1] <= '0;
      done_q[0] <= '0;
      done_q[1] <= '0;
      prev_empty_q <= 1'b1;
    end else begin
      current_epoch_q <= epoch_d;
      count_q[0] <= count_d[0];
      count_q[1] <= count_d[1];
      pending_q[0] <= pending_d[0];
      pending_q[1] <= pending_d[1];
      done_q[0] <= done_d[0];
      done_q[1] <= done_d[1];
      prev_empty_q <= prev_empty_d;
    end
  end

  assign epoch_o = current_epoch_q;
  assign prev_empty_o = prev_empty_q;

endmodule
