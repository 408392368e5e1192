module lgn_iommu #(
    parameter int unsigned ID_WIDTH         = 8,
    parameter int unsigned UTLB_ENTRIES     = lgn_pkg::UTLB_ENTRIES,
    parameter int unsigned MB_DEPTH         = lgn_pkg::MB_DEPTH,
    parameter int unsigned DS_OUTSTANDING   = lgn_pkg::DS_OUTSTANDING,
    parameter int unsigned CTX_ENTRIES      = lgn_pkg::CTX_ENTRIES,
    parameter int unsigned CTX_MB_DEPTH     = lgn_pkg::CTX_MB_DEPTH,
    parameter int unsigned TLB_SETS         = lgn_pkg::TLB_SETS,
    parameter int unsigned SP_ENTRIES       = lgn_pkg::SP_ENTRIES,
    parameter int unsigned TLB_FILLQ_DEPTH  = lgn_pkg::TLB_FILLQ_DEPTH,
    parameter int unsigned WC_ENTRIES       = lgn_pkg::WC_ENTRIES,
    parameter int unsigned WALK_SLOTS       = lgn_pkg::WALK_SLOTS,
    parameter int unsigned WALK_QUEUE_DEPTH = lgn_pkg::NUM_PORTS * MB_DEPTH + lgn_pkg::CMDQ_CREDITS
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [ID_WIDTH-1:0] s0_axi_awid,
    input logic [63:0] s0_axi_awaddr,
    input logic [7:0] s0_axi_awlen,
    input logic [2:0] s0_axi_awsize,
    input logic [1:0] s0_axi_awburst,
    input logic s0_axi_awlock,
    input logic [3:0] s0_axi_awcache,
    input logic [2:0] s0_axi_awprot,
    input logic [3:0] s0_axi_awqos,
    input logic [3:0] s0_axi_awregion,
    input logic [35:0] s0_axi_awuser,
    input logic s0_axi_awvalid,
    output logic s0_axi_awready,
    input logic [127:0] s0_axi_wdata,
    input logic [15:0] s0_axi_wstrb,
    input logic s0_axi_wlast,
    input logic s0_axi_wvalid,
    output logic s0_axi_wready,
    output logic [ID_WIDTH-1:0] s0_axi_bid,
    output logic [1:0] s0_axi_bresp,
    output logic s0_axi_buser,
    output logic s0_axi_bvalid,
    input logic s0_axi_bready,
    input logic [ID_WIDTH-1:0] s0_axi_arid,
    input logic [63:0] s0_axi_araddr,
    input logic [7:0] s0_axi_arlen,
    input logic [2:0] s0_axi_arsize,
    input logic [1:0] s0_axi_arburst,
    input logic s0_axi_arlock,
    input logic [3:0] s0_axi_arcache,
    input logic [2:0] s0_axi_arprot,
    input logic [3:0] s0_axi_arqos,
    input logic [3:0] s0_axi_arregion,
    input logic [35:0] s0_axi_aruser,
    input logic s0_axi_arvalid,
    output logic s0_axi_arready,
    output logic [ID_WIDTH-1:0] s0_axi_rid,
    output logic [127:0] s0_axi_rdata,
    output logic [1:0] s0_axi_rresp,
    output logic s0_axi_ruser,
    output logic s0_axi_rlast,
    output logic s0_axi_rvalid,
    input logic s0_axi_rready,
    input logic [ID_WIDTH-1:0] s1_axi_awid,
    input logic [63:0] s1_axi_awaddr,
    input logic [7:0] s1_axi_awlen,
    input logic [2:0] s1_axi_awsize,
    input logic [1:0] s1_axi_awburst,
    input logic s1_axi_awlock,
    input logic [3:0] s1_axi_awcache,
    input logic [2:0] s1_axi_awprot,
    input logic [3:0] s1_axi_awqos,
    input logic [3:0] s1_axi_awregion,
    input logic [35:0] s1_axi_awuser,
    input logic s1_axi_awvalid,
    output logic s1_axi_awready,
    input logic [127:0] s1_axi_wdata,
    input logic [15:0] s1_axi_wstrb,
    input logic s1_axi_wlast,
    input logic s1_axi_wvalid,
    output logic s1_axi_wready,
    output logic [ID_WIDTH-1:0] s1_axi_bid,
    output logic [1:0] s1_axi_bresp,
    output logic s1_axi_buser,
    output logic s1_axi_bvalid,
    input logic s1_axi_bready,
    input logic [ID_WIDTH-1:0] s1_axi_arid,
    input logic [63:0] s1_axi_araddr,
    input logic [7:0] s1_axi_arlen,
    input logic [2:0] s1_axi_arsize,
    input logic [1:0] s1_axi_arburst,
    input logic s1_axi_arlock,
    input logic [3:0] s1_axi_arcache,
    input logic [2:0] s1_axi_arprot,
    input logic [3:0] s1_axi_arqos,
    input logic [3:0] s1_axi_arregion,
    input logic [35:0] s1_axi_aruser,
    input logic s1_axi_arvalid,
    output logic s1_axi_arready,
    output logic [ID_WIDTH-1:0] s1_axi_rid,
    output logic [127:0] s1_axi_rdata,
    output logic [1:0] s1_axi_rresp,
    output logic s1_axi_ruser,
    output logic s1_axi_rlast,
    output logic s1_axi_rvalid,
    input logic s1_axi_rready,
    input logic [ID_WIDTH-1:0] s2_axi_awid,
    input logic [63:0] s2_axi_awaddr,
    input logic [7:0] s2_axi_awlen,
    input logic [2:0] s2_axi_awsize,
    input logic [1:0] s2_axi_awburst,
    input logic s2_axi_awlock,
    input logic [3:0] s2_axi_awcache,
    input logic [2:0] s2_axi_awprot,
    input logic [3:0] s2_axi_awqos,
    input logic [3:0] s2_axi_awregion,
    input logic [35:0] s2_axi_awuser,
    input logic s2_axi_awvalid,
    output logic s2_axi_awready,
    input logic [127:0] s2_axi_wdata,
    input logic [15:0] s2_axi_wstrb,
    input logic s2_axi_wlast,
    input logic s2_axi_wvalid,
    output logic s2_axi_wready,
    output logic [ID_WIDTH-1:0] s2_axi_bid,
    output logic [1:0] s2_axi_bresp,
    output logic s2_axi_buser,
    output logic s2_axi_bvalid,
    input logic s2_axi_bready,
    input logic [ID_WIDTH-1:0] s2_axi_arid,
    input logic [63:0] s2_axi_araddr,
    input logic [7:0] s2_axi_arlen,
    input logic [2:0] s2_axi_arsize,
    input logic [1:0] s2_axi_arburst,
    input logic s2_axi_arlock,
    input logic [3:0] s2_axi_arcache,
    input logic [2:0] s2_axi_arprot,
    input logic [3:0] s2_axi_arqos,
    input logic [3:0] s2_axi_arregion,
    input logic [35:0] s2_axi_aruser,
    input logic s2_axi_arvalid,
    output logic s2_axi_arready,
    output logic [ID_WIDTH-1:0] s2_axi_rid,
    output logic [127:0] s2_axi_rdata,
    output logic [1:0] s2_axi_rresp,
    output logic s2_axi_ruser,
    output logic s2_axi_rlast,
    output logic s2_axi_rvalid,
    input logic s2_axi_rready,
    input logic [ID_WIDTH-1:0] s3_axi_awid,
    input logic [63:0] s3_axi_awaddr,
    input logic [7:0] s3_axi_awlen,
    input logic [2:0] s3_axi_awsize,
    input logic [1:0] s3_axi_awburst,
    input logic s3_axi_awlock,
    input logic [3:0] s3_axi_awcache,
    input logic [2:0] s3_axi_awprot,
    input logic [3:0] s3_axi_awqos,
    input logic [3:0] s3_axi_awregion,
    input logic [35:0] s3_axi_awuser,
    input logic s3_axi_awvalid,
    output logic s3_axi_awready,
    input logic [127:0] s3_axi_wdata,
    input logic [15:0] s3_axi_wstrb,
    input logic s3_axi_wlast,
    input logic s3_axi_wvalid,
    output logic s3_axi_wready,
    output logic [ID_WIDTH-1:0] s3_axi_bid,
    output logic [1:0] s3_axi_bresp,
    output logic s3_axi_buser,
    output logic s3_axi_bvalid,
    input logic s3_axi_bready,
    input logic [ID_WIDTH-1:0] s3_axi_arid,
    input logic [63:0] s3_axi_araddr,
    input logic [7:0] s3_axi_arlen,
    input logic [2:0] s3_axi_arsize,
    input logic [1:0] s3_axi_arburst,
    input logic s3_axi_arlock,
    input logic [3:0] s3_axi_arcache,
    input logic [2:0] s3_axi_arprot,
    input logic [3:0] s3_axi_arqos,
    input logic [3:0] s3_axi_arregion,
    input logic [35:0] s3_axi_aruser,
    input logic s3_axi_arvalid,
    output logic s3_axi_arready,
    output logic [ID_WIDTH-1:0] s3_axi_rid,
    output logic [127:0] s3_axi_rdata,
    output logic [1:0] s3_axi_rresp,
    output logic s3_axi_ruser,
    output logic s3_axi_rlast,
    output logic s3_axi_rvalid,
    input logic s3_axi_rready,
    output logic [ID_WIDTH-1:0] m0_axi_awid,
    output logic [47:0] m0_axi_awaddr,
    output logic [7:0] m0_axi_awlen,
    output logic [2:0] m0_axi_awsize,
    output logic [1:0] m0_axi_awburst,
    output logic m0_axi_awlock,
    output logic [3:0] m0_axi_awcache,
    output logic [2:0] m0_axi_awprot,
    output logic [3:0] m0_axi_awqos,
    output logic [3:0] m0_axi_awregion,
    output logic [35:0] m0_axi_awuser,
    output logic m0_axi_awvalid,
    input logic m0_axi_awready,
    output logic [127:0] m0_axi_wdata,
    output logic [15:0] m0_axi_wstrb,
    output logic m0_axi_wlast,
    output logic m0_axi_wvalid,
    input logic m0_axi_wready,
    input logic [ID_WIDTH-1:0] m0_axi_bid,
    input logic [1:0] m0_axi_bresp,
    input logic m0_axi_bvalid,
    output logic m0_axi_bready,
    output logic [ID_WIDTH-1:0] m0_axi_arid,
    output logic [47:0] m0_axi_araddr,
    output logic [7:0] m0_axi_arlen,
    output logic [2:0] m0_axi_arsize,
    output logic [1:0] m0_axi_arburst,
    output logic m0_axi_arlock,
    output logic [3:0] m0_axi_arcache,
    output logic [2:0] m0_axi_arprot,
    output logic [3:0] m0_axi_arqos,
    output logic [3:0] m0_axi_arregion,
    output logic [35:0] m0_axi_aruser,
    output logic m0_axi_arvalid,
    input logic m0_axi_arready,
    input logic [ID_WIDTH-1:0] m0_axi_rid,
    input logic [127:0] m0_axi_rdata,
    input logic [1:0] m0_axi_rresp,
    input logic m0_axi_rlast,
    input logic m0_axi_rvalid,
    output logic m0_axi_rready,
    output logic [ID_WIDTH-1:0] m1_axi_awid,
    output logic [47:0] m1_axi_awaddr,
    output logic [7:0] m1_axi_awlen,
    output logic [2:0] m1_axi_awsize,
    output logic [1:0] m1_axi_awburst,
    output logic m1_axi_awlock,
    output logic [3:0] m1_axi_awcache,
    output logic [2:0] m1_axi_awprot,
    output logic [3:0] m1_axi_awqos,
    output logic [3:0] m1_axi_awregion,
    output logic [35:0] m1_axi_awuser,
    output logic m1_axi_awvalid,
    input logic m1_axi_awready,
    output logic [127:0] m1_axi_wdata,
    output logic [15:0] m1_axi_wstrb,
    output logic m1_axi_wlast,
    output logic m1_axi_wvalid,
    input logic m1_axi_wready,
    input logic [ID_WIDTH-1:0] m1_axi_bid,
    input logic [1:0] m1_axi_bresp,
    input logic m1_axi_bvalid,
    output logic m1_axi_bready,
    output logic [ID_WIDTH-1:0] m1_axi_arid,
    output logic [47:0] m1_axi_araddr,
    output logic [7:0] m1_axi_arlen,
    output logic [2:0] m1_axi_arsize,
    output logic [1:0] m1_axi_arburst,
    output logic m1_axi_arlock,
    output logic [3:0] m1_axi_arcache,
    output logic [2:0] m1_axi_arprot,
    output logic [3:0] m1_axi_arqos,
    output logic [3:0] m1_axi_arregion,
    output logic [35:0] m1_axi_aruser,
    output logic m1_axi_arvalid,
    input logic m1_axi_arready,
    input logic [ID_WIDTH-1:0] m1_axi_rid,
    input logic [127:0] m1_axi_rdata,
    input logic [1:0] m1_axi_rresp,
    input logic m1_axi_rlast,
    input logic m1_axi_rvalid,
    output logic m1_axi_rready,
    output logic [ID_WIDTH-1:0] m2_axi_awid,
    output logic [47:0] m2_axi_awaddr,
    output logic [7:0] m2_axi_awlen,
    output logic [2:0] m2_axi_awsize,
    output logic [1:0] m2_axi_awburst,
    output logic m2_axi_awlock,
    output logic [3:0] m2_axi_awcache,
    output logic [2:0] m2_axi_awprot,
    output logic [3:0] m2_axi_awqos,
    output logic [3:0] m2_axi_awregion,
    output logic [35:0] m2_axi_awuser,
    output logic m2_axi_awvalid,
    input logic m2_axi_awready,
    output logic [127:0] m2_axi_wdata,
    output logic [15:0] m2_axi_wstrb,
    output logic m2_axi_wlast,
    output logic m2_axi_wvalid,
    input logic m2_axi_wready,
    input logic [ID_WIDTH-1:0] m2_axi_bid,
    input logic [1:0] m2_axi_bresp,
    input logic m2_axi_bvalid,
    output logic m2_axi_bready,
    output logic [ID_WIDTH-1:0] m2_axi_arid,
    output logic [47:0] m2_axi_araddr,
    output logic [7:0] m2_axi_arlen,
    output logic [2:0] m2_axi_arsize,
    output logic [1:0] m2_axi_arburst,
    output logic m2_axi_arlock,
    output logic [3:0] m2_axi_arcache,
    output logic [2:0] m2_axi_arprot,
    output logic [3:0] m2_axi_arqos,
    output logic [3:0] m2_axi_arregion,
    output logic [35:0] m2_axi_aruser,
    output logic m2_axi_arvalid,
    input logic m2_axi_arready,
    input logic [ID_WIDTH-1:0] m2_axi_rid,
    input logic [127:0] m2_axi_rdata,
    input logic [1:0] m2_axi_rresp,
    input logic m2_axi_rlast,
    input logic m2_axi_rvalid,
    output logic m2_axi_rready,
    output logic [ID_WIDTH-1:0] m3_axi_awid,
    output logic [47:0] m3_axi_awaddr,
    output logic [7:0] m3_axi_awlen,
    output logic [2:0] m3_axi_awsize,
    output logic [1:0] m3_axi_awburst,
    output logic m3_axi_awlock,
    output logic [3:0] m3_axi_awcache,
    output logic [2:0] m3_axi_awprot,
    output logic [3:0] m3_axi_awqos,
    output logic [3:0] m3_axi_awregion,
    output logic [35:0] m3_axi_awuser,
    output logic m3_axi_awvalid,
    input logic m3_axi_awready,
    output logic [127:0] m3_axi_wdata,
    output logic [15:0] m3_axi_wstrb,
    output logic m3_axi_wlast,
    output logic m3_axi_wvalid,
    input logic m3_axi_wready,
    input logic [ID_WIDTH-1:0] m3_axi_bid,
    input logic [1:0] m3_axi_bresp,
    input logic m3_axi_bvalid,
    output logic m3_axi_bready,
    output logic [ID_WIDTH-1:0] m3_axi_arid,
    output logic [47:0] m3_axi_araddr,
    output logic [7:0] m3_axi_arlen,
    output logic [2:0] m3_axi_arsize,
    output logic [1:0] m3_axi_arburst,
    output logic m3_axi_arlock,
    output logic [3:0] m3_axi_arcache,
    output logic [2:0] m3_axi_arprot,
    output logic [3:0] m3_axi_arqos,
    output logic [3:0] m3_axi_arregion,
    output logic [35:0] m3_axi_aruser,
    output logic m3_axi_arvalid,
    input logic m3_axi_arready,
    input logic [ID_WIDTH-1:0] m3_axi_rid,
    input logic [127:0] m3_axi_rdata,
    input logic [1:0] m3_axi_rresp,
    input logic m3_axi_rlast,
    input logic m3_axi_rvalid,
    output logic m3_axi_rready,
    output logic [3:0] mw_axi_awid,
    output logic [47:0] mw_axi_awaddr,
    output logic [7:0] mw_axi_awlen,
    output logic [2:0] mw_axi_awsize,
    output logic [1:0] mw_axi_awburst,
    output logic mw_axi_awlock,
    output logic [3:0] mw_axi_awcache,
    output logic [2:0] mw_axi_awprot,
    output logic [5:0] mw_axi_awatop,
    output logic mw_axi_awvalid,
    input logic mw_axi_awready,
    output logic [63:0] mw_axi_wdata,
    output logic [7:0] mw_axi_wstrb,
    output logic mw_axi_wlast,
    output logic mw_axi_wvalid,
    input logic mw_axi_wready,
    input logic [3:0] mw_axi_bid,
    input logic [1:0] mw_axi_bresp,
    input logic mw_axi_bvalid,
    output logic mw_axi_bready,
    output logic [3:0] mw_axi_arid,
    output logic [47:0] mw_axi_araddr,
    output logic [7:0] mw_axi_arlen,
    output logic [2:0] mw_axi_arsize,
    output logic [1:0] mw_axi_arburst,
    output logic mw_axi_arlock,
    output logic [3:0] mw_axi_arcache,
    output logic [2:0] mw_axi_arprot,
    output logic mw_axi_arvalid,
    input logic mw_axi_arready,
    input logic [3:0] mw_axi_rid,
    input logic [63:0] mw_axi_rdata,
    input logic [1:0] mw_axi_rresp,
    input logic mw_axi_rlast,
    input logic mw_axi_rvalid,
    output logic mw_axi_rready,
    input logic s0_prq_valid,
    output logic s0_prq_ready,
    input logic [15:0] s0_prq_did,
    input logic [19:0] s0_prq_pid,
    input logic s0_prq_pid_valid,
    input logic s0_prq_read,
    input logic s0_prq_write,
    input logic s0_prq_exec,
    input logic s0_prq_priv,
    input logic [51:0] s0_prq_addr,
    input logic [8:0] s0_prq_group,
    input logic s0_prq_last,
    output logic s0_prs_valid,
    input logic s0_prs_ready,
    output logic [15:0] s0_prs_did,
    output logic [19:0] s0_prs_pid,
    output logic s0_prs_pid_valid,
    output logic [8:0] s0_prs_group,
    output logic [3:0] s0_prs_code,
    input logic s1_prq_valid,
    output logic s1_prq_ready,
    input logic [15:0] s1_prq_did,
    input logic [19:0] s1_prq_pid,
    input logic s1_prq_pid_valid,
    input logic s1_prq_read,
    input logic s1_prq_write,
    input logic s1_prq_exec,
    input logic s1_prq_priv,
    input logic [51:0] s1_prq_addr,
    input logic [8:0] s1_prq_group,
    input logic s1_prq_last,
    output logic s1_prs_valid,
    input logic s1_prs_ready,
    output logic [15:0] s1_prs_did,
    output logic [19:0] s1_prs_pid,
    output logic s1_prs_pid_valid,
    output logic [8:0] s1_prs_group,
    output logic [3:0] s1_prs_code,
    input logic s2_prq_valid,
    output logic s2_prq_ready,
    input logic [15:0] s2_prq_did,
    input logic [19:0] s2_prq_pid,
    input logic s2_prq_pid_valid,
    input logic s2_prq_read,
    input logic s2_prq_write,
    input logic s2_prq_exec,
    input logic s2_prq_priv,
    input logic [51:0] s2_prq_addr,
    input logic [8:0] s2_prq_group,
    input logic s2_prq_last,
    output logic s2_prs_valid,
    input logic s2_prs_ready,
    output logic [15:0] s2_prs_did,
    output logic [19:0] s2_prs_pid,
    output logic s2_prs_pid_valid,
    output logic [8:0] s2_prs_group,
    output logic [3:0] s2_prs_code,
    input logic s3_prq_valid,
    output logic s3_prq_ready,
    input logic [15:0] s3_prq_did,
    input logic [19:0] s3_prq_pid,
    input logic s3_prq_pid_valid,
    input logic s3_prq_read,
    input logic s3_prq_write,
    input logic s3_prq_exec,
    input logic s3_prq_priv,
    input logic [51:0] s3_prq_addr,
    input logic [8:0] s3_prq_group,
    input logic s3_prq_last,
    output logic s3_prs_valid,
    input logic s3_prs_ready,
    output logic [15:0] s3_prs_did,
    output logic [19:0] s3_prs_pid,
    output logic s3_prs_pid_valid,
    output logic [8:0] s3_prs_group,
    output logic [3:0] s3_prs_code,
    input logic [11:0] apb_paddr,
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pwrite,
    input logic [31:0] apb_pwdata,
    input logic [3:0] apb_pstrb,
    input logic [2:0] apb_pprot,
    output logic apb_pready,
    output logic [31:0] apb_prdata,
    output logic apb_pslverr,
    output logic irq_o,
    input logic qreqn_i,
    output logic qacceptn_o,
    output logic qdeny_o,
    output logic qactive_o
);

  import lgn_pkg::*;

  // unit buses
  lgn_axi_if #(
      .ADDR_W(VA_W),
      .DATA_W(UP_DATA_W),
      .ID_W  (ID_W),
      .USER_W(USER_W)
  ) up_bus[NUM_PORTS] ();

  lgn_axi_if #(
      .ADDR_W(PA_W),
      .DATA_W(UP_DATA_W),
      .ID_W  (ID_W),
      .USER_W(USER_W)
  ) dn_bus[NUM_PORTS] ();

  lgn_axi_if #(
      .ADDR_W(PA_W),
      .DATA_W(MEM_DATA_W),
      .ID_W  (MEM_ID_W),
      .USER_W(1)
  ) walk_bus ();

  lgn_xreq_if xreq_bus[NUM_PORTS] ();
  lgn_tbu_ctl_if tbu_ctl[NUM_PORTS] ();
  lgn_apb_if apb_bus ();
  lgn_cfg_if cfg_bus ();
  lgn_cq_csr_if cq_csr ();
  lgn_fq_csr_if fq_csr ();
  lgn_perf_if perf_bus ();
  lgn_sync_status_if sync_bus ();
  lgn_fault_if fault_bus ();
  lgn_wc_if wc_bus ();

  lgn_stream_if #(.T(xreq_t)) arb_req ();
  lgn_stream_if #(.T(cmd_op_t)) cmd_op ();
  lgn_stream_if #(.T(pipe_op_t)) pipe_op ();
  lgn_stream_if #(.T(crsp_t)) tlb_rsp ();
  lgn_stream_if #(.T(crsp_t)) ptw_rsp ();
  lgn_stream_if #(.T(marker_t)) marker ();
  lgn_flow_if #(.T(walk_req_t)) walk_req ();
  lgn_flow_if #(.T(tlb_fill_t)) tlb_fill ();
  lgn_flow_if #(.T(credit_t)) credit ();
  lgn_flow_if #(.T(pred_update_t)) pred_update ();
  lgn_flow_if #(.T(inval_t)) inval ();
  lgn_flow_if #(.T(pin_rsp_t)) pin_rsp ();
  lgn_flow_if #(.T(pin_fill_t)) pin_fill ();

  lgn_mem_rd_if ptw_rd ();
  lgn_mem_rd_if ctx_rd ();
  lgn_mem_rd_if cmdq_rd ();
  lgn_mem_wr_if ptw_wr ();
  lgn_mem_wr_if cmdq_wr ();
  lgn_mem_wr_if fltq_wr ();
  lgn_mem_wr_if prq_wr ();

  lgn_prq_port_if prq_port[NUM_PORTS] ();
  lgn_stream_if #(.T(xreq_t)) prq_req ();
  lgn_prq_path_if prq_path ();
  lgn_prgr_if prgr ();
  lgn_pq_csr_if pq_csr ();

  // upstream port 0
  assign up_bus[0].aw_id = ID_W'(s0_axi_awid);
  assign up_bus[0].aw_addr = s0_axi_awaddr;
  assign up_bus[0].aw_len = s0_axi_awlen;
  assign up_bus[0].aw_size = s0_axi_awsize;
  assign up_bus[0].aw_burst = s0_axi_awburst;
  assign up_bus[0].aw_lock = s0_axi_awlock;
  assign up_bus[0].aw_cache = s0_axi_awcache;
  assign up_bus[0].aw_prot = s0_axi_awprot;
  assign up_bus[0].aw_qos = s0_axi_awqos;
  assign up_bus[0].aw_region = s0_axi_awregion;
  assign up_bus[0].aw_user = s0_axi_awuser;
  assign up_bus[0].aw_atop = '0;
  assign up_bus[0].aw_valid = s0_axi_awvalid;
  assign s0_axi_awready = up_bus[0].aw_ready;
  assign up_bus[0].w_data = s0_axi_wdata;
  assign up_bus[0].w_strb = s0_axi_wstrb;
  assign up_bus[0].w_last = s0_axi_wlast;
  assign up_bus[0].w_valid = s0_axi_wvalid;
  assign s0_axi_wready = up_bus[0].w_ready;
  assign s0_axi_bid = up_bus[0].b_id[ID_WIDTH-1:0];
  assign s0_axi_bresp = up_bus[0].b_resp;
  assign s0_axi_buser = up_bus[0].b_user;
  assign s0_axi_bvalid = up_bus[0].b_valid;
  assign up_bus[0].b_ready = s0_axi_bready;
  assign up_bus[0].ar_id = ID_W'(s0_axi_arid);
  assign up_bus[0].ar_addr = s0_axi_araddr;
  assign up_bus[0].ar_len = s0_axi_arlen;
  assign up_bus[0].ar_size = s0_axi_arsize;
  assign up_bus[0].ar_burst = s0_axi_arburst;
  assign up_bus[0].ar_lock = s0_axi_arlock;
  assign up_bus[0].ar_cache = s0_axi_arcache;
  assign up_bus[0].ar_prot = s0_axi_arprot;
  assign up_bus[0].ar_qos = s0_axi_arqos;
  assign up_bus[0].ar_region = s0_axi_arregion;
  assign up_bus[0].ar_user = s0_axi_aruser;
  assign up_bus[0].ar_valid = s0_axi_arvalid;
  assign s0_axi_arready = up_bus[0].ar_ready;
  assign s0_axi_rid = up_bus[0].r_id[ID_WIDTH-1:0];
  assign s0_axi_rdata = up_bus[0].r_data;
  assign s0_axi_rresp = up_bus[0].r_resp;
  assign s0_axi_ruser = up_bus[0].r_user;
  assign s0_axi_rlast = up_bus[0].r_last;
  assign s0_axi_rvalid = up_bus[0].r_valid;
  assign up_bus[0].r_ready = s0_axi_rready;

  // upstream port 1
  assign up_bus[1].aw_id = ID_W'(s1_axi_awid);
  assign up_bus[1].aw_addr = s1_axi_awaddr;
  assign up_bus[1].aw_len = s1_axi_awlen;
  assign up_bus[1].aw_size = s1_axi_awsize;
  assign up_bus[1].aw_burst = s1_axi_awburst;
  assign up_bus[1].aw_lock = s1_axi_awlock;
  assign up_bus[1].aw_cache = s1_axi_awcache;
  assign up_bus[1].aw_prot = s1_axi_awprot;
  assign up_bus[1].aw_qos = s1_axi_awqos;
  assign up_bus[1].aw_region = s1_axi_awregion;
  assign up_bus[1].aw_user = s1_axi_awuser;
  assign up_bus[1].aw_atop = '0;
  assign up_bus[1].aw_valid = s1_axi_awvalid;
  assign s1_axi_awready = up_bus[1].aw_ready;
  assign up_bus[1].w_data = s1_axi_wdata;
  assign up_bus[1].w_strb = s1_axi_wstrb;
  assign up_bus[1].w_last = s1_axi_wlast;
  assign up_bus[1].w_valid = s1_axi_wvalid;
  assign s1_axi_wready = up_bus[1].w_ready;
  assign s1_axi_bid = up_bus[1].b_id[ID_WIDTH-1:0];
  assign s1_axi_bresp = up_bus[1].b_resp;
  assign s1_axi_buser = up_bus[1].b_user;
  assign s1_axi_bvalid = up_bus[1].b_valid;
  assign up_bus[1].b_ready = s1_axi_bready;
  assign up_bus[1].ar_id = ID_W'(s1_axi_arid);
  assign up_bus[1].ar_addr = s1_axi_araddr;
  assign up_bus[1].ar_len = s1_axi_arlen;
  assign up_bus[1].ar_size = s1_axi_arsize;
  assign up_bus[1].ar_burst = s1_axi_arburst;
  assign up_bus[1].ar_lock = s1_axi_arlock;
  assign up_bus[1].ar_cache = s1_axi_arcache;
  assign up_bus[1].ar_prot = s1_axi_arprot;
  assign up_bus[1].ar_qos = s1_axi_arqos;
  assign up_bus[1].ar_region = s1_axi_arregion;
  assign up_bus[1].ar_user = s1_axi_aruser;
  assign up_bus[1].ar_valid = s1_axi_arvalid;
  assign s1_axi_arready = up_bus[1].ar_ready;
  assign s1_axi_rid = up_bus[1].r_id[ID_WIDTH-1:0];
  assign s1_axi_rdata = up_bus[1].r_data;
  assign s1_axi_rresp = up_bus[1].r_resp;
  assign s1_axi_ruser = up_bus[1].r_user;
  assign s1_axi_rlast = up_bus[1].r_last;
  assign s1_axi_rvalid = up_bus[1].r_valid;
  assign up_bus[1].r_ready = s1_axi_rready;

  // upstream port 2
  assign up_bus[2].aw_id = ID_W'(s2_axi_awid);
  assign up_bus[2].aw_addr = s2_axi_awaddr;
  assign up_bus[2].aw_len = s2_axi_awlen;
  assign up_bus[2].aw_size = s2_axi_awsize;
  assign up_bus[2].aw_burst = s2_axi_awburst;
  assign up_bus[2].aw_lock = s2_axi_awlock;
  assign up_bus[2].aw_cache = s2_axi_awcache;
  assign up_bus[2].aw_prot = s2_axi_awprot;
  assign up_bus[2].aw_qos = s2_axi_awqos;
  assign up_bus[2].aw_region = s2_axi_awregion;
  assign up_bus[2].aw_user = s2_axi_awuser;
  assign up_bus[2].aw_atop = '0;
  assign up_bus[2].aw_valid = s2_axi_awvalid;
  assign s2_axi_awready = up_bus[2].aw_ready;
  assign up_bus[2].w_data = s2_axi_wdata;
  assign up_bus[2].w_strb = s2_axi_wstrb;
  assign up_bus[2].w_last = s2_axi_wlast;
  assign up_bus[2].w_valid = s2_axi_wvalid;
  assign s2_axi_wready = up_bus[2].w_ready;
  assign s2_axi_bid = up_bus[2].b_id[ID_WIDTH-1:0];
  assign s2_axi_bresp = up_bus[2].b_resp;
  assign s2_axi_buser = up_bus[2].b_user;
  assign s2_axi_bvalid = up_bus[2].b_valid;
  assign up_bus[2].b_ready = s2_axi_bready;
  assign up_bus[2].ar_id = ID_W'(s2_axi_arid);
  assign up_bus[2].ar_addr = s2_axi_araddr;
  assign up_bus[2].ar_len = s2_axi_arlen;
  assign up_bus[2].ar_size = s2_axi_arsize;
  assign up_bus[2].ar_burst = s2_axi_arburst;
  assign up_bus[2].ar_lock = s2_axi_arlock;
  assign up_bus[2].ar_cache = s2_axi_arcache;
  assign up_bus[2].ar_prot = s2_axi_arprot;
  assign up_bus[2].ar_qos = s2_axi_arqos;
  assign up_bus[2].ar_region = s2_axi_arregion;
  assign up_bus[2].ar_user = s2_axi_aruser;
  assign up_bus[2].ar_valid = s2_axi_arvalid;
  assign s2_axi_arready = up_bus[2].ar_ready;
  assign s2_axi_rid = up_bus[2].r_id[ID_WIDTH-1:0];
  assign s2_axi_rdata = up_bus[2].r_data;
  assign s2_axi_rresp = up_bus[2].r_resp;
  assign s2_axi_ruser = up_bus[2].r_user;
  assign s2_axi_rlast = up_bus[2].r_last;
  assign s2_axi_rvalid = up_bus[2].r_valid;
  assign up_bus[2].r_ready = s2_axi_rready;

  // upstream port 3
  assign up_bus[3].aw_id = ID_W'(s3_axi_awid);
  assign up_bus[3].aw_addr = s3_axi_awaddr;
  assign up_bus[3].aw_len = s3_axi_awlen;
  assign up_bus[3].aw_size = s3_axi_awsize;
  assign up_bus[3].aw_burst = s3_axi_awburst;
  assign up_bus[3].aw_lock = s3_axi_awlock;
  assign up_bus[3].aw_cache = s3_axi_awcache;
  assign up_bus[3].aw_prot = s3_axi_awprot;
  assign up_bus[3].aw_qos = s3_axi_awqos;
  assign up_bus[3].aw_region = s3_axi_awregion;
  assign up_bus[3].aw_user = s3_axi_awuser;
  assign up_bus[3].aw_atop = '0;
  assign up_bus[3].aw_valid = s3_axi_awvalid;
  assign s3_axi_awready = up_bus[3].aw_ready;
  assign up_bus[3].w_data = s3_axi_wdata;
  assign up_bus[3].w_strb = s3_axi_wstrb;
  assign up_bus[3].w_last = s3_axi_wlast;
  assign up_bus[3].w_valid = s3_axi_wvalid;
  assign s3_axi_wready = up_bus[3].w_ready;
  assign s3_axi_bid = up_bus[3].b_id[ID_WIDTH-1:0];
  assign s3_axi_bresp = up_bus[3].b_resp;
  assign s3_axi_buser = up_bus[3].b_user;
  assign s3_axi_bvalid = up_bus[3].b_valid;
  assign up_bus[3].b_ready = s3_axi_bready;
  assign up_bus[3].ar_id = ID_W'(s3_axi_arid);
  assign up_bus[3].ar_addr = s3_axi_araddr;
  assign up_bus[3].ar_len = s3_axi_arlen;
  assign up_bus[3].ar_size = s3_axi_arsize;
  assign up_bus[3].ar_burst = s3_axi_arburst;
  assign up_bus[3].ar_lock = s3_axi_arlock;
  assign up_bus[3].ar_cache = s3_axi_arcache;
  assign up_bus[3].ar_prot = s3_axi_arprot;
  assign up_bus[3].ar_qos = s3_axi_arqos;
  assign up_bus[3].ar_region = s3_axi_arregion;
  assign up_bus[3].ar_user = s3_axi_aruser;
  assign up_bus[3].ar_valid = s3_axi_arvalid;
  assign s3_axi_arready = up_bus[3].ar_ready;
  assign s3_axi_rid = up_bus[3].r_id[ID_WIDTH-1:0];
  assign s3_axi_rdata = up_bus[3].r_data;
  assign s3_axi_rresp = up_bus[3].r_resp;
  assign s3_axi_ruser = up_bus[3].r_user;
  assign s3_axi_rlast = up_bus[3].r_last;
  assign s3_axi_rvalid = up_bus[3].r_valid;
  assign up_bus[3].r_ready = s3_axi_rready;

  // downstream port 0
  assign m0_axi_awid = dn_bus[0].aw_id[ID_WIDTH-1:0];
  assign m0_axi_awaddr = dn_bus[0].aw_addr;
  assign m0_axi_awlen = dn_bus[0].aw_len;
  assign m0_axi_awsize = dn_bus[0].aw_size;
  assign m0_axi_awburst = dn_bus[0].aw_burst;
  assign m0_axi_awlock = dn_bus[0].aw_lock;
  assign m0_axi_awcache = dn_bus[0].aw_cache;
  assign m0_axi_awprot = dn_bus[0].aw_prot;
  assign m0_axi_awqos = dn_bus[0].aw_qos;
  assign m0_axi_awregion = dn_bus[0].aw_region;
  assign m0_axi_awuser = dn_bus[0].aw_user;
  assign m0_axi_awvalid = dn_bus[0].aw_valid;
  assign dn_bus[0].aw_ready = m0_axi_awready;
  assign m0_axi_wdata = dn_bus[0].w_data;
  assign m0_axi_wstrb = dn_bus[0].w_strb;
  assign m0_axi_wlast = dn_bus[0].w_last;
  assign m0_axi_wvalid = dn_bus[0].w_valid;
  assign dn_bus[0].w_ready = m0_axi_wready;
  assign dn_bus[0].b_id = ID_W'(m0_axi_bid);
  assign dn_bus[0].b_resp = m0_axi_bresp;
  assign dn_bus[0].b_user = 1'b0;
  assign dn_bus[0].b_valid = m0_axi_bvalid;
  assign m0_axi_bready = dn_bus[0].b_ready;
  assign m0_axi_arid = dn_bus[0].ar_id[ID_WIDTH-1:0];
  assign m0_axi_araddr = dn_bus[0].ar_addr;
  assign m0_axi_arlen = dn_bus[0].ar_len;
  assign m0_axi_arsize = dn_bus[0].ar_size;
  assign m0_axi_arburst = dn_bus[0].ar_burst;
  assign m0_axi_arlock = dn_bus[0].ar_lock;
  assign m0_axi_arcache = dn_bus[0].ar_cache;
  assign m0_axi_arprot = dn_bus[0].ar_prot;
  assign m0_axi_arqos = dn_bus[0].ar_qos;
  assign m0_axi_arregion = dn_bus[0].ar_region;
  assign m0_axi_aruser = dn_bus[0].ar_user;
  assign m0_axi_arvalid = dn_bus[0].ar_valid;
  assign dn_bus[0].ar_ready = m0_axi_arready;
  assign dn_bus[0].r_id = ID_W'(m0_axi_rid);
  assign dn_bus[0].r_data = m0_axi_rdata;
  assign dn_bus[0].r_resp = m0_axi_rresp;
  assign dn_bus[0].r_user = 1'b0;
  assign dn_bus[0].r_last = m0_axi_rlast;
  assign dn_bus[0].r_valid = m0_axi_rvalid;
  assign m0_axi_rready = dn_bus[0].r_ready;

  // downstream port 1
  assign m1_axi_awid = dn_bus[1].aw_id[ID_WIDTH-1:0];
  assign m1_axi_awaddr = dn_bus[1].aw_addr;
  assign m1_axi_awlen = dn_bus[1].aw_len;
  assign m1_axi_awsize = dn_bus[1].aw_size;
  assign m1_axi_awburst = dn_bus[1].aw_burst;
  assign m1_axi_awlock = dn_bus[1].aw_lock;
  assign m1_axi_awcache = dn_bus[1].aw_cache;
  assign m1_axi_awprot = dn_bus[1].aw_prot;
  assign m1_axi_awqos = dn_bus[1].aw_qos;
  assign m1_axi_awregion = dn_bus[1].aw_region;
  assign m1_axi_awuser = dn_bus[1].aw_user;
  assign m1_axi_awvalid = dn_bus[1].aw_valid;
  assign dn_bus[1].aw_ready = m1_axi_awready;
  assign m1_axi_wdata = dn_bus[1].w_data;
  assign m1_axi_wstrb = dn_bus[1].w_strb;
  assign m1_axi_wlast = dn_bus[1].w_last;
  assign m1_axi_wvalid = dn_bus[1].w_valid;
  assign dn_bus[1].w_ready = m1_axi_wready;
  assign dn_bus[1].b_id = ID_W'(m1_axi_bid);
  assign dn_bus[1].b_resp = m1_axi_bresp;
  assign dn_bus[1].b_user = 1'b0;
  assign dn_bus[1].b_valid = m1_axi_bvalid;
  assign m1_axi_bready = dn_bus[1].b_ready;
  assign m1_axi_arid = dn_bus[1].ar_id[ID_WIDTH-1:0];
  assign m1_axi_araddr = dn_bus[1].ar_addr;
  assign m1_axi_arlen = dn_bus[1].ar_len;
  assign m1_axi_arsize = dn_bus[1].ar_size;
  assign m1_axi_arburst = dn_bus[1].ar_burst;
  assign m1_axi_arlock = dn_bus[1].ar_lock;
  assign m1_axi_arcache = dn_bus[1].ar_cache;
  assign m1_axi_arprot = dn_bus[1].ar_prot;
  assign m1_axi_arqos = dn_bus[1].ar_qos;
  assign m1_axi_arregion = dn_bus[1].ar_region;
  assign m1_axi_aruser = dn_bus[1].ar_user;
  assign m1_axi_arvalid = dn_bus[1].ar_valid;
  assign dn_bus[1].ar_ready = m1_axi_arready;
  assign dn_bus[1].r_id = ID_W'(m1_axi_rid);
  assign dn_bus[1].r_data = m1_axi_rdata;
  assign dn_bus[1].r_resp = m1_axi_rresp;
  assign dn_bus[1].r_user = 1'b0;
  assign dn_bus[1].r_last = m1_axi_rlast;
  assign dn_bus[1].r_valid = m1_axi_rvalid;
  assign m1_axi_rready = dn_bus[1].r_ready;

  // downstream port 2
  assign m2_axi_awid = dn_bus[2].aw_id[ID_WIDTH-1:0];
  assign m2_axi_awaddr = dn_bus[2].aw_addr;
  assign m2_axi_awlen = dn_bus[2].aw_len;
  assign m2_axi_awsize = dn_bus[2].aw_size;
  assign m2_axi_awburst = dn_bus[2].aw_burst;
  assign m2_axi_awlock = dn_bus[2].aw_lock;
  assign m2_axi_awcache = dn_bus[2].aw_cache;
  assign m2_axi_awprot = dn_bus[2].aw_prot;
  assign m2_axi_awqos = dn_bus[2].aw_qos;
  assign m2_axi_awregion = dn_bus[2].aw_region;
  assign m2_axi_awuser = dn_bus[2].aw_user;
  assign m2_axi_awvalid = dn_bus[2].aw_valid;
  assign dn_bus[2].aw_ready = m2_axi_awready;
  assign m2_axi_wdata = dn_bus[2].w_data;
  assign m2_axi_wstrb = dn_bus[2].w_strb;
  assign m2_axi_wlast = dn_bus[2].w_last;
  assign m2_axi_wvalid = dn_bus[2].w_valid;
  assign dn_bus[2].w_ready = m2_axi_wready;
  assign dn_bus[2].b_id = ID_W'(m2_axi_bid);
  assign dn_bus[2].b_resp = m2_axi_bresp;
  assign dn_bus[2].b_user = 1'b0;
  assign dn_bus[2].b_valid = m2_axi_bvalid;
  assign m2_axi_bready = dn_bus[2].b_ready;
  assign m2_axi_arid = dn_bus[2].ar_id[ID_WIDTH-1:0];
  assign m2_axi_araddr = dn_bus[2].ar_addr;
  assign m2_axi_arlen = dn_bus[2].ar_len;
  assign m2_axi_arsize = dn_bus[2].ar_size;
  assign m2_axi_arburst = dn_bus[2].ar_burst;
  assign m2_axi_arlock = dn_bus[2].ar_lock;
  assign m2_axi_arcache = dn_bus[2].ar_cache;
  assign m2_axi_arprot = dn_bus[2].ar_prot;
  assign m2_axi_arqos = dn_bus[2].ar_qos;
  assign m2_axi_arregion = dn_bus[2].ar_region;
  assign m2_axi_aruser = dn_bus[2].ar_user;
  assign m2_axi_arvalid = dn_bus[2].ar_valid;
  assign dn_bus[2].ar_ready = m2_axi_arready;
  assign dn_bus[2].r_id = ID_W'(m2_axi_rid);
  assign dn_bus[2].r_data = m2_axi_rdata;
  assign dn_bus[2].r_resp = m2_axi_rresp;
  assign dn_bus[2].r_user = 1'b0;
  assign dn_bus[2].r_last = m2_axi_rlast;
  assign dn_bus[2].r_valid = m2_axi_rvalid;
  assign m2_axi_rready = dn_bus[2].r_ready;

  // downstream port 3
  assign m3_axi_awid = dn_bus[3].aw_id[ID_WIDTH-1:0];
  assign m3_axi_awaddr = dn_bus[3].aw_addr;
  assign m3_axi_awlen = dn_bus[3].aw_len;
  assign m3_axi_awsize = dn_bus[3].aw_size;
  assign m3_axi_awburst = dn_bus[3].aw_burst;
  assign m3_axi_awlock = dn_bus[3].aw_lock;
  assign m3_axi_awcache = dn_bus[3].aw_cache;
  assign m3_axi_awprot = dn_bus[3].aw_prot;
  assign m3_axi_awqos = dn_bus[3].aw_qos;
  assign m3_axi_awregion = dn_bus[3].aw_region;
  assign m3_axi_awuser = dn_bus[3].aw_user;
  assign m3_axi_awvalid = dn_bus[3].aw_valid;
  assign dn_bus[3].aw_ready = m3_axi_awready;
  assign m3_axi_wdata = dn_bus[3].w_data;
  assign m3_axi_wstrb = dn_bus[3].w_strb;
  assign m3_axi_wlast = dn_bus[3].w_last;
  assign m3_axi_wvalid = dn_bus[3].w_valid;
  assign dn_bus[3].w_ready = m3_axi_wready;
  assign dn_bus[3].b_id = ID_W'(m3_axi_bid);
  assign dn_bus[3].b_resp = m3_axi_bresp;
  assign dn_bus[3].b_user = 1'b0;
  assign dn_bus[3].b_valid = m3_axi_bvalid;
  assign m3_axi_bready = dn_bus[3].b_ready;
  assign m3_axi_arid = dn_bus[3].ar_id[ID_WIDTH-1:0];
  assign m3_axi_araddr = dn_bus[3].ar_addr;
  assign m3_axi_arlen = dn_bus[3].ar_len;
  assign m3_axi_arsize = dn_bus[3].ar_size;
  assign m3_axi_arburst = dn_bus[3].ar_burst;
  assign m3_axi_arlock = dn_bus[3].ar_lock;
  assign m3_axi_arcache = dn_bus[3].ar_cache;
  assign m3_axi_arprot = dn_bus[3].ar_prot;
  assign m3_axi_arqos = dn_bus[3].ar_qos;
  assign m3_axi_arregion = dn_bus[3].ar_region;
  assign m3_axi_aruser = dn_bus[3].ar_user;
  assign m3_axi_arvalid = dn_bus[3].ar_valid;
  assign dn_bus[3].ar_ready = m3_axi_arready;
  assign dn_bus[3].r_id = ID_W'(m3_axi_rid);
  assign dn_bus[3].r_data = m3_axi_rdata;
  assign dn_bus[3].r_resp = m3_axi_rresp;
  assign dn_bus[3].r_user = 1'b0;
  assign dn_bus[3].r_last = m3_axi_rlast;
  assign dn_bus[3].r_valid = m3_axi_rvalid;
  assign m3_axi_rready = dn_bus[3].r_ready;

  // walker port
  assign mw_axi_awid = walk_bus.aw_id;
  assign mw_axi_awaddr = walk_bus.aw_addr;
  assign mw_axi_awlen = walk_bus.aw_len;
  assign mw_axi_awsize = walk_bus.aw_size;
  assign mw_axi_awburst = walk_bus.aw_burst;
  assign mw_axi_awlock = walk_bus.aw_lock;
  assign mw_axi_awcache = walk_bus.aw_cache;
  assign mw_axi_awprot = walk_bus.aw_prot;
  assign mw_axi_awatop = walk_bus.aw_atop;
  assign mw_axi_awvalid = walk_bus.aw_valid;
  assign walk_bus.aw_ready = mw_axi_awready;
  assign mw_axi_wdata = walk_bus.w_data;
  assign mw_axi_wstrb = walk_bus.w_strb;
  assign mw_axi_wlast = walk_bus.w_last;
  assign mw_axi_wvalid = walk_bus.w_valid;
  assign walk_bus.w_ready = mw_axi_wready;
  assign walk_bus.b_id = mw_axi_bid;
  assign walk_bus.b_resp = mw_axi_bresp;
  assign walk_bus.b_user = 1'b0;
  assign walk_bus.b_valid = mw_axi_bvalid;
  assign mw_axi_bready = walk_bus.b_ready;
  assign mw_axi_arid = walk_bus.ar_id;
  assign mw_axi_araddr = walk_bus.ar_addr;
  assign mw_axi_arlen = walk_bus.ar_len;
  assign mw_axi_arsize = walk_bus.ar_size;
  assign mw_axi_arburst = walk_bus.ar_burst;
  assign mw_axi_arlock = walk_bus.ar_lock;
  assign mw_axi_arcache = walk_bus.ar_cache;
  assign mw_axi_arprot = walk_bus.ar_prot;
  assign mw_axi_arvalid = walk_bus.ar_valid;
  assign walk_bus.ar_ready = mw_axi_arready;
  assign walk_bus.r_id = mw_axi_rid;
  assign walk_bus.r_data = mw_axi_rdata;
  assign walk_bus.r_resp = mw_axi_rresp;
  assign walk_bus.r_user = 1'b0;
  assign walk_bus.r_last = mw_axi_rlast;
  assign walk_bus.r_valid = mw_axi_rvalid;
  assign mw_axi_rready = walk_bus.r_ready;

  // page-request channels
  assign prq_port[0].req_valid = s0_prq_valid;
  assign s0_prq_ready = prq_port[0].req_ready;
  assign prq_port[0].req.did = s0_prq_did;
  assign prq_port[0].req.pid = s0_prq_pid;
  assign prq_port[0].req.pid_valid = s0_prq_pid_valid;
  assign prq_port[0].req.read = s0_prq_read;
  assign prq_port[0].req.write = s0_prq_write;
  assign prq_port[0].req.exec = s0_prq_exec;
  assign prq_port[0].req.priv = s0_prq_priv;
  assign prq_port[0].req.page = s0_prq_addr;
  assign prq_port[0].req.group = s0_prq_group;
  assign prq_port[0].req.last = s0_prq_last;
  assign s0_prs_valid = prq_port[0].rsp_valid;
  assign prq_port[0].rsp_ready = s0_prs_ready;
  assign s0_prs_did = prq_port[0].rsp.did;
  assign s0_prs_pid = prq_port[0].rsp.pid;
  assign s0_prs_pid_valid = prq_port[0].rsp.pid_valid;
  assign s0_prs_group = prq_port[0].rsp.group;
  assign s0_prs_code = prq_port[0].rsp.code;

  assign prq_port[1].req_valid = s1_prq_valid;
  assign s1_prq_ready = prq_port[1].req_ready;
  assign prq_port[1].req.did = s1_prq_did;
  assign prq_port[1].req.pid = s1_prq_pid;
  assign prq_port[1].req.pid_valid = s1_prq_pid_valid;
  assign prq_port[1].req.read = s1_prq_read;
  assign prq_port[1].req.write = s1_prq_write;
  assign prq_port[1].req.exec = s1_prq_exec;
  assign prq_port[1].req.priv = s1_prq_priv;
  assign prq_port[1].req.page = s1_prq_addr;
  assign prq_port[1].req.group = s1_prq_group;
  assign prq_port[1].req.last = s1_prq_last;
  assign s1_prs_valid = prq_port[1].rsp_valid;
  assign prq_port[1].rsp_ready = s1_prs_ready;
  assign s1_prs_did = prq_port[1].rsp.did;
  assign s1_prs_pid = prq_port[1].rsp.pid;
  assign s1_prs_pid_valid = prq_port[1].rsp.pid_valid;
  assign s1_prs_group = prq_port[1].rsp.group;
  assign s1_prs_code = prq_port[1].rsp.code;

  assign prq_port[2].req_valid = s2_prq_valid;
  assign s2_prq_ready = prq_port[2].req_ready;
  assign prq_port[2].req.did = s2_prq_did;
  assign prq_port[2].req.pid = s2_prq_pid;
  assign prq_port[2].req.pid_valid = s2_prq_pid_valid;
  assign prq_port[2].req.read = s2_prq_read;
  assign prq_port[2].req.write = s2_prq_write;
  assign prq_port[2].req.exec = s2_prq_exec;
  assign prq_port[2].req.priv = s2_prq_priv;
  assign prq_port[2].req.page = s2_prq_addr;
  assign prq_port[2].req.group = s2_prq_group;
  assign prq_port[2].req.last = s2_prq_last;
  assign s2_prs_valid = prq_port[2].rsp_valid;
  assign prq_port[2].rsp_ready = s2_prs_ready;
  assign s2_prs_did = prq_port[2].rsp.did;
  assign s2_prs_pid = prq_port[2].rsp.pid;
  assign s2_prs_pid_valid = prq_port[2].rsp.pid_valid;
  assign s2_prs_group = prq_port[2].rsp.group;
  assign s2_prs_code = prq_port[2].rsp.code;

  assign prq_port[3].req_valid = s3_prq_valid;
  assign s3_prq_ready = prq_port[3].req_ready;
  assign prq_port[3].req.did = s3_prq_did;
  assign prq_port[3].req.pid = s3_prq_pid;
  assign prq_port[3].req.pid_valid = s3_prq_pid_valid;
  assign prq_port[3].req.read = s3_prq_read;
  assign prq_port[3].req.write = s3_prq_write;
  assign prq_port[3].req.exec = s3_prq_exec;
  assign prq_port[3].req.priv = s3_prq_priv;
  assign prq_port[3].req.page = s3_prq_addr;
  assign prq_port[3].req.group = s3_prq_group;
  assign prq_port[3].req.last = s3_prq_last;
  assign s3_prs_valid = prq_port[3].rsp_valid;
  assign prq_port[3].rsp_ready = s3_prs_ready;
  assign s3_prs_did = prq_port[3].rsp.did;
  assign s3_prs_pid = prq_port[3].rsp.pid;
  assign s3_prs_pid_valid = prq_port[3].rsp.pid_valid;
  assign s3_prs_group = prq_port[3].rsp.group;
  assign s3_prs_code = prq_port[3].rsp.code;

  // register port
  assign apb_bus.paddr = apb_paddr;
  assign apb_bus.psel = apb_psel;
  assign apb_bus.penable = apb_penable;
  assign apb_bus.pwrite = apb_pwrite;
  assign apb_bus.pwdata = apb_pwdata;
  assign apb_bus.pstrb = apb_pstrb;
  assign apb_bus.pprot = apb_pprot;
  assign apb_pready = apb_bus.pready;
  assign apb_prdata = apb_bus.prdata;
  assign apb_pslverr = apb_bus.pslverr;

  // clock enables and gated clocks
  logic [NUM_GATED-1:0] clk_en;
  logic [NUM_GATED-1:0] unit_busy;
  logic [NUM_GATED-1:0] unit_wake;
  logic [NUM_GATED-1:0] unit_clk;

  for (genvar unit = 0; unit < NUM_GATED; unit++) begin : g_clock_gate
    lgn_clock_gate u_clock_gate (
        .clk_i    (clk_i),
        .en_i     (clk_en[unit]),
        .test_en_i(1'b0),
        .clk_o    (unit_clk[unit])
    );
  end

  // translation buffer units
  logic [NUM_PORTS-1:0] tbu_stalled;
  logic [NUM_PORTS-1:0] tbu_addr_pending;
  logic [NUM_PORTS-1:0] upstream_addr_valid;
  logic [NUM_PORTS-1:0] tbu_req_valid;
  logic tbu_hold;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_tbu
    lgn_tbu #(
        .UTLB_ENTRIES  (UTLB_ENTRIES),
        .MB_DEPTH      (MB_DEPTH),
        .DS_OUTSTANDING(DS_OUTSTANDING)
    ) u_tbu (
        .clk_i (unit_clk[GU_TBU0+port]),
        .rst_ni(rst_ni),
        .up    (up_bus[port]),
        .dn    (dn_bus[port]),
        .xreq  (xreq_bus[port]),
        .ctl   (tbu_ctl[port])
    );

    assign tbu_ctl[port].pf_dist = cfg_bus.cfg.pf_dist;
    assign tbu_ctl[port].hold = tbu_hold;
    assign tbu_stalled[port] = tbu_ctl[port].stalled;
    assign tbu_addr_pending[port] = tbu_ctl[port].addr_pending;
    assign sync_bus.prev_epoch_empty[port] = tbu_ctl[port].prev_epoch_empty;
    assign perf_bus.xlate[0][port] = tbu_ctl[port].perf_xlate_count != '0;
    assign perf_bus.xlate[1][port] = tbu_ctl[port].perf_xlate_count[1];
    assign perf_bus.utlb_hit[0][port] = tbu_ctl[port].perf_utlb_hit_count != '0;
    assign perf_bus.utlb_hit[1][port] = tbu_ctl[port].perf_utlb_hit_count[1];
    assign upstream_addr_valid[port] = up_bus[port].ar_valid | up_bus[port].aw_valid;
    assign tbu_req_valid[port] = xreq_bus[port].req_valid;

    assign unit_busy[GU_TBU0+port] = !tbu_ctl[port].idle;
    assign unit_wake[GU_TBU0+port] = up_bus[port].ar_valid | up_bus[port].aw_valid |
        up_bus[port].w_valid | dn_bus[port].r_valid | dn_bus[port].b_valid |
        xreq_bus[port].rsp_valid;
  end

  // central path
  logic arb_busy;
  logic ctx_busy;
  logic tlb_busy;
  logic wc_busy;
  logic ptw_busy;
  logic cmdq_busy;
  logic fltq_busy;
  logic mem_busy;

  lgn_xreq_arb u_xreq_arb (
      .clk_i    (unit_clk[GU_ARB]),
      .rst_ni   (rst_ni),
      .ports    (xreq_bus),
      .req_out  (arb_req),
      .credit_in(credit),
      .tlb_rsp  (tlb_rsp),
      .ptw_rsp  (ptw_rsp),
      .marker_in(marker),
      .pin_rsp  (pin_rsp),
      .fault    (fault_bus),
      .prq_req  (prq_req),
      .prq_path (prq_path),
      .busy_o   (arb_busy)
  );

  lgn_ctx_cache #(
      .CTX_ENTRIES (CTX_ENTRIES),
      .CTX_MB_DEPTH(CTX_MB_DEPTH)
  ) u_ctx_cache (
      .clk_i  (unit_clk[GU_CTX]),
      .rst_ni (rst_ni),
      .cfg    (cfg_bus),
      .req_in (arb_req),
      .cmd_in (cmd_op),
      .op_out (pipe_op),
      .pred_in(pred_update),
      .mem_rd (ctx_rd),
      .sync   (sync_bus),
      .busy_o (ctx_busy)
  );

  lgn_main_tlb #(
      .TLB_SETS       (TLB_SETS),
      .SP_ENTRIES     (SP_ENTRIES),
      .TLB_FILLQ_DEPTH(TLB_FILLQ_DEPTH)
  ) u_main_tlb (
      .clk_i     (unit_clk[GU_TLB]),
      .rst_ni    (rst_ni),
      .op_in     (pipe_op),
      .rsp_out   (tlb_rsp),
      .walk_out  (walk_req),
      .fill_in   (tlb_fill),
      .pin_fill  (pin_fill),
      .credit_out(credit),
      .pred_out  (pred_update),
      .inval_out (inval),
      .sync      (sync_bus),
      .perf      (perf_bus),
      .busy_o    (tlb_busy)
  );

  lgn_walk_cache #(
      .WC_ENTRIES(WC_ENTRIES)
  ) u_walk_cache (
      .clk_i   (unit_clk[GU_WC]),
      .rst_ni  (rst_ni),
      .wc      (wc_bus),
      .inval_in(inval),
      .busy_o  (wc_busy)
  );

  lgn_ptw #(
      .WALK_SLOTS      (WALK_SLOTS),
      .WALK_QUEUE_DEPTH(WALK_QUEUE_DEPTH)
  ) u_ptw (
      .clk_i   (unit_clk[GU_PTW]),
      .rst_ni  (rst_ni),
      .walk_in (walk_req),
      .rsp_out (ptw_rsp),
      .fill_out(tlb_fill),
      .inval_in(inval),
      .wc      (wc_bus),
      .mem_rd  (ptw_rd),
      .mem_wr  (ptw_wr),
      .sync    (sync_bus),
      .perf    (perf_bus),
      .busy_o  (ptw_busy)
  );

  // queues, memory interface and registers
  logic cmdq_hold;
  logic cmdq_pending;
  logic flush_req;
  logic flush_done;
  logic quiesced;

  lgn_cmdq u_cmdq (
      .clk_i       (unit_clk[GU_CMDQ]),
      .rst_ni      (rst_ni),
      .csr         (cq_csr),
      .mem_rd      (cmdq_rd),
      .mem_wr      (cmdq_wr),
      .op_out      (cmd_op),
      .marker_out  (marker),
      .pin_rsp_in  (pin_rsp),
      .pin_fill_in (pin_fill),
      .prgr_out    (prgr),
      .sync        (sync_bus),
      .hold_i      (cmdq_hold),
      .flush_req_i (flush_req),
      .flush_done_o(flush_done),
      .pending_o   (cmdq_pending),
      .busy_o      (cmdq_busy)
  );

  lgn_fltq u_fltq (
      .clk_i (unit_clk[GU_FLTQ]),
      .rst_ni(rst_ni),
      .csr   (fq_csr),
      .fault (fault_bus),
      .mem_wr(fltq_wr),
      .perf  (perf_bus),
      .busy_o(fltq_busy)
  );

  lgn_mem_if u_mem_if (
      .clk_i  (unit_clk[GU_MEM]),
      .rst_ni (rst_ni),
      .ptw_rd (ptw_rd),
      .ctx_rd (ctx_rd),
      .cmdq_rd(cmdq_rd),
      .ptw_wr (ptw_wr),
      .cmdq_wr(cmdq_wr),
      .fltq_wr(fltq_wr),
      .prq_wr (prq_wr),
      .mem    (walk_bus),
      .busy_o (mem_busy)
  );

  lgn_regs u_regs (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .apb       (apb_bus),
      .cfg       (cfg_bus),
      .cq        (cq_csr),
      .fq        (fq_csr),
      .pq        (pq_csr),
      .perf      (perf_bus),
      .quiesced_i(quiesced),
      .irq_o     (irq_o)
  );

  // page-request unit
  logic prq_busy;
  logic prq_pending;
  logic prq_valid;

  lgn_prq u_prq (
      .clk_i    (unit_clk[GU_PRQ]),
      .rst_ni   (rst_ni),
      .ports    (prq_port),
      .req_out  (prq_req),
      .path_in  (prq_path),
      .prgr_in  (prgr),
      .mem_wr   (prq_wr),
      .csr      (pq_csr),
      .sync     (sync_bus),
      .perf     (perf_bus),
      .hold_i   (tbu_hold),
      .pending_o(prq_pending),
      .busy_o   (prq_busy)
  );

  assign prq_valid = s0_prq_valid | s1_prq_valid | s2_prq_valid | s3_prq_valid;

  // busy flags and arriving valids for the clock enables
  assign unit_busy[GU_ARB] = arb_busy;
  assign unit_busy[GU_CTX] = ctx_busy;
  assign unit_busy[GU_TLB] = tlb_busy;
  assign unit_busy[GU_WC] = wc_busy;
  assign unit_busy[GU_PTW] = ptw_busy;
  assign unit_busy[GU_CMDQ] = cmdq_busy;
  assign unit_busy[GU_FLTQ] = fltq_busy;
  assign unit_busy[GU_MEM] = mem_busy;
  assign unit_busy[GU_PRQ] = prq_busy;

  assign unit_wake[GU_ARB] = tlb_rsp.valid | ptw_rsp.valid | marker.valid | credit.valid |
      (|tbu_req_valid) | prq_req.valid;

  assign unit_wake[GU_CTX] = arb_req.valid | cmd_op.valid | pred_update.valid | ctx_rd.rsp_valid;
  assign unit_wake[GU_TLB] = pipe_op.valid | tlb_fill.valid;
  assign unit_wake[GU_WC] = inval.valid | wc_bus.lookup_valid | wc_bus.fill_valid;
  assign unit_wake[GU_PTW] = walk_req.valid | inval.valid | ptw_rd.rsp_valid | ptw_wr.rsp_valid;
  assign unit_wake[GU_CMDQ] = cmdq_pending | cq_csr.err_clear | cq_csr.resume_valid | pin_rsp.valid |
      pin_fill.valid | flush_req |
      cmdq_rd.rsp_valid | cmdq_wr.rsp_valid;
  assign unit_wake[GU_FLTQ] = fault_bus.valid | fltq_wr.rsp_valid | fq_csr.msi_send;
  assign unit_wake[GU_MEM] = ptw_rd.req_valid | ctx_rd.req_valid | cmdq_rd.req_valid |
      ptw_wr.req_valid | cmdq_wr.req_valid | fltq_wr.req_valid | prq_wr.req_valid |
      walk_bus.r_valid | walk_bus.b_valid;
  assign unit_wake[GU_PRQ] = prq_valid | prq_path.outcome_valid | prq_path.inval_valid |
      prgr.valid | prq_wr.rsp_valid | pq_csr.msi_send;

  // power controller
  lgn_pwr_ctrl u_pwr_ctrl (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .cfg                  (cfg_bus),
      .qreqn_i              (qreqn_i),
      .qacceptn_o           (qacceptn_o),
      .qdeny_o              (qdeny_o),
      .qactive_o            (qactive_o),
      .unit_busy_i          (unit_busy),
      .unit_wake_i          (unit_wake),
      .clk_en_o             (clk_en),
      .tbu_stalled_i        (tbu_stalled),
      .tbu_addr_pending_i   (tbu_addr_pending),
      .upstream_addr_valid_i(upstream_addr_valid),
      .apb_select_i         (apb_psel),
      .cmdq_pending_i       (cmdq_pending),
      .prq_pending_i        (prq_pending),
      .prq_valid_i          (prq_valid),
      .tbu_hold_o           (tbu_hold),
      .cmdq_hold_o          (cmdq_hold),
      .flush_req_o          (flush_req),
      .flush_done_i         (flush_done),
      .perf                 (perf_bus),
      .quiesced_o           (quiesced)
  );

endmodule
