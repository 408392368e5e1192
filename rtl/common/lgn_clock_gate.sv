module lgn_clock_gate (
    input  logic clk_i,
    input  logic en_i,
    input  logic test_en_i,
    output logic clk_o
);

`ifdef LGN_ASAP7_CELLS
  ICGx1_ASAP7_75t_R u_cell (
      .GCLK(clk_o),
      .ENA (en_i),
      .SE  (test_en_i),
      .CLK (clk_i)
  );
`else
  // behavioural latch gate for simulation. clk_o stays a continuous assignment, because a
  // non-blocking one would clock the gated registers after those on clk_i have changed.
  logic en_latched;

  always_latch begin
    if (!clk_i) begin
      en_latched = en_i | test_en_i;
    end
  end

  assign clk_o = clk_i & en_latched;
`endif

endmodule
