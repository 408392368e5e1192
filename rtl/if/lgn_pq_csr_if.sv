interface lgn_pq_csr_if ();

  import lgn_pkg::*;

  // register block to page-request unit
  logic [       PPN_W-1:0] base_ppn;
  logic [QUEUE_SIZE_W-1:0] size_log2;
  logic [ QUEUE_IDX_W-1:0] head;
  logic                    enable;
  logic                    werr;
  logic                    msi_enable;
  logic [        PA_W-1:0] msi_addr;
  logic [  MSI_DATA_W-1:0] msi_data;
  logic                    msi_send;

  // page-request unit to register block, pulses set the sticky status bits
  logic [ QUEUE_IDX_W-1:0] tail;
  logic                    busy;
  logic                    record_written;
  logic                    overflow;
  logic                    write_error;
  logic                    msi_error;

  modport regs(
      output base_ppn, size_log2, head, enable, werr, msi_enable, msi_addr, msi_data, msi_send,
      input tail, busy, record_written, overflow, write_error, msi_error
  );

  modport prq(
      input base_ppn, size_log2, head, enable, werr, msi_enable, msi_addr, msi_data, msi_send,
      output tail, busy, record_written, overflow, write_error, msi_error
  );

endinterface
