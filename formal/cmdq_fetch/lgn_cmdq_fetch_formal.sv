module lgn_cmdq_fetch_formal
  import lgn_pkg::*;
  import lgn_cmdq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // ring
    input logic [       PPN_W-1:0] base_ppn_i,
    input logic [QUEUE_SIZE_W-1:0] size_log2_i,
    input logic [ QUEUE_IDX_W-1:0] tail_i,

    // executor
    input logic fetch_en_i,
    input logic flush_i,
    input logic restart_i,
    input logic retire_i,
    input logic ahead_en_i,
    input logic ahead_take_i,
    input logic prgr_en_i,
    input logic prgr_take_i,
    input logic watch_i,

    // command reads
    input logic                  rd_ready_i,
    input logic                  rd_rsp_valid_i,
    input logic [MEM_DATA_W-1:0] rd_rsp_data_i,
    input logic                  rd_rsp_err_i,
    input logic                  rd_rsp_last_i
);

  lgn_mem_rd_if mem_rd ();

  assign mem_rd.req_ready = rd_ready_i;
  assign mem_rd.rsp_valid = rd_rsp_valid_i;
  assign mem_rd.rsp_data  = rd_rsp_data_i;
  assign mem_rd.rsp_err   = rd_rsp_err_i;
  assign mem_rd.rsp_last  = rd_rsp_last_i;
  assign mem_rd.rsp_tag   = '0;

  // head as the executor keeps it
  logic [QUEUE_IDX_W-1:0] mask;
  logic [QUEUE_IDX_W-1:0] head_q;
  logic [QUEUE_IDX_W-1:0] flush_index;
  logic                   flush;

  assign mask = ~({QUEUE_IDX_W{1'b1}} << size_log2_i);
  assign flush = flush_i || restart_i;
  assign flush_index = restart_i ? '0 : head_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || restart_i) begin
      head_q <= '0;
    end else if (retire_i) begin
      head_q <= (head_q + 1'b1) & mask;
    end
  end

  logic                          head_valid;
  cmd_words_t                    head_cmd;
  logic                          head_fetch_err;
  logic                          head_legal;
  logic                          head_marked;
  logic                          ahead_valid;
  marker_t                       ahead_marker;
  logic                          prgr_valid;
  prgr_t                         prgr;
  logic       [CMDQ_COUNT_W-1:0] count;
  logic                          reading;

  lgn_cmdq_fetch u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .base_ppn_i      (base_ppn_i),
      .mask_i          (mask),
      .tail_i          (tail_i),
      .head_slot_i     (head_q[CMDQ_SLOT_W-1:0]),
      .fetch_en_i      (fetch_en_i),
      .flush_i         (flush),
      .flush_index_i   (flush_index),
      .clear_marks_i   (restart_i),
      .retire_i        (retire_i),
      .mem_rd          (mem_rd),
      .head_valid_o    (head_valid),
      .head_cmd_o      (head_cmd),
      .head_fetch_err_o(head_fetch_err),
      .head_legal_o    (head_legal),
      .head_marked_o   (head_marked),
      .ahead_en_i      (ahead_en_i),
      .ahead_valid_o   (ahead_valid),
      .ahead_marker_o  (ahead_marker),
      .ahead_take_i    (ahead_take_i),
      .prgr_en_i       (prgr_en_i),
      .prgr_valid_o    (prgr_valid),
      .prgr_o          (prgr),
      .prgr_take_i     (prgr_take_i),
      .count_o         (count),
      .reading_o       (reading)
  );

  // start in reset
  logic initialized = 1'b0;

  always_ff @(posedge clk_i) begin
    initialized <= initialized || !rst_ni;
  end

  assume property (@(posedge clk_i) initialized || !rst_ni);

  // the executor retires only a valid head, never while it flushes
  assume property (@(posedge clk_i) !retire_i || (head_valid && !flush));

  // ring registers change only while the buffer is flushed, and the tail stays in the ring and
  // advances only into free entries
  logic                    flush_past;
  logic [       PPN_W-1:0] base_past;
  logic [QUEUE_SIZE_W-1:0] size_past;
  logic [ QUEUE_IDX_W-1:0] tail_past;

  always_ff @(posedge clk_i) begin
    flush_past <= flush;
    base_past  <= base_ppn_i;
    size_past  <= size_log2_i;
    tail_past  <= tail_i;
  end

  assume property (@(posedge clk_i) size_log2_i <= QUEUE_SIZE_W'(QUEUE_SIZE_MAX));
  assume property (@(posedge clk_i) (tail_i & ~mask) == '0);
  assume property (@(posedge clk_i) !initialized || (flush && flush_past) ||
      (base_ppn_i == base_past && size_log2_i == size_past));
  assume property (@(posedge clk_i) !initialized || !rst_ni || flush ||
      ((tail_i - tail_past) & mask) <= ((head_q - tail_past - 1'b1) & mask));

  // command reads: beats only for an accepted read, the last one flagged
  logic                   rd_taken;
  logic [MEM_RD_BEAT_W:0] rd_left;

  assign rd_taken = mem_rd.req_valid && rd_ready_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_left <= '0;
    end else if (rd_taken) begin
      rd_left <= (MEM_RD_BEAT_W + 1)'(mem_rd.req_beats) + 1'b1;
    end else if (rd_rsp_valid_i) begin
      rd_left <= rd_left - 1'b1;
    end
  end

  assume property (@(posedge clk_i) !rd_rsp_valid_i || rd_left != '0);
  assume property (@(posedge clk_i) !rd_rsp_valid_i || rd_rsp_last_i == (rd_left == 1));

  // one read at a time
  a_one_read :
  assert property (@(posedge clk_i) !initialized || !mem_rd.req_valid || rd_left == '0);

  // the executor runs the buffer only with the head in the ring
  assume property (@(posedge clk_i) !fetch_en_i || (head_q & ~mask) == '0);

  // buffer invariants: the slots from the head up to the one being filled are valid and no others,
  // the read in flight ends at the fetch index, and the fetch index never passes the tail
  logic [ MEM_RD_BEAT_W:0] beats_left;
  logic [CMDQ_COUNT_W-1:0] in_flight;
  logic [CMDQ_COUNT_W-1:0] filled;
  logic [ CMDQ_SLOT_W-1:0] slot_mask;
  logic [ CMDQ_SLOT_W-1:0] fill_slot;
  logic [  CMDQ_SLOTS-1:0] expected_valid;

  assign beats_left = u_dut.req_valid_q ? (MEM_RD_BEAT_W + 1)'(u_dut.req_beats_q) + 1'b1 : rd_left;
  assign in_flight = (u_dut.reading_q && !u_dut.discard_q) ?
      CMDQ_COUNT_W'((beats_left + (MEM_RD_BEAT_W + 1)'(u_dut.fill_second_q)) >> 1) : '0;
  assign filled = u_dut.count_q - in_flight;
  assign slot_mask = mask[CMDQ_SLOT_W-1:0];
  assign fill_slot = (head_q[CMDQ_SLOT_W-1:0] + CMDQ_SLOT_W'(filled)) & slot_mask;

  always_comb begin
    for (int slot = 0; slot < CMDQ_SLOTS; slot++) begin
      expected_valid[slot] = (CMDQ_SLOT_W'(slot) & ~slot_mask) == '0 &&
          CMDQ_COUNT_W'((CMDQ_SLOT_W'(slot) - head_q[CMDQ_SLOT_W-1:0]) & slot_mask) < filled;
    end
  end

  a_read_state :
  assert property (@(posedge clk_i) !initialized ||
      (u_dut.reading_q ? (u_dut.req_valid_q ? (rd_left == '0 && !u_dut.fill_second_q) :
                                               (rd_left != '0 && u_dut.fill_second_q == rd_left[0]))
                       : (!u_dut.req_valid_q && rd_left == '0)));

  a_read_beats :
  assert property (@(posedge clk_i) !initialized || !u_dut.req_valid_q || u_dut.req_beats_q[0]);

  a_discard :
  assert property (@(posedge clk_i) !initialized || !u_dut.discard_q ||
      (u_dut.reading_q && u_dut.count_q == '0 && u_dut.valid_q == '0 &&
       u_dut.fetch_idx_q == head_q));

  a_count :
  assert property (@(posedge clk_i) !initialized || u_dut.count_q == '0 ||
      ((head_q & ~mask) == '0 && (u_dut.fetch_idx_q & ~mask) == '0 &&
       u_dut.count_q <= CMDQ_COUNT_W'(CMDQ_SLOTS) && QUEUE_IDX_W'(u_dut.count_q) <= mask &&
       QUEUE_IDX_W'(u_dut.count_q) == ((u_dut.fetch_idx_q - head_q) & mask)));

  a_tail :
  assert property (@(posedge clk_i) !initialized || !rst_ni || flush ||
      QUEUE_IDX_W'(u_dut.count_q) <= ((tail_i - head_q) & mask));

  a_idle_index :
  assert property (@(posedge clk_i) !initialized || u_dut.count_q != '0 ||
      u_dut.fetch_idx_q == head_q);

  a_in_flight :
  assert property (@(posedge clk_i) !initialized || !u_dut.reading_q || u_dut.discard_q ||
      (in_flight != '0 && in_flight <= u_dut.count_q && u_dut.fill_slot_q == fill_slot &&
       rd_left <= (MEM_RD_BEAT_W + 1)'(u_dut.req_beats_q) + 1'b1 &&
       (mask >= QUEUE_IDX_W'(CMDQ_SLOTS - 1) ||
        CMDQ_COUNT_W'(u_dut.fill_slot_q) + in_flight <= CMDQ_COUNT_W'(slot_mask) + 1'b1)));

  a_valid :
  assert property (@(posedge clk_i) !initialized || u_dut.valid_q == expected_valid);

  // read beats fill only free slots
  logic fill_free;

  assign fill_free = !u_dut.beat_fill || !u_dut.valid_q[u_dut.fill_slot_q];

  a_fill_free :
  assert property (@(posedge clk_i) !initialized || fill_free);

  // the head command stays until it retires or the buffer is flushed
  logic       head_kept;
  cmd_words_t kept_cmd;
  logic       kept_err;
  logic       kept_legal;
  logic       kept_marked;

  always_ff @(posedge clk_i) begin
    head_kept   <= rst_ni && head_valid && !retire_i && !flush;
    kept_cmd    <= head_cmd;
    kept_err    <= head_fetch_err;
    kept_legal  <= head_legal;
    kept_marked <= head_marked;
  end

  a_head_stable :
  assert property (@(posedge clk_i) !initialized || !head_kept ||
      (head_valid && head_cmd == kept_cmd && head_fetch_err == kept_err &&
       head_legal == kept_legal && head_marked == kept_marked));

  // look-ahead only while the executor asks for it
  a_ahead_enabled :
  assert property (@(posedge clk_i) !ahead_valid || (ahead_en_i && ahead_marker.kind == MARK_RESUME));

  // an offered PRGR is one not yet executed among the eight after the head, and every slot before
  // it holds a command read without error that is not a SYNC
  logic [CMDQ_SLOT_W-1:0] offer_slot;
  logic [CMDQ_SLOT_W-1:0] offer_distance;
  logic                   offer_clear;

  assign offer_slot = u_dut.prgr_slot;
  assign offer_distance = offer_slot - head_q[CMDQ_SLOT_W-1:0];

  always_comb begin
    offer_clear = 1'b1;
    for (int k = 1; k < RESUME_WINDOW; k++) begin
      logic [CMDQ_SLOT_W-1:0] slot;
      slot = head_q[CMDQ_SLOT_W-1:0] + CMDQ_SLOT_W'(k);
      if (CMDQ_SLOT_W'(k) < offer_distance && (!u_dut.valid_q[slot] || u_dut.barrier_q[slot])) begin
        offer_clear = 1'b0;
      end
    end
  end

  a_prgr_enabled :
  assert property (@(posedge clk_i) !prgr_valid || prgr_en_i);

  a_prgr_offer :
  assert property (@(posedge clk_i) !initialized || !prgr_valid ||
      (offer_distance >= 1 && offer_distance <= CMDQ_SLOT_W'(RESUME_WINDOW) &&
       u_dut.valid_q[offer_slot] && u_dut.prgr_q[offer_slot] && !u_dut.marked_q[offer_slot] &&
       offer_clear));

  // a PRGR taken early is never offered again, and reads as executed when it reaches the head,
  // until it retires there or the ring restarts
  logic                   watching;
  logic [CMDQ_SLOT_W-1:0] watched_slot;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || restart_i) begin
      watching <= 1'b0;
    end else if (!watching) begin
      if (prgr_valid && prgr_take_i && watch_i) begin
        watching <= 1'b1;
        watched_slot <= offer_slot;
      end
    end else if (retire_i && !flush && head_q[CMDQ_SLOT_W-1:0] == watched_slot) begin
      watching <= 1'b0;
    end
  end

  a_prgr_once :
  assert property (@(posedge clk_i) !initialized || !watching ||
      (u_dut.marked_q[watched_slot] && !(prgr_valid && offer_slot == watched_slot) &&
       (head_q[CMDQ_SLOT_W-1:0] != watched_slot || head_marked)));

endmodule
