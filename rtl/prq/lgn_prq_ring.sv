module lgn_prq_ring
  import lgn_pkg::*;
  import lgn_prq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    lgn_pq_csr_if.prq       csr,
    lgn_mem_wr_if.requester mem_wr,

    // outcome of the request in flight that asks for a record
    input  logic       offer_i,
    input  prq_entry_t entry_i,
    output logic       open_o,
    output logic       accept_o,

    // record written and tail moved
    output logic              done_valid_o,
    output logic [PORT_W-1:0] done_port_o,

    // record taken back from the ring, to be answered or dropped
    input  logic       convert_allow_i,
    output logic       convert_valid_o,
    output prq_entry_t convert_o,

    output logic busy_o
);

  localparam int unsigned RECORD_SIZE_LOG2 = 5;
  localparam int unsigned PAGE_RECORDS_LOG2 = PAGE_W - RECORD_SIZE_LOG2;
  localparam logic [MEM_STRB_W-1:0] MSI_STROBE_LOW = 8'h0F;
  localparam logic [MEM_STRB_W-1:0] MSI_STROBE_HIGH = 8'hF0;

  typedef enum logic [2:0] {
    W_IDLE,
    W_RECORD,
    W_RECORD_WAIT,
    W_MSI,
    W_MSI_WAIT
  } write_state_e;

  write_state_e state_q;
  logic enable_q;
  logic enable_rise;
  logic werr_q;
  logic [QUEUE_IDX_W-1:0] head_q;
  logic [QUEUE_IDX_W-1:0] tail_q;
  logic [QUEUE_IDX_W-1:0] tail_d;
  logic [QUEUE_IDX_W-1:0] mask;
  logic [QUEUE_IDX_W-1:0] free_q;
  logic [RECORD_COUNT_W-1:0] doomed_q;
  logic [RECORD_COUNT_W-1:0] doomed_d;

  assign mask = ~({QUEUE_IDX_W{1'b1}} << csr.size_log2);
  assign enable_rise = csr.enable && !enable_q;

  // write responses
  logic record_rsp;
  logic msi_rsp;
  logic record_err;
  logic msi_err;
  logic error_now;

  assign record_rsp = (state_q == W_RECORD_WAIT) && mem_wr.rsp_valid;
  assign msi_rsp = (state_q == W_MSI_WAIT) && mem_wr.rsp_valid;
  assign record_err = record_rsp && mem_wr.rsp_err;
  assign msi_err = msi_rsp && mem_wr.rsp_err;
  assign error_now = record_err || msi_err;

  // the local stop flag covers the cycles until the register block shows WERR, so that no record
  // is issued or committed between an error response and the register update
  logic open;

  assign open = csr.enable && enable_q && !csr.werr && !werr_q;

  // record buffer, the oldest kept until its write is answered
  logic push;
  logic pop;
  logic done;
  logic convert;
  logic record_empty;
  logic unused_record_full;
  prq_entry_t record_head;
  logic [RECORD_COUNT_W-1:0] record_count;
  logic [RECORD_COUNT_W-1:0] record_count_d;
  logic head_in_flight;

  assign accept_o = offer_i && open && (free_q != '0);
  assign push = accept_o;
  assign head_in_flight = (state_q == W_RECORD) || (state_q == W_RECORD_WAIT);

  assign done = record_rsp && !mem_wr.rsp_err && open && (doomed_q == '0);
  assign convert = convert_allow_i && (doomed_q != '0) && !head_in_flight && !record_empty;
  assign pop = done || convert;

  lgn_fifo #(
      .DEPTH(PRQ_REC_DEPTH),
      .T    (prq_entry_t)
  ) u_records (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .push_i     (push),
      .push_data_i(entry_i),
      .full_o     (unused_record_full),
      .pop_i      (pop),
      .pop_data_o (record_head),
      .empty_o    (record_empty),
      .count_o    (record_count)
  );

  assign record_count_d = record_count + RECORD_COUNT_W'(push) - RECORD_COUNT_W'(pop);

  // every record still held is taken back while the ring is closed
  assign doomed_d = (!open || error_now) ? record_count_d : doomed_q - RECORD_COUNT_W'(convert);

  // free slots of the next cycle
  logic [QUEUE_IDX_W-1:0] ring_free;
  logic [QUEUE_IDX_W-1:0] free_d;

  assign tail_d = enable_rise ? '0 : (done ? ((tail_q + 1'b1) & mask) : tail_q);
  assign ring_free = mask - ((tail_d - csr.head) & mask);
  assign free_d = (ring_free > QUEUE_IDX_W'(record_count_d)) ?
      ring_free - QUEUE_IDX_W'(record_count_d) : '0;

  // writer
  logic req_valid_q;
  logic [PA_W-1:0] req_addr_q;
  logic [MEM_WR_BEAT_W-1:0] req_beats_q;
  logic [MEM_WR_BEATS-1:0][MEM_DATA_W-1:0] req_data_q;
  logic [MEM_WR_BEATS-1:0][MEM_STRB_W-1:0] req_strb_q;
  logic record_load;
  logic msi_load;
  logic msi_pending_q;

  assign msi_load = (state_q == W_IDLE) && msi_pending_q;
  assign record_load = (state_q == W_IDLE) && !msi_pending_q && !record_empty && open &&
      (doomed_q == '0);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      msi_pending_q <= 1'b0;
    end else begin
      msi_pending_q <= csr.msi_enable && (csr.msi_send || (msi_pending_q && !msi_load));
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else if (record_load || msi_load) begin
      req_valid_q <= 1'b1;
    end else if (mem_wr.req_ready) begin
      req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (record_load) begin
      req_addr_q  <= {csr.base_ppn + PPN_W'(tail_q[QUEUE_IDX_W-1:PAGE_RECORDS_LOG2]),
                      tail_q[PAGE_RECORDS_LOG2-1:0], RECORD_SIZE_LOG2'(0)};
      req_beats_q <= MEM_WR_BEAT_W'(PRQ_RECORD_BEATS - 1);
      req_data_q  <= record_of(record_head);
      req_strb_q  <= '1;
    end else if (msi_load) begin
      req_addr_q <= csr.msi_addr;
      req_beats_q <= '0;
      req_data_q <= '0;
      req_data_q[0] <= {csr.msi_data, csr.msi_data};
      req_strb_q <= '0;
      req_strb_q[0] <= csr.msi_addr[2] ? MSI_STROBE_HIGH : MSI_STROBE_LOW;
    end
  end

  assign mem_wr.req_valid = req_valid_q;
  assign mem_wr.req_addr = req_addr_q;
  assign mem_wr.req_beats = req_beats_q;
  assign mem_wr.req_atomic = 1'b0;
  assign mem_wr.req_tag = '0;
  assign mem_wr.req_data = req_data_q;
  assign mem_wr.req_strb = req_strb_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= W_IDLE;
    end else begin
      case (state_q)
        W_IDLE: begin
          if (msi_load) begin
            state_q <= W_MSI;
          end else if (record_load) begin
            state_q <= W_RECORD;
          end
        end
        W_RECORD: if (mem_wr.req_ready) state_q <= W_RECORD_WAIT;
        W_RECORD_WAIT: if (mem_wr.rsp_valid) state_q <= W_IDLE;
        W_MSI: if (mem_wr.req_ready) state_q <= W_MSI_WAIT;
        W_MSI_WAIT: if (mem_wr.rsp_valid) state_q <= W_IDLE;
        default: state_q <= W_IDLE;
      endcase
    end
  end

  // ring state
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      werr_q   <= 1'b0;
      head_q   <= '0;
      tail_q   <= '0;
      free_q   <= '0;
      doomed_q <= '0;
    end else begin
      enable_q <= csr.enable;
      werr_q   <= error_now || (werr_q && !csr.werr);
      head_q   <= csr.head;
      tail_q   <= tail_d;
      free_q   <= csr.enable ? free_d : '0;
      doomed_q <= doomed_d;
    end
  end

  assign open_o = open;
  assign done_valid_o = done;
  assign done_port_o = record_head.port;
  assign convert_valid_o = convert;
  assign convert_o = record_head;

  assign csr.tail = tail_q;
  assign csr.busy = !record_empty;
  assign csr.record_written = done;
  assign csr.overflow = offer_i && open && (free_q == '0);
  assign csr.write_error = record_err;
  assign csr.msi_error = msi_err;

  // head and enable copies wake the unit so that the free count follows software
  assign busy_o = !record_empty || (state_q != W_IDLE) || req_valid_q || msi_pending_q || werr_q ||
      (csr.enable != enable_q) || (csr.head != head_q);

endmodule
