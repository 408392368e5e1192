module lgn_tbu_tb #(
    // unit sizes, the package values unless the run gives others (-G)
    parameter int unsigned UTLB_ENTRIES   = lgn_pkg::UTLB_ENTRIES,
    parameter int unsigned MB_DEPTH       = lgn_pkg::MB_DEPTH,
    parameter int unsigned DS_OUTSTANDING = lgn_pkg::DS_OUTSTANDING
);

  import lgn_pkg::*;

  localparam int unsigned TAGS = 64;
  localparam int unsigned NUM_IDS = 4;
  localparam int unsigned TIMEOUT = 20000;
  localparam int unsigned CENTRAL_HIT_DELAY = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  longint cyc = 0;
  always @(posedge clk) cyc <= cyc + 1;

  lgn_axi_if #(
      .ADDR_W(VA_W),
      .DATA_W(UP_DATA_W),
      .ID_W  (ID_W),
      .USER_W(USER_W)
  ) up ();

  lgn_axi_if #(
      .ADDR_W(PA_W),
      .DATA_W(UP_DATA_W),
      .ID_W  (ID_W),
      .USER_W(USER_W)
  ) dn ();

  lgn_xreq_if xreq ();
  lgn_tbu_ctl_if ctl ();

  lgn_tbu #(
      .UTLB_ENTRIES  (UTLB_ENTRIES),
      .MB_DEPTH      (MB_DEPTH),
      .DS_OUTSTANDING(DS_OUTSTANDING)
  ) dut (
      .clk_i (clk),
      .rst_ni(rst_n),
      .up    (up),
      .dn    (dn),
      .xreq  (xreq),
      .ctl   (ctl)
  );

  int errors = 0;

  localparam int unsigned MAX_ERRORS = 50;

  // a broken design can fail every cycle; stop after enough evidence
  function automatic void fail(input string text);
    errors++;
    $display("FAIL t=%0d %s", cyc, text);
    if (errors >= MAX_ERRORS) begin
      $error("FAIL stopping after %0d failures", errors);
      $finish;
    end
  endfunction

  // page-table model

  // contexts by device ID
  localparam int unsigned DID_S1 = 1;
  localparam int unsigned DID_NESTED = 2;
  localparam int unsigned DID_BYPASS = 3;
  localparam int unsigned DID_S1_2M = 4;
  localparam int unsigned DID_S2 = 5;

  // page classes by the low bits of the 4 KiB page number
  localparam int unsigned PC_FAULT = 13;
  localparam int unsigned PC_PAGE_REQ = 12;
  localparam int unsigned PC_STALL = 14;
  localparam int unsigned PC_READ_ONLY = 11;
  localparam int unsigned PC_PRIV_ONLY = 9;
  localparam int unsigned PC_NO_EXEC = 10;

  int unsigned version[string];
  bit dirty_set[string];
  bit stall_enable = 1'b1;

  typedef struct {
    int unsigned version;
    longint retire_cycle;  // -1 while the flip retiring it has not arrived
  } retired_t;
  retired_t retired[string][$];
  string pending_retire[$];

  function automatic int unsigned page_shift(input int unsigned did);
    return (did == DID_S1_2M) ? 9 : 0;
  endfunction

  function automatic string page_key(input int unsigned did, input int unsigned pid,
                                     input logic [VPN_W-1:0] vpn);
    return $sformatf("%0d/%0d/%0h", did, pid, vpn >> page_shift(did));
  endfunction

  // a superpage takes the class of its own page number
  function automatic int unsigned page_class(input int unsigned did, input logic [VPN_W-1:0] vpn);
    logic [VPN_W-1:0] page;
    page = vpn >> page_shift(did);
    return int'(page[3:0]);
  endfunction

  function automatic logic [PPN_W-1:0] model_ppn(input int unsigned did, input int unsigned pid,
                                                 input logic [VPN_W-1:0] vpn,
                                                 input int unsigned ver);
    logic [PPN_W-1:0] ppn;
    logic [31:0] h;
    h = (did * 32'h9E3779B1) ^ (pid * 32'h85EBCA77) ^ (ver * 32'hC2B2AE3D) ^
        32'(vpn >> page_shift(did)) * 32'h27D4EB2F;
    ppn = {4'h0, h};
    if (did == DID_S1_2M) begin
      ppn[8:0] = vpn[8:0];
    end
    return ppn;
  endfunction

  function automatic logic [PA_W-1:0] model_pa(input int unsigned did, input int unsigned pid,
                                               input logic [VA_W-1:0] va, input int unsigned ver);
    if (did == DID_BYPASS) begin
      return va[PA_W-1:0];
    end
    return {model_ppn(did, pid, va[VA_W-1:PAGE_W], ver), va[PAGE_W-1:0]};
  endfunction

  // deterministic outcome of one translation request
  function automatic bit model_faults(input int unsigned did, input logic [VPN_W-1:0] vpn,
                                      input access_t access);
    int unsigned cls;
    cls = page_class(did, vpn);
    if (did == DID_BYPASS) begin
      return vpn[VPN_W-1:PA_W-PAGE_W] != '0;
    end
    if ((cls == PC_FAULT) || (cls == PC_PAGE_REQ)) return 1'b1;
    if (access.write && (cls == PC_READ_ONLY)) return 1'b1;
    if (!access.priv && (cls == PC_PRIV_ONLY) && (did != DID_S2)) return 1'b1;
    if (access.exec && (cls == PC_NO_EXEC)) return 1'b1;
    return 1'b0;
  endfunction

  // a page fault that the device resolves itself: answered with the page-request status, and
  // the local error response carries the hint
  function automatic bit model_hint(input int unsigned did, input logic [VPN_W-1:0] vpn);
    return (did != DID_BYPASS) && (page_class(did, vpn) == PC_PAGE_REQ);
  endfunction

  function automatic tlb_entry_t model_entry(input tbu_req_t req);
    tlb_entry_t entry;
    int unsigned did;
    int unsigned cls;
    string key;
    did = int'(req.did);
    cls = page_class(did, req.vpn);
    key = page_key(did, int'(req.pid), req.vpn);
    entry = '0;
    entry.vmid = 16'(did);
    entry.asid = 16'(32 + req.pid);
    entry.is_global = 1'b0;
    entry.size = PAGE_4K;
    entry.s1_size = PAGE_4K;
    entry.perm.r = 1'b1;
    entry.perm.w = (cls != PC_READ_ONLY);
    entry.perm.x = (cls != PC_NO_EXEC);
    entry.perm.u = (cls != PC_PRIV_ONLY);
    entry.vpn = req.vpn[TAG_VPN_W-1:0];
    entry.ppn = model_ppn(did, int'(req.pid), req.vpn, version.exists(key) ? version[key] : 0);
    entry.dirty = (req.access.write && !req.prefetch) || dirty_set.exists(key);
    unique case (did)
      DID_S1: entry.kind = KIND_S1;
      DID_NESTED: begin
        entry.kind = KIND_NESTED;
        entry.s1_size = PAGE_2M;
      end
      DID_S1_2M: begin
        entry.kind = KIND_S1;
        entry.size = PAGE_2M;
        entry.s1_size = PAGE_2M;
        entry.ppn[8:0] = '0;
      end
      DID_S2: begin
        entry.kind   = KIND_S2;
        entry.perm.u = 1'b1;
      end
      default: begin
        entry.kind = KIND_BYPASS;
        entry.size = PAGE_512G;
        entry.s1_size = PAGE_512G;
        entry.ppn = req.vpn[PPN_W-1:0];
        entry.perm = '1;
        entry.dirty = 1'b1;
      end
    endcase
    return entry;
  endfunction

  // transactions seen upstream

  typedef struct {
    bit write;
    int unsigned id;
    logic [VA_W-1:0] va;
    int unsigned len;
    int unsigned did;
    int unsigned pid;
    logic [2:0] prot;
    int unsigned tag;
    longint accept_cycle;
    bit accepted;
    bit issued;
    logic [PA_W-1:0] pa;
    longint dn_cycle;
    longint done_cycle;
    longint up_done_cycle;
    bit must_term;
    bit dn_done;
    bit done;
    int unsigned beats;
    int unsigned w_sent;
    int unsigned w_seen;
  } txn_t;

  txn_t txns[int];
  int next_txn = 0;
  int tag_owner[2][TAGS];
  int id_order[2][NUM_IDS][$];
  int aw_order[$];
  int issue_queue[2][$];
  int w_send[$];
  int outstanding = 0;
  int completed = 0;
  int term_count = 0;
  int hint_count = 0;
  int hint_beats = 0;
  int random_hints_from = 0;
  bit term_pages[string];
  int old_used = 0;
  bit dn_live[int];

  function automatic access_t txn_access(input int t);
    access_t access;
    access.write = txns[t].write;
    access.exec  = !txns[t].write && txns[t].prot[2];
    access.priv  = txns[t].prot[0];
    return access;
  endfunction

  function automatic int free_tag(input bit write);
    int start;
    start = $urandom_range(TAGS - 1);
    for (int k = 0; k < TAGS; k++) begin
      if (tag_owner[write][(start+k)%TAGS] < 0) return (start + k) % TAGS;
    end
    return -1;
  endfunction

  // queue a transaction; returns its number or -1 when no tag is free
  function automatic int new_txn(input bit write, input int unsigned id, input int unsigned did,
                                 input int unsigned pid, input logic [VPN_W-1:0] vpn,
                                 input int unsigned len, input logic [2:0] prot);
    int t;
    int tag;
    tag = free_tag(write);
    if (tag < 0) return -1;
    t = next_txn++;
    txns[t] = '{default: 0};
    txns[t].write = write;
    txns[t].id = id;
    txns[t].va = {vpn, 6'(tag), 6'h0};
    txns[t].len = len;
    txns[t].did = did;
    txns[t].pid = pid;
    txns[t].prot = prot;
    txns[t].tag = tag;
    txns[t].dn_cycle = -1;
    tag_owner[write][tag] = t;
    issue_queue[write].push_back(t);
    outstanding++;
    return t;
  endfunction

  function automatic void retire_txn(input int t);
    txns[t].done = 1'b1;
    txns[t].up_done_cycle = cyc;
    tag_owner[txns[t].write][txns[t].tag] = -1;
    outstanding--;
    completed++;
  endfunction

  // dn address against the current mapping or one not yet retired by a flip
  function automatic void check_pa(input int t, input logic [PA_W-1:0] pa, input longint when);
    string key;
    int unsigned current;
    bit ok;
    key = page_key(txns[t].did, txns[t].pid, txns[t].va[VA_W-1:PAGE_W]);
    current = version.exists(key) ? version[key] : 0;
    ok = (pa == model_pa(txns[t].did, txns[t].pid, txns[t].va, current));
    if (!ok && retired.exists(key)) begin
      for (int k = 0; k < retired[key].size(); k++) begin
        if (pa == model_pa(
                txns[t].did, txns[t].pid, txns[t].va, retired[key][k].version
            ) && ((retired[key][k].retire_cycle < 0) ||
                  (when <= retired[key][k].retire_cycle))) begin
          ok = 1'b1;
          old_used++;
        end
      end
    end
    if (!ok) begin
      fail($sformatf(
           "txn %0d key %s: downstream address %h, expected %h",
           t,
           key,
           pa,
           model_pa(
               txns[t].did, txns[t].pid, txns[t].va, current
           )
           ));
    end
  endfunction

  function automatic bit expect_hint(input int t);
    return model_hint(txns[t].did, txns[t].va[VA_W-1:PAGE_W]);
  endfunction

  function automatic bit may_terminate(input int t);
    string key;
    key = page_key(txns[t].did, txns[t].pid, txns[t].va[VA_W-1:PAGE_W]);
    return model_faults(
        txns[t].did, txns[t].va[VA_W-1:PAGE_W], txn_access(t)
    ) || term_pages.exists(
        key
    );
  endfunction

  // upstream drivers

  int ar_current = -1;
  int aw_current = -1;
  int w_current = -1;
  int unsigned w_beat = 0;
  int unsigned addr_rate = 100;
  int unsigned up_ready_rate = 100;

  task automatic drive_ax(input bit write, input int t);
    logic [USER_W-1:0] user;
    user = {20'(txns[t].pid), 16'(txns[t].did)};
    if (!write) begin
      up.ar_valid = 1'b1;
      up.ar_id = ID_W'(txns[t].id);
      up.ar_addr = txns[t].va;
      up.ar_len = LEN_W'(txns[t].len);
      up.ar_size = 3'd4;
      up.ar_burst = AXI_BURST_INCR;
      up.ar_lock = 1'b0;
      up.ar_cache = 4'(t);
      up.ar_prot = txns[t].prot;
      up.ar_qos = 4'(t >> 4);
      up.ar_region = 4'(t >> 8);
      up.ar_user = user;
    end else begin
      up.aw_valid = 1'b1;
      up.aw_id = ID_W'(txns[t].id);
      up.aw_addr = txns[t].va;
      up.aw_len = LEN_W'(txns[t].len);
      up.aw_size = 3'd4;
      up.aw_burst = AXI_BURST_INCR;
      up.aw_lock = 1'b0;
      up.aw_cache = 4'(t);
      up.aw_prot = txns[t].prot;
      up.aw_qos = 4'(t >> 4);
      up.aw_region = 4'(t >> 8);
      up.aw_user = user;
      up.aw_atop = '0;
    end
  endtask

  always @(negedge clk) begin
    if (!rst_n) begin
      up.ar_valid = 1'b0;
      up.aw_valid = 1'b0;
      up.w_valid = 1'b0;
      up.r_ready = 1'b0;
      up.b_ready = 1'b0;
      ar_current = -1;
      aw_current = -1;
      w_current = -1;
      w_beat = 0;
    end else begin
      if (ar_current < 0) begin
        up.ar_valid = 1'b0;
        if ((issue_queue[0].size() > 0) && ($urandom_range(99) < addr_rate)) begin
          ar_current = issue_queue[0].pop_front();
          drive_ax(1'b0, ar_current);
        end
      end
      if (aw_current < 0) begin
        up.aw_valid = 1'b0;
        if ((issue_queue[1].size() > 0) && ($urandom_range(99) < addr_rate)) begin
          aw_current = issue_queue[1].pop_front();
          drive_ax(1'b1, aw_current);
        end
      end
      if (w_current < 0) begin
        up.w_valid = 1'b0;
        if ((w_send.size() > 0) && ($urandom_range(99) < addr_rate)) begin
          w_current  = w_send[0];
          up.w_valid = 1'b1;
          up.w_data  = {32'(w_current), 32'(w_beat), 64'hA5A5_0000_0000_0000 | 64'(w_current)};
          up.w_strb  = '1;
          up.w_last  = (w_beat == txns[w_current].len);
        end
      end
      up.r_ready = ($urandom_range(99) < up_ready_rate);
      up.b_ready = ($urandom_range(99) < up_ready_rate);
    end
  end

  // upstream handshakes
  always @(posedge clk) begin
    if (rst_n) begin
      if (up.ar_valid && up.ar_ready) begin
        txns[ar_current].accepted = 1'b1;
        txns[ar_current].accept_cycle = cyc;
        id_order[0][txns[ar_current].id].push_back(ar_current);
        ar_current = -1;
      end
      if (up.aw_valid && up.aw_ready) begin
        txns[aw_current].accepted = 1'b1;
        txns[aw_current].accept_cycle = cyc;
        id_order[1][txns[aw_current].id].push_back(aw_current);
        aw_order.push_back(aw_current);
        w_send.push_back(aw_current);
        aw_current = -1;
      end
      if (up.w_valid && up.w_ready) begin
        txns[w_current].w_sent++;
        if (up.w_last) begin
          void'(w_send.pop_front());
          w_beat = 0;
        end else begin
          w_beat++;
        end
        w_current = -1;
      end
    end
  end

  // count the counters' event counts against accepted transactions
  int accepted_count = 0;
  int xlate_events = 0;
  int hit_events = 0;
  int paired_cycles = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      xlate_events += int'(ctl.perf_xlate_count);
      hit_events += int'(ctl.perf_utlb_hit_count);
      paired_cycles += int'(up.ar_valid && up.ar_ready && up.aw_valid && up.aw_ready);
      if (ctl.perf_utlb_hit_count > ctl.perf_xlate_count) begin
        fail($sformatf("%0d hit events with %0d translations", ctl.perf_utlb_hit_count,
                       ctl.perf_xlate_count));
      end
      accepted_count += int'(up.ar_valid && up.ar_ready) + int'(up.aw_valid && up.aw_ready);
    end
  end

  // upstream read data: per-ID order, and local error bursts only between downstream bursts
  bit r_open_up[NUM_IDS];
  int r_error_id = -1;
  always @(posedge clk) begin
    if (rst_n && up.r_valid && up.r_ready) begin
      int unsigned id;
      int t;
      id = int'(up.r_id);
      if ((r_error_id >= 0) && (r_error_id != int'(id))) begin
        fail($sformatf("R beat of ID %0d inside the error burst of ID %0d", id, r_error_id));
      end
      if ((id >= NUM_IDS) || (id_order[0][id].size() == 0)) begin
        fail($sformatf("R beat of ID %0d with no read outstanding", id));
      end else begin
        t = id_order[0][id][0];
        if (txns[t].issued) begin
          if ((up.r_resp != AXI_RESP_OKAY) ||
              (up.r_data != {64'(txns[t].pa), 64'(txns[t].beats)})) begin
            fail($sformatf(
                 "txn %0d R beat %0d data %h resp %0d", t, txns[t].beats, up.r_data, up.r_resp));
          end
          if (up.r_user !== 1'b0) fail($sformatf("txn %0d downstream R beat with RUSER set", t));
        end else begin
          if ((up.r_resp != AXI_RESP_SLVERR) || (up.r_data != '0)) begin
            fail($sformatf("txn %0d local R beat resp %0d", t, up.r_resp));
          end
          if (up.r_user !== expect_hint(t)) begin
            fail($sformatf(
                 "txn %0d local R beat %0d RUSER %b, expected %b",
                 t,
                 txns[t].beats,
                 up.r_user,
                 expect_hint(
                     t
                 )
                 ));
          end
          hint_beats += int'(up.r_user === 1'b1);
          if (up.r_last && expect_hint(t)) hint_count++;
          if (txns[t].beats == 0) begin
            foreach (r_open_up[k]) begin
              if (r_open_up[k])
                fail($sformatf("error burst of txn %0d inside a burst of ID %0d", t, k));
            end
          end
          if ((txns[t].beats == 0) && !may_terminate(t)) begin
            fail($sformatf("txn %0d terminated without a fault", t));
          end
        end
        if (up.r_last != (txns[t].beats == txns[t].len)) begin
          fail($sformatf("txn %0d RLAST on beat %0d of %0d", t, txns[t].beats, txns[t].len + 1));
        end
        txns[t].beats++;
        if (txns[t].issued) begin
          r_open_up[id] = !up.r_last;
        end else begin
          r_error_id = up.r_last ? -1 : int'(id);
        end
        if (up.r_last) begin
          if (!txns[t].issued) term_count++;
          void'(id_order[0][id].pop_front());
          retire_txn(t);
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && up.b_valid && up.b_ready) begin
      int unsigned id;
      int t;
      id = int'(up.b_id);
      if ((id >= NUM_IDS) || (id_order[1][id].size() == 0)) begin
        fail($sformatf("B of ID %0d with no write outstanding", id));
      end else begin
        t = id_order[1][id].pop_front();
        if (txns[t].issued) begin
          if ((up.b_resp != AXI_RESP_OKAY) || !txns[t].dn_done) begin
            fail($sformatf("txn %0d B resp %0d before its downstream B", t, up.b_resp));
          end
          if (up.b_user !== 1'b0) fail($sformatf("txn %0d downstream B with BUSER set", t));
        end else begin
          term_count++;
          if (up.b_resp != AXI_RESP_SLVERR) fail($sformatf("txn %0d local B not SLVERR", t));
          if (up.b_user !== expect_hint(t)) begin
            fail($sformatf("txn %0d local B BUSER %b, expected %b", t, up.b_user, expect_hint(t)));
          end
          hint_count += int'(up.b_user === 1'b1);
          if (!may_terminate(t)) fail($sformatf("txn %0d terminated without a fault", t));
          if (txns[t].w_sent != txns[t].len + 1) begin
            fail($sformatf("txn %0d local B before its W beats", t));
          end
          foreach (aw_order[k]) begin
            if (aw_order[k] == t) begin
              aw_order.delete(k);
              break;
            end
          end
        end
        retire_txn(t);
      end
    end
  end

  // downstream slave

  typedef struct {
    int t;
    int unsigned id;
    logic [PA_W-1:0] addr;
    int unsigned len;
    longint ready_at;
    int unsigned beat;
  } slave_read_t;

  typedef struct {
    int unsigned id;
    longint ready_at;
  } slave_b_t;

  slave_read_t slave_reads[$];
  slave_b_t slave_bs[$];
  int dn_w_expect[$];
  slave_read_t r_open[$];
  int r_selected = -1;
  bit r_interleave = 1'b1;
  int unsigned dn_ready_rate = 100;
  int unsigned dn_max_latency = 20;
  bit dn_ar_held = 1'b0;
  bit dn_aw_held = 1'b0;
  // W beats are taken once their AW is offered, but a B waits until its AW has been taken
  longint dn_aw_taken = 0;
  longint dn_b_sent = 0;

  // A transaction is bound one cycle or more before its address is presented: two cycles when
  // it issues through the issue stage, one when it bypasses it. The ports do not show which, so
  // an address presented one cycle after the last cycle that may use an old translation is still
  // accepted. An issued address can also wait behind one that the port does not take, so an old
  // translation is accepted if the port was stalled from the flip until the address could be
  // loaded: the stall that ended the cycle before the address register was loaded counts as its
  // binding cycle. A staged entry that gave the register to a handshake of its channel is
  // presented one cycle later still, so a handshake two cycles before the address moves the
  // binding cycle back by one. The exact binding cycle is checked by the bound checker's
  // a_bind_fresh.
  longint stall_start[2] = '{-1, -1};
  longint stall_start_prev[2] = '{-1, -1};
  // upstream handshakes of the last two cycles, per channel, the older in bit 1
  logic [1:0] fire_seen[2] = '{2'b00, 2'b00};

  function automatic longint bind_cycle(input bit write);
    if (stall_start_prev[write] >= 0) return stall_start_prev[write];
    return fire_seen[write][1] ? cyc - 2 : cyc - 1;
  endfunction

  function automatic int txn_of_dn(input bit write, input logic [PA_W-1:0] addr);
    return tag_owner[write][int'(addr[11:6])];
  endfunction

  // first cycle of a downstream address: identity, order, translation, pass-through fields
  function automatic void dn_address(
      input bit write, input int unsigned id, input logic [PA_W-1:0] addr, input int unsigned len,
      input logic [3:0] cache, input logic [2:0] prot, input logic [USER_W-1:0] user);
    int t;
    t = txn_of_dn(write, addr);
    if (t < 0) begin
      fail($sformatf("downstream %s address %h matches no transaction", write ? "AW" : "AR", addr));
      return;
    end
    if (!txns[t].accepted || txns[t].issued) begin
      fail($sformatf("txn %0d issued twice or before its handshake", t));
    end
    if (txns[t].must_term) fail($sformatf("txn %0d issued after a later one of its order", t));
    if ((id != txns[t].id) || (len != txns[t].len) || (cache != 4'(t)) ||
        (prot != txns[t].prot) || (user != {20'(txns[t].pid), 16'(txns[t].did)})) begin
      fail($sformatf("txn %0d fields changed downstream", t));
    end
    check_pa(t, addr, bind_cycle(write));
    if (model_faults(txns[t].did, txns[t].va[VA_W-1:PAGE_W], txn_access(t))) begin
      fail($sformatf(
           "txn %0d (did %0d va %h prot %0d) issued downstream although it faults",
           t,
           txns[t].did,
           txns[t].va,
           txns[t].prot
           ));
    end
    if (write && !dirty_set.exists(
            page_key(txns[t].did, txns[t].pid, txns[t].va[VA_W-1:PAGE_W])
        ) && (txns[t].did != DID_BYPASS)) begin
      fail(
          $sformatf(
          "txn %0d (did %0d va %h) written to a page never marked dirty", t, txns[t].did, txns[t].va
          ));
    end
    txns[t].issued = 1'b1;
    txns[t].pa = addr;
    txns[t].dn_cycle = cyc;
    dn_live[t] = 1'b1;

    // everything ahead in its order must be issued already or end in an error, and for a read
    // that error burst must have been sent upstream in full
    for (int k = 0; k < id_order[write][id].size(); k++) begin
      int u;
      u = id_order[write][id][k];
      if (u == t) break;
      if (!txns[u].issued) txns[u].must_term = 1'b1;
      if (!write && !txns[u].issued) begin
        fail($sformatf(
             "txn %0d issued before the error response of txn %0d of its ID was sent", t, u));
      end
    end
    if (write) begin
      while (aw_order.size() > 0) begin
        int u;
        u = aw_order.pop_front();
        if (u == t) break;
        if (!txns[u].issued) txns[u].must_term = 1'b1;
      end
      dn_w_expect.push_back(t);
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      dn_ar_held  = 1'b0;
      dn_aw_held  = 1'b0;
      dn_aw_taken = 0;
      dn_b_sent   = 0;
      stall_start = '{-1, -1};
      stall_start_prev = '{-1, -1};
      fire_seen = '{2'b00, 2'b00};
    end else begin
      if (dn.ar_valid && !dn_ar_held) begin
        dn_address(1'b0, int'(dn.ar_id), dn.ar_addr, int'(dn.ar_len), dn.ar_cache, dn.ar_prot,
                   dn.ar_user);
      end
      if (dn.ar_valid && dn.ar_ready) begin
        slave_read_t read;
        read.t = txn_of_dn(1'b0, dn.ar_addr);
        read.id = int'(dn.ar_id);
        read.addr = dn.ar_addr;
        read.len = int'(dn.ar_len);
        read.ready_at = cyc + longint'($urandom_range(dn_max_latency));
        read.beat = 0;
        slave_reads.push_back(read);
      end
      dn_ar_held = dn.ar_valid && !dn.ar_ready;

      if (dn.aw_valid && !dn_aw_held) begin
        dn_address(1'b1, int'(dn.aw_id), dn.aw_addr, int'(dn.aw_len), dn.aw_cache, dn.aw_prot,
                   dn.aw_user);
      end
      dn_aw_held = dn.aw_valid && !dn.aw_ready;
      if (dn.aw_valid && dn.aw_ready) dn_aw_taken++;

      fire_seen[0] = {fire_seen[0][0], up.ar_valid && up.ar_ready};
      fire_seen[1] = {fire_seen[1][0], up.aw_valid && up.aw_ready};
      stall_start_prev = stall_start;
      if (!(dn.ar_valid && !dn.ar_ready)) begin
        stall_start[0] = -1;
      end else if (stall_start[0] < 0) begin
        stall_start[0] = cyc;
      end
      if (!(dn.aw_valid && !dn.aw_ready)) begin
        stall_start[1] = -1;
      end else if (stall_start[1] < 0) begin
        stall_start[1] = cyc;
      end

      if (dn.w_valid && dn.w_ready) begin
        int t;
        if (dn_w_expect.size() == 0) begin
          fail("downstream W beat before its AW");
        end else begin
          t = dn_w_expect[0];
          if ((int'(dn.w_data[127:96]) != t) || (dn.w_data[95:64] != 32'(txns[t].w_seen)) ||
              (dn.w_last != (txns[t].w_seen == txns[t].len))) begin
            fail($sformatf("downstream W beat %h for txn %0d beat %0d", dn.w_data, t, txns[t].w_seen
                 ));
          end
          txns[t].w_seen++;
          if (dn.w_last) begin
            slave_b_t b;
            void'(dn_w_expect.pop_front());
            b.id = txns[t].id;
            b.ready_at = cyc + longint'($urandom_range(dn_max_latency));
            slave_bs.push_back(b);
          end
        end
      end

      if (dn.r_valid && dn.r_ready) begin
        if (dn.r_last) begin
          txns[r_open[r_selected].t].dn_done = 1'b1;
          txns[r_open[r_selected].t].done_cycle = cyc;
          r_open.delete(r_selected);
        end else begin
          r_open[r_selected].beat++;
        end
        r_selected = -1;
      end

      if (dn.b_valid && dn.b_ready) begin
        void'(slave_bs.pop_front());
        dn_b_sent++;
        begin
          int t;
          int unsigned id;
          t  = -1;
          id = int'(dn.b_id);
          for (int k = 0; k < id_order[1][id].size(); k++) begin
            int u;
            u = id_order[1][id][k];
            if ((t < 0) && txns[u].issued && !txns[u].dn_done) t = u;
          end
          if (t >= 0) begin
            txns[t].dn_done = 1'b1;
            txns[t].done_cycle = cyc;
          end
        end
      end
    end
  end

  // the slave interleaves up to three read bursts of different IDs, in order within an ID
  always @(negedge clk) begin
    if (!rst_n) begin
      dn.ar_ready = 1'b0;
      dn.aw_ready = 1'b0;
      dn.w_ready  = 1'b0;
      dn.r_valid  = 1'b0;
      dn.b_valid  = 1'b0;
      slave_reads.delete();
      slave_bs.delete();
      dn_w_expect.delete();
      r_open.delete();
      r_selected = -1;
    end else begin
      dn.ar_ready = ($urandom_range(99) < dn_ready_rate);
      dn.aw_ready = ($urandom_range(99) < dn_ready_rate);
      dn.w_ready  = ($urandom_range(99) < dn_ready_rate);

      if (r_selected < 0) begin
        for (int k = 0; (k < slave_reads.size()) && (r_open.size() < 3); k++) begin
          bit blocked;
          blocked = (slave_reads[k].ready_at > cyc);
          for (int j = 0; j < k; j++) begin
            if (slave_reads[j].id == slave_reads[k].id) blocked = 1'b1;
          end
          foreach (r_open[j]) begin
            if (r_open[j].id == slave_reads[k].id) blocked = 1'b1;
          end
          if (!blocked) begin
            r_open.push_back(slave_reads[k]);
            slave_reads.delete(k);
            break;
          end
        end
        if (r_open.size() > 0) begin
          r_selected = r_interleave ? $urandom_range(r_open.size() - 1) : 0;
        end
      end
      if (r_selected >= 0) begin
        dn.r_valid = 1'b1;
        dn.r_id = ID_W'(r_open[r_selected].id);
        dn.r_data = {64'(r_open[r_selected].addr), 64'(r_open[r_selected].beat)};
        dn.r_resp = AXI_RESP_OKAY;
        dn.r_last = (r_open[r_selected].beat == r_open[r_selected].len);
      end else begin
        dn.r_valid = 1'b0;
      end

      if ((slave_bs.size() > 0) && (slave_bs[0].ready_at <= cyc) && (dn_b_sent < dn_aw_taken)) begin
        dn.b_valid = 1'b1;
        dn.b_id = ID_W'(slave_bs[0].id);
        dn.b_resp = AXI_RESP_OKAY;
      end else begin
        dn.b_valid = 1'b0;
      end
    end
  end

  // central path: answers after a delay, markers on request

  typedef struct {
    tbu_req_t req;
    longint due;
    bit stale;
    tbu_status_e status;
    tlb_entry_t entry;
  } pending_t;

  pending_t pending[$];
  tbu_rsp_t markers[$];
  tbu_req_t requests_seen[$];
  int stalled_slots[$];
  bit retry_pass[MB_DEPTH];
  string stall_key[MB_DEPTH];
  int unsigned central_min = 1;
  int unsigned central_max = 30;
  int unsigned req_ready_rate = 100;
  bit central_fixed = 1'b0;
  longint flip_cycle = -1;
  // transactions bound before the flip ahead of the current one belong to an older SYNC
  longint epoch_floor = -1;
  longint marker_cycle = -1;
  int flips = 0;
  int total_flips = 0;
  int total_stalls = 0;
  int total_prefetches = 0;
  int unsigned resume_rate = 100;

  always @(posedge clk) begin
    if (rst_n && xreq.req_valid && xreq.req_ready) begin
      pending_t p;
      string key;
      p.req   = xreq.req;
      p.stale = 1'b0;
      if (central_fixed) begin
        p.due = cyc + longint'(CENTRAL_HIT_DELAY);
      end else begin
        p.due = cyc + longint'($urandom_range(central_max, central_min));
      end
      p.entry = model_entry(xreq.req);
      key = page_key(int'(xreq.req.did), int'(xreq.req.pid), xreq.req.vpn);
      requests_seen.push_back(xreq.req);
      total_prefetches += int'(xreq.req.prefetch);
      if (model_faults(int'(xreq.req.did), xreq.req.vpn, xreq.req.access)) begin
        // prefetches of a hinted page get the page-request status too, which the router never
        // sends, to show that the unit drops them as it drops a prefetch fault
        p.status = model_hint(int'(xreq.req.did), xreq.req.vpn) ? TBU_PAGE_REQ : TBU_TERMINATE;
      end else if (xreq.req.prefetch && xreq.req.access.write && !dirty_set.exists(
              key
          ) && (int'(xreq.req.did) != DID_BYPASS)) begin
        // a prefetch never sets D, so it fails like a fault
        p.status = TBU_TERMINATE;
      end else if (stall_enable && (page_class(
              int'(xreq.req.did), xreq.req.vpn
          ) == PC_STALL) && (int'(xreq.req.did) != DID_BYPASS)) begin
        if (xreq.req.prefetch) begin
          p.status = TBU_TERMINATE;
        end else if (retry_pass[xreq.req.slot]) begin
          p.status = TBU_OK;
          retry_pass[xreq.req.slot] = 1'b0;
        end else begin
          p.status = TBU_STALL;
          stall_key[xreq.req.slot] = key;
        end
      end else begin
        p.status = TBU_OK;
      end
      if ((p.status == TBU_OK) && xreq.req.access.write && !xreq.req.prefetch) begin
        dirty_set[key] = 1'b1;
      end
      pending.push_back(p);
    end
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      xreq.req_ready = 1'b0;
      xreq.rsp_valid = 1'b0;
      pending.delete();
      markers.delete();
      stalled_slots.delete();
      for (int s = 0; s < MB_DEPTH; s++) retry_pass[s] = 1'b0;
    end else begin
      xreq.req_ready = central_fixed || ($urandom_range(99) < req_ready_rate);
      xreq.rsp_valid = 1'b0;
      xreq.rsp = '0;
      if (markers.size() > 0) begin
        xreq.rsp_valid = 1'b1;
        xreq.rsp = markers.pop_front();
        if (xreq.rsp.kind == TRSP_INVAL) begin
          marker_cycle = cyc;
          foreach (pending[k]) pending[k].stale = 1'b1;
        end
        if (xreq.rsp.kind == TRSP_FLIP) begin
          epoch_floor = (flip_cycle >= 0) ? flip_cycle + 1 : -1;
          flip_cycle  = cyc;
          flips++;
          total_flips++;
          while (pending_retire.size() > 0) begin
            string key;
            key = pending_retire.pop_front();
            for (int k = 0; k < retired[key].size(); k++) begin
              if (retired[key][k].retire_cycle < 0) retired[key][k].retire_cycle = cyc + 1;
            end
          end
        end
      end else begin
        foreach (pending[k]) begin
          if (pending[k].due <= cyc) begin
            xreq.rsp_valid  = 1'b1;
            xreq.rsp.kind   = TRSP_XLATE;
            xreq.rsp.slot   = pending[k].req.slot;
            xreq.rsp.stale  = pending[k].stale;
            xreq.rsp.status = pending[k].status;
            xreq.rsp.entry  = pending[k].entry;
            if (pending[k].status == TBU_STALL) begin
              stalled_slots.push_back(int'(pending[k].req.slot));
              total_stalls++;
            end
            pending.delete(k);
            break;
          end
        end
      end

      // resume a stalled slot now and then
      if (!xreq.rsp_valid && (stalled_slots.size() > 0) && ($urandom_range(
              99
          ) < resume_rate) && ($urandom_range(
              15
          ) == 0)) begin
        int slot;
        slot = stalled_slots.pop_front();
        xreq.rsp_valid = 1'b1;
        xreq.rsp.kind = TRSP_RESUME;
        xreq.rsp.slot = MB_IDX_W'(slot);
        xreq.rsp.resume_retry = ($urandom_range(99) < 70);
        if (xreq.rsp.resume_retry) begin
          retry_pass[slot] = 1'b1;
        end else begin
          term_pages[stall_key[slot]] = 1'b1;
        end
      end
    end
  end

  function automatic bit stale_pending();
    foreach (pending[k]) begin
      if (pending[k].stale) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic send_marker(input tbu_rsp_t marker);
    markers.push_back(marker);
    while (markers.size() > 0) @(posedge clk);
  endtask

  task automatic send_inval(input inval_t inval);
    tbu_rsp_t marker;
    marker = '0;
    marker.kind = TRSP_INVAL;
    marker.inval = inval;
    send_marker(marker);
  endtask

  // SYNC as the command queue runs it: no stale answer left, flip, previous epoch drained
  task automatic sync_flip();
    tbu_rsp_t marker;
    int unsigned waited;
    waited = 0;
    while (stale_pending() && (waited < TIMEOUT)) begin
      @(posedge clk);
      waited++;
    end
    marker = '0;
    marker.kind = TRSP_FLIP;
    send_marker(marker);
    repeat (2) @(posedge clk);
    while (!ctl.prev_epoch_empty && (waited < TIMEOUT)) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= TIMEOUT) fail("previous epoch never drained");
  endtask

  // remap one page and invalidate it with a scope that covers it
  task automatic remap(input int unsigned did, input int unsigned pid, input logic [VPN_W-1:0] vpn,
                       input int unsigned scope_pick);
    string key;
    retired_t old;
    inval_t inval;
    key = page_key(did, pid, vpn);
    old.version = version.exists(key) ? version[key] : 0;
    old.retire_cycle = -1;
    retired[key].push_back(old);
    pending_retire.push_back(key);
    version[key] = old.version + 1;
    inval = '0;
    inval.vmid = 16'(did);
    inval.asid = 16'(32 + pid);
    inval.did = 16'(did);
    inval.pid = 20'(pid);
    inval.vpn = vpn[TAG_VPN_W-1:0];
    unique case (scope_pick % 6)
      0: inval.scope = INV_VA;
      1: begin
        inval.scope = INV_VA;
        inval.asid_valid = 1'b1;
      end
      2: inval.scope = (did == DID_NESTED) ? INV_GPA : INV_ASID;
      3: inval.scope = INV_VMID;
      4: begin
        inval.scope = INV_CTX;
        inval.pid_valid = 1'b1;
      end
      default: inval.scope = INV_ALL;
    endcase
    if ((did == DID_S2) && (inval.scope != INV_CTX) && (inval.scope != INV_ALL)) begin
      inval.scope = ((scope_pick % 2) != 0) ? INV_GPA : INV_VMID;
    end
    if ((did == DID_NESTED) && (inval.scope == INV_VA)) begin
      // any address inside the stage-1 2 MiB page covers the split entries
      inval.vpn[8:0] = 9'(scope_pick * 37);
    end
    if ((did == DID_S1_2M) && (inval.scope == INV_VA)) begin
      inval.vpn[8:0] = 9'(scope_pick * 11);
    end
    send_inval(inval);
  endtask

  // epoch counts against the model

  bit prev_empty_seen;
  longint prev_empty_cycle = -1;

  always @(posedge clk) begin
    if (rst_n && (flips > 0) && (prev_empty_cycle > flip_cycle) && prev_empty_seen) begin
      // the sample of the previous cycle counts completions up to the cycle request_mark it
      foreach (dn_live[t]) begin
        if ((txns[t].dn_cycle <= flip_cycle + 1) && (txns[t].dn_cycle > epoch_floor) &&
            (!txns[t].dn_done || (txns[t].done_cycle >= prev_empty_cycle))) begin
          fail($sformatf("previous epoch reported empty with txn %0d outstanding", t));
        end
      end
    end
    if (rst_n) begin
      int gone[$];
      foreach (dn_live[t]) begin
        if (txns[t].dn_done && (txns[t].done_cycle + 3 < cyc)) gone.push_back(t);
      end
      foreach (gone[k]) dn_live.delete(gone[k]);
    end
    prev_empty_seen  = ctl.prev_epoch_empty;
    prev_empty_cycle = rst_n ? longint'(cyc) : -1;
  end

  // traffic

  logic [VPN_W-1:0] page_pool[$];

  function automatic logic [VPN_W-1:0] pool_page(input int unsigned did);
    logic [VPN_W-1:0] vpn;
    vpn = page_pool[$urandom_range(page_pool.size()-1)];
    if (did == DID_BYPASS) begin
      if ($urandom_range(19) == 0) vpn[VPN_W-1] = 1'b1;
    end
    return vpn;
  endfunction

  task automatic random_txn(input int unsigned write_pct);
    bit write;
    int unsigned did;
    int unsigned pid;
    logic [2:0] prot;
    int t;
    write = ($urandom_range(99) < write_pct);
    did = $urandom_range(5, 1);
    pid = ($urandom_range(3) == 0) ? 7 : 0;
    prot = {($urandom_range(15) == 0), 1'b0, ($urandom_range(7) == 0)};
    t = new_txn(write, $urandom_range(NUM_IDS - 1), did, pid, pool_page(did), $urandom_range(3),
                prot);
  endtask

  task automatic wait_drain(input string what);
    int unsigned waited;
    waited = 0;
    while (((outstanding > 0) || !ctl.idle) && (waited < TIMEOUT)) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= TIMEOUT) begin
      fail($sformatf("%s: %0d transactions never completed (idle %0d)", what, outstanding, ctl.idle
           ));
    end
  endtask

  bit stop_traffic = 1'b0;

  task automatic random_phase(input int unsigned count, input int unsigned write_pct,
                              input int unsigned marker_pct);
    for (int n = 0; (n < count) && !stop_traffic; n++) begin
      int unsigned waited;
      waited = 0;
      while ((outstanding >= 40) && (waited < TIMEOUT) && !stop_traffic) begin
        @(posedge clk);
        waited++;
      end
      random_txn(write_pct);
      if ($urandom_range(99) < marker_pct) begin
        int unsigned did;
        did = $urandom_range(5, 1);
        if (did == DID_BYPASS) did = DID_S1;
        remap(did, 0, pool_page(did), $urandom_range(5));
        sync_flip();
      end
      repeat ($urandom_range(3)) @(posedge clk);
    end
  endtask

  task automatic reset_models();
    txns.delete();
    for (int w = 0; w < 2; w++) begin
      for (int k = 0; k < TAGS; k++) tag_owner[w][k] = -1;
      for (int i = 0; i < NUM_IDS; i++) id_order[w][i].delete();
      issue_queue[w].delete();
    end
    aw_order.delete();
    w_send.delete();
    outstanding = 0;
    r_error_id  = -1;
    foreach (r_open_up[k]) r_open_up[k] = 1'b0;
    flips = 0;
    flip_cycle = -1;
    epoch_floor = -1;
    dn_live.delete();
  endtask

  // directed checks

  task automatic single(input bit write, input int unsigned did, input logic [VPN_W-1:0] vpn,
                        output int t);
    t = new_txn(write, 0, did, 0, vpn, 0, 3'b000);
    wait_drain(write ? "single write" : "single read");
  endtask

  task automatic check_latency(input string what, input bit write, input int t,
                               input longint expected);
    if (!txns[t].issued) begin
      fail($sformatf("%s: not issued downstream", what));
    end else if (txns[t].dn_cycle - txns[t].accept_cycle != expected) begin
      fail($sformatf(
           "%s: added latency %0d, expected %0d",
           what,
           txns[t].dn_cycle - txns[t].accept_cycle,
           expected
           ));
    end
  endtask

  task automatic directed_latency();
    int t;
    int request_mark;
    int hits_before;
    dn_ready_rate = 100;
    central_fixed = 1'b1;
    ctl.pf_dist   = 0;

    // main-TLB hit: the request leaves one cycle after the registered lookup, then the router's
    // answer and the downstream register
    single(1'b0, DID_S1, 52'h4_0100, t);
    check_latency("main-TLB hit on AR", 1'b0, t, 7);
    single(1'b1, DID_S1, 52'h4_0201, t);
    check_latency("main-TLB hit on AW", 1'b1, t, 7);

    // micro-TLB and filter hits
    hits_before  = hit_events;
    request_mark = requests_seen.size();
    single(1'b0, DID_S1, 52'h4_0100, t);
    check_latency("filter hit on AR", 1'b0, t, 1);
    single(1'b1, DID_S1, 52'h4_0201, t);
    check_latency("filter hit on AW", 1'b1, t, 1);
    single(1'b0, DID_S1, 52'h4_0201, t);
    check_latency("micro-TLB hit on AR", 1'b0, t, 1);
    if (requests_seen.size() != request_mark) fail("a hit sent a translation request");
    if (hit_events != hits_before + 3) begin
      fail($sformatf("%0d hit events for 3 hits", hit_events - hits_before));
    end

    // a write may not use a read's translation without dirty
    single(1'b0, DID_S1, 52'h4_0302, t);
    request_mark = requests_seen.size();
    single(1'b1, DID_S1, 52'h4_0302, t);
    if (requests_seen.size() != request_mark + 1) fail("write hit a clean read translation");
    check_latency("write after a clean read", 1'b1, t, 7);

    // bypass entries cover every page of the device
    single(1'b0, DID_BYPASS, 52'h0_1234, t);
    request_mark = requests_seen.size();
    single(1'b0, DID_BYPASS, 52'h7_7777, t);
    check_latency("bypass hit", 1'b0, t, 1);
    if (requests_seen.size() != request_mark) fail("bypass entry missed another page");

    // 2 MiB entries cover their neighbours
    single(1'b0, DID_S1_2M, 52'h8_0200, t);
    request_mark = requests_seen.size();
    single(1'b0, DID_S1_2M, 52'h8_03F1, t);
    check_latency("2 MiB hit", 1'b0, t, 1);
    if (requests_seen.size() != request_mark) fail("2 MiB entry missed a page inside it");

    // an invalidation clears it
    begin
      inval_t inval;
      inval = '0;
      inval.scope = INV_VA;
      inval.vmid = 16'(DID_S1_2M);
      inval.vpn = 38'h8_0277;
      send_inval(inval);
    end
    request_mark = requests_seen.size();
    single(1'b0, DID_S1_2M, 52'h8_0300, t);
    if (requests_seen.size() != request_mark + 1) fail("INV_VA left a 2 MiB entry");

    // invalidation of another VMID leaves it
    begin
      inval_t inval;
      inval = '0;
      inval.scope = INV_VMID;
      inval.vmid = 16'(DID_S2);
      send_inval(inval);
    end
    request_mark = requests_seen.size();
    single(1'b0, DID_S1_2M, 52'h8_0301, t);
    if (requests_seen.size() != request_mark) fail("INV_VMID of another VMID removed an entry");
    central_fixed = 1'b0;
  endtask

  task automatic directed_prefetch();
    int t;
    int request_mark;
    bit found;
    central_fixed = 1'b1;
    ctl.pf_dist   = 1;
    request_mark  = requests_seen.size();
    single(1'b0, DID_S1, 52'h5_0400, t);
    repeat (20) @(posedge clk);
    found = 1'b0;
    for (int k = request_mark; k < requests_seen.size(); k++) begin
      if (requests_seen[k].prefetch && (requests_seen[k].vpn == 52'h5_0401)) found = 1'b1;
    end
    if (!found) fail("no prefetch for the next page");
    request_mark = requests_seen.size();
    single(1'b0, DID_S1, 52'h5_0401, t);
    check_latency("prefetched page", 1'b0, t, 1);
    if (requests_seen.size() > request_mark + 1)
      fail("prefetched page sent more than its own prefetch");

    // a prefetch that faults is dropped and the page is asked for again on demand
    ctl.pf_dist = 2;
    single(1'b0, DID_S1, 52'h5_040B, t);
    repeat (20) @(posedge clk);
    request_mark = requests_seen.size();
    t = new_txn(1'b0, 0, DID_S1, 0, 52'h5_040D, 0, 3'b000);
    wait_drain("prefetch fault");
    if (requests_seen.size() == request_mark) fail("faulted prefetch answered a demand access");
    ctl.pf_dist   = 0;
    central_fixed = 1'b0;
  endtask

  // Every new page of a filter sends one prefetch for the page after it. AR walks pages that the
  // prefetches fill, so each page after the first is entered by a hit. AW walks pages whose
  // prefetches fail (D is clear), so each page is entered by a fill.
  task automatic directed_prefetch_stream(input int unsigned pages);
    int request_mark;
    int read_demands;
    int prefetch_count[logic [VPN_W-1:0]];
    logic [VPN_W-1:0] read_base;
    logic [VPN_W-1:0] write_base;
    central_fixed = 1'b1;
    ctl.pf_dist = 1;
    read_base = 52'h9_0200;
    write_base = 52'h9_0300;
    request_mark = requests_seen.size();
    for (int k = 0; k < int'(pages); k++) begin
      void'(new_txn(1'b0, 0, DID_S1, 0, read_base + 52'(k), 0, 3'b000));
      void'(new_txn(1'b1, 0, DID_S1, 0, write_base + 52'(k), 0, 3'b000));
      wait_drain("prefetch stream");
    end

    read_demands = 0;
    for (int k = request_mark; k < requests_seen.size(); k++) begin
      if (requests_seen[k].prefetch) begin
        if (prefetch_count.exists(requests_seen[k].vpn)) begin
          prefetch_count[requests_seen[k].vpn]++;
        end else begin
          prefetch_count[requests_seen[k].vpn] = 1;
        end
      end else if (!requests_seen[k].access.write) begin
        read_demands++;
      end
    end
    for (int k = 1; k <= int'(pages); k++) begin
      if (!prefetch_count.exists(read_base + 52'(k)) || (prefetch_count[read_base+52'(k)] != 1))
        fail($sformatf("read page %0h: not exactly one prefetch", read_base + 52'(k)));
      if (!prefetch_count.exists(write_base + 52'(k)) || (prefetch_count[write_base+52'(k)] != 1))
        fail($sformatf("write page %0h: not exactly one prefetch", write_base + 52'(k)));
    end
    if (prefetch_count.num() != 2 * pages) begin
      fail($sformatf(
           "prefetch stream: %0d pages prefetched, expected %0d", prefetch_count.num(), 2 * pages));
    end
    if (read_demands != 1) begin
      fail($sformatf("prefetch stream: %0d read demand requests, expected 1", read_demands));
    end
    ctl.pf_dist   = 0;
    central_fixed = 1'b0;
  endtask

  // a write held behind a stalled one keeps no translation across a flip, even two of them
  task automatic directed_held_flip(input int unsigned flips_wanted);
    int first;
    int second;
    logic [VPN_W-1:0] stall_page;
    logic [VPN_W-1:0] held_page;
    stall_page  = 52'h6_050E + 52'(flips_wanted * 16);
    held_page   = 52'h6_0601 + 52'(flips_wanted * 16);
    ctl.pf_dist = 0;
    single(1'b1, DID_S1, held_page, first);
    resume_rate = 0;
    first = new_txn(1'b1, 1, DID_S1, 0, stall_page, 1, 3'b000);
    second = new_txn(1'b1, 2, DID_S1, 0, held_page, 0, 3'b000);
    repeat (40) @(posedge clk);
    if (!ctl.stalled) fail("write at the AW head did not stall");
    if (txns[second].issued) fail("write passed an earlier write in AW order");
    for (int n = 0; n < flips_wanted; n++) begin
      remap(DID_S1, 0, held_page, 0);
      sync_flip();
    end
    resume_rate = 100;
    wait_drain("held translation across a flip");
    if (!txns[second].issued) fail("held write never issued");
  endtask

  // a marker clears the filter that holds the page
  task automatic directed_filter_inval();
    int t;
    ctl.pf_dist = 0;
    single(1'b0, DID_S1, 52'h9_0100, t);
    single(1'b0, DID_S1, 52'h9_0100, t);
    check_latency("filter hit before the remap", 1'b0, t, 1);
    remap(DID_S1, 0, 52'h9_0100, 0);
    sync_flip();
    single(1'b0, DID_S1, 52'h9_0100, t);
    if (txns[t].dn_cycle - txns[t].accept_cycle == 1) fail("filter hit after its invalidation");
  endtask

  // a stale answer serves its transaction but fills nothing
  task automatic directed_stale_answer();
    int t;
    ctl.pf_dist = 0;
    central_min = 40;
    central_max = 40;
    t = new_txn(1'b0, 0, DID_S1, 0, 52'h9_0201, 0, 3'b000);
    repeat (10) @(posedge clk);
    remap(DID_S1, 0, 52'h9_0201, 1);
    sync_flip();
    wait_drain("stale answer");
    central_min = 1;
    central_max = 30;
    single(1'b0, DID_S1, 52'h9_0201, t);
    if (txns[t].dn_cycle - txns[t].accept_cycle == 1) fail("stale answer filled the micro-TLB");
  endtask

  // nested entries are found by an address invalidation on their stage-1 page
  task automatic directed_nested_inval();
    int t;
    inval_t inval;
    ctl.pf_dist = 0;
    single(1'b0, DID_NESTED, 52'hA_0203, t);
    single(1'b1, DID_NESTED, 52'hA_0204, t);
    single(1'b0, DID_NESTED, 52'hA_0203, t);
    check_latency("nested hit", 1'b0, t, 1);
    inval = '0;
    inval.scope = INV_VA;
    inval.vmid = 16'(DID_NESTED);
    inval.vpn = 38'hA_03F0;
    send_inval(inval);
    single(1'b0, DID_NESTED, 52'hA_0203, t);
    if (txns[t].dn_cycle - txns[t].accept_cycle == 1) fail("INV_VA missed a nested entry");
    single(1'b1, DID_NESTED, 52'hA_0204, t);
    if (txns[t].dn_cycle - txns[t].accept_cycle == 1) fail("INV_VA missed a nested write entry");
  endtask

  // an address invalidation of one ASID leaves the entries of other address spaces
  task automatic directed_asid_inval();
    int t;
    int request_mark;
    inval_t inval;
    ctl.pf_dist = 0;
    single(1'b0, DID_S1, 52'hB_0105, t);
    single(1'b0, DID_S1, 52'hB_0105, t);
    check_latency("stage-1 hit", 1'b0, t, 1);
    inval = '0;
    inval.scope = INV_VA;
    inval.asid_valid = 1'b1;
    inval.vmid = 16'(DID_S1);
    inval.asid = 16'(33);
    inval.vpn = 38'hB_0105;
    send_inval(inval);
    request_mark = requests_seen.size();
    single(1'b0, DID_S1, 52'hB_0105, t);
    check_latency("hit after another ASID's invalidation", 1'b0, t, 1);
    if (requests_seen.size() != request_mark) fail("INV_VA of another ASID removed an entry");
    inval.asid = 16'(32);
    send_inval(inval);
    request_mark = requests_seen.size();
    single(1'b0, DID_S1, 52'hB_0105, t);
    if (requests_seen.size() != request_mark + 1) fail("INV_VA of its own ASID left an entry");
  endtask

  // a write waiting on a read's clean answer asks for its own translation
  task automatic directed_waiter();
    int t_read;
    int t_write;
    int mark;
    bit write_asked;
    ctl.pf_dist = 0;
    central_min = 20;
    central_max = 20;
    mark = requests_seen.size();
    t_read = new_txn(1'b0, 0, DID_S1, 0, 52'hB_0305, 0, 3'b000);
    repeat (4) @(posedge clk);
    t_write = new_txn(1'b1, 0, DID_S1, 0, 52'hB_0305, 0, 3'b000);
    wait_drain("write waiting on a read");
    write_asked = 1'b0;
    for (int k = mark; k < requests_seen.size(); k++) begin
      if (requests_seen[k].access.write && (requests_seen[k].vpn == 52'hB_0305)) begin
        write_asked = 1'b1;
      end
    end
    if (!write_asked) fail("write used a read's clean translation");
    if (requests_seen.size() != mark + 2) fail("read and write did not share the first request");
    central_min = 1;
    central_max = 30;
  endtask

  // stalled faults: hold their own order until resumed
  task automatic directed_stall();
    int first;
    int second;
    int third;
    resume_rate = 0;
    first = new_txn(1'b0, 3, DID_S1, 0, 52'h7_070E, 1, 3'b000);
    second = new_txn(1'b0, 3, DID_S1, 0, 52'h7_0800, 0, 3'b000);
    third = new_txn(1'b0, 2, DID_S1, 0, 52'h7_0801, 0, 3'b000);
    repeat (200) @(posedge clk);
    if (!ctl.stalled) fail("no stall reported");
    if (txns[second].issued) fail("read passed a stalled read of its ID");
    if (!txns[third].done) fail("read of another ID waited on a stall");
    resume_rate = 100;
    wait_drain("stall and resume");
    if (ctl.stalled) fail("stall still reported after resume");
  endtask

  // a read of the same ID waits until the error burst ahead of it has been sent upstream
  task automatic directed_error_order();
    int first;
    int second;
    ctl.pf_dist = 0;
    central_fixed = 1'b1;
    up_ready_rate = 20;
    first = new_txn(1'b0, 1, DID_S1, 0, 52'hC_070D, 3, 3'b000);
    second = new_txn(1'b0, 1, DID_S1, 0, 52'hC_0700, 0, 3'b000);
    wait_drain("read behind an error burst");
    up_ready_rate = 100;
    central_fixed = 1'b0;
    if (txns[first].issued) fail("faulting read issued downstream");
    if (!txns[second].issued) begin
      fail("read behind an error burst never issued");
    end else if (txns[second].dn_cycle <= txns[first].up_done_cycle) begin
      fail($sformatf(
           "read issued at %0d, the error burst ahead of it ended at %0d",
           txns[second].dn_cycle,
           txns[first].up_done_cycle
           ));
    end
  endtask

  // a read that got its answer behind a stalled read of its ID looks up again after a flip
  task automatic directed_held_answer_flip();
    int first;
    int second;
    int mark;
    ctl.pf_dist = 0;
    central_fixed = 1'b1;
    resume_rate = 0;
    first = new_txn(1'b0, 2, DID_S1, 0, 52'h7_0A0E, 0, 3'b000);
    second = new_txn(1'b0, 2, DID_S1, 0, 52'h7_0B03, 0, 3'b000);
    repeat (40) @(posedge clk);
    if (!ctl.stalled) fail("read at the head of its ID did not stall");
    if (txns[second].issued) fail("read passed a stalled read of its ID");
    if (pending.size() != 0) fail("answer of the held read still pending before the flip");
    remap(DID_S1, 0, 52'h7_0B03, 0);
    mark = requests_seen.size();
    sync_flip();
    resume_rate = 100;
    central_fixed = 1'b0;
    wait_drain("held answer across a flip");
    if (!txns[second].issued) fail("held read never issued");
    // the held read asks again for its page after the flip, whatever the resume of the first did
    begin
      bit asked;
      asked = 1'b0;
      for (int k = mark; k < requests_seen.size(); k++) begin
        if (requests_seen[k].vpn == 52'h7_0B03) asked = 1'b1;
      end
      if (!asked) fail("held read kept its answer across a flip");
    end
  endtask

  // AR and AW accepted together cycle after cycle on a warm page: the counters' event counts are
  // exact, two a cycle, where single pulses would fall behind
  task automatic directed_paired_run(input int unsigned count);
    int t;
    int sent;
    int xlate_before;
    int hits_before;
    int accepted_before;
    int paired_before;
    ctl.pf_dist = 0;
    dn_ready_rate = 100;
    up_ready_rate = 100;
    central_fixed = 1'b1;
    single(1'b0, DID_S1, 52'h5_0100, t);
    single(1'b1, DID_S1, 52'h5_0100, t);
    wait_drain("paired warm-up");
    xlate_before = xlate_events;
    hits_before = hit_events;
    accepted_before = accepted_count;
    paired_before = paired_cycles;
    sent = 0;
    while (sent < int'(count)) begin
      while ((issue_queue[0].size() < 2) && (issue_queue[1].size() < 2) && (sent < int'(count)) &&
             (free_tag(1'b0) >= 0) && (free_tag(1'b1) >= 0)) begin
        void'(new_txn(1'b0, sent % NUM_IDS, DID_S1, 0, 52'h5_0100, 0, 3'b000));
        void'(new_txn(1'b1, sent % NUM_IDS, DID_S1, 0, 52'h5_0100, 0, 3'b000));
        sent++;
      end
      @(posedge clk);
    end
    wait_drain("paired run");
    if (xlate_events - xlate_before != accepted_count - accepted_before) begin
      fail($sformatf("paired run: %0d translation events for %0d handshakes",
                     xlate_events - xlate_before, accepted_count - accepted_before));
    end
    if (hit_events - hits_before != 2 * int'(count)) begin
      fail($sformatf("paired run: %0d hit events for %0d hits", hit_events - hits_before,
                     2 * count));
    end
    // the table size limits how often both channels find room in one cycle
    if (paired_cycles - paired_before < int'(count * DS_OUTSTANDING / 128)) begin
      fail($sformatf("paired run: AR and AW together in only %0d cycles",
                     paired_cycles - paired_before));
    end
    $display("paired run: %0d transactions, AR and AW together in %0d cycles, %0d hit events",
             accepted_count - accepted_before, paired_cycles - paired_before,
             hit_events - hits_before);
    central_fixed = 1'b0;
  endtask

  task automatic wait_accepted(input string what, input int t);
    int unsigned waited;
    waited = 0;
    while (!txns[t].accepted && (waited < TIMEOUT)) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= TIMEOUT) fail($sformatf("%s: txn %0d never accepted", what, t));
  endtask

  // Transactions of one ID on a warm page queue up behind a stalled port. The port presents only
  // the oldest, and once it takes addresses again the rest leave the table one a cycle, in order.
  task automatic directed_issue_stall(input bit write, input int unsigned count);
    int t[$];
    int first;
    int issued_count;
    string what;
    what = write ? "AW issue behind a stall" : "AR issue behind a stall";
    ctl.pf_dist = 0;
    central_fixed = 1'b1;
    single(write, DID_S1, 52'h6_0100, first);
    dn_ready_rate = 0;
    for (int k = 0; k < int'(count); k++) begin
      t.push_back(new_txn(write, 0, DID_S1, 0, 52'h6_0100, 0, 3'b000));
    end
    wait_accepted(what, t[count-1]);
    repeat (20) @(posedge clk);
    issued_count = 0;
    foreach (t[k]) issued_count += int'(txns[t[k]].issued);
    if ((issued_count != 1) || !txns[t[0]].issued) begin
      fail($sformatf("%s: %0d addresses presented while stalled", what, issued_count));
    end
    dn_ready_rate = 100;
    wait_drain(what);
    for (int k = 2; k < int'(count); k++) begin
      if (txns[t[k]].dn_cycle != txns[t[k-1]].dn_cycle + 1) begin
        fail($sformatf(
             "%s: txn %0d presented %0d cycles after the one before it",
             what,
             t[k],
             txns[t[k]].dn_cycle - txns[t[k-1]].dn_cycle
             ));
      end
    end

    // the same traffic under a port that stalls at random
    t.delete();
    dn_ready_rate = 40;
    for (int k = 0; k < int'(count); k++) begin
      t.push_back(new_txn(write, k % 2, DID_S1, 0, 52'h6_0100, 0, 3'b000));
    end
    wait_drain(what);
    for (int k = 1; k < int'(count); k++) begin
      if (write && (txns[t[k]].dn_cycle <= txns[t[k-1]].dn_cycle)) begin
        fail($sformatf("%s: write txn %0d presented ahead of an older write", what, t[k]));
      end
    end
    dn_ready_rate = 100;
    central_fixed = 1'b0;
  endtask

  // A hit of another ID accepted while older entries wait in the table goes straight to the
  // address register in its handshake cycle, ahead of them.
  task automatic directed_hit_beside_ready();
    int t[4];
    int first;
    ctl.pf_dist   = 0;
    central_fixed = 1'b1;
    single(1'b0, DID_S1, 52'h6_0200, first);
    dn_ready_rate = 0;
    for (int k = 0; k < 3; k++) t[k] = new_txn(1'b0, k, DID_S1, 0, 52'h6_0200, 0, 3'b000);
    wait_accepted("hit beside a ready entry", t[2]);
    repeat (10) @(posedge clk);

    // the port takes addresses again in the cycle of the new handshake
    t[3] = new_txn(1'b0, 3, DID_S1, 0, 52'h6_0200, 0, 3'b000);
    dn_ready_rate = 100;
    wait_drain("hit beside a ready entry");
    check_latency("hit beside a ready entry", 1'b0, t[3], 1);
    for (int k = 1; k < 3; k++) begin
      if (txns[t[k]].dn_cycle < txns[t[3]].dn_cycle) begin
        fail($sformatf("hit beside a ready entry: txn %0d presented before the hit", t[k]));
      end
    end
    central_fixed = 1'b0;
  endtask

  // Reads of ID 0 wait behind a stalled port, one in the address register, one in the issue
  // stage and the rest ready. When the port takes addresses again, hits of other IDs arrive on
  // every cycle. Each hit goes downstream in the cycle after its handshake, each staged read
  // gives way to at most one of them and is presented in the cycle after that hit, and ID 0 keeps
  // its order, which dn_address checks. On AW the hits wait behind the staged write, so AW order
  // holds and the writes still leave at least every second cycle.
  task automatic directed_stage_stream(input bit write);
    int held[$];
    int hits[$];
    int first;
    string what;
    logic [VPN_W-1:0] page;
    what = write ? "AW hits behind a staged write" : "AR hits past a staged read";
    page = write ? 52'h6_0301 : 52'h6_0300;
    ctl.pf_dist = 0;
    central_fixed = 1'b1;
    single(write, DID_S1, page, first);
    dn_ready_rate = 0;
    for (int k = 0; k < 4; k++) held.push_back(new_txn(write, 0, DID_S1, 0, page, 0, 3'b000));
    wait_accepted(what, held[3]);
    repeat (5) @(posedge clk);

    for (int k = 0; k < 8; k++) hits.push_back(new_txn(write, 1 + k % 3, DID_S1, 0, page, 0, 3'b000));
    dn_ready_rate = 100;
    wait_drain(what);

    if (!write) begin
      foreach (hits[k]) begin
        check_latency($sformatf("%s, hit %0d", what, k), 1'b0, hits[k], 1);
      end
      // every staged read after the first hit follows a hit by one cycle or the read before it
      for (int k = 1; k < held.size(); k++) begin
        bit after_hit;
        after_hit = 1'b0;
        foreach (hits[j]) after_hit |= txns[held[k]].dn_cycle == txns[hits[j]].dn_cycle + 1;
        if (!after_hit && (txns[held[k]].dn_cycle != txns[held[k-1]].dn_cycle + 1)) begin
          fail($sformatf("%s: staged txn %0d waited past its bound", what, held[k]));
        end
      end
    end else begin
      int all[$];
      all = {held, hits};
      for (int k = 1; k < all.size(); k++) begin
        // the first write was presented before the port stalled
        if (txns[all[k]].dn_cycle <= txns[all[k-1]].dn_cycle) begin
          fail($sformatf("%s: write txn %0d presented ahead of an older write", what, all[k]));
        end else if ((k > 1) && (txns[all[k]].dn_cycle > txns[all[k-1]].dn_cycle + 2)) begin
          fail($sformatf("%s: write txn %0d presented %0d cycles after the one before it", what,
                         all[k], txns[all[k]].dn_cycle - txns[all[k-1]].dn_cycle));
        end
      end
    end
    central_fixed = 1'b0;
  endtask

  // A hit of the staged read's ID waits behind it, whatever the port does.
  task automatic directed_same_id_behind_stage();
    int held[$];
    int hit;
    int first;
    string what;
    what = "same-ID hit behind a staged read";
    ctl.pf_dist = 0;
    central_fixed = 1'b1;
    single(1'b0, DID_S1, 52'h6_0400, first);
    dn_ready_rate = 0;
    for (int k = 0; k < 2; k++) held.push_back(new_txn(1'b0, 2, DID_S1, 0, 52'h6_0400, 0, 3'b000));
    wait_accepted(what, held[1]);
    repeat (5) @(posedge clk);
    hit = new_txn(1'b0, 2, DID_S1, 0, 52'h6_0400, 0, 3'b000);
    dn_ready_rate = 100;
    wait_drain(what);
    if (txns[hit].dn_cycle <= txns[held[1]].dn_cycle) begin
      fail($sformatf("%s: txn %0d passed txn %0d of its ID", what, hit, held[1]));
    end
    central_fixed = 1'b0;
  endtask

  // A hit passes a staged read in the cycle a flip marker arrives. Both were bound before the
  // flip took effect, so the previous epoch may read empty only once both have completed
  // downstream, and the read in the address register with them.
  task automatic directed_pass_at_flip();
    int held[$];
    int hit;
    int first;
    int unsigned waited;
    tbu_rsp_t marker;
    string what;
    what = "hit past a staged read at a flip";
    ctl.pf_dist = 0;
    central_fixed = 1'b1;
    single(1'b0, DID_S1, 52'h6_0500, first);
    dn_ready_rate = 0;
    for (int k = 0; k < 2; k++) held.push_back(new_txn(1'b0, 0, DID_S1, 0, 52'h6_0500, 0, 3'b000));
    wait_accepted(what, held[1]);
    repeat (5) @(posedge clk);

    // handshake, port ready and marker on the same falling edge
    marker = '0;
    marker.kind = TRSP_FLIP;
    markers.push_back(marker);
    hit = new_txn(1'b0, 1, DID_S1, 0, 52'h6_0500, 0, 3'b000);
    dn_ready_rate = 100;
    wait_accepted(what, hit);
    if (txns[hit].accept_cycle != flip_cycle) begin
      fail($sformatf("%s: handshake in cycle %0d, flip in cycle %0d", what, txns[hit].accept_cycle,
                     flip_cycle));
    end
    repeat (2) @(posedge clk);
    waited = 0;
    while (!ctl.prev_epoch_empty && (waited < TIMEOUT)) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= TIMEOUT) fail($sformatf("%s: previous epoch never drained", what));
    foreach (held[k]) begin
      if (!txns[held[k]].dn_done) fail($sformatf("%s: epoch empty before txn %0d", what, held[k]));
    end
    if (!txns[hit].dn_done) fail($sformatf("%s: epoch empty before the hit", what));
    wait_drain(what);
    check_latency(what, 1'b0, hit, 1);
    if (txns[held[1]].dn_cycle != txns[hit].dn_cycle + 1) begin
      fail($sformatf("%s: staged txn %0d presented %0d cycles after the hit", what, held[1],
                     txns[held[1]].dn_cycle - txns[hit].dn_cycle));
    end
    central_fixed = 1'b0;
  endtask

  // The answer for a read at the head of its ID (T) cannot take the address register in its
  // arrival cycle t, because the AR channel chooses a read of another ID (E) that waited on the
  // same miss as a read before it (X), or because E is staged and a hit (H1) takes the register.
  // T then holds ARREADY low from t+1 until it has taken the register, so hits offered from t+1
  // wait. Without a handshake at t, E is chosen at t, loaded at t+1, and T is loaded at t+2. With
  // H1 at t, E yields to H1 and is loaded at t+1, and T at t+2. Either way T is presented at t+3,
  // 2 cycles later than a lone answer, and the next hit is accepted at t+3.
  task automatic directed_answer_held(input bit handshake);
    logic [VPN_W-1:0] hot_page;
    logic [VPN_W-1:0] shared_page;
    logic [VPN_W-1:0] head_page;
    logic [VPN_W-1:0] alone_page;
    logic [MB_IDX_W-1:0] shared_slot;
    logic [MB_IDX_W-1:0] head_slot;
    bit shared_asked;
    bit head_asked;
    longint shared_answer;
    longint head_answer;
    longint t;
    logic ready_seen[3];
    int unsigned waited;
    int x;
    int e;
    int head;
    int hits[2];
    int warm;
    int alone;
    longint alone_latency;
    string what;
    what = handshake ? "answer beside a staged read and a hit" : "answer beside a table choice";
    hot_page = 52'h6_0C22;
    shared_page = handshake ? 52'h6_0C33 : 52'h6_0C00;
    head_page = handshake ? 52'h6_0C44 : 52'h6_0C11;
    alone_page = handshake ? 52'h6_0C65 : 52'h6_0C56;
    ctl.pf_dist = 0;
    central_fixed = 1'b1;
    dn_ready_rate = 100;
    single(1'b0, DID_S1, hot_page, warm);
    single(1'b0, DID_S1, alone_page, alone);
    alone_latency = txns[alone].dn_cycle - txns[alone].accept_cycle;

    // X and E share a miss on ID 1, and T misses on ID 0, between them or after them
    x = new_txn(1'b0, 1, DID_S1, 0, shared_page, 0, 3'b000);
    if (handshake) begin
      e = new_txn(1'b0, 1, DID_S1, 0, shared_page, 0, 3'b000);
      head = new_txn(1'b0, 0, DID_S1, 0, head_page, 0, 3'b000);
    end else begin
      head = new_txn(1'b0, 0, DID_S1, 0, head_page, 0, 3'b000);
      e = new_txn(1'b0, 1, DID_S1, 0, shared_page, 0, 3'b000);
    end

    // follow both requests to their answers; H1 is offered from t, or from t+1
    shared_asked = 1'b0;
    head_asked = 1'b0;
    shared_answer = -1;
    head_answer = -1;
    waited = 0;
    while ((head_answer < 0) && (waited < TIMEOUT)) begin
      @(posedge clk);
      waited++;
      if (xreq.req_valid && xreq.req_ready && (xreq.req.vpn == shared_page)) begin
        shared_slot  = xreq.req.slot;
        shared_asked = 1'b1;
      end
      if (xreq.req_valid && xreq.req_ready && (xreq.req.vpn == head_page)) begin
        head_slot  = xreq.req.slot;
        head_asked = 1'b1;
      end
      if (xreq.rsp_valid && (xreq.rsp.kind == TRSP_XLATE)) begin
        if (shared_asked && (shared_answer < 0) && (xreq.rsp.slot == shared_slot)) begin
          shared_answer = cyc;
          if (handshake) begin
            @(posedge clk);
            for (int k = 0; k < 2; k++) begin
              hits[k] = new_txn(1'b0, 2 + k, DID_S1, 0, hot_page, 0, 3'b000);
            end
          end
        end else if (head_asked && (xreq.rsp.slot == head_slot)) begin
          head_answer = cyc;
          if (!handshake) begin
            for (int k = 0; k < 2; k++) begin
              hits[k] = new_txn(1'b0, 2 + k, DID_S1, 0, hot_page, 0, 3'b000);
            end
          end
        end
      end
    end
    if (head_answer < 0) begin
      fail($sformatf("%s: no answer for txn %0d", what, head));
      return;
    end
    t = head_answer;

    // ARREADY in cycles t+1 to t+3
    for (int k = 0; k < 3; k++) begin
      @(posedge clk);
      ready_seen[k] = up.ar_ready;
    end
    wait_drain(what);

    if (shared_answer != t - (handshake ? 2 : 1)) begin
      fail($sformatf("%s: arrangement: answer for txn %0d in cycle %0d, not %0d", what, x,
                     shared_answer - t, handshake ? -2 : -1));
    end
    if (handshake && (txns[hits[0]].accept_cycle != t)) begin
      fail($sformatf("%s: arrangement: H1 accepted in cycle %0d, not in the answer's cycle", what,
                     txns[hits[0]].accept_cycle - t));
    end
    if (txns[x].dn_cycle != t - (handshake ? 1 : 0)) begin
      fail($sformatf("%s: arrangement: txn %0d presented in cycle %0d, not when its answer bypassed",
                     what, x, txns[x].dn_cycle - t));
    end
    for (int k = 0; k < 2; k++) begin
      if (ready_seen[k]) fail($sformatf("%s: ARREADY high in cycle %0d", what, k + 1));
    end
    if (!ready_seen[2]) fail($sformatf("%s: ARREADY low in cycle 3", what));
    if (txns[e].dn_cycle != t + 2) begin
      fail($sformatf("%s: txn %0d presented in cycle %0d, not 2", what, e, txns[e].dn_cycle - t));
    end
    if (txns[head].dn_cycle != t + 3) begin
      fail($sformatf("%s: held answer presented in cycle %0d, not 3", what,
                     txns[head].dn_cycle - t));
    end
    check_latency($sformatf("%s, held answer against %0d alone", what, alone_latency), 1'b0, head,
                  alone_latency + 2);
    if (!handshake && (txns[hits[0]].accept_cycle != t + 3)) begin
      fail($sformatf("%s: H1 accepted in cycle %0d, not 3", what, txns[hits[0]].accept_cycle - t));
    end
    if (txns[hits[1]].accept_cycle != t + (handshake ? 3 : 4)) begin
      fail($sformatf("%s: H2 accepted in cycle %0d, not %0d", what,
                     txns[hits[1]].accept_cycle - t, handshake ? 3 : 4));
    end
    foreach (hits[k]) check_latency($sformatf("%s, hit %0d", what, k), 1'b0, hits[k], 1);
    central_fixed = 1'b0;
  endtask

  // More misses to new pages than the miss buffer holds: the excess look up again through the
  // table, back to back, and each page must be asked for exactly once.
  task automatic directed_table_lookups(input int unsigned extra);
    int t[$];
    int mark;
    int asked[string];
    ctl.pf_dist = 0;
    central_fixed = 1'b0;
    req_ready_rate = 0;
    mark = requests_seen.size();
    for (int k = 0; k < int'(MB_DEPTH + extra); k++) begin
      // pages of the plain class, so that no answer stalls or faults
      t.push_back(new_txn(1'b0, k % NUM_IDS, DID_S1, 0, 52'h6_1001 + 52'(16 * k), 0, 3'b000));
    end
    wait_accepted("back-to-back table lookups", t[$]);
    repeat (20) @(posedge clk);
    req_ready_rate = 100;
    wait_drain("back-to-back table lookups");
    for (int k = mark; k < requests_seen.size(); k++) begin
      string key;
      key = page_key(int'(requests_seen[k].did), int'(requests_seen[k].pid), requests_seen[k].vpn);
      if (requests_seen[k].prefetch) fail("back-to-back table lookups: prefetch sent");
      asked[key] = asked.exists(key) ? asked[key] + 1 : 1;
    end
    foreach (t[k]) begin
      string key;
      key = page_key(txns[t[k]].did, txns[t[k]].pid, txns[t[k]].va[VA_W-1:PAGE_W]);
      if (!asked.exists(key) || (asked[key] != 1)) begin
        fail($sformatf(
             "back-to-back table lookups: page of txn %0d asked for %0d times",
             t[k],
             asked.exists(
                 key
             ) ? asked[key] : 0
             ));
      end
    end
    if (requests_seen.size() - mark != MB_DEPTH + extra) begin
      fail($sformatf(
           "back-to-back table lookups: %0d requests for %0d pages",
           requests_seen.size() - mark,
           MB_DEPTH + extra
           ));
    end
  endtask

  task automatic expect_local(input string what, input int t, input bit hint);
    if (!txns[t].done) begin
      fail($sformatf("%s: txn %0d never completed", what, t));
    end else if (txns[t].issued) begin
      fail($sformatf("%s: txn %0d issued downstream", what, t));
    end else if (expect_hint(t) != hint) begin
      fail($sformatf("%s: txn %0d is on the wrong page class", what, t));
    end
  endtask

  // Page faults answered with the page-request status: local errors with the hint on reads and
  // writes of several beats, a waiter on the shared miss-buffer entry, later transactions of the
  // same ID behind them, and a prefetch of such a page.
  task automatic directed_page_request();
    int t[$];
    int hints_before;
    int beats_before;
    int mark;
    int warm;
    ctl.pf_dist   = 0;
    central_fixed = 1'b0;

    // bursts of four beats on R, three W beats dropped on a write
    hints_before  = hint_count;
    beats_before  = hint_beats;
    t.push_back(new_txn(1'b0, 0, DID_S1, 0, 52'hD_010C, 3, 3'b000));
    t.push_back(new_txn(1'b1, 0, DID_S1, 0, 52'hD_020C, 2, 3'b000));
    t.push_back(new_txn(1'b0, 1, DID_NESTED, 0, 52'hD_030C, 1, 3'b000));
    t.push_back(new_txn(1'b1, 1, DID_S2, 0, 52'hD_040C, 0, 3'b000));
    wait_drain("page-request bursts");
    foreach (t[k]) expect_local("page-request bursts", t[k], 1'b1);
    if (hint_count - hints_before != 4) begin
      fail($sformatf(
           "page-request bursts: %0d hinted responses, expected 4", hint_count - hints_before));
    end
    if (hint_beats - beats_before != 6) begin
      fail($sformatf(
           "page-request bursts: %0d hinted R beats, expected 6", hint_beats - beats_before));
    end
    if (txns[t[1]].w_sent != 3) fail("page-request bursts: W beats of the write not taken");

    // a read that waits on the entry of another ID's read gets the hint through its own request
    t.delete();
    central_min = 20;
    central_max = 20;
    mark = requests_seen.size();
    t.push_back(new_txn(1'b0, 0, DID_S1, 0, 52'hD_050C, 1, 3'b000));
    repeat (4) @(posedge clk);
    t.push_back(new_txn(1'b0, 2, DID_S1, 0, 52'hD_050C, 2, 3'b000));
    t.push_back(new_txn(1'b1, 3, DID_S1, 0, 52'hD_050C, 0, 3'b000));
    wait_drain("page request on a shared entry");
    foreach (t[k]) expect_local("page request on a shared entry", t[k], 1'b1);
    begin
      int reads;
      int writes;
      reads  = 0;
      writes = 0;
      for (int k = mark; k < requests_seen.size(); k++) begin
        if (requests_seen[k].vpn == 52'hD_050C) begin
          reads += int'(!requests_seen[k].access.write);
          writes += int'(requests_seen[k].access.write);
        end
      end
      if ((reads != 2) || (writes != 1)) begin
        fail($sformatf(
             "page request on a shared entry: %0d read and %0d write requests", reads, writes));
      end
    end
    central_min = 1;
    central_max = 30;

    // later transactions of the same ID wait for the hinted response ahead of them, and a plain
    // fault right behind a hinted one carries no hint
    t.delete();
    central_fixed = 1'b1;
    up_ready_rate = 30;
    single(1'b0, DID_S1, 52'hD_0600, warm);
    single(1'b1, DID_S1, 52'hD_0700, warm);
    t.push_back(new_txn(1'b0, 1, DID_S1, 0, 52'hD_080C, 3, 3'b000));
    t.push_back(new_txn(1'b0, 1, DID_S1, 0, 52'hD_080D, 2, 3'b000));
    t.push_back(new_txn(1'b0, 1, DID_S1, 0, 52'hD_0600, 1, 3'b000));
    t.push_back(new_txn(1'b1, 2, DID_S1, 0, 52'hD_090C, 1, 3'b000));
    t.push_back(new_txn(1'b1, 2, DID_S1, 0, 52'hD_0700, 0, 3'b000));
    t.push_back(new_txn(1'b1, 2, DID_S1, 0, 52'hD_090D, 0, 3'b000));
    wait_drain("same ID behind a hinted response");
    up_ready_rate = 100;
    central_fixed = 1'b0;
    expect_local("same ID behind a hinted response", t[0], 1'b1);
    expect_local("same ID behind a hinted response", t[1], 1'b0);
    expect_local("same ID behind a hinted response", t[3], 1'b1);
    expect_local("same ID behind a hinted response", t[5], 1'b0);
    if (!txns[t[2]].issued || (txns[t[2]].dn_cycle <= txns[t[1]].up_done_cycle)) begin
      fail("same ID behind a hinted response: read issued before the error bursts ahead of it");
    end
    if (!txns[t[4]].issued || (txns[t[4]].up_done_cycle <= txns[t[3]].up_done_cycle)) begin
      fail("same ID behind a hinted response: write answered ahead of the hinted write");
    end

    // a prefetch answered with the page-request status fills nothing and is dropped, and the
    // demand access asks again
    ctl.pf_dist = 1;
    central_fixed = 1'b1;
    mark = requests_seen.size();
    single(1'b0, DID_S1, 52'hD_0A0B, warm);
    repeat (20) @(posedge clk);
    begin
      bit found;
      found = 1'b0;
      for (int k = mark; k < requests_seen.size(); k++) begin
        found |= requests_seen[k].prefetch && (requests_seen[k].vpn == 52'hD_0A0C);
      end
      if (!found) fail("page-request prefetch: no prefetch of the hinted page");
    end
    mark = requests_seen.size();
    t.delete();
    t.push_back(new_txn(1'b0, 0, DID_S1, 0, 52'hD_0A0C, 0, 3'b000));
    wait_drain("page-request prefetch");
    expect_local("page-request prefetch", t[0], 1'b1);
    if (requests_seen.size() == mark) fail("page-request prefetch answered a demand access");
    ctl.pf_dist   = 0;
    central_fixed = 1'b0;
  endtask

  task automatic directed_hold();
    int t;
    ctl.hold = 1'b1;
    t = new_txn(1'b0, 0, DID_S1, 0, 52'h4_0100, 0, 3'b000);
    repeat (10) @(posedge clk);
    if (txns[t].accepted) fail("address accepted under hold");
    if (!ctl.addr_pending) fail("pending address not reported under hold");
    ctl.hold = 1'b0;
    wait_drain("hold");
    if (ctl.addr_pending) fail("pending address reported after hold");
  endtask

  task automatic clear_utlb();
    inval_t inval;
    inval = '0;
    inval.scope = INV_ALL;
    send_inval(inval);
  endtask

  // a hit of the micro-TLB or a filter: one cycle, and no request
  task automatic expect_hit(input string what, input bit write, input logic [2:0] prot,
                            input logic [VPN_W-1:0] vpn);
    int t;
    int mark;
    mark = requests_seen.size();
    t = new_txn(write, 0, DID_S1, 0, vpn, 0, prot);
    wait_drain(what);
    check_latency(what, write, t, 1);
    if (requests_seen.size() != mark) begin
      fail($sformatf("%s: page %0h asked for its translation", what, vpn));
    end
  endtask

  task automatic expect_miss(input string what, input bit write, input logic [2:0] prot,
                             input logic [VPN_W-1:0] vpn);
    int t;
    int mark;
    mark = requests_seen.size();
    t = new_txn(write, 0, DID_S1, 0, vpn, 0, prot);
    wait_drain(what);
    if ((requests_seen.size() != mark + 1) || (requests_seen[mark].vpn != vpn) ||
        (requests_seen[mark].access.write != write)) begin
      fail($sformatf(
           "%s: page %0h sent %0d requests, expected its own one",
           what,
           vpn,
           requests_seen.size() - mark
           ));
    end
  endtask

  // A write to a page that a read filled finds a clean entry that it may not use, and its dirty
  // fill takes that entry's place. With every entry in use, each written page keeps one entry and
  // no other page loses its own. Two writes on entries apart leave no round-robin position at
  // which an evicting fill would go unseen.
  task automatic directed_utlb_overwrite();
    logic [VPN_W-1:0] pages[$];
    ctl.pf_dist   = 0;
    central_fixed = 1'b1;
    clear_utlb();
    for (int k = 0; k < int'(UTLB_ENTRIES); k++) begin
      pages.push_back(52'hE_0001 + 52'(16 * k));
      expect_miss("micro-TLB fill", 1'b0, 3'b000, pages[k]);
    end
    foreach (pages[k]) expect_hit("micro-TLB full", 1'b0, 3'b000, pages[k]);

    expect_miss("write on a clean entry", 1'b1, 3'b000, pages[0]);
    foreach (pages[k]) expect_hit("after the first dirty fill", 1'b0, 3'b000, pages[k]);
    expect_miss("write on a clean entry", 1'b1, 3'b000, pages[2]);
    foreach (pages[k]) expect_hit("after the second dirty fill", 1'b0, 3'b000, pages[k]);

    // the AW filter holds the other written page each time, so these hit the dirty entries
    expect_hit("write on its dirty entry", 1'b1, 3'b000, pages[0]);
    expect_hit("write on its dirty entry", 1'b1, 3'b000, pages[2]);
    expect_miss("write on a clean entry", 1'b1, 3'b000, pages[1]);
    central_fixed = 1'b0;
  endtask

  // A page held twice, by the AR filter and by a micro-TLB entry that a write's fill rewrote, one
  // of them seen privileged and the other not: a privileged read hits on the one that allows it.
  task automatic directed_utlb_choice();
    logic [VPN_W-1:0] entry_page;
    logic [VPN_W-1:0] filter_page;
    entry_page = 52'hE_1003;
    filter_page = 52'hE_1013;
    ctl.pf_dist = 0;
    central_fixed = 1'b1;
    clear_utlb();

    // the filter was loaded by a user read, the entry by a privileged write
    expect_miss("user read", 1'b0, 3'b000, entry_page);
    expect_miss("privileged write on a clean entry", 1'b1, 3'b001, entry_page);
    expect_hit("privileged read beside a user filter", 1'b0, 3'b001, entry_page);

    // the filter was loaded by a privileged read, the entry by a user write
    expect_miss("privileged read", 1'b0, 3'b001, filter_page);
    expect_miss("user write on a clean entry", 1'b1, 3'b000, filter_page);
    expect_hit("privileged read on its filter", 1'b0, 3'b001, filter_page);
    central_fixed = 1'b0;
  endtask

  // A read that hits the clean entry in the cycle that the write's dirty fill takes its place
  // still goes downstream with its own page. The read follows the write by a growing number of
  // cycles, so that one round meets the fill, and the AR filter holds another page, so that the
  // read is served by the entry.
  task automatic directed_utlb_overwrite_race();
    ctl.pf_dist   = 0;
    central_fixed = 1'b1;
    for (int delay = 0; delay < 16; delay++) begin
      logic [VPN_W-1:0] page;
      logic [VPN_W-1:0] other_page;
      int t_read;
      int mark;
      // a page of its own each round, as a write leaves its page dirty in the model
      page = 52'hE_2005 + 52'(32 * delay);
      other_page = page + 52'h10;
      clear_utlb();
      expect_miss("read before the race", 1'b0, 3'b000, page);
      expect_miss("read before the race", 1'b0, 3'b000, other_page);
      mark = requests_seen.size();
      void'(new_txn(1'b1, 1, DID_S1, 0, page, 0, 3'b000));
      repeat (delay) @(posedge clk);
      t_read = new_txn(1'b0, 2, DID_S1, 0, page, 0, 3'b000);
      wait_drain("read beside a dirty fill");
      check_latency($sformatf("read %0d cycles after a write to its page", delay), 1'b0, t_read, 1);
      if (requests_seen.size() != mark + 1) begin
        fail($sformatf(
             "read %0d cycles after a write: %0d requests, expected the write's own",
             delay,
             requests_seen.size() - mark
             ));
      end
    end
    central_fixed = 1'b0;
  endtask

  // sequence

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    ctl.pf_dist = 0;
    ctl.hold = 1'b0;
    reset_models();
    for (int k = 0; k < 12; k++) page_pool.push_back(52'h1_0000 + 52'($urandom_range(15)));
    for (int k = 0; k < 6; k++) page_pool.push_back(52'h2_0000 + 52'($urandom_range(1023)));
    for (int k = 0; k < 4; k++) page_pool.push_back(52'h3_0000 + 52'(k));
    for (int k = 0; k < 2; k++) page_pool.push_back(52'h3_000C + 52'(16 * k));

    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (5) @(posedge clk);
    if (!ctl.idle) fail("not idle after reset");
    if (!ctl.prev_epoch_empty) fail("previous epoch not empty after reset");

    directed_latency();
    directed_prefetch();
    directed_prefetch_stream(8);
    directed_held_flip(1);
    directed_held_flip(2);
    directed_stall();
    directed_hold();
    directed_error_order();
    directed_page_request();
    directed_held_answer_flip();
    directed_filter_inval();
    directed_stale_answer();
    directed_nested_inval();
    directed_asid_inval();
    directed_waiter();
    directed_issue_stall(1'b0, 8);
    directed_issue_stall(1'b1, 8);
    directed_hit_beside_ready();
    directed_stage_stream(1'b0);
    directed_stage_stream(1'b1);
    directed_same_id_behind_stage();
    directed_pass_at_flip();
    directed_answer_held(1'b0);
    directed_answer_held(1'b1);
    directed_table_lookups(8);
    directed_utlb_overwrite();
    directed_utlb_choice();
    directed_utlb_overwrite_race();
    wait_drain("directed");
    if (xlate_events != accepted_count) begin
      fail($sformatf("%0d translation events for %0d transactions", xlate_events, accepted_count));
    end
    directed_paired_run(1500);
    if (xlate_events != accepted_count) begin
      fail($sformatf("%0d translation events for %0d transactions", xlate_events, accepted_count));
    end

    // random traffic, with backpressure and remaps
    random_hints_from = hint_count;
    ctl.pf_dist = 1;
    dn_ready_rate = 70;
    up_ready_rate = 70;
    req_ready_rate = 60;
    random_phase(600, 40, 3);
    wait_drain("random");
    if (xlate_events != accepted_count) begin
      fail($sformatf("%0d translation events for %0d transactions after random traffic",
                     xlate_events, accepted_count));
    end

    // reset in the middle of traffic
    fork
      random_phase(200, 50, 0);
      begin
        repeat (150) @(posedge clk);
        rst_n = 1'b0;
        stop_traffic = 1'b1;
      end
    join
    stop_traffic = 1'b0;
    repeat (3) @(posedge clk);
    reset_models();
    repeat (2) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    if (!ctl.idle) fail("not idle after reset in traffic");

    // heavy backpressure, short walks
    ctl.pf_dist   = 2;
    dn_ready_rate = 30;
    up_ready_rate = 40;
    central_max   = 8;
    xlate_events = 0;
    accepted_count = 0;
    random_phase(400, 50, 2);
    wait_drain("backpressure");
    if (xlate_events != accepted_count) begin
      fail($sformatf("%0d translation events for %0d transactions after backpressure",
                     xlate_events, accepted_count));
    end

    $display("completed %0d transactions, %0d terminated, %0d translation requests", completed,
             term_count, requests_seen.size());
    $display("%0d flips, %0d stalls, %0d prefetches, %0d old translations used before a flip",
             total_flips, total_stalls, total_prefetches, old_used);
    $display("%0d hinted local responses, %0d hinted R beats", hint_count, hint_beats);
    if (term_count == 0) fail("no transaction was terminated");
    if (hint_count <= random_hints_from) fail("random traffic sent no hinted response");
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $error("%0d failures", errors);
    end
    $finish;
  end

  initial begin
    #2000000;
    fail("time-out");
    $error("time-out");
    $finish;
  end

endmodule
