module lgn_tbu_chk
  import lgn_pkg::*;
  import lgn_tbu_pkg::*;
#(
    parameter int unsigned DS_OUTSTANDING = lgn_pkg::DS_OUTSTANDING,
    localparam int unsigned TBL_DEPTH     = DS_OUTSTANDING,
    localparam int unsigned TBL_COUNT_W   = $clog2(TBL_DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // downstream address and data outputs
    input logic            dn_ar_valid,
    input logic            dn_ar_ready,
    input logic [PA_W-1:0] dn_ar_addr,
    input logic [ID_W-1:0] dn_ar_id,
    input logic            dn_aw_valid,
    input logic            dn_aw_ready,
    input logic [PA_W-1:0] dn_aw_addr,
    input logic [ID_W-1:0] dn_aw_id,
    input logic            dn_w_valid,
    input logic            dn_w_ready,
    input logic            dn_w_last,

    // upstream responses
    input logic            up_r_valid,
    input logic            up_r_ready,
    input logic [ID_W-1:0] up_r_id,
    input logic            up_r_last,
    input logic            up_b_valid,
    input logic            up_b_ready,
    input logic [ID_W-1:0] up_b_id,
    input logic [     1:0] up_b_resp,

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
  ))
  else $error("upstream R dropped or changed before ready");

  assert property (up_b_valid && !up_b_ready |=> up_b_valid && $stable(
      up_b_id
  ) && $stable(
      up_b_resp
  ))
  else $error("upstream B dropped or changed before ready");

  assert property (req_valid && !req_ready |=> req_valid && $stable(req))
  else $error("translation request dropped or changed before ready");

  // write order queue
  assert property (aw_order_push |-> !aw_order_full)
  else $error("AW order queue overflow");

  assert property (aw_order_pop |-> !aw_order_empty)
  else $error("AW order queue underflow");

  // invariants
  assert property ((epoch_count[0] <= TBL_COUNT_W'(TBL_DEPTH)) &&
                   (epoch_count[1] <= TBL_COUNT_W'(TBL_DEPTH)))
  else $error("epoch count above the table depth");

  assert property (($countones(table_valid) >= epoch_count[0] + epoch_count[1]))
  else $error("more bound transactions than table entries");

  assert property (idle |-> !stalled && (table_valid == '0) && !req_valid)
  else $error("idle with work held");

  assert property (rsp_valid && (rsp_kind == TRSP_XLATE) |-> !req_valid || (req.slot != rsp_slot))
  else $error("answer for a request not yet accepted");

endmodule
