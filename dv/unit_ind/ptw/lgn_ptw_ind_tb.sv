module lgn_ptw_ind_tb;
  import lgn_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 600000;
  localparam int unsigned NUM_CTX = 10;
  localparam int unsigned MAX_OPEN = 64;
  localparam logic [63:0] PTE_V = 64'h01;
  localparam logic [63:0] PTE_R = 64'h02;
  localparam logic [63:0] PTE_W = 64'h04;
  localparam logic [63:0] PTE_X = 64'h08;
  localparam logic [63:0] PTE_U = 64'h10;
  localparam logic [63:0] PTE_G = 64'h20;
  localparam logic [63:0] PTE_A = 64'h40;
  localparam logic [63:0] PTE_D = 64'h80;
  localparam logic [63:0] LEAF_RW = PTE_V | PTE_R | PTE_W | PTE_U | PTE_A | PTE_D;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  lgn_flow_if #(.T(walk_req_t)) walk_in ();
  lgn_stream_if #(.T(crsp_t)) rsp_out ();
  lgn_flow_if #(.T(tlb_fill_t)) fill_out ();
  lgn_flow_if #(.T(inval_t)) inval_in ();
  lgn_wc_if wc ();
  lgn_mem_rd_if mem_rd ();
  lgn_mem_wr_if mem_wr ();
  lgn_sync_status_if sync ();
  lgn_perf_if perf ();
  logic ptw_busy;
  logic wc_busy;

  lgn_walk_cache u_walk_cache (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .wc      (wc),
      .inval_in(inval_in),
      .busy_o  (wc_busy)
  );

  lgn_ptw dut (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .walk_in (walk_in),
      .rsp_out (rsp_out),
      .fill_out(fill_out),
      .inval_in(inval_in),
      .wc      (wc),
      .mem_rd  (mem_rd),
      .mem_wr  (mem_wr),
      .sync    (sync),
      .perf    (perf),
      .busy_o  (ptw_busy)
  );

  // expected outcome of one walk request
  typedef struct {
    xlate_status_e     status;
    fault_cause_e      cause;
    bit                s1_table;
    logic [GPPN_W-1:0] gppn;
    tlb_entry_t        entry;
  } outcome_t;

  typedef struct {
    walk_req_t   req;
    outcome_t    want;
    outcome_t    want_updated;
    int unsigned issue;
    bit          done;
    int unsigned out_cycle;
    crsp_t       rsp;
    bit          read_dirty_free;
  } request_t;

  typedef struct {
    logic [PA_W-1:0] addr;
    logic [MEM_TAG_W-1:0] tag;
    int unsigned due;
  } read_job_t;

  typedef struct {
    logic [PA_W-1:0] addr;
    logic [MEM_TAG_W-1:0] tag;
    logic [63:0] compare;
    logic [63:0] swap;
    int unsigned due;
    int unsigned event_index;
  } write_job_t;

  // reads and AtomicCompares in issue order
  typedef struct {
    bit compare;
    bit failed;
    logic [PA_W-1:0] addr;
    logic [MEM_TAG_W-1:0] tag;
  } mem_event_t;

  typedef struct {
    tlb_fill_t   fill;
    int unsigned cycle;
  } fill_seen_t;

  // state
  int unsigned cycle = 0;
  int unsigned errors = 0;
  ctx_t ctxs[NUM_CTX];
  logic [63:0] mem[logic [PA_W-4:0]];
  bit read_error[logic [PA_W-4:0]];
  bit atomic_error[logic [PA_W-4:0]];
  logic [63:0] interfere[logic [PA_W-4:0]];
  logic [63:0] model_view[logic [PA_W-4:0]];
  bit legal_read[logic [PA_W-4:0]];
  bit legal_update[logic [PA_W-4:0]];
  bit write_leaf[logic [PA_W-4:0]];
  int unsigned atomics_at[logic [PA_W-4:0]];
  logic [PPN_W-1:0] nested_table_pa[logic [GPPN_W-1:0]];
  logic [PPN_W-1:0] next_pa_page = 36'h100;
  logic [GPPN_W-1:0] next_gpa_page = 38'h8000;

  request_t requests[$];
  int unsigned inval_cycles[$];
  read_job_t read_jobs[$];
  write_job_t write_jobs[$];
  fill_seen_t fills[$];
  mem_event_t mem_events[$];
  walk_req_t walk_queue[$];
  inval_t inval_queue[$];
  bit tag_busy[WALK_SLOTS];
  int unsigned reads_issued = 0;
  int unsigned walk_reads = 0;
  int unsigned walk_starts = 0;
  int unsigned busy_tags = 0;
  int unsigned max_busy_tags = 0;
  int unsigned stat_ok = 0;
  int unsigned stat_fault = 0;
  int unsigned stat_stale = 0;
  int unsigned stat_atomics = 0;
  int unsigned stat_failed_compares = 0;
  bit model_quiet = 0;
  int unsigned stat_sizes[3][4];
  int unsigned stat_causes[4];

  // knobs
  int unsigned mem_latency_min = 1;
  int unsigned mem_latency_max = 20;
  int unsigned mem_ready_pct = 80;
  int unsigned rsp_ready_pct = 75;

  task automatic fail(input string msg);
    errors++;
    $display("FAIL t=%0d %s", cycle, msg);
    $error("%s", msg);
  endtask

  function automatic int unsigned pick(int unsigned top);
    return $urandom_range(top);
  endfunction

  // memory helpers
  function automatic logic [63:0] mem_read(logic [PA_W-1:0] addr);
    logic [PA_W-4:0] word = addr[PA_W-1:3];
    if (mem.exists(word)) return mem[word];
    return 64'h0;
  endfunction

  function automatic logic [63:0] model_read(logic [PA_W-1:0] addr);
    if (model_view.exists(addr[PA_W-1:3])) return model_view[addr[PA_W-1:3]];
    return mem_read(addr);
  endfunction

  function automatic void mem_write(logic [PA_W-1:0] addr, logic [63:0] value);
    mem[addr[PA_W-1:3]] = value;
  endfunction

  function automatic logic [63:0] make_pte(logic [43:0] ppn, logic [63:0] flags);
    return {10'h0, ppn, 10'h0} | flags;
  endfunction

  function automatic logic [43:0] pte_ppn(logic [63:0] pte);
    return pte[53:10];
  endfunction

  function automatic logic [PPN_W-1:0] alloc_page(int unsigned pages = 1);
    logic [PPN_W-1:0] page = next_pa_page;
    if (pages > 1) page = (page + pages - 1) & ~PPN_W'(pages - 1);
    next_pa_page = page + pages;
    return page;
  endfunction

  // table builders
  function automatic int unsigned s2_index(ctx_t c, logic [63:0] gpa, int lvl);
    int unsigned top = (c.s2_fmt == S2_SV48X4) ? 3 : 2;
    if (lvl == top) return int'((gpa >> (12 + 9 * lvl)) & 64'h7ff);
    return int'((gpa >> (12 + 9 * lvl)) & 64'h1ff);
  endfunction

  function automatic void s2_map(int ci, logic [63:0] gpa, int leaf_level, logic [43:0] ppn,
                                 logic [63:0] flags);
    ctx_t c = ctxs[ci];
    int top = (c.s2_fmt == S2_SV48X4) ? 3 : 2;
    logic [43:0] table_ppn = 44'(c.s2_root);
    for (int lvl = top; lvl >= 0; lvl--) begin
      logic [PA_W-1:0] addr = PA_W'({table_ppn, 12'h0} + s2_index(c, gpa, lvl) * 8);
      logic [63:0] pte = mem_read(addr);
      if (lvl == leaf_level) begin
        mem_write(addr, make_pte(ppn, flags));
        return;
      end
      if (!pte[0]) begin
        pte = make_pte(44'(alloc_page()), PTE_V);
        mem_write(addr, pte);
      end
      table_ppn = pte_ppn(pte);
    end
  endfunction

  function automatic logic [PA_W-1:0] s2_leaf_addr(int ci, logic [63:0] gpa);
    ctx_t c = ctxs[ci];
    int top = (c.s2_fmt == S2_SV48X4) ? 3 : 2;
    logic [43:0] table_ppn = 44'(c.s2_root);
    for (int lvl = top; lvl >= 0; lvl--) begin
      logic [PA_W-1:0] addr = PA_W'({table_ppn, 12'h0} + s2_index(c, gpa, lvl) * 8);
      logic [63:0] pte = mem_read(addr);
      if (pte[1] || pte[3] || lvl == 0) return addr;
      table_ppn = pte_ppn(pte);
    end
    return 0;
  endfunction

  // stage-1 table pages of a nested context live in GPA space, each mapped by a 4 KiB stage-2 leaf
  function automatic logic [43:0] s1_table_page(int ci);
    logic [PPN_W-1:0] pa = alloc_page();
    if (ctxs[ci].mode != MODE_NESTED) return 44'(pa);
    next_gpa_page++;
    // some table pages are not yet accessed or dirty at stage 2, and some are read-only
    case (next_gpa_page % 8)
      1, 5: s2_map(ci, {next_gpa_page, 12'h0}, 0, 44'(pa), LEAF_RW & ~(PTE_A | PTE_D));
      2: s2_map(ci, {next_gpa_page, 12'h0}, 0, 44'(pa), LEAF_RW & ~PTE_D);
      3: s2_map(ci, {next_gpa_page, 12'h0}, 0, 44'(pa), LEAF_RW & ~(PTE_W | PTE_D));
      default: s2_map(ci, {next_gpa_page, 12'h0}, 0, 44'(pa), LEAF_RW);
    endcase
    nested_table_pa[next_gpa_page] = pa;
    return 44'(next_gpa_page);
  endfunction

  function automatic logic [PA_W-1:0] s1_table_addr(int ci, logic [43:0] table_page, int index);
    logic [43:0] page = table_page;
    if (ctxs[ci].mode == MODE_NESTED) page = 44'(nested_table_pa[GPPN_W'(table_page)]);
    return PA_W'({page, 12'h0} + index * 8);
  endfunction

  function automatic void s1_map(int ci, logic [63:0] va, int leaf_level, logic [43:0] ppn,
                                 logic [63:0] flags, logic [63:0] table_flags = PTE_V);
    ctx_t c = ctxs[ci];
    int top = (c.s1_fmt == S1_SV48) ? 3 : 2;
    logic [43:0] table_page = 44'(c.s1_root);
    for (int lvl = top; lvl >= 0; lvl--) begin
      int index = int'((va >> (12 + 9 * lvl)) & 64'h1ff);
      logic [PA_W-1:0] addr = s1_table_addr(ci, table_page, index);
      logic [63:0] pte = mem_read(addr);
      if (lvl == leaf_level) begin
        mem_write(addr, make_pte(ppn, flags));
        return;
      end
      if (!pte[0]) begin
        pte = make_pte(s1_table_page(ci), table_flags);
        mem_write(addr, pte);
      end
      table_page = pte_ppn(pte);
    end
  endfunction

  function automatic logic [PA_W-1:0] s1_leaf_addr(int ci, logic [63:0] va, int leaf_level);
    int top = (ctxs[ci].s1_fmt == S1_SV48) ? 3 : 2;
    logic [43:0] table_page = 44'(ctxs[ci].s1_root);
    for (int lvl = top; lvl > leaf_level; lvl--)
    table_page =
        pte_ppn(mem_read(s1_table_addr(ci, table_page, int'((va >> level_shift(lvl)) & 511))));
    return s1_table_addr(ci, table_page, int'((va >> level_shift(leaf_level)) & 511));
  endfunction

  // reference walk
  function automatic int unsigned level_shift(int lvl);
    return 12 + 9 * lvl;
  endfunction

  function automatic bit reserved_bad(logic [63:0] pte);
    return pte[63:54] != 0;
  endfunction

  // returns 0 on success; cause and gpa of the failure otherwise
  function automatic bit s2_walk(ctx_t c, logic [63:0] gpa, bit write, bit exec, bit allow_update,
                                 output fault_cause_e cause, output logic [63:0] pa,
                                 output int size_level, output logic [63:0] leaf,
                                 output logic [PA_W-1:0] leaf_addr);
    int top = (c.s2_fmt == S2_SV48X4) ? 3 : 2;
    logic [43:0] table_ppn = 44'(c.s2_root);
    cause = CAUSE_GUEST_PAGE_FAULT;
    pa = 0;
    size_level = 0;
    leaf = 0;
    leaf_addr = 0;
    if ((c.s2_fmt == S2_SV39X4) ? (gpa[63:41] != 0) : (gpa[63:50] != 0)) return 1;
    for (int lvl = top; lvl >= 0; lvl--) begin
      logic [PA_W-1:0] addr = PA_W'({table_ppn, 12'h0} + s2_index(c, gpa, lvl) * 8);
      logic [63:0] pte;
      if (!model_quiet) legal_read[addr[PA_W-1:3]] = 1;
      if (read_error.exists(addr[PA_W-1:3])) begin
        cause = CAUSE_ACCESS_FAULT;
        return 1;
      end
      pte = model_read(addr);
      if (!pte[0] || reserved_bad(pte) || (pte[2] && !pte[1])) return 1;
      if (!(pte[1] || pte[3])) begin
        if (pte[7] || pte[6] || pte[4] || lvl == 0 || pte[53:46] != 0) return 1;
        table_ppn = pte_ppn(pte);
        continue;
      end
      if (pte[53:46] != 0) return 1;
      if (lvl > 0 && (pte_ppn(pte) & ((44'd1 << (9 * lvl)) - 1)) != 0) return 1;
      if (!pte[4]) return 1;
      if (write ? !pte[2] : (exec ? !pte[3] : !pte[1])) return 1;
      if (!pte[6] || (write && !pte[7])) begin
        if (!allow_update) return 1;
        if (!model_quiet) legal_update[addr[PA_W-1:3]] = 1;
        if (atomic_error.exists(addr[PA_W-1:3])) begin
          cause = CAUSE_ACCESS_FAULT;
          return 1;
        end
        pte |= PTE_A | (write ? PTE_D : 64'h0);
      end
      if (write && !model_quiet) write_leaf[addr[PA_W-1:3]] = 1;
      size_level = lvl;
      leaf = pte;
      leaf_addr = addr;
      pa = {8'h0, pte_ppn(pte), 12'h0} + (gpa & ((64'd1 << level_shift(lvl)) - 1));
      return 0;
    end
    return 1;
  endfunction

  function automatic page_size_e to_size(int lvl);
    return page_size_e'(lvl);
  endfunction

  function automatic outcome_t reference_walk(walk_req_t w);
    ctx_t c = w.ctx;
    outcome_t o;
    access_t access = w.req.req.access;
    bit write = access.write;
    bit exec = access.exec && !write;
    bit allow_update = c.ade && !w.req.req.prefetch;
    logic [63:0] va = {w.req.req.vpn, 12'h0};
    logic [63:0] final_gpa;
    logic [63:0] s1_leaf = 0;
    int s1_level = 0;
    bit global_bit = 0;
    fault_cause_e cause;
    logic [63:0] pa;
    int s2_level;
    logic [63:0] s2_leaf;
    logic [PA_W-1:0] s2_leaf_addr;
    logic [63:0] kept_leaf = 0;
    logic [PA_W-1:0] kept_addr = 0;
    logic [63:0] kept_gpa = 0;
    int size_level;
    o.status = XS_FAULT;
    o.cause = CAUSE_NONE;
    o.s1_table = 0;
    o.gppn = '0;
    o.entry = '0;

    if (c.mode == MODE_S2) begin
      if (s2_walk(
              c, va, write, exec, allow_update, cause, pa, s2_level, s2_leaf, s2_leaf_addr
          )) begin
        o.cause = cause;
        if (cause == CAUSE_GUEST_PAGE_FAULT) o.gppn = GPPN_W'(va >> 12);
        return o;
      end
      o.status = XS_OK;
      o.entry.kind = KIND_S2;
      o.entry.vmid = c.vmid;
      o.entry.size = to_size(s2_level);
      o.entry.s1_size = to_size(s2_level);
      o.entry.vpn = TAG_VPN_W'(va >> 12);
      o.entry.ppn = PPN_W'(pa >> 12);
      o.entry.perm = {s2_leaf[1], s2_leaf[2], s2_leaf[3], 1'b1};
      o.entry.dirty = s2_leaf[7];
      return o;
    end

    // stage 1
    begin
      int top = (c.s1_fmt == S1_SV48) ? 3 : 2;
      logic [43:0] table_page = 44'(c.s1_root);
      bit found = 0;
      for (int lvl = top; lvl >= 0 && !found; lvl--) begin
        logic [63:0] pte_gpa = {8'h0, table_page, 12'h0} + ((va >> level_shift(lvl)) & 64'h1ff) * 8;
        logic [63:0] pte_pa = pte_gpa;
        logic [63:0] pte;
        if (c.mode == MODE_NESTED) begin
          if (s2_walk(
                  c, pte_gpa, 0, 0, allow_update, cause, pte_pa, s2_level, s2_leaf, s2_leaf_addr
              )) begin
            o.cause = cause;
            if (cause == CAUSE_GUEST_PAGE_FAULT) begin
              o.s1_table = 1;
              o.gppn = GPPN_W'(pte_gpa >> 12);
            end
            return o;
          end
          kept_leaf = s2_leaf;
          kept_addr = s2_leaf_addr;
          kept_gpa  = pte_gpa;
        end
        if (!model_quiet) legal_read[pte_pa[PA_W-1:3]] = 1;
        if (read_error.exists(pte_pa[PA_W-1:3])) begin
          o.cause = CAUSE_ACCESS_FAULT;
          return o;
        end
        pte = model_read(PA_W'(pte_pa));
        o.cause = CAUSE_S1_PAGE_FAULT;
        if (!pte[0] || reserved_bad(pte) || (pte[2] && !pte[1])) return o;
        if (!(pte[1] || pte[3])) begin
          if (pte[7] || pte[6] || pte[4] || lvl == 0) return o;
          if (c.mode == MODE_S1 && pte[53:46] != 0) return o;
          global_bit |= pte[5];
          table_page = pte_ppn(pte);
          continue;
        end
        if (c.mode == MODE_S1 && pte[53:46] != 0) return o;
        if (lvl > 0 && (pte_ppn(pte) & ((44'd1 << (9 * lvl)) - 1)) != 0) return o;
        if (write ? !pte[2] : (exec ? !pte[3] : !pte[1])) return o;
        if (!access.priv && !pte[4]) return o;
        if (access.priv && pte[4] && (!c.sum || exec)) return o;
        if (!pte[6] || (write && !pte[7])) begin
          if (!allow_update) return o;
          // the leaf's update writes its table page, which needs W at stage 2 and gets D
          if (c.mode == MODE_NESTED) begin
            if (!kept_leaf[2]) begin
              o.cause = CAUSE_GUEST_PAGE_FAULT;
              o.s1_table = 1;
              o.gppn = GPPN_W'(kept_gpa >> 12);
              return o;
            end
            if (!kept_leaf[6] || !kept_leaf[7]) begin
              if (!model_quiet) begin
                legal_update[kept_addr[PA_W-1:3]] = 1;
                write_leaf[kept_addr[PA_W-1:3]]   = 1;
              end
              if (atomic_error.exists(kept_addr[PA_W-1:3])) begin
                o.cause = CAUSE_ACCESS_FAULT;
                return o;
              end
            end
          end
          if (!model_quiet) legal_update[pte_pa[PA_W-1:3]] = 1;
          if (atomic_error.exists(pte_pa[PA_W-1:3])) begin
            o.cause = CAUSE_ACCESS_FAULT;
            return o;
          end
          pte |= PTE_A | (write ? PTE_D : 64'h0);
        end
        if (write && !model_quiet) write_leaf[pte_pa[PA_W-1:3]] = 1;
        global_bit |= pte[5];
        s1_leaf = pte;
        s1_level = lvl;
        found = 1;
      end
    end

    final_gpa = {8'h0, pte_ppn(s1_leaf), 12'h0} + (va & ((64'd1 << level_shift(s1_level)) - 1));
    o.entry.kind = (c.mode == MODE_NESTED) ? KIND_NESTED : KIND_S1;
    o.entry.vmid = c.vmid;
    o.entry.asid = c.asid;
    o.entry.is_global = global_bit;
    o.entry.s1_size = to_size(s1_level);
    o.entry.vpn = TAG_VPN_W'(va >> 12);
    o.entry.perm = {s1_leaf[1], s1_leaf[2], s1_leaf[3], s1_leaf[4]};
    o.entry.dirty = s1_leaf[7];
    size_level = s1_level;
    pa = final_gpa;
    if (c.mode == MODE_NESTED) begin
      if (s2_walk(
              c, final_gpa, write, exec, allow_update, cause, pa, s2_level, s2_leaf, s2_leaf_addr
          )) begin
        o.cause = cause;
        if (cause == CAUSE_GUEST_PAGE_FAULT) o.gppn = GPPN_W'(final_gpa >> 12);
        return o;
      end
      if (s2_level < size_level) size_level = s2_level;
      o.entry.perm.r &= s2_leaf[1];
      o.entry.perm.w &= s2_leaf[2];
      o.entry.perm.x &= s2_leaf[3];
      o.entry.dirty &= s2_leaf[7];
    end
    o.status = XS_OK;
    o.cause = CAUSE_NONE;
    o.entry.size = to_size(size_level);
    o.entry.ppn = PPN_W'(pa >> 12);
    return o;
  endfunction

  // compare only the bits above the page size, which are the ones a translation defines
  function automatic bit entry_matches(tlb_entry_t got, tlb_entry_t want, bit dirty_free);
    int unsigned shift = 9 * int'(want.size);
    logic [TAG_VPN_W-1:0] vmask = ~((TAG_VPN_W'(1) << shift) - 1);
    logic [PPN_W-1:0] pmask = ~((PPN_W'(1) << shift) - 1);
    if (got.kind != want.kind || got.vmid != want.vmid || got.size != want.size) return 0;
    if ((got.vpn & vmask) != (want.vpn & vmask) || (got.ppn & pmask) != (want.ppn & pmask))
      return 0;
    if (got.perm.r != want.perm.r || got.perm.w != want.perm.w || got.perm.x != want.perm.x)
      return 0;
    if (!dirty_free && got.dirty != want.dirty) return 0;
    if (want.kind != KIND_S2) begin
      if (got.asid != want.asid || got.is_global != want.is_global || got.perm.u != want.perm.u)
        return 0;
    end
    if (want.kind == KIND_NESTED && got.s1_size != want.s1_size) return 0;
    return 1;
  endfunction

  function automatic int find_request(xreq_t req);
    foreach (requests[i])
    if (!requests[i].done && requests[i].req.req.port == req.port && requests[i].req.req.pin == req.pin &&
          requests[i].req.req.req.slot == req.req.slot)
      return i;
    return -1;
  endfunction

  function automatic int unsigned open_requests();
    int unsigned count = 0;
    foreach (requests[i]) if (!requests[i].done) count++;
    return count;
  endfunction

  function automatic void stale_rule(request_t r, int unsigned out_cycle, output bit must,
                                     output bit may);
    must = r.req.stale;
    may  = r.req.stale;
    foreach (inval_cycles[i]) begin
      if (inval_cycles[i] > r.issue && inval_cycles[i] < out_cycle) must = 1;
      if (inval_cycles[i] >= r.issue && inval_cycles[i] <= out_cycle) may = 1;
    end
  endfunction

  // a fill is legal for a fresh request with the same translation and replace hint that saw no
  // invalidation yet
  function automatic bit fill_legal(tlb_fill_t f, int unsigned at);
    foreach (requests[i]) begin
      request_t r = requests[i];
      bit hit_inval = 0;
      if (r.req.stale || r.want.status != XS_OK || r.issue > at) continue;
      if (r.req.ctx_idx != f.ctx_idx || r.req.replace != f.replace) continue;
      if (!entry_matches(f.entry, r.want.entry, 1)) continue;
      foreach (inval_cycles[k])
      if (inval_cycles[k] > r.issue && inval_cycles[k] < at) hit_inval = 1;
      if (!hit_inval) return 1;
    end
    return 0;
  endfunction

  function automatic bit updater_before(request_t r, int unsigned at);
    foreach (requests[i])
    if (requests[i].issue < at && !requests[i].req.req.req.prefetch && requests[i].req.ctx.ade &&
          requests[i].req.ctx.vmid == r.req.ctx.vmid && requests[i].req.req.req.vpn != 0)
      return 1;
    return 0;
  endfunction

  function automatic bit read_may_see_dirty(walk_req_t w);
    foreach (requests[i]) begin
      if (requests[i].req.ctx.vmid == w.ctx.vmid && requests[i].req.req.req.access.write) return 1;
    end
    return 0;
  endfunction

  // drivers, memory model and checks
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      walk_in.valid <= 1'b0;
      walk_in.data <= '0;
      inval_in.valid <= 1'b0;
      inval_in.data <= '0;
      rsp_out.ready <= 1'b0;
      mem_rd.req_ready <= 1'b0;
      mem_rd.rsp_valid <= 1'b0;
      mem_wr.req_ready <= 1'b0;
      mem_wr.rsp_valid <= 1'b0;
      for (int s = 0; s < WALK_SLOTS; s++) tag_busy[s] = 0;
      busy_tags = 0;
    end else begin
      // new walk requests, as the TLB sends them
      if (walk_in.valid) begin
        automatic request_t r;
        r.req  = walk_in.data;
        r.want = reference_walk(walk_in.data);
        // the same walk once other walks have set the A and D bits it needs
        begin
          automatic walk_req_t updated = walk_in.data;
          updated.req.req.prefetch = 0;
          updated.ctx.ade = 1;
          model_quiet = 1;
          r.want_updated = reference_walk(updated);
          model_quiet = 0;
        end
        r.issue = cycle;
        r.done = 0;
        r.out_cycle = 0;
        r.rsp = '0;
        r.read_dirty_free = !walk_in.data.req.req.access.write && read_may_see_dirty(walk_in.data);
        requests.push_back(r);
      end
      if (inval_in.valid) inval_cycles.push_back(cycle);

      // responses
      if (rsp_out.valid && rsp_out.data.stale && !sync.ptw_stale)
        fail("ptw_stale low while a stale response is held");
      if (rsp_out.valid && !ptw_busy) fail("busy_o low while a response is offered");
      if (rsp_out.valid && rsp_out.ready) begin
        automatic crsp_t c = rsp_out.data;
        automatic int k = find_request(c.req);
        if (k < 0) begin
          fail($sformatf(
               "response for no open request (port %0d slot %0d)", c.req.port, c.req.req.slot));
        end else begin
          automatic request_t r = requests[k];
          automatic bit must, may;
          stale_rule(r, cycle, must, may);
          r.done = 1;
          r.out_cycle = cycle;
          r.rsp = c;
          requests[k] = r;
          if (c.stale) stat_stale++;
          if (must && !c.stale)
            fail($sformatf("response at port %0d slot %0d not stale", c.req.port, c.req.req.slot));
          if (!may && c.stale)
            fail($sformatf("response at port %0d slot %0d stale", c.req.port, c.req.req.slot));
          if (c.kind != CRSP_XLATE || c.req != r.req.req || c.pin_done)
            fail("response kind, request fields or pin_done wrong");
          // a walk that updates A or D may have run first for a prefetch or a merged request
          if (c.status != r.want.status && c.status == r.want_updated.status && updater_before(
                  r, cycle
              )) begin
            r.want = r.want_updated;
            requests[k].want = r.want_updated;
          end
          if (c.status != r.want.status) begin
            fail($sformatf(
                 "vpn %h ctx %0d: status %0d cause %h, expected %0d cause %h",
                 r.req.req.req.vpn,
                 r.req.ctx_idx,
                 c.status,
                 c.cause,
                 r.want.status,
                 r.want.cause
                 ));
          end else if (c.status == XS_OK) begin
            stat_ok++;
            stat_sizes[int'(c.entry.kind)][int'(c.entry.size)]++;
            if (!entry_matches(
                    c.entry,
                    r.want.entry,
                    r.read_dirty_free || (!r.req.req.req.access.write && read_may_see_dirty(
                        r.req))
                ))
              fail($sformatf(
                   "vpn %h ctx %0d: entry %p, expected %p",
                   r.req.req.req.vpn,
                   r.req.ctx_idx,
                   c.entry,
                   r.want.entry
                   ));
          end else begin
            stat_fault++;
            case (c.cause)
              CAUSE_S1_PAGE_FAULT: stat_causes[0]++;
              CAUSE_GUEST_PAGE_FAULT: stat_causes[c.s1_table?2 : 1]++;
              default: stat_causes[3]++;
            endcase
            if (c.cause != r.want.cause)
              fail($sformatf(
                   "vpn %h ctx %0d: cause %h, expected %h",
                   r.req.req.req.vpn,
                   r.req.ctx_idx,
                   c.cause,
                   r.want.cause
                   ));
            else if (c.cause == CAUSE_GUEST_PAGE_FAULT && (c.s1_table != r.want.s1_table ||
                                                           c.gppn != r.want.gppn))
              fail($sformatf(
                   "vpn %h ctx %0d: guest fault s1_table %0d gppn %h, expected %0d %h",
                   r.req.req.req.vpn,
                   r.req.ctx_idx,
                   c.s1_table,
                   c.gppn,
                   r.want.s1_table,
                   r.want.gppn
                   ));
            if (c.ctx_stall != r.req.ctx.stall || c.ctx_suppress != r.req.ctx.suppress ||
                c.ctx_pide != r.req.ctx.pide || c.ctx_pre != r.req.ctx.pre)
              fail("fault response context fields differ from the request's context");
          end
        end
      end

      // fills
      if (fill_out.valid) begin
        automatic fill_seen_t f;
        f.fill  = fill_out.data;
        f.cycle = cycle;
        fills.push_back(f);
        if (fill_out.data.pin)
          fail($sformatf("pin flag on a fill with no PIN sent: %p", fill_out.data));
        if (!fill_legal(fill_out.data, cycle))
          fail($sformatf("fill without a fresh successful walk: %p", fill_out.data));
      end

      // read port
      if (perf.walk_read) walk_reads++;
      if (perf.walk_start) walk_starts++;
      if (mem_rd.req_valid && mem_rd.req_ready) begin
        automatic read_job_t j;
        j.addr = mem_rd.req_addr;
        j.tag  = mem_rd.req_tag;
        j.due  = cycle + $urandom_range(mem_latency_min, mem_latency_max);
        if (mem_rd.req_beats != 0 || mem_rd.req_addr[2:0] != 0)
          fail("PTE read is not one aligned doubleword");
        if (tag_busy[mem_rd.req_tag])
          fail($sformatf("second transaction on walk slot %0d", mem_rd.req_tag));
        if (!legal_read.exists(mem_rd.req_addr[PA_W-1:3]))
          fail($sformatf("read of %h, which no walk of the model reads", mem_rd.req_addr));
        tag_busy[mem_rd.req_tag] = 1;
        busy_tags++;
        reads_issued++;
        read_jobs.push_back(j);
        mem_events.push_back('{0, 0, mem_rd.req_addr, mem_rd.req_tag});
      end
      if (mem_wr.req_valid && mem_wr.req_ready) begin
        automatic write_job_t j;
        automatic logic [63:0] changed = mem_wr.req_data[1] ^ mem_wr.req_data[0];
        j.addr = mem_wr.req_addr;
        j.tag = mem_wr.req_tag;
        j.compare = mem_wr.req_data[0];
        j.swap = mem_wr.req_data[1];
        j.due = cycle + $urandom_range(mem_latency_min, mem_latency_max);
        stat_atomics++;
        if (!mem_wr.req_atomic || mem_wr.req_beats != 1 || mem_wr.req_strb[0] != 8'hff ||
            mem_wr.req_strb[1] != 8'hff || mem_wr.req_addr[2:0] != 0)
          fail("A/D update is not a two-doubleword AtomicCompare");
        if (tag_busy[mem_wr.req_tag])
          fail($sformatf("second transaction on walk slot %0d", mem_wr.req_tag));
        if (!legal_update.exists(mem_wr.req_addr[PA_W-1:3]))
          fail($sformatf("A/D update of %h, which the model never updates", mem_wr.req_addr));
        if ((changed & ~(PTE_A | PTE_D)) != 0 || !j.swap[6])
          fail($sformatf("swap value %h from %h", j.swap, j.compare));
        if (changed[7] && !write_leaf.exists(mem_wr.req_addr[PA_W-1:3])) fail("D set for a read");
        if (atomics_at.exists(mem_wr.req_addr[PA_W-1:3])) atomics_at[mem_wr.req_addr[PA_W-1:3]]++;
        else atomics_at[mem_wr.req_addr[PA_W-1:3]] = 1;
        tag_busy[mem_wr.req_tag] = 1;
        busy_tags++;
        j.event_index = mem_events.size();
        mem_events.push_back('{1, 0, mem_wr.req_addr, mem_wr.req_tag});
        write_jobs.push_back(j);
      end
      if (busy_tags > max_busy_tags) max_busy_tags = busy_tags;

      mem_rd.rsp_valid <= 1'b0;
      foreach (read_jobs[i]) begin
        if (read_jobs[i].due <= cycle) begin
          automatic logic [PA_W-4:0] word = read_jobs[i].addr[PA_W-1:3];
          mem_rd.rsp_valid <= 1'b1;
          mem_rd.rsp_tag   <= read_jobs[i].tag;
          mem_rd.rsp_last  <= 1'b1;
          mem_rd.rsp_err   <= read_error.exists(word);
          mem_rd.rsp_data  <= read_error.exists(word) ? 64'h0 : mem_read(read_jobs[i].addr);
          tag_busy[read_jobs[i].tag] = 0;
          busy_tags--;
          read_jobs.delete(i);
          break;
        end
      end
      mem_wr.rsp_valid <= 1'b0;
      foreach (write_jobs[i]) begin
        if (write_jobs[i].due <= cycle) begin
          automatic write_job_t j = write_jobs[i];
          automatic logic [PA_W-4:0] word = j.addr[PA_W-1:3];
          automatic logic [63:0] original;
          if (interfere.exists(word)) begin
            mem_write(j.addr, interfere[word]);
            interfere.delete(word);
          end
          original = mem_read(j.addr);
          if (atomic_error.exists(word)) begin
            mem_wr.rsp_err <= 1'b1;
          end else begin
            mem_wr.rsp_err <= 1'b0;
            if (original == j.compare) mem_write(j.addr, j.swap);
            else begin
              stat_failed_compares++;
              if (j.event_index < mem_events.size()) mem_events[j.event_index].failed = 1;
            end
          end
          mem_wr.rsp_valid <= 1'b1;
          mem_wr.rsp_tag   <= j.tag;
          mem_wr.rsp_data  <= original;
          tag_busy[j.tag] = 0;
          busy_tags--;
          write_jobs.delete(i);
          break;
        end
      end
      mem_rd.req_ready <= ($urandom_range(99) < mem_ready_pct);
      mem_wr.req_ready <= ($urandom_range(99) < mem_ready_pct);
      rsp_out.ready <= ($urandom_range(99) < rsp_ready_pct);

      // stimulus
      // hold the head back while its port and slot still has a request inside, because a
      // miss-buffer entry sends its next request only after the port accepted the last answer
      walk_in.valid <= 1'b0;
      if (walk_queue.size() > 0 && open_requests() < MAX_OPEN && find_request(
              walk_queue[0].req
          ) < 0) begin
        walk_in.valid <= 1'b1;
        walk_in.data  <= walk_queue.pop_front();
      end
      inval_in.valid <= 1'b0;
      if (inval_queue.size() > 0) begin
        inval_in.valid <= 1'b1;
        inval_in.data  <= inval_queue.pop_front();
      end
    end
  end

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

  function automatic walk_req_t make_req(int ci, logic [63:0] va, bit write, bit exec, bit priv,
                                         int port, int slot);
    walk_req_t w = '0;
    w.req.port = PORT_W'(port);
    w.req.req.slot = MB_IDX_W'(slot);
    w.req.req.did = DID_W'(ci);
    w.req.req.pid = PID_W'(ci + 100);
    w.req.req.vpn = VPN_W'(va >> 12);
    w.req.req.access.write = write;
    w.req.req.access.exec = exec;
    w.req.req.access.priv = priv;
    w.ctx = ctxs[ci];
    w.ctx_idx = CTX_IDX_W'(ci);
    w.replace = tlb_replace_t'($urandom);
    return w;
  endfunction

  function automatic inval_t make_inval(inval_scope_e scope, int vmid);
    inval_t iv = '0;
    iv.scope = scope;
    iv.vmid  = VMID_W'(vmid);
    return iv;
  endfunction

  task automatic wait_quiet();
    int unsigned guard = 0;
    while ((walk_queue.size() != 0 || walk_in.valid || open_requests() != 0 || read_jobs.size() != 0 ||
            write_jobs.size() != 0) && guard < 50000) begin
      tick();
      guard++;
    end
    if (guard >= 50000) fail("walker did not drain");
    tick(8);
  endtask

  // one request alone; returns its record index and the PTE reads it made
  task automatic single(string name, walk_req_t w, output int index, output int unsigned reads);
    int unsigned reads_before;
    wait_quiet();
    reads_before = reads_issued;
    mem_events.delete();
    index = requests.size();
    walk_queue.push_back(w);
    wait_quiet();
    reads = reads_issued - reads_before;
    if (index >= requests.size() || !requests[index].done) fail($sformatf("%s: no response", name));
  endtask

  task automatic end_phase_checks(string name);
    wait_quiet();
    foreach (requests[i]) begin
      request_t r = requests[i];
      bit filled = 0;
      bit dropped = 0;
      if (r.req.stale || r.rsp.stale || r.want.status != XS_OK || r.rsp.status != XS_OK) continue;
      // an invalidation near the answer may drop a fill still queued
      foreach (inval_cycles[k])
      if (inval_cycles[k] >= r.issue && inval_cycles[k] <= r.out_cycle + 16) dropped = 1;
      if (dropped) continue;
      foreach (fills[k])
      if (fills[k].cycle >= r.issue && fills[k].fill.ctx_idx == r.req.ctx_idx && entry_matches(
              fills[k].fill.entry, r.want.entry, 1
          ))
        filled = 1;
      if (!filled)
        fail($sformatf(
             "%s: fresh walk of vpn %h ctx %0d filled nothing",
             name,
             r.req.req.req.vpn,
             r.req.ctx_idx
             ));
    end
    if (walk_reads != reads_issued)
      fail($sformatf("%s: %0d walk_read pulses for %0d reads", name, walk_reads, reads_issued));
    if (ptw_busy || wc_busy || sync.ptw_stale)
      fail($sformatf("%s: busy or stale flag left when idle", name));
    requests.delete();
    fills.delete();
    inval_cycles.delete();
    mem_events.delete();
  endtask

  // contexts and tables
  function automatic ctx_t make_ctx(ctx_mode_e mode, bit s1_48, bit s2_48, int vmid, int asid,
                                    bit ade);
    ctx_t c = '0;
    c.mode = mode;
    c.s1_fmt = s1_48 ? S1_SV48 : S1_SV39;
    c.s2_fmt = s2_48 ? S2_SV48X4 : S2_SV39X4;
    c.vmid = VMID_W'(vmid);
    c.asid = ASID_W'(asid);
    c.ade = ade;
    c.stall = vmid[0];
    c.suppress = vmid[1];
    c.pide = asid[0];
    c.pre = asid[1];
    return c;
  endfunction

  // mapped pages per context
  logic [63:0] page_va[NUM_CTX][$];

  function automatic void build_context(int ci, ctx_mode_e mode, bit s1_48, bit s2_48, int vmid,
                                        int asid, bit ade);
    ctxs[ci] = make_ctx(mode, s1_48, s2_48, vmid, asid, ade);
    if (mode == MODE_S2 || mode == MODE_NESTED) ctxs[ci].s2_root = alloc_page(4);
    if (mode == MODE_S1) ctxs[ci].s1_root = alloc_page();
    if (mode == MODE_NESTED) ctxs[ci].s1_root = PPN_W'(s1_table_page(ci));
  endfunction

  // a page of every size with random flags, some of them faulting
  function automatic void populate(int ci);
    ctx_t c = ctxs[ci];
    int   levels = ((c.mode == MODE_S2) ? (c.s2_fmt == S2_SV48X4) : (c.s1_fmt == S1_SV48)) ? 4 : 3;
    for (int n = 0; n < 40; n++) begin
      int lvl = $urandom_range(levels - 1);
      logic [63:0] va;
      logic [63:0] flags = LEAF_RW | PTE_X;
      logic [43:0] ppn;
      int which = $urandom_range(19);
      if (lvl == 3 && n % 4 != 0) lvl = $urandom_range(2);
      va = (64'(n + 1) << (12 + 9 * lvl + 1)) + (64'(ci) << 34);
      if (levels == 3) va[63:38] = 0;
      else va[63:47] = 0;
      if (c.mode == MODE_S2 && levels == 3) va[63:41] = 0;
      va &= ~((64'd1 << (12 + 9 * lvl)) - 1);
      ppn = 44'(($urandom() | 32'h1000) << (9 * lvl)) & 44'h0_ffff_ffff;
      case (which)
        0: flags &= ~PTE_V;
        1: flags &= ~PTE_R;
        2: flags &= ~PTE_A;
        3: flags &= ~PTE_D;
        4: flags &= ~PTE_U;
        5: flags &= ~PTE_W;
        6: flags |= PTE_G;
        7: flags |= 64'h0100_0000_0000_0000;
        8: if (lvl > 0) ppn |= 44'h1;
        9: flags &= ~(PTE_W | PTE_X);
        10: flags &= ~(PTE_A | PTE_D);
        default: ;
      endcase
      if (c.mode == MODE_NESTED) begin
        // stage-1 leaf to a GPA region, then a stage-2 leaf for it
        int lvl2 = $urandom_range(1);
        logic [63:0] gpa = 64'h4000_0000 + (64'(n) << 22) + (64'(ci) << 30);
        logic [63:0] s2_flags = LEAF_RW | PTE_X;
        if (lvl > 1) lvl = 1;
        va = (64'(n + 1) << 22) + (64'(ci) << 34);
        va &= ~((64'd1 << (12 + 9 * lvl)) - 1);
        ppn = 44'(gpa >> 12);
        if (which == 11) s2_flags &= ~PTE_V;
        if (which == 12) s2_flags &= ~PTE_D;
        if (which == 13) s2_flags &= ~PTE_U;
        if (which == 14) s2_flags &= ~PTE_W;
        if (which == 15) ppn = 44'h8_0000_0000;
        s2_map(ci, gpa, lvl2, 44'(($urandom() | 32'h1000) << 9) & 44'h0_ffff_fe00, s2_flags);
        s2_map(ci, gpa + 64'h20_0000, lvl2, 44'(($urandom() | 32'h1000) << 9) & 44'h0_ffff_fe00,
               s2_flags);
      end
      if (which == 16 && c.mode != MODE_NESTED) ppn |= 44'h100_0000_0000;
      if (c.mode == MODE_S2) s2_map(ci, va, lvl, ppn, flags | PTE_U);
      else s1_map(ci, va, lvl, ppn, flags);
      page_va[ci].push_back(va);
    end
  endfunction

  // nested superpages: 1 GiB over 1 GiB, 1 GiB over 2 MiB, and 512 GiB over 512 GiB in Sv48
  function automatic void populate_nested_superpages(int ci);
    logic [63:0] va = 64'h0000_0030_0000_0000 + (64'(ci) << 31);
    logic [63:0] gpa = 64'h0000_0100_0000_0000 + (64'(ci) << 31);
    s1_map(ci, va, 2, 44'(gpa >> 12), LEAF_RW | PTE_X);
    s2_map(ci, gpa, 2, 44'(ci + 1) << 18, LEAF_RW | PTE_X);
    page_va[ci].push_back(va);
    s1_map(ci, va + 64'h4000_0000, 2, 44'((gpa + 64'h4000_0000) >> 12), LEAF_RW | PTE_X);
    s2_map(ci, gpa + 64'h4000_0000, 1, 44'(ci + 9) << 9, LEAF_RW | PTE_X);
    page_va[ci].push_back(va + 64'h4000_0000);
    if (ctxs[ci].s1_fmt == S1_SV48 && ctxs[ci].s2_fmt == S2_SV48X4) begin
      va  = 64'h0000_3000_0000_0000;
      gpa = 64'h0002_0000_0000_0000;
      s1_map(ci, va, 3, 44'(gpa >> 12), LEAF_RW | PTE_X);
      s2_map(ci, gpa, 3, 44'(3) << 27, LEAF_RW | PTE_X);
      page_va[ci].push_back(va);
    end
  endfunction

  function automatic logic [63:0] random_va(int ci);
    logic [63:0] va = page_va[ci][$urandom_range(page_va[ci].size()-1)];
    if ($urandom_range(9) == 0) va += 64'h3000_0000;
    return va + 64'($urandom_range(3) << 12);
  endfunction

  // directed parts
  task automatic test_formats_and_faults();
    for (int ci = 0; ci < 6; ci++) begin
      for (int n = 0; n < page_va[ci].size(); n++) begin
        // read, write and fetch, each unprivileged and privileged
        for (int kind = 0; kind < 6; kind++) begin
          walk_req_t w = make_req(
              ci,
              page_va[ci][n],
              kind % 3 == 1,
              kind % 3 == 2,
              kind >= 3,
              kind % 4,
              (2 * n + kind / 4) % 16
          );
          walk_queue.push_back(w);
        end
        if (n % 8 == 7) wait_quiet();
      end
    end
    end_phase_checks("formats");
  endtask

  task automatic test_walk_cache();
    int index;
    int unsigned reads;
    logic [43:0] table_page;
    logic [63:0] va = 64'h0000_0040_1234_5000;
    inval_scope_e vmid_scopes[3] = '{INV_VA, INV_ASID, INV_GPA};
    // stage 1 only: second page under the same table needs one read
    s1_map(6, va, 0, 44'h77000, LEAF_RW);
    s1_map(6, va + 64'h1000, 0, 44'h77001, LEAF_RW);
    s1_map(6, va + 64'h2000, 0, 44'h77002, LEAF_RW);
    inval_queue.push_back(make_inval(INV_ALL, 0));
    single("sv48 cold", make_req(6, va, 0, 0, 0, 0, 0), index, reads);
    if (reads != 4) fail($sformatf("cold Sv48 walk made %0d reads, 4 expected", reads));
    single("sv48 warm", make_req(6, va + 64'h1000, 0, 0, 0, 0, 1), index, reads);
    if (reads != 1) fail($sformatf("walk below a cached table made %0d reads, 1 expected", reads));
    inval_queue.push_back(make_inval(INV_VMID, ctxs[6].vmid));
    single("sv48 after invalidation", make_req(6, va + 64'h2000, 0, 0, 0, 0, 2), index, reads);
    if (reads != 4)
      fail($sformatf("walk after a VMID invalidation made %0d reads, 4 expected", reads));

    // address, address-space and guest-address invalidations clear the whole VMID as well
    s1_map(6, va + 64'h3000, 0, 44'h77003, LEAF_RW);
    foreach (vmid_scopes[i]) begin
      inval_queue.push_back(make_inval(vmid_scopes[i], ctxs[6].vmid));
      single("sv48 after a VMID-wide invalidation", make_req(6, va + 64'h3000, 0, 0, 0, 0, 5),
             index, reads);
      if (reads != 4)
        fail($sformatf("walk after %s made %0d reads, 4 expected", vmid_scopes[i].name(), reads));
    end

    // a walk made stale half way fills no walk-cache entry
    s1_map(6, va + 64'h1000_0000, 0, 44'h77010, LEAF_RW);
    s1_map(6, va + 64'h1000_1000, 0, 44'h77011, LEAF_RW);
    inval_queue.push_back(make_inval(INV_ALL, 0));
    tick(4);
    mem_latency_min = 40;
    mem_latency_max = 40;
    walk_queue.push_back(make_req(6, va + 64'h1000_0000, 0, 0, 0, 0, 3));
    tick(60);
    inval_queue.push_back(make_inval(INV_VMID, ctxs[6].vmid));
    wait_quiet();
    mem_latency_min = 1;
    mem_latency_max = 20;
    single("after a stale walk", make_req(6, va + 64'h1000_1000, 0, 0, 0, 0, 4), index, reads);
    if (reads != 4) fail($sformatf("walk after a stale walk made %0d reads, 4 expected", reads));

    // nested Sv48 over Sv48x4: at most 24 reads cold, then at most two for the next page
    s1_map(7, va, 0, 44'h6_0000, LEAF_RW);
    s1_map(7, va + 64'h1000, 0, 44'h6_0001, LEAF_RW);
    s2_map(7, 64'h6_0000_000, 0, 44'h5_1000, LEAF_RW);
    s2_map(7, 64'h6_0001_000, 0, 44'h5_1001, LEAF_RW);
    // the table-page array keeps only pages whose stage-2 leaf had A set when read
    table_page = 44'(ctxs[7].s1_root);
    for (int lvl = 3; lvl >= 0; lvl--) begin
      logic [PA_W-1:0] leaf = s2_leaf_addr(7, {8'h0, table_page, 12'h0});
      logic [PA_W-1:0] entry = s1_table_addr(7, table_page, int'((va >> level_shift(lvl)) & 511));
      mem_write(leaf, mem_read(leaf) | PTE_A);
      table_page = pte_ppn(mem_read(entry));
    end
    inval_queue.push_back(make_inval(INV_ALL, 0));
    single("nested cold", make_req(7, va, 0, 0, 0, 1, 0), index, reads);
    $display("walker: cold nested Sv48 over Sv48x4 walk made %0d reads", reads);
    if (reads > WALK_MAX_READS || reads < 8)
      fail($sformatf("cold nested Sv48x4 walk made %0d reads, 8 to 24 expected", reads));
    single("nested warm", make_req(7, va + 64'h1000, 0, 0, 0, 1, 1), index, reads);
    if (reads > 2)
      fail($sformatf("nested walk with page locality made %0d reads, at most 2 expected", reads));
    end_phase_checks("walk cache");
  endtask

  task automatic test_concurrency_and_merging();
    int unsigned starts;
    logic [63:0] va = 64'h0000_0040_2000_0000;
    for (int n = 0; n < 12; n++) s1_map(6, va + (64'(n) << 21), 0, 44'h78000 + n, LEAF_RW);
    inval_queue.push_back(make_inval(INV_ALL, 0));
    tick(4);
    mem_latency_min = 60;
    mem_latency_max = 60;
    mem_ready_pct   = 100;
    max_busy_tags   = 0;
    for (int n = 0; n < 10; n++)
      walk_queue.push_back(make_req(6, va + (64'(n) << 21), 0, 0, 0, 2, n));
    wait_quiet();
    if (max_busy_tags != WALK_SLOTS)
      fail($sformatf("%0d walk slots busy at most, 8 expected", max_busy_tags));

    // equal kind, VMID, ASID, page and access type merge
    starts = walk_starts;
    for (int n = 0; n < 4; n++)
      walk_queue.push_back(make_req(6, va + 64'h5000_0000, 0, 0, 0, 3, n));
    walk_queue.push_back(make_req(6, va + 64'h5000_0000, 1, 0, 0, 3, 4));
    walk_queue.push_back(make_req(1, va + 64'h5000_0000, 0, 0, 0, 3, 5));
    walk_queue.push_back(make_req(8, va + 64'h5000_0000, 0, 0, 0, 3, 8));
    wait_quiet();
    if (walk_starts - starts != 4)
      fail($sformatf(
           "%0d walks for four equal requests, a write, another VMID and another ASID; 4 expected",
           walk_starts - starts
           ));

    // a fresh request never joins a stale walk
    starts = walk_starts;
    walk_queue.push_back(make_req(6, va + 64'h6000_0000, 0, 0, 0, 3, 6));
    tick(20);
    inval_queue.push_back(make_inval(INV_ASID, ctxs[6].vmid));
    tick(3);
    walk_queue.push_back(make_req(6, va + 64'h6000_0000, 0, 0, 0, 3, 7));
    wait_quiet();
    if (walk_starts - starts != 2)
      fail("a fresh request joined a walk made stale by an invalidation");
    mem_latency_min = 1;
    mem_latency_max = 20;
    mem_ready_pct   = 80;
    end_phase_checks("merging");
  endtask

  task automatic test_updates_and_errors();
    int index;
    int unsigned reads;
    logic [63:0] va = 64'h0000_0040_3000_0000;
    logic [PA_W-1:0] leaf_addr;
    // a failed compare re-reads the PTE and uses the new frame
    s1_map(6, va, 0, 44'h79000, PTE_V | PTE_R | PTE_W | PTE_U);
    leaf_addr = s1_leaf_addr(6, va, 0);
    if (pte_ppn(mem_read(leaf_addr)) != 44'h79000) fail("test set-up: leaf address");
    model_view[leaf_addr[PA_W-1:3]] = make_pte(44'h79abc, PTE_V | PTE_R | PTE_W | PTE_U);
    interfere[leaf_addr[PA_W-1:3]]  = make_pte(44'h79abc, PTE_V | PTE_R | PTE_W | PTE_U);
    single("failed compare", make_req(6, va, 0, 0, 0, 0, 3), index, reads);
    model_view.delete();
    if (!atomics_at.exists(leaf_addr[PA_W-1:3]) || atomics_at[leaf_addr[PA_W-1:3]] != 2)
      fail("a failed AtomicCompare was not retried after a re-read");
    if (mem_read(leaf_addr) != make_pte(44'h79abc, PTE_V | PTE_R | PTE_W | PTE_U | PTE_A))
      fail($sformatf("PTE after the retried update: %h", mem_read(leaf_addr)));

    // write sets D as well
    single("write update", make_req(6, va, 1, 0, 0, 0, 4), index, reads);
    if (!mem_read(leaf_addr) [7]) fail("write walk did not set D");

    // access faults: a read error and an atomic error
    s1_map(6, va + 64'h1000, 0, 44'h79001, PTE_V | PTE_R | PTE_U);
    atomic_error[(leaf_addr+8)>>3] = 1;
    single("atomic error", make_req(6, va + 64'h1000, 0, 0, 0, 0, 5), index, reads);
    s1_map(6, va + 64'h2000, 0, 44'h79002, LEAF_RW);
    read_error[(leaf_addr+16)>>3] = 1;
    single("read error", make_req(6, va + 64'h2000, 0, 0, 0, 0, 6), index, reads);

    // prefetch never updates
    s1_map(6, va + 64'h3000, 0, 44'h79003, PTE_V | PTE_R | PTE_U);
    begin
      walk_req_t w = make_req(6, va + 64'h3000, 0, 0, 0, 0, 7);
      w.req.req.prefetch = 1;
      single("prefetch", w, index, reads);
      if (atomics_at.exists((leaf_addr + 24) >> 3)) fail("prefetch walk updated a PTE");
    end

    // guest-page fault on a stage-1 table page: break the stage-2 leaf of a table
    begin
      logic [63:0] nva = 64'h0000_0051_0000_0000;
      s1_map(5, nva, 0, 44'h4_0000, LEAF_RW);
      inval_queue.push_back(make_inval(INV_ALL, 0));
      s2_map(5, {next_gpa_page, 12'h0}, 0, 44'(nested_table_pa[next_gpa_page]), LEAF_RW & ~PTE_V);
      single("stage-1 table fault", make_req(5, nva, 0, 0, 0, 0, 8), index, reads);
      if (index < requests.size() && !requests[index].want.s1_table)
        fail("test set-up: no table fault");
    end
    end_phase_checks("updates and errors");
  endtask

  // reads of the last single walk from its start or its last failed AtomicCompare
  function automatic int unsigned reads_since_restart();
    int unsigned reads = 0;
    foreach (mem_events[i]) begin
      if (mem_events[i].compare && mem_events[i].failed) reads = 0;
      else if (!mem_events[i].compare) reads++;
    end
    return reads;
  endfunction

  function automatic string event_text();
    string text = "";
    foreach (mem_events[i])
    text = {
      text,
      $sformatf(
          " %s%h",
          mem_events[i].compare ? (mem_events[i].failed ? "F" : "C") : "R",
          mem_events[i].addr
      )
    };
    return text;
  endfunction

  // nested Sv48 over Sv48x4 with ADE=1 on tables whose leaves all lack A and D
  task automatic test_nested_updates();
    int index;
    int unsigned reads;
    int unsigned compares;
    int unsigned position;
    logic [63:0] va = 64'h0000_5000_0000_0000;
    logic [63:0] gpa = 64'h0000_0700_0000_0000;
    logic [63:0] moved_gpa = gpa + 64'h2000;
    logic [63:0] clean_s1 = PTE_V | PTE_R | PTE_W | PTE_U;
    logic [63:0] clean_s2 = PTE_V | PTE_R | PTE_W | PTE_U;
    logic [PA_W-1:0] table_leaf[4];
    logic [PA_W-1:0] s1_entry[4];
    logic [PA_W-1:0] final_leaf;
    logic [PA_W-1:0] expected[$];
    logic [43:0] table_page;

    s1_map(7, va, 0, 44'(gpa >> 12), clean_s1);
    s1_map(7, va + 64'h1000, 0, 44'(gpa >> 12) + 1, clean_s1);
    s2_map(7, gpa, 0, 44'h5_2000, clean_s2);
    s2_map(7, gpa + 64'h1000, 0, 44'h5_2001, clean_s2);
    s2_map(7, moved_gpa, 0, 44'h5_2002, clean_s2);
    // set the flags of the table pages' stage-2 leaves here, because s1_table_page picks them by
    // allocation order and a read-only leaf table page would make this write fault
    table_page = 44'(ctxs[7].s1_root);
    for (int lvl = 3; lvl >= 0; lvl--) begin
      table_leaf[3-lvl] = s2_leaf_addr(7, {8'h0, table_page, 12'h0});
      mem_write(table_leaf[3-lvl], make_pte(pte_ppn(mem_read(table_leaf[3-lvl])), clean_s2));
      s1_entry[3-lvl] = s1_table_addr(7, table_page, int'((va >> level_shift(lvl)) & 511));
      table_page = pte_ppn(mem_read(s1_entry[3-lvl]));
    end
    final_leaf = s2_leaf_addr(7, gpa);
    inval_queue.push_back(make_inval(INV_ALL, 0));

    single("nested clean write", make_req(7, va, 1, 0, 0, 2, 0), index, reads);
    $display("walker: nested Sv48x4 write over clean tables made %0d reads:%s", reads,
             event_text());
    if (reads > WALK_MAX_READS)
      fail($sformatf("nested clean write made %0d reads, at most %0d", reads, WALK_MAX_READS));
    expected = '{
        table_leaf[0],
        table_leaf[1],
        table_leaf[2],
        table_leaf[3],
        table_leaf[3],
        s1_entry[3],
        final_leaf
    };
    compares = 0;
    foreach (mem_events[i]) begin
      if (!mem_events[i].compare) continue;
      if (compares >= expected.size() || mem_events[i].addr != expected[compares])
        fail($sformatf(
             "AtomicCompare %0d at %h, expected order:%p", compares, mem_events[i].addr, expected));
      // the A of a table page's stage-2 leaf comes just before the stage-1 read it allows
      if (compares < 4 && (i + 1 >= mem_events.size() || mem_events[i+1].compare ||
                           mem_events[i+1].addr != s1_entry[compares]))
        fail($sformatf("table page %0d: no stage-1 read right after its A", compares));
      compares++;
    end
    if (compares != expected.size())
      fail($sformatf("%0d AtomicCompares, %0d expected", compares, expected.size()));
    for (int k = 0; k < 3; k++)
      if ((mem_read(table_leaf[k]) & (PTE_A | PTE_D)) != PTE_A)
        fail($sformatf("table page %0d stage-2 leaf %h", k, mem_read(table_leaf[k])));
    if ((mem_read(table_leaf[3]) & (PTE_A | PTE_D)) != (PTE_A | PTE_D))
      fail($sformatf("leaf table page stage-2 leaf %h", mem_read(table_leaf[3])));
    if ((mem_read(s1_entry[3]) & (PTE_A | PTE_D)) != (PTE_A | PTE_D))
      fail($sformatf("stage-1 leaf after a write: %h", mem_read(s1_entry[3])));
    if ((mem_read(final_leaf) & (PTE_A | PTE_D)) != (PTE_A | PTE_D))
      fail($sformatf("final stage-2 leaf after a write: %h", mem_read(final_leaf)));

    // another agent moves the stage-1 leaf before its compare lands: re-read, then the new GPA
    s1_entry[3] += 8;
    final_leaf = s2_leaf_addr(7, moved_gpa);
    // the walk reads the tables as they were before the store too
    void'(reference_walk(make_req(7, va + 64'h1000, 0, 0, 0, 2, 1)));
    model_view[s1_entry[3][PA_W-1:3]] = make_pte(44'(moved_gpa >> 12), clean_s1);
    interfere[s1_entry[3][PA_W-1:3]]  = make_pte(44'(moved_gpa >> 12), clean_s1);
    inval_queue.push_back(make_inval(INV_ALL, 0));
    single("nested failed compare", make_req(7, va + 64'h1000, 0, 0, 0, 2, 1), index, reads);
    model_view.delete();
    $display("walker: nested walk with a failed compare:%s", event_text());
    position = mem_events.size();
    foreach (mem_events[i]) if (mem_events[i].failed && position == mem_events.size()) position = i;
    if (position == mem_events.size() || mem_events[position].addr != s1_entry[3])
      fail("no failed AtomicCompare on the moved stage-1 leaf");
    else if (position + 1 >= mem_events.size() || mem_events[position+1].compare ||
             mem_events[position+1].addr != s1_entry[3])
      fail("the walk did not restart at a re-read of the stage-1 leaf");
    if (reads_since_restart() > WALK_MAX_READS)
      fail($sformatf(
           "%0d reads after the restart, at most %0d", reads_since_restart(), WALK_MAX_READS));
    if (mem_read(s1_entry[3]) != make_pte(44'(moved_gpa >> 12), clean_s1 | PTE_A))
      fail($sformatf("moved stage-1 leaf after the walk: %h", mem_read(s1_entry[3])));
    if ((mem_read(final_leaf) & (PTE_A | PTE_D)) != PTE_A)
      fail($sformatf("stage-2 leaf of the new GPA after a read: %h", mem_read(final_leaf)));

    // read-only leaf table page: A on its stage-2 leaf, the stage-1 leaf read, then the fault
    begin
      logic [63:0] fault_va = va + 64'h20_0000;
      logic [PA_W-1:0] fault_leaf;
      logic [PA_W-1:0] fault_entry;
      s1_map(7, fault_va, 0, 44'(gpa >> 12) + 3, clean_s1);
      s2_map(7, gpa + 64'h3000, 0, 44'h5_2003, clean_s2);
      table_page = 44'(ctxs[7].s1_root);
      for (int lvl = 3; lvl > 0; lvl--)
      table_page = pte_ppn(
          mem_read(s1_table_addr(7, table_page, int'((fault_va >> level_shift(lvl)) & 511))));
      fault_leaf  = s2_leaf_addr(7, {8'h0, table_page, 12'h0});
      fault_entry = s1_table_addr(7, table_page, int'((fault_va >> level_shift(0)) & 511));
      mem_write(fault_leaf, make_pte(pte_ppn(mem_read(fault_leaf)), clean_s2 & ~PTE_W));
      inval_queue.push_back(make_inval(INV_ALL, 0));
      single("nested write to a read-only table page", make_req(7, fault_va, 1, 0, 0, 2, 2), index,
             reads);
      $display("walker: nested write to a read-only table page made %0d reads:%s", reads,
               event_text());
      if (index < requests.size() && (requests[index].want.cause != CAUSE_GUEST_PAGE_FAULT ||
                                       !requests[index].want.s1_table ||
                                       requests[index].want.gppn != GPPN_W'(table_page)))
        fail("test set-up: no guest-page fault on the leaf table page");
      if (reads > WALK_MAX_READS)
        fail($sformatf(
             "read-only table page walk made %0d reads, at most %0d", reads, WALK_MAX_READS));
      compares = 0;
      foreach (mem_events[i]) if (mem_events[i].compare) compares++;
      position = mem_events.size();
      foreach (mem_events[i])
      if (mem_events[i].compare && position == mem_events.size()) position = i;
      if (compares != 1 || mem_events[position].addr != fault_leaf)
        fail($sformatf(
             "read-only table page: %0d AtomicCompares, one on %h expected", compares, fault_leaf));
      else if (position + 2 != mem_events.size() || mem_events[position+1].addr != fault_entry)
        fail("read-only table page: the walk did not end at the stage-1 leaf read after its A");
      if ((mem_read(fault_leaf) & (PTE_A | PTE_D)) != PTE_A)
        fail($sformatf("read-only table page stage-2 leaf %h", mem_read(fault_leaf)));
      if (mem_read(fault_entry) != make_pte(44'(gpa >> 12) + 3, clean_s1))
        fail($sformatf("stage-1 leaf changed by a faulting walk: %h", mem_read(fault_entry)));
    end
    end_phase_checks("nested updates");
  endtask

  task automatic run_random(int unsigned count, bit with_reset);
    rsp_ready_pct = 60;
    for (int n = 0; n < count; n++) begin
      int ci = $urandom_range(5);
      int which = $urandom_range(2);
      int port = $urandom_range(3);
      int slot = $urandom_range(15);
      xreq_t probe = '0;
      walk_req_t w;
      probe.port = PORT_W'(port);
      probe.req.slot = MB_IDX_W'(slot);
      while (walk_queue.size() > 2) tick();
      begin
        bit taken = find_request(probe) >= 0;
        foreach (walk_queue[i])
        if (walk_queue[i].req.port == port && walk_queue[i].req.req.slot == slot) taken = 1;
        if (walk_in.valid && walk_in.data.req.port == port && walk_in.data.req.req.slot == slot)
          taken = 1;
        if (taken) begin
          tick();
          continue;
        end
      end
      w = make_req(ci, random_va(ci), which == 1, which == 2, $urandom_range(1), port, slot);
      w.req.req.prefetch = ($urandom_range(15) == 0);
      w.stale = ($urandom_range(31) == 0);
      walk_queue.push_back(w);
      if ($urandom_range(60) == 0) begin
        case (pick(
            4
        ))
          0: inval_queue.push_back(make_inval(INV_VA, $urandom_range(1, 5)));
          1: inval_queue.push_back(make_inval(INV_GPA, $urandom_range(1, 5)));
          2: inval_queue.push_back(make_inval(INV_VMID, $urandom_range(1, 5)));
          3: inval_queue.push_back(make_inval(INV_CTX, 0));
          default: inval_queue.push_back(make_inval(INV_ALL, 0));
        endcase
      end
      if (with_reset && n == count / 2) begin
        tick($urandom_range(5));
        rst_n <= 0;
        tick(3);
        requests.delete();
        fills.delete();
        inval_cycles.delete();
        walk_queue.delete();
        inval_queue.delete();
        read_jobs.delete();
        write_jobs.delete();
        reads_issued = 0;
        walk_reads   = 0;
        rst_n <= 1;
        tick(1);
        if (rsp_out.valid || fill_out.valid || mem_rd.req_valid || mem_wr.req_valid)
          fail("walker outputs active right after reset");
      end
      tick($urandom_range(2));
    end
    end_phase_checks("random");
    rsp_ready_pct = 75;
  endtask

  initial begin
    rst_n = 0;
    build_context(0, MODE_S1, 0, 0, 1, 1, 1);
    build_context(1, MODE_S1, 1, 0, 1, 2, 0);
    build_context(2, MODE_S2, 0, 0, 2, 0, 1);
    build_context(3, MODE_S2, 0, 1, 3, 0, 0);
    build_context(4, MODE_NESTED, 0, 0, 4, 3, 1);
    build_context(5, MODE_NESTED, 1, 1, 5, 4, 1);
    build_context(6, MODE_S1, 1, 0, 6, 5, 1);
    build_context(7, MODE_NESTED, 1, 1, 7, 6, 1);
    ctxs[1].sum = 1;
    // same VMID and tables as context 6, another ASID
    ctxs[8] = ctxs[6];
    ctxs[8].asid = 16'd9;
    for (int ci = 0; ci < 6; ci++) populate(ci);
    populate_nested_superpages(4);
    populate_nested_superpages(5);
    tick(5);
    rst_n <= 1;
    tick(2);
    if (ptw_busy || rsp_out.valid) fail("walker not idle after reset");

    test_formats_and_faults();
    test_walk_cache();
    test_concurrency_and_merging();
    test_updates_and_errors();
    test_nested_updates();
    run_random(2500, 1);

    $display("walker: %0d translations, %0d faults, %0d stale, %0d atomics, %0d failed compares",
             stat_ok, stat_fault, stat_stale, stat_atomics, stat_failed_compares);
    $display("walker: answers by kind (S1, S2, nested) and size (4K, 2M, 1G, 512G): %p",
             stat_sizes);
    $display("walker: faults stage-1 %0d, guest %0d, guest on a table %0d, access %0d",
             stat_causes[0], stat_causes[1], stat_causes[2], stat_causes[3]);
    if (errors == 0) $display("PASS");
    else $display("FAIL %0d errors", errors);
    $finish;
  end

endmodule
