interface lgn_sync_status_if ();

  import lgn_pkg::*;

  // invalidation finished in the main TLB, marker accepted by the router
  logic                 inval_done;
  logic                 inval_busy;
  logic                 tlb_stale;
  logic                 ctx_stale;
  logic                 ptw_stale;
  logic                 prq_stale;
  logic [NUM_PORTS-1:0] prev_epoch_empty;

  modport tlb(output inval_done, inval_busy, tlb_stale);
  modport ctx(output ctx_stale);
  modport ptw(output ptw_stale);
  modport prq(output prq_stale);
  modport tbus(output prev_epoch_empty);
  modport cmdq(input inval_done, inval_busy, tlb_stale, ctx_stale, ptw_stale, prq_stale,
               prev_epoch_empty);

endinterface
