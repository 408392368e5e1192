module lgn_main_tlb_formal_chk
  import lgn_pkg::*;
  import lgn_main_tlb_pkg::*;
#(
    parameter int unsigned SP_ENTRIES = lgn_pkg::SP_ENTRIES,
    parameter int unsigned TLB_SETS   = lgn_pkg::TLB_SETS,
    parameter int unsigned TLB_SET_W  = $clog2(TLB_SETS)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic       rsp_valid,
    input crsp_t      rsp,
    input logic       inval_valid,
    input inval_t     inval,
    input logic       fill_valid,
    input tlb_entry_t fill,

    input logic request_in,
    input logic credit_valid,
    input logic walk_valid,
    input logic walk_pin,

    input logic probe_busy,
    input logic rsp_held,

    // update port and its events
    input logic                         sticky_event,
    input logic         [CTX_IDX_W-1:0] sticky_idx,
    input page_size_e                   sticky_size,
    input logic                         predictor_event,
    input logic         [CTX_IDX_W-1:0] predictor_idx,
    input logic                         predictor_2m,
    input logic                         update_valid,
    input pred_update_t                 update,

    input logic                  set_fill,
    input logic                  set_fill_pinned,
    input logic                  sp_fill,
    input logic [SP_ENTRIES-1:0] sp_pinned,
    input logic [SP_ENTRIES-1:0] sp_victim,

    // invalidation state
    input logic                       inval_now,
    input logic                       filter,
    input inval_key_t                 filter_key,
    input logic       [          1:0] inval_phase,
    input logic       [          1:0] inval_walk,
    input logic                       step_pending,
    input logic       [TLB_SET_W-1:0] next_set,
    input logic                       probe_second,
    input logic                       scan_compare,
    input logic                       compare_last,
    input logic       [TLB_SET_W-1:0] compare_set,
    input logic                       split_seen,

    // compare stage and second-probe slots
    input logic                 lookup_read,
    input logic [TLB_SET_W-1:0] lookup_set,
    input logic                 resolved_pin_limit,
    input logic [          1:0] probe_valid,
    input logic [          1:0] probe_lookup,

    // array rows: the row read for the compare stage, and the fill written
    input logic       [TLB_SET_W-1:0] read_set,
    input logic       [ TLB_WAYS-1:0] read_valid,
    input logic       [ TLB_WAYS-1:0] row_valid,
    input tlb_entry_t [ TLB_WAYS-1:0] read_data,
    input logic       [TLB_SET_W-1:0] fill_set,
    input logic       [TLB_WAY_W-1:0] fill_way,
    input tlb_entry_t                 fill_entry,

    // superpage entries and the response buffer
    input logic       [ SP_ENTRIES-1:0] sp_valid,
    input tlb_entry_t                   sp_entries   [   SP_ENTRIES],
    input crsp_t                        rsp_slots    [RSP_BUF_DEPTH],
    input logic       [RSP_COUNT_W-1:0] rsp_count,
    input logic                         rsp_read_ptr,
    input logic                         rsp_write_ptr
);

  localparam int unsigned REFILLS = 8;

  // the entry's page holds the named page
  function automatic logic holds(input tlb_entry_t entry, input logic [TAG_VPN_W-1:0] vpn,
                                 input page_size_e size);
    logic [TAG_VPN_W-1:0] keep;
    case (size)
      PAGE_4K: keep = '1;
      PAGE_2M: keep = {TAG_VPN_W{1'b1}} << 9;
      PAGE_1G: keep = {TAG_VPN_W{1'b1}} << 18;
      default: keep = {TAG_VPN_W{1'b1}} << 27;
    endcase
    return ((vpn ^ entry.vpn) & keep) == '0;
  endfunction

  // scope of each invalidation, as the specification gives it
  function automatic logic covered(input tlb_entry_t entry, input inval_t key);
    logic stage1;
    logic same_vmid;
    stage1 = entry.kind == KIND_S1 || entry.kind == KIND_NESTED;
    same_vmid = entry.vmid == key.vmid;
    case (key.scope)
      INV_VA:
      return stage1 && same_vmid && holds(
          entry, key.vpn, (entry.kind == KIND_NESTED) ? entry.s1_size : entry.size
      ) && (!key.asid_valid || (!entry.is_global && entry.asid == key.asid));
      INV_GPA:
      return same_vmid && (entry.kind == KIND_NESTED || (entry.kind == KIND_S2 && holds(
          entry, key.vpn, entry.size
      )));
      INV_ASID: return stage1 && same_vmid && !entry.is_global && entry.asid == key.asid;
      INV_VMID: return same_vmid;
      INV_ALL: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic same_tag(input tlb_entry_t a, input tlb_entry_t b);
    return a.kind == b.kind && a.vmid == b.vmid && a.asid == b.asid &&
        a.is_global == b.is_global && a.size == b.size && a.s1_size == b.s1_size && a.vpn == b.vpn;
  endfunction

  // the last invalidation that passed, and the fills that arrived after it
  logic                     last_valid;
  inval_t                   last;
  tlb_entry_t [REFILLS-1:0] refill;
  logic       [REFILLS-1:0] refill_valid;
  logic                     refill_overflow;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      last_valid <= 1'b0;
      refill_valid <= '0;
      refill_overflow <= 1'b0;
    end else if (inval_valid) begin
      last_valid <= 1'b1;
      last <= inval;
      refill_valid <= '0;
      refill_overflow <= 1'b0;
    end else if (fill_valid && last_valid && covered(fill, last)) begin
      if (&refill_valid) begin
        refill_overflow <= 1'b1;
      end else begin
        for (int i = 0; i < REFILLS; i++) begin
          if (!refill_valid[i] && (i == 0 || refill_valid[i-1])) begin
            refill_valid[i] <= 1'b1;
            refill[i] <= fill;
          end
        end
      end
    end
  end

  logic rsp_entry;
  logic refilled;

  assign rsp_entry = rsp_valid && rsp.kind == CRSP_XLATE && rsp.status inside {XS_OK, XS_PIN_LIMIT} &&
      rsp.entry.kind != KIND_BYPASS;

  function automatic logic seen(input logic [REFILLS-1:0] valid,
                                input tlb_entry_t [REFILLS-1:0] entries, input tlb_entry_t entry);
    logic found;
    found = 1'b0;
    for (int i = 0; i < REFILLS; i++) begin
      found = found || (valid[i] && same_tag(entries[i], entry));
    end
    return found;
  endfunction

  assign refilled = refill_overflow || seen(refill_valid, refill, rsp.entry);

  a_covered_gone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_entry && last_valid && covered(
      rsp.entry, last
  ) |-> refilled)
  else $error("response carries an entry that the last invalidation covered, with no fill since");

  // credits return as requests leave the stage, never held over a walk
  int credits_held;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      credits_held <= 0;
    end else begin
      credits_held <= credits_held + int'(request_in) - int'(credit_valid);
    end
  end

  a_credit_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_valid |-> credits_held != 0)
  else $error("credit returned with no request in the stage");

  a_credit_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credits_held <= 3)
  else $error("more credits held than requests fit in the stage");

  a_walk_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_valid && !walk_pin |-> credit_valid)
  else $error("request handed to the walker without its credit");

  // every update on its lane in the cycle after its event, and nothing else there
  pred_update_t update_expect;

  always_ff @(posedge clk_i) begin
    update_expect <= '0;
    if (rst_ni && sticky_event) begin
      update_expect.sticky <= '{
          valid: 1'b1,
          idx: sticky_idx,
          set_seen_4k: sticky_size == PAGE_4K,
          set_seen_2m: sticky_size == PAGE_2M
      };
    end
    if (rst_ni && predictor_event) begin
      update_expect.predictor <= '{valid: 1'b1, idx: predictor_idx, first_2m: predictor_2m};
    end
  end

  a_update_sticky :
  assert property (@(posedge clk_i) disable iff (!rst_ni) update.sticky == update_expect.sticky)
  else $error("sticky lane is not the fill of the cycle before");

  a_update_predictor :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      update.predictor == update_expect.predictor)
  else $error("predictor lane is not the second-probe hit of the cycle before");

  a_update_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      update_valid == (update.sticky.valid || update.predictor.valid))
  else $error("update port valid disagrees with its lanes");

  a_inval_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inval_valid |-> !probe_busy && !rsp_held)
  else $error("invalidation passed with an earlier request still in the stage");

  a_pin_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) set_fill |-> !set_fill_pinned)
  else $error("fill took a pinned way");

  a_sp_pin_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sp_fill |-> (sp_pinned & sp_victim) == '0)
  else $error("fill took a pinned superpage entry");

  // invariants of the gone proof, for every entry against the last invalidation

  localparam logic [1:0] PH_ACCEPTED = 2'd1;
  localparam logic [1:0] PH_ACTIVE = 2'd2;
  localparam logic [1:0] WALK_PROBE = 2'd1;
  localparam logic [1:0] WALK_SCAN = 2'd2;

  function automatic logic [TLB_SET_W-1:0] home_set(input tlb_entry_t entry);
    return TLB_SET_W'(set_index(entry.vpn[$bits(index_vpn_t)-1:0], entry.size));
  endfunction

  function automatic logic split(input tlb_entry_t entry);
    return entry.kind == KIND_NESTED && entry.s1_size > entry.size;
  endfunction

  function automatic logic kept(input tlb_entry_t entry);
    return !last_valid || !covered(entry, last) || refill_overflow ||
        seen(refill_valid, refill, entry);
  endfunction

  // sets the active invalidation has still to step or compare
  function automatic logic pending(input logic [TLB_SET_W-1:0] set);
    logic [TLB_SET_W-1:0] set_4k;
    logic [TLB_SET_W-1:0] set_2m;
    set_4k = TLB_SET_W'(set_index(filter_key.vpn[$bits(index_vpn_t)-1:0], PAGE_4K));
    set_2m = TLB_SET_W'(set_index(filter_key.vpn[$bits(index_vpn_t)-1:0], PAGE_2M));
    if (scan_compare && compare_set == set) begin
      return 1'b1;
    end else if (!step_pending) begin
      return 1'b0;
    end else if (inval_walk == WALK_SCAN) begin
      return set >= next_set;
    end else begin
      return set == set_2m || (!probe_second && set == set_4k);
    end
  endfunction

  // macro contents, written by fills
  tlb_entry_t shadow[TLB_SETS][TLB_WAYS];
  logic [TLB_WAYS-1:0] shadow_written[TLB_SETS];
  logic read_live;

  assign read_live = lookup_read || scan_compare;

  always_ff @(posedge clk_i) begin
    if (rst_ni && set_fill) begin
      shadow[fill_set][fill_way] <= fill_entry;
      shadow_written[fill_set][fill_way] <= 1'b1;
    end
  end

  logic read_same;
  logic read_home;
  logic read_gone;

  always_comb begin
    read_same = read_valid == row_valid;
    read_home = 1'b1;
    read_gone = 1'b1;
    for (int w = 0; w < TLB_WAYS; w++) begin
      if (read_valid[w]) begin
        if (!shadow_written[read_set][w] || shadow[read_set][w] != read_data[w]) begin
          read_same = 1'b0;
        end
        if (home_set(
                read_data[w]
            ) != read_set || !(read_data[w].size inside {PAGE_4K, PAGE_2M}) || (split(
                read_data[w]
            ) && !split_seen)) begin
          read_home = 1'b0;
        end
        if (!kept(read_data[w]) && !(filter && pending(read_set))) begin
          read_gone = 1'b0;
        end
      end
    end
  end

  a_gone_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_live |-> read_same &&
      (!scan_compare || compare_set == read_set) && (!lookup_read || lookup_set == read_set))
  else $error("compare stage row differs from the array");

  a_gone_home :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_live |-> read_home)
  else $error("valid way outside its own set, of a superpage size, or split while unrecorded");

  a_gone_array :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_live |-> read_gone)
  else $error("covered entry valid in a set that the last invalidation has scanned");

  a_gone_fill_home :
  assert property (@(posedge clk_i) disable iff (!rst_ni) set_fill |-> fill_set == home_set(
      fill_entry
  ) && fill_entry.size inside {PAGE_4K, PAGE_2M})
  else $error("fill written outside its own set or of a superpage size");

  a_gone_fill_queue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) set_fill |-> kept(fill_entry))
  else $error("fill queued before the last invalidation written after it");

  a_gone_scan :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!filter || (inval_phase == PH_ACTIVE && inval_walk inside {WALK_SCAN, WALK_PROBE} &&
      (step_pending || (scan_compare && compare_last)))) &&
      (!step_pending || filter) && (!scan_compare || filter) &&
      (!(scan_compare && compare_last) || !step_pending))
  else $error("scan state out of step with the filter");

  a_gone_inval_stage :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inval_now |->
      inval_phase == PH_ACCEPTED && !filter && !scan_compare && !step_pending)
  else $error("invalidation in the compare stage while another one is active");

  a_gone_resolved :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !resolved_pin_limit)
  else $error("resolved request with status PIN_LIMIT in the compare stage");

  a_gone_probe_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (probe_valid[0] || !probe_valid[1]) && ((probe_valid & ~probe_lookup) == '0))
  else $error("second-probe slots out of order or holding no lookup");

  a_gone_rsp_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_count <= RSP_COUNT_W'(RSP_BUF_DEPTH) && rsp_write_ptr == 1'(rsp_read_ptr + rsp_count))
  else $error("response buffer pointers disagree with its count");

  logic sp_gone;
  logic rsp_gone;
  logic held_entry;

  always_comb begin
    sp_gone = 1'b1;
    for (int i = 0; i < SP_ENTRIES; i++) begin
      if (sp_valid[i] && !kept(sp_entries[i])) begin
        sp_gone = 1'b0;
      end
    end
    rsp_gone = 1'b1;
    for (int i = 0; i < RSP_BUF_DEPTH; i++) begin
      held_entry = RSP_COUNT_W'(1'(i - int'(rsp_read_ptr))) < rsp_count &&
          rsp_slots[i].kind == CRSP_XLATE && rsp_slots[i].status inside {XS_OK, XS_PIN_LIMIT} &&
          rsp_slots[i].entry.kind != KIND_BYPASS;
      if (held_entry && !kept(rsp_slots[i].entry)) begin
        rsp_gone = 1'b0;
      end
    end
  end

  a_gone_superpage :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sp_gone)
  else $error("superpage entry that the last invalidation covered still valid");

  a_gone_rsp_buffer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_gone)
  else $error("held response carries an entry that the last invalidation covered");

endmodule
