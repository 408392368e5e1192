module lgn_ptw_respond
  import lgn_pkg::*;
  import lgn_ptw_pkg::*;
#(
    parameter int unsigned WALK_SLOTS = lgn_pkg::WALK_SLOTS,
    parameter int unsigned SLOT_W     = $clog2(WALK_SLOTS)
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 inval_i,
    input  logic                [WALK_SLOTS-1:0] request_i,
    output logic                [WALK_SLOTS-1:0] grant_o,
    output logic                [    SLOT_W-1:0] slot_o,
    output logic                                 load_o,
    input  walk_result_t                         walk_i,
    input  waiter_t                              waiter_i,
    input  logic                                 first_i,
           lgn_stream_if.source                  rsp_out,
           lgn_flow_if.source                    fill_out,
    output logic                                 stale_o,
    output logic                                 busy_o
);

  logic any;
  logic respond_valid;
  crsp_t respond_data;
  tlb_entry_t entry;

  assign load_o = any && (!respond_valid || rsp_out.ready);

  lgn_rr_arb #(
      .N(WALK_SLOTS)
  ) u_respond_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (request_i),
      .advance_i    (load_o),
      .grant_o      (grant_o),
      .grant_index_o(slot_o),
      .grant_valid_o(any)
  );

  assign entry = walk_entry(
      walk_i.mode,
      walk_i.vmid,
      walk_i.asid,
      walk_i.vpn,
      walk_i.ppn,
      walk_i.s1_level,
      walk_i.s2_level,
      walk_i.s1_perm,
      walk_i.s2_perm,
      walk_i.s1_dirty,
      walk_i.s2_dirty,
      walk_i.s1_global
  );

  // one answer per waiting request
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      respond_valid <= 1'b0;
    end else if (load_o) begin
      respond_valid <= 1'b1;
    end else if (rsp_out.ready) begin
      respond_valid <= 1'b0;
    end
  end

  // an answer waiting for the router still turns stale on an invalidation
  always_ff @(posedge clk_i) begin
    if (load_o) begin
      respond_data <= '{
          kind: CRSP_XLATE,
          req: waiter_i.req,
          stale: walk_i.stale || inval_i,
          status: walk_i.fault ? XS_FAULT : XS_OK,
          entry: walk_i.fault ? tlb_entry_t'('0) : entry,
          cause: walk_i.fault ? walk_i.cause : CAUSE_NONE,
          s1_table: walk_i.fault && walk_i.s1_table_fault,
          gppn: (walk_i.fault && walk_i.cause == CAUSE_GUEST_PAGE_FAULT) ? walk_i.fault_gppn : '0,
          ctx_stall: waiter_i.ctx_stall,
          ctx_suppress: waiter_i.ctx_suppress,
          ctx_pide: waiter_i.ctx_pide,
          ctx_pre: waiter_i.ctx_pre,
          pin_done: 1'b0,
          inval: inval_t'('0)
      };
    end else if (inval_i) begin
      respond_data.stale <= 1'b1;
    end
  end

  assign rsp_out.valid = respond_valid;
  assign rsp_out.data  = respond_data;

  // main-TLB fill with the first answer of a fresh walk
  logic fill_load;
  logic fill_valid;
  tlb_fill_t fill_data;

  assign fill_load = load_o && first_i && !walk_i.fault && !walk_i.stale && !inval_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fill_valid <= 1'b0;
    end else begin
      fill_valid <= fill_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_load) begin
      fill_data <= '{entry: entry, ctx_idx: walk_i.ctx_idx, pin: 1'b0, replace: '0};
    end
  end

  // an invalidation in the cycle of the fill drops it, as it drops every queued fill
  assign fill_out.valid = fill_valid && !inval_i;
  assign fill_out.data = fill_data;

  assign stale_o = respond_valid && respond_data.stale;
  assign busy_o = respond_valid || fill_valid;

endmodule
