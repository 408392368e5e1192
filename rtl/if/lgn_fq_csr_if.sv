interface lgn_fq_csr_if ();

  import lgn_pkg::*;

  // register block to fault queue
  logic [       PPN_W-1:0] base_ppn;
  logic [QUEUE_SIZE_W-1:0] size_log2;
  logic [ QUEUE_IDX_W-1:0] head;
  logic                    enable;
  logic                    msi_enable;
  logic [        PA_W-1:0] msi_addr;
  logic [  MSI_DATA_W-1:0] msi_data;
  logic                    msi_send;

  // fault queue to register block, pulses set the sticky status bits
  logic [ QUEUE_IDX_W-1:0] tail;
  logic                    busy;
  logic                    record_written;
  logic                    overflow;
  logic                    write_error;
  logic                    msi_error;
  logic                    stall_drop;
  logic [ STALL_TAG_W-1:0] stall_drop_tag;

  modport regs(
      output base_ppn, size_log2, head, enable, msi_enable, msi_addr, msi_data, msi_send,
      input tail, busy, record_written, overflow, write_error, msi_error, stall_drop, stall_drop_tag
  );

  modport fltq(
      input base_ppn, size_log2, head, enable, msi_enable, msi_addr, msi_data, msi_send,
      output tail, busy, record_written, overflow, write_error, msi_error, stall_drop, stall_drop_tag
  );

endinterface
