module lgn_main_tlb_tb #(
    parameter int SETS = 512,
    parameter int SUPERPAGES = 16,
    parameter int FILL_DEPTH = 8
);

  import lgn_pkg::*;

  localparam int NUM_CTX = 6;
  localparam int SET_W = $clog2(SETS);
  localparam int PIN_WAYS = 2;
  localparam int SP_PINS = (SUPERPAGES / 2 < 8) ? SUPERPAGES / 2 : 8;

  typedef enum int {
    EXPECT_ANY,
    EXPECT_HIT,
    EXPECT_MISS
  } expect_e;

  typedef struct {
    pipe_op_t op;
    longint accept;
    expect_e expect_kind;
    int latency;
    bit accepted;
    bit done;
    bit want_valid;
    tlb_entry_t want;
  } op_rec_t;

  typedef struct {
    inval_t inval;
    longint accept;
    longint strobe;
    longint marker;
    longint done;
  } inval_rec_t;

  typedef struct {
    tlb_entry_t entry;
    longint added;
    longint removed;
  } shadow_t;

  typedef struct {
    tlb_entry_t entry;
    longint pinned;
  } pin_rec_t;

  typedef struct {
    tlb_fill_t fill;
    longint due;
    longint walked;
  } fill_job_t;

  typedef struct {
    ctx_mode_e mode;
    logic [VMID_W-1:0] vmid;
    logic [ASID_W-1:0] asid;
    logic sum;
    logic first_2m;
    logic seen_4k;
    logic seen_2m;
  } ctx_state_t;

  // clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  lgn_stream_if #(.T(pipe_op_t)) op_if ();
  lgn_stream_if #(.T(crsp_t)) rsp_if ();
  lgn_flow_if #(.T(walk_req_t)) walk_if ();
  lgn_flow_if #(.T(tlb_fill_t)) fill_if ();
  lgn_flow_if #(.T(pin_fill_t)) pin_fill_if ();
  lgn_flow_if #(.T(credit_t)) credit_if ();
  lgn_flow_if #(.T(pred_update_t)) pred_if ();
  lgn_flow_if #(.T(inval_t)) inval_if ();
  lgn_sync_status_if sync_if ();
  lgn_perf_if perf_if ();
  logic busy;

  // clock gate as the power controller drives it: busy, or a valid arriving
  logic gate_on = 1'b0;
  logic clk_enable;
  logic dut_clk;
  int   gated_cycles = 0;

  always @(negedge clk) clk_enable <= !gate_on || !rst_n || busy || op_if.valid || fill_if.valid;
  assign dut_clk = clk & clk_enable;

  lgn_main_tlb #(
      .TLB_SETS       (SETS),
      .SP_ENTRIES     (SUPERPAGES),
      .TLB_FILLQ_DEPTH(FILL_DEPTH)
  ) u_dut (
      .clk_i     (dut_clk),
      .rst_ni    (rst_n),
      .op_in     (op_if),
      .rsp_out   (rsp_if),
      .walk_out  (walk_if),
      .fill_in   (fill_if),
      .pin_fill  (pin_fill_if),
      .credit_out(credit_if),
      .pred_out  (pred_if),
      .inval_out (inval_if),
      .sync      (sync_if),
      .perf      (perf_if),
      .busy_o    (busy)
  );

  // model state
  longint now = 0;
  int errors = 0;
  ctx_state_t ctx[NUM_CTX];
  op_rec_t ops[int];
  inval_rec_t invals[$];
  shadow_t shadow[$];
  pin_rec_t pins[$];
  fill_job_t fill_jobs[$];
  pipe_op_t send_queue[$];
  int next_id = 1;
  int version[int];
  int credits_expected[NUM_PORTS];
  int credits_seen[NUM_PORTS];
  int lookups_expected = 0;
  int lookups_seen = 0;
  int hits_seen = 0;
  int hits_counted = 0;
  int sram_reads = 0;
  int sticky_expected[NUM_CTX][2];
  int sticky_seen[NUM_CTX][2];
  int guesses_seen = 0;
  int walks_seen = 0;
  int stale_walks = 0;
  int stale_rsps = 0;
  int dropped_fills = 0;
  longint last_inval_strobe = -1;
  int rsp_ready_pct = 100;
  int op_gap_pct = 0;
  int fill_delay_max = 20;
  bit walker_on = 1'b1;
  bit pin_model_on = 1'b1;
  bit hold_op_in_reset = 1'b0;
  bit paired_valid = 1'b0;
  int paired_delay = 0;
  tlb_fill_t paired_fill;

  // events the stimulus must reach, read from the design only to count them
  int cover_fill_forced = 0;
  int cover_scan_forced = 0;
  int cover_probe_second = 0;
  int cover_rsp_full = 0;
  int cover_pin_clash = 0;
  int cover_fill_hold = 0;
  int cover_hit_under_fill = 0;
  int cover_duplicate = 0;
  int cover_scan_due_full = 0;
  int cover_read_beside_probe = 0;
  int cover_pin_full = 0;
  int cover_lanes_apart = 0;
  int cover_lanes_same = 0;

  // update port model: the lanes due next cycle
  pred_update_t port_expect = '0;
  int sticky_lane_seen = 0;

  // second-probe hits followed from their responses, by request ID, with their context index
  int hit_watch[int];
  bit hit_due = 0;
  int hit_due_idx = 0;
  bit hold_check_on = 0;

  // cycles a waiting scan step has gone without the array
  int scan_wait = 0;

  // valid, pinned and PLRU bits of every set as the array's rules give them, moved by the writes
  // at the array's ports and checked at every fill
  logic [TLB_WAYS-1:0] row_valid[SETS];
  logic [TLB_WAYS-1:0] row_pinned[SETS];
  logic [TLB_WAYS-2:0] row_plru[SETS];
  tlb_entry_t row_entry[SETS][TLB_WAYS];

  // PIN fills and fills that name a way: arrivals queued in the model, and the report due
  tlb_fill_t model_queue[$];
  int pin_waiting = 0;
  bit pin_due = 0;
  pin_fill_status_e pin_due_status;
  int pin_reports[pin_fill_status_e];
  int replace_taken = 0;
  int replace_pinned_taken = 0;
  walk_req_t last_walk;
  bit hint_expected = 0;
  bit last_fill_pinned = 0;
  int cover_pin_then_fill = 0;
  bit row_read_seen = 0;
  int row_read_set = 0;
  int row_written[$];
  int row_fills = 0;

  // writes of the cycle before, and the fills that followed them into the same set
  bit last_touch = 0;
  bit last_pin = 0;
  bit last_clear = 0;
  bit last_fill = 0;
  int last_update_set = -1;
  int last_fill_set = -1;
  int cover_behind_touch = 0;
  int cover_behind_pin = 0;
  int cover_behind_clear = 0;
  int cover_behind_fill = 0;
  int cover_clear_all_queued = 0;

  task automatic fail(input string msg);
    errors++;
    if (errors < 40) $display("FAIL t=%0d %s", now, msg);
  endtask

  // reference rules, written from the contract
  function automatic int size_shift(input page_size_e size);
    case (size)
      PAGE_4K: return 0;
      PAGE_2M: return 9;
      PAGE_1G: return 18;
      default: return 27;
    endcase
  endfunction

  function automatic bit same_page(input logic [TAG_VPN_W-1:0] a, input logic [TAG_VPN_W-1:0] b,
                                   input page_size_e size);
    return (a >> size_shift(size)) == (b >> size_shift(size));
  endfunction

  function automatic xlate_kind_e kind_of(input ctx_mode_e mode);
    if (mode == MODE_S2) return KIND_S2;
    if (mode == MODE_NESTED) return KIND_NESTED;
    return KIND_S1;
  endfunction

  function automatic bit model_match(input tlb_entry_t e, input pipe_op_t op);
    xlate_kind_e kind;
    kind = kind_of(op.ctx.mode);
    if (e.kind != kind || e.vmid != op.ctx.vmid) return 0;
    if (kind != KIND_S2 && !e.is_global && e.asid != op.ctx.asid) return 0;
    return same_page(e.vpn, op.req.req.vpn[TAG_VPN_W-1:0], e.size);
  endfunction

  function automatic bit model_perm(input tlb_entry_t e, input access_t a, input logic sum);
    bit ok;
    if (a.write) ok = e.perm.r && e.perm.w && e.dirty;
    else if (a.exec) ok = e.perm.x;
    else ok = e.perm.r;
    if (e.kind != KIND_S2) begin
      if (!a.priv) ok = ok && e.perm.u;
      else if (e.perm.u) ok = ok && sum && !(a.exec && !a.write);
    end
    return ok;
  endfunction

  function automatic bit model_covers(input tlb_entry_t e, input inval_t inv);
    bit s1;
    s1 = (e.kind == KIND_S1) || (e.kind == KIND_NESTED);
    case (inv.scope)
      INV_VA:
      return s1 && e.vmid == inv.vmid && same_page(
          e.vpn, inv.vpn, (e.kind == KIND_NESTED) ? e.s1_size : e.size
      ) && (!inv.asid_valid || (!e.is_global && e.asid == inv.asid));
      INV_GPA:
      return e.vmid == inv.vmid && (e.kind == KIND_NESTED || (e.kind == KIND_S2 && same_page(
          e.vpn, inv.vpn, e.size
      )));
      INV_ASID: return s1 && e.vmid == inv.vmid && !e.is_global && e.asid == inv.asid;
      INV_VMID: return e.vmid == inv.vmid;
      INV_ALL: return 1;
      default: return 0;
    endcase
  endfunction

  function automatic int set_of(input tlb_entry_t e);
    return (e.size == PAGE_2M) ? int'(e.vpn[9+:SET_W]) : int'(e.vpn[SET_W-1:0]);
  endfunction

  function automatic tlb_fill_t fill_of(input tlb_entry_t e, input logic [CTX_IDX_W-1:0] idx,
                                        input bit pin = 0, input tlb_replace_t replace = '0);
    tlb_fill_t f;
    f = '0;
    f.entry = e;
    f.ctx_idx = idx;
    f.pin = pin;
    f.replace = replace;
    return f;
  endfunction

  // page tables: the page size follows the 1 GiB region of the address
  function automatic bit page_table(input int c, input logic [TAG_VPN_W-1:0] vpn,
                                    output tlb_entry_t e);
    logic [8:0] gig;
    int ver;
    gig = vpn[26:18];
    e = '0;
    e.kind = kind_of(ctx[c].mode);
    e.vmid = ctx[c].vmid;
    e.asid = (e.kind == KIND_S2) ? '0 : ctx[c].asid;
    e.vpn = vpn;
    if (vpn[37:27] == 11'd1) e.size = PAGE_512G;
    else if (gig >= 9'd3) e.size = PAGE_1G;
    else if (gig == 9'd2) e.size = PAGE_2M;
    else e.size = PAGE_4K;
    e.s1_size = e.size;
    if (e.kind == KIND_NESTED && gig == 9'd1) e.s1_size = PAGE_2M;
    if (e.kind == KIND_NESTED && gig == 9'd2 && vpn[17]) e.s1_size = PAGE_1G;
    e.is_global = (e.kind == KIND_S1) && (vpn[17:9] == 9'd5);
    ver = version.exists(int'(e.vmid)) ? version[int'(e.vmid)] : 0;
    e.ppn = PPN_W'({ver[7:0], 4'(c), vpn[27:0]} >> size_shift(e.size)) << size_shift(e.size);
    e.perm = '{r: 1'b1, w: 1'b1, x: 1'b1, u: 1'b1};
    e.dirty = 1'b1;
    if (vpn[5:0] == 6'd62) e.perm.w = 1'b0;
    if (vpn[5:0] == 6'd63) e.dirty = 1'b0;
    return 1;
  endfunction

  // tree PLRU: bit 2 picks the upper half, bit 0 way 3 over way 2, bit 1 way 1 over way 0
  function automatic int model_plru_way(input logic [TLB_WAYS-2:0] plru);
    if (plru[2]) return plru[0] ? 3 : 2;
    return plru[1] ? 1 : 0;
  endfunction

  function automatic logic [TLB_WAYS-2:0] model_plru_used(input logic [TLB_WAYS-2:0] plru,
                                                          input int way);
    logic [TLB_WAYS-2:0] next;
    next = plru;
    if (way >= 2) begin
      next[2] = 1'b0;
      next[0] = (way == 2);
    end else begin
      next[2] = 1'b1;
      next[1] = (way == 0);
    end
    return next;
  endfunction

  function automatic int model_victim(input logic [TLB_WAYS-1:0] valid,
                                      input logic [TLB_WAYS-1:0] pinned,
                                      input logic [TLB_WAYS-2:0] plru);
    int way;
    for (int w = 0; w < TLB_WAYS; w++) if (!valid[w]) return w;
    way = model_plru_way(plru);
    if (!pinned[way]) return way;
    for (int w = 0; w < TLB_WAYS; w++) if (!pinned[w]) return w;
    return -1;
  endfunction

  // a fill written while an invalidation that covers it still scans may be cleared by the scan
  function automatic bit scan_covers(input tlb_entry_t e);
    foreach (invals[i]) begin
      if (invals[i].strobe >= 0 && invals[i].done < 0 && model_covers(e, invals[i].inval)) return 1;
    end
    return 0;
  endfunction

  // the named way while its pin bit is the one the lookup saw, else the ordinary victim
  function automatic bit replace_here(input tlb_fill_t f, input int set);
    if (!f.replace.valid || f.replace.superpage || f.replace.index[3]) return 0;
    if (f.replace.index[2] != (f.entry.size == PAGE_2M)) return 0;
    return row_pinned[set][f.replace.index[1:0]] == f.replace.pinned;
  endfunction

  function automatic int ones(input logic [TLB_WAYS-1:0] ways);
    int count;
    count = 0;
    for (int w = 0; w < TLB_WAYS; w++) count += int'(ways[w]);
    return count;
  endfunction

  function automatic int sp_pin_count();
    int count;
    count = 0;
    foreach (pins[i]) if (pins[i].entry.size > PAGE_2M) count++;
    return count;
  endfunction

  // a pinned entry replaced by its refill keeps its place in the pin list
  task automatic pin_replaced(input tlb_entry_t old, input tlb_entry_t entry);
    for (int i = pins.size() - 1; i >= 0; i--) if (pins[i].entry == old) pins.delete(i);
    pins.push_back('{entry: entry, pinned: now});
  endtask

  // Fills at the port: superpage fills are written at once, others queue in order. The report of
  // a PIN fill is due one cycle after its end.
  task automatic model_arrivals();
    tlb_fill_t f;
    int index;
    bit take;
    bit pinned;
    if (pin_due) begin
      if (!pin_fill_if.valid || pin_fill_if.data.status != pin_due_status) begin
        fail($sformatf("PIN fill report valid %0d status %s, expected %s", pin_fill_if.valid,
                       pin_fill_if.data.status.name(), pin_due_status.name()));
      end else begin
        pin_reports[pin_due_status]++;
      end
      pin_waiting--;
    end else if (pin_fill_if.valid) begin
      fail("PIN fill report without a PIN fill");
    end
    pin_due = 0;
    if (inval_if.valid) begin
      foreach (model_queue[i]) begin
        if (model_queue[i].pin) begin
          pin_due = 1;
          pin_due_status = PIN_FILL_DROPPED;
        end
      end
      model_queue.delete();
    end
    if (!fill_if.valid) return;
    f = fill_if.data;
    if (f.pin) pin_waiting++;
    if (inval_if.valid) begin
      if (f.pin) begin
        pin_due = 1;
        pin_due_status = PIN_FILL_DROPPED;
      end
      return;
    end
    if (f.entry.size <= PAGE_2M) begin
      if (u_dut.u_fill_queue.push) model_queue.push_back(f);
      else if (f.pin) fail("PIN fill dropped for a full queue");
      return;
    end
    index = int'(f.replace.index);
    take = 0;
    pinned = 0;
    if (f.replace.valid && f.replace.superpage && index < SUPERPAGES &&
        u_dut.u_superpage.valid_q[index]) begin
      // the superpage array's contents are not modelled; a pinned hint is taken while the clean
      // copy it named is still in the pin list
      foreach (pins[i]) begin
        if (pins[i].entry.size > PAGE_2M && !pins[i].entry.dirty &&
            same_page(pins[i].entry.vpn, f.entry.vpn, f.entry.size) &&
            pins[i].entry.vmid == f.entry.vmid && pins[i].entry.kind == f.entry.kind) begin
          if (f.replace.pinned) begin
            take = 1;
            pinned = 1;
            pin_replaced(pins[i].entry, f.entry);
            break;
          end
        end
      end
    end
    if (!take && f.pin && !(f.replace.valid && f.replace.pinned) && sp_pin_count() < SP_PINS) begin
      pinned = 1;
      pins.push_back('{entry: f.entry, pinned: now});
    end
    if (take) replace_pinned_taken++;
    if (f.pin) begin
      pin_due = 1;
      pin_due_status = pinned ? PIN_FILL_PINNED : PIN_FILL_LIMIT;
    end
  endtask

  function automatic int vpn_set(input logic [TAG_VPN_W-1:0] vpn, input bit size_2m);
    return size_2m ? int'(vpn[9+:SET_W]) : int'(vpn[SET_W-1:0]);
  endfunction

  // A write's miss names a clean copy that D alone keeps from the access, as the rows stood at the
  // compare. Superpage entries are checked against the fills the array took.
  task automatic check_hint();
    walk_req_t w;
    pipe_op_t op;
    tlb_entry_t e;
    int set;
    int way;
    bit found;
    bit allowed;
    bit inval_active;
    if (!walk_if.valid) return;
    w = walk_if.data;
    last_walk = w;
    op = '0;
    op.req = w.req;
    op.ctx = w.ctx;
    inval_active = 0;
    foreach (invals[i]) if (invals[i].done < 0) inval_active = 1;
    if (w.replace.valid) begin
      if (!w.req.req.access.write) fail("replace hint on a walk of no write");
      if (w.replace.superpage) begin
        found = 0;
        foreach (shadow[i]) begin
          e = shadow[i].entry;
          if (shadow[i].removed < 0 && e.size > PAGE_2M && !e.dirty && model_match(e, op)) begin
            e.dirty = 1'b1;
            if (model_perm(e, w.req.req.access, w.ctx.sum)) found = 1;
          end
        end
        if (!found) fail("superpage replace hint names no clean copy of the page");
      end else begin
        set = vpn_set(w.req.req.vpn[TAG_VPN_W-1:0], w.replace.index[2]);
        way = int'(w.replace.index[1:0]);
        e = row_entry[set][way];
        if (w.replace.index[3] || !row_valid[set][way] || !model_match(e, op) || e.dirty ||
            e.size != (w.replace.index[2] ? PAGE_2M : PAGE_4K)) begin
          fail($sformatf("replace hint %p names no clean copy of the page", w.replace));
        end else begin
          e.dirty = 1'b1;
          if (!model_perm(e, w.req.req.access, w.ctx.sum)) begin
            fail("replace hint names a copy that D alone does not keep from the write");
          end
          if (row_pinned[set][way] != w.replace.pinned) begin
            fail("replace hint pin bit differs from the way's");
          end
        end
      end
    end else if (w.req.req.access.write && !inval_active) begin
      // with both sizes probed, a clean copy in either set is named unless a way allows the write
      found = 0;
      allowed = 0;
      for (int size = 0; size < 2; size++) begin
        if (!(size ? w.req.req.vpn[26:18] == 9'd2 : w.req.req.vpn[26:18] < 9'd2)) continue;
        set = vpn_set(w.req.req.vpn[TAG_VPN_W-1:0], size);
        for (int v = 0; v < TLB_WAYS; v++) begin
          e = row_entry[set][v];
          if (!row_valid[set][v] || !model_match(e, op)) continue;
          if (model_perm(e, w.req.req.access, w.ctx.sum)) allowed = 1;
          e.dirty = 1'b1;
          if (!row_entry[set][v].dirty && model_perm(e, w.req.req.access, w.ctx.sum)) found = 1;
        end
      end
      if (found && !allowed && hint_expected) fail("write miss names no clean copy in its set");
    end
  endtask

  task automatic clear_rows();
    for (int set = 0; set < SETS; set++) begin
      row_valid[set]  = '0;
      row_pinned[set] = '0;
      row_plru[set]   = '0;
    end
    row_written.delete();
  endtask

  // One clocked cycle of the array. The updates and the fill are taken at the array's ports, and
  // the victim and the rows they write come from the rules above, never from the design.
  task automatic model_rows();
    bit update;
    int set;
    int fill_set;
    int way;
    logic [TLB_WAYS-1:0] ways;
    logic [TLB_WAYS-1:0] update_valid;
    logic [TLB_WAYS-1:0] update_pinned;
    logic [TLB_WAYS-2:0] update_plru;
    logic [TLB_WAYS-1:0] fill_valid_row;
    logic [TLB_WAYS-1:0] fill_pinned_row;
    logic [TLB_WAYS-2:0] fill_plru_row;

    foreach (row_written[i]) begin
      set = row_written[i];
      if (u_dut.u_sets.valid_q[set] !== row_valid[set] ||
          u_dut.u_sets.pinned_q[set] !== row_pinned[set] ||
          u_dut.u_sets.plru_q[set] !== row_plru[set]) begin
        fail($sformatf("set %0d row valid %b pinned %b PLRU %b, expected %b %b %b", set,
                       u_dut.u_sets.valid_q[set], u_dut.u_sets.pinned_q[set],
                       u_dut.u_sets.plru_q[set], row_valid[set], row_pinned[set],
                       row_plru[set]));
      end
    end
    row_written.delete();

    if (u_dut.u_sets.clear_all_i) begin
      if (!u_dut.fill_empty) cover_clear_all_queued++;
      if (u_dut.u_sets.fill_i) fail("fill written in the cycle of a full clear");
      clear_rows();
      row_read_seen = 1'b0;
      last_touch = 0;
      last_pin = 0;
      last_clear = 0;
      last_fill = 0;
      return;
    end

    // compare-stage update of the set read in the cycle before
    update = u_dut.u_sets.touch_i || u_dut.u_sets.pin_i || u_dut.u_sets.clear_i;
    set = row_read_set;
    if (update) begin
      if (!row_read_seen) fail("set update without a read in the cycle before");
      ways = u_dut.u_sets.clear_i ? u_dut.u_sets.clear_ways_i : '0;
      update_valid = row_valid[set] & ~ways;
      update_pinned = row_pinned[set] & ~ways;
      if (u_dut.u_sets.pin_i) update_pinned[u_dut.u_sets.pin_way_i] = 1'b1;
      update_plru = u_dut.u_sets.touch_i ?
          model_plru_used(row_plru[set], int'(u_dut.u_sets.touch_way_i)) : row_plru[set];
    end

    // the fill takes its victim from the row before this cycle's writes, and wins its own way and
    // the PLRU bits over an update of the same set
    if (u_dut.u_sets.fill_i) begin
      tlb_fill_t f;
      bit take;
      bit pinned;
      fill_set = set_of(u_dut.fill_head.entry);
      if (model_queue.size() == 0) begin
        fail("fill written with none queued");
        f = fill_of(u_dut.fill_head.entry, 0);
      end else begin
        f = model_queue.pop_front();
        if (f.entry != u_dut.fill_head.entry) fail("fill written out of order");
      end
      take = replace_here(f, fill_set);
      way = take ? int'(f.replace.index[1:0]) :
          model_victim(row_valid[fill_set], row_pinned[fill_set], row_plru[fill_set]);
      if (take) begin
        pinned = (update && set == fill_set) ? update_pinned[way] : row_pinned[fill_set][way];
      end else pinned = f.pin && !(f.replace.valid && f.replace.pinned) &&
          ones(row_pinned[fill_set]) < PIN_WAYS && !scan_covers(f.entry);
      if (take && f.replace.pinned) begin
        replace_pinned_taken++;
        pin_replaced(row_entry[fill_set][way], f.entry);
      end else if (take) begin
        replace_taken++;
      end
      if (pinned && !(take && f.replace.pinned)) pins.push_back('{entry: f.entry, pinned: now});
      if (f.pin) begin
        if (pin_due) fail("two PIN fills end in one cycle");
        pin_due = 1;
        if (scan_covers(f.entry)) pin_due_status = PIN_FILL_DROPPED;
        else pin_due_status = pinned ? PIN_FILL_PINNED : PIN_FILL_LIMIT;
      end
      row_entry[fill_set][way] = f.entry;
      row_fills++;
      if (int'(u_dut.u_sets.fill_way) != way) begin
        fail($sformatf("fill of set %0d took way %0d, expected %0d (valid %b pinned %b PLRU %b)",
                       fill_set, u_dut.u_sets.fill_way, way, row_valid[fill_set],
                       row_pinned[fill_set], row_plru[fill_set]));
      end
      if (last_touch && last_update_set == fill_set) cover_behind_touch++;
      if (last_pin && last_update_set == fill_set) cover_behind_pin++;
      if (last_clear && last_update_set == fill_set) cover_behind_clear++;
      if (last_fill && last_fill_set == fill_set) cover_behind_fill++;
      fill_valid_row = (update && set == fill_set) ? update_valid : row_valid[fill_set];
      fill_pinned_row = (update && set == fill_set) ? update_pinned : row_pinned[fill_set];
      fill_plru_row = row_plru[fill_set];
      if (way >= 0) begin
        fill_valid_row[way] = 1'b1;
        fill_pinned_row[way] = pinned;
        fill_plru_row = model_plru_used(row_plru[fill_set], way);
      end
    end

    if (update) begin
      row_valid[set]  = update_valid;
      row_pinned[set] = update_pinned;
      row_plru[set]   = update_plru;
      row_written.push_back(set);
    end
    if (u_dut.u_sets.fill_i) begin
      row_valid[fill_set]  = fill_valid_row;
      row_pinned[fill_set] = fill_pinned_row;
      row_plru[fill_set]   = fill_plru_row;
      row_written.push_back(fill_set);
    end

    last_touch = update && u_dut.u_sets.touch_i;
    last_pin = update && u_dut.u_sets.pin_i;
    last_clear = update && u_dut.u_sets.clear_i && (u_dut.u_sets.clear_ways_i != '0);
    last_update_set = set;
    if (u_dut.u_sets.fill_i && last_fill_pinned && last_fill_set == fill_set) cover_pin_then_fill++;
    last_fill_pinned = u_dut.u_sets.fill_i && fill_pinned_row[way];
    last_fill = u_dut.u_sets.fill_i;
    last_fill_set = fill_set;
    row_read_seen = u_dut.array_read;
    row_read_set = int'(u_dut.array_read_set);
  endtask

  // operations
  function automatic pipe_op_t make_lookup(input int c, input logic [VPN_W-1:0] vpn,
                                           input access_t access, input bit pin = 0,
                                           input int port = 0);
    pipe_op_t op;
    op = '0;
    op.kind = POP_REQ;
    op.req.port = PORT_W'(port);
    op.req.pin = pin;
    op.req.req.slot = MB_IDX_W'(next_id);
    op.req.req.did = DID_W'(c);
    op.req.req.pid = PID_W'(next_id);
    op.req.req.vpn = vpn;
    op.req.req.access = access;
    op.ctx.mode = ctx[c].mode;
    op.ctx.vmid = ctx[c].vmid;
    op.ctx.asid = ctx[c].asid;
    op.ctx.sum = ctx[c].sum;
    op.pred.idx = CTX_IDX_W'(c);
    op.status = XS_OK;
    next_id++;
    return op;
  endfunction

  function automatic pipe_op_t make_inval(input inval_t inv);
    pipe_op_t op;
    op = '0;
    op.kind = POP_INVAL;
    op.inval = inv;
    op.req.req.pid = PID_W'(next_id);
    next_id++;
    return op;
  endfunction

  function automatic inval_t inval_of(input inval_scope_e scope, input int c,
                                      input logic [VPN_W-1:0] vpn = '0, input bit asid_valid = 0);
    inval_t inv;
    inv = '0;
    inv.scope = scope;
    inv.vmid = ctx[c].vmid;
    inv.asid = ctx[c].asid;
    inv.asid_valid = asid_valid;
    inv.vpn = vpn[TAG_VPN_W-1:0];
    return inv;
  endfunction

  // pred_override: -1 takes the model's predictor state
  int pred_override = -1;

  task automatic send(input pipe_op_t op, input expect_e expect_kind = EXPECT_ANY,
                      input int latency = -1);
    op_rec_t rec;
    rec.op = op;
    rec.accept = -1;
    rec.expect_kind = expect_kind;
    rec.latency = latency;
    rec.accepted = 0;
    rec.done = 0;
    rec.want_valid = 0;
    rec.want = '0;
    ops[int'(op.req.req.pid)] = rec;
    send_queue.push_back(op);
  endtask

  function automatic access_t acc(input bit write = 0, input bit exec = 0, input bit priv = 0);
    access_t a;
    a.write = write;
    a.exec  = exec;
    a.priv  = priv;
    return a;
  endfunction

  // stimulus drivers
  logic op_valid = 1'b0;
  pipe_op_t op_data;
  logic rsp_ready = 1'b1;
  logic fill_valid = 1'b0;
  tlb_fill_t fill_data;

  assign op_if.valid = op_valid;
  assign op_if.data = op_data;
  assign rsp_if.ready = rsp_ready;
  assign fill_if.valid = fill_valid;
  assign fill_if.data = fill_data;

  function automatic pipe_op_t with_pred(input pipe_op_t op);
    int c;
    if (op.kind != POP_REQ || op.resolved) return op;
    c = int'(op.pred.idx);
    if (pred_override >= 0) begin
      op.pred.first_2m = pred_override[2];
      op.pred.seen_4k  = pred_override[1];
      op.pred.seen_2m  = pred_override[0];
    end else begin
      op.pred.first_2m = ctx[c].first_2m;
      op.pred.seen_4k  = ctx[c].seen_4k;
      op.pred.seen_2m  = ctx[c].seen_2m;
    end
    return op;
  endfunction

  // monitor and drivers, all on the clock edge
  always @(posedge clk) begin
    now <= now + 1;
    if (rst_n) begin
      cover_fill_forced += int'(u_dut.fill_forced);
      cover_scan_forced += int'(u_dut.scan_forced);
      cover_probe_second += int'(u_dut.probe_valid_q[1]);
      cover_rsp_full += int'(u_dut.rsp_full);
      cover_pin_clash += int'(u_dut.s4_lookup && u_dut.pin_clash);
      cover_fill_hold += int'(u_dut.fill_hold && !u_dut.fill_empty);
      cover_hit_under_fill += int'(u_dut.hit && !u_dut.fill_empty);
      cover_duplicate += int'(!$onehot0(u_dut.way_hit));
      cover_read_beside_probe += int'(u_dut.to_probe && u_dut.op_read && (u_dut.in_set == '0));
      cover_pin_full += int'(u_dut.fill_arrive && u_dut.fill_small &&
                             u_dut.u_fill_queue.pin_fill && !u_dut.u_fill_queue.room);
      if (u_dut.u_inval.step_request_o) begin
        if (scan_wait == SCAN_MIN_PERIOD - 1 && fill_if.valid &&
            int'(u_dut.fill_count) >= FILL_DEPTH - 1) begin
          cover_scan_due_full++;
        end
        scan_wait = u_dut.scan_go ? 0 : scan_wait + 1;
        if (scan_wait >= SCAN_MIN_PERIOD) begin
          fail($sformatf("scan step without the array for %0d cycles", scan_wait));
        end
      end else begin
        scan_wait = 0;
      end
    end
    if (!clk_enable) begin
      gated_cycles++;
      // a stopped unit holds its outputs, so none of them may be valid
      if (rsp_if.valid || walk_if.valid || credit_if.valid || pred_if.valid || inval_if.valid ||
          pin_fill_if.valid ||
          sync_if.inval_done || perf_if.tlb_lookup || perf_if.tlb_hit || perf_if.tlb_sram_read)
      begin
        fail("output valid while the unit clock is stopped");
      end
    end
    if (!rst_n) begin
      clear_rows();
      row_read_seen = 1'b0;
      last_touch = 0;
      last_pin = 0;
      last_clear = 0;
      last_fill = 0;
      model_queue.delete();
      pin_due = 0;
      pin_waiting = 0;
    end else if (clk_enable) begin
      check_hint();
      model_arrivals();
      model_rows();
    end
    if (!rst_n) begin
      port_expect = '0;
      hit_due = 0;
      if (op_if.ready) fail("op_in ready during reset");
      if (!hold_op_in_reset) op_valid <= 1'b0;
      fill_valid <= 1'b0;
    end else begin
      monitor();
      drive();
    end
  end

  task automatic drive();
    // op source holds valid and data until ready
    fill_valid <= 1'b0;
    if (!op_valid || op_if.ready) begin
      if (send_queue.size() > 0 && ($urandom_range(99) >= op_gap_pct)) begin
        op_valid <= 1'b1;
        op_data  <= with_pred(send_queue.pop_front());
        if (paired_valid && paired_delay > 0) begin
          fill_jobs.push_back('{fill: paired_fill, due: now + longint'(paired_delay), walked: now
                              });
          paired_valid = 0;
        end else if (paired_valid) begin
          fill_valid <= 1'b1;
          fill_data  <= paired_fill;
          paired_valid = 0;
          return;
        end
      end else begin
        op_valid <= 1'b0;
      end
    end
    rsp_ready <= ($urandom_range(99) < rsp_ready_pct);

    // walker fills, one a cycle
    for (int i = 0; i < fill_jobs.size(); i++) begin
      if (fill_jobs[i].due <= now) begin
        // a walk that saw an invalidation fills nothing
        if (last_inval_strobe >= fill_jobs[i].walked) begin
          fill_jobs.delete(i);
          dropped_fills++;
        end else begin
          fill_valid <= 1'b1;
          fill_data  <= fill_jobs[i].fill;
          fill_jobs.delete(i);
        end
        break;
      end
    end
  endtask

  // update port: each lane carries the event of the cycle before and is zero without one. Second-probe
  // hits of requests that are not stale are read from the design, the port's answer to them is not.
  task automatic check_update_port();
    if (pred_if.valid != (port_expect.sticky.valid || port_expect.predictor.valid) ||
        pred_if.data != port_expect) begin
      fail($sformatf("update port %p (valid %0d), expected %p", pred_if.data, pred_if.valid,
                     port_expect));
    end
    port_expect = '0;
    if (fill_if.valid && !inval_if.valid && fill_if.data.entry.size inside {PAGE_4K, PAGE_2M}) begin
      port_expect.sticky.valid = 1'b1;
      port_expect.sticky.idx = fill_if.data.ctx_idx;
      port_expect.sticky.set_seen_4k = fill_if.data.entry.size == PAGE_4K;
      port_expect.sticky.set_seen_2m = fill_if.data.entry.size == PAGE_2M;
    end
    if (u_dut.hit && u_dut.s4_second_q && !u_dut.s4_op_q.stale) begin
      port_expect.predictor.valid = 1'b1;
      port_expect.predictor.idx = u_dut.s4_op_q.pred.idx;
      port_expect.predictor.first_2m = u_dut.s4_size_q == PAGE_2M;
    end
  endtask

  // a watched hit answered in cycle t, with the router ready, moves its predictor to 2 MiB on the
  // predictor lane in cycle t + 1
  task automatic check_watched_hits();
    int id;
    if (hit_due) begin
      if (!pred_if.data.predictor.valid || int'(pred_if.data.predictor.idx) != hit_due_idx ||
          !pred_if.data.predictor.first_2m) begin
        fail($sformatf("second-probe hit of context %0d answered, predictor lane %p next cycle",
                       hit_due_idx, pred_if.data.predictor));
      end
      hit_due = 0;
    end
    if (rsp_if.valid && rsp_if.ready && rsp_if.data.kind == CRSP_XLATE) begin
      id = int'(rsp_if.data.req.req.pid);
      if (hit_watch.exists(id)) begin
        hit_due = 1;
        hit_due_idx = hit_watch[id];
        hit_watch.delete(id);
      end
    end
  endtask

  // with the router ready and no invalidation, a second probe or an operation waits only while a
  // forced fill or a due scan step takes the array
  task automatic check_no_hold();
    if (!hold_check_on || int'(u_dut.fill_count) >= FILL_DEPTH - 1 || u_dut.scan_forced ||
        u_dut.rsp_count != '0) begin
      return;
    end
    if (u_dut.probe_valid_q[0] && !u_dut.probe_go) fail("second probe held back");
    if (op_if.valid && !op_if.ready && !u_dut.probe_valid_q[0]) fail("operation held back");
  endtask

  task automatic monitor();
    pipe_op_t op;
    crsp_t rsp;
    walk_req_t walk;
    int id;

    // invalidation strobe
    if (inval_if.valid) begin
      if (!sync_if.inval_busy) fail("inval_out while inval_busy is low");
      last_inval_strobe = now;
      for (int i = 0; i < invals.size(); i++) begin
        if (invals[i].strobe < 0) begin
          if (invals[i].inval != inval_if.data) fail("inval_out payload differs from the op");
          invals[i].strobe = now;
          break;
        end
      end
      foreach (shadow[i]) begin
        if (shadow[i].removed < 0 && model_covers(shadow[i].entry, inval_if.data)) begin
          shadow[i].removed = now;
        end
      end
      for (int i = pins.size() - 1; i >= 0; i--) begin
        if (model_covers(pins[i].entry, inval_if.data)) pins.delete(i);
      end
      if (inval_if.data.scope == INV_ALL) begin
        foreach (version[v]) version[v]++;
      end else if (inval_if.data.scope != INV_CTX) begin
        version[int'(inval_if.data.vmid)] = (version.exists(int'(inval_if.data.vmid)) ?
                                             version[int'(inval_if.data.vmid)] : 0) + 1;
      end
    end

    // fills, dropped in the cycle of the strobe
    if (fill_if.valid && !inval_if.valid) begin
      shadow.push_back('{entry: fill_if.data.entry, added: now, removed: -1});
      if (fill_if.data.entry.size == PAGE_4K) sticky_expected[int'(fill_if.data.ctx_idx)][0]++;
      if (fill_if.data.entry.size == PAGE_2M) sticky_expected[int'(fill_if.data.ctx_idx)][1]++;
    end

    // op accepted
    if (op_if.valid && op_if.ready) begin
      op = op_if.data;
      id = int'(op.req.req.pid);
      if (!ops.exists(id)) fail($sformatf("unknown op id %0d accepted", id));
      else begin
        ops[id].accept = now;
        ops[id].accepted = 1;
        ops[id].op = op;
      end
      if (op.kind == POP_INVAL) begin
        if (sync_if.inval_busy) fail("invalidation accepted while another is active");
        invals.push_back('{inval: op.inval, accept: now, strobe: -1, marker: -1, done: -1});
      end else if (!op.resolved) begin
        lookups_expected++;
        if (!op.req.pin) credits_expected[op.req.port]++;
      end else if (!op.req.pin) begin
        credits_expected[op.req.port]++;
      end
    end

    // responses
    if (rsp_if.valid && rsp_if.ready) begin
      rsp = rsp_if.data;
      if (rsp.kind == CRSP_INVAL) check_marker(rsp);
      else check_response(rsp);
    end

    // walker requests
    if (walk_if.valid) begin
      walk = walk_if.data;
      walks_seen++;
      check_walk(walk);
    end

    if (credit_if.valid) credits_seen[credit_if.data.port]++;

    check_update_port();
    check_watched_hits();
    check_no_hold();

    if (pred_if.data.sticky.valid) begin
      sticky_lane_seen++;
      if (pred_if.data.sticky.set_seen_4k) begin
        ctx[int'(pred_if.data.sticky.idx)].seen_4k = 1'b1;
        sticky_seen[int'(pred_if.data.sticky.idx)][0]++;
      end
      if (pred_if.data.sticky.set_seen_2m) begin
        ctx[int'(pred_if.data.sticky.idx)].seen_2m = 1'b1;
        sticky_seen[int'(pred_if.data.sticky.idx)][1]++;
      end
    end
    if (pred_if.data.predictor.valid) begin
      ctx[int'(pred_if.data.predictor.idx)].first_2m = pred_if.data.predictor.first_2m;
      guesses_seen++;
    end
    if (pred_if.data.sticky.valid && pred_if.data.predictor.valid) begin
      if (pred_if.data.sticky.idx == pred_if.data.predictor.idx) cover_lanes_same++;
      else cover_lanes_apart++;
    end

    if (perf_if.tlb_lookup) lookups_seen++;
    if (perf_if.tlb_hit) hits_counted++;
    if (perf_if.tlb_sram_read) sram_reads++;

    if (sync_if.inval_done) begin
      bit found;
      found = 0;
      for (int i = 0; i < invals.size(); i++) begin
        if (invals[i].done < 0) begin
          found = 1;
          if (invals[i].marker < 0 || invals[i].strobe < 0) begin
            fail("inval_done before the marker was accepted");
          end
          invals[i].done = now;
          break;
        end
      end
      if (!found) fail("inval_done without an invalidation");
    end
  endtask

  task automatic check_marker(input crsp_t rsp);
    bit found;
    found = 0;
    for (int i = 0; i < invals.size(); i++) begin
      if (invals[i].marker < 0) begin
        found = 1;
        if (invals[i].inval != rsp.inval) fail("marker carries another invalidation");
        if (invals[i].strobe < 0 || invals[i].strobe > now) fail("marker before the strobe");
        invals[i].marker = now;
        break;
      end
    end
    if (!found) fail("marker without an invalidation");
    foreach (ops[id]) begin
      if (ops[id].op.kind == POP_INVAL && ops[id].op.inval == rsp.inval && ops[id].accepted &&
          !ops[id].done) begin
        ops[id].done = 1;
        break;
      end
    end
  endtask

  // staleness and order against the invalidations around an op
  task automatic check_order(input longint accept, input bit stale, input bit is_walk,
                             input bit came_stale);
    bit must_stale;
    must_stale = came_stale;
    foreach (invals[i]) begin
      if (invals[i].accept > accept) begin
        if (is_walk && invals[i].strobe >= 0 && invals[i].strobe < now) must_stale = 1;
        if (!is_walk && invals[i].marker >= 0 && invals[i].marker < now) must_stale = 1;
        // an answer still waiting for the router when the invalidation passed
        if (!is_walk && invals[i].strobe >= 0 && invals[i].strobe < now) must_stale = 1;
      end else if (!is_walk && invals[i].accept < accept && invals[i].marker < 0) begin
        fail("response overtook the marker of an earlier invalidation");
      end
    end
    if (must_stale && !stale) fail("request that met an invalidation is not stale");
  endtask

  function automatic bit legal_hit(input tlb_entry_t e, input longint accept);
    foreach (shadow[i]) begin
      if (shadow[i].entry == e && shadow[i].added < now &&
          (shadow[i].removed < 0 || accept < shadow[i].removed - 1)) begin
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic bit pinned_must_hit(input pipe_op_t op, input longint accept);
    foreach (pins[i]) begin
      if (pins[i].pinned < accept && model_match(
              pins[i].entry, op
          ) && model_perm(
              pins[i].entry, op.req.req.access, op.ctx.sum
          ) && (pins[i].entry.size > PAGE_2M || (pins[i].entry.size == PAGE_4K && op.pred.seen_4k)
                || (pins[i].entry.size == PAGE_2M && op.pred.seen_2m))) begin
        return 1;
      end
    end
    return 0;
  endfunction

  task automatic check_pin(input crsp_t rsp);
    int count;
    bit already;
    xlate_status_e expected;
    if (!pin_model_on) return;
    already = 0;
    count   = 0;
    foreach (pins[i]) begin
      if (pins[i].entry == rsp.entry) already = 1;
      else if (rsp.entry.size > PAGE_2M && pins[i].entry.size > PAGE_2M) count++;
      else if (rsp.entry.size <= PAGE_2M && pins[i].entry.size <= PAGE_2M && set_of(
              pins[i].entry
          ) == set_of(
              rsp.entry
          ))
        count++;
    end
    if (already) expected = XS_OK;
    else if (count >= ((rsp.entry.size > PAGE_2M) ? SP_PINS : PIN_WAYS)) expected = XS_PIN_LIMIT;
    else expected = XS_OK;
    if (rsp.status != expected) begin
      fail($sformatf("PIN status %s, expected %s", rsp.status.name(), expected.name()));
    end
    if (!already && rsp.status == XS_OK) pins.push_back('{entry: rsp.entry, pinned: now});
  endtask

  task automatic check_response(input crsp_t rsp);
    int id;
    op_rec_t rec;
    crsp_t expected;
    id = int'(rsp.req.req.pid);
    if (!ops.exists(id) || !ops[id].accepted) begin
      fail($sformatf("response for unknown op %0d", id));
      return;
    end
    rec = ops[id];
    if (rec.done) fail($sformatf("second answer for op %0d", id));
    ops[id].done = 1;
    if (rsp.req != rec.op.req) fail("response carries another request");
    if (rsp.stale) stale_rsps++;
    check_order(rec.accept, rsp.stale, 0, rec.op.stale);
    if (rec.op.resolved) begin
      expected = '0;
      expected.kind = CRSP_XLATE;
      expected.req = rec.op.req;
      expected.stale = rec.op.stale;
      expected.status = rec.op.status;
      expected.cause = rec.op.cause;
      expected.pin_done = rec.op.req.pin;
      expected.ctx_pide = rec.op.ctx.pide;
      if (rec.op.cause inside {CAUSE_S1_PAGE_FAULT, CAUSE_GUEST_PAGE_FAULT,
                               CAUSE_ACCESS_FAULT}) begin
        expected.ctx_stall = rec.op.ctx.stall;
        expected.ctx_suppress = rec.op.ctx.suppress;
      end
      if (rec.op.status == XS_OK) begin
        expected.entry.kind = KIND_BYPASS;
        expected.entry.vpn = rec.op.req.req.vpn[TAG_VPN_W-1:0];
        expected.entry.ppn = rec.op.req.req.vpn[PPN_W-1:0];
        expected.entry.size = PAGE_512G;
        expected.entry.s1_size = PAGE_512G;
        expected.entry.perm = '1;
        expected.entry.dirty = 1'b1;
      end
      if (rec.op.cause == CAUSE_GUEST_PAGE_FAULT) expected.gppn = rec.op.req.req.vpn;
      expected.stale = rsp.stale;
      if (rsp != expected) fail($sformatf("resolved op %0d answered %p", id, rsp));
      return;
    end
    hits_seen++;
    if (rec.expect_kind == EXPECT_MISS) fail($sformatf("op %0d hit, expected a miss", id));
    if (rec.latency >= 0 && (now - rec.accept) != longint'(rec.latency)) begin
      fail($sformatf("op %0d hit after %0d cycles, expected %0d", id, now - rec.accept, rec.latency
           ));
    end
    if (!model_match(rsp.entry, rec.op)) fail($sformatf("op %0d hit an entry of another page", id));
    if (!model_perm(rsp.entry, rec.op.req.req.access, rec.op.ctx.sum)) begin
      fail($sformatf("op %0d hit an entry that forbids the access", id));
    end
    if (!legal_hit(rsp.entry, rec.accept)) begin
      fail($sformatf("op %0d hit an entry that was never filled or was invalidated", id));
    end
    if (rsp.pin_done != rec.op.req.pin) fail("pin_done wrong");
    if (rec.want_valid && rsp.entry != rec.want) begin
      fail($sformatf("op %0d hit %p, expected the copy %p", id, rsp.entry, rec.want));
    end
    if (rec.op.req.pin) check_pin(rsp);
    else if (rsp.status != XS_OK) fail("lookup hit with a status other than OK");
  endtask

  task automatic check_walk(input walk_req_t walk);
    int id;
    op_rec_t rec;
    tlb_entry_t e;
    id = int'(walk.req.req.pid);
    if (!ops.exists(id) || !ops[id].accepted) begin
      fail($sformatf("walk for unknown op %0d", id));
      return;
    end
    rec = ops[id];
    if (rec.done) fail($sformatf("second answer for op %0d", id));
    ops[id].done = 1;
    if (rec.op.kind != POP_REQ || rec.op.resolved) fail("walk for an op that needs none");
    if (walk.req != rec.op.req || walk.ctx != rec.op.ctx || walk.ctx_idx != rec.op.pred.idx) begin
      fail("walk request payload differs from the op");
    end
    if (walk.stale) stale_walks++;
    check_order(rec.accept, walk.stale, 1, rec.op.stale);
    if (rec.expect_kind == EXPECT_HIT) begin
      fail($sformatf(
           "op %0d missed, expected a hit (context %0d vpn %h pred %b%b%b access %b)",
           id,
           rec.op.pred.idx,
           rec.op.req.req.vpn,
           rec.op.pred.first_2m,
           rec.op.pred.seen_4k,
           rec.op.pred.seen_2m,
           rec.op.req.req.access
           ));
    end
    if (pinned_must_hit(rec.op, rec.accept)) fail($sformatf("op %0d missed a pinned entry", id));

    // behavioural walker: the fill follows the page tables, a write sets D
    if (!walker_on || walk.stale) return;
    if (!page_table(int'(walk.ctx_idx), walk.req.req.vpn[TAG_VPN_W-1:0], e)) return;
    if (walk.req.req.access.write && e.perm.w) e.dirty = 1'b1;
    if (!model_perm(e, walk.req.req.access, walk.ctx.sum)) return;
    fill_jobs.push_back('{fill: fill_of(e, walk.ctx_idx, walk.req.pin, walk.replace),
                        due: now + longint'($urandom_range(fill_delay_max, 2)), walked: now});
  endtask

  // waits
  function automatic bit all_done();
    foreach (ops[id]) if (!ops[id].done) return 0;
    return 1;
  endfunction

  task automatic wait_idle(input int limit = 20000);
    int waited;
    waited = 0;
    while ((send_queue.size() > 0 || op_valid || fill_jobs.size() > 0 || fill_valid || busy ||
            !all_done()) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    repeat (2) @(posedge clk);
    if (waited >= limit) begin
      fail("timed out waiting for the TLB to drain");
      foreach (ops[id]) if (!ops[id].done) $display("  open op %0d %p", id, ops[id].op.kind);
    end
  endtask

  task automatic clear_model();
    ops.delete();
    invals.delete();
    shadow.delete();
    pins.delete();
    fill_jobs.delete();
    send_queue.delete();
    for (int c = 0; c < NUM_CTX; c++) begin
      ctx[c].first_2m = 0;
      ctx[c].seen_4k  = 0;
      ctx[c].seen_2m  = 0;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      credits_expected[p] = 0;
      credits_seen[p] = 0;
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      sticky_expected[c] = '{0, 0};
      sticky_seen[c] = '{0, 0};
    end
    lookups_expected = 0;
    lookups_seen = 0;
    hits_seen = 0;
    hits_counted = 0;
  endtask

  // with hold_op set, an op stays offered through the reset and must be taken in the first cycle
  task automatic do_reset(input int cycles = 4, input bit hold_op = 0);
    op_rec_t rec;
    hold_op_in_reset = hold_op;
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    clear_model();
    if (hold_op && op_valid) begin
      rec.op = op_data;
      rec.accept = -1;
      rec.expect_kind = EXPECT_ANY;
      rec.latency = -1;
      rec.accepted = 0;
      rec.done = 0;
      ops[int'(op_data.req.req.pid)] = rec;
    end
    rst_n <= 1'b1;
    @(posedge clk);
    hold_op_in_reset = 0;
    if (hold_op && op_valid && !op_if.ready)
      fail("op offered at the end of reset not taken at once");
  endtask

  task automatic check_counts(input string phase);
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (credits_seen[p] != credits_expected[p]) begin
        fail($sformatf(
             "%s: port %0d got %0d credits for %0d requests",
             phase,
             p,
             credits_seen[p],
             credits_expected[p]
             ));
      end
    end
    if (lookups_seen != lookups_expected) begin
      fail($sformatf("%s: %0d lookup pulses for %0d lookups", phase, lookups_seen, lookups_expected
           ));
    end
    if (hits_counted != hits_seen) begin
      fail($sformatf("%s: %0d hit pulses for %0d hits", phase, hits_counted, hits_seen));
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      for (int s = 0; s < 2; s++) begin
        if (sticky_seen[c][s] != sticky_expected[c][s]) begin
          fail($sformatf(
               "%s: context %0d size %0d: %0d sticky updates for %0d fills",
               phase,
               c,
               s,
               sticky_seen[c][s],
               sticky_expected[c][s]
               ));
        end
      end
    end
    foreach (invals[i]) begin
      if (invals[i].done < 0) fail($sformatf("%s: invalidation %0d never finished", phase, i));
    end
  endtask

  // addresses: 4 KiB pages below gig 2, 2 MiB pages in gig 2, 1 GiB pages from gig 3
  function automatic logic [VPN_W-1:0] vpn_at(input int gig, input int low);
    return VPN_W'({11'd0, 9'(gig), 18'(low)});
  endfunction

  function automatic logic [VPN_W-1:0] vpn_512g(input int low);
    return VPN_W'({11'd1, 27'(low)});
  endfunction

  task automatic lookup(input int c, input logic [VPN_W-1:0] vpn,
                        input expect_e expect_kind = EXPECT_ANY, input int latency = -1,
                        input access_t a = '0, input bit pin = 0, input int port = 0);
    send(make_lookup(c, vpn, a, pin, port), expect_kind, latency);
  endtask

  task automatic inval(input inval_t inv);
    send(make_inval(inv));
  endtask

  task automatic expect_reads(input int start_reads, input int count, input string what);
    if (sram_reads - start_reads != count) begin
      fail($sformatf("%s: %0d array reads, expected %0d", what, sram_reads - start_reads, count));
    end
  endtask

  task automatic inval_time(input inval_t inv, input int low, input int high, input string what);
    int taken;
    inval(inv);
    wait_idle();
    taken = int'(invals[invals.size()-1].done - invals[invals.size()-1].accept);
    if (taken < low || taken > high) begin
      fail($sformatf("%s took %0d cycles, expected %0d to %0d", what, taken, low, high));
    end
  endtask

  task automatic test_probe_order();
    int reads;
    // a context with no sticky bits reads no set
    reads = sram_reads;
    lookup(0, vpn_at(0, 'h123), EXPECT_MISS);
    wait_idle();
    expect_reads(reads, 0, "lookup with no sizes seen");
    if (!ctx[0].seen_4k) fail("4 KiB fill did not set the sticky bit");
    reads = sram_reads;
    lookup(0, vpn_at(0, 'h123), EXPECT_HIT, 1);
    wait_idle();
    expect_reads(reads, 1, "4 KiB hit");

    // a 2 MiB page is skipped until its size is seen
    lookup(0, vpn_at(2, 'h0_0400), EXPECT_MISS);
    wait_idle();
    if (!ctx[0].seen_2m) fail("2 MiB fill did not set the sticky bit");
    reads = sram_reads;
    lookup(0, vpn_at(2, 'h0_0401), EXPECT_HIT, 3);
    wait_idle();
    expect_reads(reads, 2, "second-probe hit");
    if (!ctx[0].first_2m) fail("second-probe hit did not move the predictor to 2 MiB");
    lookup(0, vpn_at(2, 'h0_0402), EXPECT_HIT, 1);
    lookup(0, vpn_at(0, 'h123), EXPECT_HIT, 3);
    wait_idle();
    if (ctx[0].first_2m) fail("second-probe hit did not move the predictor back to 4 KiB");

    // a true miss with both sizes seen reads two sets
    reads = sram_reads;
    lookup(0, vpn_at(0, 'h777), EXPECT_MISS);
    wait_idle();
    expect_reads(reads, 2, "miss with both sizes seen");

    // both orders forced
    pred_override = 'b011;
    lookup(0, vpn_at(0, 'h123), EXPECT_HIT, 1);
    lookup(0, vpn_at(2, 'h0_0403), EXPECT_HIT, 3);
    wait_idle();
    pred_override = 'b111;
    lookup(0, vpn_at(2, 'h0_0404), EXPECT_HIT, 1);
    lookup(0, vpn_at(0, 'h123), EXPECT_HIT, 3);
    wait_idle();
    pred_override = 'b110;
    lookup(0, vpn_at(2, 'h0_0405), EXPECT_MISS);
    wait_idle();
    pred_override = -1;

    // a fill's sticky bit and a second-probe hit of the same context leave in one update
    begin
      tlb_entry_t e;
      void'(page_table(0, TAG_VPN_W'(vpn_at(0, 'h0888)), e));
      paired_fill  = fill_of(e, 0);
      paired_delay = 3;
      paired_valid = 1;
    end
    pred_override = 'b011;
    lookup(0, vpn_at(2, 'h0_0406), EXPECT_HIT, 3);
    wait_idle();
    pred_override = -1;
    paired_delay  = 0;
    if (!ctx[0].first_2m) fail("merged predictor update lost the second-probe hit");
    lookup(0, vpn_at(0, 'h0888), EXPECT_HIT, 3);
    wait_idle();

    // superpages are compared with the first probe, with or without a set read
    lookup(5, vpn_at(3, 'h1_2345), EXPECT_MISS);
    wait_idle();
    reads = sram_reads;
    lookup(5, vpn_at(3, 'h2_0000), EXPECT_HIT, 1);
    wait_idle();
    expect_reads(reads, 0, "superpage hit with no sizes seen");
    lookup(2, vpn_512g('h123_4567), EXPECT_MISS);
    wait_idle();
    lookup(2, vpn_512g('h765_4321), EXPECT_HIT, 1);
    lookup(0, vpn_at(4, 'h0_0001), EXPECT_MISS);
    wait_idle();
    lookup(0, vpn_at(4, 'h3_0001), EXPECT_HIT, 1);
    wait_idle();
  endtask

  task automatic test_resolved_and_perm();
    pipe_op_t op;
    op = make_lookup(1, 52'h000ab_cdef_1234, acc(), 0, 2);
    op.resolved = 1;
    op.status = XS_OK;
    send(op);
    op = make_lookup(2, 52'h0000_0012_3456, acc(1), 0, 3);
    op.resolved = 1;
    op.status = XS_FAULT;
    op.cause = CAUSE_GUEST_PAGE_FAULT;
    op.ctx.stall = 1;
    op.ctx.suppress = 1;
    op.ctx.pide = 1;
    send(op);
    op = make_lookup(0, 52'h0000_0000_0042, acc(), 0, 1);
    op.resolved = 1;
    op.status = XS_FAULT;
    op.cause = CAUSE_CTX_INVALID;
    op.ctx.stall = 1;
    send(op);
    op = make_lookup(0, 52'h0000_0000_0043, acc(), 1, 0);
    op.resolved = 1;
    op.status = XS_TERMINATE;
    send(op);
    wait_idle();

    // D clear: read hits, write walks and the refilled entry serves later writes
    lookup(0, vpn_at(0, 'h03f), EXPECT_MISS);
    wait_idle();
    lookup(0, vpn_at(0, 'h03f), EXPECT_HIT, 1);
    lookup(0, vpn_at(0, 'h03f), EXPECT_MISS, -1, acc(1));
    wait_idle();
    lookup(0, vpn_at(0, 'h03f), EXPECT_HIT, 1, acc(1));

    // read-only page, execute, privilege and SUM
    lookup(0, vpn_at(0, 'h03e), EXPECT_MISS);
    wait_idle();
    lookup(0, vpn_at(0, 'h03e), EXPECT_MISS, -1, acc(1));
    lookup(0, vpn_at(0, 'h03e), EXPECT_HIT, 1, acc(0, 1));
    lookup(0, vpn_at(0, 'h03e), EXPECT_MISS, -1, acc(0, 0, 1));
    lookup(5, vpn_at(0, 'h200), EXPECT_ANY);
    wait_idle();
    lookup(5, vpn_at(0, 'h200), EXPECT_HIT, 1, acc(1, 0, 1));
    lookup(5, vpn_at(0, 'h200), EXPECT_MISS, -1, acc(0, 1, 1));
    wait_idle();

    // global entries serve every ASID of their VMID, stage 2 ignores the ASID
    lookup(1, vpn_at(0, 'h00b00), EXPECT_ANY);
    lookup(0, vpn_at(0, 'h00a55), EXPECT_ANY);
    wait_idle();
    lookup(1, vpn_at(0, 'h00a55), EXPECT_HIT, 1);
    lookup(2, vpn_at(0, 'h00a57), EXPECT_MISS);
    wait_idle();
    lookup(2, vpn_at(0, 'h00a57), EXPECT_HIT, 1);
    wait_idle();
  endtask

  task automatic test_pinning();
    // three pages of one set: two pin, the third hits the limit
    for (int k = 1; k <= 3; k++) lookup(0, vpn_at(0, k * 512 + 7), EXPECT_ANY);
    wait_idle();
    for (int k = 1; k <= 3; k++) lookup(0, vpn_at(0, k * 512 + 7), EXPECT_HIT);
    wait_idle();
    lookup(0, vpn_at(0, 1 * 512 + 7), EXPECT_HIT, -1, acc(), 1);
    wait_idle();
    lookup(0, vpn_at(0, 2 * 512 + 7), EXPECT_HIT, -1, acc(), 1);
    wait_idle();
    lookup(0, vpn_at(0, 3 * 512 + 7), EXPECT_HIT, -1, acc(), 1);
    wait_idle();
    lookup(0, vpn_at(0, 1 * 512 + 7), EXPECT_HIT, -1, acc(), 1);
    wait_idle();
    if (pins.size() != 2) fail($sformatf("%0d pinned entries, expected 2", pins.size()));

    // pinned ways survive a stream of fills into their set
    for (int k = 4; k < 24; k++) lookup(0, vpn_at(0, k * 512 + 7), EXPECT_ANY);
    wait_idle();
    lookup(0, vpn_at(0, 1 * 512 + 7), EXPECT_HIT, 1);
    lookup(0, vpn_at(0, 2 * 512 + 7), EXPECT_HIT, 1);
    wait_idle();

    // eight superpages pin (half of a reduced array), the next is refused
    for (int g = 3; g < 4 + SP_PINS; g++) lookup(2, vpn_at(g, 5), EXPECT_ANY);
    wait_idle();
    for (int g = 3; g < 4 + SP_PINS; g++) begin
      lookup(2, vpn_at(g, 5), EXPECT_HIT, 1, acc(), 1);
      wait_idle();
    end
    if (pins.size() != 2 + SP_PINS) begin
      fail($sformatf("%0d pinned entries, expected %0d", pins.size(), 2 + SP_PINS));
    end
    for (int g = 12; g < 40; g++) lookup(2, vpn_at(g, 9), EXPECT_ANY);
    wait_idle();
    for (int g = 3; g < 3 + SP_PINS; g++) lookup(2, vpn_at(g, 'h100), EXPECT_HIT, 1);
    wait_idle();

    // an invalidation that covers a pinned entry unpins it
    inval(inval_of(INV_VA, 0, vpn_at(0, 1 * 512 + 7), 0));
    wait_idle();
    lookup(0, vpn_at(0, 3 * 512 + 7), EXPECT_ANY);
    wait_idle();
    lookup(0, vpn_at(0, 3 * 512 + 7), EXPECT_HIT, -1, acc(), 1);
    wait_idle();
    inval(inval_of(INV_GPA, 2, vpn_at(4, 5)));
    lookup(2, vpn_at(3 + SP_PINS, 5), EXPECT_ANY);
    wait_idle();
    lookup(2, vpn_at(3 + SP_PINS, 5), EXPECT_HIT, -1, acc(), 1);
    wait_idle();
    inval(inval_of(INV_ALL, 0));
    wait_idle();
    if (pins.size() != 0) fail("pins left after INV_ALL");
    lookup(0, vpn_at(0, 2 * 512 + 7), EXPECT_MISS);
    lookup(2, vpn_at(5, 5), EXPECT_MISS);
    wait_idle();

    // a fill for the set of a PIN arrives with it and waits, so the PIN keeps its way
    for (int k = 1; k <= 4; k++) begin
      lookup(0, vpn_at(0, k * 512 + 9), EXPECT_ANY);
      wait_idle();
    end
    for (int k = 2; k <= 4; k++) lookup(0, vpn_at(0, k * 512 + 9), EXPECT_HIT, 1);
    wait_idle();
    begin
      tlb_entry_t e;
      void'(page_table(0, TAG_VPN_W'(vpn_at(0, 5 * 512 + 9)), e));
      paired_fill  = fill_of(e, 0);
      paired_valid = 1;
    end
    lookup(0, vpn_at(0, 1 * 512 + 9), EXPECT_HIT, 1, acc(), 1);
    wait_idle();
    if (pins.size() != 1) fail("PIN beside a fill of its set did not pin");
    lookup(0, vpn_at(0, 1 * 512 + 9), EXPECT_HIT, 1);
    lookup(0, vpn_at(0, 5 * 512 + 9), EXPECT_HIT, 1);
    wait_idle();

    // a forced fill into the set of a PIN may take its way: the PIN walks and its fill pins it
    lookup(0, vpn_at(0, 6 * 512 + 11), EXPECT_ANY);
    lookup(0, vpn_at(0, 6 * 512 + 12), EXPECT_ANY);
    wait_idle();
    begin
      tlb_entry_t e;
      void'(page_table(0, TAG_VPN_W'(vpn_at(0, 6 * 512 + 11)), e));
      for (int k = 0; k < 60; k++) begin
        fill_jobs.push_back('{fill: fill_of(e, 0), due: now + 2 * k, walked: now});
      end
    end
    for (int r = 0; r < 30; r++) lookup(0, vpn_at(0, 6 * 512 + 12), EXPECT_HIT, 1);
    lookup(0, vpn_at(0, 6 * 512 + 11), EXPECT_ANY, -1, acc(), 1);
    for (int r = 0; r < 30; r++) lookup(0, vpn_at(0, 6 * 512 + 12), EXPECT_HIT, 1);
    wait_idle();
    lookup(0, vpn_at(0, 6 * 512 + 11), EXPECT_HIT, 1, acc(), 1);
    wait_idle();

    // sweep the PIN against a forced fill whose victim is the way the PIN hits
    for (int offset = 10; offset < 40; offset++) begin
      tlb_entry_t e;
      inval(inval_of(INV_ALL, 0));
      wait_idle();
      for (int k = 1; k <= 4; k++) begin
        lookup(0, vpn_at(0, k * 512 + 13), EXPECT_ANY);
        wait_idle();
      end
      lookup(0, vpn_at(0, 7 * 512 + 20), EXPECT_ANY);
      wait_idle();
      for (int j = 0; j < 26; j++) begin
        void'(page_table(0, TAG_VPN_W'(vpn_at(0, (j != 12) ? 100 + j : 9 * 512 + 13)), e));
        fill_jobs.push_back('{fill: fill_of(e, 0), due: now + 2 * j, walked: now});
      end
      for (int r = 0; r < offset; r++) lookup(0, vpn_at(0, 7 * 512 + 20), EXPECT_HIT);
      lookup(0, vpn_at(0, 1 * 512 + 13), EXPECT_ANY, -1, acc(), 1);
      for (int r = 0; r < 20; r++) lookup(0, vpn_at(0, 7 * 512 + 20), EXPECT_HIT);
      wait_idle();
      lookup(0, vpn_at(0, 1 * 512 + 13), EXPECT_ANY);
      wait_idle();
    end
    inval(inval_of(INV_ALL, 0));
    wait_idle();
  endtask

  // pages of fill_some: every context and page in its own set
  function automatic logic [VPN_W-1:0] some_vpn(input int c, input int k);
    return vpn_at((k % 2) * 2, ((k + 6 * c) << 9) | ((k * 37 + 3 + c * SETS / 8) & (SETS - 1)));
  endfunction

  task automatic fill_some();
    for (int c = 0; c < NUM_CTX; c++) begin
      for (int k = 0; k < 6; k++) lookup(c, some_vpn(c, k), EXPECT_ANY);
      lookup(c, vpn_at(3, 11), EXPECT_ANY);
    end
    wait_idle();
    for (int c = 0; c < NUM_CTX; c++) begin
      for (int k = 0; k < 6; k++) lookup(c, some_vpn(c, k), EXPECT_ANY);
    end
    wait_idle();
  endtask

  task automatic test_invalidations();
    fill_some();
    // by address: two probe steps while no split entry exists
    inval_time(inval_of(INV_VA, 0, some_vpn(0, 0)), 2, 12, "INV_VA without split entries");
    lookup(0, some_vpn(0, 0), EXPECT_MISS);
    lookup(0, some_vpn(0, 1), EXPECT_HIT);
    lookup(1, some_vpn(1, 1), EXPECT_HIT);
    wait_idle();
    // ASID given: global entries stay
    lookup(0, vpn_at(0, 'h00a55), EXPECT_ANY);
    wait_idle();
    inval(inval_of(INV_VA, 1, vpn_at(0, 'h00a55), 1));
    wait_idle();
    lookup(1, vpn_at(0, 'h00a55), EXPECT_HIT);
    wait_idle();
    inval(inval_of(INV_VA, 1, vpn_at(0, 'h00a55), 0));
    lookup(0, vpn_at(0, 'h00a55), EXPECT_MISS);
    wait_idle();

    // context invalidation leaves the array alone
    fill_some();
    inval_time(inval_of(INV_CTX, 0), 1, 10, "INV_CTX");
    lookup(0, some_vpn(0, 1), EXPECT_HIT);
    wait_idle();

    // scans: lookups behind the invalidation never see covered entries
    inval(inval_of(INV_ASID, 0));
    for (int k = 0; k < 6; k++) lookup(0, some_vpn(0, k), EXPECT_ANY);
    for (int k = 0; k < 6; k++) lookup(1, some_vpn(1, k), EXPECT_HIT);
    wait_idle();
    inval_time(inval_of(INV_GPA, 2, some_vpn(2, 0)), SETS, SETS + 30, "INV_GPA");
    lookup(2, some_vpn(2, 0), EXPECT_MISS);
    lookup(2, some_vpn(2, 1), EXPECT_HIT);
    wait_idle();
    inval(inval_of(INV_VMID, 3));
    for (int k = 0; k < 6; k++) lookup(3, some_vpn(3, k), EXPECT_MISS);
    lookup(3, vpn_at(3, 11), EXPECT_MISS);
    wait_idle();
    inval(inval_of(INV_ALL, 0));
    for (int c = 0; c < NUM_CTX; c++) lookup(c, some_vpn(c, 1), EXPECT_MISS);
    wait_idle();
  endtask

  task automatic test_split();
    // a 2 MiB stage-1 page split into 4 KiB nested entries over many sets
    for (int k = 0; k < 12; k++) lookup(3, vpn_at(1, 'h400 + k * 7), EXPECT_ANY);
    wait_idle();
    for (int k = 0; k < 12; k++) lookup(3, vpn_at(1, 'h400 + k * 7), EXPECT_HIT, 1);
    lookup(4, vpn_at(2, 'h2_0400), EXPECT_ANY);
    wait_idle();
    inval_time(inval_of(INV_VA, 3, vpn_at(1, 'h5ff)), SETS, SETS + 30, "INV_VA with split entries");
    for (int k = 0; k < 12; k++) lookup(3, vpn_at(1, 'h400 + k * 7), EXPECT_MISS);
    wait_idle();
    // a 1 GiB stage-1 page split into 2 MiB nested entries
    lookup(4, vpn_at(2, 'h2_0400), EXPECT_ANY);
    lookup(4, vpn_at(2, 'h3_0400), EXPECT_ANY);
    wait_idle();
    inval(inval_of(INV_VA, 4, vpn_at(2, 'h0_0000)));
    lookup(4, vpn_at(2, 'h2_0400), EXPECT_MISS);
    lookup(4, vpn_at(2, 'h3_0400), EXPECT_MISS);
    wait_idle();
    inval(inval_of(INV_ALL, 0));
    wait_idle();
    inval_time(inval_of(INV_VA, 3, vpn_at(1, 'h5ff)), 2, 12, "INV_VA after INV_ALL");
  endtask

  task automatic test_queued_fills();
    // hits take every slot, so fills wait in the queue and hits keep their latency
    for (int k = 0; k < 4; k++) lookup(0, vpn_at(0, 'h10 + k), EXPECT_ANY);
    wait_idle();
    fill_delay_max = 3;
    for (int r = 0; r < 40; r++) begin
      lookup(0, vpn_at(0, 'h10 + (r % 4)), EXPECT_HIT, 1);
      if (r % 4 == 0) lookup(0, vpn_at(0, 'h300 + r), EXPECT_MISS);
    end
    for (int r = 0; r < 30; r++) lookup(0, vpn_at(0, 'h10 + (r % 4)), EXPECT_HIT, 1);
    wait_idle();

    // a page that misses again while its fill is queued is filled twice
    for (int r = 0; r < 12; r++) begin
      lookup(0, vpn_at(0, 'h10 + (r % 4)), EXPECT_HIT, 1);
      if (r % 3 == 0) lookup(0, vpn_at(0, 'h555), EXPECT_ANY);
    end
    for (int r = 0; r < 20; r++) lookup(0, vpn_at(0, 'h10 + (r % 4)), EXPECT_HIT, 1);
    wait_idle();
    inval(inval_of(INV_VA, 0, vpn_at(0, 'h555)));
    walker_on = 0;
    lookup(0, vpn_at(0, 'h555), EXPECT_MISS);
    wait_idle();
    walker_on = 1;

    // an invalidation drops fills still in the queue
    for (int r = 0; r < 24; r++) begin
      lookup(0, vpn_at(0, 'h10 + (r % 4)), EXPECT_ANY);
      if (r % 2 == 0) lookup(0, vpn_at(0, 'h600 + r), EXPECT_ANY);
    end
    inval(inval_of(INV_ASID, 0));
    for (int r = 0; r < 8; r++) lookup(0, vpn_at(0, 'h600 + r * 2), EXPECT_ANY);
    wait_idle();
    fill_delay_max = 20;
  endtask

  task automatic test_scan_under_load();
    fill_some();
    for (int k = 0; k < 4; k++) lookup(1, vpn_at(0, 'h20 + k), EXPECT_ANY);
    wait_idle();
    // every slot wanted by lookups: the scan still gets one in four
    inval(inval_of(INV_VMID, 2));
    for (int r = 0; r < 2200; r++) lookup(1, vpn_at(0, 'h20 + (r % 4)), EXPECT_HIT);
    wait_idle(40000);
    if (invals[invals.size()-1].done - invals[invals.size()-1].accept > SCAN_MIN_PERIOD * SETS + 40)
    begin
      fail($sformatf(
           "scan under load took %0d cycles",
           invals[invals.size()-1].done - invals[invals.size()-1].accept
           ));
    end
  endtask

  // an answer held by the router leaves before an invalidation behind it passes, or is stale
  task automatic test_held_answer();
    int rsp_full_before;
    lookup(0, vpn_at(0, 'h0300), EXPECT_ANY);
    wait_idle();
    for (int scope = 0; scope < 2; scope++) begin
      rsp_ready_pct = 0;
      lookup(0, vpn_at(0, 'h0300), EXPECT_HIT);
      inval(inval_of(scope ? INV_CTX : INV_VA, 0, vpn_at(0, 'h0300)));
      lookup(0, vpn_at(0, 'h0300), EXPECT_ANY);
      repeat (20) @(posedge clk);
      rsp_ready_pct = 100;
      wait_idle();
    end

    // a first-probe hit overtakes a second probe while the router holds off, so two answers wait
    lookup(0, vpn_at(2, 'h0_0500), EXPECT_ANY);
    lookup(0, vpn_at(0, 'h0301), EXPECT_ANY);
    wait_idle();
    rsp_full_before = cover_rsp_full;
    rsp_ready_pct = 0;
    pred_override = 'b011;
    lookup(0, vpn_at(2, 'h0_0501), EXPECT_HIT);
    lookup(0, vpn_at(0, 'h0301), EXPECT_HIT);
    repeat (20) @(posedge clk);
    pred_override = -1;
    rsp_ready_pct = 100;
    wait_idle();
    if (cover_rsp_full == rsp_full_before)
      fail("two held answers did not fill the response buffer");
  endtask

  // lookups every cycle, many with second probes, and fills at two in three cycles keep the
  // fill queue at its forcing level while a scan runs: a due scan step still gets the array
  task automatic test_scan_against_fills();
    int reached;
    int count;
    tlb_entry_t e;
    for (int k = 0; k < 4; k++) lookup(1, vpn_at(0, 'h20 + k), EXPECT_ANY);
    lookup(1, vpn_at(2, 'h0_0600), EXPECT_ANY);
    wait_idle();
    walker_on = 0;
    reached = cover_scan_due_full;
    count = 150;
    inval(inval_of(INV_VMID, 2));
    for (int r = 0; r < 2400; r++) begin
      lookup(1, (r % 2) ? vpn_at(2, 'h0_0600 + r % 5) : vpn_at(0, 'h20 + (r / 2) % 4), EXPECT_HIT);
    end
    for (int k = 0; k < count; k++) begin
      void'(page_table(0, TAG_VPN_W'(vpn_at(0, 'h100 + k)), e));
      fill_jobs.push_back('{fill: fill_of(e, 0), due: now + 8 + 3 * (k / 2) + k % 2,
                          walked: now + 8 + 3 * (k / 2) + k % 2});
    end
    wait_idle(40000);
    if (invals[invals.size()-1].done - invals[invals.size()-1].accept > SCAN_MIN_PERIOD * SETS + 40)
    begin
      fail($sformatf(
           "scan against fills took %0d cycles",
           invals[invals.size()-1].done - invals[invals.size()-1].accept
           ));
    end
    if (cover_scan_due_full == reached) fail("no scan step fell due beside a forced fill");
    walker_on = 1;

    // every fill reached the array
    for (int k = 0; k < count; k++) lookup(0, vpn_at(0, 'h100 + k), EXPECT_HIT, 1);
    wait_idle();
  endtask

  // a lookup of page A reads set 0 while the lookup ahead of it misses its first probe, and the
  // scan of an invalidation of A and a fresh fill of A meet it: it misses or hits the fresh entry
  task automatic test_refill_behind_inval();
    logic [VPN_W-1:0] page_a;
    tlb_entry_t fresh;
    tlb_entry_t other;
    int reached;
    page_a  = vpn_at(0, 'h200);
    reached = cover_read_beside_probe;
    for (int offset = 0; offset < 24; offset++) begin
      inval(inval_of(INV_ALL, 0));
      wait_idle();
      lookup(0, page_a, EXPECT_MISS);
      lookup(0, vpn_at(2, 'h0_0800), EXPECT_ANY);
      wait_idle();
      walker_on = 0;
      pred_override = 'b011;
      inval(inval_of((offset % 2) ? INV_ASID : INV_VA, 0, page_a));
      lookup(0, vpn_at(0, 'h1000 + offset), EXPECT_MISS);
      lookup(0, page_a, EXPECT_ANY);
      for (int r = 0; r < 40; r++) begin
        lookup(0, (r % 3 == 2) ? vpn_at(0, 'h1400 + r) : page_a,
               (r % 3 == 2) ? EXPECT_MISS : EXPECT_ANY);
      end
      while (invals[invals.size()-1].strobe < 0) @(posedge clk);

      // fills that force their way in, then the fresh entry of A
      for (int k = 0; k < 9; k++) begin
        void'(page_table(0, TAG_VPN_W'(vpn_at(0, 'h2000 + 'h11 * k + offset)), other));
        fill_jobs.push_back('{fill: fill_of(other, 0), due: now + k, walked: now + k
                            });
      end
      void'(page_table(0, TAG_VPN_W'(page_a), fresh));
      fill_jobs.push_back('{fill: fill_of(fresh, 0), due: now + offset / 2,
                          walked: now + offset / 2});
      wait_idle();
      pred_override = -1;
      walker_on = 1;
      lookup(0, page_a, EXPECT_ANY);
      wait_idle();
    end
    if (cover_read_beside_probe == reached) fail("no lookup read set 0 beside a first-probe miss");
  endtask

  // second-probe hits beside fills in every cycle for long runs. Most runs fill contexts other
  // than those of the hits, and every fourth run fills the hits' own contexts, so both lanes carry
  // updates of two contexts and of one context in the same cycle. The 4 KiB fills go to sets that
  // are multiples of four, away from the 2 MiB sets that the hits read.
  task automatic test_updates_beside_fills();
    localparam int ROUNDS = 12;
    localparam int HITS = 16;
    int run;
    int c;
    int moves_before;
    int sticky_before;
    int page;
    tlb_entry_t e;
    pipe_op_t op;
    lookup(0, vpn_at(2, 'h0_0400), EXPECT_ANY);
    lookup(1, vpn_at(2, 'h0_0600), EXPECT_ANY);
    wait_idle();
    walker_on = 0;
    rsp_ready_pct = 100;
    op_gap_pct = 0;
    pred_override = 'b011;
    hold_check_on = 1;
    page = 0;
    for (int r = 0; r <= ROUNDS; r++) begin
      run = (r == ROUNDS) ? 240 : 40;
      moves_before = guesses_seen;
      sticky_before = sticky_lane_seen;
      for (int h = 0; h < HITS; h++) begin
        op = make_lookup(h % 2, vpn_at(2, ((h % 2) ? 'h0_0600 : 'h0_0400) + 16 + (r + h) % 32),
                         acc());
        hit_watch[int'(op.req.req.pid)] = h % 2;
        send(op, EXPECT_HIT);
      end
      for (int f = 0; f < run; f++) begin
        c = (r % 4 == 3) ? f % 2 : ((f % 2) ? 5 : 2);
        void'(page_table(c, TAG_VPN_W'(vpn_at(0, 'h300 + 4 * page)), e));
        page++;
        fill_jobs.push_back('{fill: fill_of(e, CTX_IDX_W'(c)), due: now + 2 + f,
                            walked: now + 2 + f});
      end
      wait_idle();
      if (guesses_seen - moves_before != HITS) begin
        fail($sformatf("round %0d: %0d predictor updates for %0d second-probe hits", r,
                       guesses_seen - moves_before, HITS));
      end
      if (sticky_lane_seen - sticky_before != run) begin
        fail($sformatf("round %0d: %0d sticky updates for %0d fills", r,
                       sticky_lane_seen - sticky_before, run));
      end
    end
    if (hit_watch.size() != 0) fail($sformatf("%0d watched hits never answered", hit_watch.size()));
    if (cover_lanes_apart == 0) fail("no cycle with both lanes valid for two contexts");
    if (cover_lanes_same == 0) fail("no cycle with both lanes valid for one context");
    hit_watch.delete();
    hold_check_on = 0;
    pred_override = -1;
    walker_on = 1;
  endtask

  // a stale request may carry the index of a context-cache entry since loaded for another
  // context, so neither its second-probe hit nor its walk may touch that entry's bits
  task automatic test_stale_predictor();
    pipe_op_t op;
    ctx_state_t other;
    int guesses_before;
    lookup(0, vpn_at(2, 'h0_0500), EXPECT_MISS);
    wait_idle();
    other = ctx[1];
    guesses_before = guesses_seen;
    pred_override = 'b011;
    op = make_lookup(0, vpn_at(2, 'h0_0501), acc());
    op.stale = 1'b1;
    op.pred.idx = CTX_IDX_W'(1);
    send(op, EXPECT_HIT);
    op = make_lookup(0, vpn_at(0, 'h0_0502), acc());
    op.stale = 1'b1;
    op.pred.idx = CTX_IDX_W'(1);
    send(op, EXPECT_MISS);
    wait_idle();
    pred_override = -1;
    if (guesses_seen != guesses_before) fail("a stale second-probe hit moved a predictor");
    if (ctx[1].first_2m != other.first_2m || ctx[1].seen_4k != other.seen_4k ||
        ctx[1].seen_2m != other.seen_2m) begin
      fail("a stale request changed the predictor or sticky bits of another context");
    end
  endtask

  // fills at the walker's highest rate, one a cycle, meet lookups and a scan that keep the array
  // busy. A fill may be dropped when the queue is full, at most one in each four cycles, since the
  // array then serves a fill in every cycle but the one of a due scan step. The first fill that
  // serves a PIN waiting for its walk is never dropped, so the PIN sent again hits and pins.
  // The PIN's fill is sent one scan period after a drop, so that in every round it meets the
  // queue full with no fill written; the drop is read from the design only to time the stimulus.
  // writes that land between the victim stage and the fill's write: updates of the fill's set by
  // the compare stage, a fill of the same set just before, and invalidations. Each round fills
  // set FWD_SET, queues fills behind a stream of hits to another set, and ends the stream with the
  // write under test, so that the fills follow it in the first free cycles. The victim and row of
  // every fill are checked by model_rows.
  localparam int FWD_SET = 21;
  localparam int FWD_HIT_SET = 40;
  localparam int FWD_OTHER_SET = 50;

  function automatic logic [VPN_W-1:0] fwd_vpn(input int set, input int k);
    return vpn_at(0, k * 512 + set);
  endfunction

  task automatic queue_fill(input int set, input int k, input int delay, input longint walked);
    tlb_entry_t e;
    void'(page_table(0, TAG_VPN_W'(fwd_vpn(set, k)), e));
    fill_jobs.push_back('{fill: fill_of(e, 0), due: now + delay, walked: walked});
  endtask

  task automatic hit_stream(input int count);
    for (int r = 0; r < count; r++) lookup(0, fwd_vpn(FWD_HIT_SET, 1), EXPECT_HIT);
  endtask

  task automatic fwd_round_start();
    inval(inval_of(INV_ALL, 0));
    wait_idle();
    for (int k = 1; k <= 4; k++) begin
      lookup(0, fwd_vpn(FWD_SET, k), EXPECT_ANY);
      wait_idle();
    end
    lookup(0, fwd_vpn(FWD_HIT_SET, 1), EXPECT_ANY);
    wait_idle();
  endtask

  // copies of a page in the model's rows of its set: all, and those without D
  function automatic int copies(input int c, input logic [VPN_W-1:0] vpn, input bit clean_only);
    tlb_entry_t e;
    int set;
    int count;
    void'(page_table(c, TAG_VPN_W'(vpn), e));
    set = set_of(e);
    count = 0;
    for (int w = 0; w < TLB_WAYS; w++) begin
      if (row_valid[set][w] && row_entry[set][w].vpn == e.vpn && row_entry[set][w].vmid == e.vmid &&
          (!clean_only || !row_entry[set][w].dirty)) begin
        count++;
      end
    end
    return count;
  endfunction

  // a lookup that must hit the lowest way of the model's row that allows its access
  task automatic lookup_lowest(input int c, input logic [VPN_W-1:0] vpn, input access_t a);
    pipe_op_t op;
    tlb_entry_t e;
    int set;
    int id;
    op = make_lookup(c, vpn, a);
    void'(page_table(c, TAG_VPN_W'(vpn), e));
    set = set_of(e);
    send(op, EXPECT_HIT, 1);
    id = int'(op.req.req.pid);
    for (int w = TLB_WAYS - 1; w >= 0; w--) begin
      if (row_valid[set][w] && model_match(row_entry[set][w], op) &&
          model_perm(row_entry[set][w], a, ctx[c].sum)) begin
        ops[id].want_valid = 1;
        ops[id].want = row_entry[set][w];
      end
    end
    if (!ops[id].want_valid) fail("lookup_lowest: no copy in the model allows the access");
  endtask

  function automatic int superpage_copies(input tlb_entry_t e);
    int count;
    count = 0;
    for (int i = 0; i < SUPERPAGES; i++) begin
      if (u_dut.u_superpage.valid_q[i] && u_dut.u_superpage.entry_q[i].vpn == e.vpn &&
          u_dut.u_superpage.entry_q[i].vmid == e.vmid) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic void clear_reports();
    pin_reports[PIN_FILL_PINNED] = 0;
    pin_reports[PIN_FILL_LIMIT] = 0;
    pin_reports[PIN_FILL_DROPPED] = 0;
  endfunction

  task automatic expect_reports(input int pinned, input int limit, input int dropped,
                                input string what);
    if (pin_reports[PIN_FILL_PINNED] != pinned || pin_reports[PIN_FILL_LIMIT] != limit ||
        pin_reports[PIN_FILL_DROPPED] != dropped) begin
      fail($sformatf("%s: PIN fill reports %0d pinned %0d limit %0d dropped, expected %0d %0d %0d",
                     what, pin_reports[PIN_FILL_PINNED], pin_reports[PIN_FILL_LIMIT],
                     pin_reports[PIN_FILL_DROPPED], pinned, limit, dropped));
    end
  endtask

  task automatic test_pin_fills();
    tlb_entry_t e;
    int set;
    int dropped_rounds;
    clear_reports();

    // a PIN that misses is pinned by its own fill, and a fill of the same set in the next cycle
    // takes another way
    for (int k = 1; k <= 4; k++) lookup(0, vpn_at(0, k * 512 + 21), EXPECT_MISS);
    wait_idle();
    walker_on = 0;
    lookup(0, vpn_at(0, 5 * 512 + 21), EXPECT_MISS, -1, acc(), 1);
    wait_idle();
    void'(page_table(0, TAG_VPN_W'(vpn_at(0, 5 * 512 + 21)), e));
    fill_jobs.push_back('{fill: fill_of(e, 0, 1), due: now, walked: now});
    for (int k = 6; k <= 8; k++) begin
      void'(page_table(0, TAG_VPN_W'(vpn_at(0, k * 512 + 21)), e));
      fill_jobs.push_back('{fill: fill_of(e, 0), due: now + 1, walked: now});
    end
    wait_idle();
    walker_on = 1;
    expect_reports(1, 0, 0, "PIN fill");
    if (pins.size() != 1) fail($sformatf("%0d pinned entries after a PIN fill", pins.size()));
    for (int k = 9; k < 30; k++) lookup(0, vpn_at(0, k * 512 + 21), EXPECT_ANY);
    wait_idle();
    lookup(0, vpn_at(0, 5 * 512 + 21), EXPECT_HIT, 1, acc(), 1);
    wait_idle();
    if (pins.size() != 1) fail("PIN of a page pinned by its fill pinned it again");

    // the second PIN fill of the set pins, the third meets the limit and is written unpinned
    lookup(0, vpn_at(0, 40 * 512 + 21), EXPECT_MISS, -1, acc(), 1);
    wait_idle();
    lookup(0, vpn_at(0, 41 * 512 + 21), EXPECT_MISS, -1, acc(), 1);
    wait_idle();
    expect_reports(2, 1, 0, "PIN fills of one set");
    lookup(0, vpn_at(0, 41 * 512 + 21), EXPECT_HIT, 1);
    wait_idle();
    set = set_of(e);
    if (ones(row_pinned[set]) != PIN_WAYS) fail("set not at the pin limit after two PIN fills");

    // superpage PIN fills up to the array's limit
    for (int g = 3; g < 4 + SP_PINS; g++) begin
      lookup(2, vpn_at(g, 7), EXPECT_MISS, -1, acc(), 1);
      wait_idle();
    end
    expect_reports(2 + SP_PINS, 2, 0, "superpage PIN fills");
    inval(inval_of(INV_ALL, 0));
    wait_idle();

    // an invalidation between the walk and the fill drops it, queued or arriving with it
    dropped_rounds = 0;
    lookup(1, vpn_at(0, 'h33), EXPECT_ANY);
    wait_idle();
    walker_on = 0;
    for (int offset = 0; offset < 24; offset++) begin
      int dropped_before;
      dropped_before = pin_reports[PIN_FILL_DROPPED];
      void'(page_table(0, TAG_VPN_W'(vpn_at(0, 'h500 + offset)), e));
      for (int r = 0; r < 12; r++) lookup(1, vpn_at(0, 'h33), EXPECT_HIT);
      inval(inval_of(INV_VMID, 2));
      for (int r = 0; r < 4; r++) lookup(1, vpn_at(0, 'h33), EXPECT_HIT);
      fill_jobs.push_back('{fill: fill_of(e, 0, 1), due: now + offset, walked: now + offset});
      wait_idle();
      if (pin_reports[PIN_FILL_DROPPED] > dropped_before) dropped_rounds++;
    end
    // a PIN fill written while a covering invalidation still scans pins nothing and is dropped
    begin
      int dropped_before;
      dropped_before = pin_reports[PIN_FILL_DROPPED];
      inval(inval_of(INV_VMID, 0));
      while (!inval_if.valid) @(posedge clk);
      void'(page_table(0, TAG_VPN_W'(vpn_at(0, 'h777)), e));
      fill_jobs.push_back('{fill: fill_of(e, 0, 1), due: now + 6, walked: now + 6});
      wait_idle();
      if (pin_reports[PIN_FILL_DROPPED] != dropped_before + 1) begin
        fail("PIN fill under a covering scan not dropped");
      end
    end
    walker_on = 1;
    if (pin_waiting != 0) fail($sformatf("%0d PIN fills never reported", pin_waiting));
    $display("PIN fills: %0d pinned, %0d at the limit, %0d dropped (%0d of 24 rounds)",
             pin_reports[PIN_FILL_PINNED], pin_reports[PIN_FILL_LIMIT],
             pin_reports[PIN_FILL_DROPPED], dropped_rounds);
    if (dropped_rounds == 0 || dropped_rounds == 24) fail("invalidation sweep missed a case");
    if (cover_pin_then_fill == 0) fail("no fill followed a pinned fill into its set");
    inval(inval_of(INV_ALL, 0));
    wait_idle();
  endtask

  task automatic test_clean_copies();
    tlb_entry_t clean;
    tlb_entry_t dirty;
    logic [VPN_W-1:0] page;
    int set;
    int taken;
    walk_req_t walk;
    hint_expected = 1;
    page = vpn_at(0, 7 * 512 + 63);
    void'(page_table(0, TAG_VPN_W'(page), clean));
    dirty = clean;
    dirty.dirty = 1'b1;
    set = set_of(clean);

    // a clean and a dirty copy side by side: a read takes the lowest way, a write the dirty one
    lookup(0, page, EXPECT_MISS);
    wait_idle();
    fill_jobs.push_back('{fill: fill_of(dirty, 0), due: now, walked: now});
    wait_idle();
    if (copies(0, page, 0) != 2) fail("set does not hold the clean and the dirty copy");
    lookup_lowest(0, page, acc());
    lookup_lowest(0, page, acc(1));
    wait_idle();

    // a write that meets only the clean copy names it, and its fill overwrites it
    inval(inval_of(INV_ALL, 0));
    wait_idle();
    lookup(0, page, EXPECT_MISS);
    wait_idle();
    taken = replace_taken;
    lookup(0, page, EXPECT_MISS, -1, acc(1));
    wait_idle();
    if (!last_walk.replace.valid || last_walk.replace.pinned) fail("write miss named no clean way");
    if (replace_taken != taken + 1) fail("write fill did not overwrite the clean way");
    if (copies(0, page, 0) != 1 || copies(0, page, 1) != 0) fail("clean copy beside the dirty one");
    lookup_lowest(0, page, acc(1));
    wait_idle();

    // the same over a pinned clean copy: the way keeps its pin, and a PIN write adds none
    inval(inval_of(INV_ALL, 0));
    wait_idle();
    lookup(0, page, EXPECT_MISS);
    wait_idle();
    lookup(0, page, EXPECT_HIT, 1, acc(), 1);
    wait_idle();
    taken = replace_pinned_taken;
    lookup(0, page, EXPECT_MISS, -1, acc(1));
    wait_idle();
    if (!last_walk.replace.valid || !last_walk.replace.pinned) begin
      fail("write miss named no pinned way");
    end
    if (replace_pinned_taken != taken + 1) begin
      fail("write fill did not overwrite the pinned clean way");
    end
    if (ones(row_pinned[set]) != 1 || pins.size() != 1) fail("pinned copy lost or pinned twice");
    if (copies(0, page, 1) != 0) fail("pinned clean copy beside the dirty one");
    lookup(0, page, EXPECT_HIT, 1, acc(1), 1);
    wait_idle();
    if (pins.size() != 1) fail("PIN write of a pinned dirty copy pinned it again");

    // a PIN write over a pinned clean copy completes from its fill without a second pin
    inval(inval_of(INV_ALL, 0));
    wait_idle();
    clear_reports();
    lookup(0, page, EXPECT_MISS);
    wait_idle();
    lookup(0, page, EXPECT_HIT, 1, acc(), 1);
    wait_idle();
    taken = replace_pinned_taken;
    lookup(0, page, EXPECT_MISS, -1, acc(1), 1);
    wait_idle();
    expect_reports(1, 0, 0, "PIN write over a pinned clean copy");
    if (replace_pinned_taken != taken + 1) fail("PIN write fill did not take the pinned clean way");
    if (ones(row_pinned[set]) != 1 || pins.size() != 1) fail("PIN write fill pinned a second way");

    // a way pinned after the lookup named it unpinned is kept, and the fill takes another
    inval(inval_of(INV_ALL, 0));
    wait_idle();
    lookup(0, page, EXPECT_MISS);
    wait_idle();
    walker_on = 0;
    lookup(0, page, EXPECT_MISS, -1, acc(1));
    wait_idle();
    walk = last_walk;
    if (!walk.replace.valid || walk.replace.pinned) fail("write miss named no clean way");
    lookup(0, page, EXPECT_HIT, 1, acc(), 1);
    wait_idle();
    taken = replace_taken + replace_pinned_taken;
    fill_jobs.push_back('{fill: fill_of(dirty, 0, 0, walk.replace), due: now, walked: now});
    wait_idle();
    walker_on = 1;
    if (replace_taken + replace_pinned_taken != taken) begin
      fail("fill took a way pinned since its lookup");
    end
    if (copies(0, page, 0) != 2 || ones(row_pinned[set]) != 1) fail("pinned clean copy not kept");

    // a superpage write fill overwrites the clean superpage entry its lookup named
    inval(inval_of(INV_ALL, 0));
    wait_idle();
    page = vpn_at(5, 63);
    void'(page_table(0, TAG_VPN_W'(page), clean));
    lookup(0, page, EXPECT_MISS);
    wait_idle();
    lookup(0, page, EXPECT_MISS, -1, acc(1));
    wait_idle();
    if (!last_walk.replace.valid || !last_walk.replace.superpage) begin
      fail("superpage write named no entry");
    end
    if (superpage_copies(clean) != 1) fail("clean superpage copy beside the dirty one");
    lookup(0, page, EXPECT_HIT, 1, acc(1));
    wait_idle();

    // a 4 KiB clean copy in the set that its 2 MiB index also names, met by the 2 MiB probe
    inval(inval_of(INV_ALL, 0));
    wait_idle();
    page = vpn_at(0, 63 * 512 + 63);
    void'(page_table(0, TAG_VPN_W'(page), clean));
    set = set_of(clean);
    if (vpn_set(TAG_VPN_W'(page), 1) != set || clean.size != PAGE_4K || clean.dirty) begin
      fail("page is no 4 KiB clean page with equal set indices");
    end
    pred_override = 'b001;
    lookup(0, page, EXPECT_MISS);
    wait_idle();
    taken = replace_taken;
    lookup(0, page, EXPECT_MISS, -1, acc(1));
    wait_idle();
    if (!last_walk.replace.valid || last_walk.replace.pinned) fail("2 MiB probe named no way");
    if (replace_taken != taken + 1) fail("write fill did not overwrite the clean way");
    if (copies(0, page, 0) != 1 || copies(0, page, 1) != 0) fail("clean copy beside the dirty one");

    // the same pinned by two read PINs: the 4 KiB probe goes first and the 2 MiB probe names the
    // way last, and the PIN write's fill takes the pinned way without a second pin
    inval(inval_of(INV_ALL, 0));
    wait_idle();
    clear_reports();
    lookup(0, page, EXPECT_MISS);
    wait_idle();
    lookup(0, page, EXPECT_HIT, 1, acc(), 1);
    wait_idle();
    lookup(0, page, EXPECT_HIT, 1, acc(), 1);
    wait_idle();
    taken = replace_pinned_taken;
    lookup(0, page, EXPECT_MISS, -1, acc(1), 1);
    wait_idle();
    if (!last_walk.replace.valid || !last_walk.replace.pinned) fail("2 MiB probe named no pin");
    expect_reports(1, 0, 0, "PIN write over a pinned clean copy named by the 2 MiB probe");
    if (replace_pinned_taken != taken + 1) fail("PIN write fill did not take the pinned clean way");
    if (ones(row_pinned[set]) != 1 || pins.size() != 1) fail("PIN write fill pinned a second way");
    if (copies(0, page, 1) != 0) fail("pinned clean copy beside the dirty one");
    lookup(0, page, EXPECT_HIT, 1, acc(1), 1);
    wait_idle();
    pred_override = -1;
    hint_expected = 0;
    inval(inval_of(INV_ALL, 0));
    wait_idle();
  endtask

  task automatic test_fill_forwarding();
    int start_fills;
    start_fills = row_fills;
    for (int round = 0; round < 24; round++) begin
      int tail;
      tail = round / 6;
      fwd_round_start();
      case (round % 6)
        // a touch of the set just before the victim stage of a fill behind another fill, then a
        // second fill of the set
        0: begin
          queue_fill(FWD_OTHER_SET, 5 + tail, 2, now);
          queue_fill(FWD_SET, 5 + tail, 3, now);
          queue_fill(FWD_SET, 9 + tail, 4, now);
          hit_stream(12);
          lookup(0, fwd_vpn(FWD_SET, 1 + tail), EXPECT_HIT);
        end
        // a touch while the fill waits at the head, then a hit elsewhere in the last cycle
        1: begin
          queue_fill(FWD_SET, 5 + tail, 2, now);
          queue_fill(FWD_SET, 9 + tail, 3, now);
          hit_stream(12);
          lookup(0, fwd_vpn(FWD_SET, 1 + tail), EXPECT_HIT);
          hit_stream(1 + tail % 2);
        end
        // a PIN of the set while the fill ahead of its own is written
        2: begin
          queue_fill(FWD_OTHER_SET, 5 + tail, 2, now);
          queue_fill(FWD_SET, 5 + tail, 3, now);
          hit_stream(12);
          lookup(0, fwd_vpn(FWD_SET, 1 + tail), EXPECT_ANY, -1, acc(), 1);
        end
        // a PIN of the set while its fill waits at the head
        3: begin
          queue_fill(FWD_SET, 5 + tail, 2, now);
          hit_stream(12);
          lookup(0, fwd_vpn(FWD_SET, 1 + tail), EXPECT_ANY, -1, acc(), 1);
          hit_stream(1 + tail % 2);
        end
        // a scan clear of the set by an invalidation whose probe steps meet the fills; the walks
        // of the fills start after the invalidation, and their arrival is swept below
        4: begin
          hit_stream(4);
          inval(inval_of(INV_VA, 0, fwd_vpn(FWD_SET, 2), 0));
          queue_fill(FWD_SET, 5 + tail, 4 + tail, now + 1000);
          queue_fill(FWD_SET, 9 + tail, 5 + tail, now + 1000);
        end
        // an invalidate-all passes while fills of the set wait, and drops them
        5: begin
          queue_fill(FWD_SET, 5 + tail, 2, now);
          queue_fill(FWD_SET, 9 + tail, 3, now + 20);
          hit_stream(8);
          inval(inval_of(INV_ALL, 0));
          for (int r = 0; r < 4; r++) lookup(0, fwd_vpn(FWD_HIT_SET, 1), EXPECT_ANY);
        end
      endcase
      wait_idle();
      // the set's next fill after the round
      lookup(0, fwd_vpn(FWD_SET, 13 + round), EXPECT_ANY);
      wait_idle();
    end
    for (int delay = 2; delay < 14; delay++) begin
      fwd_round_start();
      inval(inval_of(INV_VA, 0, fwd_vpn(FWD_SET, 2), 0));
      queue_fill(FWD_SET, 5, delay, now + 1000);
      queue_fill(FWD_SET, 9, delay + 1, now + 1000);
      wait_idle();
    end
    inval(inval_of(INV_ALL, 0));
    wait_idle();
    if (row_fills - start_fills < 24 * 5) begin
      fail($sformatf("forwarding rounds wrote only %0d fills", row_fills - start_fills));
    end
  endtask

  task automatic test_fill_burst();
    localparam int BURST = 48;
    localparam int ROUNDS = 8;
    logic [VPN_W-1:0] pin_page;
    tlb_entry_t e;
    tlb_entry_t pin_entry;
    int walks_before;
    int dropped;
    int dropped_total;
    int pin_full_before;
    int pin_full_rounds;
    bit pin_sent;
    dropped_total = 0;
    pin_full_rounds = 0;
    for (int round = 0; round < ROUNDS; round++) begin
      inval(inval_of(INV_ALL, 0));
      wait_idle();
      for (int k = 0; k < 4; k++) lookup(1, vpn_at(0, 'h20 + k), EXPECT_ANY);
      lookup(1, vpn_at(2, 'h0_0600), EXPECT_ANY);
      wait_idle();
      walker_on = 0;
      pin_page  = vpn_at(0, 'h40 + BURST + round);
      void'(page_table(0, TAG_VPN_W'(pin_page), pin_entry));

      // a scan under load, and the PIN misses behind it
      walks_before = walks_seen;
      inval(inval_of(INV_VMID, 2));
      lookup(0, pin_page, EXPECT_MISS, -1, acc(), 1);
      for (int r = 0; r < 600; r++) begin
        lookup(1, (r % 2) ? vpn_at(2, 'h0_0600 + r % 5) : vpn_at(0, 'h20 + (r / 2) % 4),
               EXPECT_HIT);
      end
      while (walks_seen == walks_before) @(posedge clk);

      // the burst, with the PIN's fill timed to the next full cycle after the first drop
      pin_full_before = cover_pin_full;
      for (int k = 0; k < BURST; k++) begin
        void'(page_table(0, TAG_VPN_W'(vpn_at(0, 'h40 + k)), e));
        fill_jobs.push_back('{fill: fill_of(e, 0), due: now + k, walked: now});
      end
      pin_sent = 0;
      for (int c = 0; c < BURST && !pin_sent; c++) begin
        @(posedge clk);
        if (u_dut.fill_arrive && u_dut.fill_small && !u_dut.u_fill_queue.push) begin
          fill_jobs.push_front('{fill: fill_of(pin_entry, 0, 1),
                               due: now + SCAN_MIN_PERIOD - 1, walked: now});
          pin_sent = 1;
        end
      end
      if (!pin_sent) begin
        fill_jobs.push_back('{fill: fill_of(pin_entry, 0, 1), due: now, walked: now});
      end
      wait_idle();
      if (cover_pin_full > pin_full_before) pin_full_rounds++;

      // the PIN's fill pinned its entry, which a PIN sent again finds
      lookup(0, pin_page, EXPECT_HIT, -1, acc(), 1);
      wait_idle();
      if (pins.size() != 1)
        fail($sformatf("PIN after a fill burst: %0d pinned entries", pins.size()));

      // every other page hits or walks, and at most one fill in four was dropped
      walks_before = walks_seen;
      for (int k = 0; k < BURST; k++) lookup(0, vpn_at(0, 'h40 + k), EXPECT_ANY);
      wait_idle();
      dropped = walks_seen - walks_before;
      dropped_total += dropped;
      if (dropped > (BURST + 1 + 3) / 4) begin
        fail($sformatf("%0d of %0d fills of a burst dropped", dropped, BURST + 1));
      end

      // a dropped fill costs only the walk after its next miss
      walker_on = 1;
      for (int k = 0; k < BURST; k++) lookup(0, vpn_at(0, 'h40 + k), EXPECT_ANY);
      wait_idle();
      for (int k = 0; k < BURST; k++) lookup(0, vpn_at(0, 'h40 + k), EXPECT_HIT, 1);
      wait_idle();
    end
    $display("fill bursts: %0d of %0d fills dropped, %0d of %0d PIN fills met a full queue",
             dropped_total, ROUNDS * BURST, pin_full_rounds, ROUNDS);
    if (dropped_total == 0) fail("no fill of the bursts found the queue full");
    if (pin_full_rounds != ROUNDS) begin
      fail($sformatf("%0d of %0d PIN fills met a full queue", pin_full_rounds, ROUNDS));
    end
    inval(inval_of(INV_ALL, 0));
    wait_idle();
  endtask

  task automatic random_traffic(input int count, input int inval_pct, input int ready_pct);
    int c;
    int gig;
    int kind;
    inval_t inv;
    pipe_op_t op;
    rsp_ready_pct = ready_pct;
    op_gap_pct = 20;
    for (int i = 0; i < count; i++) begin
      c = $urandom_range(NUM_CTX - 1);
      kind = $urandom_range(99);
      if (kind < inval_pct) begin
        inv = inval_of(
            inval_scope_e'($urandom_range(
                5
            )),
            c,
            vpn_at(
                $urandom_range(3), $urandom_range('h3ffff)
            ),
            1'($urandom_range(
                1))
        );
        inval(inv);
      end else if (kind < inval_pct + 4) begin
        op = make_lookup(c, vpn_at($urandom_range(3), $urandom_range('h3ffff)), acc(), 0,
                         $urandom_range(3));
        op.resolved = 1;
        op.status = xlate_status_e'($urandom_range(2));
        op.cause = (op.status == XS_FAULT) ? CAUSE_S1_PAGE_FAULT : CAUSE_NONE;
        op.stale = 1'($urandom_range(1));
        send(op);
      end else begin
        gig = $urandom_range(4);
        op = make_lookup(
            c,
            (gig == 4) ? vpn_512g(
                $urandom_range(3) << 9
            ) : vpn_at(
                gig, ($urandom_range(7) << 9) | $urandom_range(15)
            ),
            acc(
                $urandom_range(3) == 0, 0, c == 5 && $urandom_range(1) == 1
            ),
            0,
            $urandom_range(
                3)
        );
        op.stale = ($urandom_range(19) == 0);
        send(op);
      end
      if ($urandom_range(15) == 0) @(posedge clk);
    end
  endtask

  initial begin
    ctx[0] = '{mode: MODE_S1, vmid: 16'd1, asid: 16'd10, sum: 1'b0, default: '0};
    ctx[1] = '{mode: MODE_S1, vmid: 16'd1, asid: 16'd11, sum: 1'b0, default: '0};
    ctx[2] = '{mode: MODE_S2, vmid: 16'd2, asid: 16'd0, sum: 1'b0, default: '0};
    ctx[3] = '{mode: MODE_NESTED, vmid: 16'd3, asid: 16'd30, sum: 1'b0, default: '0};
    ctx[4] = '{mode: MODE_NESTED, vmid: 16'd2, asid: 16'd40, sum: 1'b0, default: '0};
    ctx[5] = '{mode: MODE_S1, vmid: 16'd5, asid: 16'd50, sum: 1'b1, default: '0};

    do_reset();
    test_probe_order();
    check_counts("probe order");
    test_resolved_and_perm();
    check_counts("resolved and permissions");
    do_reset();
    test_pinning();
    check_counts("pinning");
    do_reset();
    test_invalidations();
    check_counts("invalidations");
    do_reset();
    test_split();
    check_counts("split entries");
    do_reset();
    test_queued_fills();
    check_counts("queued fills");
    do_reset();
    test_scan_under_load();
    check_counts("scan under load");
    do_reset();
    test_held_answer();
    check_counts("answer held beside an invalidation");
    do_reset();
    test_scan_against_fills();
    check_counts("scan against forced fills");
    do_reset();
    test_refill_behind_inval();
    check_counts("refill behind an invalidation");
    do_reset();
    test_updates_beside_fills();
    check_counts("updates beside fills in every cycle");
    do_reset();
    test_stale_predictor();
    check_counts("stale predictor index");
    do_reset();
    test_fill_burst();
    check_counts("fill bursts");
    do_reset();
    test_pin_fills();
    check_counts("PIN fills");
    do_reset();
    test_clean_copies();
    check_counts("clean and dirty copies");
    do_reset();
    test_fill_forwarding();
    check_counts("writes between the victim stage and the fill");

    // random traffic with backpressure, then a reset in the middle of it
    do_reset();
    pin_model_on = 0;
    random_traffic(1500, 3, 70);
    wait_idle(60000);
    check_counts("random traffic");
    random_traffic(400, 5, 50);
    repeat (200) @(posedge clk);
    do_reset(3, 1);
    random_traffic(1500, 4, 80);
    wait_idle(60000);
    check_counts("random traffic after reset");

    // the same with the unit clock gated by its busy flag and arriving valids
    gate_on = 1'b1;
    random_traffic(1000, 4, 80);
    wait_idle(60000);
    rsp_ready_pct = 100;
    op_gap_pct = 0;
    repeat (50) @(posedge clk);
    lookup(0, some_vpn(0, 2), EXPECT_ANY);
    lookup(0, some_vpn(0, 1), EXPECT_ANY);
    wait_idle();
    repeat (20) @(posedge clk);
    pred_override = 'b011;
    lookup(0, some_vpn(0, 1), EXPECT_HIT, 3);
    wait_idle();
    pred_override = -1;
    repeat (50) @(posedge clk);
    check_counts("random traffic with a gated clock");
    if (gated_cycles < 50) fail($sformatf("clock gated in only %0d cycles", gated_cycles));
    gate_on = 1'b0;

    $display("main TLB testbench: %0d walks (%0d stale), %0d stale answers", walks_seen,
             stale_walks, stale_rsps);
    $display("main TLB testbench: %0d fills dropped by the walker, %0d gated cycles",
             dropped_fills, gated_cycles);
    $display("covered: %0d forced fills, %0d forced scan steps, %0d two-probe cycles",
             cover_fill_forced, cover_scan_forced, cover_probe_second);
    $display("covered: %0d full response buffer cycles, %0d fills held for a PIN, %0d PIN clashes",
             cover_rsp_full, cover_fill_hold, cover_pin_clash);
    $display("covered: %0d hits with fills queued, %0d lookups that met a duplicate",
             cover_hit_under_fill, cover_duplicate);
    $display("covered: %0d scan steps due beside a fill, %0d set 0 reads beside a probe miss",
             cover_scan_due_full, cover_read_beside_probe);
    $display("covered: %0d cycles with both update lanes for two contexts, %0d for one",
             cover_lanes_apart, cover_lanes_same);
    $display("covered: fills behind a touch %0d, a PIN %0d, a scan clear %0d, a fill %0d",
             cover_behind_touch, cover_behind_pin, cover_behind_clear, cover_behind_fill);
    $display("covered: %0d full clears with fills queued, %0d fills checked against the row model",
             cover_clear_all_queued, row_fills);
    $display("covered: %0d fills over a clean way, %0d over a pinned one, %0d fills behind a pinned fill",
             replace_taken, replace_pinned_taken, cover_pin_then_fill);
    if (replace_taken == 0 || replace_pinned_taken == 0 || cover_pin_then_fill == 0) begin
      fail("stimulus missed a fill over a named way or behind a pinned fill");
    end
    if (cover_behind_touch == 0 || cover_behind_pin == 0 || cover_behind_clear == 0 ||
        cover_behind_fill == 0 || cover_clear_all_queued == 0) begin
      fail("stimulus missed a write between the victim stage and the fill");
    end
    if (cover_fill_forced == 0 || cover_scan_forced == 0 || cover_probe_second == 0 ||
        cover_rsp_full == 0 || cover_fill_hold == 0 || cover_pin_clash == 0 ||
        cover_hit_under_fill == 0 || cover_duplicate == 0) begin
      fail("stimulus missed a corner event");
    end
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL %0d errors", errors);
      $error("%0d checks failed", errors);
    end
    $finish;
  end

endmodule
