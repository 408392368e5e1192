module lgn_prq_rsp_buf
  import lgn_pkg::*;
  import lgn_prq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic      auto_valid_i,
    input page_rsp_t auto_i,
    input logic      prgr_valid_i,
    input page_rsp_t prgr_i,

    output logic                        rsp_valid_o,
    output page_rsp_t                   rsp_o,
    input  logic                        rsp_ready_i,
    output logic      [RSP_COUNT_W-1:0] count_o
);

  page_rsp_t entry_q[PRQ_RSP_DEPTH];
  page_rsp_t entry_d[PRQ_RSP_DEPTH];
  logic [RSP_COUNT_W-1:0] count_q;
  logic [RSP_COUNT_W-1:0] count_d;
  logic valid_q;

  // pop, then the automatic answer, then the PRGR
  always_comb begin
    entry_d = entry_q;
    count_d = count_q;

    if (valid_q && rsp_ready_i) begin
      for (int i = 0; i < PRQ_RSP_DEPTH - 1; i++) begin
        entry_d[i] = entry_q[i+1];
      end
      count_d = count_d - 1'b1;
    end

    if (auto_valid_i && count_d < RSP_COUNT_W'(PRQ_RSP_DEPTH)) begin
      entry_d[RSP_PTR_W'(count_d)] = auto_i;
      count_d = count_d + 1'b1;
    end

    if (prgr_valid_i && count_d < RSP_COUNT_W'(PRQ_RSP_DEPTH)) begin
      entry_d[RSP_PTR_W'(count_d)] = prgr_i;
      count_d = count_d + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      count_q <= '0;
      valid_q <= 1'b0;
    end else begin
      count_q <= count_d;
      valid_q <= (count_d != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    entry_q <= entry_d;
  end

  assign rsp_valid_o = valid_q;
  assign rsp_o = entry_q[0];
  assign count_o = count_q;

endmodule
