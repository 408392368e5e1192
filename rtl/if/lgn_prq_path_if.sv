interface lgn_prq_path_if ();

  import lgn_pkg::*;

  // outcome of the page request in the central path, never refused
  logic         outcome_valid;
  prq_outcome_t outcome;

  // an invalidation marker leaves the router register in this cycle
  logic         inval_valid;

  modport router(output outcome_valid, output outcome, output inval_valid);
  modport prq(input outcome_valid, input outcome, input inval_valid);

endinterface
