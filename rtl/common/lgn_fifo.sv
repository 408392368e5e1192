module lgn_fifo #(
    parameter int unsigned DEPTH = 4,
    parameter type T = logic,
    parameter int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    parameter int unsigned COUNT_W = $clog2(DEPTH + 1),
    parameter bit REGISTERED_HEAD = 1'b0
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               flush_i,
    input  logic               push_i,
    input  T                   push_data_i,
    output logic               full_o,
    input  logic               pop_i,
    output T                   pop_data_o,
    output logic               empty_o,
    output logic [COUNT_W-1:0] count_o
);

  T mem[DEPTH];
  logic [PTR_W-1:0] read_ptr;
  logic [PTR_W-1:0] write_ptr;
  logic [COUNT_W-1:0] count;
  logic do_push;
  logic do_pop;

  assign do_push = push_i && !full_o;
  assign do_pop  = pop_i && !empty_o;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      read_ptr <= '0;
      write_ptr <= '0;
      count <= '0;
    end else begin
      if (do_push) begin
        write_ptr <= (write_ptr == PTR_W'(DEPTH - 1)) ? '0 : write_ptr + 1'b1;
      end
      if (do_pop) begin
        read_ptr <= (read_ptr == PTR_W'(DEPTH - 1)) ? '0 : read_ptr + 1'b1;
      end
      count <= count + COUNT_W'(do_push) - COUNT_W'(do_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (do_push) begin
      mem[write_ptr] <= push_data_i;
    end
  end

  // read rows past DEPTH repeat lower rows, so that no index leaves the array. The pointers
  // never reach them.
  T read_rows[2**PTR_W];

  for (genvar row = 0; row < 2 ** PTR_W; row++) begin : g_row
    localparam int unsigned SOURCE_ROW = (row < DEPTH) ? row : row - DEPTH;
    assign read_rows[row] = mem[SOURCE_ROW];
  end

  // A registered head is read a cycle ahead, at the pointer and with the push of the next cycle,
  // so that it always equals the row at the read pointer.
  if (REGISTERED_HEAD) begin : g_head_reg
    logic [PTR_W-1:0] read_next;
    T head_q;

    always_comb begin
      if (!rst_ni || flush_i) begin
        read_next = '0;
      end else if (do_pop) begin
        read_next = (read_ptr == PTR_W'(DEPTH - 1)) ? '0 : read_ptr + 1'b1;
      end else begin
        read_next = read_ptr;
      end
    end

    always_ff @(posedge clk_i) begin
      if (do_push && (write_ptr == read_next)) begin
        head_q <= push_data_i;
      end else begin
        head_q <= read_rows[read_next];
      end
    end

    assign pop_data_o = head_q;
  end else begin : g_head_direct
    assign pop_data_o = read_rows[read_ptr];
  end

  assign empty_o = (count == '0);
  assign full_o  = (count == COUNT_W'(DEPTH));
  assign count_o = count;

endmodule
