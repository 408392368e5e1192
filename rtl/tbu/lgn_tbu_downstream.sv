module lgn_tbu_downstream
  import lgn_pkg::*;
  import lgn_tbu_pkg::*;
#(
    parameter  int unsigned DS_OUTSTANDING = lgn_pkg::DS_OUTSTANDING,
    // derived: transaction table entries, their index, a count of them
    localparam int unsigned TBL_DEPTH      = DS_OUTSTANDING,
    localparam int unsigned TBL_IDX_W      = (TBL_DEPTH > 1) ? $clog2(TBL_DEPTH) : 1,
    localparam int unsigned TBL_COUNT_W    = $clog2(TBL_DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    lgn_axi_if.master dn,

    // address registers, AR (0) and AW (1)
    output logic   [      1:0] room_o,
    input  logic   [      1:0] load_i,
    input  logic   [      1:0] fast_i,
    input  dn_ax_t             table_ax_i [2],
    input  dn_ax_t             fast_ax_i  [2],
    // page of a fast load, one cycle after it
    input  logic   [PPN_W-1:0] fast_page_i[2],

    // upstream write data in AW order
    input  logic                 aw_fire_i,
    input  logic [TBL_IDX_W-1:0] aw_index_i,
    input  logic [UP_DATA_W-1:0] w_data_i,
    input  logic [UP_STRB_W-1:0] w_strb_i,
    input  logic                 w_last_i,
    input  logic                 w_valid_i,
    output logic                 w_ready_o,
    input  logic [TBL_DEPTH-1:0] issued_i,
    input  logic [TBL_DEPTH-1:0] term_i,
    output logic                 w_drop_done_o,
    output logic [TBL_IDX_W-1:0] w_drop_index_o,

    output logic busy_o
);

  typedef struct packed {
    logic [UP_DATA_W-1:0] data;
    logic [UP_STRB_W-1:0] strb;
    logic                 last;
  } w_beat_t;

  logic [1:0] valid_q;
  dn_ax_t table_ax_q[2];
  dn_ax_t fast_ax_q[2];
  logic [1:0] fast_q;
  logic [1:0] fast_new_q;
  dn_ax_t ax_out[2];
  logic [1:0] ready;

  assign ready  = {dn.aw_ready, dn.ar_ready};
  assign room_o = ~valid_q | ready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q <= '0;
      fast_new_q <= '0;
    end else begin
      for (int ch = 0; ch < 2; ch++) begin
        if (room_o[ch]) begin
          valid_q[ch] <= load_i[ch];
        end
        fast_new_q[ch] <= room_o[ch] && fast_i[ch];
      end
    end
  end

  // Both sources are taken whenever there is room and the late choice between them is
  // registered on its own, so that the hit at the upstream handshake only reaches one flop. The
  // page of a fast load is sent straight from the micro-TLB in the first cycle and kept after it.
  always_ff @(posedge clk_i) begin
    for (int ch = 0; ch < 2; ch++) begin
      if (room_o[ch]) begin
        table_ax_q[ch] <= table_ax_i[ch];
        fast_ax_q[ch]  <= fast_ax_i[ch];
        fast_q[ch]     <= fast_i[ch];
      end else if (fast_new_q[ch]) begin
        fast_ax_q[ch].addr[PA_W-1:PAGE_W] <= fast_page_i[ch];
      end
    end
  end

  always_comb begin
    for (int ch = 0; ch < 2; ch++) begin
      ax_out[ch] = table_ax_q[ch];
      if (fast_q[ch]) begin
        ax_out[ch] = fast_ax_q[ch];
        if (fast_new_q[ch]) begin
          ax_out[ch].addr[PA_W-1:PAGE_W] = fast_page_i[ch];
        end
      end
    end
  end

  // the upper bits exist only where the interface is wider than a physical address
  always_comb begin
    dn.ar_addr = '0;
    dn.aw_addr = '0;
    dn.ar_addr[PA_W-1:0] = ax_out[0].addr;
    dn.aw_addr[PA_W-1:0] = ax_out[1].addr;
  end

  assign dn.ar_valid  = valid_q[0];
  assign dn.ar_id     = ax_out[0].attr.id;
  assign dn.ar_len    = ax_out[0].attr.len;
  assign dn.ar_size   = ax_out[0].attr.size;
  assign dn.ar_burst  = ax_out[0].attr.burst;
  assign dn.ar_lock   = ax_out[0].attr.lock;
  assign dn.ar_cache  = ax_out[0].attr.cache;
  assign dn.ar_prot   = ax_out[0].attr.prot;
  assign dn.ar_qos    = ax_out[0].attr.qos;
  assign dn.ar_region = ax_out[0].attr.region;
  assign dn.ar_user   = ax_out[0].attr.user;

  assign dn.aw_valid  = valid_q[1];
  assign dn.aw_id     = ax_out[1].attr.id;
  assign dn.aw_len    = ax_out[1].attr.len;
  assign dn.aw_size   = ax_out[1].attr.size;
  assign dn.aw_burst  = ax_out[1].attr.burst;
  assign dn.aw_lock   = ax_out[1].attr.lock;
  assign dn.aw_cache  = ax_out[1].attr.cache;
  assign dn.aw_prot   = ax_out[1].attr.prot;
  assign dn.aw_qos    = ax_out[1].attr.qos;
  assign dn.aw_region = ax_out[1].attr.region;
  assign dn.aw_user   = ax_out[1].attr.user;
  assign dn.aw_atop   = ax_out[1].attr.atop;

  // writes in AW order: forward once issued, drop once terminated
  logic order_empty;
  logic order_full;
  logic [TBL_IDX_W-1:0] head;
  logic head_forward;
  logic head_drop;
  logic w_fire;
  logic skid_ready;
  logic [TBL_COUNT_W-1:0] order_count;
  logic unused_order;

  lgn_fifo #(
      .DEPTH(TBL_DEPTH),
      .T    (logic [TBL_IDX_W-1:0])
  ) u_aw_order (
      .clk_i,
      .rst_ni,
      .flush_i    (1'b0),
      .push_i     (aw_fire_i),
      .push_data_i(aw_index_i),
      .full_o     (order_full),
      .pop_i      (w_fire && w_last_i),
      .pop_data_o (head),
      .empty_o    (order_empty),
      .count_o    (order_count)
  );

  // the queue has a slot for every table entry
  assign unused_order = order_full ^ (^order_count);

  assign head_forward = !order_empty && issued_i[head];
  assign head_drop = !order_empty && term_i[head];
  assign w_ready_o = rst_ni && (head_forward ? skid_ready : head_drop);
  assign w_fire = w_valid_i && w_ready_o;
  assign w_drop_done_o = w_fire && w_last_i && head_drop;
  assign w_drop_index_o = head;

  w_beat_t w_in;
  w_beat_t w_out;
  assign w_in.data = w_data_i;
  assign w_in.strb = w_strb_i;
  assign w_in.last = w_last_i;

  lgn_skid #(
      .T(w_beat_t)
  ) u_w_skid (
      .clk_i,
      .rst_ni,
      .in_valid_i (w_valid_i && head_forward),
      .in_ready_o (skid_ready),
      .in_data_i  (w_in),
      .out_valid_o(dn.w_valid),
      .out_ready_i(dn.w_ready),
      .out_data_o (w_out)
  );

  assign dn.w_data = w_out.data;
  assign dn.w_strb = w_out.strb;
  assign dn.w_last = w_out.last;

  assign busy_o = (|valid_q) || !order_empty || dn.w_valid;

endmodule
