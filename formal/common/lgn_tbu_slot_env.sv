module lgn_tbu_slot_env
  import lgn_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic          [1:0] late_match_i,
    input logic          [1:0] late_gnt_i,
    input logic          [1:0] late_match_slot_i,
    input logic          [1:0] late_gnt_slot_i,
    input logic                lookup_match_i,
    input logic                lookup_gnt_i,
    input logic                lookup_match_slot_i,
    input logic                lookup_gnt_slot_i,
    input logic                rsp_valid_i,
    input tbu_rsp_kind_e       rsp_kind_i,
    input logic                rsp_slot_i,
    input tbu_status_e         rsp_status_i,
    input logic                resume_term_i
);

  // Miss-buffer slots: a grant takes a free slot, a match names a busy one, and only a busy slot
  // is answered or resumed. A stall keeps the slot until its resume, which frees it when it
  // terminates.
  logic [1:0] slot_busy_q;
  logic [1:0] slot_busy_d;
  logic answer_any;
  assign answer_any = rsp_valid_i && (rsp_kind_i == TRSP_XLATE);

  always_comb begin
    slot_busy_d = slot_busy_q;
    if (answer_any && (rsp_status_i != TBU_STALL)) begin
      slot_busy_d[rsp_slot_i] = 1'b0;
    end
    if (resume_term_i) begin
      slot_busy_d[rsp_slot_i] = 1'b0;
    end
    for (int ch = 0; ch < 2; ch++) begin
      if (late_gnt_i[ch]) begin
        slot_busy_d[late_gnt_slot_i[ch]] = 1'b1;
      end
    end
    if (lookup_gnt_i) begin
      slot_busy_d[lookup_gnt_slot_i] = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      slot_busy_q <= '0;
    end else begin
      slot_busy_q <= slot_busy_d;
    end
  end

  assume property (@(posedge clk_i) !late_gnt_i[0] || !slot_busy_q[late_gnt_slot_i[0]]);
  assume property (@(posedge clk_i) !late_gnt_i[1] || !slot_busy_q[late_gnt_slot_i[1]]);
  assume property (@(posedge clk_i) !lookup_gnt_i || !slot_busy_q[lookup_gnt_slot_i]);
  assume property (@(posedge clk_i) !(late_gnt_i[0] && late_gnt_i[1]) ||
      late_gnt_slot_i[0] != late_gnt_slot_i[1]);
  assume property (@(posedge clk_i) !(late_gnt_i[0] && lookup_gnt_i) ||
      late_gnt_slot_i[0] != lookup_gnt_slot_i);
  assume property (@(posedge clk_i) !(late_gnt_i[1] && lookup_gnt_i) ||
      late_gnt_slot_i[1] != lookup_gnt_slot_i);
  assume property (@(posedge clk_i) !late_match_i[0] || slot_busy_q[late_match_slot_i[0]]);
  assume property (@(posedge clk_i) !late_match_i[1] || slot_busy_q[late_match_slot_i[1]]);
  assume property (@(posedge clk_i) !lookup_match_i || slot_busy_q[lookup_match_slot_i]);
  assume property (@(posedge clk_i) !answer_any || slot_busy_q[rsp_slot_i]);
  assume property (@(posedge clk_i) !resume_term_i ||
      (rsp_valid_i && rsp_kind_i == TRSP_RESUME && slot_busy_q[rsp_slot_i]));

endmodule
