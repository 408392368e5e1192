module lgn_tbu_ind_tb;
  import lgn_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400000;
  // the event counts come from the registered lookup, one cycle after the handshake
  localparam int unsigned PERF_DELAY = 1;

  typedef enum int {
    PAGE_OK,
    PAGE_TERM,
    PAGE_STALL,
    PAGE_PRQ
  } page_mode_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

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

  lgn_tbu dut (
      .clk_i (clk),
      .rst_ni(rst_n),
      .up    (up),
      .dn    (dn),
      .xreq  (xreq),
      .ctl   (ctl)
  );

  // upstream transaction as the model tracks it
  typedef struct {
    bit          is_write;
    logic [7:0]  id;
    logic [63:0] addr;
    logic [7:0]  len;
    logic [2:0]  prot;
    logic [3:0]  cache;
    logic [3:0]  qos;
    logic [3:0]  region;
    logic [35:0] user;
    int unsigned handshake;
    bit          utlb_hit;
    bit          issued;
    int unsigned issue_cycle;
    logic [47:0] pa;
    bit          may_terminate;
    // which answers could have ended it: a plain fault or resume, or a page request
    bit          may_plain;
    bit          may_hint;
    bit          local_hint;
    bit          local_answer;
    bit          done;
    int unsigned beats;
    int unsigned w_beats;
    bit          dn_done;
    int unsigned dn_done_cycle;
    logic [1:0]  dn_resp;
  } txn_t;

  typedef struct {
    logic [3:0]  slot;
    tbu_req_t    req;
    int unsigned cycle;
    int unsigned due;
    bit          held;
  } xreq_rec_t;

  typedef struct {
    logic [15:0] did;
    logic [19:0] pid;
    tlb_entry_t  entry;
    int unsigned cycle;
    bit          cleared;
    int unsigned cleared_cycle;
  } candidate_t;

  typedef struct {
    logic [7:0]  id;
    logic [47:0] addr;
    logic [7:0]  len;
    int unsigned seq;
    int unsigned due;
    int unsigned beat;
    bit          accepted;
  } dn_read_t;

  typedef struct {
    logic [7:0]  id;
    int unsigned seq;
    int unsigned due;
    logic [1:0]  resp;
    bit          accepted;
  } dn_write_t;

  typedef struct {
    int          did;
    tlb_entry_t  entry;
    int unsigned marker_cycle;
    int unsigned retire_cycle;
    int unsigned created;
  } version_t;

  typedef struct {
    page_mode_e  mode;
    bit          hold;
    int unsigned fail_first;
    bit          prefetch_fault;
    bit          read_only_for_reads;
    int unsigned latency;
  } page_cfg_t;

  // state
  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned txn_seq = 0;
  txn_t txns[int unsigned];
  int unsigned open_reads[256][$];
  int unsigned open_writes[256][$];
  int unsigned aw_order[$];
  int unsigned dn_w_order[$];
  int unsigned up_w_order[$];
  logic [127:0] w_data_seen[int unsigned][$];
  logic [15:0] w_strb_seen[int unsigned][$];
  xreq_rec_t outstanding[logic [3:0]];
  bit stalled_slot[logic [3:0]];
  tbu_req_t stalled_req[logic [3:0]];
  bit resumed_ok[logic [3:0]];
  xreq_rec_t answer_queue[$];
  tbu_rsp_t marker_queue[$];
  candidate_t candidates[$];
  version_t versions[string][$];
  page_cfg_t page_cfg[string];
  dn_read_t dn_reads[$];
  dn_write_t dn_writes[$];
  int unsigned dn_w_beats_for[int unsigned];
  int unsigned last_flip = 0;
  int unsigned flips = 0;
  bit r_forward_open = 0;
  int unsigned ar_first_valid = 0;
  bit ar_matched = 0;
  bit aw_matched = 0;
  int unsigned aw_first_valid = 0;
  bit ar_waiting = 0;
  int unsigned b_seq = 0;
  int unsigned stale_versions = 0;
  int unsigned hs_now[$];
  typedef int unsigned seq_list_t[$];
  seq_list_t perf_pipe[$];
  int unsigned fills_since_clear = 0;
  bit contexts_since_clear[int];
  int unsigned stat_xlate = 0;
  int unsigned stat_hit_exact = 0;
  int unsigned stat_hit_range = 0;
  int unsigned stat_hit_unresolved = 0;
  bit b_busy = 0;
  bit writable_seen[string];
  typedef struct {
    logic [35:0] user;
    logic [51:0] vpn;
    bit          is_write;
  } recent_t;
  recent_t recent[$];
  typedef struct {
    int unsigned seq;
    int unsigned cycle;
  } retired_t;
  retired_t retired[$];

  // stimulus state
  typedef struct {
    bit          is_write;
    logic [7:0]  id;
    logic [63:0] addr;
    logic [7:0]  len;
    logic [2:0]  prot;
    logic [35:0] user;
  } command_t;
  command_t ar_queue[$];
  command_t aw_queue[$];
  int unsigned w_pending[$];
  int unsigned w_beat = 0;

  // knobs
  int unsigned up_gap_pct = 30;
  int unsigned dn_ready_pct = 80;
  int unsigned dn_latency_max = 30;
  int unsigned up_ready_pct = 80;
  int unsigned req_ready_pct = 70;
  int unsigned answer_latency_max = 30;
  int unsigned stale_pct = 0;
  bit budget_mode = 0;

  // statistics
  int unsigned stat_issued = 0;
  int unsigned stat_local = 0;
  int unsigned stat_hinted = 0;
  int unsigned stat_hits = 0;
  int unsigned stat_requests = 0;
  int unsigned stat_prefetches = 0;
  int unsigned stat_stalls = 0;
  int unsigned stat_flips = 0;
  int unsigned stat_old_epoch_cycles = 0;
  int unsigned dn_open = 0;
  int unsigned max_dn_open = 0;

  task automatic fail(input string msg);
    errors++;
    $display("FAIL t=%0d %s", cycle, msg);
    $error("%s", msg);
  endtask

  function automatic int unsigned pick(int unsigned top);
    return $urandom_range(top);
  endfunction

  // contexts of the devices: kind, VMID, ASID and page size of their translations
  function automatic xlate_kind_e did_kind(int did);
    case (did)
      3: return KIND_S2;
      4: return KIND_NESTED;
      default: return KIND_S1;
    endcase
  endfunction

  function automatic int unsigned did_vmid(int did);
    return (did <= 2) ? 1 : did;
  endfunction

  function automatic int unsigned did_asid(int did);
    return (did == 3) ? 0 : did;
  endfunction

  function automatic page_size_e did_size(int did);
    return (did == 2) ? PAGE_2M : PAGE_4K;
  endfunction

  function automatic int unsigned size_shift(page_size_e size);
    case (size)
      PAGE_4K: return 0;
      PAGE_2M: return 9;
      PAGE_1G: return 18;
      default: return 27;
    endcase
  endfunction

  function automatic logic [51:0] vpn_of(logic [63:0] va);
    return va[63:12];
  endfunction

  function automatic string page_key(int did, logic [63:0] va);
    return $sformatf("%0d:%0h", did, vpn_of(va) >> size_shift(did_size(did)));
  endfunction

  function automatic string page_key_vpn(int did, logic [51:0] vpn);
    return $sformatf("%0d:%0h", did, vpn >> size_shift(did_size(did)));
  endfunction

  // the reference translation of a page, changed by remap
  function automatic tlb_entry_t fresh_entry(int did, logic [51:0] vpn, int unsigned version);
    tlb_entry_t e = '0;
    logic [31:0] h = (vpn >> size_shift(
        did_size(did)
    )) * 32'h9E37_79B1 + did * 32'h85EB_CA6B + version * 32'hC2B2_AE35;
    page_size_e size = did_size(did);
    logic [TAG_VPN_W-1:0] mask = ~((TAG_VPN_W'(1) << size_shift(size)) - 1);
    e.kind = did_kind(did);
    e.vmid = VMID_W'(did_vmid(did));
    e.asid = ASID_W'(did_asid(did));
    e.is_global = (did == 2) && vpn[9];
    e.size = size;
    e.s1_size = (did == 4) ? PAGE_2M : size;
    e.vpn = TAG_VPN_W'(vpn) & mask;
    e.ppn = PPN_W'({h[27:0], 8'h00} | 36'h1000) & PPN_W'(mask);
    e.perm = 4'b1111;
    e.dirty = 1;
    return e;
  endfunction

  function automatic version_t current_version(int did, logic [51:0] vpn);
    string key = page_key_vpn(did, vpn);
    if (!versions.exists(key)) begin
      version_t v;
      v.did = did;
      v.entry = fresh_entry(did, vpn, 0);
      v.marker_cycle = 0;
      v.retire_cycle = 0;
      v.created = 0;
      versions[key].push_back(v);
    end
    return versions[key][$];
  endfunction

  function automatic page_cfg_t cfg_of(int did, logic [51:0] vpn);
    string key = page_key_vpn(did, vpn);
    if (!page_cfg.exists(key)) begin
      page_cfg_t c;
      c.mode = PAGE_OK;
      c.hold = 0;
      c.fail_first = 0;
      c.prefetch_fault = 0;
      c.read_only_for_reads = 0;
      c.latency = 0;
      page_cfg[key] = c;
    end
    return page_cfg[key];
  endfunction

  function automatic logic [47:0] translate(tlb_entry_t e, logic [63:0] va);
    int unsigned shift = 12 + 9 * int'(e.size);
    logic [63:0] mask = (64'd1 << shift) - 1;
    return 48'(({16'h0, e.ppn, 12'h0} & ~mask) | (va & mask));
  endfunction

  function automatic bit pa_legal(txn_t t, logic [47:0] pa, int unsigned at);
    int did = int'(t.user[15:0]);
    string key = page_key(did, t.addr);
    void'(current_version(did, vpn_of(t.addr)));
    for (int i = 0; i < versions[key].size(); i++) begin
      version_t v = versions[key][i];
      bit current = (i == versions[key].size() - 1);
      if (translate(v.entry, t.addr) != pa) continue;
      if (current) return 1;
      if (v.marker_cycle != 0 && t.handshake > v.marker_cycle) continue;
      if (v.retire_cycle != 0 && at >= v.retire_cycle) continue;
      return 1;
    end
    return 0;
  endfunction

  // micro-TLB scope of a marker
  function automatic bit utlb_covers(inval_t iv, candidate_t c);
    tlb_entry_t e = c.entry;
    page_size_e s1_size = (e.kind == KIND_NESTED) ? e.s1_size : e.size;
    case (iv.scope)
      INV_VA:
      return (e.kind == KIND_S1 || e.kind == KIND_NESTED) && e.vmid == iv.vmid &&
          ((e.vpn >> size_shift(
          s1_size
      )) == (iv.vpn >> size_shift(
          s1_size
      ))) && (!iv.asid_valid || (!e.is_global && e.asid == iv.asid));
      INV_GPA:
      return e.vmid == iv.vmid && ((e.kind == KIND_S2 && (e.vpn >> size_shift(
          e.size
      )) == (iv.vpn >> size_shift(
          e.size
      ))) || e.kind == KIND_NESTED);
      INV_ASID:
      return (e.kind == KIND_S1 || e.kind == KIND_NESTED) && e.vmid == iv.vmid && !e.is_global &&
          e.asid == iv.asid;
      INV_VMID: return e.vmid == iv.vmid;
      INV_CTX: return c.did == iv.did && (!iv.pid_valid || c.pid == iv.pid);
      default: return 1;
    endcase
  endfunction

  function automatic bit perm_allows(tlb_entry_t e, bit write, bit exec);
    if (write) return e.perm.w && e.dirty;
    if (exec) return e.perm.x;
    return e.perm.r;
  endfunction

  function automatic bit live_candidate(txn_t t);
    foreach (candidates[i]) begin
      candidate_t c = candidates[i];
      // a marker in the handshake cycle itself may still let the lookup see the entry
      if ((c.cleared && c.cleared_cycle < t.handshake) || c.cycle >= t.handshake) continue;
      if (c.did != t.user[15:0] || c.pid != t.user[35:16]) continue;
      if ((c.entry.vpn >> size_shift(
              c.entry.size
          )) != (TAG_VPN_W'(vpn_of(
              t.addr
          )) >> size_shift(
              c.entry.size
          )))
        continue;
      if (!perm_allows(c.entry, t.is_write, !t.is_write && t.prot[2])) continue;
      return 1;
    end
    return 0;
  endfunction

  // a hit is certain only while no replacement can have taken the entry, with at most
  // UTLB_ENTRIES fills and two contexts since the last full clear, and from a fill two cycles old
  function automatic bit resident_candidate(txn_t t);
    if (fills_since_clear > UTLB_ENTRIES || contexts_since_clear.size() > 2) return 0;
    foreach (candidates[i]) begin
      candidate_t c = candidates[i];
      if ((c.cleared && c.cleared_cycle <= t.handshake) || c.cycle + 2 > t.handshake) continue;
      if (c.did != t.user[15:0] || c.pid != t.user[35:16]) continue;
      if ((c.entry.vpn >> size_shift(
              c.entry.size
          )) != (TAG_VPN_W'(vpn_of(
              t.addr
          )) >> size_shift(
              c.entry.size
          )))
        continue;
      if (!perm_allows(c.entry, t.is_write, !t.is_write && t.prot[2])) continue;
      return 1;
    end
    return 0;
  endfunction

  function automatic void mark_may_terminate(int did, logic [19:0] pid, logic [51:0] vpn,
                                             int unsigned limit_cycle, bit hint);
    foreach (txns[s]) begin
      if (txns[s].done || txns[s].issued) continue;
      if (txns[s].user[15:0] != did || txns[s].user[35:16] != pid) continue;
      if (vpn_of(txns[s].addr) != vpn || txns[s].handshake > limit_cycle) continue;
      txns[s].may_terminate = 1;
      if (hint) txns[s].may_hint = 1;
      else txns[s].may_plain = 1;
    end
  endfunction

  function automatic logic [127:0] read_data(logic [47:0] pa, int unsigned beat);
    return {pa, 16'(beat), 32'hDA7A_0000 ^ 32'(pa[31:0] * 7), 32'(beat * 32'h0101_0101)};
  endfunction

  // earlier transactions that were passed must be ones that end locally
  function automatic bit passes_only_condemned(int unsigned list[$], int unsigned seq);
    foreach (list[i]) begin
      if (list[i] == seq) return 1;
      if (!txns[list[i]].issued && !txns[list[i]].may_terminate) return 0;
    end
    return 1;
  endfunction

  // upstream master, downstream slave and central path stand-in
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      up.ar_valid <= 0;
      up.aw_valid <= 0;
      up.w_valid <= 0;
      up.r_ready <= 0;
      up.b_ready <= 0;
      dn.ar_ready <= 0;
      dn.aw_ready <= 0;
      dn.w_ready <= 0;
      dn.r_valid <= 0;
      dn.b_valid <= 0;
      xreq.req_ready <= 0;
      xreq.rsp_valid <= 0;
      xreq.rsp <= '0;
      r_forward_open = 0;
      b_busy = 0;
      ar_waiting = 0;
    end else begin
      // upstream address handshakes
      if (ctl.hold && (up.ar_valid && up.ar_ready || up.aw_valid && up.aw_ready) && cycle > 0)
        fail("address accepted while hold is set");
      hs_now.delete();
      if (up.ar_valid && up.ar_ready) begin
        automatic txn_t t = '{default: '0};
        t.is_write = 0;
        t.id = up.ar_id;
        t.addr = up.ar_addr;
        t.len = up.ar_len;
        t.prot = up.ar_prot;
        t.cache = up.ar_cache;
        t.qos = up.ar_qos;
        t.region = up.ar_region;
        t.user = up.ar_user;
        t.handshake = cycle;
        txn_seq++;
        txns[txn_seq] = t;
        open_reads[t.id].push_back(txn_seq);
        note_recent(t);
        hs_now.push_back(txn_seq);
      end
      if (up.aw_valid && up.aw_ready) begin
        automatic txn_t t = '{default: '0};
        t.is_write = 1;
        t.id = up.aw_id;
        t.addr = up.aw_addr;
        t.len = up.aw_len;
        t.prot = up.aw_prot;
        t.cache = up.aw_cache;
        t.qos = up.aw_qos;
        t.region = up.aw_region;
        t.user = up.aw_user;
        t.handshake = cycle;
        txn_seq++;
        txns[txn_seq] = t;
        open_writes[t.id].push_back(txn_seq);
        note_recent(t);
        aw_order.push_back(txn_seq);
        up_w_order.push_back(txn_seq);
        hs_now.push_back(txn_seq);
      end
      if (up.ar_valid && up.ar_ready) begin
        up.ar_valid <= 0;
        if (ar_queue.size() > 0) void'(ar_queue.pop_front());
      end
      if (up.aw_valid && up.aw_ready) begin
        up.aw_valid <= 0;
        if (aw_queue.size() > 0) begin
          void'(aw_queue.pop_front());
          w_pending.push_back(txn_seq);
        end
      end
      if (ctl.hold && up.ar_valid && !up.ar_ready && ar_waiting && !ctl.addr_pending)
        fail("addr_pending low with an address waiting under hold");
      ar_waiting = ctl.hold && up.ar_valid;

      // upstream W beats, in AW order
      if (up.w_valid && up.w_ready) begin
        automatic int unsigned s = up_w_order[0];
        w_data_seen[s].push_back(up.w_data);
        w_strb_seen[s].push_back(up.w_strb);
        txns[s].w_beats++;
        if (up.w_last != (txns[s].w_beats == txns[s].len + 1)) fail("test bench W beat count");
        if (up.w_last) void'(up_w_order.pop_front());
        up.w_valid <= 0;
        w_beat++;
        if (up.w_last) begin
          void'(w_pending.pop_front());
          w_beat = 0;
        end
      end

      // downstream addresses
      if (dn.ar_valid && !ar_first_valid) ar_first_valid = cycle;
      if (dn.aw_valid && !aw_first_valid) aw_first_valid = cycle;
      // a downstream address is matched when it is first offered, which is when the unit issued it
      if (dn.ar_valid && !ar_matched) begin
        automatic int k = -1;
        automatic int unsigned list[$] = open_reads[dn.ar_id];
        // equal fields can belong to reads of several pages: prefer the one the address translates
        for (int pass = 0; pass < 2 && k < 0; pass++) begin
          foreach (list[i]) begin
            if (k < 0 && !txns[list[i]].issued && !txns[list[i]].done && txns[list[i]].len == dn.ar_len &&
                txns[list[i]].user == dn.ar_user && txns[list[i]].addr[11:0] == dn.ar_addr[11:0] &&
                (pass == 1 || pa_legal(
                    txns[list[i]], dn.ar_addr, cycle
                )))
              k = int'(list[i]);
          end
        end
        if (k < 0) begin
          fail($sformatf("downstream AR id %h addr %h matches no waiting read", dn.ar_id, dn.ar_addr
               ));
        end else begin
          automatic dn_read_t r;
          if (!passes_only_condemned(list, k))
            fail($sformatf("read id %h issued ahead of an earlier read of its ID", dn.ar_id));
          if (!pa_legal(txns[k], dn.ar_addr, ar_first_valid))
            fail($sformatf("read %h issued to %h, not a legal translation", txns[k].addr, dn.ar_addr
                 ));
          if (dn.ar_prot != txns[k].prot || dn.ar_cache != txns[k].cache || dn.ar_qos != txns[k].qos ||
              dn.ar_region != txns[k].region || dn.ar_size != 3'd4 || dn.ar_burst != AXI_BURST_INCR ||
              dn.ar_lock != 0)
            fail("downstream AR pass-through fields differ");
          txns[k].issued = 1;
          dn_open++;
          if (dn_open > max_dn_open) max_dn_open = dn_open;
          if (dn_open > DS_OUTSTANDING)
            fail($sformatf("%0d transactions outstanding downstream, the limit is 32", dn_open));
          txns[k].issue_cycle = ar_first_valid;
          txns[k].pa = dn.ar_addr;
          stat_issued++;
          r.id = dn.ar_id;
          r.addr = dn.ar_addr;
          r.len = dn.ar_len;
          r.seq = k;
          r.due = 0;
          r.beat = 0;
          r.accepted = 0;
          dn_reads.push_back(r);
        end
        ar_matched = 1;
      end
      if (dn.ar_valid && dn.ar_ready) begin
        foreach (dn_reads[i]) begin
          if (!dn_reads[i].accepted) begin
            dn_reads[i].accepted = 1;
            dn_reads[i].due = cycle + $urandom_range(1, dn_latency_max);
            if (dn_reads[i].addr != dn.ar_addr)
              fail("downstream AR changed while waiting for ARREADY");
            break;
          end
        end
        ar_first_valid = 0;
        ar_matched = 0;
      end
      if (dn.aw_valid && !aw_matched) begin
        automatic int k = -1;
        for (int pass = 0; pass < 2 && k < 0; pass++) begin
          foreach (aw_order[i]) begin
            automatic int unsigned s = aw_order[i];
            if (k < 0 && !txns[s].issued && !txns[s].local_answer && txns[s].len == dn.aw_len &&
                txns[s].id == dn.aw_id && txns[s].user == dn.aw_user && txns[s].addr[11:0] == dn.aw_addr[11:0] &&
                (pass == 1 || pa_legal(
                    txns[s], dn.aw_addr, cycle
                )))
              k = int'(s);
          end
        end
        if (k < 0) begin
          fail($sformatf(
               "downstream AW id %h addr %h matches no waiting write", dn.aw_id, dn.aw_addr));
        end else begin
          automatic dn_write_t w;
          if (!passes_only_condemned(aw_order, k))
            fail("write issued ahead of an earlier write in AW order");
          if (!writable_seen.exists(page_key(int'(txns[k].user[15:0]), txns[k].addr)))
            fail($sformatf("write %h issued with no translation that allows a write", txns[k].addr
                 ));
          if (!pa_legal(txns[k], dn.aw_addr, aw_first_valid))
            fail($sformatf(
                 "write %h issued to %h, not a legal translation", txns[k].addr, dn.aw_addr));
          if (dn.aw_prot != txns[k].prot || dn.aw_cache != txns[k].cache || dn.aw_qos != txns[k].qos ||
              dn.aw_region != txns[k].region || dn.aw_size != 3'd4 || dn.aw_burst != AXI_BURST_INCR)
            fail("downstream AW pass-through fields differ");
          txns[k].issued = 1;
          dn_open++;
          if (dn_open > max_dn_open) max_dn_open = dn_open;
          if (dn_open > DS_OUTSTANDING)
            fail($sformatf("%0d transactions outstanding downstream, the limit is 32", dn_open));
          txns[k].issue_cycle = aw_first_valid;
          txns[k].pa = dn.aw_addr;
          stat_issued++;
          dn_w_order.push_back(k);
          dn_w_beats_for[k] = 0;
          w.id = dn.aw_id;
          w.seq = k;
          w.due = 0;
          w.resp = ($urandom_range(19) == 0) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
          w.accepted = 0;
          dn_writes.push_back(w);
        end
        aw_matched = 1;
      end
      if (dn.aw_valid && dn.aw_ready) begin
        foreach (dn_writes[i]) begin
          if (!dn_writes[i].accepted) begin
            dn_writes[i].accepted = 1;
            break;
          end
        end
        aw_first_valid = 0;
        aw_matched = 0;
      end

      // event counts, after the downstream match that names the hits of one cycle
      perf_pipe.push_back(hs_now);
      if (perf_pipe.size() > PERF_DELAY) check_perf_counts(perf_pipe.pop_front());

      // downstream W beats follow downstream AW order with the upstream payload
      if (dn.w_valid && dn.w_ready) begin
        if (dn_w_order.size() == 0) begin
          fail("downstream W beat before its AW");
        end else begin
          automatic int unsigned s = dn_w_order[0];
          automatic int unsigned b = dn_w_beats_for[s];
          if (b >= w_data_seen[s].size()) fail("downstream W beat that upstream has not sent");
          else if (dn.w_data != w_data_seen[s][b] || dn.w_strb != w_strb_seen[s][b] ||
                   dn.w_last != (b == txns[s].len))
            fail($sformatf("downstream W beat %0d of write %h differs", b, txns[s].addr));
          dn_w_beats_for[s] = b + 1;
          if (dn.w_last) begin
            void'(dn_w_order.pop_front());
            foreach (dn_writes[i])
            if (dn_writes[i].seq == s) dn_writes[i].due = cycle + $urandom_range(1, dn_latency_max);
          end
        end
      end

      // downstream responses
      if (dn.r_valid && dn.r_ready) begin
        dn_reads[0].beat++;
        if (dn.r_last) begin
          txns[dn_reads[0].seq].dn_done = 1;
          dn_open--;
          txns[dn_reads[0].seq].dn_done_cycle = cycle;
          void'(dn_reads.pop_front());
        end
        dn.r_valid <= 0;
      end
      if (dn.b_valid && dn.b_ready) begin
        txns[b_seq].dn_done = 1;
        dn_open--;
        txns[b_seq].dn_done_cycle = cycle;
        txns[b_seq].dn_resp = dn_writes[0].resp;
        void'(dn_writes.pop_front());
        dn.b_valid <= 0;
        b_busy = 0;
      end
      if (!dn.r_valid || dn.r_ready) begin
        dn.r_valid <= 0;
        // bursts go out whole and in issue order
        if (dn_reads.size() > 0 && dn_reads[0].accepted && dn_reads[0].due <= cycle &&
            $urandom_range(
                9
            ) < 8) begin
          dn.r_valid <= 1;
          dn.r_id <= dn_reads[0].id;
          dn.r_data <= read_data(dn_reads[0].addr, dn_reads[0].beat);
          dn.r_resp <= (dn_reads[0].addr[8:4] == 5'h1f) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
          dn.r_last <= dn_reads[0].beat == dn_reads[0].len;
        end
      end
      if (!b_busy && dn_writes.size() > 0 && dn_writes[0].accepted && dn_writes[0].due != 0 &&
          dn_writes[0].due <= cycle) begin
        dn.b_valid <= 1;
        dn.b_id <= dn_writes[0].id;
        dn.b_resp <= dn_writes[0].resp;
        b_seq  = dn_writes[0].seq;
        b_busy = 1;
      end
      dn.ar_ready <= ($urandom_range(99) < dn_ready_pct);
      dn.aw_ready <= ($urandom_range(99) < dn_ready_pct);
      dn.w_ready  <= ($urandom_range(99) < dn_ready_pct);

      // upstream responses
      if (up.r_valid && up.r_ready) check_r_beat();
      if (up.b_valid && up.b_ready) check_b();
      up.r_ready <= ($urandom_range(99) < up_ready_pct);
      up.b_ready <= ($urandom_range(99) < up_ready_pct);

      // translation requests
      if (xreq.req_valid && xreq.req_ready) take_request();
      xreq.req_ready <= budget_mode || ($urandom_range(99) < req_ready_pct);

      // answers and markers, one a cycle, never refused
      xreq.rsp_valid <= 0;
      if (xreq.rsp_valid) note_response(xreq.rsp);
      if (marker_queue.size() > 0) begin
        xreq.rsp_valid <= 1;
        xreq.rsp <= marker_queue.pop_front();
      end else begin
        foreach (answer_queue[i]) begin
          if (!answer_queue[i].held && answer_queue[i].due <= cycle) begin
            xreq.rsp_valid <= 1;
            xreq.rsp <= build_answer(answer_queue[i]);
            answer_queue.delete(i);
            break;
          end
        end
      end

      // epoch accounting against the model
      check_epochs();

      // stimulus: addresses and write data
      if (!up.ar_valid && ar_queue.size() > 0 && $urandom_range(99) >= up_gap_pct) begin
        automatic command_t c = ar_queue[0];
        up.ar_valid <= 1;
        up.ar_id <= c.id;
        up.ar_addr <= c.addr;
        up.ar_len <= c.len;
        up.ar_size <= 3'd4;
        up.ar_burst <= AXI_BURST_INCR;
        up.ar_lock <= 0;
        up.ar_cache <= 4'h3;
        up.ar_prot <= c.prot;
        up.ar_qos <= c.id[3:0];
        up.ar_region <= 4'h0;
        up.ar_user <= c.user;
      end
      if (!up.aw_valid && aw_queue.size() > 0 && $urandom_range(99) >= up_gap_pct) begin
        automatic command_t c = aw_queue[0];
        up.aw_valid <= 1;
        up.aw_id <= c.id;
        up.aw_addr <= c.addr;
        up.aw_len <= c.len;
        up.aw_size <= 3'd4;
        up.aw_burst <= AXI_BURST_INCR;
        up.aw_lock <= 0;
        up.aw_cache <= 4'h3;
        up.aw_prot <= c.prot;
        up.aw_qos <= c.id[3:0];
        up.aw_region <= 4'h1;
        up.aw_user <= c.user;
        up.aw_atop <= 0;
      end
      if ((!up.w_valid || up.w_ready) && w_pending.size() > 0 && $urandom_range(
              99
          ) >= up_gap_pct) begin
        automatic int unsigned s = w_pending[0];
        automatic int unsigned b = w_beat;
        up.w_valid <= 1;
        up.w_data  <= {txns[s].addr, 32'(b), 32'(s)};
        up.w_strb  <= 16'hffff ^ 16'(b);
        up.w_last  <= (b == txns[s].len);
      end
    end
  end

  // XLATE exact, UTLB_HIT exact where every hit and miss is known, else within its bounds
  task automatic check_perf_counts(seq_list_t seqs);
    int unsigned least = 0;
    int unsigned most = 0;
    int unsigned hits = ctl.perf_utlb_hit_count;
    bit hit_now[$];
    bit must[$];
    bit live[$];
    stat_xlate += seqs.size();
    if (ctl.perf_xlate_count != seqs.size())
      fail($sformatf("XLATE count %0d for %0d address handshakes", ctl.perf_xlate_count, seqs.size()
           ));

    // issued one cycle after the handshake or resident is a hit, no live translation a miss
    foreach (seqs[i]) begin
      txn_t t = txns[seqs[i]];
      hit_now.push_back(t.issued && t.issue_cycle == t.handshake + 1);
      must.push_back(hit_now[i] || resident_candidate(t));
      live.push_back(live_candidate(t));
      if (hit_now[i] && !live[i])
        fail($sformatf("%s %h issued one cycle after its handshake with no live translation",
                       t.is_write ? "write" : "read", t.addr));
      if (must[i]) least++;
      if (must[i] || live[i]) most++;
    end
    if (seqs.size() > 0 && least == most) stat_hit_exact++;
    else if (least != most) stat_hit_range++;
    if (hits < least || hits > most) begin
      fail($sformatf("UTLB_HIT count %0d for %0d handshakes, %0d to %0d expected", hits,
                     seqs.size(), least, most));
      return;
    end
    stat_hits += hits;

    // name the hits where the count leaves one choice
    if (hits == most) begin
      foreach (seqs[i]) if (must[i] || live[i]) txns[seqs[i]].utlb_hit = 1;
    end else if (hits == least) begin
      foreach (seqs[i]) if (must[i]) txns[seqs[i]].utlb_hit = 1;
    end else begin
      stat_hit_unresolved++;
    end
  endtask

  function automatic void note_recent(txn_t t);
    recent_t r;
    r.user = t.user;
    r.vpn = vpn_of(t.addr);
    r.is_write = t.is_write;
    recent.push_back(r);
    if (recent.size() > 256) void'(recent.pop_front());
  endfunction

  function automatic void retire(int unsigned seq);
    retired_t r;
    r.seq   = seq;
    r.cycle = cycle;
    retired.push_back(r);
    while (retired.size() > 0 && retired[0].cycle + 2000 < cycle) begin
      txns.delete(retired[0].seq);
      w_data_seen.delete(retired[0].seq);
      w_strb_seen.delete(retired[0].seq);
      void'(retired.pop_front());
    end
  endfunction

  // upstream R: per ID in order, forwarded beats unchanged, local bursts between forwarded ones
  task automatic check_r_beat();
    int unsigned s;
    txn_t t;
    if (open_reads[up.r_id].size() == 0) begin
      fail($sformatf("R beat for id %h with no open read", up.r_id));
      return;
    end
    s = open_reads[up.r_id][0];
    t = txns[s];
    if (t.issued) begin
      if (up.r_data != read_data(t.pa, t.beats))
        fail($sformatf("R data of read %h beat %0d", t.addr, t.beats));
      if (up.r_resp != ((t.pa[8:4] == 5'h1f) ? AXI_RESP_SLVERR : AXI_RESP_OKAY))
        fail("R resp not passed through");
      if (up.r_user !== 1'b0) fail("forwarded R beat with RUSER set");
      r_forward_open = !up.r_last;
    end else begin
      if (r_forward_open) fail("local error beat inside a forwarded burst");
      if (!t.may_terminate)
        fail($sformatf("read %h answered locally without a terminating answer", t.addr));
      if (up.r_resp != AXI_RESP_SLVERR || up.r_data != 0)
        fail("local read beat is not SLVERR with zero data");
      if (t.beats == 0) begin
        if (up.r_user === 1'b1 ? !t.may_hint : !t.may_plain)
          fail($sformatf("read %h local burst RUSER %b, against its answers", t.addr, up.r_user));
        txns[s].local_hint = up.r_user;
      end else if (up.r_user !== t.local_hint) begin
        fail($sformatf("read %h RUSER changed on beat %0d of its local burst", t.addr, t.beats));
      end
      if (up.r_user === 1'b1 && up.r_last) stat_hinted++;
      txns[s].local_answer = 1;
    end
    if (up.r_last != (t.beats == t.len))
      fail($sformatf("RLAST on beat %0d of %0d", t.beats, t.len + 1));
    txns[s].beats++;
    if (up.r_last) begin
      txns[s].done = 1;
      retire(s);
      void'(open_reads[up.r_id].pop_front());
      if (t.issued) begin
        if (!txns[s].dn_done) fail("upstream RLAST before the downstream one");
      end else begin
        stat_local++;
      end
    end
  endtask

  task automatic check_b();
    int unsigned s;
    txn_t t;
    if (open_writes[up.b_id].size() == 0) begin
      fail($sformatf("B for id %h with no open write", up.b_id));
      return;
    end
    s = open_writes[up.b_id][0];
    t = txns[s];
    if (t.issued) begin
      if (!t.dn_done) fail($sformatf("B of write %h before its downstream B", t.addr));
      else if (up.b_resp != t.dn_resp) fail("B resp not passed through");
      if (up.b_user !== 1'b0) fail("forwarded B with BUSER set");
    end else begin
      if (!t.may_terminate)
        fail($sformatf("write %h answered locally without a terminating answer", t.addr));
      if (up.b_resp != AXI_RESP_SLVERR) fail("local B is not SLVERR");
      if (up.b_user === 1'b1 ? !t.may_hint : !t.may_plain)
        fail($sformatf("write %h local B BUSER %b, against its answers", t.addr, up.b_user));
      if (up.b_user === 1'b1) stat_hinted++;
      if (t.w_beats != t.len + 1) fail("local B before every W beat was taken");
      txns[s].local_answer = 1;
      stat_local++;
    end
    txns[s].done = 1;
    retire(s);
    void'(open_writes[up.b_id].pop_front());
    foreach (aw_order[i]) begin
      if (aw_order[i] == s) begin
        aw_order.delete(i);
        break;
      end
    end
  endtask

  task automatic take_request();
    tbu_req_t r = xreq.req;
    xreq_rec_t rec;
    page_cfg_t c;
    bit known = 0;
    stat_requests++;
    if (r.prefetch) stat_prefetches++;
    if (outstanding.exists(r.slot) || (stalled_slot.exists(r.slot) && !resumed_ok.exists(r.slot)))
      fail($sformatf("request on slot %0d, which is busy", r.slot));
    // a demand request names a waiting transaction, a prefetch a page one or two ahead of one
    foreach (txns[s]) begin
      if (txns[s].done || txns[s].user[15:0] != r.did || txns[s].user[35:16] != r.pid) continue;
      if (!r.prefetch && vpn_of(
              txns[s].addr
          ) == r.vpn && txns[s].is_write == r.access.write && r.access.priv == txns[s].prot[0] &&
              r.access.exec == (!txns[s].is_write && txns[s].prot[2]))
        known = 1;
    end
    if (r.prefetch) begin
      foreach (recent[i])
      if (recent[i].user == {r.pid, r.did} && recent[i].is_write == r.access.write &&
            (r.vpn == recent[i].vpn + 1 || r.vpn == recent[i].vpn + 2))
        known = 1;
    end
    // a miss must wait on a request already pending for its page; only a transaction that
    // arrived before that request went out may ask again
    foreach (outstanding[k]) begin
      bit owner = 0;
      if (r.prefetch || resumed_ok.exists(r.slot)) continue;
      if (outstanding[k].req.did != r.did || outstanding[k].req.pid != r.pid || outstanding[k].req.vpn != r.vpn)
        continue;
      foreach (txns[s])
      if (!txns[s].done && !txns[s].issued && txns[s].user == {r.pid, r.did} && vpn_of(
              txns[s].addr
          ) == r.vpn && txns[s].handshake <= outstanding[k].cycle + 1)
        owner = 1;
      if (!owner)
        fail($sformatf("second request for vpn %h while slot %0d asks for the same page", r.vpn, k
             ));
    end
    if (!known)
      fail($sformatf("request for vpn %h (prefetch %0d) matches no transaction", r.vpn, r.prefetch
           ));
    c = cfg_of(int'(r.did), r.vpn);
    rec.slot = r.slot;
    rec.req = r;
    rec.cycle = cycle;
    rec.held = c.hold;
    if (budget_mode) rec.due = cycle + 3;
    else if (c.latency != 0) rec.due = cycle + c.latency;
    else rec.due = cycle + $urandom_range(2, answer_latency_max);
    outstanding[r.slot] = rec;
    if (resumed_ok.exists(r.slot)) begin
      stalled_slot.delete(r.slot);
      stalled_req.delete(r.slot);
    end
    answer_queue.push_back(rec);
  endtask

  function automatic tbu_rsp_t build_answer(xreq_rec_t rec);
    tbu_rsp_t a = '0;
    string key = page_key_vpn(int'(rec.req.did), rec.req.vpn);
    page_cfg_t c = cfg_of(int'(rec.req.did), rec.req.vpn);
    version_t v = current_version(int'(rec.req.did), rec.req.vpn);
    a.kind  = TRSP_XLATE;
    a.slot  = rec.slot;
    a.stale = ($urandom_range(99) < stale_pct);
    a.entry = v.entry;
    if (c.read_only_for_reads && !rec.req.access.write) a.entry.dirty = 0;
    // a stale answer carries a frame of its own, legal only for transactions already waiting
    if (a.stale) begin
      version_t sv;
      stale_versions++;
      sv.did = int'(rec.req.did);
      sv.entry = fresh_entry(int'(rec.req.did), rec.req.vpn, 5000 + stale_versions);
      sv.marker_cycle = cycle + 1;
      sv.retire_cycle = 0;
      sv.created = cycle;
      versions[key].insert(versions[key].size() - 1, sv);
      a.entry.ppn = sv.entry.ppn;
    end
    // a prefetch of a page-request page is answered with that status too, which the router never
    // does, so that the unit is seen to drop it as a prefetch fault
    if (rec.req.prefetch) begin
      if (c.mode == PAGE_PRQ) a.status = TBU_PAGE_REQ;
      else a.status = (c.mode != PAGE_OK || c.prefetch_fault) ? TBU_TERMINATE : TBU_OK;
    end else if (c.fail_first > 0) begin
      a.status = TBU_TERMINATE;
      page_cfg[key].fail_first--;
    end else if (c.mode == PAGE_TERM) begin
      a.status = TBU_TERMINATE;
    end else if (c.mode == PAGE_PRQ) begin
      a.status = TBU_PAGE_REQ;
    end else if (c.mode == PAGE_STALL && !resumed_ok.exists(rec.slot)) begin
      a.status = TBU_STALL;
    end else begin
      a.status = TBU_OK;
    end
    return a;
  endfunction

  // bookkeeping when an answer or marker reaches the unit
  function automatic void note_response(tbu_rsp_t a);
    case (a.kind)
      TRSP_XLATE: begin
        xreq_rec_t rec;
        if (!outstanding.exists(a.slot)) return;
        rec = outstanding[a.slot];
        outstanding.delete(a.slot);
        resumed_ok.delete(a.slot);
        if (a.status == TBU_OK && a.entry.perm.w && a.entry.dirty)
          writable_seen[page_key_vpn(int'(rec.req.did), rec.req.vpn)] = 1;
        if (a.status == TBU_OK && !a.stale) begin
          candidate_t c;
          c.did = rec.req.did;
          c.pid = rec.req.pid;
          c.entry = a.entry;
          c.cycle = cycle;
          c.cleared = 0;
          c.cleared_cycle = 0;
          candidates.push_back(c);
          fills_since_clear++;
          contexts_since_clear[int'(c.did)] = 1;
        end
        if ((a.status == TBU_TERMINATE || a.status == TBU_PAGE_REQ) && !rec.req.prefetch)
          mark_may_terminate(int'(rec.req.did), rec.req.pid, rec.req.vpn, cycle,
                             a.status == TBU_PAGE_REQ);
        if (a.status == TBU_STALL) begin
          stalled_slot[a.slot] = 1;
          stalled_req[a.slot]  = rec.req;
          stat_stalls++;
        end
      end
      TRSP_INVAL: begin
        if (a.inval.scope == INV_ALL) begin
          fills_since_clear = 0;
          contexts_since_clear.delete();
        end
        foreach (candidates[i]) begin
          if (!candidates[i].cleared && utlb_covers(a.inval, candidates[i])) begin
            candidates[i].cleared = 1;
            candidates[i].cleared_cycle = cycle;
          end
        end
        foreach (versions[k]) begin
          for (int i = 0; i < versions[k].size() - 1; i++) begin
            candidate_t v;
            v.did   = DID_W'(versions[k][i].did);
            v.pid   = PID_W'(versions[k][i].did * 16 + 1);
            v.entry = versions[k][i].entry;
            if (versions[k][i].marker_cycle == 0 && utlb_covers(a.inval, v))
              versions[k][i].marker_cycle = cycle;
          end
        end
      end
      TRSP_FLIP: begin
        last_flip = cycle;
        flips++;
        stat_flips++;
      end
      default: begin
        if (stalled_slot.exists(a.slot)) begin
          if (a.resume_retry) begin
            resumed_ok[a.slot] = 1;
          end else begin
            tbu_req_t r = stalled_req[a.slot];
            mark_may_terminate(int'(r.did), r.pid, r.vpn, cycle, 1'b0);
            stalled_slot.delete(a.slot);
            stalled_req.delete(a.slot);
          end
        end
      end
    endcase
  endfunction

  // old epoch: bound before the last flip; the flip cycle and the next are left open
  task automatic check_epochs();
    bit old_open = 0;
    bit recent_open = 0;
    if (flips == 0) return;
    foreach (txns[s]) begin
      if (!txns[s].issued) continue;
      if (txns[s].issue_cycle < last_flip && !txns[s].dn_done) old_open = 1;
      if (txns[s].issue_cycle <= last_flip + 2 &&
          (!txns[s].dn_done || txns[s].dn_done_cycle + 4 > cycle))
        recent_open = 1;
    end
    if (cycle >= last_flip + 2 && old_open) stat_old_epoch_cycles++;
    if (cycle >= last_flip + 2 && ctl.prev_epoch_empty && old_open)
      fail("prev_epoch_empty set while a transaction of the old epoch is outstanding");
    if (cycle >= last_flip + 4 && !ctl.prev_epoch_empty && !recent_open && !ar_pending_bind())
      fail("prev_epoch_empty low with no transaction of the old epoch left");
  endtask

  // an entry chosen into the issue stage in the flip cycle is bound to the old epoch and presented
  // two cycles later
  function automatic bit ar_pending_bind();
    return (dn.ar_valid && ar_first_valid != 0 && ar_first_valid <= last_flip + 2) ||
        (dn.aw_valid && aw_first_valid != 0 && aw_first_valid <= last_flip + 2);
  endfunction

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      fail("watchdog: the test did not finish");
      $finish;
    end
  end

  // stimulus helpers
  task automatic tick(int n = 1);
    repeat (n) @(posedge clk);
  endtask

  function automatic logic [63:0] make_va(logic [51:0] vpn, int len);
    int unsigned room = 256 - (len + 1);
    return {vpn, 12'(($urandom_range(room)) * 16)};
  endfunction

  function automatic command_t make_cmd(bit write, int id, int did, logic [51:0] vpn, int len = -1,
                                        bit exec = 0);
    command_t c;
    int l = (len < 0) ? $urandom_range(7) : len;
    c.is_write = write;
    c.id = 8'(id);
    c.len = 8'(l);
    c.addr = make_va(vpn, l);
    c.prot = {!write && exec, 1'b0, 1'b0};
    c.user = {20'(did * 16 + 1), 16'(did)};
    return c;
  endfunction

  task automatic issue(command_t c);
    if (c.is_write) aw_queue.push_back(c);
    else ar_queue.push_back(c);
  endtask

  function automatic int unsigned open_count();
    int unsigned n = 0;
    foreach (txns[s]) if (!txns[s].done) n++;
    return n;
  endfunction

  // A prefetch can leave a few cycles after the last answer, so the drain is waited for again
  // when one was sent meanwhile.
  task automatic wait_idle(string name, int unsigned limit = 40000);
    int unsigned guard = 0;
    do begin
      while ((ar_queue.size() || aw_queue.size() || up.ar_valid || up.aw_valid || open_count() ||
              answer_queue.size() || marker_queue.size()) && guard < limit) begin
        tick();
        guard++;
      end
      tick(6);
    end while (answer_queue.size() && guard < limit);
    if (guard >= limit) fail($sformatf("%s: traffic did not drain", name));
    if (!ctl.idle) fail($sformatf("%s: unit not idle after the traffic drained", name));
  endtask

  function automatic void set_cfg(int did, logic [51:0] vpn, page_cfg_t c);
    page_cfg[page_key_vpn(did, vpn)] = c;
  endfunction

  function automatic page_cfg_t ok_cfg();
    page_cfg_t c;
    c.mode = PAGE_OK;
    c.hold = 0;
    c.fail_first = 0;
    c.prefetch_fault = 0;
    c.read_only_for_reads = 0;
    c.latency = 0;
    return c;
  endfunction

  task automatic release_page(int did, logic [51:0] vpn);
    foreach (answer_queue[i])
      if (answer_queue[i].req.did == did && (answer_queue[i].req.vpn >> size_shift(
              did_size(did)
          )) == (vpn >> size_shift(
              did_size(did)
          )))
        answer_queue[i].held = 0;
    page_cfg[page_key_vpn(did, vpn)].hold = 0;
  endtask

  task automatic send_marker(tbu_rsp_t m);
    marker_queue.push_back(m);
    while (marker_queue.size() > 0) tick();
    tick();
  endtask

  function automatic tbu_rsp_t inval_marker(inval_scope_e scope, int did, logic [51:0] vpn,
                                            bit asid_valid = 0);
    tbu_rsp_t m = '0;
    m.kind = TRSP_INVAL;
    m.inval.scope = scope;
    m.inval.vmid = VMID_W'(did_vmid(did));
    m.inval.asid = ASID_W'(did_asid(did));
    m.inval.asid_valid = asid_valid;
    m.inval.did = DID_W'(did);
    m.inval.pid = PID_W'(did * 16 + 1);
    m.inval.vpn = TAG_VPN_W'(vpn);
    return m;
  endfunction

  // SYNC as the command queue runs it: marker, flip, then wait for the old epoch to drain
  task automatic sync_after_remap(int did, logic [51:0] vpn, int flip_count = 1);
    tbu_rsp_t m = '0;
    int unsigned guard = 0;
    string key = page_key_vpn(did, vpn);
    int unsigned started = cycle;
    send_marker(inval_marker((did_kind(did) == KIND_S2) ? INV_GPA : INV_VA, did, vpn));
    for (int f = 0; f < flip_count; f++) begin
      m.kind = TRSP_FLIP;
      send_marker(m);
      tick(2);
      while (!ctl.prev_epoch_empty && guard < 20000) begin
        tick();
        guard++;
      end
    end
    if (guard >= 20000) fail("prev_epoch_empty never set after a flip");
    // the SYNC completes here, so the old translation retires
    for (int i = 0; i < versions[key].size() - 1; i++)
      if (versions[key][i].retire_cycle == 0 && versions[key][i].created < started)
        versions[key][i].retire_cycle = cycle;
  endtask

  task automatic remap(int did, logic [51:0] vpn);
    version_t v = current_version(did, vpn);
    string key = page_key_vpn(did, vpn);
    v.did = did;
    v.entry = fresh_entry(did, vpn, versions[key].size());
    v.marker_cycle = 0;
    v.retire_cycle = 0;
    v.created = cycle;
    versions[key].push_back(v);
  endtask

  // directed parts
  task automatic test_latency();
    int unsigned seq;
    int unsigned req_cycle;
    int unsigned rsp_cycle;
    int unsigned dn_cycle;
    dn_ready_pct = 100;
    up_gap_pct   = 0;
    budget_mode  = 1;
    // router answer in the contract's budget
    issue(make_cmd(0, 1, 1, 52'h100, 0));
    seq = txn_seq + 1;
    req_cycle = 0;
    rsp_cycle = 0;
    dn_cycle = 0;
    for (int n = 0; n < 40; n++) begin
      tick();
      if (xreq.req_valid && req_cycle == 0) req_cycle = cycle;
      if (xreq.rsp_valid && rsp_cycle == 0) rsp_cycle = cycle;
      if (dn.ar_valid && dn_cycle == 0) dn_cycle = cycle;
    end
    if (!txns.exists(seq)) fail("latency: read not accepted");
    else begin
      if (req_cycle != txns[seq].handshake + 2)
        fail($sformatf(
             "request raised %0d cycles after the handshake, 2 expected",
             req_cycle - txns[seq].handshake
             ));
      if (dn_cycle != rsp_cycle + 1)
        fail($sformatf(
             "ARVALID %0d cycles after the router answer, 1 expected", dn_cycle - rsp_cycle));
      if (dn_cycle > txns[seq].handshake + 7)
        fail($sformatf(
             "main-TLB hit took %0d cycles, the budget is 7", dn_cycle - txns[seq].handshake));
      $display("TBU: main-TLB hit in %0d cycles, budget 7, limit 10",
               dn_cycle - txns[seq].handshake);
    end
    wait_idle("latency");

    // micro-TLB hit: one cycle, also for another page of a superpage
    for (int n = 0; n < 2; n++) begin
      command_t c = make_cmd(0, 2, n == 0 ? 1 : 2, n == 0 ? 52'h100 : 52'h40203, 0);
      if (n == 1) begin
        issue(make_cmd(0, 2, 2, 52'h40201, 0));
        wait_idle("latency");
      end
      issue(c);
      seq = txn_seq + 1;
      dn_cycle = 0;
      for (int k = 0; k < 12; k++) begin
        tick();
        if (dn.ar_valid && dn_cycle == 0) dn_cycle = cycle;
      end
      if (!txns.exists(seq) || !txns[seq].utlb_hit)
        fail($sformatf("latency: no micro-TLB hit (case %0d)", n));
      else if (dn_cycle != txns[seq].handshake + 1)
        fail($sformatf("micro-TLB hit took %0d cycles, 1 expected", dn_cycle - txns[seq].handshake
             ));
      wait_idle("latency");
    end

    // hit under miss for another ID, and a same-ID read kept behind
    begin
      page_cfg_t   c = ok_cfg();
      int unsigned hit_seq;
      c.hold = 1;
      set_cfg(1, 52'h200, c);
      issue(make_cmd(0, 3, 1, 52'h200, 0));
      tick(4);
      issue(make_cmd(0, 4, 1, 52'h100, 0));
      hit_seq = txn_seq + 1;
      issue(make_cmd(0, 3, 1, 52'h100, 0));
      tick(30);
      if (!txns.exists(hit_seq) || !txns[hit_seq].issued)
        fail("hit under a miss of another ID was not issued");
      else if (txns[hit_seq].issue_cycle != txns[hit_seq].handshake + 1)
        fail("hit under a miss took more than one cycle");
      if (txns.exists(hit_seq + 1) && txns[hit_seq+1].issued)
        fail("read passed an earlier read of its ID");
      release_page(1, 52'h200);
      wait_idle("hit under miss");
    end

    // writes keep AW order whatever their IDs
    begin
      page_cfg_t c = ok_cfg();
      c.hold = 1;
      set_cfg(1, 52'h300, c);
      issue(make_cmd(1, 5, 1, 52'h300, 1));
      issue(make_cmd(1, 6, 1, 52'h100, 1));
      tick(40);
      if (txns.exists(txn_seq) && txns[txn_seq].issued)
        fail("write passed an earlier write in AW order");
      release_page(1, 52'h300);
      wait_idle("AW order");
    end
    budget_mode  = 0;
    dn_ready_pct = 80;
    up_gap_pct   = 30;
  endtask

  task automatic test_local_errors();
    page_cfg_t c = ok_cfg();
    c.mode = PAGE_TERM;
    set_cfg(1, 52'h400, c);
    // a terminated read behind a slow one of its ID, a terminated write with its beats
    dn_latency_max = 80;
    issue(make_cmd(0, 7, 1, 52'h100, 7));
    issue(make_cmd(0, 7, 1, 52'h400, 5));
    issue(make_cmd(0, 7, 1, 52'h101, 2));
    issue(make_cmd(1, 8, 1, 52'h400, 3));
    issue(make_cmd(1, 9, 1, 52'h102, 2));
    wait_idle("local errors");
    dn_latency_max = 30;
    if (stat_local < 2) fail("terminated transactions got no local response");
  endtask

  // page faults answered with the page-request status end in local errors with the hint
  task automatic test_page_requests();
    page_cfg_t   c = ok_cfg();
    int unsigned hinted_before = stat_hinted;
    int unsigned owner;
    c.mode = PAGE_PRQ;
    set_cfg(1, 52'hC00, c);
    set_cfg(2, 52'hC01, c);
    c.mode = PAGE_TERM;
    set_cfg(1, 52'hC02, c);

    // bursts of several beats, a plain fault between hinted ones, and same-ID traffic behind
    dn_latency_max = 80;
    issue(make_cmd(0, 24, 1, 52'h100, 7));
    issue(make_cmd(0, 24, 1, 52'hC00, 5));
    issue(make_cmd(0, 24, 1, 52'hC02, 3));
    issue(make_cmd(0, 24, 2, 52'hC01, 2));
    issue(make_cmd(0, 24, 1, 52'h101, 2));
    issue(make_cmd(1, 25, 1, 52'hC00, 3));
    issue(make_cmd(1, 25, 1, 52'hC02, 0));
    issue(make_cmd(1, 25, 2, 52'hC01, 1));
    issue(make_cmd(1, 25, 1, 52'h102, 2));
    wait_idle("page requests");
    dn_latency_max = 30;
    if (stat_hinted - hinted_before != 4)
      fail($sformatf(
           "page requests: %0d hinted local responses, expected 4", stat_hinted - hinted_before));

    // a read waiting on the entry of a read whose answer is a plain fault gets its own page
    // request answer, and only it carries the hint
    c = ok_cfg();
    c.mode = PAGE_PRQ;
    c.hold = 1;
    c.fail_first = 1;
    set_cfg(1, 52'hC03, c);
    issue(make_cmd(0, 26, 1, 52'hC03, 1));
    tick(6);
    owner = txn_seq;
    issue(make_cmd(0, 27, 1, 52'hC03, 3));
    tick(20);
    release_page(1, 52'hC03);
    wait_idle("page request behind a shared entry");
    if (txn_seq != owner + 1) begin
      fail("page request behind a shared entry: unexpected handshakes");
    end else begin
      if (txns[owner].issued || txns[owner].local_hint)
        fail("page request behind a shared entry: plain fault carried the hint");
      if (txns[owner+1].issued || !txns[owner+1].local_hint)
        fail("page request behind a shared entry: waiter got no hint");
    end
  endtask

  task automatic test_stall_resume();
    page_cfg_t c = ok_cfg();
    tbu_rsp_t m = '0;
    int unsigned guard = 0;
    c.mode = PAGE_STALL;
    set_cfg(1, 52'h500, c);
    set_cfg(1, 52'h501, c);
    for (int retry = 1; retry >= 0; retry--) begin
      logic [51:0] page = retry ? 52'h500 : 52'h501;
      int unsigned follower;
      int unsigned other;
      issue(make_cmd(0, 10, 1, page, 1));
      follower = txn_seq + 2;
      other = txn_seq + 3;
      issue(make_cmd(0, 10, 1, 52'h100, 0));
      issue(make_cmd(0, 11, 1, 52'h100, 0));
      guard = 0;
      while (stalled_slot.size() == 0 && guard < 500) begin
        tick();
        guard++;
      end
      tick(20);
      if (stalled_slot.size() == 0) begin
        fail("no stall answer was given");
        continue;
      end
      if (!ctl.stalled) fail("stalled low while a transaction is stalled");
      if (txns.exists(follower) && txns[follower].issued)
        fail("read passed a stalled read of its ID");
      if (!txns.exists(other) || !txns[other].issued) fail("read of another ID held up by a stall");
      foreach (stalled_slot[s]) m.slot = s;
      m.kind = TRSP_RESUME;
      m.resume_retry = retry[0];
      send_marker(m);
      wait_idle("resume");
      if (ctl.stalled) fail("stalled still high after the RESUME");
    end
  endtask

  task automatic test_invalidation_scopes();
    for (int scope = 0; scope < 6; scope++) begin
      command_t warm[5];
      tbu_rsp_t m;
      for (int d = 1; d <= 5; d++) begin
        warm[d-1] = make_cmd(0, 12, d, 52'h600 + 2 * d, 0);
        issue(warm[d-1]);
      end
      wait_idle("scope warm-up");
      // new frames everywhere: a page the marker covers may then only use its new frame
      for (int d = 1; d <= 5; d++) remap(d, vpn_of(warm[d-1].addr));
      case (scope)
        0: m = inval_marker(INV_VA, 1, 52'h602);
        1: m = inval_marker(INV_GPA, 3, 52'h606);
        2: m = inval_marker(INV_ASID, 4, 0);
        3: m = inval_marker(INV_VMID, 1, 0);
        4: m = inval_marker(INV_CTX, 5, 0);
        default: m = inval_marker(INV_ALL, 0, 0);
      endcase
      send_marker(m);
      // covered pages must miss now; the hit check holds the rest to live entries
      for (int d = 1; d <= 5; d++) issue(warm[d-1]);
      wait_idle("scope check");
    end
  endtask

  task automatic test_held_translation(int flip_count);
    page_cfg_t c = ok_cfg();
    logic [51:0] blocker = 52'h700 + flip_count;
    logic [51:0] page = 52'h710 + flip_count;
    int unsigned held;
    c.hold = 1;
    set_cfg(1, blocker, c);
    issue(make_cmd(1, 13, 1, page, 0));
    wait_idle("held warm-up");
    issue(make_cmd(1, 13, 1, blocker, 0));
    held = txn_seq + 2;
    issue(make_cmd(1, 14, 1, page, 0));
    tick(20);
    if (!txns.exists(held)) fail("held write not accepted");
    else if (!txns[held].utlb_hit) fail("held write did not hit the micro-TLB");
    remap(1, page);
    sync_after_remap(1, page, flip_count);
    release_page(1, blocker);
    wait_idle("held translation");
  endtask

  task automatic test_prefetch(int distance);
    int unsigned prefetches_before = stat_prefetches;
    int unsigned demands_before = stat_requests - stat_prefetches;
    int unsigned hits_before = stat_hits;
    int unsigned covered = 0;
    page_cfg_t c = ok_cfg();
    logic [51:0] base = 52'h800 + 64 * distance;
    ctl.pf_dist = PF_DIST_W'(distance);
    c.prefetch_fault = 1;
    set_cfg(1, base + 3 + distance, c);
    // pages reached by a prefetch that is not dropped
    for (int p = 1; p < 6; p++) if (p >= distance && p != 3 + distance) covered++;
    for (int p = 0; p < 6; p++) begin
      issue(make_cmd(0, 15, 1, base + p, 0));
      wait_idle("prefetch stream");
      issue(make_cmd(0, 15, 1, base + p, 0));
      wait_idle("prefetch stream");
      tick(60);
    end
    if (stat_prefetches - prefetches_before < 5)
      fail($sformatf("%0d prefetches for six new pages", stat_prefetches - prefetches_before));
    if (stat_requests - stat_prefetches - demands_before > 6 - covered)
      fail($sformatf(
           "prefetch at distance %0d: %0d demand requests, at most %0d expected",
           distance,
           stat_requests - stat_prefetches - demands_before,
           6 - covered
           ));
    if (stat_hits - hits_before < 6 + covered)
      fail($sformatf(
           "prefetch at distance %0d: %0d micro-TLB hits, %0d expected",
           distance,
           stat_hits - hits_before,
           6 + covered
           ));
    ctl.pf_dist = 0;
  endtask

  task automatic test_merge_fallback();
    page_cfg_t c = ok_cfg();
    // a write waiting on a read's entry whose answer is clean
    c.hold = 1;
    c.read_only_for_reads = 1;
    set_cfg(1, 52'h900, c);
    issue(make_cmd(0, 16, 1, 52'h900, 0));
    tick(6);
    issue(make_cmd(1, 17, 1, 52'h900, 0));
    tick(20);
    release_page(1, 52'h900);
    wait_idle("clean fallback");
    // a read waiting on a faulting answer asks again
    c = ok_cfg();
    c.hold = 1;
    c.fail_first = 1;
    set_cfg(1, 52'h901, c);
    issue(make_cmd(0, 18, 1, 52'h901, 0));
    tick(6);
    issue(make_cmd(0, 19, 1, 52'h901, 0));
    tick(20);
    release_page(1, 52'h901);
    wait_idle("fault fallback");
    if (!txns[txn_seq].issued)
      fail("read waiting on a faulted entry was not translated on its own");
    // a read waiting on a prefetch that is dropped
    ctl.pf_dist = 1;
    c = ok_cfg();
    c.prefetch_fault = 1;
    c.latency = 60;
    set_cfg(1, 52'h911, c);
    issue(make_cmd(0, 20, 1, 52'h910, 0));
    tick(10);
    issue(make_cmd(0, 21, 1, 52'h911, 0));
    wait_idle("prefetch fallback");
    if (!txns[txn_seq].issued) fail("read waiting on a dropped prefetch was not translated");
    ctl.pf_dist = 0;
  endtask

  // reads that hit, against a slow memory: the port stops at 32 downstream
  task automatic test_outstanding_limit();
    dn_latency_max = 400;
    max_dn_open = 0;
    issue(make_cmd(0, 30, 1, 52'h100, 0));
    wait_idle("limit warm-up");
    for (int n = 0; n < 48; n++) issue(make_cmd(0, 32 + n, 1, 52'h100, 0));
    wait_idle("outstanding limit");
    if (max_dn_open != DS_OUTSTANDING)
      fail($sformatf("at most %0d reads outstanding downstream, 32 expected", max_dn_open));
    dn_latency_max = 30;
  endtask

  task automatic test_hold();
    ctl.hold = 1;
    issue(make_cmd(0, 22, 1, 52'h100, 0));
    tick(30);
    if (txns.exists(txn_seq + 1)) fail("address accepted under hold");
    ctl.hold = 0;
    wait_idle("hold");
  endtask

  task automatic run_random(int unsigned count, bit with_reset);
    stale_pct = 10;
    for (int n = 0; n < count; n++) begin
      int did = $urandom_range(1, 4);
      logic [51:0] vpn = 52'hA00 + $urandom_range(40) + 52'h1000 * did;
      bit write = $urandom_range(2) == 0;
      while (ar_queue.size() + aw_queue.size() > 4 || open_count() > 40) begin
        if (stalled_slot.size() > 0 && $urandom_range(30) == 0 && marker_queue.size() == 0) begin
          tbu_rsp_t m = '0;
          m.kind = TRSP_RESUME;
          foreach (stalled_slot[s]) m.slot = s;
          m.resume_retry = $urandom_range(1);
          marker_queue.push_back(m);
        end
        tick();
      end
      if ($urandom_range(30) == 0) begin
        page_cfg_t c = ok_cfg();
        c.mode = page_mode_e'($urandom_range(1, 3));
        set_cfg(did, vpn, c);
      end
      issue(make_cmd(write, $urandom_range(7), did, vpn, -1, $urandom_range(5) == 0));
      if ($urandom_range(40) == 0) ctl.pf_dist = PF_DIST_W'($urandom_range(2));
      if ($urandom_range(60) == 0) begin
        case (pick(
            3
        ))
          0: marker_queue.push_back(inval_marker(INV_VA, did, vpn));
          1: marker_queue.push_back(inval_marker(INV_ASID, did, 0));
          2: marker_queue.push_back(inval_marker(INV_CTX, did, 0));
          default: marker_queue.push_back(inval_marker(INV_ALL, 0, 0));
        endcase
      end
      if (stalled_slot.size() > 0 && $urandom_range(20) == 0) begin
        tbu_rsp_t m = '0;
        m.kind = TRSP_RESUME;
        foreach (stalled_slot[s]) m.slot = s;
        m.resume_retry = $urandom_range(1);
        marker_queue.push_back(m);
      end
      if ($urandom_range(150) == 0 && ctl.prev_epoch_empty) begin
        remap(did, vpn);
        sync_after_remap(did, vpn);
      end
      if (with_reset && n == count / 2) begin
        tick($urandom_range(5));
        rst_n <= 0;
        tick(3);
        model_reset();
        rst_n <= 1;
        tick(1);
        if (dn.ar_valid || dn.aw_valid || dn.w_valid || up.r_valid || up.b_valid || xreq.req_valid)
          fail("outputs active right after reset");
      end
      tick($urandom_range(3));
    end
    // let stalls go
    for (int guard = 0; guard < 200 && (stalled_slot.size() > 0 || open_count() > 0); guard++) begin
      if (stalled_slot.size() > 0) begin
        tbu_rsp_t m = '0;
        m.kind = TRSP_RESUME;
        foreach (stalled_slot[s]) m.slot = s;
        m.resume_retry = 0;
        marker_queue.push_back(m);
      end
      tick(50);
    end
    stale_pct = 0;
    page_cfg.delete();
    wait_idle("random");
  endtask

  task automatic model_reset();
    dn_open = 0;
    perf_pipe.delete();
    fills_since_clear = 0;
    contexts_since_clear.delete();
    hs_now.delete();
    txns.delete();
    foreach (open_reads[i]) open_reads[i].delete();
    foreach (open_writes[i]) open_writes[i].delete();
    aw_order.delete();
    dn_w_order.delete();
    up_w_order.delete();
    w_data_seen.delete();
    w_strb_seen.delete();
    outstanding.delete();
    stalled_slot.delete();
    stalled_req.delete();
    resumed_ok.delete();
    answer_queue.delete();
    marker_queue.delete();
    candidates.delete();
    dn_reads.delete();
    dn_writes.delete();
    dn_w_beats_for.delete();
    ar_queue.delete();
    aw_queue.delete();
    w_pending.delete();
    w_beat = 0;
    flips = 0;
    last_flip = 0;
    ar_first_valid = 0;
    aw_first_valid = 0;
    ar_matched = 0;
    aw_matched = 0;
    page_cfg.delete();
    retired.delete();
    recent.delete();
  endtask

  initial begin
    ctl.pf_dist = 0;
    ctl.hold = 0;
    rst_n = 0;
    tick(5);
    rst_n <= 1;
    tick(2);
    if (!ctl.idle || ctl.stalled || xreq.req_valid || dn.ar_valid)
      fail("unit not idle after reset");

    test_latency();
    test_local_errors();
    test_page_requests();
    test_stall_resume();
    test_invalidation_scopes();
    test_held_translation(1);
    test_held_translation(2);
    test_prefetch(1);
    test_prefetch(2);
    test_merge_fallback();
    test_hold();
    test_outstanding_limit();
    run_random(2500, 1);

    $display(
        "TBU: %0d issued, %0d local responses, %0d micro-TLB hits, %0d requests, %0d prefetches, %0d stalls, %0d flips",
        stat_issued, stat_local, stat_hits, stat_requests, stat_prefetches, stat_stalls,
        stat_flips);
    $display("TBU: %0d local responses with the page-request hint", stat_hinted);
    $display("TBU: %0d cycles with the old epoch still outstanding after a flip",
             stat_old_epoch_cycles);
    $display("TBU: %0d XLATE events, %0d UTLB_HIT events (%0d handshakes)", stat_xlate, stat_hits, txn_seq);
    $display("TBU: UTLB_HIT exact in %0d cycles, within bounds in %0d (%0d with the hit unnamed)",
             stat_hit_exact, stat_hit_range, stat_hit_unresolved);
    if (errors == 0) $display("PASS");
    else $display("FAIL %0d errors", errors);
    $finish;
  end

endmodule
