module lgn_main_tlb_fill_queue
  import lgn_pkg::*;
  import lgn_main_tlb_pkg::*;
#(
    parameter int unsigned TLB_FILLQ_DEPTH = lgn_pkg::TLB_FILLQ_DEPTH,
    parameter type T = logic,
    parameter int unsigned SET_W = 1,
    parameter int unsigned COUNT_W = $clog2(TLB_FILLQ_DEPTH + 3)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // arriving fill, and whether a PIN waits on it
    input logic             arrive_i,
    input logic             pin_i,
    input T                 slot_i,
    input logic [SET_W-1:0] slot_set_i,

    // head, written into the array, and the set of the entry that takes its place
    input  logic               pop_i,
    input  logic               head_pin_i,
    output T                   head_o,
    output logic               empty_o,
    output logic [COUNT_W-1:0] count_o,
    output logic [  SET_W-1:0] next_set_o,

    // a PIN fill waits in the queue, and one arrived that found no room
    output logic pin_queued_o,
    output logic pin_lost_o
);

  logic pin_fill;
  logic push;

  assign pin_fill = pin_i;

  // a fill that finds every entry taken and none leaving is dropped, which costs only the walk of
  // the next miss; the fill of a PIN may take one entry more
  logic room;
  logic pin_room;

  assign room = (count_o < COUNT_W'(TLB_FILLQ_DEPTH)) ||
      (pop_i && (count_o == COUNT_W'(TLB_FILLQ_DEPTH)));
  assign pin_room = (count_o <= COUNT_W'(TLB_FILLQ_DEPTH)) || pop_i;
  assign push = arrive_i && (room || (pin_fill && pin_room));
  assign pin_lost_o = arrive_i && pin_fill && !push;

  // one PIN fill at a time, so a flag is enough to report the one that a flush drops
  logic pin_queued_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      pin_queued_q <= 1'b0;
    end else if (push && pin_fill) begin
      pin_queued_q <= 1'b1;
    end else if (pop_i && !empty_o && head_pin_i) begin
      pin_queued_q <= 1'b0;
    end
  end

  assign pin_queued_o = pin_queued_q;

  localparam int unsigned DEPTH = TLB_FILLQ_DEPTH + 2;
  localparam int unsigned PTR_W = $clog2(DEPTH);

  // Two spare slots: the PIN's entry, and a push in the cycle of a pop at that level, which the
  // common FIFO refuses while it is full. The head leaves a flop, because its set addresses the
  // SRAMs and the state rows in the cycle of the write.
  logic unused_full;

  lgn_fifo #(
      .DEPTH          (DEPTH),
      .T              (T),
      .REGISTERED_HEAD(1'b1)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .push_i     (push),
      .push_data_i(slot_i),
      .full_o     (unused_full),
      .pop_i      (pop_i),
      .pop_data_o (head_o),
      .empty_o    (empty_o),
      .count_o    (count_o)
  );

  // The sets of the queued fills are kept once more, with their own pointers, so that the set of
  // the entry behind the head comes from a register and the victim stage can read its state before
  // the grant of the cycle is known. Rows past DEPTH are never used and only keep every pointer
  // value inside the array.
  logic [SET_W-1:0] set_ring_q[2**PTR_W];
  logic [PTR_W-1:0] set_write_ptr_q;
  logic [PTR_W-1:0] behind_ptr_q;
  logic [PTR_W-1:0] behind_ptr_next;
  logic [SET_W-1:0] behind_set_q;
  logic set_push;
  logic set_pop;

  function automatic logic [PTR_W-1:0] ptr_step(input logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign set_push = push && (count_o != COUNT_W'(DEPTH));
  assign set_pop  = pop_i && !empty_o;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      set_write_ptr_q <= '0;
    end else if (set_push) begin
      set_write_ptr_q <= ptr_step(set_write_ptr_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (set_push) begin
      set_ring_q[set_write_ptr_q] <= slot_set_i;
    end
  end

  always_comb begin
    if (!rst_ni || flush_i) begin
      behind_ptr_next = PTR_W'(1);
    end else if (set_pop) begin
      behind_ptr_next = ptr_step(behind_ptr_q);
    end else begin
      behind_ptr_next = behind_ptr_q;
    end
  end

  always_ff @(posedge clk_i) begin
    behind_ptr_q <= behind_ptr_next;
    if (set_push && (set_write_ptr_q == behind_ptr_next)) begin
      behind_set_q <= slot_set_i;
    end else begin
      behind_set_q <= set_ring_q[behind_ptr_next];
    end
  end

  // with fewer than two queued, the next head can only be the fill that arrives now
  assign next_set_o = (count_o >= COUNT_W'(2)) ? behind_set_q : slot_set_i;

endmodule
