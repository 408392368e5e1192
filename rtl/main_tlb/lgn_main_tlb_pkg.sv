package lgn_main_tlb_pkg;

  import lgn_pkg::*;

  localparam int unsigned PLRU_W = TLB_WAYS - 1;
  localparam int unsigned WAY_COUNT_W = $clog2(TLB_WAYS + 1);
  localparam int unsigned RSP_BUF_DEPTH = 2;
  localparam int unsigned RSP_COUNT_W = $clog2(RSP_BUF_DEPTH + 1);
  localparam int unsigned PROBE_SLOTS = 2;
  localparam int unsigned SCAN_WAIT_W = $clog2(SCAN_MIN_PERIOD);
  localparam int unsigned ENTRY_W = $bits(tlb_entry_t);

  // page number bits below each size
  localparam int unsigned SHIFT_2M = 9;
  localparam int unsigned SHIFT_1G = 18;
  localparam int unsigned SHIFT_512G = 27;

  typedef logic [TAG_VPN_W-1:0] tag_vpn_t;
  typedef logic [2*TLB_SET_W-1:0] index_vpn_t;

  // tag fields of an entry
  typedef struct packed {
    xlate_kind_e kind;
    logic [VMID_W-1:0] vmid;
    logic [ASID_W-1:0] asid;
    logic is_global;
    page_size_e size;
    tag_vpn_t vpn;
  } entry_tag_t;

  // what a request looks for
  typedef struct packed {
    xlate_kind_e kind;
    logic [VMID_W-1:0] vmid;
    logic [ASID_W-1:0] asid;
    tag_vpn_t vpn;
  } lookup_key_t;

  // what an invalidation covers
  typedef struct packed {
    inval_scope_e scope;
    logic asid_valid;
    logic [VMID_W-1:0] vmid;
    logic [ASID_W-1:0] asid;
    tag_vpn_t vpn;
  } inval_key_t;

  // set index at the full set count, an array of fewer sets takes its low bits
  function automatic logic [TLB_SET_W-1:0] set_index(input index_vpn_t vpn, input page_size_e size);
    return (size == PAGE_2M) ? vpn[SHIFT_2M+:TLB_SET_W] : vpn[TLB_SET_W-1:0];
  endfunction

  function automatic logic page_match(input tag_vpn_t a, input tag_vpn_t b, input page_size_e size);
    logic match;
    unique case (size)
      PAGE_4K: match = (a == b);
      PAGE_2M: match = (a[TAG_VPN_W-1:SHIFT_2M] == b[TAG_VPN_W-1:SHIFT_2M]);
      PAGE_1G: match = (a[TAG_VPN_W-1:SHIFT_1G] == b[TAG_VPN_W-1:SHIFT_1G]);
      default: match = (a[TAG_VPN_W-1:SHIFT_512G] == b[TAG_VPN_W-1:SHIFT_512G]);
    endcase
    return match;
  endfunction

  function automatic xlate_kind_e mode_kind(input ctx_mode_e mode);
    xlate_kind_e kind;
    unique case (mode)
      MODE_S2: kind = KIND_S2;
      MODE_NESTED: kind = KIND_NESTED;
      default: kind = KIND_S1;
    endcase
    return kind;
  endfunction

  // stage-2 entries ignore the ASID, global entries match every ASID of their VMID
  function automatic logic entry_match(input entry_tag_t tag, input lookup_key_t key);
    return (tag.kind == key.kind) && (tag.vmid == key.vmid) &&
        ((key.kind == KIND_S2) || tag.is_global || (tag.asid == key.asid)) &&
        page_match(tag.vpn, key.vpn, tag.size);
  endfunction

  function automatic logic perm_ok(input perm_t perm, input logic dirty, input xlate_kind_e kind,
                                   input access_t access, input logic sum);
    logic ok;
    logic fetch;
    fetch = access.exec && !access.write;
    if (access.write) begin
      ok = perm.r && perm.w && dirty;
    end else if (fetch) begin
      ok = perm.x;
    end else begin
      ok = perm.r;
    end
    if (kind != KIND_S2) begin
      if (!access.priv) begin
        ok = ok && perm.u;
      end else if (perm.u) begin
        ok = ok && sum && !fetch;
      end
    end
    return ok;
  endfunction

  // nested entries are matched on their stage-1 page size by address
  function automatic logic inval_match(input entry_tag_t tag, input page_size_e s1_size,
                                       input inval_key_t inval);
    logic stage1;
    logic same_vmid;
    logic match;
    page_size_e va_size;
    stage1 = (tag.kind == KIND_S1) || (tag.kind == KIND_NESTED);
    same_vmid = (tag.vmid == inval.vmid);
    va_size = (tag.kind == KIND_NESTED) ? s1_size : tag.size;
    unique case (inval.scope)
      INV_VA:
      match = stage1 && same_vmid && page_match(tag.vpn, inval.vpn, va_size) &&
          (!inval.asid_valid || (!tag.is_global && (tag.asid == inval.asid)));
      INV_GPA:
      match = same_vmid && ((tag.kind == KIND_NESTED) ||
                            ((tag.kind == KIND_S2) && page_match(tag.vpn, inval.vpn, tag.size)));
      INV_ASID: match = stage1 && same_vmid && !tag.is_global && (tag.asid == inval.asid);
      INV_VMID: match = same_vmid;
      INV_ALL: match = 1'b1;
      default: match = 1'b0;
    endcase
    return match;
  endfunction

  // a replace hint of the set array names the way and the page size class of its set
  localparam int unsigned REPLACE_2M_BIT = TLB_WAY_W;

  function automatic logic [TLB_REPLACE_IDX_W-1:0] set_replace_index(
      input logic size_2m, input logic [TLB_WAY_W-1:0] way);
    return TLB_REPLACE_IDX_W'({size_2m, way});
  endfunction

  // tree PLRU over four ways: bit 2 picks the half, bits 1 and 0 the way in it
  function automatic logic [TLB_WAY_W-1:0] plru_victim(input logic [PLRU_W-1:0] plru);
    return plru[2] ? {1'b1, plru[0]} : {1'b0, plru[1]};
  endfunction

  function automatic logic [PLRU_W-1:0] plru_touch(input logic [PLRU_W-1:0] plru,
                                                   input logic [TLB_WAY_W-1:0] way);
    logic [PLRU_W-1:0] next;
    next = plru;
    next[2] = !way[1];
    if (way[1]) begin
      next[0] = !way[0];
    end else begin
      next[1] = !way[0];
    end
    return next;
  endfunction

  function automatic logic [TLB_WAY_W-1:0] lowest_way(input logic [TLB_WAYS-1:0] ways);
    logic [TLB_WAY_W-1:0] way;
    way = '0;
    for (int w = TLB_WAYS - 1; w >= 0; w--) begin
      if (ways[w]) begin
        way = TLB_WAY_W'(w);
      end
    end
    return way;
  endfunction

endpackage
