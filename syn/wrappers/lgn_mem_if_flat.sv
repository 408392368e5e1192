module lgn_mem_if_flat
  import lgn_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
           lgn_mem_rd_if.server                    ptw_rd,
           lgn_mem_rd_if.server                    ctx_rd,
           lgn_mem_rd_if.server                    cmdq_rd,
           lgn_mem_wr_if.server                    ptw_wr,
           lgn_mem_wr_if.server                    cmdq_wr,
           lgn_mem_wr_if.server                    fltq_wr,
           lgn_mem_wr_if.server                    prq_wr,
    output logic                [    MEM_ID_W-1:0] mem_aw_id,
    output logic                [        PA_W-1:0] mem_aw_addr,
    output logic                [             7:0] mem_aw_len,
    output logic                [             2:0] mem_aw_size,
    output logic                [             1:0] mem_aw_burst,
    output logic                                   mem_aw_lock,
    output logic                [             3:0] mem_aw_cache,
    output logic                [             2:0] mem_aw_prot,
    output logic                [             3:0] mem_aw_qos,
    output logic                [             3:0] mem_aw_region,
    output logic                                   mem_aw_user,
    output logic                [             5:0] mem_aw_atop,
    output logic                                   mem_aw_valid,
    input  logic                                   mem_aw_ready,
    output logic                [  MEM_DATA_W-1:0] mem_w_data,
    output logic                [MEM_DATA_W/8-1:0] mem_w_strb,
    output logic                                   mem_w_last,
    output logic                                   mem_w_valid,
    input  logic                                   mem_w_ready,
    input  logic                [    MEM_ID_W-1:0] mem_b_id,
    input  logic                [             1:0] mem_b_resp,
    input  logic                                   mem_b_valid,
    output logic                                   mem_b_ready,
    output logic                [    MEM_ID_W-1:0] mem_ar_id,
    output logic                [        PA_W-1:0] mem_ar_addr,
    output logic                [             7:0] mem_ar_len,
    output logic                [             2:0] mem_ar_size,
    output logic                [             1:0] mem_ar_burst,
    output logic                                   mem_ar_lock,
    output logic                [             3:0] mem_ar_cache,
    output logic                [             2:0] mem_ar_prot,
    output logic                [             3:0] mem_ar_qos,
    output logic                [             3:0] mem_ar_region,
    output logic                                   mem_ar_user,
    output logic                                   mem_ar_valid,
    input  logic                                   mem_ar_ready,
    input  logic                [    MEM_ID_W-1:0] mem_r_id,
    input  logic                [  MEM_DATA_W-1:0] mem_r_data,
    input  logic                [             1:0] mem_r_resp,
    input  logic                                   mem_r_last,
    input  logic                                   mem_r_valid,
    output logic                                   mem_r_ready,
    output logic                                   busy_o
);

  lgn_axi_if #(
      .ADDR_W(PA_W),
      .DATA_W(MEM_DATA_W),
      .ID_W  (MEM_ID_W),
      .USER_W(1)
  ) mem ();

  assign mem_aw_id = mem.aw_id;
  assign mem_aw_addr = mem.aw_addr;
  assign mem_aw_len = mem.aw_len;
  assign mem_aw_size = mem.aw_size;
  assign mem_aw_burst = mem.aw_burst;
  assign mem_aw_lock = mem.aw_lock;
  assign mem_aw_cache = mem.aw_cache;
  assign mem_aw_prot = mem.aw_prot;
  assign mem_aw_qos = mem.aw_qos;
  assign mem_aw_region = mem.aw_region;
  assign mem_aw_user = mem.aw_user;
  assign mem_aw_atop = mem.aw_atop;
  assign mem_aw_valid = mem.aw_valid;
  assign mem.aw_ready = mem_aw_ready;
  assign mem_w_data = mem.w_data;
  assign mem_w_strb = mem.w_strb;
  assign mem_w_last = mem.w_last;
  assign mem_w_valid = mem.w_valid;
  assign mem.w_ready = mem_w_ready;
  assign mem.b_id = mem_b_id;
  assign mem.b_resp = mem_b_resp;
  assign mem.b_user = 1'b0;
  assign mem.b_valid = mem_b_valid;
  assign mem_b_ready = mem.b_ready;
  assign mem_ar_id = mem.ar_id;
  assign mem_ar_addr = mem.ar_addr;
  assign mem_ar_len = mem.ar_len;
  assign mem_ar_size = mem.ar_size;
  assign mem_ar_burst = mem.ar_burst;
  assign mem_ar_lock = mem.ar_lock;
  assign mem_ar_cache = mem.ar_cache;
  assign mem_ar_prot = mem.ar_prot;
  assign mem_ar_qos = mem.ar_qos;
  assign mem_ar_region = mem.ar_region;
  assign mem_ar_user = mem.ar_user;
  assign mem_ar_valid = mem.ar_valid;
  assign mem.ar_ready = mem_ar_ready;
  assign mem.r_id = mem_r_id;
  assign mem.r_data = mem_r_data;
  assign mem.r_resp = mem_r_resp;
  assign mem.r_user = 1'b0;
  assign mem.r_last = mem_r_last;
  assign mem.r_valid = mem_r_valid;
  assign mem_r_ready = mem.r_ready;

  lgn_mem_if u_unit (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .ptw_rd (ptw_rd),
      .ctx_rd (ctx_rd),
      .cmdq_rd(cmdq_rd),
      .ptw_wr (ptw_wr),
      .cmdq_wr(cmdq_wr),
      .fltq_wr(fltq_wr),
      .prq_wr (prq_wr),
      .mem    (mem),
      .busy_o (busy_o)
  );

endmodule
