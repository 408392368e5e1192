module lgn_cmdq_chk
  import lgn_pkg::*;
  import lgn_cmdq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                        op_valid,
    input logic                        op_ready,
    input cmd_op_t                     op,
    input logic                        marker_valid,
    input logic                        marker_ready,
    input marker_t                     marker,
    input logic                        rd_valid,
    input logic                        rd_ready,
    input logic    [         PA_W-1:0] rd_addr,
    input logic    [MEM_RD_BEAT_W-1:0] rd_beats,
    input logic                        rd_rsp_valid,
    input logic                        reading,
    input logic                        wr_valid,
    input logic                        wr_ready,
    input logic    [         PA_W-1:0] wr_addr,
    input logic                        wr_rsp_valid,
    input logic                        msi_wait,
    input logic                        pin_valid,
    input logic                        pin_wait,
    input logic                        pin_fill_valid,
    input logic                        pin_fill_wait,
    input logic                        pin_fill_held,
    input logic                        inval_done,
    input logic    [              1:0] inval_count,
    input logic                        resume_valid,
    input logic                        resume_full,
    input logic    [ CMDQ_COUNT_W-1:0] buffered,
    input logic    [  QUEUE_IDX_W-1:0] head,
    input logic    [  QUEUE_IDX_W-1:0] mask,
    input logic                        retire,
    input logic                        fetch_flush,
    input logic                        flush_done,
    input logic                        err,
    input logic                        hold,
    input logic                        enabled,
    input logic                        idle,

    input logic                   prgr_valid,
    input logic                   prgr_accept,
    input logic                   prgr_full,
    input logic                   prgr_start,
    input logic                   prgr_take,
    input logic                   head_marked,
    input logic                   sync_head,
    input logic [CMDQ_SLOT_W-1:0] prgr_slot,
    input logic [ CMDQ_SLOTS-1:0] slot_valid,
    input logic [ CMDQ_SLOTS-1:0] slot_marked,
    input logic [ CMDQ_SLOTS-1:0] slot_fetch_err,
    input logic [ CMDQ_SLOTS-1:0] slot_legal,
    input logic [ CMDQ_SLOTS-1:0] slot_prgr,
    input logic [ CMDQ_SLOTS-1:0] slot_barrier,
    input logic [           63:0] slot_dw0      [CMDQ_SLOTS],
    input logic [           63:0] slot_dw1      [CMDQ_SLOTS]
);

  // handshakes
  a_op_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      op_valid && !op_ready |=> op_valid && $stable(
      op
  ))
  else $error("command operation dropped or changed before it was taken");

  a_marker_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      marker_valid && !marker_ready |=> marker_valid && $stable(
      marker
  ))
  else $error("marker dropped or changed before it was taken");

  a_read_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_valid && !rd_ready |=> rd_valid && $stable(
      rd_addr
  ) && $stable(
      rd_beats
  ))
  else $error("command read request dropped or changed before it was taken");

  a_write_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_valid && !wr_ready |=> wr_valid && $stable(
      wr_addr
  ))
  else $error("sync write request dropped or changed before it was taken");

  // responses only where they are expected
  a_read_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_rsp_valid |-> reading)
  else $error("command read beat without a read outstanding");

  a_write_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_rsp_valid |-> msi_wait)
  else $error("write response while no sync write is outstanding");

  a_pin_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pin_valid |-> pin_wait)
  else $error("pin answer while no pin is outstanding");

  // one fill report for each execution of a PIN, kept until it decides
  a_pin_fill_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pin_fill_valid |-> pin_fill_wait && !pin_fill_held)
  else $error("PIN fill report while no PIN waits for one");

  // counters and buffers
  a_inval_done_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inval_done |-> inval_count != '0)
  else $error("inval_done without an invalidation outstanding");

  a_inval_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inval_count <= 2'd1)
  else $error("more than one invalidation outstanding");

  a_pin_after_scan :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      op_valid && op.kind == COP_PIN |-> inval_count == '0)
  else $error("PIN operation while an invalidation has not finished its scan");

  a_resume_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) resume_valid |-> !resume_full)
  else $error("resume register write lost, queue full");

  a_buffer_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) buffered <= CMDQ_COUNT_W'(CMDQ_SLOTS))
  else $error("command buffer over its size");

  a_retire_buffered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retire |-> buffered != '0)
  else $error("command retired from an empty buffer");

  a_head_in_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni) enabled |-> (head & ~mask) == '0)
  else $error("head outside the ring");

  // control
  a_retire_not_flushed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retire |-> !fetch_flush)
  else $error("retire and buffer flush in one cycle");

  a_flush_done_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_done |=> !flush_done)
  else $error("flush_done longer than one cycle");

  a_flush_done_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_done |-> hold && idle)
  else $error("flush finished while the queue was not held and idle");

  a_halt_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) err && idle |=> !retire)
  else $error("command retired while halted");

  // page responses
  a_prgr_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) prgr_valid == $past(
      prgr_start || prgr_take
  ))
  else $error("PRGR valid without one PRGR executed in the cycle before");

  a_prgr_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) prgr_full == (prgr_valid && !prgr_accept))
  else $error("prgr_full differs from a refused PRGR");

  a_prgr_head_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prgr_start |-> !head_marked && !prgr_take ##1 !prgr_start)
  else $error("PRGR at the head executed again");

  a_prgr_early_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) prgr_take |-> !slot_marked[prgr_slot])
  else $error("early PRGR executed again");

  // flip marker of the sync at the head taken, until the sync retires or stops on an error
  logic flipped_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || retire || idle) begin
      flipped_q <= 1'b0;
    end else if (marker_valid && marker_ready && marker.kind == MARK_FLIP) begin
      flipped_q <= 1'b1;
    end
  end

  a_prgr_early_flip :
  assert property (@(posedge clk_i) disable iff (!rst_ni) prgr_take |-> sync_head && flipped_q)
  else $error("early PRGR before the waiting sync took its flip marker");

  // every slot from the head to an early PRGR was read without error and holds no SYNC
  logic [CMDQ_SLOT_W-1:0] head_slot;
  logic early_clear;

  assign head_slot = head[CMDQ_SLOT_W-1:0];

  always_comb begin
    early_clear = 1'b1;
    for (int k = 1; k <= RESUME_WINDOW; k++) begin
      if (CMDQ_SLOT_W'(k) < CMDQ_SLOT_W'(prgr_slot - head_slot)) begin
        if (!slot_valid[CMDQ_SLOT_W'(head_slot+k)] || slot_fetch_err[CMDQ_SLOT_W'(head_slot+k)] ||
            slot_dw0[CMDQ_SLOT_W'(head_slot+k)][7:0] == OP_SYNC) begin
          early_clear = 1'b0;
        end
      end
    end
  end

  a_prgr_early_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prgr_take |-> early_clear && (prgr_slot - head_slot) != '0 &&
      (prgr_slot - head_slot) <= CMDQ_SLOT_W'(RESUME_WINDOW) && slot_valid[prgr_slot] &&
      !slot_fetch_err[prgr_slot] && slot_dw0[prgr_slot][7:0] == OP_PRGR &&
      cmd_legal(
      slot_dw0[prgr_slot], slot_dw1[prgr_slot]
  ))
  else $error("early PRGR outside the window, behind a SYNC or not a legal PRGR");

  // slot flags against the commands they were decoded from
  logic flags_kept;

  always_comb begin
    flags_kept = 1'b1;
    for (int slot = 0; slot < CMDQ_SLOTS; slot++) begin
      if (slot_valid[slot] && (slot_legal[slot] != cmd_legal(
              slot_dw0[slot], slot_dw1[slot]
          ) || slot_prgr[slot] !=
              (!slot_fetch_err[slot] && slot_legal[slot] && slot_dw0[slot][7:0] == OP_PRGR) ||
              slot_barrier[slot] != (slot_fetch_err[slot] || slot_dw0[slot][7:0] == OP_SYNC))) begin
        flags_kept = 1'b0;
      end
    end
  end

  a_slot_flags :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flags_kept)
  else $error("command buffer flags differ from the commands");

  cp_prgr_early :
  cover property (@(posedge clk_i) disable iff (!rst_ni) prgr_take);

  cp_prgr_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) prgr_valid && !prgr_accept);

  // reset clears every slot flag of the command buffer
  a_slot_flags_reset :
  assert property (@(posedge clk_i) !rst_ni |=> (slot_valid == '0) && (slot_marked == '0) &&
      (slot_fetch_err == '0) && (slot_legal == '0) && (slot_prgr == '0) && (slot_barrier == '0))
  else $error("command buffer slot flags not cleared by reset");

endmodule
