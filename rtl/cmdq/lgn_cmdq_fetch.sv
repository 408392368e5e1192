module lgn_cmdq_fetch
  import lgn_pkg::*;
  import lgn_cmdq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // ring
    input logic [      PPN_W-1:0] base_ppn_i,
    input logic [QUEUE_IDX_W-1:0] mask_i,
    input logic [QUEUE_IDX_W-1:0] tail_i,
    input logic [CMDQ_SLOT_W-1:0] head_slot_i,

    // control from the executor
    input logic                   fetch_en_i,
    input logic                   flush_i,
    input logic [QUEUE_IDX_W-1:0] flush_index_i,
    input logic                   clear_marks_i,
    input logic                   retire_i,

    lgn_mem_rd_if.requester mem_rd,

    // command at the head
    output logic       head_valid_o,
    output cmd_words_t head_cmd_o,
    output logic       head_fetch_err_o,
    output logic       head_legal_o,
    output logic       head_marked_o,

    // resume look-ahead
    input  logic    ahead_en_i,
    output logic    ahead_valid_o,
    output marker_t ahead_marker_o,
    input  logic    ahead_take_i,

    // PRGR look-ahead
    input  logic  prgr_en_i,
    output logic  prgr_valid_o,
    output prgr_t prgr_o,
    input  logic  prgr_take_i,

    output logic [CMDQ_COUNT_W-1:0] count_o,
    output logic                    reading_o
);

  // slot storage
  logic [63:0] dw0_q[CMDQ_SLOTS];
  logic [63:0] dw1_q[CMDQ_SLOTS];
  logic [CMDQ_SLOTS-1:0] valid_q;
  logic [CMDQ_SLOTS-1:0] fetch_err_q;
  logic [CMDQ_SLOTS-1:0] legal_q;
  logic [CMDQ_SLOTS-1:0] resume_q;
  logic [CMDQ_SLOTS-1:0] prgr_q;
  logic [CMDQ_SLOTS-1:0] barrier_q;
  logic [CMDQ_SLOTS-1:0] marked_q;

  logic [QUEUE_IDX_W-1:0] fetch_idx_q;
  logic [CMDQ_COUNT_W-1:0] count_q;
  logic reading_q;
  logic discard_q;
  logic [CMDQ_SLOT_W-1:0] fill_slot_q;
  logic fill_second_q;
  logic fill_err_q;

  logic req_valid_q;
  logic [PA_W-1:0] req_addr_q;
  logic [MEM_RD_BEAT_W-1:0] req_beats_q;

  logic [CMDQ_SLOT_W-1:0] head_slot;
  logic [CMDQ_SLOTS-1:0] candidate;
  logic [CMDQ_SLOTS-1:0] rotated;
  logic [CMDQ_SLOT_W-1:0] ahead_offset;
  logic [CMDQ_SLOT_W-1:0] ahead_slot;
  logic ahead_found;
  logic [CMDQ_SLOTS-1:0] prgr_candidate;
  logic [CMDQ_SLOTS-1:0] prgr_rotated;
  logic [CMDQ_SLOTS-1:0] barrier_rotated;
  logic [CMDQ_SLOT_W-1:0] prgr_offset;
  logic [CMDQ_SLOT_W-1:0] prgr_slot;
  logic prgr_found;
  logic found_q;
  logic [CMDQ_SLOT_W-1:0] found_offset_q;
  logic [CMDQ_SLOT_W-1:0] found_head_q;
  logic [CMDQ_SLOT_W-1:0] found_slot;
  logic offer_q;
  logic [CMDQ_SLOTS-1:0] found_between;
  logic [CMDQ_SLOTS-1:0] offer_between_q;
  logic [CMDQ_SLOT_W-1:0] offer_head_q;
  logic [CMDQ_SLOT_W-1:0] offer_slot_q;
  prgr_t offer_prgr_q;

  assign head_slot = head_slot_i;

  // burst size: up to four commands, never past the tail, the ring end, a 4 KiB page or the buffer
  localparam int unsigned PAGE_CMD_W = 8;
  localparam int unsigned BURST_IDX_W = $clog2(CMDQ_BURST_MAX);

  logic [QUEUE_IDX_W-1:0] unfetched;
  logic [CMDQ_COUNT_W-1:0] space;
  logic near_ring_end;
  logic near_page_end;
  logic [BURST_IDX_W-1:0] limit_minus_one;
  logic [CMDQ_BURST_W-1:0] limit;
  logic [CMDQ_BURST_W-1:0] burst;
  logic issue;

  assign unfetched = (tail_i - fetch_idx_q) & mask_i;
  assign space = CMDQ_COUNT_W'(CMDQ_SLOTS) - count_q;

  // Rings and pages are powers of two of at least four commands or smaller than four, so the
  // ring end and the page end limit a read only within the last four entries, and the limit
  // there is read from the low index bits instead of a subtraction from the ring size.
  assign near_ring_end = &(fetch_idx_q[QUEUE_IDX_W-1:BURST_IDX_W] | ~mask_i[QUEUE_IDX_W-1:BURST_IDX_W]);
  assign near_page_end = &fetch_idx_q[PAGE_CMD_W-1:BURST_IDX_W];

  always_comb begin
    if (near_ring_end) begin
      limit_minus_one = mask_i[BURST_IDX_W-1:0] & ~fetch_idx_q[BURST_IDX_W-1:0];
    end else if (near_page_end) begin
      limit_minus_one = ~fetch_idx_q[BURST_IDX_W-1:0];
    end else begin
      limit_minus_one = '1;
    end
  end

  assign limit = CMDQ_BURST_W'(limit_minus_one) + 1'b1;

  always_comb begin
    burst = limit;
    if (unfetched < QUEUE_IDX_W'(burst)) begin
      burst = CMDQ_BURST_W'(unfetched);
    end
    if (space < CMDQ_COUNT_W'(burst)) begin
      burst = CMDQ_BURST_W'(space);
    end
  end

  assign issue = fetch_en_i && !flush_i && !reading_q && (burst != '0);

  // read request, held until accepted
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else if (issue) begin
      req_valid_q <= 1'b1;
    end else if (mem_rd.req_ready) begin
      req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      req_addr_q <= {
        base_ppn_i + PPN_W'(fetch_idx_q[QUEUE_IDX_W-1:PAGE_CMD_W]),
        fetch_idx_q[PAGE_CMD_W-1:0],
        4'b0000
      };
      req_beats_q <= MEM_RD_BEAT_W'({burst, 1'b0} - 1'b1);
    end
  end

  assign mem_rd.req_valid = req_valid_q;
  assign mem_rd.req_addr  = req_addr_q;
  assign mem_rd.req_beats = req_beats_q;
  assign mem_rd.req_tag   = '0;

  // response beats, two per command
  logic beat;
  logic beat_fill;
  logic [63:0] beat_dw0;
  logic beat_err;

  assign beat = mem_rd.rsp_valid && reading_q;
  assign beat_fill = beat && !discard_q;
  assign beat_dw0 = dw0_q[fill_slot_q];
  assign beat_err = fill_err_q || mem_rd.rsp_err;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reading_q <= 1'b0;
      discard_q <= 1'b0;
      fill_slot_q <= '0;
      fill_second_q <= 1'b0;
      fill_err_q <= 1'b0;
    end else begin
      if (issue) begin
        reading_q <= 1'b1;
        fill_slot_q <= fetch_idx_q[CMDQ_SLOT_W-1:0];
        fill_second_q <= 1'b0;
        fill_err_q <= 1'b0;
      end else if (beat) begin
        fill_second_q <= !fill_second_q;
        fill_err_q <= fill_second_q ? 1'b0 : mem_rd.rsp_err;
        if (fill_second_q) begin
          fill_slot_q <= fill_slot_q + 1'b1;
        end
        if (mem_rd.rsp_last) begin
          reading_q <= 1'b0;
          discard_q <= 1'b0;
        end
      end
      if (flush_i && reading_q && !(beat && mem_rd.rsp_last)) begin
        discard_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_fill) begin
      if (fill_second_q) begin
        dw1_q[fill_slot_q] <= mem_rd.rsp_data;
      end else begin
        dw0_q[fill_slot_q] <= mem_rd.rsp_data;
      end
    end
  end

  // slot flags
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q <= '0;
      fetch_err_q <= '0;
      legal_q <= '0;
      resume_q <= '0;
      prgr_q <= '0;
      barrier_q <= '0;
      marked_q <= '0;
      fetch_idx_q <= '0;
      count_q <= '0;
    end else begin
      if (flush_i) begin
        valid_q <= '0;
        fetch_idx_q <= flush_index_i;
        count_q <= '0;
      end else begin
        if (beat_fill && fill_second_q) begin
          valid_q[fill_slot_q] <= 1'b1;
          fetch_err_q[fill_slot_q] <= beat_err;
          legal_q[fill_slot_q] <= cmd_legal(beat_dw0, mem_rd.rsp_data);
          resume_q[fill_slot_q] <= !beat_err && (beat_dw0[7:0] == OP_RESUME) && cmd_legal(
              beat_dw0, mem_rd.rsp_data
          );
          prgr_q[fill_slot_q] <= !beat_err && (beat_dw0[7:0] == OP_PRGR) && cmd_legal(
              beat_dw0, mem_rd.rsp_data
          );
          barrier_q[fill_slot_q] <= beat_err || (beat_dw0[7:0] == OP_SYNC);
        end
        if (retire_i) begin
          valid_q[head_slot] <= 1'b0;
        end
        if (issue) begin
          fetch_idx_q <= (fetch_idx_q + QUEUE_IDX_W'(burst)) & mask_i;
        end
        count_q <= count_q + CMDQ_COUNT_W'(issue ? burst : '0) - CMDQ_COUNT_W'(retire_i);
      end

      // marks survive a flush so that a restart never repeats an early resume
      if (clear_marks_i) begin
        marked_q <= '0;
      end else begin
        if (ahead_take_i && ahead_valid_o) begin
          marked_q[ahead_slot] <= 1'b1;
        end
        // an offer names this cycle's search result, so the registered slot is the one taken
        if (prgr_take_i && prgr_valid_o) begin
          marked_q[offer_slot_q] <= 1'b1;
        end
        if (retire_i && !flush_i) begin
          marked_q[head_slot] <= 1'b0;
        end
      end
    end
  end

  // head slot
  assign head_valid_o = valid_q[head_slot];
  assign head_cmd_o = '{dw1: dw1_q[head_slot], dw0: dw0_q[head_slot]};
  assign head_fetch_err_o = fetch_err_q[head_slot];
  assign head_legal_o = legal_q[head_slot];
  assign head_marked_o = marked_q[head_slot];

  // first unexecuted resume among the eight slots after the head

  assign candidate = valid_q & resume_q & ~marked_q;
  assign rotated = (candidate >> head_slot) | (candidate << (CMDQ_SLOTS - 32'(head_slot)));

  always_comb begin
    ahead_found  = 1'b0;
    ahead_offset = '0;
    for (int k = RESUME_WINDOW; k >= 1; k--) begin
      if (rotated[k]) begin
        ahead_found  = 1'b1;
        ahead_offset = CMDQ_SLOT_W'(k);
      end
    end
  end

  assign ahead_slot = head_slot + ahead_offset;
  assign ahead_valid_o = ahead_en_i && ahead_found;
  assign ahead_marker_o = cmd_resume(dw0_q[ahead_slot]);

  // first unexecuted PRGR among the eight slots after the head, with no SYNC before it
  assign prgr_candidate = valid_q & prgr_q & ~marked_q;
  assign prgr_rotated = (prgr_candidate >> head_slot) |
      (prgr_candidate << (CMDQ_SLOTS - 32'(head_slot)));

  // A slot with a read error may hold a SYNC, so it stops the search as a SYNC does. Any other
  // illegal command does not, because the queue halts on it only when the head gets there.
  assign barrier_rotated = ((valid_q & barrier_q) >> head_slot) |
      ((valid_q & barrier_q) << (CMDQ_SLOTS - 32'(head_slot)));

  always_comb begin
    logic blocked;
    blocked = 1'b0;
    prgr_found = 1'b0;
    prgr_offset = '0;
    for (int k = 1; k <= RESUME_WINDOW; k++) begin
      if (prgr_rotated[k] && !blocked && !prgr_found) begin
        prgr_found  = 1'b1;
        prgr_offset = CMDQ_SLOT_W'(k);
      end
      blocked = blocked || barrier_rotated[k];
    end
  end

  assign prgr_slot = head_slot + prgr_offset;

  // The search result is registered, the slot's command is read and decoded from that register
  // in the next cycle and registered again, and the PRGR is offered only while this cycle's search
  // still finds the same slot. A PRGR is offered two cycles after the search first finds it, and
  // neither the search nor the offer shares a cycle with the command's read.

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      found_q <= 1'b0;
      offer_q <= 1'b0;
    end else begin
      found_q <= prgr_found;
      offer_q <= found_q;
    end
  end

  assign found_slot = found_head_q + found_offset_q;

  // the slots between the head and the found PRGR, which must still hold no PRGR and no barrier
  always_comb begin
    found_between = '0;
    for (int k = 1; k < RESUME_WINDOW; k++) begin
      if (CMDQ_SLOT_W'(k) < found_offset_q) begin
        found_between[found_head_q+CMDQ_SLOT_W'(k)] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    found_offset_q  <= prgr_offset;
    found_head_q    <= head_slot;
    offer_head_q    <= found_head_q;
    offer_slot_q    <= found_slot;
    offer_between_q <= found_between;
    offer_prgr_q    <= cmd_prgr(dw0_q[found_slot]);
  end

  // The offer stands while this cycle's search would still find its slot first. That is checked
  // on the registered slot and the slots before it, so that the rotation by the head and the
  // search chain stay off the offer's valid and the mark it sets.
  assign prgr_valid_o = prgr_en_i && offer_q && (head_slot == offer_head_q) &&
      prgr_candidate[offer_slot_q] &&
      (((prgr_candidate | (valid_q & barrier_q)) & offer_between_q) == '0);
  assign prgr_o = offer_prgr_q;

  assign count_o = count_q;
  assign reading_o = reading_q;

endmodule
