module lgn_fifo_chk #(
    parameter int unsigned DEPTH   = 4,
    parameter int unsigned PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    parameter int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               flush_i,
    input logic               push_i,
    input logic               full_o,
    input logic               pop_i,
    input logic               empty_o,
    input logic [COUNT_W-1:0] count_o,
    input logic [  PTR_W-1:0] read_ptr,
    input logic [  PTR_W-1:0] write_ptr
);

  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> !full_o || flush_i)
  else $error("lgn_fifo: push while full");

  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> !empty_o || flush_i)
  else $error("lgn_fifo: pop while empty");

  assert property (@(posedge clk_i) disable iff (!rst_ni) count_o <= COUNT_W'(DEPTH));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(read_ptr) < DEPTH && 32'(write_ptr) < DEPTH)
  else $error("lgn_fifo: pointer past the last entry");

endmodule
