module lgn_cmdq_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic pin_from_fill,
    input logic pin_fill_first
);

  // a PIN completes from the main TLB's report of its fill
  cp_pin_from_fill :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pin_from_fill);

  // the report of the fill arrives before the walker's answer
  cp_pin_fill_first :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pin_fill_first);

endmodule
