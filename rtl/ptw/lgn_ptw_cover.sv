module lgn_ptw_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic table_guest_fault,
    input logic update_error,
    input logic s1_misaligned,
    input logic s2_misaligned,
    input logic pin_on_demand
);

  // a stage-2 fault while translating a stage-1 table address
  cp_s2_fault_on_s1_table :
  cover property (@(posedge clk_i) disable iff (!rst_ni) table_guest_fault);

  // an error response ends an accessed/dirty update
  cp_update_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni) update_error);

  // a superpage leaf with PPN bits set below its size, as the first check that fails, per stage
  cp_s1_misaligned_superpage :
  cover property (@(posedge clk_i) disable iff (!rst_ni) s1_misaligned);

  cp_s2_misaligned_superpage :
  cover property (@(posedge clk_i) disable iff (!rst_ni) s2_misaligned);

  // a PIN joins a walk that a demand request started
  cp_pin_on_demand_walk :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pin_on_demand);

endmodule
