module lgn_mem_if
  import lgn_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
           lgn_mem_rd_if.server ptw_rd,
           lgn_mem_rd_if.server ctx_rd,
           lgn_mem_rd_if.server cmdq_rd,
           lgn_mem_wr_if.server ptw_wr,
           lgn_mem_wr_if.server cmdq_wr,
           lgn_mem_wr_if.server fltq_wr,
           lgn_mem_wr_if.server prq_wr,
           lgn_axi_if.master    mem,
    output logic                busy_o
);

  localparam int unsigned SLOTS = 8;
  localparam int unsigned SLOT_W = 3;
  localparam int unsigned TAG_DEPTH = 4;
  localparam int unsigned TAG_COUNT_W = $clog2(TAG_DEPTH + 1);
  localparam logic [MEM_STRB_W-1:0] STRB_LOW_WORD = 8'h0F;
  localparam logic [MEM_STRB_W-1:0] STRB_HIGH_WORD = 8'hF0;

  // requester order in the arbiters
  localparam int unsigned RD_PTW = 0;
  localparam int unsigned RD_CTX = 1;
  localparam int unsigned RD_CMDQ = 2;
  localparam int unsigned WR_PTW = 0;
  localparam int unsigned WR_CMDQ = 1;
  localparam int unsigned WR_FLTQ = 2;
  localparam int unsigned WR_PRQ = 3;
  localparam int unsigned WRITERS = 4;

  typedef logic [MEM_TAG_W-1:0] tag_t;

  // walker-port inputs
  logic                  ar_ready;
  logic                  aw_ready;
  logic                  w_ready;
  logic                  r_valid;
  logic [  MEM_ID_W-1:0] r_id;
  logic [MEM_DATA_W-1:0] r_data;
  logic                  r_err;
  logic                  r_last;
  logic                  b_valid;
  logic [  MEM_ID_W-1:0] b_id;
  logic                  b_err;

  assign ar_ready = mem.ar_ready;
  assign aw_ready = mem.aw_ready;
  assign w_ready  = mem.w_ready;
  assign r_valid  = mem.r_valid;
  assign r_id     = mem.r_id;
  assign r_data   = mem.r_data;
  assign r_err    = mem.r_resp[1];
  assign r_last   = mem.r_last;
  assign b_valid  = mem.b_valid;
  assign b_id     = mem.b_id;
  assign b_err    = mem.b_resp[1];

  // response channels accept from the first cycle after reset
  logic response_ready_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      response_ready_q <= 1'b0;
    end else begin
      response_ready_q <= 1'b1;
    end
  end

  logic r_take;
  logic b_take;

  assign r_take = r_valid && response_ready_q;
  assign b_take = b_valid && response_ready_q;

  // read requests

  logic [SLOTS-1:0] read_busy_q;
  logic [2:0] read_request;
  logic [2:0] read_grant;
  logic [1:0] read_grant_index;
  logic read_grant_valid;
  logic ar_load;
  logic ar_valid_q;
  logic [MEM_ID_W-1:0] ar_id_q;
  logic [PA_W-1:0] ar_addr_q;
  logic [LEN_W-1:0] ar_len_q;

  logic ctx_tag_full;
  logic ctx_tag_empty;
  tag_t ctx_tag_head;
  logic ctx_tag_pop;
  logic cmdq_rd_tag_full;
  logic cmdq_rd_tag_empty;
  tag_t cmdq_rd_tag_head;
  logic cmdq_rd_tag_pop;
  logic [TAG_COUNT_W-1:0] ctx_tag_count;
  logic [TAG_COUNT_W-1:0] cmdq_rd_tag_count;

  assign read_request[RD_PTW] = ptw_rd.req_valid;
  assign read_request[RD_CTX] = ctx_rd.req_valid && !ctx_tag_full;
  assign read_request[RD_CMDQ] = cmdq_rd.req_valid && !cmdq_rd_tag_full;

  assign ar_load = rst_ni && read_grant_valid && (!ar_valid_q || ar_ready);

  lgn_rr_arb #(
      .N(3)
  ) u_read_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (read_request),
      .advance_i    (ar_load),
      .grant_o      (read_grant),
      .grant_index_o(read_grant_index),
      .grant_valid_o(read_grant_valid)
  );

  assign ptw_rd.req_ready  = ar_load && read_grant[RD_PTW];
  assign ctx_rd.req_ready  = ar_load && read_grant[RD_CTX];
  assign cmdq_rd.req_ready = ar_load && read_grant[RD_CMDQ];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
    end else if (ar_load) begin
      ar_valid_q <= 1'b1;
    end else if (ar_ready) begin
      ar_valid_q <= 1'b0;
    end
  end

  // address payload is qualified by ar_valid_q
  always_ff @(posedge clk_i) begin
    if (ar_load) begin
      case (read_grant_index)
        2'(RD_PTW): begin
          ar_id_q   <= MEM_ID_W'(ptw_rd.req_tag);
          ar_addr_q <= ptw_rd.req_addr;
          ar_len_q  <= LEN_W'(ptw_rd.req_beats);
        end
        2'(RD_CTX): begin
          ar_id_q   <= MEM_ID_CTX;
          ar_addr_q <= ctx_rd.req_addr;
          ar_len_q  <= LEN_W'(ctx_rd.req_beats);
        end
        default: begin
          ar_id_q   <= MEM_ID_CMDQ;
          ar_addr_q <= cmdq_rd.req_addr;
          ar_len_q  <= LEN_W'(cmdq_rd.req_beats);
        end
      endcase
    end
  end

  assign mem.ar_valid  = ar_valid_q;
  assign mem.ar_id     = ar_id_q;
  assign mem.ar_addr   = ar_addr_q;
  assign mem.ar_len    = ar_len_q;
  assign mem.ar_size   = AXI_SIZE_8B;
  assign mem.ar_burst  = AXI_BURST_INCR;
  assign mem.ar_lock   = 1'b0;
  assign mem.ar_cache  = MEM_AXCACHE;
  assign mem.ar_prot   = MEM_AXPROT;
  assign mem.ar_qos    = '0;
  assign mem.ar_region = '0;
  assign mem.ar_user   = '0;

  // tags of the in-order requesters
  lgn_fifo #(
      .DEPTH(TAG_DEPTH),
      .T    (tag_t)
  ) u_ctx_tags (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .push_i     (ctx_rd.req_ready),
      .push_data_i(ctx_rd.req_tag),
      .full_o     (ctx_tag_full),
      .pop_i      (ctx_tag_pop),
      .pop_data_o (ctx_tag_head),
      .empty_o    (ctx_tag_empty),
      .count_o    (ctx_tag_count)
  );

  lgn_fifo #(
      .DEPTH(TAG_DEPTH),
      .T    (tag_t)
  ) u_cmdq_read_tags (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .push_i     (cmdq_rd.req_ready),
      .push_data_i(cmdq_rd.req_tag),
      .full_o     (cmdq_rd_tag_full),
      .pop_i      (cmdq_rd_tag_pop),
      .pop_data_o (cmdq_rd_tag_head),
      .empty_o    (cmdq_rd_tag_empty),
      .count_o    (cmdq_rd_tag_count)
  );

  // write requests

  logic [WRITERS-1:0] write_request;
  logic [WRITERS-1:0] write_grant;
  logic [1:0] write_grant_index;
  logic write_grant_valid;
  logic write_load;
  logic write_free;

  logic cmdq_wr_tag_full;
  logic cmdq_wr_tag_empty;
  tag_t cmdq_wr_tag_head;
  logic cmdq_wr_tag_pop;
  logic fltq_tag_full;
  logic fltq_tag_empty;
  tag_t fltq_tag_head;
  logic fltq_tag_pop;
  logic prq_tag_full;
  logic prq_tag_empty;
  tag_t prq_tag_head;
  logic prq_tag_pop;
  logic [TAG_COUNT_W-1:0] cmdq_wr_tag_count;
  logic [TAG_COUNT_W-1:0] fltq_tag_count;
  logic [TAG_COUNT_W-1:0] prq_tag_count;

  // one walker write in flight
  logic ptw_write_busy_q;
  logic ptw_write_atomic_q;
  logic [SLOT_W-1:0] ptw_write_slot_q;
  logic ptw_write_b_seen_q;
  logic ptw_write_r_seen_q;
  logic ptw_write_err_q;
  logic [MEM_DATA_W-1:0] ptw_write_data_q;
  logic ptw_write_done;

  assign write_request[WR_PTW]  = ptw_wr.req_valid && !ptw_write_busy_q;
  assign write_request[WR_CMDQ] = cmdq_wr.req_valid && !cmdq_wr_tag_full;
  assign write_request[WR_FLTQ] = fltq_wr.req_valid && !fltq_tag_full;
  assign write_request[WR_PRQ]  = prq_wr.req_valid && !prq_tag_full;

  logic aw_valid_q;
  logic [MEM_ID_W-1:0] aw_id_q;
  logic [PA_W-1:0] aw_addr_q;
  logic [LEN_W-1:0] aw_len_q;
  logic [2:0] aw_size_q;
  logic [1:0] aw_burst_q;
  logic [5:0] aw_atop_q;

  logic w_valid_q;
  logic [MEM_DATA_W-1:0] w_data_q;
  logic [MEM_STRB_W-1:0] w_strb_q;
  logic w_last_q;
  logic [MEM_WR_BEAT_W-1:0] w_beat_q;
  logic [MEM_WR_BEAT_W-1:0] w_beats_q;
  logic [MEM_WR_BEATS-1:0][MEM_DATA_W-1:0] w_payload_q;
  logic [MEM_WR_BEATS-1:0][MEM_STRB_W-1:0] w_payload_strb_q;

  // the next write loads once both channels of the previous one are done
  assign write_free = !aw_valid_q && !w_valid_q;
  assign write_load = rst_ni && write_grant_valid && write_free;

  lgn_rr_arb #(
      .N(WRITERS)
  ) u_write_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (write_request),
      .advance_i    (write_load),
      .grant_o      (write_grant),
      .grant_index_o(write_grant_index),
      .grant_valid_o(write_grant_valid)
  );

  assign ptw_wr.req_ready  = write_load && write_grant[WR_PTW];
  assign cmdq_wr.req_ready = write_load && write_grant[WR_CMDQ];
  assign fltq_wr.req_ready = write_load && write_grant[WR_FLTQ];
  assign prq_wr.req_ready  = write_load && write_grant[WR_PRQ];

  // selected write request
  logic [MEM_ID_W-1:0] write_id;
  logic [PA_W-1:0] write_addr;
  logic [MEM_WR_BEAT_W-1:0] write_beats;
  logic write_atomic;
  logic [MEM_WR_BEATS-1:0][MEM_DATA_W-1:0] write_data;
  logic [MEM_WR_BEATS-1:0][MEM_STRB_W-1:0] write_strb;
  logic write_single_word;

  always_comb begin
    case (write_grant_index)
      2'(WR_PTW): begin
        write_id     = MEM_ID_W'(ptw_wr.req_tag);
        write_addr   = ptw_wr.req_addr;
        write_beats  = ptw_wr.req_beats;
        write_atomic = ptw_wr.req_atomic;
        write_data   = ptw_wr.req_data;
        write_strb   = ptw_wr.req_strb;
      end
      2'(WR_CMDQ): begin
        write_id     = MEM_ID_CMDQ;
        write_addr   = cmdq_wr.req_addr;
        write_beats  = cmdq_wr.req_beats;
        write_atomic = 1'b0;
        write_data   = cmdq_wr.req_data;
        write_strb   = cmdq_wr.req_strb;
      end
      2'(WR_FLTQ): begin
        write_id     = MEM_ID_FLTQ;
        write_addr   = fltq_wr.req_addr;
        write_beats  = fltq_wr.req_beats;
        write_atomic = 1'b0;
        write_data   = fltq_wr.req_data;
        write_strb   = fltq_wr.req_strb;
      end
      default: begin
        write_id     = MEM_ID_PRQ;
        write_addr   = prq_wr.req_addr;
        write_beats  = prq_wr.req_beats;
        write_atomic = 1'b0;
        write_data   = prq_wr.req_data;
        write_strb   = prq_wr.req_strb;
      end
    endcase
  end

  // a single beat with one 32-bit half enabled is an MSI and goes out as a 4-byte write
  assign write_single_word = (write_beats == '0) && !write_atomic &&
      (write_strb[0] == STRB_LOW_WORD || write_strb[0] == STRB_HIGH_WORD);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
    end else if (write_load) begin
      aw_valid_q <= 1'b1;
    end else if (aw_ready) begin
      aw_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_load) begin
      aw_id_q    <= write_id;
      aw_addr_q  <= write_addr;
      aw_len_q   <= LEN_W'(write_beats);
      aw_size_q  <= write_single_word ? AXI_SIZE_4B : AXI_SIZE_8B;
      // the swap beat of a compare at an odd doubleword wraps to the even one below
      aw_burst_q <= (write_atomic && write_addr[3]) ? AXI_BURST_WRAP : AXI_BURST_INCR;
      aw_atop_q  <= write_atomic ? ATOP_COMPARE : 6'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
      w_beat_q  <= '0;
    end else if (write_load) begin
      w_valid_q <= 1'b1;
      w_beat_q  <= '0;
    end else if (w_valid_q && w_ready) begin
      w_valid_q <= !w_last_q;
      w_beat_q  <= w_beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_load) begin
      w_payload_q      <= write_data;
      w_payload_strb_q <= write_strb;
      w_beats_q        <= write_beats;
      w_data_q         <= write_data[0];
      w_strb_q         <= write_strb[0];
      w_last_q         <= (write_beats == '0);
    end else if (w_valid_q && w_ready && !w_last_q) begin
      w_data_q <= w_payload_q[w_beat_q+1'b1];
      w_strb_q <= w_payload_strb_q[w_beat_q+1'b1];
      w_last_q <= (w_beat_q + 1'b1 == w_beats_q);
    end
  end

  assign mem.aw_valid  = aw_valid_q;
  assign mem.aw_id     = aw_id_q;
  assign mem.aw_addr   = aw_addr_q;
  assign mem.aw_len    = aw_len_q;
  assign mem.aw_size   = aw_size_q;
  assign mem.aw_burst  = aw_burst_q;
  assign mem.aw_atop   = aw_atop_q;
  assign mem.aw_lock   = 1'b0;
  assign mem.aw_cache  = MEM_AXCACHE;
  assign mem.aw_prot   = MEM_AXPROT;
  assign mem.aw_qos    = '0;
  assign mem.aw_region = '0;
  assign mem.aw_user   = '0;
  assign mem.w_valid   = w_valid_q;
  assign mem.w_data    = w_data_q;
  assign mem.w_strb    = w_strb_q;
  assign mem.w_last    = w_last_q;
  assign mem.r_ready   = response_ready_q;
  assign mem.b_ready   = response_ready_q;

  lgn_fifo #(
      .DEPTH(TAG_DEPTH),
      .T    (tag_t)
  ) u_cmdq_write_tags (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .push_i     (cmdq_wr.req_ready),
      .push_data_i(cmdq_wr.req_tag),
      .full_o     (cmdq_wr_tag_full),
      .pop_i      (cmdq_wr_tag_pop),
      .pop_data_o (cmdq_wr_tag_head),
      .empty_o    (cmdq_wr_tag_empty),
      .count_o    (cmdq_wr_tag_count)
  );

  lgn_fifo #(
      .DEPTH(TAG_DEPTH),
      .T    (tag_t)
  ) u_fltq_tags (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .push_i     (fltq_wr.req_ready),
      .push_data_i(fltq_wr.req_tag),
      .full_o     (fltq_tag_full),
      .pop_i      (fltq_tag_pop),
      .pop_data_o (fltq_tag_head),
      .empty_o    (fltq_tag_empty),
      .count_o    (fltq_tag_count)
  );

  lgn_fifo #(
      .DEPTH(TAG_DEPTH),
      .T    (tag_t)
  ) u_prq_tags (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .push_i     (prq_wr.req_ready),
      .push_data_i(prq_wr.req_tag),
      .full_o     (prq_tag_full),
      .pop_i      (prq_tag_pop),
      .pop_data_o (prq_tag_head),
      .empty_o    (prq_tag_empty),
      .count_o    (prq_tag_count)
  );

  // read responses

  logic r_is_atomic;
  logic r_to_ptw;
  logic r_to_ctx;
  logic r_to_cmdq;

  assign r_is_atomic = ptw_write_busy_q && ptw_write_atomic_q &&
      (r_id == MEM_ID_W'(ptw_write_slot_q));
  assign r_to_ptw = r_take && !r_id[MEM_ID_W-1] && !r_is_atomic;
  assign r_to_ctx = r_take && (r_id == MEM_ID_CTX);
  assign r_to_cmdq = r_take && (r_id == MEM_ID_CMDQ);

  assign ctx_tag_pop = r_to_ctx && r_last;
  assign cmdq_rd_tag_pop = r_to_cmdq && r_last;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_busy_q <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (ptw_rd.req_ready && ptw_rd.req_tag == SLOT_W'(slot)) begin
          read_busy_q[slot] <= 1'b1;
        end else if (r_to_ptw && r_last && r_id[SLOT_W-1:0] == SLOT_W'(slot)) begin
          read_busy_q[slot] <= 1'b0;
        end
      end
    end
  end

  logic ptw_rd_valid_q;
  logic ctx_rd_valid_q;
  logic cmdq_rd_valid_q;
  logic [MEM_DATA_W-1:0] read_data_q;
  logic read_err_q;
  logic read_last_q;
  tag_t ptw_rd_tag_q;
  tag_t ctx_rd_tag_q;
  tag_t cmdq_rd_tag_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ptw_rd_valid_q  <= 1'b0;
      ctx_rd_valid_q  <= 1'b0;
      cmdq_rd_valid_q <= 1'b0;
    end else begin
      ptw_rd_valid_q  <= r_to_ptw;
      ctx_rd_valid_q  <= r_to_ctx;
      cmdq_rd_valid_q <= r_to_cmdq;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_take) begin
      read_data_q   <= r_data;
      read_err_q    <= r_err;
      read_last_q   <= r_last;
      ptw_rd_tag_q  <= r_id[SLOT_W-1:0];
      ctx_rd_tag_q  <= ctx_tag_head;
      cmdq_rd_tag_q <= cmdq_rd_tag_head;
    end
  end

  assign ptw_rd.rsp_valid  = ptw_rd_valid_q;
  assign ptw_rd.rsp_data   = read_data_q;
  assign ptw_rd.rsp_err    = read_err_q;
  assign ptw_rd.rsp_last   = read_last_q;
  assign ptw_rd.rsp_tag    = ptw_rd_tag_q;
  assign ctx_rd.rsp_valid  = ctx_rd_valid_q;
  assign ctx_rd.rsp_data   = read_data_q;
  assign ctx_rd.rsp_err    = read_err_q;
  assign ctx_rd.rsp_last   = read_last_q;
  assign ctx_rd.rsp_tag    = ctx_rd_tag_q;
  assign cmdq_rd.rsp_valid = cmdq_rd_valid_q;
  assign cmdq_rd.rsp_data  = read_data_q;
  assign cmdq_rd.rsp_err   = read_err_q;
  assign cmdq_rd.rsp_last  = read_last_q;
  assign cmdq_rd.rsp_tag   = cmdq_rd_tag_q;

  // write responses

  logic b_to_ptw;
  logic b_to_cmdq;
  logic b_to_fltq;
  logic b_to_prq;

  assign b_to_ptw = b_take && ptw_write_busy_q && (b_id == MEM_ID_W'(ptw_write_slot_q));
  assign b_to_cmdq = b_take && (b_id == MEM_ID_CMDQ);
  assign b_to_fltq = b_take && (b_id == MEM_ID_FLTQ);
  assign b_to_prq = b_take && (b_id == MEM_ID_PRQ);

  assign cmdq_wr_tag_pop = b_to_cmdq;
  assign fltq_tag_pop = b_to_fltq;
  assign prq_tag_pop = b_to_prq;

  // an atomic completes once both its B and its R beat are in
  assign ptw_write_done = ptw_write_busy_q && ptw_write_b_seen_q &&
      (ptw_write_r_seen_q || !ptw_write_atomic_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ptw_write_busy_q   <= 1'b0;
      ptw_write_b_seen_q <= 1'b0;
      ptw_write_r_seen_q <= 1'b0;
    end else if (ptw_wr.req_ready) begin
      ptw_write_busy_q   <= 1'b1;
      ptw_write_b_seen_q <= 1'b0;
      ptw_write_r_seen_q <= 1'b0;
    end else if (ptw_write_done) begin
      ptw_write_busy_q <= 1'b0;
    end else begin
      if (b_to_ptw) begin
        ptw_write_b_seen_q <= 1'b1;
      end
      if (r_take && r_is_atomic) begin
        ptw_write_r_seen_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ptw_wr.req_ready) begin
      ptw_write_slot_q   <= ptw_wr.req_tag;
      ptw_write_atomic_q <= ptw_wr.req_atomic;
      ptw_write_err_q    <= 1'b0;
    end else begin
      if (b_to_ptw && b_err) begin
        ptw_write_err_q <= 1'b1;
      end
      if (r_take && r_is_atomic) begin
        ptw_write_data_q <= r_data;
        if (r_err) begin
          ptw_write_err_q <= 1'b1;
        end
      end
    end
  end

  logic ptw_wr_valid_q;
  logic cmdq_wr_valid_q;
  logic fltq_wr_valid_q;
  logic prq_wr_valid_q;
  logic write_err_q;
  tag_t cmdq_wr_tag_q;
  tag_t fltq_tag_q;
  tag_t prq_tag_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ptw_wr_valid_q  <= 1'b0;
      cmdq_wr_valid_q <= 1'b0;
      fltq_wr_valid_q <= 1'b0;
      prq_wr_valid_q  <= 1'b0;
    end else begin
      ptw_wr_valid_q  <= ptw_write_done;
      cmdq_wr_valid_q <= b_to_cmdq;
      fltq_wr_valid_q <= b_to_fltq;
      prq_wr_valid_q  <= b_to_prq;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_take) begin
      write_err_q   <= b_err;
      cmdq_wr_tag_q <= cmdq_wr_tag_head;
      fltq_tag_q    <= fltq_tag_head;
      prq_tag_q     <= prq_tag_head;
    end
  end

  assign ptw_wr.rsp_valid  = ptw_wr_valid_q;
  assign ptw_wr.rsp_err    = ptw_write_err_q;
  assign ptw_wr.rsp_data   = ptw_write_data_q;
  assign ptw_wr.rsp_tag    = ptw_write_slot_q;
  assign cmdq_wr.rsp_valid = cmdq_wr_valid_q;
  assign cmdq_wr.rsp_err   = write_err_q;
  assign cmdq_wr.rsp_data  = '0;
  assign cmdq_wr.rsp_tag   = cmdq_wr_tag_q;
  assign fltq_wr.rsp_valid = fltq_wr_valid_q;
  assign fltq_wr.rsp_err   = write_err_q;
  assign fltq_wr.rsp_data  = '0;
  assign fltq_wr.rsp_tag   = fltq_tag_q;
  assign prq_wr.rsp_valid  = prq_wr_valid_q;
  assign prq_wr.rsp_err    = write_err_q;
  assign prq_wr.rsp_data   = '0;
  assign prq_wr.rsp_tag    = prq_tag_q;

  // activity

  // tag counts are kept for the checker, and RESP[0] only tells OKAY from EXOKAY
  logic unused_bits;
  assign unused_bits = ^{ctx_tag_count, cmdq_rd_tag_count, cmdq_wr_tag_count, fltq_tag_count,
                         prq_tag_count, mem.r_resp[0], mem.b_resp[0]};

  assign busy_o = ar_valid_q || aw_valid_q || w_valid_q || (|read_busy_q) ||
      !ctx_tag_empty || !cmdq_rd_tag_empty || !cmdq_wr_tag_empty || !fltq_tag_empty ||
      !prq_tag_empty || ptw_write_busy_q || ptw_rd_valid_q || ctx_rd_valid_q || cmdq_rd_valid_q ||
      ptw_wr_valid_q || cmdq_wr_valid_q || fltq_wr_valid_q || prq_wr_valid_q;

endmodule
