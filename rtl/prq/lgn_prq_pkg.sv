package lgn_prq_pkg;

  import lgn_pkg::*;

  localparam int unsigned RSP_COUNT_W = $clog2(PRQ_RSP_DEPTH + 1);
  localparam int unsigned RSP_PTR_W = (PRQ_RSP_DEPTH > 1) ? $clog2(PRQ_RSP_DEPTH) : 1;
  localparam int unsigned RECORD_COUNT_W = $clog2(PRQ_REC_DEPTH + 1);

  // a page request with the port it came from, as held in the record buffer
  typedef struct packed {
    logic [PORT_W-1:0] port;
    page_req_t req;
  } prq_entry_t;

  function automatic prq_record_t record_of(input prq_entry_t entry);
    prq_record_t rec;
    rec = '0;
    rec.read = entry.req.read;
    rec.write = entry.req.write;
    rec.exec = entry.req.exec;
    rec.priv = entry.req.priv;
    rec.last = entry.req.last;
    rec.pid_valid = entry.req.pid_valid;
    rec.port = entry.port;
    rec.did = entry.req.did;
    rec.pid = entry.req.pid;
    rec.group = entry.req.group;
    rec.page = entry.req.page;
    return rec;
  endfunction

endpackage
