module lgn_mem_if_chk
  import lgn_pkg::*;
#(
    parameter int unsigned SLOTS = 8
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    // walker port
    input logic                  ar_valid,
    input logic                  ar_ready,
    input logic [  MEM_ID_W-1:0] ar_id,
    input logic [      PA_W-1:0] ar_addr,
    input logic [     LEN_W-1:0] ar_len,
    input logic [           2:0] ar_size,
    input logic [           1:0] ar_burst,
    input logic                  aw_valid,
    input logic                  aw_ready,
    input logic [  MEM_ID_W-1:0] aw_id,
    input logic [      PA_W-1:0] aw_addr,
    input logic [     LEN_W-1:0] aw_len,
    input logic [           2:0] aw_size,
    input logic [           1:0] aw_burst,
    input logic [           5:0] aw_atop,
    input logic                  w_valid,
    input logic                  w_ready,
    input logic [MEM_DATA_W-1:0] w_data,
    input logic [MEM_STRB_W-1:0] w_strb,
    input logic                  w_last,
    input logic                  r_take,
    input logic [           2:0] r_slot,
    input logic                  b_take,
    // outstanding state
    input logic [     SLOTS-1:0] read_busy,
    input logic                  ctx_tag_empty,
    input logic                  cmdq_rd_tag_empty,
    input logic                  cmdq_wr_tag_empty,
    input logic                  fltq_tag_empty,
    input logic                  prq_tag_empty,
    input logic                  ptw_write_busy,
    input logic                  ptw_write_atomic,
    input logic [           2:0] ptw_write_slot,
    input logic                  ptw_write_b_seen,
    input logic                  ptw_write_r_seen,
    // requests and responses
    input logic                  ptw_rd_req_valid,
    input logic [ MEM_TAG_W-1:0] ptw_rd_req_tag,
    input logic                  ptw_wr_req_valid,
    input logic [ MEM_TAG_W-1:0] ptw_wr_req_tag,
    input logic                  r_to_ptw,
    input logic                  r_to_ctx,
    input logic                  r_to_cmdq,
    input logic                  r_is_atomic,
    input logic                  b_to_ptw,
    input logic                  b_to_cmdq,
    input logic                  b_to_fltq,
    input logic                  b_to_prq,
    // page-request writer
    input logic                  prq_req_valid,
    input logic                  prq_req_ready,
    input logic                  prq_rsp_valid
);

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // handshakes hold until accepted
  ar_stable :
  assert property (ar_valid && !ar_ready |=> ar_valid && $stable(
      {ar_id, ar_addr, ar_len, ar_size, ar_burst}
  ));
  aw_stable :
  assert property (aw_valid && !aw_ready |=> aw_valid && $stable(
      {aw_id, aw_addr, aw_len, aw_size, aw_burst, aw_atop}
  ));
  w_stable :
  assert property (w_valid && !w_ready |=> w_valid && $stable({w_data, w_strb, w_last}));

  // An INCR burst stays in its 4 KiB page. A WRAP burst stays in its aligned block of 2, 4, 8 or
  // 16 beats, which a legal length and a start at a beat boundary give.
  function automatic logic burst_bounded(input logic [PAGE_W-1:0] offset,
                                         input logic [LEN_W-1:0] len, input logic [2:0] size,
                                         input logic [1:0] burst);
    logic [PAGE_W-1:0] beat_mask;
    beat_mask = (PAGE_W'(1) << size) - PAGE_W'(1);
    if (burst == AXI_BURST_WRAP) begin
      return (len inside {8'd1, 8'd3, 8'd7, 8'd15}) && ((offset & beat_mask) == '0);
    end
    return 32'(offset >> size) + 32'(len) < ((32'd1 << PAGE_W) >> size);
  endfunction

  ar_within_page :
  assert property (ar_valid |-> burst_bounded(ar_addr[PAGE_W-1:0], ar_len, ar_size, ar_burst));
  aw_within_page :
  assert property (aw_valid |-> burst_bounded(aw_addr[PAGE_W-1:0], aw_len, aw_size, aw_burst));

  // reads are INCR of 8-byte beats, writes INCR, and 4 bytes only for a single-beat MSI
  ar_kind :
  assert property (ar_valid |-> ar_burst == AXI_BURST_INCR && ar_size == AXI_SIZE_8B);
  aw_kind :
  assert property (aw_valid && aw_atop == '0 |-> aw_burst == AXI_BURST_INCR &&
                   (aw_size == AXI_SIZE_8B || (aw_size == AXI_SIZE_4B && aw_len == '0)));

  // an AtomicCompare wraps when its compare value is the upper doubleword of its 16 bytes
  aw_atomic_form :
  assert property (aw_valid && aw_atop != '0 |-> aw_atop == ATOP_COMPARE && aw_len == 8'd1 &&
                   aw_size == AXI_SIZE_8B && aw_addr[2:0] == '0 &&
                   aw_burst == (aw_addr[3] ? AXI_BURST_WRAP : AXI_BURST_INCR));

  // every response belongs to an outstanding transaction
  r_outstanding :
  assert property (r_take |-> r_to_ptw || r_to_ctx || r_to_cmdq || r_is_atomic);
  b_outstanding :
  assert property (b_take |-> b_to_ptw || b_to_cmdq || b_to_fltq || b_to_prq);
  r_ptw_outstanding :
  assert property (r_to_ptw |-> read_busy[r_slot]);
  r_ctx_outstanding :
  assert property (r_to_ctx |-> !ctx_tag_empty);
  r_cmdq_outstanding :
  assert property (r_to_cmdq |-> !cmdq_rd_tag_empty);
  b_cmdq_outstanding :
  assert property (b_to_cmdq |-> !cmdq_wr_tag_empty);
  b_fltq_outstanding :
  assert property (b_to_fltq |-> !fltq_tag_empty);
  b_prq_outstanding :
  assert property (b_to_prq |-> !prq_tag_empty);

  // page-request writer: taken only when asked, sent with its own ID
  prq_ready_with_valid :
  assert property (prq_req_ready |-> prq_req_valid);
  prq_write_id :
  assert property (prq_req_ready |=> aw_valid && aw_id == MEM_ID_PRQ && aw_atop == '0);
  prq_response_once :
  assert property (prq_rsp_valid |-> $past(b_to_prq));

  b_ptw_once :
  assert property (b_to_ptw |-> !ptw_write_b_seen);
  r_atomic_once :
  assert property (r_is_atomic && r_take |-> !ptw_write_r_seen && ptw_write_busy);

  // a walk slot has one transaction outstanding
  ptw_read_slot_free :
  assert property (ptw_rd_req_valid |-> !read_busy[ptw_rd_req_tag] &&
                   !(ptw_write_busy && ptw_write_slot == ptw_rd_req_tag));
  ptw_write_slot_free :
  assert property (ptw_wr_req_valid |-> !read_busy[ptw_wr_req_tag]);
  atomic_without_read :
  assert property (ptw_write_busy && ptw_write_atomic |-> !read_busy[ptw_write_slot]);

endmodule
