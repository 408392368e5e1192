interface lgn_cq_csr_if ();

  import lgn_pkg::*;

  // register block to command queue
  logic        [       PPN_W-1:0] base_ppn;
  logic        [QUEUE_SIZE_W-1:0] size_log2;
  logic        [ QUEUE_IDX_W-1:0] tail;
  logic                           enable;
  logic                           err_clear;
  logic                           resume_valid;
  logic        [ STALL_TAG_W-1:0] resume_tag;
  logic                           resume_retry;

  // command queue to register block
  logic        [ QUEUE_IDX_W-1:0] head;
  logic                           busy;
  logic                           err;
  cq_err_e                        err_code;
  pin_status_e                    pin_status;
  logic                           sync_irq;
  logic                           err_irq;
  logic                           prgr_full;

  modport regs(
      output base_ppn, size_log2, tail, enable, err_clear, resume_valid, resume_tag, resume_retry,
      input head, busy, err, err_code, pin_status, sync_irq, err_irq, prgr_full
  );

  modport cmdq(
      input base_ppn, size_log2, tail, enable, err_clear, resume_valid, resume_tag, resume_retry,
      output head, busy, err, err_code, pin_status, sync_irq, err_irq, prgr_full
  );

endinterface
