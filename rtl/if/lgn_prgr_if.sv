interface lgn_prgr_if ();

  import lgn_pkg::*;

  // accept answers the PRGR in the same cycle
  logic  valid;
  prgr_t data;
  logic  accept;

  modport cmdq(output valid, output data, input accept);
  modport prq(input valid, input data, output accept);

endinterface
