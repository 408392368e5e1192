interface lgn_perf_if ();

  import lgn_pkg::*;

  // per port, up to two events a cycle: [0][p] the first and [1][p] the second
  logic [1:0][NUM_PORTS-1:0] xlate;
  logic [1:0][NUM_PORTS-1:0] utlb_hit;
  logic                 tlb_lookup;
  logic                 tlb_hit;
  logic                 tlb_sram_read;
  logic                 walk_start;
  logic                 walk_read;
  logic                 fault_record;
  logic                 prq_record;
  logic                 prq_auto;
  logic                 gated_idle;

  modport tbus(output xlate, utlb_hit);
  modport tlb(output tlb_lookup, tlb_hit, tlb_sram_read);
  modport ptw(output walk_start, walk_read);
  modport fltq(output fault_record);
  modport prq(output prq_record, prq_auto);
  modport pwr(output gated_idle);
  modport regs(
      input xlate, utlb_hit, tlb_lookup, tlb_hit, tlb_sram_read, walk_start, walk_read,
      input fault_record, prq_record, prq_auto, gated_idle
  );

endinterface
