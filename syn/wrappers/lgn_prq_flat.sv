module lgn_prq_flat
  import lgn_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
           lgn_prq_port_if.prq     ports   [NUM_PORTS],
    output logic                   req_out_valid,
    input  logic                   req_out_ready,
    output xreq_t                  req_out_data,
           lgn_prq_path_if.prq     path_in,
           lgn_prgr_if.prq         prgr_in,
           lgn_mem_wr_if.requester mem_wr,
           lgn_pq_csr_if.prq       csr,
           lgn_sync_status_if.prq  sync,
           lgn_perf_if.prq         perf,
    input  logic                   hold_i,
    output logic                   pending_o,
    output logic                   busy_o
);

  lgn_stream_if #(.T(xreq_t)) req_out ();

  assign req_out_valid = req_out.valid;
  assign req_out.ready = req_out_ready;
  assign req_out_data = req_out.data;

  lgn_prq u_unit (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .ports    (ports),
      .req_out  (req_out),
      .path_in  (path_in),
      .prgr_in  (prgr_in),
      .mem_wr   (mem_wr),
      .csr      (csr),
      .sync     (sync),
      .perf     (perf),
      .hold_i   (hold_i),
      .pending_o(pending_o),
      .busy_o   (busy_o)
  );

endmodule
