module lgn_main_tlb_formal_chk
  import lgn_pkg::*;
#(
    parameter int unsigned SP_ENTRIES = lgn_pkg::SP_ENTRIES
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

    input logic                  set_fill,
    input logic                  set_fill_pinned,
    input logic                  sp_fill,
    input logic [SP_ENTRIES-1:0] sp_pinned,
    input logic [SP_ENTRIES-1:0] sp_victim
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

  a_inval_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inval_valid |-> !probe_busy && !rsp_held)
  else $error("invalidation passed with an earlier request still in the stage");

  a_pin_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) set_fill |-> !set_fill_pinned)
  else $error("fill took a pinned way");

  a_sp_pin_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sp_fill |-> (sp_pinned & sp_victim) == '0)
  else $error("fill took a pinned superpage entry");

endmodule
