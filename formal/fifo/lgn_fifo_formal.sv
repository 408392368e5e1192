module lgn_fifo_formal #(
    parameter int unsigned DEPTH = 4,
    parameter bit REGISTERED_HEAD = 1'b0
) (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       flush_i,
    input logic       push_i,
    input logic [7:0] push_data_i,
    input logic       pop_i,
    input logic       watch_i
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic               full;
  logic               empty;
  logic [        7:0] pop_data;
  logic [COUNT_W-1:0] count;

  lgn_fifo #(
      .DEPTH          (DEPTH),
      .T              (logic [7:0]),
      .REGISTERED_HEAD(REGISTERED_HEAD)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .push_i     (push_i),
      .push_data_i(push_data_i),
      .full_o     (full),
      .pop_i      (pop_i),
      .pop_data_o (pop_data),
      .empty_o    (empty),
      .count_o    (count)
  );

  // start in reset
  logic initialized = 1'b0;

  always_ff @(posedge clk_i) begin
    initialized <= initialized || !rst_ni;
  end

  assume property (@(posedge clk_i) initialized || !rst_ni);

  logic accepted_push;
  logic accepted_pop;

  assign accepted_push = push_i && !full;
  assign accepted_pop  = pop_i && !empty;

  // reference occupancy, one bit wider than the design's count
  logic [COUNT_W:0] occupancy;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      occupancy <= '0;
    end else begin
      occupancy <= occupancy + (COUNT_W + 1)'(accepted_push) - (COUNT_W + 1)'(accepted_pop);
    end
  end

  // one watched entry, chosen freely among the accepted pushes
  logic               tracking;
  logic [        7:0] tracked_data;
  logic [COUNT_W-1:0] ahead;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      tracking <= 1'b0;
      ahead <= '0;
      tracked_data <= '0;
    end else if (!tracking) begin
      if (accepted_push && watch_i) begin
        tracking <= 1'b1;
        tracked_data <= push_data_i;
        ahead <= count - COUNT_W'(accepted_pop);
      end
    end else if (accepted_pop) begin
      if (ahead == '0) begin
        tracking <= 1'b0;
      end else begin
        ahead <= ahead - 1'b1;
      end
    end
  end

  // count equals accepted pushes minus accepted pops
  a_count :
  assert property (@(posedge clk_i) !initialized || (COUNT_W + 1)'(count) == occupancy);

  a_bounds :
  assert property (@(posedge clk_i) !initialized ||
      (full == (occupancy == (COUNT_W + 1)'(DEPTH)) && empty == (occupancy == '0)));

  // the watched entry stays inside and leaves in push order with its data
  a_kept :
  assert property (@(posedge clk_i) !initialized || !tracking || ahead < count);

  a_order :
  assert property (@(posedge clk_i) !initialized || !tracking || ahead != '0 ||
      pop_data == tracked_data);

endmodule
