module lgn_regs_chk
  import lgn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                    psel,
    input logic                    penable,
    input logic [  APB_ADDR_W-1:0] paddr,
    input logic                    pwrite,
    input logic [             3:0] pstrb,
    input logic                    pready,
    input logic                    pslverr,
    input logic [  APB_DATA_W-1:0] prdata,
    input logic                    out_of_reset,
    input logic [ QUEUE_IDX_W-1:0] cq_tail,
    input logic [ QUEUE_IDX_W-1:0] cq_mask,
    input logic [ QUEUE_IDX_W-1:0] fq_head,
    input logic [ QUEUE_IDX_W-1:0] fq_mask,
    input logic [QUEUE_SIZE_W-1:0] cq_size,
    input logic [QUEUE_SIZE_W-1:0] fq_size,
    input logic [             1:0] dir_mode,
    input logic [             1:0] pf_dist,
    input logic                    err_clear,
    input logic                    resume_write,
    input logic                    stall_drop,
    input logic                    drop_held,
    input logic [ QUEUE_IDX_W-1:0] pq_head,
    input logic [ QUEUE_IDX_W-1:0] pq_mask,
    input logic [QUEUE_SIZE_W-1:0] pq_size,
    input logic [       PPN_W-1:0] pq_base,
    input logic                    pq_config_open,
    input logic                    pq_msi_armed,
    input logic                    pq_msi_armed_q,
    input logic                    pq_msi_blocked,
    input logic                    pq_msi_error,
    input logic                    pq_msi_send,
    input logic [             1:0] prq_inc,
    input logic [             1:0] prq_clear,
    input logic [  APB_DATA_W-1:0] prq_record_count,
    input logic [  APB_DATA_W-1:0] prq_auto_count
);

  a_ready_in_access :
  assert property (@(posedge clk_i) pready |-> psel && penable && out_of_reset)
  else $error("pready outside an access phase or in reset");

  a_no_wait_states :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      psel && penable && out_of_reset |-> pready)
  else $error("access phase without pready");

  // counter clears are decoded in the setup phase
  logic setup_q;
  logic [APB_ADDR_W-1:0] setup_addr_q;
  logic setup_write_q;
  logic [3:0] setup_strb_q;
  logic access_stable;

  always_ff @(posedge clk_i) begin
    setup_q <= psel && !penable;
    setup_addr_q <= paddr;
    setup_write_q <= pwrite;
    setup_strb_q <= pstrb;
  end

  assign access_stable = (paddr == setup_addr_q) && (pwrite == setup_write_q) &&
      (pstrb == setup_strb_q);

  a_access_after_setup :
  assert property (@(posedge clk_i) disable iff (!rst_ni) psel && penable |-> setup_q)
  else $error("access phase without a setup phase before it");

  a_stable_into_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) psel && penable |-> access_stable)
  else $error("address, direction or strobes changed between setup and access");

  a_error_with_ready :
  assert property (@(posedge clk_i) pslverr |-> pready)
  else $error("pslverr without pready");

  a_error_reads_zero :
  assert property (@(posedge clk_i) pslverr |-> prdata == '0)
  else $error("error response with read data");

  a_indices_masked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (cq_tail & ~cq_mask) == '0 && (fq_head & ~fq_mask) == '0)
  else $error("queue index outside its ring");

  a_sizes_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cq_size <= QUEUE_SIZE_W'(QUEUE_SIZE_MAX) && fq_size <= QUEUE_SIZE_W'(QUEUE_SIZE_MAX))
  else $error("queue size above the maximum");

  a_pq_index_masked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pq_head & ~pq_mask) == '0)
  else $error("page-request head outside its ring");

  a_pq_size_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pq_size <= QUEUE_SIZE_W'(QUEUE_SIZE_MAX))
  else $error("page-request queue size above the maximum");

  a_pq_config_locked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !pq_config_open |=> $stable(
      {pq_base, pq_size}
  ))
  else $error("PQ_BASE or PQ_SIZE changed while the ring was enabled or busy");

  // page-request MSI
  a_pq_msi_on_rise :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pq_msi_send |-> pq_msi_armed && !pq_msi_armed_q)
  else $error("page-request MSI without a rise of the enabled bits");

  // a failed MSI blocks the next one for as long as the enabled bits stay set
  a_pq_msi_error_blocks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pq_msi_error |=> pq_msi_blocked)
  else $error("failed page-request MSI does not block the next one");

  a_pq_msi_block_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pq_msi_blocked && pq_msi_armed |=> pq_msi_blocked)
  else $error("page-request MSI unblocked before the enabled bits were cleared");

  a_pq_msi_blocked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pq_msi_blocked |-> !pq_msi_send)
  else $error("page-request MSI sent while blocked");

  // page-request counters
  a_prq_record_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) |-> prq_record_count == ($past(
      prq_clear[0]
  ) ? '0 : $past(
      prq_record_count
  ) + APB_DATA_W'($past(
      prq_inc[0]
  ))))
  else $error("PRQ_RECORD missed an event or a clear");

  a_prq_auto_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) |-> prq_auto_count == ($past(
      prq_clear[1]
  ) ? '0 : $past(
      prq_auto_count
  ) + APB_DATA_W'($past(
      prq_inc[1]
  ))))
  else $error("PRQ_AUTO missed an event or a clear");

  a_fields_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dir_mode != 2'd3 && pf_dist != 2'd3)
  else $error("reserved encoding held in CTRL");

  a_pulses :
  assert property (@(posedge clk_i) disable iff (!rst_ni) err_clear |=> !err_clear)
  else $error("error clear pulse longer than one cycle");

  a_drop_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(drop_held && stall_drop && resume_write))
  else $error("terminate request of a lost stalled record dropped");

endmodule
