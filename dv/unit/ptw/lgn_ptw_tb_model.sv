package lgn_ptw_tb_model;

  import lgn_pkg::*;

  // system memory of the testbench, one doubleword per 8-byte aligned address
  typedef struct {
    longint cycle;
    longint unsigned addr;
    longint unsigned old;
  } change_t;

  class memory_c;
    longint unsigned words[longint unsigned];
    bit error_pages[longint unsigned];
    change_t changes[$];

    function longint unsigned peek(longint unsigned addr);
      return words.exists(addr) ? words[addr] : 64'h0;
    endfunction

    function void poke(longint unsigned addr, longint unsigned value);
      words[addr] = value;
    endfunction

    // a write by a walker, remembered so that a walk can be replayed as of an earlier cycle
    function void update(longint cycle, longint unsigned addr, longint unsigned value);
      changes.push_back('{cycle: cycle, addr: addr, old: peek(addr)});
      words[addr] = value;
    endfunction

    function longint unsigned read_as_of(longint unsigned addr, longint as_of, output bit err);
      longint unsigned value;
      err   = error_pages.exists(addr >> 12);
      value = peek(addr);
      for (int i = changes.size() - 1; i >= 0; i--) begin
        if (changes[i].cycle <= as_of) break;
        if (changes[i].addr == addr) value = changes[i].old;
      end
      return value;
    endfunction
  endclass

  typedef enum int {
    P_TABLE,
    P_FINAL,
    P_AD_TABLE
  } purpose_e;

  typedef struct {
    bit fault;
    bit access_fault;
    longint unsigned spa;
    longint unsigned pte;
    int level;
    bit missing;
  } stage_t;

  typedef struct {
    bit ok;
    fault_cause_e cause;
    bit s1_table;
    longint unsigned gppn;
    tlb_entry_t entry;
    bit missing;
  } result_t;

  localparam longint unsigned PPN_FIELD = (64'h1 << 44) - 1;

  function automatic longint unsigned low_mask(int level);
    return (64'h1 << (9 * level)) - 1;
  endfunction

  function automatic bit allowed(longint unsigned pte, access_t access);
    bit r = pte[1];
    bit w = pte[2];
    bit x = pte[3];
    if (access.write) return w;
    if (access.exec) return x;
    return r;
  endfunction

  // one stage-2 translation of a guest physical page
  function automatic stage_t stage2(memory_c memory, ctx_t ctx, longint unsigned gppn,
                                    purpose_e purpose, access_t access, bit ade, longint as_of);
    stage_t result;
    int top;
    longint unsigned table_ppn;
    result = '{default: 0};
    top = (ctx.s2_fmt == S2_SV48X4) ? 3 : 2;
    if ((ctx.s2_fmt == S2_SV48X4) ? (gppn >> 38) != 0 : (gppn >> 29) != 0) begin
      result.fault = 1;
      return result;
    end
    table_ppn = ctx.s2_root;
    for (int level = top; level >= 0; level--) begin
      longint unsigned index;
      longint unsigned addr;
      longint unsigned pte;
      longint unsigned ppn;
      bit err;
      bit ok;
      bit need_dirty;
      index = (gppn >> (9 * level)) & ((level == top) ? 64'h7ff : 64'h1ff);
      addr  = table_ppn * 4096 + index * 8;
      pte   = memory.read_as_of(addr, as_of, err);
      if (err) begin
        result.access_fault = 1;
        return result;
      end
      ppn = (pte >> 10) & PPN_FIELD;
      if (!pte[0] || (pte >> 54) != 0 || (pte[2] && !pte[1])) begin
        result.fault = 1;
        return result;
      end
      if (!pte[1] && !pte[3]) begin
        if (pte[6] || pte[7] || pte[4] || level == 0 || (ppn >> 36) != 0) begin
          result.fault = 1;
          return result;
        end
        table_ppn = ppn;
        continue;
      end
      if ((ppn >> 36) != 0 || (ppn & low_mask(level)) != 0) begin
        result.fault = 1;
        return result;
      end
      case (purpose)
        P_TABLE: ok = pte[1];
        P_AD_TABLE: ok = pte[2];
        default: ok = allowed(pte, access);
      endcase
      need_dirty = purpose == P_AD_TABLE || (purpose == P_FINAL && access.write);
      result.missing = !pte[6] || (need_dirty && !pte[7]);
      if (!ok || !pte[4] || (result.missing && !ade)) begin
        result.fault = 1;
        return result;
      end
      result.spa   = (ppn & ~low_mask(level)) | (gppn & low_mask(level));
      result.pte   = pte;
      result.level = level;
      return result;
    end
    result.fault = 1;
    return result;
  endfunction

  function automatic result_t fault_of(fault_cause_e cause, bit s1_table, longint unsigned gppn);
    result_t result;
    result = '{default: 0, cause: CAUSE_NONE};
    result.cause = cause;
    result.s1_table = s1_table;
    result.gppn = (cause == CAUSE_GUEST_PAGE_FAULT) ? gppn : 0;
    return result;
  endfunction

  function automatic perm_t perm_of(longint unsigned pte);
    return '{r: pte[1], w: pte[2], x: pte[3], u: pte[4]};
  endfunction

  // the whole translation of one request, written from the specification
  function automatic result_t translate(memory_c memory, ctx_t ctx, longint unsigned vpn,
                                        access_t access, bit prefetch, longint as_of);
    result_t result;
    bit ade;
    int top;
    int s1_level;
    longint unsigned table_ppn;
    longint unsigned s1_pte;
    longint unsigned out_page;
    bit global_bit;
    bit missing;
    stage_t s2;
    int size;

    ade = ctx.ade && !prefetch;
    result = '{default: 0, cause: CAUSE_NONE};
    missing = 0;

    if (ctx.mode == MODE_S2) begin
      if ((vpn >> 44) != 0) return fault_of(CAUSE_GUEST_PAGE_FAULT, 0, vpn);
      s2 = stage2(memory, ctx, vpn, P_FINAL, access, ade, as_of);
      if (s2.access_fault) return fault_of(CAUSE_ACCESS_FAULT, 0, 0);
      if (s2.fault) return fault_of(CAUSE_GUEST_PAGE_FAULT, 0, vpn);
      result.ok = 1;
      result.missing = s2.missing;
      result.entry = '0;
      result.entry.kind = KIND_S2;
      result.entry.vmid = ctx.vmid;
      result.entry.asid = ctx.asid;
      result.entry.size = page_size_e'(s2.level);
      result.entry.s1_size = page_size_e'(s2.level);
      result.entry.vpn = TAG_VPN_W'(vpn & ~low_mask(s2.level));
      result.entry.ppn = PPN_W'(s2.spa & ~low_mask(s2.level));
      result.entry.perm = perm_of(s2.pte);
      result.entry.dirty = s2.pte[7];
      return result;
    end

    top = (ctx.s1_fmt == S1_SV48) ? 3 : 2;
    table_ppn = ctx.s1_root;
    global_bit = 0;
    s1_level = -1;
    for (int level = top; level >= 0; level--) begin
      longint unsigned addr;
      longint unsigned pte;
      longint unsigned ppn;
      bit err;
      addr = table_ppn * 4096 + ((vpn >> (9 * level)) & 64'h1ff) * 8;
      if (ctx.mode == MODE_NESTED) begin
        stage_t tp;
        tp = stage2(memory, ctx, table_ppn, P_TABLE, access, ade, as_of);
        if (tp.access_fault) return fault_of(CAUSE_ACCESS_FAULT, 0, 0);
        if (tp.fault) return fault_of(CAUSE_GUEST_PAGE_FAULT, 1, table_ppn);
        missing |= tp.missing;
        addr = tp.spa * 4096 + ((vpn >> (9 * level)) & 64'h1ff) * 8;
      end
      pte = memory.read_as_of(addr, as_of, err);
      if (err) return fault_of(CAUSE_ACCESS_FAULT, 0, 0);
      ppn = (pte >> 10) & PPN_FIELD;
      if (!pte[0] || (pte >> 54) != 0 || (pte[2] && !pte[1])) begin
        return fault_of(CAUSE_S1_PAGE_FAULT, 0, 0);
      end
      if (!pte[1] && !pte[3]) begin
        if (pte[6] || pte[7] || pte[4] || level == 0) return fault_of(CAUSE_S1_PAGE_FAULT, 0, 0);
        if (ctx.mode != MODE_NESTED && (ppn >> 36) != 0) begin
          return fault_of(CAUSE_S1_PAGE_FAULT, 0, 0);
        end
        global_bit |= pte[5];
        table_ppn = ppn;
        continue;
      end
      if (ctx.mode != MODE_NESTED && (ppn >> 36) != 0) return fault_of(CAUSE_S1_PAGE_FAULT, 0, 0);
      if ((ppn & low_mask(level)) != 0) return fault_of(CAUSE_S1_PAGE_FAULT, 0, 0);
      if (!allowed(pte, access)) return fault_of(CAUSE_S1_PAGE_FAULT, 0, 0);
      if (!access.priv && !pte[4]) return fault_of(CAUSE_S1_PAGE_FAULT, 0, 0);
      if (access.priv && pte[4] && !(ctx.sum && !(access.exec && !access.write))) begin
        return fault_of(CAUSE_S1_PAGE_FAULT, 0, 0);
      end
      if ((!pte[6] || (access.write && !pte[7])) && !ade) begin
        return fault_of(CAUSE_S1_PAGE_FAULT, 0, 0);
      end
      s1_pte   = pte;
      s1_level = level;
      global_bit |= pte[5];
      out_page = (ppn & ~low_mask(level)) | (vpn & low_mask(level));
      break;
    end
    if (s1_level < 0) return fault_of(CAUSE_S1_PAGE_FAULT, 0, 0);

    result.entry = '0;
    result.entry.vmid = ctx.vmid;
    result.entry.asid = ctx.asid;
    result.entry.is_global = global_bit;
    result.entry.s1_size = page_size_e'(s1_level);

    if (ctx.mode != MODE_NESTED) begin
      result.ok = 1;
      result.missing = !s1_pte[6] || (access.write && !s1_pte[7]);
      result.entry.kind = KIND_S1;
      result.entry.size = page_size_e'(s1_level);
      result.entry.vpn = TAG_VPN_W'(vpn & ~low_mask(s1_level));
      result.entry.ppn = PPN_W'(out_page & ~low_mask(s1_level));
      result.entry.perm = perm_of(s1_pte);
      result.entry.dirty = s1_pte[7];
      return result;
    end

    s2 = stage2(memory, ctx, out_page, P_FINAL, access, ade, as_of);
    if (s2.access_fault) return fault_of(CAUSE_ACCESS_FAULT, 0, 0);
    if (s2.fault) return fault_of(CAUSE_GUEST_PAGE_FAULT, 0, out_page);
    missing |= s2.missing;
    if (!s1_pte[6] || (access.write && !s1_pte[7])) begin
      stage_t ad;
      missing = 1;
      ad = stage2(memory, ctx, table_ppn, P_AD_TABLE, access, ade, as_of);
      if (ad.access_fault) return fault_of(CAUSE_ACCESS_FAULT, 0, 0);
      if (ad.fault) return fault_of(CAUSE_GUEST_PAGE_FAULT, 1, table_ppn);
    end
    size = (s1_level < s2.level) ? s1_level : s2.level;
    result.ok = 1;
    result.missing = missing;
    result.entry.kind = KIND_NESTED;
    result.entry.size = page_size_e'(size);
    result.entry.vpn = TAG_VPN_W'(vpn & ~low_mask(size));
    result.entry.ppn = PPN_W'(s2.spa & ~low_mask(size));
    result.entry.perm = perm_of(s1_pte) & perm_of(s2.pte);
    result.entry.dirty = s1_pte[7] && s2.pte[7];
    return result;
  endfunction

endpackage
