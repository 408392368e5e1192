module lgn_regs_counters #(
    parameter int unsigned NUM_COUNTERS = 15,
    parameter int unsigned COUNTER_W = 32,
    // width of the increment of one cycle
    parameter int unsigned INC_W = 2
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic [NUM_COUNTERS-1:0][    INC_W-1:0] inc_i,
    input  logic [NUM_COUNTERS-1:0]                clear_i,
    output logic [NUM_COUNTERS-1:0][COUNTER_W-1:0] count_o
);

  logic [NUM_COUNTERS-1:0][COUNTER_W-1:0] count_q;

  // a clear in the same cycle as events wins, and the events of a cycle are added at once
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      for (int i = 0; i < NUM_COUNTERS; i++) begin
        if (clear_i[i]) begin
          count_q[i] <= '0;
        end else begin
          count_q[i] <= count_q[i] + COUNTER_W'(inc_i[i]);
        end
      end
    end
  end

  assign count_o = count_q;

endmodule
