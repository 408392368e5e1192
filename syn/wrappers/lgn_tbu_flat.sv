module lgn_tbu_flat
  import lgn_pkg::*;
#(
    // layout sizes, the largest that keep the unit under 40,000 cells
    parameter int unsigned UTLB_ENTRIES   = 8,
    parameter int unsigned MB_DEPTH       = 8,
    parameter int unsigned DS_OUTSTANDING = 8
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
           lgn_axi_if.slave                     up,
    output logic              [       ID_W-1:0] dn_aw_id,
    output logic              [       PA_W-1:0] dn_aw_addr,
    output logic              [            7:0] dn_aw_len,
    output logic              [            2:0] dn_aw_size,
    output logic              [            1:0] dn_aw_burst,
    output logic                                dn_aw_lock,
    output logic              [            3:0] dn_aw_cache,
    output logic              [            2:0] dn_aw_prot,
    output logic              [            3:0] dn_aw_qos,
    output logic              [            3:0] dn_aw_region,
    output logic              [     USER_W-1:0] dn_aw_user,
    output logic              [            5:0] dn_aw_atop,
    output logic                                dn_aw_valid,
    input  logic                                dn_aw_ready,
    output logic              [  UP_DATA_W-1:0] dn_w_data,
    output logic              [UP_DATA_W/8-1:0] dn_w_strb,
    output logic                                dn_w_last,
    output logic                                dn_w_valid,
    input  logic                                dn_w_ready,
    input  logic              [       ID_W-1:0] dn_b_id,
    input  logic              [            1:0] dn_b_resp,
    input  logic                                dn_b_valid,
    output logic                                dn_b_ready,
    output logic              [       ID_W-1:0] dn_ar_id,
    output logic              [       PA_W-1:0] dn_ar_addr,
    output logic              [            7:0] dn_ar_len,
    output logic              [            2:0] dn_ar_size,
    output logic              [            1:0] dn_ar_burst,
    output logic                                dn_ar_lock,
    output logic              [            3:0] dn_ar_cache,
    output logic              [            2:0] dn_ar_prot,
    output logic              [            3:0] dn_ar_qos,
    output logic              [            3:0] dn_ar_region,
    output logic              [     USER_W-1:0] dn_ar_user,
    output logic                                dn_ar_valid,
    input  logic                                dn_ar_ready,
    input  logic              [       ID_W-1:0] dn_r_id,
    input  logic              [  UP_DATA_W-1:0] dn_r_data,
    input  logic              [            1:0] dn_r_resp,
    input  logic                                dn_r_last,
    input  logic                                dn_r_valid,
    output logic                                dn_r_ready,
           lgn_xreq_if.tbu                      xreq,
           lgn_tbu_ctl_if.tbu                   ctl
);

  lgn_axi_if #(
      .ADDR_W(PA_W),
      .DATA_W(UP_DATA_W),
      .ID_W  (ID_W),
      .USER_W(USER_W)
  ) dn ();

  assign dn_aw_id = dn.aw_id;
  assign dn_aw_addr = dn.aw_addr;
  assign dn_aw_len = dn.aw_len;
  assign dn_aw_size = dn.aw_size;
  assign dn_aw_burst = dn.aw_burst;
  assign dn_aw_lock = dn.aw_lock;
  assign dn_aw_cache = dn.aw_cache;
  assign dn_aw_prot = dn.aw_prot;
  assign dn_aw_qos = dn.aw_qos;
  assign dn_aw_region = dn.aw_region;
  assign dn_aw_user = dn.aw_user;
  assign dn_aw_atop = dn.aw_atop;
  assign dn_aw_valid = dn.aw_valid;
  assign dn.aw_ready = dn_aw_ready;
  assign dn_w_data = dn.w_data;
  assign dn_w_strb = dn.w_strb;
  assign dn_w_last = dn.w_last;
  assign dn_w_valid = dn.w_valid;
  assign dn.w_ready = dn_w_ready;
  assign dn.b_id = dn_b_id;
  assign dn.b_resp = dn_b_resp;
  assign dn.b_user = 1'b0;
  assign dn.b_valid = dn_b_valid;
  assign dn_b_ready = dn.b_ready;
  assign dn_ar_id = dn.ar_id;
  assign dn_ar_addr = dn.ar_addr;
  assign dn_ar_len = dn.ar_len;
  assign dn_ar_size = dn.ar_size;
  assign dn_ar_burst = dn.ar_burst;
  assign dn_ar_lock = dn.ar_lock;
  assign dn_ar_cache = dn.ar_cache;
  assign dn_ar_prot = dn.ar_prot;
  assign dn_ar_qos = dn.ar_qos;
  assign dn_ar_region = dn.ar_region;
  assign dn_ar_user = dn.ar_user;
  assign dn_ar_valid = dn.ar_valid;
  assign dn.ar_ready = dn_ar_ready;
  assign dn.r_id = dn_r_id;
  assign dn.r_data = dn_r_data;
  assign dn.r_resp = dn_r_resp;
  assign dn.r_user = 1'b0;
  assign dn.r_last = dn_r_last;
  assign dn.r_valid = dn_r_valid;
  assign dn_r_ready = dn.r_ready;

  lgn_tbu #(
      .UTLB_ENTRIES  (UTLB_ENTRIES),
      .MB_DEPTH      (MB_DEPTH),
      .DS_OUTSTANDING(DS_OUTSTANDING)
  ) u_unit (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .up    (up),
      .dn    (dn),
      .xreq  (xreq),
      .ctl   (ctl)
  );

endmodule
