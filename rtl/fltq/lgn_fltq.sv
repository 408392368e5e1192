module lgn_fltq
  import lgn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

           lgn_fq_csr_if.fltq      csr,
           lgn_fault_if.fltq       fault,
           lgn_mem_wr_if.requester mem_wr,
           lgn_perf_if.fltq        perf,
    output logic                   busy_o
);

  localparam int unsigned BUF_DEPTH = 4;
  localparam int unsigned BUF_COUNT_W = $clog2(BUF_DEPTH + 1);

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
  logic [QUEUE_IDX_W-1:0] head_q;
  logic [QUEUE_IDX_W-1:0] tail_q;
  logic [QUEUE_IDX_W-1:0] tail_next;
  logic [QUEUE_IDX_W-1:0] tail_d;
  logic [QUEUE_IDX_W-1:0] mask;
  logic [QUEUE_IDX_W-1:0] free_q;

  assign mask = ~({QUEUE_IDX_W{1'b1}} << csr.size_log2);
  assign enable_rise = csr.enable && !enable_q;

  logic pop;
  logic buf_empty;
  logic buf_full;
  fault_rec_t buf_rec;
  logic [BUF_COUNT_W-1:0] buf_count;

  // slot reservation, answered from the registered free count
  logic accepting;
  logic push;

  assign accepting = csr.enable && enable_q && (free_q != '0);
  assign fault.accept = fault.valid && accepting;
  assign fault.room = !buf_full;
  assign push = fault.valid && accepting;

  // records waiting for their write, the oldest kept until its response

  lgn_fifo #(
      .DEPTH(BUF_DEPTH),
      .T    (fault_rec_t)
  ) u_records (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .push_i     (push),
      .push_data_i(fault.rec),
      .full_o     (buf_full),
      .pop_i      (pop),
      .pop_data_o (buf_rec),
      .empty_o    (buf_empty),
      .count_o    (buf_count)
  );

  // free count of the next cycle: ring space less reserved slots
  logic [QUEUE_IDX_W-1:0] ring_free;
  logic [BUF_COUNT_W-1:0] reserved_next;
  logic [QUEUE_IDX_W-1:0] free_next;

  assign ring_free = mask - ((tail_d - csr.head) & mask);
  assign reserved_next = buf_count + BUF_COUNT_W'(push) - BUF_COUNT_W'(pop);
  assign free_next = (ring_free > QUEUE_IDX_W'(reserved_next)) ?
      ring_free - QUEUE_IDX_W'(reserved_next) : '0;

  // record and interrupt writes
  logic write_ok;
  logic write_err;
  logic msi_err;

  assign write_ok = (state_q == W_RECORD_WAIT) && mem_wr.rsp_valid && !mem_wr.rsp_err;
  assign write_err = (state_q == W_RECORD_WAIT) && mem_wr.rsp_valid && mem_wr.rsp_err;
  assign msi_err = (state_q == W_MSI_WAIT) && mem_wr.rsp_valid && mem_wr.rsp_err;
  assign pop = (state_q == W_RECORD_WAIT) && mem_wr.rsp_valid;
  assign tail_next = write_ok ? ((tail_q + 1'b1) & mask) : tail_q;
  assign tail_d = enable_rise ? '0 : tail_next;

  logic req_valid_q;
  logic [PA_W-1:0] req_addr_q;
  logic [MEM_WR_BEAT_W-1:0] req_beats_q;
  logic [MEM_WR_BEATS-1:0][MEM_DATA_W-1:0] req_data_q;
  logic [MEM_WR_BEATS-1:0][MEM_STRB_W-1:0] req_strb_q;
  logic record_load;
  logic msi_load;
  logic msi_pending_q;

  // an interrupt waiting behind a record write goes before the next record
  assign msi_load = (state_q == W_IDLE) && msi_pending_q;
  assign record_load = (state_q == W_IDLE) && !msi_pending_q && !buf_empty;

  // a request while one is still waiting merges with it
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      msi_pending_q <= 1'b0;
    end else begin
      msi_pending_q <= csr.msi_enable && (csr.msi_send || (msi_pending_q && !msi_load));
    end
  end

  // record layout
  logic [MEM_WR_BEATS-1:0][MEM_DATA_W-1:0] record;

  always_comb begin
    record = '0;
    record[0][7:0] = buf_rec.cause;
    record[0][8] = buf_rec.access.write;
    record[0][9] = buf_rec.access.exec;
    record[0][10] = buf_rec.access.priv;
    record[0][11] = buf_rec.s1_table;
    record[0][12] = buf_rec.stalled;
    record[0][13] = buf_rec.pide;
    record[0][21:16] = buf_rec.stalled ? buf_rec.stall_tag : '0;
    record[0][39:24] = buf_rec.did;
    record[0][59:40] = buf_rec.pid;
    record[1] = {buf_rec.iova_page, 12'h000};
    if (buf_rec.cause == CAUSE_GUEST_PAGE_FAULT) begin
      record[2] = {buf_rec.gpa_page, 12'h000};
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
      req_addr_q  <= {csr.base_ppn + PPN_W'(tail_q[QUEUE_IDX_W-1:7]), tail_q[6:0], 5'b00000};
      req_beats_q <= MEM_WR_BEAT_W'(MEM_WR_BEATS - 1);
      req_data_q  <= record;
      req_strb_q  <= '1;
    end else if (msi_load) begin
      req_addr_q <= csr.msi_addr;
      req_beats_q <= '0;
      req_data_q <= '0;
      req_data_q[0] <= {csr.msi_data, csr.msi_data};
      req_strb_q <= '0;
      req_strb_q[0] <= csr.msi_addr[2] ? 8'hF0 : 8'h0F;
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
      head_q   <= '0;
      tail_q   <= '0;
      free_q   <= '0;
    end else begin
      enable_q <= csr.enable;
      head_q   <= csr.head;
      tail_q   <= tail_d;
      free_q   <= csr.enable ? free_next : '0;
    end
  end

  assign csr.tail = tail_q;
  assign csr.record_written = write_ok;
  assign csr.overflow = fault.valid && csr.enable && enable_q && (free_q == '0);
  assign csr.write_error = write_err;
  assign csr.msi_error = msi_err;
  assign csr.stall_drop = write_err && buf_rec.stalled;
  assign csr.stall_drop_tag = buf_rec.stall_tag;
  assign perf.fault_record = write_ok;

  // head and enable copies wake the unit so that the free count follows software
  assign busy_o = !buf_empty || (state_q != W_IDLE) || req_valid_q || msi_pending_q ||
      (csr.enable != enable_q) || (csr.head != head_q);
  assign csr.busy = busy_o;

endmodule
