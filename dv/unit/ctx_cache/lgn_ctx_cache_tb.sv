module lgn_ctx_cache_tb #(
    parameter int unsigned CTX_ENTRIES  = lgn_pkg::CTX_ENTRIES,
    parameter int unsigned CTX_MB_DEPTH = lgn_pkg::CTX_MB_DEPTH
);

  import lgn_pkg::*;

  localparam int unsigned NUM_DEVICES = 28;
  localparam int unsigned NUM_TAGS = 256;
  localparam int unsigned MAX_OUTSTANDING = NUM_PORTS * PORT_CREDITS;
  localparam int unsigned TIMEOUT = 20000;
  localparam logic [PPN_W-1:0] DDT_PPN = 36'h0_0008_0000;
  localparam logic [PA_W-1:0] LEAF_BASE = 48'h0000_9000_0000;
  localparam logic [PA_W-1:0] PT_BASE = 48'h0000_a000_0000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  lgn_cfg_if cfg_bus ();
  lgn_stream_if #(.T(xreq_t)) req_in ();
  lgn_stream_if #(.T(cmd_op_t)) cmd_in ();
  lgn_stream_if #(.T(pipe_op_t)) op_out ();
  lgn_flow_if #(.T(pred_update_t)) pred_in ();
  lgn_mem_rd_if mem_rd ();
  lgn_sync_status_if sync ();
  logic busy;

  lgn_ctx_cache #(
      .CTX_ENTRIES (CTX_ENTRIES),
      .CTX_MB_DEPTH(CTX_MB_DEPTH)
  ) u_dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .cfg    (cfg_bus),
      .req_in (req_in),
      .cmd_in (cmd_in),
      .op_out (op_out),
      .pred_in(pred_in),
      .mem_rd (mem_rd),
      .sync   (sync),
      .busy_o (busy)
  );

  int errors = 0;
  int cycle = 0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 30) $display("FAIL t=%0t %s", $time, msg);
  endfunction

  // memory image, doubleword addressed
  logic [63:0] mem[logic [PA_W-1:0]];
  logic [63:0] old_mem[logic [PA_W-1:0]];
  bit error_at[logic [PA_W-1:0]];
  bit window_open = 0;

  function automatic logic [63:0] read_dw(logic [PA_W-1:0] addr, bit use_old);
    if (use_old && old_mem.exists(addr)) return old_mem[addr];
    if (mem.exists(addr)) return mem[addr];
    return '0;
  endfunction

  function automatic bit read_err(logic [PA_W-1:0] addr);
    return error_at.exists(addr);
  endfunction

  task automatic write_dw(logic [PA_W-1:0] addr, logic [63:0] data);
    if (window_open && !old_mem.exists(addr)) old_mem[addr] = read_dw(addr, 0);
    mem[addr] = data;
  endtask

  // expected outcome of the context stage
  typedef struct packed {
    logic          resolved;
    xlate_status_e status;
    fault_cause_e  cause;
    ctx_t          ctx;
  } result_t;

  function automatic result_t fault_result(fault_cause_e cause, logic pide = 0, logic suppress = 0);
    result_t r;
    r = '0;
    r.resolved = 1'b1;
    r.status = XS_FAULT;
    r.cause = cause;
    r.ctx.pide = pide;
    r.ctx.suppress = suppress;
    return r;
  endfunction

  // reference decode, written from the memory formats
  function automatic result_t model(xreq_t req, dir_mode_e dir_mode, bit use_old);
    result_t r;
    logic [PA_W-1:0] l1_addr;
    logic [PA_W-1:0] ctx_addr;
    logic [PA_W-1:0] pt_addr;
    logic [63:0] l1;
    logic [63:0] dw[8];
    logic [63:0] pt[2];
    logic [2:0] mode;
    logic [4:0] pt_size;
    logic pide;
    logic stage1;
    logic stage2;
    logic bad;
    logic [63:0] va;
    longint pt_pages;

    r  = '0;
    va = {req.req.vpn, 12'h000};
    // a page request takes the context fields of a translation, with an outcome of its own
    if (req.page_req && dir_mode == DIR_BARE) begin
      r = fault_result(CAUSE_NONE);
      r.ctx.mode = MODE_BYPASS;
      return r;
    end
    if (req.page_req && dir_mode != DIR_TWO_LEVEL) return fault_result(CAUSE_NONE);
    if (dir_mode == DIR_BARE) begin
      r.resolved = 1'b1;
      r.ctx.mode = MODE_BYPASS;
      r.status   = (va[63:48] == 0) ? XS_OK : XS_TERMINATE;
      return r;
    end
    if (dir_mode != DIR_TWO_LEVEL) begin
      r.resolved = 1'b1;
      r.status   = XS_TERMINATE;
      return r;
    end

    l1_addr = {DDT_PPN, 12'h000} + 48'(req.req.did[15:6]) * 8;
    l1 = read_dw(l1_addr, use_old);
    if (read_err(l1_addr)) return fault_result(CAUSE_DIR_ACCESS, 0);
    if (!l1[0]) return fault_result(CAUSE_DDT_INVALID, 0);
    if (l1[9:1] != 0 || l1[63:46] != 0) return fault_result(CAUSE_DDT_INVALID, 0);

    ctx_addr = {l1[45:10], 12'h000} + 48'(req.req.did[5:0]) * 64;
    bad = 0;
    for (int i = 0; i < 8; i++) begin
      dw[i] = read_dw(ctx_addr + 48'(i * 8), use_old);
      if (read_err(ctx_addr + 48'(i * 8))) bad = 1;
    end
    if (bad) return fault_result(CAUSE_DIR_ACCESS, 0);
    if (!dw[0][0]) return fault_result(CAUSE_CTX_INVALID, 0);
    mode = dw[0][3:1];
    pt_size = dw[0][15:11];
    pide = dw[0][9];
    stage1 = (mode == 2) || (mode == 4);
    stage2 = (mode == 3) || (mode == 4);
    pt_pages = (pt_size > 8) ? (1 << ((pt_size > 20 ? 20 : pt_size) - 8)) : 1;
    if (mode > 4 || dw[0][63:49] != 0 || dw[1][63:36] != 0 || dw[2][63:36] != 0 ||
        dw[3][63:36] != 0 || dw[4] != 0 || dw[5] != 0 || dw[6] != 0 || dw[7] != 0 ||
        (stage2 && dw[2][1:0] != 0) ||
        (stage1 && pide && (pt_size > 20 || (dw[3][35:0] % pt_pages) != 0)))
      return fault_result(CAUSE_CTX_MISCONFIG, pide, dw[0][8]);

    r.ctx = '{
        mode: ctx_mode_e'(mode),
        s1_fmt: s1_fmt_e'(dw[0][4]),
        s2_fmt: s2_fmt_e'(dw[0][5]),
        ade: dw[0][6],
        stall: dw[0][7],
        suppress: dw[0][8],
        sum: dw[0][10],
        pide: pide,
        pre: dw[0][48],
        vmid: dw[0][31:16],
        asid: dw[0][47:32],
        s1_root: dw[1][35:0],
        s2_root: dw[2][35:0]
    };

    if (pide && stage1) begin
      if ((64'(req.req.pid) >> pt_size) != 0) return fault_result(CAUSE_PT_INVALID, 1, dw[0][8]);
      pt_addr = {dw[3][35:0], 12'h000} + 48'(req.req.pid) * 16;
      pt[0]   = read_dw(pt_addr, use_old);
      pt[1]   = read_dw(pt_addr + 8, use_old);
      if (read_err(pt_addr) || read_err(pt_addr + 8))
        return fault_result(CAUSE_DIR_ACCESS, 1, dw[0][8]);
      if (!pt[0][0] || pt[0][15:1] != 0 || pt[0][63:32] != 0 || pt[1][63:36] != 0)
        return fault_result(CAUSE_PT_INVALID, 1, dw[0][8]);
      r.ctx.asid = pt[0][31:16];
      r.ctx.s1_root = pt[1][35:0];
    end

    // a page request passes on a valid context with PRE and any mode but FAULT_ALL
    if (req.page_req) begin
      r.resolved = 1;
      r.status = (mode != 0 && dw[0][48]) ? XS_OK : XS_FAULT;
      r.cause = (mode == 0) ? CAUSE_FAULT_ALL : CAUSE_NONE;
      if (mode == 0) r.ctx.stall = 0;
      if (mode == 1 && va[63:48] != 0) r.ctx.stall = 0;
      return r;
    end

    case (mode)
      0: begin
        r.resolved = 1;
        r.status = XS_FAULT;
        r.cause = CAUSE_FAULT_ALL;
        r.ctx.stall = 0;
      end
      1: begin
        r.resolved = 1;
        r.status = (va[63:48] == 0) ? XS_OK : XS_FAULT;
        r.cause = (va[63:48] == 0) ? CAUSE_NONE : CAUSE_ACCESS_FAULT;
        if (va[63:48] != 0) r.ctx.stall = 0;
      end
      2, 4: begin
        if (dw[0][4] ? (va[63:47] != 0 && va[63:47] != '1) : (va[63:38] != 0 && va[63:38] != '1))
        begin
          r.resolved = 1;
          r.status = XS_FAULT;
          r.cause = CAUSE_S1_PAGE_FAULT;
        end
      end
      default: begin
        if (dw[0][5] ? (va[63:50] != 0) : (va[63:41] != 0)) begin
          r.resolved = 1;
          r.status = XS_FAULT;
          r.cause = CAUSE_GUEST_PAGE_FAULT;
        end
      end
    endcase
    return r;
  endfunction

  // device pool
  logic [DID_W-1:0] dev_did[NUM_DEVICES];
  logic [PID_W-1:0] pid_pool[8] = '{0, 1, 5, 17, 63, 100, 20'h80000, 3};

  function automatic logic [PA_W-1:0] leaf_of(int l1_index);
    return LEAF_BASE + 48'(l1_index) * 4096;
  endfunction

  function automatic logic [PA_W-1:0] ctx_addr_of(logic [DID_W-1:0] did);
    return leaf_of(int'(did[15:6])) + 48'(did[5:0]) * 64;
  endfunction

  function automatic logic [PA_W-1:0] pt_of(int device);
    return PT_BASE + 48'(device) * 48'h1_0000;
  endfunction

  // a random context, mostly good, sometimes broken in one way
  task automatic write_context(int device, int flaw, int force_mode = -1, int force_pide = -1,
                               int force_pt_size = -1, int force_formats = -1,
                               int force_pre = -1);
    logic [63:0] dw[8];
    logic [2:0] mode;
    logic [4:0] pt_size;
    logic [PA_W-1:0] base;

    mode = (force_mode >= 0) ? 3'(force_mode) : 3'($urandom_range(0, 4));
    pt_size = (force_pt_size >= 0) ? 5'(force_pt_size) : 5'($urandom_range(0, 6));
    dw[0] = '0;
    dw[0][0] = 1'b1;
    dw[0][3:1] = mode;
    dw[0][8:4] = 5'($urandom);
    if (force_formats >= 0) dw[0][5:4] = 2'(force_formats);
    dw[0][9] = (force_pide >= 0) ? 1'(force_pide) : ($urandom_range(0, 2) == 0);
    dw[0][10] = 1'($urandom);
    dw[0][15:11] = pt_size;
    dw[0][47:16] = $urandom;
    dw[0][48] = (force_pre >= 0) ? 1'(force_pre) : 1'($urandom);
    dw[1] = {28'h0, 4'($urandom), $urandom};
    dw[2] = {28'h0, 4'($urandom), $urandom & 32'hffff_fffc};
    dw[3] = 64'(pt_of(device) >> 12);
    for (int i = 4; i < 8; i++) dw[i] = '0;

    case (flaw)
      1: dw[0][0] = 1'b0;
      2: dw[0][3:1] = 3'($urandom_range(5, 7));
      3: begin
        dw[0][3:1] = 3'(MODE_S1);
        dw[0][9] = 1'b1;
        dw[0][15:11] = ($urandom_range(0, 1) != 0) ? 5'(PT_SIZE_MAX + 1) :
            5'($urandom_range(22, 31));
        // an aligned table on every other device, so that the size alone makes the fault
        if ((device % 2) == 0) dw[3] = 64'h0001_0000;
      end
      4: dw[0][49+$urandom_range(0, 14)] = 1'b1;
      5: dw[1][36+$urandom_range(0, 27)] = 1'b1;
      6: dw[$urandom_range(4, 7)][$urandom_range(0, 63)] = 1'b1;
      7: begin
        dw[0][3:1] = 3'(3 + $urandom_range(0, 1));
        dw[2][$urandom_range(0, 1)] = 1'b1;
      end
      8: dw[3][36+$urandom_range(0, 27)] = 1'b1;
      9: begin
        dw[0][3:1] = 3'(MODE_NESTED);
        dw[0][9] = 1'b1;
        dw[0][15:11] = 5'd10;
        // one or two pages off is misaligned for 16 KiB, four pages is aligned
        dw[3] = dw[3] + 64'(1 << $urandom_range(0, 2));
      end
      10: begin
        dw[0][3:1]   = 3'(MODE_S2);
        dw[0][15:11] = 5'($urandom_range(21, 31));
      end
      default: ;
    endcase

    base = ctx_addr_of(dev_did[device]);
    for (int i = 0; i < 8; i++) write_dw(base + 48'(i * 8), dw[i]);
  endtask

  task automatic write_pt_entry(int device, logic [PID_W-1:0] pid, int flaw);
    logic [63:0] w0;
    logic [63:0] w1;
    logic [PA_W-1:0] addr;

    w0 = {32'h0, 16'($urandom), 15'h0, 1'b1};
    w1 = {28'h0, 4'($urandom), $urandom};
    case (flaw)
      1: w0[0] = 1'b0;
      2: w0[$urandom_range(1, 15)] = 1'b1;
      3: w0[32+$urandom_range(0, 31)] = 1'b1;
      4: w1[36+$urandom_range(0, 27)] = 1'b1;
      default: ;
    endcase
    addr = pt_of(device) + 48'(pid) * 16;
    if (pid < 64) begin
      write_dw(addr, w0);
      write_dw(addr + 8, w1);
    end
  endtask

  task automatic build_directory();
    mem.delete();
    error_at.delete();
    // level-1 entries: index 0..8 valid, 9 invalid, 10 reserved bit set, 11 read error
    for (int l1_index = 0; l1_index < 12; l1_index++) begin
      logic [63:0] entry;
      entry = {18'h0, leaf_of(l1_index) [PA_W-1:12], 9'h0, 1'b1};
      if (l1_index == 9) entry[0] = 1'b0;
      if (l1_index == 10) entry[5] = 1'b1;
      write_dw({DDT_PPN, 12'h000} + 48'(l1_index) * 8, entry);
    end
    for (int d = 0; d < NUM_DEVICES; d++) begin
      bit unique_did;
      do begin
        if (d >= 16 && d < 19) dev_did[d] = {10'(d - 7), 6'($urandom)};
        else dev_did[d] = {10'((d < 16) ? d % 9 : $urandom_range(0, 8)), 6'($urandom)};
        unique_did = 1;
        for (int k = 0; k < d; k++) begin
          if (dev_did[k] == dev_did[d]) unique_did = 0;
        end
      end while (!unique_did);
      case (d)
        0: write_context(d, 0);
        1: write_context(d, 0, int'(MODE_NESTED), 0, -1, 2'b10);
        2: write_context(d, 0, int'(MODE_S1), 1, 6, 2'b01);
        3: write_context(d, 0, int'(MODE_S2), 0, -1, 2'b00);
        4: write_context(d, 0, int'(MODE_BYPASS), 0);
        5: write_context(d, 0, int'(MODE_FAULT_ALL), 0);
        default: write_context(d, (d >= 6 && d < 16) ? d - 5 : $urandom_range(0, 30));
      endcase
      foreach (pid_pool[i]) write_pt_entry(d, pid_pool[i], (d >= 4) ? $urandom_range(0, 16) : 0);
    end
    // device 2 uses process IDs: entry 1 invalid, entry 5 with a reserved bit, entry 63 unreadable
    write_pt_entry(2, 1, 1);
    write_pt_entry(2, 5, 3);

    // read errors on a level-1 entry, a context beat and a process-table entry
    error_at[{DDT_PPN, 12'h000}+48'(11)*8] = 1;
    error_at[ctx_addr_of(dev_did[NUM_DEVICES-1])+48] = 1;
    error_at[ctx_addr_of(dev_did[NUM_DEVICES-2])] = 1;
    error_at[pt_of(2)+63*16+8] = 1;
  endtask

  // memory server, in-order with random latency; data is taken when the request is accepted
  typedef struct {
    logic [PA_W-1:0] addr;
    logic [MEM_TAG_W-1:0] tag;
    int ready_at;
    logic [63:0] data[8];
    bit err[8];
    int beats;
  } mem_job_t;

  mem_job_t jobs[$];
  logic [PA_W-1:0] watch_addr = '1;
  int watch_count = 0;
  int mem_beat = 0;
  int mem_latency_max = 20;
  int mem_ready_rate = 70;
  int reads_of[logic [PA_W-1:0]];

  // stimulus knobs
  int req_rate = 50;
  int op_ready_rate = 70;
  int inval_rate = 0;
  int modify_rate = 0;
  int pred_rate = 0;
  bit allow_pin = 1;
  int page_req_rate = 0;
  bit page_req_busy = 0;
  int device_span = NUM_DEVICES;
  dir_mode_e dir_mode = DIR_TWO_LEVEL;

  // outstanding requests, indexed by {pin, port, slot}
  bit out_busy[NUM_TAGS];
  xreq_t out_req[NUM_TAGS];
  result_t out_exp0[NUM_TAGS];
  result_t out_exp1[NUM_TAGS];
  result_t out_later[NUM_TAGS][$];
  int out_since[NUM_TAGS];
  int out_reads[NUM_TAGS];
  bit out_inval[NUM_TAGS];
  int dir_reads = 0;
  int max_answer_reads = 0;
  pipe_op_t out_last_op[NUM_TAGS];
  int cmd_pushed = 0;
  int cmd_accepted = 0;
  int window_close_at = 0;
  int outstanding = 0;
  bit pin_busy = 0;
  inval_t inval_expected[$];
  cmd_op_t cmd_queue[$];
  bit modify_pending = 0;

  // ops that went ahead of a waiting port request, seen as they leave one cycle after entering
  bit req_was_waiting = 0;
  int req_ops_passed = 0;
  bit req_passed_lookup = 0;
  int most_req_ops_passed = 0;
  int req_waits_with_lookups = 0;

  // parked requests seen at the miss buffer, and whether a walk of their device has ended since
  bit parked_tag[NUM_TAGS];
  int parked_entry[NUM_TAGS];
  bit parked_walked[NUM_TAGS];
  logic [DID_W-1:0] parked_did[NUM_TAGS];
  int replay_left_entry = -1;
  bit replay_before = 0;
  int replay_run = 0;
  int longest_replay_run = 0;
  int n_replays = 0;
  int n_replays_back_to_back = 0;
  int n_reused_after_replay = 0;
  int n_reparked = 0;

  // predictor bits ever set per entry
  bit ever_first[CTX_ENTRIES];
  bit ever_4k[CTX_ENTRIES];
  bit ever_2m[CTX_ENTRIES];

  // statistics
  int n_ops = 0;
  int n_resolved = 0;
  int n_lookup = 0;
  int n_inval = 0;
  int n_page_ok = 0;
  int n_page_fault = 0;
  int n_cause[256];
  int n_double_hits = 0;
  bit saw_stale = 0;

  function automatic int tag_of(xreq_t r);
    return int'({r.page_req, r.pin, r.port, r.req.slot});
  endfunction

  function automatic logic [VPN_W-1:0] random_vpn();
    int pattern;
    pattern = $urandom_range(0, 11);
    case (pattern)
      0, 6, 7, 8, 9: return VPN_W'($urandom_range(0, 1000));
      1: return {26'h3ff_ffff, 26'($urandom)};
      10: return {16'hffff, 1'b0, 35'($urandom)};
      11: return {25'h1ff_ffff, 1'b0, 26'($urandom)};
      2: return {17'h0, 3'($urandom), 32'($urandom)};
      3: return {14'h0, 6'($urandom), 32'($urandom)};
      4: return {17'h1_ffff, 3'($urandom), 32'($urandom)};
      default: return {20'($urandom), 32'($urandom)};
    endcase
  endfunction

  function automatic xreq_t random_request(bit pin, bit page_req = 0);
    xreq_t r;
    int device;
    device = $urandom_range(0, device_span - 1);
    r = '0;
    r.pin = pin;
    r.page_req = page_req;
    r.port = pin ? '0 : PORT_W'($urandom);
    r.req.prefetch = (pin || page_req) ? 1'b0 : 1'($urandom);
    r.req.slot = (pin || page_req) ? '0 : MB_IDX_W'($urandom);
    r.req.did = dev_did[device];
    r.req.pid = pid_pool[$urandom_range(0, 7)];
    r.req.vpn = random_vpn();
    r.req.access = 3'($urandom);
    return r;
  endfunction

  function automatic string describe(logic resolved, xlate_status_e status, fault_cause_e cause,
                                     ctx_t ctx);
    return $sformatf("resolved %0d status %s cause %h ctx %h", resolved, status.name(), cause, ctx);
  endfunction

  function automatic bit result_match(pipe_op_t op, result_t e);
    if (op.resolved != e.resolved || op.status != e.status || op.cause != e.cause) return 0;
    return op.ctx == e.ctx;
  endfunction

  // drivers
  logic req_valid_q;
  xreq_t req_data_q;
  logic cmd_valid_q;
  cmd_op_t cmd_data_q;
  logic mem_rsp_valid_q;
  logic [63:0] mem_rsp_data_q;
  logic mem_rsp_err_q;
  logic mem_rsp_last_q;
  logic [MEM_TAG_W-1:0] mem_rsp_tag_q;
  logic mem_req_ready_q;
  logic pred_valid_q;
  pred_update_t pred_data_q;
  logic op_ready_q;

  assign req_in.valid = req_valid_q;
  assign req_in.data = req_data_q;
  assign cmd_in.valid = cmd_valid_q;
  assign cmd_in.data = cmd_data_q;
  assign mem_rd.rsp_valid = mem_rsp_valid_q;
  assign mem_rd.rsp_data = mem_rsp_data_q;
  assign mem_rd.rsp_err = mem_rsp_err_q;
  assign mem_rd.rsp_last = mem_rsp_last_q;
  assign mem_rd.rsp_tag = mem_rsp_tag_q;
  assign mem_rd.req_ready = mem_req_ready_q;
  assign pred_in.valid = pred_valid_q;
  assign pred_in.data = pred_data_q;
  assign op_out.ready = op_ready_q;

  always_comb begin
    cfg_bus.cfg = '0;
    cfg_bus.cfg.dir_mode = dir_mode;
    cfg_bus.cfg.ddt_ppn = DDT_PPN;
  end

  // handshakes seen at the last rising edge
  bit req_taken;
  bit cmd_taken;
  bit mem_req_taken;

  task automatic clear_model();
    for (int t = 0; t < NUM_TAGS; t++) begin
      out_busy[t]   = 0;
      parked_tag[t] = 0;
    end
    replay_left_entry = -1;
    replay_before = 0;
    replay_run = 0;
    outstanding = 0;
    pin_busy = 0;
    page_req_busy = 0;
    inval_expected.delete();
    cmd_queue.delete();
    cmd_pushed   = 0;
    cmd_accepted = 0;
    jobs.delete();
    mem_beat = 0;
    modify_pending = 0;
    window_open = 0;
    old_mem.delete();
    for (int e = 0; e < CTX_ENTRIES; e++) begin
      ever_first[e] = 0;
      ever_4k[e] = 0;
      ever_2m[e] = 0;
    end
    req_valid_q = 0;
    cmd_valid_q = 0;
    mem_rsp_valid_q = 0;
    mem_rsp_last_q = 0;
    mem_rsp_err_q = 0;
    mem_rsp_data_q = '0;
    mem_rsp_tag_q = '0;
    pred_valid_q = 0;
    pred_data_q = '0;
    req_data_q = '0;
    cmd_data_q = '0;
    req_taken = 0;
    cmd_taken = 0;
    mem_req_taken = 0;
  endtask

  // checks and model updates at each rising edge
  task automatic sample ();
    req_taken = req_in.valid && req_in.ready;
    cmd_taken = cmd_in.valid && cmd_in.ready;
    mem_req_taken = mem_rd.req_valid && mem_rd.req_ready;

    if (sync.ctx_stale) saw_stale = 1;
    if (u_dut.stage_valid && !$onehot0(u_dut.hit_vec)) n_double_hits++;

    if (req_was_waiting && op_out.valid && op_out.ready) begin
      req_ops_passed++;
      if (op_out.data.kind == POP_REQ) req_passed_lookup = 1;
    end
    if (req_taken) begin
      if (req_ops_passed > most_req_ops_passed) most_req_ops_passed = req_ops_passed;
      if (req_passed_lookup) req_waits_with_lookups++;
    end
    if (req_taken || !req_in.valid) begin
      req_ops_passed = 0;
      req_passed_lookup = 0;
    end
    req_was_waiting = req_in.valid && !req_in.ready;

    // replays: only of a parked request, in its own entry, after a walk of its device ended
    begin
      int t;
      bit replay_now;
      replay_now = u_dut.take_replay;
      if (u_dut.walk_done) begin
        for (int k = 0; k < NUM_TAGS; k++) begin
          if (parked_tag[k] && parked_did[k] == u_dut.walk_did) parked_walked[k] = 1;
        end
      end
      if (u_dut.park && !replay_now && int'(u_dut.park_idx) == replay_left_entry)
        n_reused_after_replay++;
      replay_left_entry = -1;
      if (replay_now) begin
        t = tag_of(u_dut.stage_req);
        n_replays++;
        if (replay_before) n_replays_back_to_back++;
        if (!parked_tag[t] || parked_entry[t] != int'(u_dut.replay_idx))
          fail($sformatf(
               "replay of miss-buffer entry %0d, which holds no parked request", u_dut.replay_idx));
        else if (!parked_walked[t])
          fail($sformatf("tag %0d replayed before a directory walk of its device ended", t));
        parked_tag[t] = 0;
        if (u_dut.park) n_reparked++;
        else replay_left_entry = int'(u_dut.replay_idx);
      end
      if (u_dut.park) begin
        t = tag_of(u_dut.stage_req);
        parked_tag[t] = 1;
        parked_entry[t] = int'(u_dut.park_idx);
        parked_did[t] = u_dut.stage_req.req.did;
        parked_walked[t] = u_dut.walk_done && u_dut.stage_req.req.did == u_dut.walk_did;
      end
      replay_run = replay_now ? replay_run + 1 : 0;
      if (replay_run > longest_replay_run) longest_replay_run = replay_run;
      replay_before = replay_now;
    end

    // a new request: expected outcomes now, and with the memory before a pending change
    if (req_taken) begin
      int t;
      t = tag_of(req_in.data);
      if (out_busy[t]) fail($sformatf("tag %0d reused", t));
      out_busy[t] = 1;
      out_req[t]  = req_in.data;
      out_exp0[t] = model(req_in.data, dir_mode, 0);
      out_exp1[t] = model(req_in.data, dir_mode, window_open);
      out_later[t].delete();
      out_since[t] = cycle;
      out_reads[t] = dir_reads;
      out_inval[t] = 0;
      if (req_in.data.page_req) page_req_busy = 1;
      else outstanding++;
    end
    if (cmd_taken) begin
      cmd_accepted++;
      if (cmd_in.data.kind == COP_INVAL) begin
        inval_expected.push_back(cmd_in.data.inval);
        for (int t = 0; t < NUM_TAGS; t++) if (out_busy[t]) out_inval[t] = 1;
        if (window_open && cmd_accepted >= window_close_at) begin
          window_open = 0;
          old_mem.delete();
          modify_pending = 0;
        end
      end else begin
        int t;
        t = tag_of(cmd_in.data.pin_req);
        out_busy[t] = 1;
        out_req[t] = cmd_in.data.pin_req;
        out_exp0[t] = model(cmd_in.data.pin_req, dir_mode, 0);
        out_exp1[t] = model(cmd_in.data.pin_req, dir_mode, window_open);
        out_later[t].delete();
        out_since[t] = cycle;
        out_reads[t] = dir_reads;
        out_inval[t] = 0;
      end
    end

    // directory reads
    if (mem_req_taken) begin
      mem_job_t job;
      job.addr = mem_rd.req_addr;
      job.tag = mem_rd.req_tag;
      job.ready_at = cycle + $urandom_range(1, mem_latency_max);
      job.beats = int'(mem_rd.req_beats) + 1;
      if (mem_rd.req_addr[2:0] != 0) fail("directory read not doubleword aligned");
      for (int b = 0; b < job.beats; b++) begin
        job.data[b] = read_dw(mem_rd.req_addr + 48'(b * 8), 0);
        job.err[b]  = read_err(mem_rd.req_addr + 48'(b * 8));
      end
      dir_reads++;
      if (reads_of.exists(mem_rd.req_addr)) reads_of[mem_rd.req_addr]++;
      else reads_of[mem_rd.req_addr] = 1;
      jobs.push_back(job);
    end

    // results
    if (op_out.valid && op_out.ready) begin
      pipe_op_t op;
      op = op_out.data;
      n_ops++;
      if (op.stale && !sync.ctx_stale) fail("stale op leaves the context stage without ctx_stale");
      if (op.kind == POP_INVAL) begin
        n_inval++;
        if (inval_expected.size() == 0) fail("unexpected invalidation op");
        else begin
          inval_t e;
          e = inval_expected.pop_front();
          if (op.inval != e) fail($sformatf("invalidation op %p, expected %p", op.inval, e));
        end
      end else begin
        int t;
        result_t now;
        bit allowed;
        t = tag_of(op.req);
        if (!out_busy[t]) fail($sformatf("op for unknown tag %0d", t));
        else begin
          // the specification's bound on a context miss, counted from the request's acceptance
          if (dir_reads - out_reads[t] > 3 * (CTX_MB_DEPTH + 1))
            fail($sformatf(
                 "tag %0d answered after %0d directory reads, bound %0d",
                 t,
                 dir_reads - out_reads[t],
                 3 * (CTX_MB_DEPTH + 1)
                 ));
          if (dir_reads - out_reads[t] > max_answer_reads)
            max_answer_reads = dir_reads - out_reads[t];
          if (op.stale && !out_inval[t])
            fail($sformatf("tag %0d answered stale without an invalidation", t));
          now = model(op.req, dir_mode, 0);
          if (op.req != out_req[t]) fail($sformatf("tag %0d request payload changed", t));
          allowed = result_match(op, out_exp0[t]) || result_match(op, out_exp1[t]) ||
              result_match(op, now);
          foreach (out_later[t][k]) allowed |= result_match(op, out_later[t][k]);
          if (!allowed) begin
            fail($sformatf(
                 "tag %0d did %h pid %h vpn %h", t, op.req.req.did, op.req.req.pid, op.req.req.vpn
                 ));
            $display("  got      %s", describe(op.resolved, op.status, op.cause, op.ctx));
            $display("  expected %s", describe(out_exp0[t].resolved, out_exp0[t].status,
                                               out_exp0[t].cause, out_exp0[t].ctx));
          end
          if (op.req.page_req) begin
            if (!op.resolved) fail($sformatf("page request tag %0d left unresolved", t));
            if (op.status == XS_OK) n_page_ok++;
            else n_page_fault++;
          end
          if (op.resolved) n_resolved++;
          else begin
            n_lookup++;
            if ((op.pred.first_2m && !ever_first[op.pred.idx]) ||
                (op.pred.seen_4k && !ever_4k[op.pred.idx]) ||
                (op.pred.seen_2m && !ever_2m[op.pred.idx]))
              fail("predictor bit set that was never written");
          end
          n_cause[op.cause]++;
          out_last_op[t] = op;
          out_busy[t] = 0;
          if (op.req.pin) pin_busy = 0;
          else if (op.req.page_req) page_req_busy = 0;
          else outstanding--;
        end
      end
    end

    if (pred_in.data.predictor.valid && pred_in.data.predictor.first_2m)
      ever_first[pred_in.data.predictor.idx] = 1;
    if (pred_in.data.sticky.valid && pred_in.data.sticky.set_seen_4k)
      ever_4k[pred_in.data.sticky.idx] = 1;
    if (pred_in.data.sticky.valid && pred_in.data.sticky.set_seen_2m)
      ever_2m[pred_in.data.sticky.idx] = 1;

    for (int t = 0; t < NUM_TAGS; t++) begin
      if (out_busy[t] && cycle - out_since[t] > TIMEOUT) begin
        fail($sformatf("tag %0d not answered after %0d cycles", t, TIMEOUT));
        out_busy[t] = 0;
      end
    end
  endtask

  function automatic inval_t random_inval();
    inval_t v;
    v = '0;
    v.scope = inval_scope_e'($urandom_range(0, 3));
    v.asid_valid = 1'($urandom);
    v.vmid = VMID_W'($urandom);
    v.asid = ASID_W'($urandom);
    v.vpn = {6'($urandom), 32'($urandom)};
    return v;
  endfunction

  task automatic send_cmd(cmd_op_t op);
    cmd_queue.push_back(op);
    cmd_pushed++;
  endtask

  // change one device in memory and queue the invalidation that covers it
  task automatic modify_directory();
    int device;
    cmd_op_t op;
    // devices 6 to 18 keep their faults for the whole test
    device = $urandom_range(0, 14);
    if (device > 5) device = device + 13;
    window_open = 1;
    modify_pending = 1;
    op = '0;
    op.kind = COP_INVAL;
    op.inval.scope = INV_CTX;
    op.inval.did = dev_did[device];
    if ($urandom_range(0, 1) != 0) begin
      if (device == 2) write_context(device, 0, int'(MODE_S1), 1, 6, 2'b01);
      else write_context(device, (device < 6) ? 0 : $urandom_range(0, 30));
      if ($urandom_range(0, 3) == 0) op.inval.scope = INV_ALL;
    end else begin
      logic [PID_W-1:0] pid;
      pid = pid_pool[$urandom_range(0, 7)];
      write_pt_entry(device, pid, $urandom_range(0, 16));
      op.inval.pid_valid = 1'b1;
      op.inval.pid = pid;
    end
    send_cmd(op);
    window_close_at = cmd_pushed;

    // a request in flight may see any state of the directory while it waits
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (out_busy[t]) out_later[t].push_back(model(out_req[t], dir_mode, 0));
    end
  endtask

  // new stimulus after each rising edge
  task automatic drive();
    if (req_taken) req_valid_q = 0;
    if (!req_valid_q && !page_req_busy && $urandom_range(0, 99) < page_req_rate) begin
      req_valid_q = 1;
      req_data_q  = random_request(0, 1);
    end
    if (!req_valid_q && outstanding < MAX_OUTSTANDING && $urandom_range(0, 99) < req_rate) begin
      xreq_t r;
      r = random_request(0);
      if (!out_busy[tag_of(r)]) begin
        req_valid_q = 1;
        req_data_q  = r;
      end
    end

    if (cmd_taken) cmd_valid_q = 0;
    if (!modify_pending && $urandom_range(0, 9999) < modify_rate) modify_directory();
    if ($urandom_range(0, 9999) < inval_rate) begin
      cmd_op_t op;
      op = '0;
      op.kind = COP_INVAL;
      op.inval = random_inval();
      send_cmd(op);
    end
    if (allow_pin && !pin_busy && $urandom_range(0, 99) < 2) begin
      cmd_op_t op;
      op = '0;
      op.kind = COP_PIN;
      op.pin_req = random_request(1);
      pin_busy = 1;
      send_cmd(op);
    end
    if (!cmd_valid_q && cmd_queue.size() > 0) begin
      cmd_valid_q = 1;
      cmd_data_q  = cmd_queue.pop_front();
    end

    op_ready_q = $urandom_range(0, 99) < op_ready_rate;
    mem_req_ready_q = $urandom_range(0, 99) < mem_ready_rate;

    // each lane on its own, with the fields of an idle lane zero as the main TLB sends them
    pred_data_q = '0;
    if ($urandom_range(0, 99) < pred_rate) begin
      pred_data_q.sticky = sticky_update_t'($urandom);
      pred_data_q.sticky.valid = 1'b1;
    end
    if ($urandom_range(0, 99) < pred_rate) begin
      pred_data_q.predictor = predictor_update_t'($urandom);
      pred_data_q.predictor.valid = 1'b1;
    end
    pred_valid_q = pred_data_q.sticky.valid || pred_data_q.predictor.valid;

    // response beats
    mem_rsp_valid_q = 0;
    mem_rsp_last_q = 0;
    if (jobs.size() > 0 && jobs[0].ready_at <= cycle && $urandom_range(0, 3) != 0) begin
      mem_rsp_valid_q = 1;
      mem_rsp_data_q  = jobs[0].data[mem_beat];
      mem_rsp_err_q   = jobs[0].err[mem_beat];
      mem_rsp_tag_q   = jobs[0].tag;
      mem_rsp_last_q  = (mem_beat == jobs[0].beats - 1);
      if (mem_rsp_last_q) begin
        if (jobs[0].addr == watch_addr) watch_count++;
        void'(jobs.pop_front());
        mem_beat = 0;
      end else begin
        mem_beat++;
      end
    end
  endtask

  task automatic step();
    @(posedge clk);
    sample ();
    cycle++;
    @(negedge clk);
    drive();
  endtask

  task automatic drain(int max_cycles);
    int saved_req;
    int saved_inval;
    int saved_modify;
    int saved_pred;
    bit saved_pin;
    int saved_page;
    saved_req = req_rate;
    saved_inval = inval_rate;
    saved_modify = modify_rate;
    saved_pred = pred_rate;
    saved_pin = allow_pin;
    saved_page = page_req_rate;
    page_req_rate = 0;
    req_rate = 0;
    inval_rate = 0;
    modify_rate = 0;
    allow_pin = 0;
    pred_rate = 0;
    for (int i = 0; i < max_cycles; i++) begin
      step();
      if (outstanding == 0 && !pin_busy && !page_req_busy && !req_valid_q && !cmd_valid_q &&
          cmd_queue.size() == 0 && !busy)
        break;
    end
    req_rate = saved_req;
    inval_rate = saved_inval;
    modify_rate = saved_modify;
    pred_rate = saved_pred;
    allow_pin = saved_pin;
    page_req_rate = saved_page;
  endtask

  task automatic expect_idle(string where);
    if (outstanding != 0 || pin_busy || page_req_busy)
      fail($sformatf("%s: requests left unanswered", where));
    if (busy) fail($sformatf("%s: busy_o with nothing to do", where));
    if (sync.ctx_stale) fail($sformatf("%s: ctx_stale with nothing parked", where));
  endtask

  task automatic do_reset();
    rst_n = 0;
    clear_model();
    repeat (3) @(negedge clk);
    rst_n = 1;
  endtask

  // send one request and wait for its op
  task automatic single(xreq_t r, output pipe_op_t op);
    int t;
    t = tag_of(r);
    req_valid_q = 1;
    req_data_q = r;
    do step(); while (!req_taken);
    req_valid_q = 0;
    for (int i = 0; i < 2000 && out_busy[t]; i++) step();
    op = out_last_op[t];
  endtask

  // directed: directory OFF and BARE
  task automatic test_modes();
    pipe_op_t op;
    xreq_t r;
    req_rate = 0;
    inval_rate = 0;
    modify_rate = 0;
    allow_pin = 0;
    op_ready_rate = 100;
    dir_mode = DIR_OFF;
    r = random_request(0);
    single(r, op);
    if (!op.resolved || op.status != XS_TERMINATE) fail("directory OFF must terminate");
    dir_mode  = DIR_BARE;
    r.req.vpn = 52'h0_0123_4567;
    single(r, op);
    if (!op.resolved || op.status != XS_OK) fail("BARE bypass below 2^48");
    r.req.vpn = 52'h10_0000_0000;
    single(r, op);
    if (!op.resolved || op.status != XS_TERMINATE) fail("BARE above 2^48 must terminate");
    dir_mode = DIR_TWO_LEVEL;
  endtask

  // one cycle of the update port, both lanes as given
  task automatic send_update(sticky_update_t sticky, predictor_update_t predictor);
    pred_data_q.sticky = sticky;
    pred_data_q.predictor = predictor;
    pred_valid_q = sticky.valid || predictor.valid;
    if (predictor.valid && predictor.first_2m) ever_first[predictor.idx] = 1;
    if (sticky.valid && sticky.set_seen_4k) ever_4k[sticky.idx] = 1;
    if (sticky.valid && sticky.set_seen_2m) ever_2m[sticky.idx] = 1;
    step();
    pred_valid_q = 0;
    pred_data_q  = '0;
  endtask

  // look a request up again and compare its entry's predictor and sticky bits
  task automatic expect_bits(inout xreq_t r, input bit first_2m, input bit seen_4k,
                             input bit seen_2m, input string what);
    pipe_op_t op;
    r.req.slot = r.req.slot + 1'b1;
    single(r, op);
    if (op.resolved || op.pred.first_2m != first_2m || op.pred.seen_4k != seen_4k ||
        op.pred.seen_2m != seen_2m) begin
      fail($sformatf(
           "%s: device %h has bits %b%b%b, expected %b%b%b",
           what,
           r.req.did,
           op.pred.first_2m,
           op.pred.seen_4k,
           op.pred.seen_2m,
           first_2m,
           seen_4k,
           seen_2m
           ));
    end
  endtask

  // directed: predictor bits kept per entry and cleared by a new fill, with both lanes of the
  // update port in one cycle for one entry and for two
  task automatic test_predictor();
    pipe_op_t op;
    pipe_op_t other_op;
    xreq_t r;
    xreq_t other;
    int device;
    logic [CTX_IDX_W-1:0] a;
    logic [CTX_IDX_W-1:0] b;
    logic [63:0] w0;
    // a good S1 device without process IDs, beside the S2 device 3, which has none either
    device = 0;
    w0 = {16'h0, 16'h0042, 16'h0007, 5'd0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 3'd2, 1'b1};
    write_dw(ctx_addr_of(dev_did[device]), w0);
    for (int i = 1; i < 8; i++) begin
      if (i != 3) write_dw(ctx_addr_of(dev_did[device]) + 48'(i * 8), '0);
    end
    send_cmd('{kind: COP_INVAL, inval: '{scope: INV_ALL, default: '0}, pin_req: '0});
    repeat (5) step();
    r = random_request(0);
    r.req.did = dev_did[device];
    r.req.vpn = 52'h123;
    single(r, op);
    if (op.resolved || op.ctx.mode != MODE_S1)
      fail($sformatf("predictor test: lookup expected, got %p", op));
    if (op.pred.first_2m || op.pred.seen_4k || op.pred.seen_2m) fail("fresh entry with bits set");
    other = random_request(0);
    other.req.did = dev_did[3];
    other.req.vpn = 52'h456;
    single(other, other_op);
    if (other_op.resolved || other_op.ctx.mode != MODE_S2)
      fail($sformatf("predictor test: lookup of device 3 expected, got %p", other_op));
    a = op.pred.idx;
    b = other_op.pred.idx;
    if (a == b) fail("two devices in one context-cache entry");

    // both lanes for one entry
    send_update('{valid: 1, idx: a, set_seen_4k: 1, set_seen_2m: 0},
                '{valid: 1, idx: a, first_2m: 1});
    expect_bits(r, 1, 1, 0, "both lanes for one entry");
    expect_bits(other, 0, 0, 0, "both lanes for one entry, the other entry");

    // both lanes for two entries, each way round
    send_update('{valid: 1, idx: b, set_seen_4k: 0, set_seen_2m: 1},
                '{valid: 1, idx: a, first_2m: 0});
    expect_bits(r, 0, 1, 0, "predictor lane beside a sticky lane of another entry");
    expect_bits(other, 0, 0, 1, "sticky lane beside a predictor lane of another entry");
    send_update('{valid: 1, idx: a, set_seen_4k: 0, set_seen_2m: 1},
                '{valid: 1, idx: b, first_2m: 1});
    expect_bits(r, 0, 1, 1, "sticky lane beside a predictor lane of another entry");
    expect_bits(other, 1, 0, 1, "predictor lane beside a sticky lane of another entry");

    // one lane alone, and the fields of an idle lane ignored
    send_update('{valid: 1, idx: b, set_seen_4k: 1, set_seen_2m: 0},
                '{valid: 0, idx: b, first_2m: 0});
    expect_bits(other, 1, 1, 1, "sticky lane alone");
    send_update('{valid: 0, idx: a, set_seen_4k: 0, set_seen_2m: 0},
                '{valid: 1, idx: a, first_2m: 1});
    expect_bits(r, 1, 1, 1, "predictor lane alone");

    // a context invalidation clears one entry's bits and keeps the other's
    send_cmd('{kind: COP_INVAL, inval: '{scope: INV_CTX, did: dev_did[device], default: '0},
             pin_req: '0});
    repeat (5) step();
    expect_bits(r, 0, 0, 0, "refill after a context invalidation");
    expect_bits(other, 1, 1, 1, "entry beside a context invalidation");
  endtask

  // directed: an unrelated invalidation during a directory walk; the waiter takes the walk's
  // outcome marked stale, and the cache is not filled
  task automatic test_walk_killed();
    pipe_op_t op;
    xreq_t r;
    int device;
    int reads_before;
    bit stale_seen_with_op;
    cmd_op_t inv;
    device = 1;
    send_cmd('{kind: COP_INVAL, inval: '{scope: INV_ALL, default: '0}, pin_req: '0});
    repeat (5) step();
    mem_latency_max = 60;
    reads_before = reads_of.exists(ctx_addr_of(dev_did[device])) ?
        reads_of[ctx_addr_of(dev_did[device])] : 0;
    r = random_request(0);
    r.req.did = dev_did[device];
    req_valid_q = 1;
    req_data_q = r;
    do step(); while (!req_taken);
    req_valid_q = 0;
    repeat (4) step();
    inv = '0;
    inv.kind = COP_INVAL;
    inv.inval.scope = INV_VA;
    saw_stale = 0;
    send_cmd(inv);
    for (int i = 0; i < 3000 && out_busy[tag_of(r)]; i++) step();
    op = out_last_op[tag_of(r)];
    if (out_busy[tag_of(r)]) fail("request parked across an invalidation never answered");
    else if (!op.stale) fail("answer of a walk stopped by an invalidation is not stale");
    if (!saw_stale) fail("parked request was not marked stale by the invalidation");
    if (sync.ctx_stale) fail("stale flag not cleared by the replay");
    if (reads_of[ctx_addr_of(dev_did[device])] - reads_before != 1)
      fail($sformatf(
           "walk stopped by an invalidation: %0d context reads, expected 1",
           reads_of[ctx_addr_of(
               dev_did[device]
           )] - reads_before
           ));

    // the stopped walk did not fill, so the next request walks again
    r.req.slot = r.req.slot + 1'b1;
    single(r, op);
    if (op.stale) fail("request after the invalidation answered stale");
    if (reads_of[ctx_addr_of(dev_did[device])] - reads_before != 2)
      fail("a walk stopped by an invalidation filled the context cache");
    mem_latency_max = 20;
  endtask

  // directed: invalidations back to back, each arriving faster than a directory walk ends; every
  // miss is answered within the bound, stale, and the invalidations keep flowing
  task automatic test_inval_stream();
    xreq_t r[4];
    int devices[4] = '{0, 3, 4, 5};
    int inval_before;
    int cycle_before;
    int answered;
    int misses;
    cmd_op_t inv;
    send_cmd('{kind: COP_INVAL, inval: '{scope: INV_ALL, default: '0}, pin_req: '0});
    drain(200);
    mem_latency_max = 30;
    mem_ready_rate = 100;
    op_ready_rate = 100;
    inv = '0;
    inv.kind = COP_INVAL;
    inv.inval.scope = INV_VA;
    for (int i = 0; i < 1500; i++) send_cmd(inv);
    inval_before = n_inval;
    cycle_before = cycle;
    misses = (CTX_MB_DEPTH < 4) ? CTX_MB_DEPTH : 4;
    for (int k = 0; k < 4; k++) begin
      r[k] = random_request(0);
      r[k].req.did = dev_did[devices[k]];
      r[k].req.slot = MB_IDX_W'(k);
      r[k].port = PORT_W'(k);
      out_busy[tag_of(r[k])] = 0;
    end
    // requests enter while the stream runs, in gaps left between the commands
    for (int k = 0; k < misses; k++) begin
      cmd_valid_q = 0;
      req_valid_q = 1;
      req_data_q  = r[k];
      do step(); while (!req_taken);
      req_valid_q = 0;
    end
    answered = 0;
    for (int i = 0; i < 3000 && answered < misses; i++) begin
      step();
      answered = 0;
      for (int k = 0; k < misses; k++) if (!out_busy[tag_of(r[k])]) answered++;
    end
    if (answered != misses)
      fail($sformatf("%0d of %0d misses answered under an invalidation stream", answered, misses));
    if (cmd_queue.size() == 0) fail("invalidation stream ended before the misses were answered");
    for (int k = 0; k < misses; k++) begin
      if (!out_busy[tag_of(r[k])] && !out_last_op[tag_of(r[k])].stale)
        fail($sformatf("miss %0d answered fresh under an invalidation stream", k));
    end
    // a replay takes one turn before each command, so commands keep at least a quarter of the
    // cycles while the misses are answered
    if ((n_inval - inval_before) * 4 < cycle - cycle_before)
      fail($sformatf(
           "invalidations held back by the replays: %0d in %0d cycles",
           n_inval - inval_before,
           cycle - cycle_before
           ));
    drain(20000);
    mem_latency_max = 20;
    mem_ready_rate  = 70;
    op_ready_rate   = 70;
  endtask

  // directed: port requests and commands offered back to back. Each port request may wait for at
  // most four commands or replays in a row, and each command for at most two other operations.
  localparam int unsigned REQ_WAIT_OPS = 4;
  localparam int unsigned CMD_WAIT_OPS = 2;

  function automatic xreq_t keyed_request(int device, logic [PID_W-1:0] pid, int index);
    xreq_t r;
    r = random_request(0);
    r.req.did = dev_did[device];
    r.req.pid = pid;
    r.port = PORT_W'(index);
    r.req.slot = MB_IDX_W'(index / NUM_PORTS);
    return r;
  endfunction

  // an empty cache and no random stimulus, for the directed stream tests
  task automatic start_directed_stream();
    send_cmd('{kind: COP_INVAL, inval: '{scope: INV_ALL, default: '0}, pin_req: '0});
    drain(200);
    req_rate = 0;
    inval_rate = 0;
    modify_rate = 0;
    pred_rate = 0;
    allow_pin = 0;
    op_ready_rate = 100;
  endtask

  // a warm context for device 0, so that its port requests leave the stage at once, and a run
  // of address invalidations posted behind it
  task automatic warm_and_post_invals(input int count);
    pipe_op_t op;
    xreq_t r;
    cmd_op_t inv;
    r = keyed_request(0, pid_pool[0], 0);
    single(r, op);
    drain(200);

    inv = '0;
    inv.kind = COP_INVAL;
    inv.inval.scope = INV_VA;
    for (int i = 0; i < count; i++) send_cmd(inv);
  endtask

  task automatic test_cmd_stream();
    xreq_t r;
    int device;
    int index;
    int req_waited;
    int cmd_waited;
    int reqs_in_stream;
    int most_req_waited;
    int most_cmd_waited;
    bit cmd_waiting;

    start_directed_stream();

    // a warm context, so that every port request leaves the stage at once
    device = 0;
    warm_and_post_invals(400);
    repeat (3) step();

    index = 0;
    req_waited = 0;
    cmd_waited = 0;
    reqs_in_stream = 0;
    most_req_waited = 0;
    most_cmd_waited = 0;
    while (cmd_queue.size() > 0) begin
      if (!req_valid_q && outstanding < MAX_OUTSTANDING) begin
        r = keyed_request(device, pid_pool[0], index % NUM_TAGS);
        if (!out_busy[tag_of(r)]) begin
          req_valid_q = 1;
          req_data_q  = r;
          index++;
        end
      end
      cmd_waiting = cmd_valid_q;
      step();
      if (req_taken) begin
        reqs_in_stream++;
        req_waited = 0;
      end else if (req_in.valid && cmd_taken) begin
        req_waited++;
      end
      if (cmd_taken || !cmd_waiting) begin
        cmd_waited = 0;
      end else if (req_taken) begin
        cmd_waited++;
      end
      if (req_waited > most_req_waited) most_req_waited = req_waited;
      if (cmd_waited > most_cmd_waited) most_cmd_waited = cmd_waited;
    end
    if (most_req_waited > REQ_WAIT_OPS)
      fail($sformatf("port request waited behind %0d commands", most_req_waited));
    if (most_cmd_waited > CMD_WAIT_OPS)
      fail($sformatf("command waited behind %0d port requests", most_cmd_waited));
    if (reqs_in_stream == 0) fail("no port request entered during the command stream");
    $display("command stream: %0d port requests taken, waits of %0d commands and %0d requests",
             reqs_in_stream, most_req_waited, most_cmd_waited);
    drain(2000);
  endtask

  // directed: a miss of a cold device parks and replays into a stream of commands, which stops
  // each of its directory walks, while requests of a warm device are offered between. Every op
  // that enters leaves one cycle later, except a replay that misses again, so the count of ops
  // that went ahead of a request can only fall short.
  task automatic test_replay_stream();
    xreq_t r;
    xreq_t cold;
    int index;

    start_directed_stream();
    mem_ready_rate = 100;
    mem_latency_max = 40;
    warm_and_post_invals(600);

    // a request is offered only while the miss buffer has an entry for it, as the credits ensure
    most_req_ops_passed = 0;
    req_waits_with_lookups = 0;
    index = 0;
    cold = keyed_request(1, pid_pool[0], 0);
    while (cmd_queue.size() > 0) begin
      if (!req_valid_q && outstanding < int'(CTX_MB_DEPTH)) begin
        r = keyed_request(0, pid_pool[0], index % NUM_TAGS);
        if (!out_busy[tag_of(cold)]) r.req.did = dev_did[1];
        if (!out_busy[tag_of(r)]) begin
          req_valid_q = 1;
          req_data_q  = r;
          if (r.req.did == dev_did[1]) cold = r;
          index++;
        end
      end
      step();
    end
    if (req_ops_passed > most_req_ops_passed) most_req_ops_passed = req_ops_passed;
    if (most_req_ops_passed > REQ_WAIT_OPS)
      fail($sformatf("port request waited behind %0d commands and replays", most_req_ops_passed));
    if (req_waits_with_lookups == 0) fail("no replay entered while a port request waited");
    $display("replay stream: %0d waits passed by replays, longest %0d ops", req_waits_with_lookups,
             most_req_ops_passed);
    drain(20000);
    mem_latency_max = 20;
    mem_ready_rate  = 70;
  endtask

  // offer one request and wait until the context stage takes it
  task automatic offer(xreq_t r);
    req_valid_q = 1;
    req_data_q  = r;
    do step(); while (!req_taken);
    req_valid_q = 0;
  endtask

  task automatic wait_answered(xreq_t r, string what);
    for (int i = 0; i < 3000 && out_busy[tag_of(r)]; i++) step();
    if (out_busy[tag_of(r)]) fail($sformatf("%s: tag %0d never answered", what, tag_of(r)));
  endtask

  // directed: the replay grant is chosen a cycle ahead. Waiters of one walk replay in consecutive
  // cycles, an entry freed by its replay takes a new miss in the next cycle without a second
  // replay, and a replay that misses again parks in its own entry.
  task automatic test_replay_grant();
    xreq_t r[4];
    xreq_t cold;
    int waiters;
    int reused_before;
    int reparked_before;
    int back_to_back_before;

    start_directed_stream();
    mem_ready_rate = 100;
    mem_latency_max = 20;

    // waiters of one walk, all with the key of the walk; the memory holds the walk until the last
    // has parked
    waiters = (CTX_MB_DEPTH < 4) ? CTX_MB_DEPTH : 4;
    back_to_back_before = n_replays_back_to_back;
    longest_replay_run = 0;
    mem_ready_rate = 0;
    for (int k = 0; k < waiters; k++) begin
      r[k] = keyed_request(3, pid_pool[0], k);
      offer(r[k]);
    end
    mem_ready_rate = 100;
    for (int k = 0; k < waiters; k++) wait_answered(r[k], "waiters of one walk");
    if (longest_replay_run != waiters)
      fail($sformatf(
           "%0d waiters of one walk replayed in a run of %0d cycles", waiters, longest_replay_run));
    if (n_replays_back_to_back - back_to_back_before != waiters - 1)
      fail($sformatf(
           "%0d replays back to back, expected %0d",
           n_replays_back_to_back - back_to_back_before,
           waiters - 1
           ));
    drain(500);

    // a miss offered while the only ready entry replays parks in the entry that the replay frees
    send_cmd('{kind: COP_INVAL, inval: '{scope: INV_ALL, default: '0}, pin_req: '0});
    drain(200);
    reused_before = n_reused_after_replay;
    r[0] = keyed_request(4, pid_pool[0], 0);
    offer(r[0]);
    for (int i = 0; i < 3000 && !u_dut.replay_any; i++) step();
    cold = keyed_request(5, pid_pool[0], 1);
    offer(cold);
    wait_answered(r[0], "replay that frees its entry");
    wait_answered(cold, "miss parked in an entry freed by a replay");
    if (n_reused_after_replay == reused_before)
      fail("no miss parked in the entry freed by the replay before it");
    drain(500);

    // two process IDs of one device: the second replays as a new lookup, misses and parks again
    send_cmd('{kind: COP_INVAL, inval: '{scope: INV_ALL, default: '0}, pin_req: '0});
    drain(200);
    reparked_before = n_reparked;
    r[0] = keyed_request(2, pid_pool[0], 0);
    r[1] = keyed_request(2, pid_pool[3], 1);
    mem_ready_rate = 0;
    offer(r[0]);
    offer(r[1]);
    mem_ready_rate = 100;
    wait_answered(r[0], "first process ID");
    wait_answered(r[1], "second process ID");
    if (n_reparked == reparked_before) fail("no replay parked again in its own entry");
    drain(500);
    mem_ready_rate = 70;
  endtask

  // directed: a storm of invalidations that stops every directory walk, misses of several cold
  // devices that replay into it, and port requests offered throughout. The waits are counted
  // from the operations that enter the context stage.
  task automatic test_storm_waits();
    xreq_t r;
    int index;
    int req_waited;
    int cmd_waited;
    int most_req_waited;
    int most_cmd_waited;
    int req_waits_with_replays;
    int cmd_waits_with_replays;
    bit req_saw_replay;
    bit cmd_saw_replay;
    bit replay_now;
    xreq_t cold;

    start_directed_stream();
    mem_ready_rate = 100;
    mem_latency_max = 30;
    warm_and_post_invals(800);

    index = 0;
    cold = keyed_request(1, pid_pool[0], 0);
    req_waited = 0;
    cmd_waited = 0;
    most_req_waited = 0;
    most_cmd_waited = 0;
    req_waits_with_replays = 0;
    cmd_waits_with_replays = 0;
    req_saw_replay = 0;
    cmd_saw_replay = 0;
    while (cmd_queue.size() > 0) begin
      // a free miss-buffer entry for every offered request, as the credits ensure, and one cold
      // miss at a time among requests of the warm device
      if (!req_valid_q && outstanding < int'(CTX_MB_DEPTH)) begin
        r = keyed_request(0, pid_pool[0], index % NUM_TAGS);
        if (!out_busy[tag_of(cold)]) r.req.did = dev_did[1+index%5];
        if (!out_busy[tag_of(r)] && r.req.did != dev_did[0]) cold = r;
        if (!out_busy[tag_of(r)]) begin
          req_valid_q = 1;
          req_data_q  = r;
          index++;
        end
      end
      step();
      replay_now = replay_before;
      if (req_taken || !req_in.valid) begin
        if (req_taken && req_saw_replay) req_waits_with_replays++;
        req_waited = 0;
        req_saw_replay = 0;
      end else if (cmd_taken || replay_now) begin
        req_waited++;
        req_saw_replay |= replay_now;
      end
      if (cmd_taken || !cmd_in.valid) begin
        if (cmd_taken && cmd_saw_replay) cmd_waits_with_replays++;
        cmd_waited = 0;
        cmd_saw_replay = 0;
      end else if (req_taken || replay_now) begin
        cmd_waited++;
        cmd_saw_replay |= replay_now;
      end
      if (req_waited > most_req_waited) most_req_waited = req_waited;
      if (cmd_waited > most_cmd_waited) most_cmd_waited = cmd_waited;
    end
    if (most_req_waited > REQ_WAIT_OPS)
      fail($sformatf("port request waited behind %0d commands and replays", most_req_waited));
    if (most_cmd_waited > CMD_WAIT_OPS)
      fail($sformatf("command waited behind %0d replays and port requests", most_cmd_waited));
    if (req_waits_with_replays == 0) fail("no replay went ahead of a waiting port request");
    if (cmd_waits_with_replays == 0) fail("no replay went ahead of a waiting command");
    $display(
        "storm: waits of %0d ops for port requests (%0d with replays), %0d for commands (%0d with replays)",
        most_req_waited, req_waits_with_replays, most_cmd_waited, cmd_waits_with_replays);
    drain(20000);
    mem_latency_max = 20;
    mem_ready_rate  = 70;
  endtask

  // directed: a context invalidation a few cycles either side of the end of a directory walk;
  // the request sent after it must see the new context
  task automatic test_inval_timing();
    pipe_op_t op;
    xreq_t r;
    int device;
    int seen;
    cmd_op_t inv;
    device = 0;
    watch_addr = ctx_addr_of(dev_did[device]);
    mem_latency_max = 3;
    mem_ready_rate = 100;
    // with a second device filled first, the walk fills another entry of the cache
    for (int run = 0; run < 20; run++) begin
      int offset;
      offset = run / 2;
      send_cmd('{kind: COP_INVAL, inval: '{scope: INV_ALL, default: '0}, pin_req: '0});
      write_context(device, 0, int'(MODE_S1), 0);
      repeat (5) step();
      if (run % 2 == 1) begin
        r = random_request(0);
        r.req.did = dev_did[4];
        single(r, op);
      end
      r = random_request(0);
      r.req.did = dev_did[device];
      r.req.vpn = 52'h42;
      seen = watch_count;
      req_valid_q = 1;
      req_data_q = r;
      do step(); while (!req_taken);
      req_valid_q = 0;
      for (int i = 0; i < 500 && watch_count == seen; i++) step();
      repeat (offset) step();
      window_open = 1;
      modify_pending = 1;
      write_context(device, 0, int'(MODE_S1), 0);
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (out_busy[t]) out_later[t].push_back(model(out_req[t], dir_mode, 0));
      end
      inv = '0;
      inv.kind = COP_INVAL;
      inv.inval.scope = INV_CTX;
      inv.inval.did = dev_did[device];
      send_cmd(inv);
      window_close_at = cmd_pushed;
      for (int i = 0; i < 500 && window_open; i++) step();
      r.req.slot = r.req.slot + 1'b1;
      single(r, op);
      if (op.ctx.asid != model(r, dir_mode, 0).ctx.asid)
        fail($sformatf("old context used after an invalidation %0d cycles after the walk", offset));
      drain(300);
    end
    watch_addr = '1;
    mem_latency_max = 20;
  endtask

  // directed: page requests resolved by the context stage. A miss walks the directory and
  // replays, a hit reads nothing, and every context that does not enable page requests answers
  // with a fault. Last, a page request parks behind 16 port requests and a PIN.
  task automatic page_request(int device, output pipe_op_t op);
    xreq_t r;
    r = random_request(0, 1);
    r.req.did = dev_did[device];
    r.req.pid = pid_pool[0];
    single(r, op);
    if (out_busy[tag_of(r)]) fail($sformatf("page request of device %0d never answered", device));
  endtask

  task automatic expect_page(pipe_op_t op, xlate_status_e status, fault_cause_e cause,
                             string what);
    if (!op.req.page_req || !op.resolved || op.status != status || op.cause != cause)
      fail($sformatf("page request, %s: %s", what, describe(op.resolved, op.status, op.cause,
                                                             op.ctx)));
  endtask

  task automatic test_page_requests();
    pipe_op_t op;
    xreq_t r;
    cmd_op_t pin;
    int reads_before;
    int others;

    write_context(1, 0, int'(MODE_NESTED), 0, -1, 2'b10, 1);
    write_context(4, 0, int'(MODE_BYPASS), 0, -1, -1, 0);
    write_context(5, 0, int'(MODE_FAULT_ALL), 0, -1, -1, 1);
    start_directed_stream();
    mem_ready_rate = 100;

    dir_mode = DIR_OFF;
    page_request(1, op);
    expect_page(op, XS_FAULT, CAUSE_NONE, "directory OFF");
    dir_mode = DIR_BARE;
    page_request(1, op);
    expect_page(op, XS_FAULT, CAUSE_NONE, "directory BARE");
    dir_mode = DIR_TWO_LEVEL;

    reads_before = dir_reads;
    page_request(1, op);
    expect_page(op, XS_OK, CAUSE_NONE, "miss on a context with PRE");
    if (!op.ctx.pre) fail("page request passed without PRE in its context");
    if (dir_reads == reads_before) fail("page request miss answered without a directory walk");

    reads_before = dir_reads;
    page_request(1, op);
    expect_page(op, XS_OK, CAUSE_NONE, "hit on a context with PRE");
    if (dir_reads != reads_before) fail("page request hit read the directory");

    page_request(4, op);
    expect_page(op, XS_FAULT, CAUSE_NONE, "PRE clear");
    page_request(5, op);
    expect_page(op, XS_FAULT, CAUSE_FAULT_ALL, "FAULT_ALL context");
    page_request(6, op);
    expect_page(op, XS_FAULT, CAUSE_CTX_INVALID, "invalid context");

    // every credit of the central path parked, the page request last
    send_cmd('{kind: COP_INVAL, inval: '{scope: INV_ALL, default: '0}, pin_req: '0});
    drain(200);
    others = (CTX_MB_DEPTH - 1 < MAX_OUTSTANDING + 1) ? CTX_MB_DEPTH - 1 : MAX_OUTSTANDING + 1;
    mem_ready_rate = 0;
    for (int k = 0; k < others && k < MAX_OUTSTANDING; k++) begin
      offer(keyed_request(k % 4, pid_pool[0], k));
    end
    if (others > MAX_OUTSTANDING) begin
      pin = '0;
      pin.kind = COP_PIN;
      pin.pin_req = random_request(1);
      pin.pin_req.req.did = dev_did[3];
      pin_busy = 1;
      send_cmd(pin);
      while (cmd_valid_q || cmd_queue.size() > 0) step();
    end
    r = random_request(0, 1);
    r.req.did = dev_did[1];
    r.req.pid = pid_pool[0];
    offer(r);
    repeat (3) step();
    if ($countones(u_dut.mb_used) != others + 1)
      fail($sformatf("%0d miss-buffer entries used with %0d requests parked",
                     $countones(u_dut.mb_used), others + 1));
    mem_ready_rate = 100;
    wait_answered(r, "page request parked behind every credit");
    op = out_last_op[tag_of(r)];
    expect_page(op, XS_OK, CAUSE_NONE, "parked behind every credit");
    drain(5000);
    mem_ready_rate = 70;
  endtask

  // directed: device 2 drops PIDE in memory, and a context invalidation of another PID leaves
  // its PID-17 entry cached. A miss of PID 3 loads the PID-less context beside it, so a lookup of
  // PID 17 matches both entries and may take either context. A context invalidation without a
  // PID then removes both.
  task automatic test_stale_pid_entry();
    pipe_op_t op;
    xreq_t r;
    cmd_op_t inv;
    int device;
    int double_hits;
    device = 2;
    start_directed_stream();
    write_context(device, 0, int'(MODE_S1), 1, 6, 2'b01);
    write_pt_entry(device, 17, 0);
    write_pt_entry(device, 3, 0);
    r = keyed_request(device, 17, 0);
    r.req.vpn = 52'h42;
    single(r, op);
    if (!op.ctx.pide) fail($sformatf("stale entry: PID-17 lookup got %p", op));

    // the old context stays a legal answer until the window is closed below
    window_open = 1;
    modify_pending = 1;
    window_close_at = 32'h7fff_ffff;
    write_context(device, 0, int'(MODE_S1), 0, 6, 2'b01);
    inv = '0;
    inv.kind = COP_INVAL;
    inv.inval.scope = INV_CTX;
    inv.inval.did = dev_did[device];
    inv.inval.pid_valid = 1'b1;
    inv.inval.pid = PID_W'(5);
    send_cmd(inv);
    drain(200);

    r = keyed_request(device, 3, 1);
    r.req.vpn = 52'h42;
    single(r, op);
    if (op.resolved || op.ctx.pide) fail($sformatf("stale entry: PID-3 lookup got %p", op));
    double_hits = n_double_hits;
    r = keyed_request(device, 17, 2);
    r.req.vpn = 52'h42;
    single(r, op);
    if (n_double_hits == double_hits) fail("stale entry: PID-17 lookup matched one entry");
    drain(200);
    window_open = 0;
    old_mem.delete();
    modify_pending = 0;

    write_context(device, 0, int'(MODE_S1), 1, 6, 2'b01);
    inv.inval.pid_valid = 1'b0;
    inv.inval.pid = '0;
    send_cmd(inv);
    drain(200);
    double_hits = n_double_hits;
    r = keyed_request(device, 17, 3);
    r.req.vpn = 52'h42;
    single(r, op);
    if (!op.ctx.pide || n_double_hits != double_hits)
      fail("stale entry: a context invalidation without a PID left an entry of the device");
  endtask

  initial begin
    int phases;
    clear_model();
    build_directory();
    op_ready_q = 1;
    mem_req_ready_q = 1;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1;

    test_modes();
    drain(200);
    expect_idle("modes");
    test_predictor();
    drain(500);
    expect_idle("predictor");
    test_walk_killed();
    drain(500);
    expect_idle("walk killed");
    test_inval_stream();
    expect_idle("invalidation stream");
    test_inval_timing();
    drain(500);
    expect_idle("invalidation timing");
    test_cmd_stream();
    expect_idle("command stream");
    test_replay_stream();
    expect_idle("replay stream");
    test_replay_grant();
    expect_idle("replay grant");
    test_storm_waits();
    expect_idle("storm waits");
    test_page_requests();
    expect_idle("page requests");
    test_stale_pid_entry();
    drain(500);
    expect_idle("stale entry");

    // random traffic in phases of different pressure
    phases = 16;
    for (int phase = 0; phase < phases; phase++) begin
      req_rate = $urandom_range(20, 100);
      op_ready_rate = $urandom_range(30, 100);
      mem_ready_rate = $urandom_range(30, 100);
      mem_latency_max = $urandom_range(1, 40);
      inval_rate = $urandom_range(0, 40);
      modify_rate = $urandom_range(0, 30);
      pred_rate = $urandom_range(0, 30);
      device_span = (phase % 2 == 0) ? 6 : NUM_DEVICES;
      allow_pin = 1;
      page_req_rate = $urandom_range(0, 10);
      for (int i = 0; i < 5000; i++) begin
        if (phase == 4 && i == 1500) do_reset();
        step();
      end
      drain(4000);
      expect_idle($sformatf("phase %0d", phase));
      $display("phase %0d: span %0d req %0d ready %0d mem %0d/%0d, %0d ops so far", phase,
               device_span, req_rate, op_ready_rate, mem_ready_rate, mem_latency_max, n_ops);
    end

    $display("ops %0d: lookups %0d, resolved %0d, invalidations %0d", n_ops, n_lookup, n_resolved,
             n_inval);
    $display("most directory reads before an answer: %0d", max_answer_reads);
    $display("causes: ok/none %0d ddt %0d ctx %0d misconfig %0d pt %0d access %0d fault_all %0d",
             n_cause[0], n_cause[1], n_cause[2], n_cause[3], n_cause[4], n_cause[5], n_cause[6]);
    $display("        s1 %0d guest %0d access %0d", n_cause[16], n_cause[17], n_cause[18]);
    for (int c = 1; c <= 6; c++) begin
      if (n_cause[c] == 0) fail($sformatf("cause %0d never produced", c));
    end
    $display("replays %0d: back to back %0d, parked again %0d, entry taken by the next miss %0d",
             n_replays, n_replays_back_to_back, n_reparked, n_reused_after_replay);
    $display("page requests: passed %0d, faulted %0d", n_page_ok, n_page_fault);
    if (n_page_ok == 0 || n_page_fault == 0) fail("page requests not seen both passing and failing");
    if (n_lookup == 0) fail("no lookups");
    if (errors == 0) $display("PASS");
    else $error("FAIL %0d errors", errors);
    $finish;
  end

endmodule
