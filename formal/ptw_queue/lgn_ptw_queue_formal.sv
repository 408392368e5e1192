module lgn_ptw_queue_formal
  import lgn_pkg::*;
#(
    parameter int unsigned DEPTH = 2
) (
    input logic      clk_i,
    input logic      rst_ni,
    input logic      push_i,
    input walk_req_t push_data_i,
    input logic      inval_i,
    input logic      take_i,
    input logic      watch_i
);

  logic      head_valid;
  walk_req_t head;
  logic      head_take;
  logic      stale;
  logic      busy;

  assign head_take = take_i && head_valid;

  lgn_ptw_queue #(
      .WALK_QUEUE_DEPTH(DEPTH)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (push_i),
      .push_data_i (push_data_i),
      .inval_i     (inval_i),
      .head_valid_o(head_valid),
      .head_data_o (head),
      .head_take_i (head_take),
      .stale_o     (stale),
      .busy_o      (busy)
  );

  // start in reset
  logic initialized = 1'b0;

  always_ff @(posedge clk_i) begin
    initialized <= initialized || !rst_ni;
  end

  assume property (@(posedge clk_i) initialized || !rst_ni);

  // the walker never pushes into a full queue
  assume property (@(posedge clk_i) !push_i || int'(u_dut.count) < int'(DEPTH));

  // one request followed from its push until it is taken
  typedef enum logic [1:0] {
    W_NONE,
    W_QUEUED,
    W_TAKEN
  } watch_e;

  watch_e watch;
  logic   watch_stale;
  logic   pushed;
  logic   at_head;

  // the queue never reads the miss-buffer slot of a request, so its low bit marks the watched
  // request
  assign pushed  = push_i && watch_i && watch == W_NONE;
  assign at_head = head_valid && head.req.req.slot[0];

  assume property (@(posedge clk_i) !push_i || push_data_i.req.req.slot[0] == pushed);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      watch <= W_NONE;
      watch_stale <= 1'b0;
    end else begin
      if (pushed) begin
        watch <= W_QUEUED;
        watch_stale <= push_data_i.stale || inval_i;
      end else begin
        if (at_head && head_take) begin
          watch <= W_TAKEN;
        end
        if (inval_i) begin
          watch_stale <= 1'b1;
        end
      end
    end
  end

  // the request reaches the head only while queued, so it is taken once
  a_head_once :
  assert property (@(posedge clk_i) !initialized || !at_head || watch == W_QUEUED);

  a_kept :
  assert property (@(posedge clk_i) !initialized || watch != W_QUEUED || busy);

  // a request pushed stale or held at an invalidation is stale at the head and keeps stale_o high
  a_head_stale :
  assert property (@(posedge clk_i) !initialized || !at_head || !watch_stale || head.stale);

  a_stale_held :
  assert property (@(posedge clk_i) !initialized || watch != W_QUEUED || !watch_stale || stale);

endmodule
