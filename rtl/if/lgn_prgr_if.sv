interface lgn_prgr_if ();

  import lgn_pkg::*;

  // one PRGR per valid cycle; accept answers in the same cycle, low when the port's buffer is full
  logic  valid;
  prgr_t data;
  logic  accept;

  modport cmdq(output valid, output data, input accept);
  modport prq(input valid, input data, output accept);

endinterface
