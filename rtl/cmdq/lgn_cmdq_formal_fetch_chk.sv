module lgn_cmdq_formal_fetch_chk
  import lgn_pkg::*;
  import lgn_cmdq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [QUEUE_IDX_W-1:0] head,
    input logic [QUEUE_IDX_W-1:0] tail,
    input logic [QUEUE_IDX_W-1:0] mask,
    input logic                   flush,

    input logic                     rd_ready,
    input logic                     rd_rsp_valid,
    input logic                     req_valid,
    input logic [MEM_RD_BEAT_W-1:0] req_beats,
    input logic                     reading,
    input logic                     discard,
    input logic                     fill_second,
    input logic [  CMDQ_SLOT_W-1:0] fill_slot,
    input logic                     beat_fill,
    input logic [ CMDQ_COUNT_W-1:0] count,
    input logic [  QUEUE_IDX_W-1:0] fetch_index,
    input logic [   CMDQ_SLOTS-1:0] valid
);

  // beats outstanding of the accepted read
  logic [MEM_RD_BEAT_W:0] rd_left;
  logic                   rd_left_zero;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_left <= '0;
    end else if (req_valid && rd_ready) begin
      rd_left <= (MEM_RD_BEAT_W + 1)'(req_beats) + 1'b1;
    end else if (rd_rsp_valid) begin
      rd_left <= rd_left - 1'b1;
    end
  end

  assign rd_left_zero = rd_left == '0;

  // slots from the head up to the one being filled are valid and no others, the read in flight
  // ends at the fetch index, and the fetch index never passes the tail
  logic [ MEM_RD_BEAT_W:0] beats_left;
  logic [CMDQ_COUNT_W-1:0] in_flight;
  logic [CMDQ_COUNT_W-1:0] filled;
  logic [ CMDQ_SLOT_W-1:0] slot_mask;
  logic [ CMDQ_SLOT_W-1:0] expected_slot;
  logic [  CMDQ_SLOTS-1:0] expected_valid;

  assign beats_left = req_valid ? (MEM_RD_BEAT_W + 1)'(req_beats) + 1'b1 : rd_left;
  assign in_flight = (reading && !discard) ?
      CMDQ_COUNT_W'((beats_left + (MEM_RD_BEAT_W + 1)'(fill_second)) >> 1) : '0;
  assign filled = count - in_flight;
  assign slot_mask = mask[CMDQ_SLOT_W-1:0];
  assign expected_slot = (head[CMDQ_SLOT_W-1:0] + CMDQ_SLOT_W'(filled)) & slot_mask;

  always_comb begin
    for (int slot = 0; slot < CMDQ_SLOTS; slot++) begin
      expected_valid[slot] = (CMDQ_SLOT_W'(slot) & ~slot_mask) == '0 &&
          CMDQ_COUNT_W'((CMDQ_SLOT_W'(slot) - head[CMDQ_SLOT_W-1:0]) & slot_mask) < filled;
    end
  end

  a_read_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reading ? (req_valid ? (rd_left_zero && !fill_second) :
                             (!rd_left_zero && fill_second == rd_left[0])) :
                (!req_valid && rd_left_zero))
  else $error("command read state differs from the beats outstanding");

  a_read_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid |-> req_beats[0])
  else $error("command read of an odd number of beats");

  a_discard :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      discard |-> reading && count == '0 && valid == '0 && fetch_index == head)
  else $error("discarding read with commands buffered");

  a_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      count != '0 |-> (head & ~mask) == '0 && (fetch_index & ~mask) == '0 &&
      count <= CMDQ_COUNT_W'(CMDQ_SLOTS) && QUEUE_IDX_W'(count) <= mask &&
      QUEUE_IDX_W'(count) == ((fetch_index - head) & mask))
  else $error("buffered count differs from the fetch index");

  a_tail :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !flush |-> QUEUE_IDX_W'(count) <= ((tail - head) & mask))
  else $error("commands fetched past the tail");

  a_idle_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count == '0 |-> fetch_index == head)
  else $error("fetch index away from an empty buffer's head");

  a_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reading && !discard |-> in_flight != '0 && in_flight <= count && fill_slot == expected_slot &&
      rd_left <= (MEM_RD_BEAT_W + 1)'(req_beats) + 1'b1 &&
      (mask >= QUEUE_IDX_W'(CMDQ_SLOTS - 1) ||
       CMDQ_COUNT_W'(fill_slot) + in_flight <= CMDQ_COUNT_W'(slot_mask) + 1'b1))
  else $error("read in flight does not end at the fetch index");

  a_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid == expected_valid)
  else $error("valid slots differ from the commands between head and fill");

  a_fill_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_fill |-> !valid[fill_slot])
  else $error("command read beat written into a valid slot");

endmodule
