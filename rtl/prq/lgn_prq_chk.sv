module lgn_prq_chk
  import lgn_pkg::*;
  import lgn_prq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic hold_i,

    // port channels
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
    input logic                                       prgr_accept,
    input logic      [NUM_PORTS-1:0]                  stale,
    input logic      [NUM_PORTS-1:0]                  held,

    // ring
    input logic                                          ring_accept,
    input logic                                          done,
    input logic       [      PORT_W-1:0]                 done_port,
    input logic                                          convert,
    input prq_entry_t                                    convert_entry,
    input logic                                          push,
    input logic                                          pop,
    input logic       [ RECORD_COUNT_W-1:0]                 rec_count,
    input logic       [ RECORD_COUNT_W-1:0]                 doomed,
    input logic                                          record_load,
    input prq_entry_t                                    rec_head,
    input logic                                          wr_valid,
    input logic                                          wr_ready,
    input logic       [        PA_W-1:0]                 wr_addr,
    input logic       [MEM_WR_BEATS-1:0][MEM_DATA_W-1:0] wr_data,
    input logic                                          wr_rsp_valid,
    input logic                                          wr_waiting,
    input logic       [ QUEUE_IDX_W-1:0]                 free,
    input logic       [ QUEUE_IDX_W-1:0]                 mask,
    input logic       [ QUEUE_IDX_W-1:0]                 tail,
    input logic                                          enabled
);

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
      wr_data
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
    assert property (@(posedge clk_i) disable iff (!rst_ni) in_ready[p] |-> !in_full[p])
    else $error("port %0d ready with its request buffer full", p);

    a_ready_hold :
    assert property (@(posedge clk_i) disable iff (!rst_ni) hold_i |-> !in_ready[p])
    else $error("port %0d ready during a hold", p);

    // the reservation plus the entries never pass the buffer
    a_rsp_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        32'(rsp_count[p]) + 32'(reserved[p]) <= PRQ_RSP_DEPTH)
    else $error("response buffer of port %0d overbooked", p);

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

  // every port watched: the request taken from the port is the one recorded, answered or dropped
  page_req_t [NUM_PORTS-1:0] taken_req;
  logic [NUM_PORTS-1:0] auto_here;
  logic [NUM_PORTS-1:0] done_here;

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (picked[p]) taken_req[p] <= in_buf[p];
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_watch
    assign auto_here[p] = auto_valid && auto_port == PORT_W'(p);
    assign done_here[p] = done && done_port == PORT_W'(p);

    a_buffer_kept :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        in_full[p] && !picked[p] |=> in_full[p] && $stable(
        in_buf[p]
    ))
    else $error("request of port %0d lost from its buffer", p);

    a_port_record :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        record_load && rec_head.port == PORT_W'(p) |-> reserved[p] && rec_head.req == taken_req[p])
    else $error("record written for port %0d is not its request held", p);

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
  end

  // reset
  a_reset_quiet :
  assert property (@(posedge clk_i) !rst_ni |=> in_ready == '0 && out_valid == '0)
  else $error("channel ready or response valid in reset");

  // one request in the central path
  a_pick_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pick |-> !flight && !hold_i)
  else $error("request taken while another is in the central path or during a hold");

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

  a_outcome_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      outcome && !outcome_data.record |-> !ring_accept)
  else $error("record queued for an outcome that asks for none");

  // every reservation is the request in flight or a held record
  a_reservations :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'($countones(
      reserved
  )) == 32'(rec_count) + 32'(flight))
  else $error("reservations differ from the requests held");

  // automatic answers
  a_auto_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni) auto_valid |-> reserved[auto_port])
  else $error("automatic answer without a reservation");

  a_auto_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) auto_outcome |-> !convert)
  else $error("two automatic answers in one cycle");

  a_drop_not_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (outcome && !ring_accept && !auto_outcome) |-> !taken_req[flight_port].last)
  else $error("request with last=1 dropped");

  a_convert_answer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      convert && convert_entry.req.last |-> auto_valid && auto_rsp.code == PRG_FAILURE)
  else $error("record taken back without its response failure");

  a_prgr_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) prgr_accept |-> prgr_valid)
  else $error("PRGR accepted without a command");

  // records
  a_rec_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push |-> (32'(rec_count) < PRQ_REC_DEPTH) || pop)
  else $error("record buffer overflow");

  a_doomed_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) doomed <= rec_count)
  else $error("more records taken back than held");

  a_record_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) record_load |=> wr_data == $past(
      record_of(rec_head)
  ))
  else $error("record write differs from the oldest record");

  a_free_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(free) + 32'(rec_count) <= 32'(mask)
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
