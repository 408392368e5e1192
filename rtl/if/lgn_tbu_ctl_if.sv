interface lgn_tbu_ctl_if ();

  import lgn_pkg::*;

  // to the unit
  logic [PF_DIST_W-1:0] pf_dist;
  logic                 hold;

  // from the unit
  logic                 prev_epoch_empty;
  logic                 stalled;
  logic                 idle;
  logic                 addr_pending;
  // events of the counters, 0 to 2 a cycle: accepted AR and AW, and those of them translated
  // at the handshake, one cycle after their registered lookup
  logic [1:0]           perf_xlate_count;
  logic [1:0]           perf_utlb_hit_count;

  modport tbu(
      input pf_dist, hold,
      output prev_epoch_empty, stalled, idle, addr_pending, perf_xlate_count, perf_utlb_hit_count
  );

  modport ctl(
      output pf_dist, hold,
      input prev_epoch_empty, stalled, idle, addr_pending, perf_xlate_count, perf_utlb_hit_count
  );

endinterface
