module lgn_tbu_chk
  import lgn_pkg::*;
  import lgn_tbu_pkg::*;
#(
    parameter  int unsigned DS_OUTSTANDING = lgn_pkg::DS_OUTSTANDING,
    localparam int unsigned TBL_DEPTH      = DS_OUTSTANDING,
    localparam int unsigned TBL_COUNT_W    = $clog2(TBL_DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // downstream address and data outputs
    input logic             dn_ar_valid,
    input logic             dn_ar_ready,
    input logic [ PA_W-1:0] dn_ar_addr,
    input logic [ ID_W-1:0] dn_ar_id,
    input logic [LEN_W-1:0] dn_ar_len,
    input logic             dn_aw_valid,
    input logic             dn_aw_ready,
    input logic [ PA_W-1:0] dn_aw_addr,
    input logic [ ID_W-1:0] dn_aw_id,
    input logic             dn_w_valid,
    input logic             dn_w_ready,
    input logic             dn_w_last,

    // downstream responses
    input logic            dn_r_valid,
    input logic            dn_r_ready,
    input logic [ID_W-1:0] dn_r_id,
    input logic            dn_r_last,
    input logic            dn_b_valid,
    input logic            dn_b_ready,
    input logic [ID_W-1:0] dn_b_id,

    // upstream responses
    input logic            up_r_valid,
    input logic            up_r_ready,
    input logic [ID_W-1:0] up_r_id,
    input logic [     1:0] up_r_resp,
    input logic            up_r_last,
    input logic            up_r_user,
    input logic            up_b_valid,
    input logic            up_b_ready,
    input logic [ID_W-1:0] up_b_id,
    input logic [     1:0] up_b_resp,
    input logic            up_b_user,

    // local error responses: the R beat in the output register, and B entering its buffer
    input logic up_r_local,
    input logic b_in_valid,
    input logic b_in_ready,
    input logic b_in_local,

    // translation requests and answers
    input logic                         req_valid,
    input logic                         req_ready,
    input tbu_req_t                     req,
    input logic                         rsp_valid,
    input tbu_rsp_kind_e                rsp_kind,
    input logic          [MB_IDX_W-1:0] rsp_slot,

    // internal state
    input logic [TBL_COUNT_W-1:0] epoch_count   [2],
    input logic [  TBL_DEPTH-1:0] table_valid,
    input logic                   aw_order_full,
    input logic                   aw_order_empty,
    input logic                   aw_order_push,
    input logic                   aw_order_pop,
    input logic                   stalled,
    input logic                   idle
);

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // valid held until ready, payload stable
  assert property (dn_ar_valid && !dn_ar_ready |=> dn_ar_valid && $stable(
      dn_ar_addr
  ) && $stable(
      dn_ar_id
  ))
  else $error("downstream AR dropped or changed before ready");

  assert property (dn_aw_valid && !dn_aw_ready |=> dn_aw_valid && $stable(
      dn_aw_addr
  ) && $stable(
      dn_aw_id
  ))
  else $error("downstream AW dropped or changed before ready");

  assert property (dn_w_valid && !dn_w_ready |=> dn_w_valid && $stable(dn_w_last))
  else $error("downstream W dropped or changed before ready");

  assert property (up_r_valid && !up_r_ready |=> up_r_valid && $stable(
      up_r_id
  ) && $stable(
      up_r_last
  ) && $stable(
      up_r_user
  ))
  else $error("upstream R dropped or changed before ready");

  assert property (up_b_valid && !up_b_ready |=> up_b_valid && $stable(
      up_b_id
  ) && $stable(
      up_b_resp
  ) && $stable(
      up_b_user
  ))
  else $error("upstream B dropped or changed before ready");

  // page-request hint
  a_r_hint_local :
  assert property (up_r_valid && up_r_user |-> up_r_local && (up_r_resp == AXI_RESP_SLVERR))
  else $error("RUSER set on an R beat that is not a local error");

  // the beats of one local error burst leave back to back, so a burst is open from its first
  // beat to its last
  logic r_burst_open_q;
  logic r_burst_hint_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      r_burst_open_q <= 1'b0;
      r_burst_hint_q <= 1'b0;
    end else if (up_r_valid && up_r_ready && up_r_local) begin
      r_burst_open_q <= !up_r_last;
      r_burst_hint_q <= up_r_user;
    end
  end

  a_r_hint_burst :
  assert property (up_r_valid && r_burst_open_q |-> up_r_local && (up_r_user == r_burst_hint_q))
  else $error("RUSER changed inside a local error burst");

  // B responses in their buffer, oldest first, marked local or downstream
  logic b_local_queue[$];
  logic b_head_local;

  always_comb begin
    b_head_local = (b_local_queue.size() != 0) && b_local_queue[0];
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      b_local_queue.delete();
    end else begin
      if (up_b_valid && up_b_ready && (b_local_queue.size() != 0)) begin
        void'(b_local_queue.pop_front());
      end
      if (b_in_valid && b_in_ready) begin
        b_local_queue.push_back(b_in_local);
      end
    end
  end

  a_b_hint_local :
  assert property (up_b_valid && up_b_user |-> b_head_local && (up_b_resp == AXI_RESP_SLVERR))
  else $error("BUSER set on a B that is not a local error");

  assert property (req_valid && !req_ready |=> req_valid && $stable(req))
  else $error("translation request dropped or changed before ready");

  // write order queue
  assert property (aw_order_push |-> !aw_order_full)
  else $error("AW order queue overflow");

  assert property (aw_order_pop |-> !aw_order_empty)
  else $error("AW order queue underflow");

  // downstream transactions in flight, counted from the port
  localparam int unsigned FLIGHT_W = TBL_COUNT_W + 1;
  logic [FLIGHT_W-1:0] in_flight;
  logic [FLIGHT_W-1:0] flight_up;
  logic [FLIGHT_W-1:0] flight_down;
  assign flight_up = FLIGHT_W'(dn_ar_valid && dn_ar_ready) + FLIGHT_W'(dn_aw_valid && dn_aw_ready);
  assign flight_down = FLIGHT_W'(dn_r_valid && dn_r_ready && dn_r_last) +
      FLIGHT_W'(dn_b_valid && dn_b_ready);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      in_flight <= '0;
    end else begin
      in_flight <= in_flight + flight_up - flight_down;
    end
  end

  assert property (in_flight <= FLIGHT_W'(DS_OUTSTANDING))
  else $error("more downstream transactions in flight than the port's limit");

  // invariants
  assert property ((epoch_count[0] <= TBL_COUNT_W'(TBL_DEPTH)) &&
                   (epoch_count[1] <= TBL_COUNT_W'(TBL_DEPTH)))
  else $error("epoch count above the table depth");

  // the counts take a completion off one cycle after its entry is freed
  assert property (($countones($past(table_valid)) >= epoch_count[0] + epoch_count[1]))
  else $error("more bound transactions than table entries of the last cycle");

  assert property (idle |-> !stalled && (table_valid == '0) && !req_valid)
  else $error("idle with work held");

  assert property (rsp_valid && (rsp_kind == TRSP_XLATE) |-> !req_valid || (req.slot != rsp_slot))
  else $error("answer for a request not yet accepted");

  // Downstream slave rules of AXI4, which the order proof assumes. A write is answerable once
  // both its AW and its last W beat are taken, and W bursts may run ahead of their AW.
  typedef struct {
    logic [ID_W-1:0]  id;
    logic [LEN_W-1:0] len;
  } dn_read_t;

  dn_read_t dn_reads[$];
  logic [ID_W-1:0] dn_w_waiting[$];
  logic [ID_W-1:0] dn_b_owed[$];
  int unsigned dn_w_early;
  int unsigned dn_r_beats[2**ID_W];

  logic dn_r_fire;
  logic dn_r_open;
  logic dn_r_last_ok;
  logic dn_b_open;
  int dn_r_index;
  int dn_b_index;

  assign dn_r_fire = dn_r_valid && dn_r_ready;

  always_comb begin
    dn_r_index = -1;
    for (int k = dn_reads.size() - 1; k >= 0; k--) begin
      if (dn_reads[k].id == dn_r_id) begin
        dn_r_index = k;
      end
    end
    dn_r_open = dn_r_index >= 0;
    dn_r_last_ok = dn_r_open &&
        (dn_r_last == (dn_r_beats[dn_r_id] == int'(dn_reads[dn_r_index].len)));
    dn_b_index = -1;
    for (int k = dn_b_owed.size() - 1; k >= 0; k--) begin
      if (dn_b_owed[k] == dn_b_id) begin
        dn_b_index = k;
      end
    end
    dn_b_open = dn_b_index >= 0;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      dn_reads.delete();
      dn_w_waiting.delete();
      dn_b_owed.delete();
      dn_w_early <= 0;
      for (int id = 0; id < 2 ** ID_W; id++) begin
        dn_r_beats[id] <= 0;
      end
    end else begin
      automatic int unsigned w_early = dn_w_early;

      // read bursts
      if (dn_r_fire && dn_r_open) begin
        dn_r_beats[dn_r_id] <= dn_r_last ? 0 : dn_r_beats[dn_r_id] + 1;
        if (dn_r_last) begin
          dn_reads.delete(dn_r_index);
        end
      end
      if (dn_ar_valid && dn_ar_ready) begin
        dn_reads.push_back('{dn_ar_id, dn_ar_len});
      end

      // writes: pair each AW with its W burst in order
      if (dn_b_valid && dn_b_ready && dn_b_open) begin
        dn_b_owed.delete(dn_b_index);
      end
      if (dn_aw_valid && dn_aw_ready) begin
        if (w_early != 0) begin
          w_early--;
          dn_b_owed.push_back(dn_aw_id);
        end else begin
          dn_w_waiting.push_back(dn_aw_id);
        end
      end
      if (dn_w_valid && dn_w_ready && dn_w_last) begin
        if (dn_w_waiting.size() != 0) begin
          dn_b_owed.push_back(dn_w_waiting.pop_front());
        end else begin
          w_early++;
        end
      end
      dn_w_early <= w_early;
    end
  end

  a_dn_r_open :
  assert property (dn_r_valid |-> dn_r_open)
  else $error("downstream R for ID %0h with no read open", dn_r_id);

  a_dn_r_last :
  assert property (dn_r_valid && dn_r_open |-> dn_r_last_ok)
  else $error("downstream RLAST of ID %0h not on the last beat of its burst", dn_r_id);

  a_dn_b_open :
  assert property (dn_b_valid |-> dn_b_open)
  else $error("downstream B for ID %0h with no write whose AW and last W beat were taken", dn_b_id);

endmodule
