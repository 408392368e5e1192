module lgn_main_tlb_formal
  import lgn_pkg::*;
  import lgn_main_tlb_pkg::*;
#(
    parameter int unsigned TLB_SETS        = 4,
    parameter int unsigned SP_ENTRIES      = 4,
    parameter int unsigned TLB_FILLQ_DEPTH = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic      op_valid_i,
    input pipe_op_t  op_i,
    input logic      rsp_ready_i,
    input logic      fill_valid_i,
    input tlb_fill_t fill_i,

    // the watched entry
    input xlate_kind_e                 watch_kind_i,
    input logic        [   VMID_W-1:0] watch_vmid_i,
    input logic        [   ASID_W-1:0] watch_asid_i,
    input logic                        watch_global_i,
    input page_size_e                  watch_size_i,
    input page_size_e                  watch_s1_size_i,
    input logic        [TAG_VPN_W-1:0] watch_vpn_i
);

  lgn_stream_if #(.T(pipe_op_t)) op_in ();
  lgn_stream_if #(.T(crsp_t)) rsp_out ();
  lgn_flow_if #(.T(walk_req_t)) walk_out ();
  lgn_flow_if #(.T(tlb_fill_t)) fill_in ();
  lgn_flow_if #(.T(pin_fill_t)) pin_fill ();
  lgn_flow_if #(.T(credit_t)) credit_out ();
  lgn_flow_if #(.T(pred_update_t)) pred_out ();
  lgn_flow_if #(.T(inval_t)) inval_out ();
  lgn_sync_status_if sync ();
  lgn_perf_if perf ();

  logic busy;

  assign op_in.valid = op_valid_i;
  assign op_in.data = op_i;
  assign rsp_out.ready = rsp_ready_i;
  assign fill_in.valid = fill_valid_i;
  assign fill_in.data = fill_i;

  lgn_main_tlb #(
      .TLB_SETS       (TLB_SETS),
      .SP_ENTRIES     (SP_ENTRIES),
      .TLB_FILLQ_DEPTH(TLB_FILLQ_DEPTH)
  ) u_dut (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .op_in     (op_in),
      .rsp_out   (rsp_out),
      .walk_out  (walk_out),
      .fill_in   (fill_in),
      .pin_fill  (pin_fill),
      .credit_out(credit_out),
      .pred_out  (pred_out),
      .inval_out (inval_out),
      .sync      (sync),
      .perf      (perf),
      .busy_o    (busy)
  );

  // start in reset
  logic initialized = 1'b0;

  always_ff @(posedge clk_i) begin
    initialized <= initialized || !rst_ni;
  end

  assume property (@(posedge clk_i) initialized || !rst_ni);

  // the context stage holds an operation until it is taken
  logic     op_waiting;
  pipe_op_t op_waiting_data;

  always_ff @(posedge clk_i) begin
    op_waiting <= rst_ni && op_valid_i && !op_in.ready;
    op_waiting_data <= op_i;
  end

  assume property (@(posedge clk_i) !op_waiting || (op_valid_i && op_i == op_waiting_data));

  // the context stage resolves a request only as a translation, a fault or a termination
  assume property (@(posedge clk_i) !op_valid_i || op_i.kind != POP_REQ || !op_i.resolved ||
      op_i.status != XS_PIN_LIMIT);

  // the context stage resolves every page request
  assume property (@(posedge clk_i) !op_valid_i || op_i.kind != POP_REQ || !op_i.req.page_req ||
      op_i.resolved);

  // one entry watched, the same in every cycle
  logic                        watch_set;
  xlate_kind_e                 watch_kind;
  logic        [   VMID_W-1:0] watch_vmid;
  logic        [   ASID_W-1:0] watch_asid;
  logic                        watch_global;
  page_size_e                  watch_size;
  page_size_e                  watch_s1_size;
  logic        [TAG_VPN_W-1:0] watch_vpn;

  always_ff @(posedge clk_i) begin
    watch_set <= 1'b1;
    watch_kind <= watch_kind_i;
    watch_vmid <= watch_vmid_i;
    watch_asid <= watch_asid_i;
    watch_global <= watch_global_i;
    watch_size <= watch_size_i;
    watch_s1_size <= watch_s1_size_i;
    watch_vpn <= watch_vpn_i;
  end

  assume property (@(posedge clk_i) !watch_set ||
      (watch_kind_i == watch_kind && watch_vmid_i == watch_vmid && watch_asid_i == watch_asid &&
       watch_global_i == watch_global && watch_size_i == watch_size &&
       watch_s1_size_i == watch_s1_size && watch_vpn_i == watch_vpn));
  assume property (@(posedge clk_i) watch_kind_i != KIND_BYPASS);

