module lgn_ptw_queue_chk
  import lgn_pkg::*;
#(
    parameter int unsigned WALK_QUEUE_DEPTH = lgn_pkg::WALK_QUEUE_DEPTH,
    parameter int unsigned COUNT_W          = $clog2(WALK_QUEUE_DEPTH + 1)
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               write,
    input logic               read,
    input logic               bypass,
    input logic [COUNT_W-1:0] count,
    input logic [COUNT_W-1:0] stale_count,
    input logic               head_valid,
    input logic               head_take
);

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // every request past the main TLB fits, so the queue can never be full on a push
  a_no_overflow :
  assert property (write |-> count < COUNT_W'(WALK_QUEUE_DEPTH));
  a_no_underflow :
  assert property (read |-> count != '0);
  a_one_port :
  assert property (!(write && read));
  a_stale_bounded :
  assert property (stale_count <= count);
  a_take_valid :
  assert property (head_take |-> head_valid);
  a_bypass_empty :
  assert property (bypass |-> count == '0);

endmodule
