module lgn_prq_chk
  import lgn_pkg::*;
  import lgn_prq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic hold_i,

    // port channels
    input logic      [NUM_PORTS-1:0] in_valid,
    input page_req_t [NUM_PORTS-1:0] in_req,
    input logic      [NUM_PORTS-1:0] in_ready,
    input logic      [NUM_PORTS-1:0] out_valid,
    input logic      [NUM_PORTS-1:0] out_ready,
    input page_rsp_t [NUM_PORTS-1:0] out_rsp,
    input logic      [NUM_PORTS-1:0] in_full,
    input page_req_t [NUM_PORTS-1:0] in_buf,

    // central path
    input logic                         req_valid,
    input logic                         req_ready,
    input xreq_t                        req_data,
    input logic                         pick,
    input logic         [NUM_PORTS-1:0] picked,
    input logic                         flight,
    input logic         [   PORT_W-1:0] flight_port,
    input logic                         outcome,
    input prq_outcome_t                 outcome_data,
    input logic                         inval,
    input logic                         prq_stale,

    // reservations and answers
    input logic      [NUM_PORTS-1:0]                  reserved,
    input logic      [NUM_PORTS-1:0]                  release_port,
    input logic      [NUM_PORTS-1:0][RSP_COUNT_W-1:0] rsp_count,
    input logic                                       auto_valid,
    input logic      [   PORT_W-1:0]                  auto_port,
    input page_rsp_t                                  auto_rsp,
    input logic                                       auto_outcome,
    input logic                                       prgr_valid,
    input logic      [   PORT_W-1:0]                  prgr_port,
    input logic                                       prgr_accept,
    input logic      [NUM_PORTS-1:0]                  stale,
    input logic      [NUM_PORTS-1:0]                  held,

    // ring
    input logic                                              ring_open,
    input logic                                              ring_accept,
    input logic                                              done,
    input logic       [          PORT_W-1:0]                 done_port,
    input logic                                              convert,
    input prq_entry_t                                        convert_entry,
    input logic                                              push,
    input logic                                              pop,
    input logic       [  RECORD_COUNT_W-1:0]                 record_count,
    input logic       [  RECORD_COUNT_W-1:0]                 doomed,
    input logic                                              record_load,
    input prq_entry_t                                        record_head,
    input logic                                              wr_valid,
    input logic                                              wr_ready,
    input logic       [            PA_W-1:0]                 wr_addr,
    input logic       [   MEM_WR_BEAT_W-1:0]                 wr_beats,
    input logic       [       MEM_TAG_W-1:0]                 wr_tag,
    input logic       [    MEM_WR_BEATS-1:0][MEM_DATA_W-1:0] wr_data,
    input logic       [    MEM_WR_BEATS-1:0][MEM_STRB_W-1:0] wr_strb,
    input logic                                              wr_rsp_valid,
    input logic                                              wr_rsp_err,
    input logic                                              wr_waiting,
    input logic                                              record_wait,
    input logic       [           PPN_W-1:0]                 base_ppn,
    input logic                                              csr_enable,
    input logic                                              csr_werr,
    input logic       [     QUEUE_IDX_W-1:0]                 free,
    input logic       [     QUEUE_IDX_W-1:0]                 mask,
    input logic       [     QUEUE_IDX_W-1:0]                 tail,
    input logic                                              enabled
);

  localparam int unsigned RECORD_BYTES = 32;
  localparam int unsigned ENTRY_COUNT_W = RSP_COUNT_W + 2;

  // record layout of the specification, field by field
  function automatic logic [MEM_WR_BEATS-1:0][MEM_DATA_W-1:0] record_words(
      input logic [PORT_W-1:0] port, input page_req_t req);
    logic [MEM_WR_BEATS-1:0][MEM_DATA_W-1:0] words;
    words = '0;
    words[0][0] = req.read;
    words[0][1] = req.write;
    words[0][2] = req.exec;
    words[0][3] = req.priv;
    words[0][4] = req.last;
    words[0][5] = req.pid_valid;
    words[0][9:8] = port;
    words[0][31:16] = req.did;
    words[0][51:32] = req.pid;
    words[0][60:52] = req.group;
    words[1][63:12] = req.page;
    return words;
  endfunction

  // own view of the ports
  logic [NUM_PORTS-1:0] taken;
  logic [NUM_PORTS-1:0] port_full;
  page_req_t [NUM_PORTS-1:0] port_req;
  page_req_t [NUM_PORTS-1:0] taken_req;
  logic running;

  assign taken = in_valid & in_ready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      port_full <= '0;
      running   <= 1'b0;
    end else begin
      port_full <= (port_full & ~picked) | taken;
      running   <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (taken[p]) port_req[p] <= in_req[p];
      if (picked[p]) taken_req[p] <= port_req[p];
    end
  end

  // own view of the response buffers and reservations
  logic [NUM_PORTS-1:0] auto_here;
  logic [NUM_PORTS-1:0] done_here;
  logic [NUM_PORTS-1:0] prgr_here;
  logic [NUM_PORTS-1:0] outcome_here;
  logic [NUM_PORTS-1:0] rsp_pop;
  logic [NUM_PORTS-1:0] booked;
  logic [NUM_PORTS-1:0] asked;
  logic [NUM_PORTS-1:0][ENTRY_COUNT_W-1:0] entries;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_view
    assign auto_here[p] = auto_valid && auto_port == PORT_W'(p);
    assign done_here[p] = done && done_port == PORT_W'(p);
    assign prgr_here[p] = prgr_accept && prgr_port == PORT_W'(p);
    assign outcome_here[p] = outcome && outcome_data.port == PORT_W'(p);
    assign rsp_pop[p] = out_valid[p] && out_ready[p];

    // a record acknowledged now frees its entry for a PRGR of the same cycle, a drop does not
    assign booked[p] = (reserved[p] && !done_here[p]) || picked[p];

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        entries[p] <= '0;
      end else begin
        entries[p] <= entries[p] - ENTRY_COUNT_W'(rsp_pop[p]) + ENTRY_COUNT_W'(auto_here[p]) +
            ENTRY_COUNT_W'(prgr_here[p]);
      end
    end

    always_ff @(posedge clk_i) begin
      if (outcome_here[p]) asked[p] <= outcome_data.record;
    end
  end

  // own view of the central path and the ring
  logic path_taken;
  logic enable_past;
  logic enable_rise;
  logic stop_seen;
  logic record_okay;
  logic okay_past;
  logic rise_past;
  logic [QUEUE_IDX_W-1:0] tail_past;
  logic [QUEUE_IDX_W-1:0] mask_past;
  logic wr_waiting_past;
  logic load_past;
  logic [PA_W-1:0] record_address;
  logic [MEM_WR_BEATS-1:0][MEM_DATA_W-1:0] record_expected;
  page_req_t head_req;

  assign head_req = taken_req[record_head.port];
  assign record_address = {base_ppn, PAGE_W'(0)} + PA_W'(tail) * PA_W'(RECORD_BYTES);
  assign record_expected = record_words(record_head.port, head_req);

  assign enable_rise = csr_enable && !enable_past;
  assign record_okay = wr_rsp_valid && !wr_rsp_err && record_wait && csr_enable && !csr_werr;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      path_taken        <= 1'b0;
      enable_past       <= 1'b0;
      stop_seen         <= 1'b0;
      okay_past         <= 1'b0;
      rise_past         <= 1'b0;
      tail_past         <= '0;
      mask_past         <= '0;
      wr_waiting_past   <= 1'b0;
      load_past         <= 1'b0;
    end else begin
      path_taken        <= (path_taken && !outcome) || (req_valid && req_ready);
      enable_past       <= csr_enable;
      stop_seen         <= (wr_rsp_valid && wr_rsp_err) || (stop_seen && !csr_werr);
      okay_past         <= record_okay;
      rise_past         <= enable_rise;
      tail_past         <= tail;
      mask_past         <= mask;
      wr_waiting_past   <= wr_valid && !wr_ready;
      load_past         <= record_load;
    end
  end

  // handshakes
  a_req_out_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid && !req_ready |=> req_valid && $stable(
      req_data
  ))
  else $error("request to the arbiter dropped or changed before it was taken");

  a_wr_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_valid && !wr_ready |=> wr_valid && $stable(
      wr_addr
  ) && $stable(
      wr_beats
  ) && $stable(
      wr_data
  ) && $stable(
      wr_strb
  ) && $stable(
      wr_tag
  ))
  else $error("ring write dropped or changed before it was taken");

  a_wr_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_rsp_valid |-> wr_waiting)
  else $error("write response while no write is outstanding");

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    a_rsp_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        out_valid[p] && !out_ready[p] |=> out_valid[p] && $stable(
        out_rsp[p]
    ))
    else $error("page response of port %0d dropped or changed before it was taken", p);

    a_ready_empty :
    assert property (@(posedge clk_i) disable iff (!rst_ni) in_ready[p] |-> !port_full[p])
    else $error("port %0d ready with a request still held", p);

    a_ready_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        running && !hold_i && !port_full[p] |-> in_ready[p])
    else $error("port %0d not ready with its buffer empty", p);

    a_ready_hold :
    assert property (@(posedge clk_i) disable iff (!rst_ni) hold_i |-> !in_ready[p])
    else $error("port %0d ready during a hold", p);

    a_taken_loaded :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        taken[p] |=> in_full[p] && in_buf[p] == $past(
        in_req[p]
    ))
    else $error("request taken on port %0d not loaded into its buffer", p);

    // the reservation plus the entries never pass the buffer
    a_rsp_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        32'(rsp_count[p]) + 32'(reserved[p]) <= PRQ_RSP_DEPTH)
    else $error("response buffer of port %0d overbooked", p);

    a_rsp_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(entries[p]) == 32'(rsp_count[p]))
    else $error("response buffer of port %0d lost or gained an entry", p);

    a_rsp_push_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        32'(entries[p]) - 32'(rsp_pop[p]) + 32'(auto_here[p]) + 32'(prgr_here[p]) <= PRQ_RSP_DEPTH)
    else $error("response pushed into the full buffer of port %0d", p);

    a_prgr_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        prgr_here[p] |-> 32'(entries[p]) + 32'(booked[p]) < PRQ_RSP_DEPTH)
    else $error("PRGR for port %0d placed in an entry used or reserved", p);

    a_prgr_refused :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        prgr_valid && !prgr_accept && prgr_port == PORT_W'(p) |->
        32'(entries[p]) + 32'(booked[p]) >= PRQ_RSP_DEPTH)
    else $error("PRGR for port %0d refused with an entry free and not reserved", p);

    a_pick_unreserved :
    assert property (@(posedge clk_i) disable iff (!rst_ni) picked[p] |-> !reserved[p])
    else $error("second reservation for port %0d", p);

    a_release_reserved :
    assert property (@(posedge clk_i) disable iff (!rst_ni) release_port[p] |-> reserved[p])
    else $error("port %0d released without a reservation", p);

    a_one_end :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
        {
          outcome && !ring_accept && outcome_data.port == PORT_W'(p),
          done && done_port == PORT_W'(p),
          convert && convert_entry.port == PORT_W'(p)
        }
    ))
    else $error("page request of port %0d ended twice", p);

    a_stale_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni) stale[p] |-> held[p])
    else $error("stale flag of port %0d without a held request", p);
  end

  // every port watched, from the request taken to its record, answer or drop
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_watch
    a_buffer_kept :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        in_full[p] && !picked[p] |=> in_full[p] && $stable(
        in_buf[p]
    ))
    else $error("request of port %0d lost from its buffer", p);

    a_port_record :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        record_load && record_head.port == PORT_W'(p) |->
        reserved[p] && asked[p] && record_head.req == taken_req[p])
    else $error("record written for port %0d is not its request held", p);

    a_port_taken_back :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        convert && convert_entry.port == PORT_W'(p) |-> convert_entry.req == taken_req[p])
    else $error("record taken back for port %0d is not its request held", p);

    a_port_answer :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        auto_here[p] |-> release_port[p] && taken_req[p].last && auto_rsp.did == taken_req[p].did &&
        auto_rsp.group == taken_req[p].group && auto_rsp.pid_valid == taken_req[p].pid_valid &&
        auto_rsp.pid == (taken_req[p].pid_valid ? taken_req[p].pid : '0))
    else $error("automatic answer of port %0d is not for its request held", p);

    a_port_end :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        release_port[p] |-> (32'(done_here[p]) + 32'(auto_here[p]) == 1) || !taken_req[p].last)
    else $error("request of port %0d with last=1 dropped, or ended two ways", p);

    // code 1 without a record asked, 0 for a full ring, 15 for a closed ring or a record taken back
    a_auto_code :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        auto_here[p] |-> (outcome_here[p] ? (outcome_data.record ?
        (ring_open ? (auto_rsp.code == PRG_SUCCESS && free == '0) : (auto_rsp.code == PRG_FAILURE)) :
        (auto_rsp.code == PRG_INVALID)) : (auto_rsp.code == PRG_FAILURE && asked[p])))
    else $error("automatic answer of port %0d with code %0d", p, auto_rsp.code);
  end

  // reset
  a_reset_quiet :
  assert property (@(posedge clk_i) !rst_ni |=> in_ready == '0 && out_valid == '0)
  else $error("channel ready or response valid in reset");

  // one request in the central path
  a_pick_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pick |-> !req_valid && !path_taken)
  else $error("request taken while another is in the central path");

  a_hold_no_pick :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hold_i && !(req_valid && !req_ready) |=> !req_valid)
  else $error("request presented to the arbiter after a hold");

  a_present_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid |-> flight)
  else $error("request presented outside the central path");

  a_outcome_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      outcome |-> flight && !req_valid && outcome_data.port == flight_port)
  else $error("outcome without a request taken by the arbiter, or for another port");

  a_request_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pick |=> req_data.page_req && !req_data.pin && !req_data.req.prefetch &&
      req_data.req.vpn == taken_req[req_data.port].page &&
      req_data.req.did == taken_req[req_data.port].did &&
      req_data.req.pid == (taken_req[req_data.port].pid_valid ?
                           taken_req[req_data.port].pid : '0) &&
      req_data.req.access == {taken_req[req_data.port].write, taken_req[req_data.port].exec,
                              taken_req[req_data.port].priv})
  else $error("request to the arbiter differs from the one taken from its port");

  // every reservation is the request in flight or a held record
  a_reservations :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'($countones(
      reserved
  )) == 32'(record_count) + 32'(flight))
  else $error("reservations differ from the requests held");

  // automatic answers
  a_auto_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni) auto_valid |-> reserved[auto_port])
  else $error("automatic answer without a reservation");

  a_drop_not_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (outcome && !ring_accept && !auto_outcome) |-> !taken_req[flight_port].last)
  else $error("request with last=1 dropped");

  // records
  a_rec_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push |-> (32'(record_count) < PRQ_REC_DEPTH) || pop)
  else $error("record buffer overflow");

  a_doomed_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) doomed <= record_count)
  else $error("more records taken back than held");

  a_record_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      record_load |-> csr_enable && !csr_werr && !stop_seen && doomed == '0)
  else $error("record write issued while the ring is closed or records are taken back");

  a_record_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_valid && !wr_waiting_past && wr_beats != '0 |-> load_past)
  else $error("record write issued without a record loaded");

  a_record_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      record_load |=> wr_valid && wr_addr == $past(record_address) &&
      wr_beats == MEM_WR_BEAT_W'(PRQ_RECORD_BEATS - 1) && wr_strb == '1 &&
      wr_data == $past(record_expected))
  else $error("record write differs from the oldest record at PQ_TAIL");

  a_tail_moves :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tail != tail_past |->
      (okay_past && tail == ((tail_past + 1'b1) & mask_past)) || (rise_past && tail == '0))
  else $error("PQ_TAIL moved without an acknowledged record or the enable");

  a_free_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(free) + 32'(record_count) <= 32'(mask)
      || free == '0)
  else $error("free slots and held records exceed the ring");

  a_tail_in_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni) enabled |-> (tail & ~mask) == '0)
  else $error("tail outside the ring");

  // stale requests are reported in the cycle of the invalidation
  a_stale_reported :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (inval && held != '0) || (stale & held) != '0 ||
      (outcome && (outcome_data.stale || inval)) |-> prq_stale)
  else $error("stale page request not reported");

endmodule