`ifdef SMALL_ALPHABET
  // bounded task only: page numbers vary in the set index bits and one bit at each superpage
  // boundary, VMIDs and ASIDs take two values, and fields that no tag compares are zero
  localparam logic [TAG_VPN_W-1:0] VPN_FREE = TAG_VPN_W'(38'h00_0804_0607);

  function automatic logic small_entry(input tlb_entry_t entry);
    return (entry.vpn & ~VPN_FREE) == '0 && entry.vmid < 2 && entry.asid < 2 && entry.ppn == '0;
  endfunction

  assume property (@(posedge clk_i) small_entry(fill_i.entry) && fill_i.ctx_idx == '0);
  assume property (@(posedge clk_i) (watch_vpn_i & ~VPN_FREE) == '0 && watch_vmid_i < 2 &&
      watch_asid_i < 2);
  assume property (@(posedge clk_i) (op_i.req.req.vpn & ~VPN_W'(VPN_FREE)) == '0 &&
      op_i.req.req.did == '0 && op_i.req.req.pid == '0 && op_i.req.req.slot == '0 &&
      op_i.req.port == '0 && op_i.ctx.vmid < 2 && op_i.ctx.asid < 2 && op_i.ctx.s1_root == '0 &&
      op_i.ctx.s2_root == '0 && op_i.pred.idx == '0 && op_i.cause == CAUSE_NONE &&
      (op_i.inval.vpn & ~VPN_FREE) == '0 && op_i.inval.vmid < 2 && op_i.inval.asid < 2 &&
      op_i.inval.did == '0 && op_i.inval.pid == '0 && !op_i.inval.pid_valid &&
      !op_i.req.req.prefetch && !op_i.ctx.ade && !op_i.ctx.stall && !op_i.ctx.suppress &&
      !op_i.ctx.pide && op_i.ctx.s1_fmt == S1_SV39 && op_i.ctx.s2_fmt == S2_SV39X4);
`endif

  // an entry of the watched tag
  function automatic logic watched(input tlb_entry_t entry);
    return entry.kind == watch_kind_i && entry.vmid == watch_vmid_i &&
        entry.asid == watch_asid_i && entry.is_global == watch_global_i &&
        entry.size == watch_size_i && entry.s1_size == watch_s1_size_i &&
        entry.vpn == watch_vpn_i;
  endfunction

  // the watched entry's page holds the named page, at the given page size
  function automatic logic holds(input logic [TAG_VPN_W-1:0] vpn, input page_size_e size);
    logic [TAG_VPN_W-1:0] keep;
    case (size)
      PAGE_4K: keep = '1;
      PAGE_2M: keep = {TAG_VPN_W{1'b1}} << 9;
      PAGE_1G: keep = {TAG_VPN_W{1'b1}} << 18;
      default: keep = {TAG_VPN_W{1'b1}} << 27;
    endcase
    return ((vpn ^ watch_vpn_i) & keep) == '0;
  endfunction

  // scope of each invalidation, as the specification gives it
  function automatic logic covered(input inval_t inval);
    logic stage1;
    logic same_vmid;
    stage1 = watch_kind_i == KIND_S1 || watch_kind_i == KIND_NESTED;
    same_vmid = watch_vmid_i == inval.vmid;
    case (inval.scope)
      INV_VA:
      return stage1 && same_vmid && holds(
          inval.vpn, (watch_kind_i == KIND_NESTED) ? watch_s1_size_i : watch_size_i
      ) && (!inval.asid_valid || (!watch_global_i && watch_asid_i == inval.asid));
      INV_GPA:
      return same_vmid && (watch_kind_i == KIND_NESTED || (watch_kind_i == KIND_S2 && holds(
          inval.vpn, watch_size_i
      )));
      INV_ASID: return stage1 && same_vmid && !watch_global_i && watch_asid_i == inval.asid;
      INV_VMID: return same_vmid;
      INV_ALL: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // from the cycle a covering invalidation passes until a later fill of the watched entry arrives,
  // no response may carry the watched entry
  logic gone;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      gone <= 1'b0;
    end else if (inval_out.valid && covered(inval_out.data)) begin
      gone <= 1'b1;
    end else if (fill_valid_i && watched(fill_i.entry)) begin
      gone <= 1'b0;
    end
  end

  a_covered_gone :
  assert property (@(posedge clk_i) !initialized || !rst_ni || !gone || !rsp_out.valid ||
      rsp_out.data.kind != CRSP_XLATE || rsp_out.data.status inside {XS_FAULT, XS_TERMINATE} ||
      !watched(
      rsp_out.data.entry
  ));

  // helper invariants of the gone proof, which tie the tracker to the design's state
  localparam int unsigned SET_W = $clog2(TLB_SETS);
  localparam int unsigned FILL_SLOTS = TLB_FILLQ_DEPTH + 2;
  localparam int unsigned FILL_PTR_W = $clog2(FILL_SLOTS);
  localparam int unsigned RSP_PTR_W = $clog2(RSP_BUF_DEPTH);

  // encodings of the scan's phase and walk states
  localparam logic [1:0] PH_ACCEPTED = 2'd1;
  localparam logic [1:0] PH_ACTIVE = 2'd2;
  localparam logic [1:0] WALK_PROBE = 2'd1;
  localparam logic [1:0] WALK_SCAN = 2'd2;

  function automatic logic [SET_W-1:0] home_set(input tlb_entry_t entry);
    return SET_W'(set_index(entry.vpn[$bits(index_vpn_t)-1:0], entry.size));
  endfunction

  function automatic logic split(input tlb_entry_t entry);
    return entry.kind == KIND_NESTED && entry.s1_size > entry.size;
  endfunction

  function automatic logic at_home(input tlb_entry_t entry, input logic [SET_W-1:0] set,
                                   input logic split_seen);
    return home_set(entry) == set && entry.size inside {PAGE_4K, PAGE_2M} &&
        (!split(entry) || split_seen);
  endfunction

  function automatic inval_t key_inval(input inval_key_t key);
    inval_t inval;
    inval = '0;
    inval.scope = key.scope;
    inval.asid_valid = key.asid_valid;
    inval.vmid = key.vmid;
    inval.asid = key.asid;
    inval.vpn = key.vpn;
    return inval;
  endfunction

  // array rows, as the macros hold them
  tlb_entry_t row_entry [TLB_SETS] [TLB_WAYS];
  tlb_entry_t read_entry[TLB_WAYS];

  for (genvar w = 0; w < TLB_WAYS; w++) begin : g_row
    for (genvar s = 0; s < TLB_SETS; s++) begin : g_set
      assign row_entry[s][w] =
          tlb_entry_t'(u_dut.u_sets.g_way[w].g_macro[0].u_sram.mem[s][ENTRY_W-1:0]);
    end
    assign read_entry[w] = u_dut.way_data[w];
  end

  // scan position: sets still to be stepped or compared by the active invalidation
  logic [SET_W-1:0] probe_set_4k;
  logic [SET_W-1:0] probe_set_2m;
  logic [TLB_SETS-1:0] pending;
  logic filter;
  logic filter_covers;

  assign filter = u_dut.u_inval.filter_q;
  assign filter_covers = covered(key_inval(u_dut.u_inval.inval_q));
  assign probe_set_4k = SET_W'(set_index(
      u_dut.u_inval.inval_q.vpn[$bits(index_vpn_t)-1:0], PAGE_4K
  ));
  assign probe_set_2m = SET_W'(set_index(
      u_dut.u_inval.inval_q.vpn[$bits(index_vpn_t)-1:0], PAGE_2M
  ));

  always_comb begin
    for (int s = 0; s < TLB_SETS; s++) begin
      pending[s] = (u_dut.u_inval.compare_q && u_dut.u_inval.compare_set_q == SET_W'(s)) ||
          (u_dut.u_inval.step_pending_q && (u_dut.u_inval.walk_q == WALK_SCAN ?
          SET_W'(s) >= u_dut.u_inval.next_set_q : (SET_W'(s) == probe_set_2m ||
          (!u_dut.u_inval.probe_second_q && SET_W'(s) == probe_set_4k))));
    end
  end

  // watched entries in the array: only in sets the active invalidation has still to clear
  logic [TLB_SETS-1:0] set_gone_ok;
  logic [TLB_SETS-1:0] set_home_ok;

  always_comb begin
    for (int s = 0; s < TLB_SETS; s++) begin
      set_gone_ok[s] = 1'b1;
      set_home_ok[s] = 1'b1;
      for (int w = 0; w < TLB_WAYS; w++) begin
        if (u_dut.u_sets.valid_q[s][w]) begin
          if (gone && watched(row_entry[s][w]) && !(filter && filter_covers && pending[s])) begin
            set_gone_ok[s] = 1'b0;
          end
          if (!at_home(row_entry[s][w], SET_W'(s), u_dut.split_q)) begin
            set_home_ok[s] = 1'b0;
          end
        end
      end
    end
  end

  a_gone_array :
  assert property (@(posedge clk_i) !initialized || &set_gone_ok);

  a_gone_home :
  assert property (@(posedge clk_i) !initialized || &set_home_ok);

  // the row read for the compare stage or the scan compare is the row of the macros
  logic read_live;
  logic read_same;

  assign read_live = (u_dut.s4_valid_q && u_dut.s4_read_q) || u_dut.u_inval.compare_q;

  always_comb begin
    read_same = u_dut.u_sets.read_valid_q == u_dut.u_sets.valid_q[u_dut.u_sets.read_set_q];
    for (int w = 0; w < TLB_WAYS; w++) begin
      read_same = read_same && read_entry[w] == row_entry[u_dut.u_sets.read_set_q][w];
    end
  end

  a_gone_read :
  assert property (@(posedge clk_i) !initialized || !read_live || (read_same &&
      (!u_dut.u_inval.compare_q || u_dut.u_inval.compare_set_q == u_dut.u_sets.read_set_q) &&
      (!(u_dut.s4_valid_q && u_dut.s4_read_q) || u_dut.s4_set_q == u_dut.u_sets.read_set_q)));

  // scan state: the filter is on from the start through the compare of the last step
  a_gone_scan :
  assert property (@(posedge clk_i) !initialized ||
      ((!filter || u_dut.u_inval.phase_q == PH_ACTIVE) &&
       (!filter || u_dut.u_inval.walk_q inside {WALK_SCAN, WALK_PROBE}) &&
       (!filter || u_dut.u_inval.step_pending_q ||
        (u_dut.u_inval.compare_q && u_dut.u_inval.compare_last_q)) &&
       (!u_dut.u_inval.step_pending_q || filter) &&
       (!u_dut.u_inval.compare_q || filter) &&
       (!(u_dut.u_inval.compare_q && u_dut.u_inval.compare_last_q) ||
        !u_dut.u_inval.step_pending_q)));

  // an invalidation in the compare stage was accepted alone
  a_gone_inval_stage :
  assert property (@(posedge clk_i) !initialized || !u_dut.inval_now ||
      (u_dut.u_inval.phase_q == PH_ACCEPTED && !filter &&
       !u_dut.u_inval.compare_q && !u_dut.u_inval.step_pending_q));

  // queues: pointers agree with the count, queued fills carry their own set, and no watched entry
  // waits in the fill queue, the superpage array or the response buffer
  logic fill_queue_ok;
  logic fill_queue_home_ok;
  logic rsp_buffer_ok;
  logic rsp_buffer_count_ok;
  logic superpage_ok;

  always_comb begin
    fill_queue_ok = 1'b1;
    fill_queue_home_ok = u_dut.u_fill_queue.u_fifo.count <= FILL_SLOTS &&
        u_dut.u_fill_queue.u_fifo.write_ptr ==
        FILL_PTR_W'(u_dut.u_fill_queue.u_fifo.read_ptr + u_dut.u_fill_queue.u_fifo.count) &&
        (u_dut.u_fill_queue.u_fifo.count == '0 ||
         u_dut.u_fill_queue.u_fifo.g_head_reg.head_q ==
         u_dut.u_fill_queue.u_fifo.read_rows[u_dut.u_fill_queue.u_fifo.read_ptr]);
    for (int i = 0; i < FILL_SLOTS; i++) begin
      if (FILL_PTR_W'(FILL_PTR_W'(i) - u_dut.u_fill_queue.u_fifo.read_ptr) <
          u_dut.u_fill_queue.u_fifo.count) begin
        if (gone && watched(u_dut.u_fill_queue.u_fifo.mem[i].entry)) begin
          fill_queue_ok = 1'b0;
        end
        if (!at_home(
                u_dut.u_fill_queue.u_fifo.mem[i].entry, u_dut.u_fill_queue.u_fifo.mem[i].set, 1'b1
            )) begin
          fill_queue_home_ok = 1'b0;
        end
      end
    end
    rsp_buffer_ok = 1'b1;
    rsp_buffer_count_ok = u_dut.u_rsp_buf.count <= RSP_BUF_DEPTH &&
        u_dut.u_rsp_buf.write_ptr == RSP_PTR_W'(u_dut.u_rsp_buf.read_ptr + u_dut.u_rsp_buf.count);
    for (int i = 0; i < RSP_BUF_DEPTH; i++) begin
      if (RSP_PTR_W'(RSP_PTR_W'(i) - u_dut.u_rsp_buf.read_ptr) < u_dut.u_rsp_buf.count &&
          gone && u_dut.u_rsp_buf.mem[i].kind == CRSP_XLATE &&
          u_dut.u_rsp_buf.mem[i].status inside {XS_OK, XS_PIN_LIMIT} &&
          watched(
              u_dut.u_rsp_buf.mem[i].entry
          )) begin
        rsp_buffer_ok = 1'b0;
      end
    end
    superpage_ok = 1'b1;
    for (int i = 0; i < SP_ENTRIES; i++) begin
      if (gone && u_dut.u_superpage.valid_q[i] && watched(u_dut.u_superpage.entry_q[i])) begin
        superpage_ok = 1'b0;
      end
    end
  end

  a_gone_fill_home :
  assert property (@(posedge clk_i) !initialized || fill_queue_home_ok);

  a_gone_rsp_count :
  assert property (@(posedge clk_i) !initialized || rsp_buffer_count_ok);

  a_gone_fill_queue :
  assert property (@(posedge clk_i) !initialized || fill_queue_ok);

  a_gone_rsp_buffer :
  assert property (@(posedge clk_i) !initialized || rsp_buffer_ok);

  a_gone_superpage :
  assert property (@(posedge clk_i) !initialized || superpage_ok);

  // a resolved request in the compare stage came from the context stage as it is
  a_gone_resolved :
  assert property (@(posedge clk_i) !initialized || !u_dut.s4_valid_q ||
      u_dut.s4_op_q.kind != POP_REQ || !u_dut.s4_op_q.resolved ||
      u_dut.s4_op_q.status != XS_PIN_LIMIT);

  // second-probe slots fill from the bottom and hold lookups only
  a_gone_probe_slots :
  assert property (@(posedge clk_i) !initialized ||
      ((u_dut.probe_valid_q[0] || !u_dut.probe_valid_q[1]) &&
       (!u_dut.probe_valid_q[0] ||
        (u_dut.probe_op_q[0].kind == POP_REQ && !u_dut.probe_op_q[0].resolved)) &&
       (!u_dut.probe_valid_q[1] ||
        (u_dut.probe_op_q[1].kind == POP_REQ && !u_dut.probe_op_q[1].resolved))));

  // an invalidation passes alone, so every request behind it entered after it
  a_inval_alone :
  assert property (@(posedge clk_i) !initialized || !inval_out.valid ||
      (u_dut.probe_valid_q == '0 && u_dut.rsp_empty));

  // a request's credit returns as it leaves the stage, answered or handed to the walker, so no
  // credit is held over a walk
  logic [2:0] credits_held;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      credits_held <= '0;
    end else begin
      credits_held <= credits_held +
          3'(op_valid_i && op_in.ready && op_i.kind == POP_REQ && !op_i.req.pin) -
          3'(credit_out.valid);
    end
  end

  a_credit_owed :
  assert property (@(posedge clk_i) !initialized || !credit_out.valid || credits_held != '0);

  a_credit_held :
  assert property (@(posedge clk_i) !initialized || credits_held <= 3'd3);

  a_walk_credit :
  assert property (@(posedge clk_i) !initialized || !walk_out.valid || walk_out.data.req.pin ||
      credit_out.valid);

  // a page request returns its own credit and never reaches the walker
  a_page_req_credit :
  assert property (@(posedge clk_i) !initialized || !credit_out.valid ||
      credit_out.data.page_req == u_dut.s4_op_q.req.page_req);

  a_page_req_not_walked :
  assert property (@(posedge clk_i) !initialized || !walk_out.valid || !walk_out.data.req.page_req);

  // a fill never takes a pinned way or a pinned superpage entry, except the one its lookup named
  // pinned, which keeps its pin
  a_pin_kept :
  assert property (@(posedge clk_i) !initialized || !u_dut.u_sets.fill_i ||
      !u_dut.u_sets.fill_base_pinned[u_dut.u_sets.fill_way] || u_dut.u_sets.fill_pinned);

  a_sp_pin_kept :
  assert property (@(posedge clk_i) !initialized || !u_dut.u_superpage.write ||
      (u_dut.u_superpage.pinned_q & u_dut.u_superpage.write_entry) == '0 ||
      u_dut.u_superpage.fill_pinned);

  // pin count and limits: the registered count is the number of pinned ways, no set holds more
  // than TLB_PIN_WAYS_MAX of them, and the superpage array no more than its limit
  localparam int unsigned PIN_COUNT_W = $clog2(TLB_SETS * TLB_WAYS + 1);
  localparam int unsigned SP_COUNT_W = $clog2(SP_ENTRIES + 1);

  logic [PIN_COUNT_W-1:0] pinned_ways;
  logic pin_ways_ok;
  logic [SP_COUNT_W-1:0] pinned_superpages;

  always_comb begin
    pinned_ways = '0;
    pin_ways_ok = 1'b1;
    for (int s = 0; s < TLB_SETS; s++) begin
      logic [2:0] in_set;
      in_set = '0;
      for (int w = 0; w < TLB_WAYS; w++) begin
        in_set = in_set + 3'(u_dut.u_sets.pinned_q[s][w]);
        pinned_ways = pinned_ways + PIN_COUNT_W'(u_dut.u_sets.pinned_q[s][w]);
      end
      if (in_set > 3'(TLB_PIN_WAYS_MAX)) begin
        pin_ways_ok = 1'b0;
      end
    end
    pinned_superpages = '0;
    for (int i = 0; i < SP_ENTRIES; i++) begin
      pinned_superpages = pinned_superpages + SP_COUNT_W'(u_dut.u_superpage.pinned_q[i]);
    end
  end

  // helper of the count: the pin bits read for the compare stage or the scan compare are the row's
  logic pin_read_ok;

  always_comb begin
    pin_read_ok = 1'b1;
    for (int s = 0; s < TLB_SETS; s++) begin
      if (u_dut.u_sets.read_set_q == SET_W'(s) &&
          u_dut.u_sets.read_pinned_q != u_dut.u_sets.pinned_q[s]) begin
        pin_read_ok = 1'b0;
      end
    end
  end

  a_pin_read :
  assert property (@(posedge clk_i) !initialized ||
      !((u_dut.s4_valid_q && u_dut.s4_read_q) || u_dut.u_inval.compare_q) || pin_read_ok);

  a_pin_count :
  assert property (@(posedge clk_i) !initialized || u_dut.u_sets.pin_count_q == pinned_ways);

  a_pin_ways :
  assert property (@(posedge clk_i) !initialized || pin_ways_ok);

  a_pin_superpages :
  assert property (@(posedge clk_i) !initialized ||
      pinned_superpages <= SP_COUNT_W'(u_dut.SP_PIN_LIMIT));

  // a fill whose lookup named a pinned way leaves the pinned count as it found it
  a_pin_replace :
  assert property (@(posedge clk_i) !initialized || !u_dut.u_sets.fill_i ||
      !u_dut.fill_head.replace_pinned ||
      u_dut.u_sets.fill_pinned == u_dut.u_sets.fill_base_pinned[u_dut.u_sets.fill_way]);

  a_pin_sp_replace :
  assert property (@(posedge clk_i) !initialized || !u_dut.u_superpage.write ||
      !u_dut.u_superpage.replace_pinned_i ||
      u_dut.u_superpage.fill_pinned == u_dut.u_superpage.pinned_q[u_dut.u_superpage.write_index]);

  // The command queue lets one PIN wait at a time, so a PIN fill arrives only after the report of
  // the one before. Each PIN fill that arrives is then reported exactly once: a report comes only
  // for a PIN fill that waits, and every waiting PIN fill is queued or has its report due.
  logic [1:0] pin_waiting;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pin_waiting <= '0;
    end else begin
      pin_waiting <= pin_waiting + 2'(fill_valid_i && fill_i.pin) - 2'(pin_fill.valid);
    end
  end

  assume property (@(posedge clk_i) !fill_valid_i || !fill_i.pin || pin_waiting == '0);

  a_pin_fill_owed :
  assert property (@(posedge clk_i) !initialized || !pin_fill.valid || pin_waiting == 2'd1);

  a_pin_fill_once :
  assert property (@(posedge clk_i) !initialized ||
      pin_waiting == 2'(u_dut.u_fill_queue.pin_queued_q) + 2'(u_dut.u_pin_report.valid_q));

  // victim stage: the bits that the write stage uses are the row of the head's set, and the fill
  // queue's copy of its sets follows the queue
  logic victim_ok;
  logic set_copy_ok;
  logic [FILL_PTR_W-1:0] behind_ptr;

  assign behind_ptr = FILL_PTR_W'(u_dut.u_fill_queue.u_fifo.read_ptr + 1'b1);

  always_comb begin
    victim_ok = u_dut.fill_empty ||
        (u_dut.u_sets.head_state_valid == u_dut.u_sets.valid_q[u_dut.fill_set] &&
         u_dut.u_sets.head_state_pinned == u_dut.u_sets.pinned_q[u_dut.fill_set] &&
         u_dut.u_sets.head_state_plru == u_dut.u_sets.plru_q[u_dut.fill_set]);
    set_copy_ok = u_dut.u_fill_queue.set_write_ptr_q == u_dut.u_fill_queue.u_fifo.write_ptr &&
        u_dut.u_fill_queue.behind_ptr_q == behind_ptr &&
        (u_dut.u_fill_queue.u_fifo.count < 2 ||
         u_dut.u_fill_queue.behind_set_q == u_dut.u_fill_queue.u_fifo.mem[behind_ptr].set);
    for (int i = 0; i < FILL_SLOTS; i++) begin
      if (FILL_PTR_W'(FILL_PTR_W'(i) - u_dut.u_fill_queue.u_fifo.read_ptr) <
          u_dut.u_fill_queue.u_fifo.count &&
          u_dut.u_fill_queue.set_ring_q[i] != u_dut.u_fill_queue.u_fifo.mem[i].set) begin
        set_copy_ok = 1'b0;
      end
    end
  end

  a_victim_state :
  assert property (@(posedge clk_i) !initialized || victim_ok);

  a_victim_set_copy :
  assert property (@(posedge clk_i) !initialized || set_copy_ok);

  // update port: each lane carries the event of the cycle before and nothing else, so no update
  // waits longer than one cycle
  pred_update_t update_expect;

  always_ff @(posedge clk_i) begin
    update_expect <= '0;
    if (rst_ni && fill_valid_i && !inval_out.valid &&
        fill_i.entry.size inside {PAGE_4K, PAGE_2M}) begin
      update_expect.sticky <= '{
          valid: 1'b1,
          idx: fill_i.ctx_idx,
          set_seen_4k: fill_i.entry.size == PAGE_4K,
          set_seen_2m: fill_i.entry.size == PAGE_2M
      };
    end
    if (rst_ni && u_dut.hit && u_dut.s4_second_q && !u_dut.s4_op_q.stale) begin
      update_expect.predictor <= '{
          valid: 1'b1,
          idx: u_dut.s4_op_q.pred.idx,
          first_2m: u_dut.s4_size_q == PAGE_2M
      };
    end
  end

  a_update_sticky :
  assert property (@(posedge clk_i) !initialized || !rst_ni ||
      pred_out.data.sticky == update_expect.sticky);

  a_update_predictor :
  assert property (@(posedge clk_i) !initialized || !rst_ni ||
      pred_out.data.predictor == update_expect.predictor);

  a_update_valid :
  assert property (@(posedge clk_i) !initialized || !rst_ni ||
      pred_out.valid == (pred_out.data.sticky.valid || pred_out.data.predictor.valid));

  // hard case: a scan held back by lookups, then a lookup of the covered page that reads the
  // watched entry before its set is scanned, and one after the invalidation has reported done
  logic held;
  logic done_seen;
  logic watched_read;
  logic watched_lookup;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !gone) begin
      held <= 1'b0;
      done_seen <= 1'b0;
    end else begin
      if (u_dut.u_inval.step_pending_q && !u_dut.scan_go && (u_dut.probe_go || u_dut.op_read)) begin
        held <= 1'b1;
      end
      if (held && u_dut.sync.inval_done) begin
        done_seen <= 1'b1;
      end
    end
  end

  assign watched_lookup = u_dut.s4_lookup && u_dut.s4_read_q &&
      u_dut.s4_key.kind == watch_kind && u_dut.s4_key.vmid == watch_vmid &&
      (watch_kind == KIND_S2 || watch_global || u_dut.s4_key.asid == watch_asid) &&
      holds(
      u_dut.s4_key.vpn, watch_size
  );

  always_comb begin
    watched_read = 1'b0;
    for (int w = 0; w < TLB_WAYS; w++) begin
      watched_read = watched_read || (u_dut.way_valid[w] && watched(read_entry[w]));
    end
  end

  c_held_filtered :
  cover property (@(posedge clk_i) initialized && rst_ni && gone && held && watched_lookup &&
      watched_read);

  c_held_done :
  cover property (@(posedge clk_i) initialized && rst_ni && gone && done_seen && watched_lookup);

endmodule
