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
    output logic                                 fill_sent_o,
    output logic                [    SLOT_W-1:0] fill_slot_o,
    output logic                                 stale_o,
    output logic                                 busy_o
);

  logic any;
  logic respond_valid;
  logic respond_hold;
  logic respond_kept;
  logic respond_take;
  crsp_t respond_data;
  tlb_entry_t entry;

  logic fill_load;
  logic fill_valid;
  logic [SLOT_W-1:0] fill_slot;
  tlb_fill_t fill_data;

  assign respond_take = rsp_out.valid && rsp_out.ready;
  assign load_o = any && (!respond_valid || respond_take);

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

  // stale flag of the answer
  logic pin_answer;
  logic fill_now;
  logic answer_stale;

  assign pin_answer = waiter_i.req.pin && !walk_i.fault;
  assign fill_now   = fill_valid && !inval_i && fill_slot == slot_o;

  // a PIN's OK answer is fresh exactly when its walk's fill has left with the pin flag, so the
  // command queue waits for the main TLB's report only when one will come
  always_comb begin
    if (pin_answer && !first_i) begin
      answer_stale = !(walk_i.filled || fill_now);
    end else begin
      answer_stale = walk_i.stale || inval_i;
    end
  end

  // one answer per waiting request
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      respond_valid <= 1'b0;
      respond_hold  <= 1'b0;
      respond_kept  <= 1'b0;
    end else begin
      respond_hold <= load_o && fill_load && waiter_i.req.pin;
      if (load_o) begin
        respond_valid <= 1'b1;
        respond_kept  <= pin_answer && !fill_load;
      end else begin
        if (respond_take) begin
          respond_valid <= 1'b0;
        end
        if (respond_hold) begin
          respond_kept <= 1'b1;
        end
      end
    end
  end

  // an answer waiting for the router still turns stale on an invalidation, except a PIN's OK
  // answer once its fill has been sent or dropped
  always_ff @(posedge clk_i) begin
    if (load_o) begin
      respond_data <= '{
          kind: CRSP_XLATE,
          req: waiter_i.req,
          stale: answer_stale,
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
    end else if (inval_i && !respond_kept) begin
      respond_data.stale <= 1'b1;
    end
  end

  // a PIN answer that carries its walk's fill is held for one cycle, until an invalidation can
  // no longer drop that fill
  assign rsp_out.valid = respond_valid && !respond_hold;
  assign rsp_out.data = respond_data;

  // main-TLB fill with the first answer of a fresh walk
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
      fill_data <= '{
          entry: entry,
          ctx_idx: walk_i.ctx_idx,
          pin: walk_i.pin,
          replace: walk_i.replace
      };
      fill_slot <= slot_o;
    end
  end

  // an invalidation in the cycle of the fill drops it, as it drops every queued fill
  assign fill_out.valid = fill_valid && !inval_i;
  assign fill_out.data = fill_data;
  assign fill_sent_o = fill_out.valid;
  assign fill_slot_o = fill_slot;

  assign stale_o = respond_valid && respond_data.stale;
  assign busy_o = respond_valid || fill_valid;

endmodule
