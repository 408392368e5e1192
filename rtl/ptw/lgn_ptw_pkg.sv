package lgn_ptw_pkg;

  import lgn_pkg::*;

  localparam int unsigned LEVEL_W = 2;
  localparam int unsigned INDEX_W = 9;
  localparam int unsigned ROOT_INDEX_W = 11;
  localparam int unsigned PTE_PPN_W = 44;
  localparam int unsigned WAITERS = 4;
  localparam int unsigned WAITER_W = 2;
  localparam int unsigned WAITER_COUNT_W = 3;

  localparam logic [LEVEL_W-1:0] SV39_TOP = 2'd2;
  localparam logic [LEVEL_W-1:0] SV48_TOP = 2'd3;

  typedef enum logic [3:0] {
    WS_IDLE           = 4'd0,
    WS_S1_LOOKUP      = 4'd1,
    WS_S1_LOOKUP_WAIT = 4'd2,
    WS_S1_READ        = 4'd3,
    WS_S1_READ_WAIT   = 4'd4,
    WS_S2_LOOKUP      = 4'd5,
    WS_S2_LOOKUP_WAIT = 4'd6,
    WS_S2_READ        = 4'd7,
    WS_S2_READ_WAIT   = 4'd8,
    WS_UPDATE         = 4'd9,
    WS_UPDATE_WAIT    = 4'd10,
    WS_RESPOND        = 4'd11
  } walk_state_e;

  // why a guest physical page is being translated at stage 2
  typedef enum logic [1:0] {
    S2_TABLE    = 2'd0,
    S2_FINAL    = 2'd1,
    S2_AD_TABLE = 2'd2
  } s2_purpose_e;

  // what an accessed/dirty update writes
  typedef enum logic [1:0] {
    UPD_S1_LEAF  = 2'd0,
    UPD_TABLE_A  = 2'd1,
    UPD_S2_FINAL = 2'd2,
    UPD_TABLE_D  = 2'd3
  } update_kind_e;

  // one request waiting on a walk
  typedef struct packed {
    xreq_t req;
    logic  ctx_stall;
    logic  ctx_suppress;
    logic  ctx_pide;
    logic  ctx_pre;
  } waiter_t;

  // walk key and context
  typedef struct packed {
    ctx_mode_e mode;
    s1_fmt_e s1_fmt;
    s2_fmt_e s2_fmt;
    logic ade;
    logic sum;
    logic prefetch;
    logic [VMID_W-1:0] vmid;
    logic [ASID_W-1:0] asid;
    logic [PPN_W-1:0] s1_root;
    logic [PPN_W-1:0] s2_root;
    logic [VPN_W-1:0] vpn;
    access_t access;
    logic [CTX_IDX_W-1:0] ctx_idx;
  } walk_key_t;

  typedef struct packed {
    walk_state_e state;
    logic stale;
    walk_key_t key;

    // next read
    logic [PA_W-1:0] pte_addr;

    // stage 1
    logic [LEVEL_W-1:0] s1_level;
    logic [GPPN_W-1:0] s1_table;
    logic s1_global;
    logic table_kept;
    logic table_dirty;
    logic table_update;
    logic [LEVEL_W-1:0] table_level;
    pte_t s1_pte;
    logic [PA_W-1:0] s1_pte_addr;
    logic s1_update;

    // stage 2
    s2_purpose_e s2_purpose;
    logic [LEVEL_W-1:0] s2_level;
    logic [GPPN_W-1:0] s2_gppn;
    logic [PPN_W-1:0] s2_spa;
    logic [GPPN_W-1:0] final_gppn;
    logic [LEVEL_W-1:0] s2_leaf_level;
    pte_t s2_pte;
    logic [PA_W-1:0] s2_pte_addr;
    logic s2_update;

    // accessed/dirty update
    update_kind_e update_kind;
    logic [PA_W-1:0] update_addr;
    pte_t update_compare;
    logic update_dirty;

    // outcome
    logic [PPN_W-1:0] result_ppn;
    logic fault;
    fault_cause_e cause;
    logic s1_table_fault;
    logic [VPN_W-1:0] fault_gppn;
  } walk_slot_t;

  // what the answer and the fill need of a finished walk
  typedef struct packed {
    logic stale;
    logic pin;
    logic filled;
    tlb_replace_t replace;
    logic fault;
    fault_cause_e cause;
    logic s1_table_fault;
    logic [VPN_W-1:0] fault_gppn;
    ctx_mode_e mode;
    logic [VMID_W-1:0] vmid;
    logic [ASID_W-1:0] asid;
    logic [TAG_VPN_W-1:0] vpn;
    logic [CTX_IDX_W-1:0] ctx_idx;
    logic [PPN_W-1:0] ppn;
    logic [LEVEL_W-1:0] s1_level;
    logic [LEVEL_W-1:0] s2_level;
    perm_t s1_perm;
    perm_t s2_perm;
    logic s1_dirty;
    logic s2_dirty;
    logic s1_global;
  } walk_result_t;

  function automatic logic [LEVEL_W-1:0] s1_top(input s1_fmt_e fmt);
    return (fmt == S1_SV48) ? SV48_TOP : SV39_TOP;
  endfunction

  function automatic logic [LEVEL_W-1:0] s2_top(input s2_fmt_e fmt);
    return (fmt == S2_SV48X4) ? SV48_TOP : SV39_TOP;
  endfunction

  // low page-number bits inside a page of the level
  function automatic logic [PTE_PPN_W-1:0] level_mask(input logic [LEVEL_W-1:0] level);
    logic [PTE_PPN_W-1:0] mask;
    mask = '0;
    for (int unsigned l = 1; l < 4; l++) begin
      if (level == LEVEL_W'(l)) begin
        mask = ~({PTE_PPN_W{1'b1}} << (INDEX_W * l));
      end
    end
    return mask;
  endfunction

  function automatic logic [INDEX_W-1:0] s1_index(input logic [VPN_W-1:0] vpn,
                                                  input logic [LEVEL_W-1:0] level);
    logic [INDEX_W-1:0] index;
    index = vpn[INDEX_W-1:0];
    for (int unsigned l = 1; l < 4; l++) begin
      if (level == LEVEL_W'(l)) begin
        index = vpn[INDEX_W*l+:INDEX_W];
      end
    end
    return index;
  endfunction

  // stage-2 index, two bits wider at the root
  function automatic logic [ROOT_INDEX_W-1:0] s2_index(
      input logic [GPPN_W-1:0] gppn, input logic [LEVEL_W-1:0] level, input s2_fmt_e fmt);
    logic [ROOT_INDEX_W-1:0] index;
    index = ROOT_INDEX_W'(gppn[INDEX_W-1:0]);
    for (int unsigned l = 1; l < 4; l++) begin
      if (level == LEVEL_W'(l)) begin
        index = ROOT_INDEX_W'(gppn[INDEX_W*l+:INDEX_W]);
        if (level == s2_top(fmt)) begin
          index = gppn[INDEX_W*l+:ROOT_INDEX_W];
        end
      end
    end
    return index;
  endfunction

  // a guest physical page beyond the stage-2 format
  function automatic logic gppn_out_of_range(input logic [VPN_W-1:0] gppn, input s2_fmt_e fmt);
    logic [VPN_W-1:0] limit;
    limit = (fmt == S2_SV48X4) ? ({VPN_W{1'b1}} << (GPA_W - PAGE_W)) :
        ({VPN_W{1'b1}} << (INDEX_W * 2 + ROOT_INDEX_W));
    return (gppn & limit) != '0;
  endfunction

  function automatic logic [PA_W-1:0] table_entry_addr(input logic [PPN_W-1:0] table_ppn,
                                                       input logic [INDEX_W-1:0] index);
    return {table_ppn, index, 3'b000};
  endfunction

  // the stage-2 root is 16 KiB, so its two low page bits are zero and the index fills them
  function automatic logic [PA_W-1:0] s2_entry_addr(input logic [PPN_W-1:0] table_ppn,
                                                    input logic [ROOT_INDEX_W-1:0] index);
    return {table_ppn, 12'h000} | {{(PA_W - ROOT_INDEX_W - 3) {1'b0}}, index, 3'b000};
  endfunction

  function automatic pte_t set_accessed(input pte_t pte, input logic dirty);
    pte_t result;
    result   = pte;
    result.a = 1'b1;
    result.d = pte.d | dirty;
    return result;
  endfunction

  function automatic logic s1_allows(input perm_t perm, input access_t access, input logic sum);
    logic fetch;
    logic allowed;
    fetch   = access.exec && !access.write;
    allowed = access.write ? perm.w : (fetch ? perm.x : perm.r);
    if (!access.priv) begin
      allowed = allowed && perm.u;
    end else begin
      allowed = allowed && (!perm.u || (sum && !fetch));
    end
    return allowed;
  endfunction

  // stage 2 checks every access as unprivileged
  function automatic logic s2_allows(input perm_t perm, input s2_purpose_e purpose,
                                     input logic write, input logic exec);
    logic allowed;
    case (purpose)
      S2_TABLE: allowed = perm.r;
      S2_AD_TABLE: allowed = perm.w;
      default: allowed = write ? perm.w : ((exec && !write) ? perm.x : perm.r);
    endcase
    return allowed && perm.u;
  endfunction

  // walk steps shared by the lookup, PTE and update stages
  function automatic walk_slot_t fault_slot(input walk_slot_t slot, input fault_cause_e cause,
                                            input logic s1_table, input logic [VPN_W-1:0] gppn);
    walk_slot_t next;
    next = slot;
    next.state = WS_RESPOND;
    next.fault = 1'b1;
    next.cause = cause;
    next.s1_table_fault = s1_table;
    next.fault_gppn = gppn;
    return next;
  endfunction

  // the fault record keeps the whole guest page, also beyond the stage-2 format
  function automatic walk_slot_t start_s2(input walk_slot_t slot, input logic [VPN_W-1:0] gppn,
                                          input s2_purpose_e purpose);
    walk_slot_t next;
    next = slot;
    if (gppn_out_of_range(gppn, slot.key.s2_fmt)) begin
      next = fault_slot(slot, CAUSE_GUEST_PAGE_FAULT, purpose != S2_FINAL, gppn);
    end else begin
      next.s2_purpose = purpose;
      next.s2_gppn = gppn[GPPN_W-1:0];
      next.state = WS_S2_LOOKUP;
    end
    return next;
  endfunction

  function automatic walk_slot_t s1_read_at(input walk_slot_t slot,
                                            input logic [PPN_W-1:0] table_ppn);
    walk_slot_t next;
    next = slot;
    next.pte_addr = table_entry_addr(table_ppn, s1_index(slot.key.vpn, slot.s1_level));
    next.state = WS_S1_READ;
    return next;
  endfunction

  function automatic walk_slot_t s2_read_at(input walk_slot_t slot,
                                            input logic [PPN_W-1:0] table_ppn);
    walk_slot_t next;
    next = slot;
    next.pte_addr =
        s2_entry_addr(table_ppn, s2_index(slot.s2_gppn, slot.s2_level, slot.key.s2_fmt));
    next.state = WS_S2_READ;
    return next;
  endfunction

  // read the stage-1 table, in nested mode after its page has passed stage 2
  function automatic walk_slot_t s1_table_ready(input walk_slot_t slot);
    walk_slot_t next;
    if (slot.key.mode == MODE_NESTED) begin
      next = start_s2(slot, VPN_W'(slot.s1_table), S2_TABLE);
    end else begin
      next = s1_read_at(slot, slot.s1_table[PPN_W-1:0]);
    end
    return next;
  endfunction

  function automatic walk_slot_t begin_update(input walk_slot_t slot, input update_kind_e kind,
                                              input logic [PA_W-1:0] addr, input pte_t pte,
                                              input logic dirty);
    walk_slot_t next;
    next = slot;
    next.update_kind = kind;
    next.update_addr = addr;
    next.update_compare = pte;
    next.update_dirty = dirty;
    next.state = WS_UPDATE;
    return next;
  endfunction

  // updates in walk order once every check has passed, then the answer
  function automatic walk_slot_t next_update(input walk_slot_t slot);
    walk_slot_t next;
    next = slot;
    if (slot.table_update != '0) begin
      next = begin_update(slot, UPD_TABLE_D, slot.update_addr, slot.update_compare, 1'b1);
    end else if (slot.s1_update) begin
      next = begin_update(slot, UPD_S1_LEAF, slot.s1_pte_addr, slot.s1_pte, slot.key.access.write);
    end else if (slot.s2_update) begin
      next = begin_update(slot, UPD_S2_FINAL, slot.s2_pte_addr, slot.s2_pte, slot.key.access.write);
    end else begin
      next.state = WS_RESPOND;
    end
    return next;
  endfunction

  // walk-cache answer for a slot waiting on its lookup
  function automatic walk_slot_t apply_lookup(
      input walk_slot_t slot, input logic hit, input logic [LEVEL_W-1:0] level,
      input logic [GPPN_W-1:0] ppn, input logic is_global, input logic page_hit,
      input logic [PPN_W-1:0] page_ppn, input logic page_write);
    walk_slot_t next;
    next = slot;
    if (slot.state == WS_S1_LOOKUP_WAIT) begin
      if (hit) begin
        next.s1_level  = level - 1'b1;
        next.s1_table  = ppn;
        next.s1_global = is_global;
      end else begin
        next.s1_level  = s1_top(slot.key.s1_fmt);
        next.s1_table  = GPPN_W'(slot.key.s1_root);
        next.s1_global = 1'b0;
      end
      next = s1_table_ready(next);
    end else if (page_hit && slot.s2_purpose == S2_TABLE) begin
      next.s2_spa = page_ppn;
      next.table_kept = 1'b0;
      next.table_dirty = page_write;
      next = s1_read_at(next, page_ppn);
    end else if (page_hit && page_write && slot.s2_purpose == S2_AD_TABLE) begin
      next.table_dirty = 1'b1;
      next.table_update = 1'b0;
      next = start_s2(next, VPN_W'(slot.final_gppn), S2_FINAL);
    end else if (hit) begin
      next.s2_level = level - 1'b1;
      next = s2_read_at(next, ppn[PPN_W-1:0]);
    end else begin
      next.s2_level = s2_top(slot.key.s2_fmt);
      next = s2_read_at(next, slot.key.s2_root);
    end
    return next;
  endfunction

  // end of an AtomicCompare, which goes on, restarts from the changed PTE or faults
  function automatic walk_slot_t apply_update(input walk_slot_t slot, input logic err,
                                              input logic [MEM_DATA_W-1:0] original);
    walk_slot_t next;
    next = slot;
    if (err) begin
      next = fault_slot(slot, CAUSE_ACCESS_FAULT, 1'b0, '0);
    end else if (original != slot.update_compare) begin
      next.pte_addr = slot.update_addr;
      case (slot.update_kind)
        UPD_S1_LEAF: begin
          next.state = WS_S1_READ;
          next.s1_update = 1'b0;
          next.s2_update = 1'b0;
        end
        UPD_S2_FINAL: begin
          next.state = WS_S2_READ;
          next.s2_purpose = S2_FINAL;
          next.s2_gppn = slot.final_gppn;
          next.s2_level = slot.s2_leaf_level;
          next.s2_update = 1'b0;
        end
        default: begin
          next.state = WS_S2_READ;
          next.s2_purpose = S2_TABLE;
          next.s2_gppn = slot.s1_table;
          next.s2_level = slot.table_level;
        end
      endcase
    end else begin
      case (slot.update_kind)
        UPD_S1_LEAF: begin
          next.s1_pte = set_accessed(slot.update_compare, slot.update_dirty);
          next.s1_update = 1'b0;
          next = next_update(next);
        end
        UPD_S2_FINAL: begin
          next.s2_pte = set_accessed(slot.update_compare, slot.update_dirty);
          next.s2_update = 1'b0;
          next.state = WS_RESPOND;
        end
        UPD_TABLE_A: begin
          next.update_compare = set_accessed(slot.update_compare, 1'b0);
          next = s1_read_at(next, slot.s2_spa);
        end
        default: begin
          next.table_dirty = 1'b1;
          next.table_update = 1'b0;
          next = next_update(next);
        end
      endcase
    end
    return next;
  endfunction

  function automatic page_size_e smaller_size(input page_size_e a, input page_size_e b);
    return (a < b) ? a : b;
  endfunction

  // translation of a successful walk, page numbers aligned to the entry size
  function automatic tlb_entry_t walk_entry(
      input ctx_mode_e mode, input logic [VMID_W-1:0] vmid, input logic [ASID_W-1:0] asid,
      input logic [TAG_VPN_W-1:0] vpn, input logic [PPN_W-1:0] ppn,
      input logic [LEVEL_W-1:0] s1_level, input logic [LEVEL_W-1:0] s2_level, input perm_t s1_perm,
      input perm_t s2_perm, input logic s1_dirty, input logic s2_dirty, input logic s1_global);
    tlb_entry_t entry;
    page_size_e s1_size;
    page_size_e s2_size;
    logic [TAG_VPN_W-1:0] mask;
    s1_size = page_size_e'(s1_level);
    s2_size = page_size_e'(s2_level);
    entry = '0;
    entry.vmid = vmid;
    entry.asid = asid;
    case (mode)
      MODE_S2: begin
        entry.kind = KIND_S2;
        entry.size = s2_size;
        entry.s1_size = s2_size;
        entry.perm = s2_perm;
        entry.dirty = s2_dirty;
      end
      MODE_NESTED: begin
        entry.kind = KIND_NESTED;
        entry.size = smaller_size(s1_size, s2_size);
        entry.s1_size = s1_size;
        entry.is_global = s1_global;
        entry.perm = s1_perm & s2_perm;
        entry.dirty = s1_dirty && s2_dirty;
      end
      default: begin
        entry.kind = KIND_S1;
        entry.size = s1_size;
        entry.s1_size = s1_size;
        entry.is_global = s1_global;
        entry.perm = s1_perm;
        entry.dirty = s1_dirty;
      end
    endcase
    mask = TAG_VPN_W'(level_mask(LEVEL_W'(entry.size)));
    entry.vpn = vpn & ~mask;
    entry.ppn = ppn & ~mask[PPN_W-1:0];
    return entry;
  endfunction

endpackage
