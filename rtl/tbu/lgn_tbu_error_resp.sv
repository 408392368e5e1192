module lgn_tbu_error_resp
  import lgn_pkg::*;
  import lgn_tbu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // downstream read data and write responses
    input  logic                 dn_r_valid_i,
    output logic                 dn_r_ready_o,
    input  logic [     ID_W-1:0] dn_r_id_i,
    input  logic [UP_DATA_W-1:0] dn_r_data_i,
    input  logic [          1:0] dn_r_resp_i,
    input  logic                 dn_r_last_i,
    input  logic                 dn_b_valid_i,
    output logic                 dn_b_ready_o,
    input  logic [     ID_W-1:0] dn_b_id_i,
    input  logic [          1:0] dn_b_resp_i,

    // upstream
    output logic                 up_r_valid_o,
    input  logic                 up_r_ready_i,
    output logic [     ID_W-1:0] up_r_id_o,
    output logic [UP_DATA_W-1:0] up_r_data_o,
    output logic [          1:0] up_r_resp_o,
    output logic                 up_r_last_o,
    output logic                 up_r_user_o,
    output logic                 up_b_valid_o,
    input  logic                 up_b_ready_i,
    output logic [     ID_W-1:0] up_b_id_o,
    output logic [          1:0] up_b_resp_o,
    output logic                 up_b_user_o,

    // terminated transactions ready for their response
    input  logic             rd_err_valid_i,
    input  logic [ ID_W-1:0] rd_err_id_i,
    input  logic [LEN_W-1:0] rd_err_len_i,
    input  logic             rd_err_hint_i,
    output logic             rd_err_take_o,
    output logic             rd_err_sent_o,
    output logic [ ID_W-1:0] rd_err_sent_id_o,
    input  logic             wr_err_valid_i,
    input  logic [ ID_W-1:0] wr_err_id_i,
    input  logic             wr_err_hint_i,
    output logic             wr_err_take_o,

    // downstream completions
    output logic            r_last_o,
    output logic [ID_W-1:0] r_id_o,
    output logic            b_o,
    output logic [ID_W-1:0] b_id_o,

    output logic busy_o
);

  typedef struct packed {
    logic [ID_W-1:0]      id;
    logic [UP_DATA_W-1:0] data;
    logic [1:0]           resp;
    logic                 last;
    logic                 err;
    logic                 hint;
  } r_beat_t;

  typedef struct packed {
    logic [ID_W-1:0] id;
    logic [1:0]      resp;
    logic            hint;
  } b_beat_t;

  // read error bursts go in only between downstream bursts
  logic err_active_q;
  logic [ID_W-1:0] err_id_q;
  logic err_hint_q;
  logic [LEN_W-1:0] err_left_q;
  logic [2**ID_W-1:0] open_q;
  logic r_skid_ready;
  logic r_in_valid;
  r_beat_t r_in;
  r_beat_t r_out;
  logic dn_r_fire;

  // bursts of different IDs may interleave downstream, so every open one is tracked
  assign rd_err_take_o = rd_err_valid_i && !err_active_q && (open_q == '0);
  assign dn_r_ready_o = rst_ni && r_skid_ready && !err_active_q && !rd_err_take_o;
  assign dn_r_fire = dn_r_valid_i && dn_r_ready_o;

  always_comb begin
    if (err_active_q) begin
      r_in_valid = 1'b1;
      r_in.id = err_id_q;
      r_in.data = '0;
      r_in.resp = AXI_RESP_SLVERR;
      r_in.last = (err_left_q == '0);
      r_in.err = 1'b1;
      r_in.hint = err_hint_q;
    end else begin
      r_in_valid = dn_r_valid_i && !rd_err_take_o;
      r_in.id = dn_r_id_i;
      r_in.data = dn_r_data_i;
      r_in.resp = dn_r_resp_i;
      r_in.last = dn_r_last_i;
      r_in.err = 1'b0;
      r_in.hint = 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      err_active_q <= 1'b0;
      err_left_q <= '0;
      open_q <= '0;
    end else begin
      if (rd_err_take_o) begin
        err_active_q <= 1'b1;
        err_left_q   <= rd_err_len_i;
      end else if (err_active_q && r_skid_ready) begin
        err_left_q <= err_left_q - 1'b1;
        if (err_left_q == '0) begin
          err_active_q <= 1'b0;
        end
      end
      if (dn_r_fire) begin
        open_q[dn_r_id_i] <= !dn_r_last_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_err_take_o) begin
      err_id_q   <= rd_err_id_i;
      err_hint_q <= rd_err_hint_i;
    end
  end

  lgn_skid #(
      .T(r_beat_t)
  ) u_r_skid (
      .clk_i,
      .rst_ni,
      .in_valid_i (r_in_valid),
      .in_ready_o (r_skid_ready),
      .in_data_i  (r_in),
      .out_valid_o(up_r_valid_o),
      .out_ready_i(up_r_ready_i),
      .out_data_o (r_out)
  );

  assign up_r_id_o = r_out.id;
  assign up_r_data_o = r_out.data;
  assign up_r_resp_o = r_out.resp;
  assign up_r_last_o = r_out.last;
  assign up_r_user_o = r_out.hint;

  // the order table holds the terminated read until its last beat has gone upstream
  assign rd_err_sent_o = up_r_valid_o && up_r_ready_i && r_out.last && r_out.err;
  assign rd_err_sent_id_o = r_out.id;

  assign r_last_o = dn_r_fire && dn_r_last_i;
  assign r_id_o = dn_r_id_i;

  // write errors go ahead of downstream responses
  logic b_skid_ready;
  b_beat_t b_in;
  b_beat_t b_out;

  assign wr_err_take_o = wr_err_valid_i && b_skid_ready;
  assign dn_b_ready_o = rst_ni && b_skid_ready && !wr_err_valid_i;
  assign b_in.id = wr_err_valid_i ? wr_err_id_i : dn_b_id_i;
  assign b_in.resp = wr_err_valid_i ? AXI_RESP_SLVERR : dn_b_resp_i;
  assign b_in.hint = wr_err_valid_i && wr_err_hint_i;

  lgn_skid #(
      .T(b_beat_t)
  ) u_b_skid (
      .clk_i,
      .rst_ni,
      .in_valid_i (wr_err_valid_i || dn_b_valid_i),
      .in_ready_o (b_skid_ready),
      .in_data_i  (b_in),
      .out_valid_o(up_b_valid_o),
      .out_ready_i(up_b_ready_i),
      .out_data_o (b_out)
  );

  assign up_b_id_o = b_out.id;
  assign up_b_resp_o = b_out.resp;
  assign up_b_user_o = b_out.hint;

  assign b_o = dn_b_valid_i && dn_b_ready_o;
  assign b_id_o = dn_b_id_i;

  assign busy_o = err_active_q || up_r_valid_o || up_b_valid_o;

endmodule
