module lgn_cmdq_tb;

  import lgn_pkg::*;

  // answers to a PIN that send it again, before its last
  localparam int unsigned PIN_PLAN_MAX = 4;
  localparam int unsigned LOOKAHEAD = 8;
  localparam int unsigned NEVER = 32'hFFFF_FFFF;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  lgn_cq_csr_if csr ();
  lgn_mem_rd_if rd ();
  lgn_mem_wr_if wr ();
  lgn_stream_if #(.T(cmd_op_t)) op ();
  lgn_stream_if #(.T(marker_t)) marker ();
  lgn_flow_if #(.T(pin_rsp_t)) pin ();
  lgn_flow_if #(.T(pin_fill_t)) pin_fill ();
  lgn_sync_status_if sync ();
  lgn_prgr_if prgr ();
  logic hold;
  logic flush_req;
  logic flush_done;
  logic pending;
  logic busy;

  // the unit runs on a gated clock, enabled as the top level enables it
  logic gated_clk;
  logic clock_enable;
  logic extra_enable;

  assign clock_enable = !rst_n || busy || pending || csr.err_clear || csr.resume_valid ||
      pin.valid || pin_fill.valid || flush_req || rd.rsp_valid || wr.rsp_valid || extra_enable;

  lgn_clock_gate u_gate (
      .clk_i    (clk),
      .en_i     (clock_enable),
      .test_en_i(1'b0),
      .clk_o    (gated_clk)
  );

  lgn_cmdq dut (
      .clk_i       (gated_clk),
      .rst_ni      (rst_n),
      .csr         (csr),
      .mem_rd      (rd),
      .mem_wr      (wr),
      .op_out      (op),
      .marker_out  (marker),
      .pin_rsp_in  (pin),
      .pin_fill_in (pin_fill),
      .prgr_out    (prgr),
      .sync        (sync),
      .hold_i      (hold),
      .flush_req_i (flush_req),
      .flush_done_o(flush_done),
      .pending_o   (pending),
      .busy_o      (busy)
  );

  int errors = 0;

  function automatic void fail(input string msg);
    errors++;
    if (errors <= 30) $display("FAIL t=%0t %s", $time, msg);
  endfunction

  int unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // knobs
  int   op_ready_pct = 70;
  int   marker_ready_pct = 70;
  int   rd_ready_pct = 70;
  int   wr_ready_pct = 70;
  int   rd_latency = 10;
  int   write_pct = 20;
  int   illegal_pct = 3;
  int   poison_pct = 2;
  int   register_pct = 0;
  int   accept_pct = 70;
  int   pattern_pct = 33;
  int   scan_cycles = 0;
  logic software_on = 1'b0;

  // commands and what the testbench knows of each
  typedef struct packed {
    logic [63:0] dw1;
    logic [63:0] dw0;
  } words_t;

  // one sending of a PIN: the answer, and the main TLB's fill report after a fresh walk
  typedef struct {
    pin_rsp_t answer;
    logic fill;
    pin_fill_status_e fill_status;
    logic fill_first;
  } pin_attempt_t;

  typedef struct {
    words_t words;
    logic illegal;
    logic poison;
    int unsigned pin_tries;
    pin_attempt_t pin_plan[PIN_PLAN_MAX+1];
    logic msi_error;
    logic blocked;
    logic [5:0] blocker_tag;
    logic register_block;
    logic prgr_blocked;
    logic [11:0] prgr_blocker;
    logic behind_second_sync;
  } meta_t;

  meta_t ring[int unsigned];
  logic [PA_W-1:0] base;
  int unsigned size_log2;
  logic [11:0] tail_sw;

  function automatic logic [11:0] mask();
    return ~(12'hFFF << size_log2);
  endfunction

  function automatic logic [11:0] next(input logic [11:0] index);
    return (index + 1'b1) & mask();
  endfunction

  assign csr.base_ppn = base[PA_W-1:12];
  assign csr.size_log2 = 4'(size_log2);
  assign csr.tail = tail_sw;

  // command encoding, from the command formats
  int unsigned blocker_count = 0;

  function automatic words_t make_command(input int unsigned kind);
    words_t w;
    w = '0;
    w.dw0[7:0] = 8'(kind);
    case (kind)
      OP_INVAL_VA: begin
        w.dw0[8] = $urandom_range(0, 1);
        w.dw0[47:16] = $urandom;
        w.dw1 = {$urandom, $urandom} & 64'hFFFF_FFFF_FFFF_F000;
      end
      OP_INVAL_GPA: begin
        w.dw0[31:16] = $urandom;
        w.dw1 = {$urandom, $urandom} & 64'hFFFF_FFFF_FFFF_F000;
      end
      OP_INVAL_ASID: w.dw0[47:16] = $urandom;
      OP_INVAL_VMID: w.dw0[31:16] = $urandom;
      OP_INVAL_CTX: begin
        w.dw0[8] = $urandom_range(0, 1);
        w.dw0[51:16] = {4'($urandom), $urandom};
      end
      OP_PIN: begin
        w.dw0[9:8] = $urandom;
        w.dw0[51:16] = {4'($urandom), $urandom};
        w.dw1 = {$urandom, $urandom} & 64'hFFFF_FFFF_FFFF_F000;
      end
      OP_RESUME: begin
        w.dw0[8] = $urandom_range(0, 1);
        w.dw0[21:16] = {2'($urandom_range(0, 1)), 4'($urandom)};
      end
      OP_SYNC: begin
        w.dw0[9:8] = $urandom;
        w.dw0[63:32] = $urandom;
        w.dw1 = {$urandom, $urandom} & 64'h0000_FFFF_FFFF_FFFC;
      end
      OP_PRGR: begin
        logic [3:0] codes[3] = '{4'd0, 4'd1, 4'd15};
        w.dw0[10:8]  = $urandom;
        w.dw0[15:12] = codes[$urandom_range(0, 2)];
        w.dw0[60:16] = {13'($urandom), $urandom};
      end
      default: ;
    endcase
    return w;
  endfunction

  // a stale walker answer or a dropped fill sends the PIN again
  function automatic pin_attempt_t resend_attempt();
    pin_attempt_t a;
    a = '{
        answer: '{pin_done: 1'b0, stale: 1'b0, status: XS_OK},
        fill: 1'b0,
        fill_status: PIN_FILL_DROPPED,
        fill_first: 1'($urandom)
    };
    if ($urandom_range(0, 1)) begin
      a.answer.stale  = 1'b1;
      a.answer.status = $urandom_range(0, 1) ? XS_OK : XS_FAULT;
    end else begin
      a.fill = 1'b1;
    end
    return a;
  endfunction

  function automatic pin_attempt_t last_attempt();
    pin_attempt_t a;
    a = '{
        answer: '{pin_done: 1'b0, stale: 1'b0, status: XS_OK},
        fill: 1'b0,
        fill_status: PIN_FILL_PINNED,
        fill_first: 1'($urandom)
    };
    case ($urandom_range(
        0, 6
    ))
      0: a.answer = '{pin_done: 1'b1, stale: 1'($urandom), status: XS_OK};
      1: a.answer = '{pin_done: 1'b1, stale: 1'($urandom), status: XS_PIN_LIMIT};
      2: a.answer = '{pin_done: 1'($urandom), stale: 1'b0, status: XS_FAULT};
      3: a.answer = '{pin_done: 1'b0, stale: 1'b0, status: XS_TERMINATE};
      4: a.fill = 1'b1;
      default: begin
        a.fill = 1'b1;
        a.fill_status = PIN_FILL_LIMIT;
      end
    endcase
    return a;
  endfunction

  function automatic meta_t make_meta(input words_t w);
    meta_t m;
    m.words = w;
    m.illegal = 1'b0;
    m.poison = 1'b0;
    m.pin_tries = ($urandom_range(0, 2) == 0) ? $urandom_range(1, PIN_PLAN_MAX) : 0;
    for (int i = 0; i <= PIN_PLAN_MAX; i++) begin
      m.pin_plan[i] = (i < m.pin_tries) ? resend_attempt() : last_attempt();
    end
    m.msi_error = w.dw0[7:0] == OP_SYNC && w.dw0[8] && ($urandom_range(0, 9) == 0);
    m.blocked = 1'b0;
    m.blocker_tag = '0;
    m.register_block = 1'b0;
    m.prgr_blocked = 1'b0;
    m.prgr_blocker = '0;
    m.behind_second_sync = 1'b0;
    return m;
  endfunction

  function automatic meta_t random_meta();
    int unsigned roll;
    int unsigned kind;
    meta_t m;
    roll = $urandom_range(0, 99);
    if (roll < 42) kind = $urandom_range(OP_INVAL_VA, OP_INVAL_ALL);
    else if (roll < 54) kind = OP_PIN;
    else if (roll < 70) kind = OP_RESUME;
    else if (roll < 80) kind = OP_PRGR;
    else kind = OP_SYNC;
    m = make_meta(make_command(kind));
    if ($urandom_range(0, 99) < illegal_pct) begin
      m.illegal = 1'b1;
      if ($urandom_range(0, 1)) begin
        m.words.dw0[7:0] = ($urandom_range(0, 1)) ? 8'h00 : 8'($urandom_range(11, 255));
      end else begin
        // a reserved bit of the command set
        case (kind)
          OP_SYNC: m.words.dw1[$urandom_range(48, 63)] = 1'b1;
          OP_RESUME: m.words.dw0[$urandom_range(22, 63)] = 1'b1;
          OP_PIN: m.words.dw0[$urandom_range(10, 15)] = 1'b1;
          OP_PRGR: begin
            case ($urandom_range(
                0, 3
            ))
              0: m.words.dw0[11] = 1'b1;
              1: m.words.dw0[$urandom_range(61, 63)] = 1'b1;
              2: m.words.dw1[$urandom_range(0, 63)] = 1'b1;
              default: m.words.dw0[15:12] = 4'($urandom_range(2, 14));
            endcase
          end
          OP_INVAL_VA, OP_INVAL_GPA: m.words.dw1[$urandom_range(0, 11)] = 1'b1;
          default: m.words.dw0[$urandom_range(52, 63)] = 1'b1;
        endcase
      end
    end else if ($urandom_range(0, 99) < poison_pct) begin
      m.poison = 1'b1;
    end
    return m;
  endfunction

  // software: writes commands at the tail and moves it
  logic [11:0] head_view;
  int unsigned written = 0;
  int unsigned sync_blocked_count = 0;

  function automatic int unsigned ring_room();
    return int'(mask()) - int'((tail_sw - head_view) & mask());
  endfunction

  always @(negedge clk) begin
    head_view = csr.head;
    if (rst_n && software_on && csr.enable && ($urandom_range(0, 99) < write_pct)) begin
      meta_t m;
      int unsigned burst;
      burst = $urandom_range(1, 4);
      for (int n = 0; n < burst && ring_room() > 0; n++) begin
        m = random_meta();
        // a sync that waits on a resume, a PRGR or both within its look-ahead window, or a PRGR
        // behind a second sync
        if (!m.illegal && m.words.dw0[7:0] == OP_SYNC && ring_room() >= 10 && $urandom_range(
                0, 99
            ) < pattern_pct) begin
          int unsigned pattern;
          int unsigned fillers;
          int unsigned second_at;
          meta_t resume;
          meta_t response;
          meta_t second;
          logic resume_first;
          logic [11:0] sync_at;
          pattern = $urandom_range(0, 3);
          fillers =
              $urandom_range(0, (pattern == 0 || pattern == 1) ? LOOKAHEAD - 1 : LOOKAHEAD - 2);
          second_at = $urandom_range(0, fillers);
          resume_first = $urandom_range(0, 1);
          resume = make_meta(make_command(OP_RESUME));
          resume.words.dw0[21:16] = {2'd2, 4'(blocker_count)};
          blocker_count++;
          response = make_meta(make_command(OP_PRGR));
          second = make_meta(make_command(OP_SYNC));
          m.blocked = (pattern == 0 || pattern == 2);
          m.blocker_tag = resume.words.dw0[21:16];
          m.prgr_blocked = (pattern == 1 || pattern == 2);
          sync_at = tail_sw;
          ring[tail_sw] = m;
          tail_sw = next(tail_sw);
          for (int f = 0; f < fillers; f++) begin
            meta_t filler;
            if (pattern == 3 && f == second_at) begin
              ring[tail_sw] = second;
              tail_sw = next(tail_sw);
              written++;
            end
            do filler = random_meta(); while (filler.words.dw0[7:0] == OP_SYNC || filler.poison);
            ring[tail_sw] = filler;
            tail_sw = next(tail_sw);
          end
          if (pattern == 3 && second_at == fillers) begin
            ring[tail_sw] = second;
            tail_sw = next(tail_sw);
            written++;
          end
          if (m.blocked && (resume_first || !m.prgr_blocked)) begin
            ring[tail_sw] = resume;
            tail_sw = next(tail_sw);
            written++;
          end
          if (m.prgr_blocked || pattern == 3) begin
            response.behind_second_sync = (pattern == 3);
            ring[tail_sw] = response;
            ring[sync_at].prgr_blocker = tail_sw;
            tail_sw = next(tail_sw);
            written++;
          end
          if (m.blocked && !resume_first && m.prgr_blocked) begin
            ring[tail_sw] = resume;
            tail_sw = next(tail_sw);
            written++;
          end
          written += fillers + 1;
          sync_blocked_count++;
        end else begin
          if (!m.illegal && m.words.dw0[7:0] == OP_SYNC && $urandom_range(0, 99) < register_pct)
            m.register_block = 1'b1;
          ring[tail_sw] = m;
          tail_sw = next(tail_sw);
          written++;
        end
      end
    end
  end

  // command reads: taken with random ready, answered in order beat by beat
  typedef struct {
    logic [PA_W-1:0] addr;
    int unsigned beats;
    int unsigned due;
  } read_t;

  read_t reads[$];
  int unsigned beat_index = 0;

  function automatic int unsigned index_of(input logic [PA_W-1:0] addr);
    return int'((addr - base) >> 4);
  endfunction

  always @(negedge clk) begin
    rd.req_ready <= rst_n && ($urandom_range(0, 99) < rd_ready_pct);
    rd.rsp_valid <= 1'b0;
    rd.rsp_last  <= 1'b0;
    rd.rsp_err   <= 1'b0;
    rd.rsp_tag   <= '0;
    if (rst_n && reads.size() > 0 && reads[0].due <= cycle && $urandom_range(0, 3) != 0) begin
      logic [PA_W-1:0] addr;
      int unsigned index;
      addr  = reads[0].addr + 8 * beat_index;
      index = index_of(addr);
      rd.rsp_valid <= 1'b1;
      rd.rsp_data  <= addr[3] ? ring[index].words.dw1 : ring[index].words.dw0;
      rd.rsp_err   <= ring.exists(index) && ring[index].poison;
      rd.rsp_last  <= (beat_index + 1 == reads[0].beats);
      if (beat_index + 1 == reads[0].beats) begin
        void'(reads.pop_front());
        beat_index = 0;
      end else begin
        beat_index++;
      end
    end
  end

  // sync writes
  typedef struct {
    logic err;
    int unsigned due;
  } write_t;

  write_t writes[$];

  always @(negedge clk) begin
    wr.req_ready <= rst_n && ($urandom_range(0, 99) < wr_ready_pct);
    wr.rsp_valid <= 1'b0;
    wr.rsp_err   <= 1'b0;
    if (rst_n && writes.size() > 0 && writes[0].due <= cycle && $urandom_range(0, 1)) begin
      wr.rsp_valid <= 1'b1;
      wr.rsp_err   <= writes[0].err;
      void'(writes.pop_front());
    end
  end

  // central path: invalidations finish one by one, stale flags follow them, pins are answered
  int unsigned inval_due[$];
  int unsigned stale_until[4];
  int unsigned pin_due;
  pin_rsp_t pin_answer;
  int unsigned pin_fill_due;
  pin_fill_status_e pin_fill_answer;
  int unsigned inval_outstanding;
  int unsigned inval_done_at;
  int unsigned pin_sent_at[$];

  always @(negedge clk) begin
    op.ready <= rst_n && ($urandom_range(0, 99) < op_ready_pct);
    marker.ready <= rst_n && ($urandom_range(0, 99) < marker_ready_pct);
    sync.inval_done <= 1'b0;
    pin.valid <= 1'b0;
    pin_fill.valid <= 1'b0;
    if (rst_n && pin_fill_due == cycle) begin
      pin_fill.valid <= 1'b1;
      pin_fill.data  <= '{status: pin_fill_answer};
    end
    if (rst_n && inval_due.size() > 0 && inval_due[0] <= cycle) begin
      sync.inval_done <= 1'b1;
      void'(inval_due.pop_front());
    end
    if (rst_n && pin_due == cycle) begin
      pin.valid <= 1'b1;
      pin.data  <= pin_answer;
    end
    sync.inval_busy <= inval_due.size() > 0;
    sync.tlb_stale  <= cycle < stale_until[0];
    sync.ctx_stale  <= cycle < stale_until[1];
    sync.ptw_stale  <= cycle < stale_until[2];
    sync.prq_stale  <= cycle < stale_until[3];
  end

  // page-request unit: takes a PRGR when its port's buffer has room
  always @(negedge clk) begin
    prgr.accept <= $urandom_range(0, 99) < accept_pct;
  end

  // ports: after a flip each port drains its previous epoch
  int unsigned drain_until[NUM_PORTS];
  int unsigned flip_cycle;
  logic blocker_seen[logic [5:0]];
  logic register_seen;

  always @(negedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      sync.prev_epoch_empty[p] <= !(rst_n && cycle >= flip_cycle + 2 && cycle < drain_until[p]);
    end
  end

  // expected register resumes, tags of port 3 only
  typedef struct packed {
    logic [5:0] tag;
    logic retry;
  } resume_t;

  resume_t register_expect[$];
  int unsigned register_due = NEVER;

  always @(negedge clk) begin
    csr.resume_valid <= 1'b0;
    if (rst_n && (($urandom_range(0, 999) < register_pct) || cycle == register_due)) begin
      resume_t r;
      r.tag   = {2'd3, 4'($urandom)};
      r.retry = $urandom_range(0, 1);
      csr.resume_valid <= 1'b1;
      csr.resume_tag   <= r.tag;
      csr.resume_retry <= r.retry;
      register_expect.push_back(r);
      if (cycle == register_due) register_due = NEVER;
    end
  end

  // reference model of retirement, advanced from what the interfaces show
  logic [11:0] head_m;
  logic window_valid;
  logic [11:0] window_base;
  logic enable_prev;
  int unsigned issues;
  logic issued_inval;
  logic pin_answered;
  int unsigned pin_left;
  pin_status_e pin_expect;
  logic resume_done;
  logic early[int unsigned];
  logic prgr_done[int unsigned];
  logic flip_seen;
  logic msi_acked;
  logic msi_outstanding;
  int unsigned irq_pulse_at = NEVER;
  int unsigned err_pulse_at = NEVER;
  logic irq_consumed;
  logic err_seen;
  int unsigned retires_in_hold;
  int unsigned retires_after_disable;
  int unsigned reads_in_hold;
  int unsigned hold_cycles;
  int unsigned flush_ops;
  logic flush_inval_pending;
  int unsigned flushes_done;
  int unsigned count_syncs = 0;
  int unsigned count_early = 0;
  int unsigned count_pins = 0;
  int unsigned count_pin_pinned = 0;
  int unsigned count_pin_limit = 0;
  int unsigned count_pin_dropped = 0;
  int unsigned count_pin_stale = 0;
  int unsigned count_pin_fill_first = 0;
  int unsigned count_invals = 0;
  int unsigned count_errors = 0;
  int unsigned count_resumes = 0;
  int unsigned count_prgr_order = 0;
  int unsigned count_prgr_early = 0;
  int unsigned count_prgr_refused = 0;
  int unsigned count_prgr_illegal = 0;
  int unsigned count_prgr_blocked = 0;
  int unsigned count_prgr_both = 0;
  int unsigned count_prgr_second = 0;

  function automatic logic words_are(input int unsigned index, input int unsigned opcode);
    return ring.exists(index) && !ring[index].illegal && ring[index].words.dw0[7:0] == opcode;
  endfunction

  function automatic logic is_inval(input words_t w);
    return w.dw0[7:0] >= OP_INVAL_VA && w.dw0[7:0] <= OP_INVAL_ALL;
  endfunction

  function automatic pin_status_e pin_outcome(input meta_t m);
    pin_attempt_t last;
    last = m.pin_plan[m.pin_tries];
    if (last.fill) return (last.fill_status == PIN_FILL_LIMIT) ? PIN_LIMIT : PIN_OK;
    if (last.answer.status == XS_PIN_LIMIT) return PIN_LIMIT;
    if (last.answer.status == XS_OK && last.answer.pin_done) return PIN_OK;
    return PIN_FAULT;
  endfunction

  task automatic count_pin(input meta_t m);
    pin_attempt_t last;
    last = m.pin_plan[m.pin_tries];
    if (last.fill && last.fill_status == PIN_FILL_PINNED) count_pin_pinned++;
    if (last.fill && last.fill_status == PIN_FILL_LIMIT) count_pin_limit++;
    if (last.fill && last.fill_first) count_pin_fill_first++;
    for (int i = 0; i < m.pin_tries; i++) begin
      if (m.pin_plan[i].fill) count_pin_dropped++;
      else count_pin_stale++;
    end
  endtask

  // operation expected for a command, compared field by field
  task automatic check_op(input cmd_op_t got, input words_t w);
    inval_t inv;
    inv = got.inval;
    case (w.dw0[7:0])
      OP_INVAL_VA: begin
        if (got.kind != COP_INVAL || inv.scope != INV_VA || inv.vmid != w.dw0[31:16] ||
            inv.asid_valid != w.dw0[8] || (w.dw0[8] && inv.asid != w.dw0[47:32]) ||
            inv.vpn != w.dw1[49:12])
          fail($sformatf("INVAL_VA operation wrong: %p for %h", inv, w));
      end
      OP_INVAL_GPA: begin
        if (got.kind != COP_INVAL || inv.scope != INV_GPA || inv.vmid != w.dw0[31:16] ||
            inv.vpn != w.dw1[49:12])
          fail($sformatf("INVAL_GPA operation wrong: %p for %h", inv, w));
      end
      OP_INVAL_ASID: begin
        if (got.kind != COP_INVAL || inv.scope != INV_ASID || inv.vmid != w.dw0[31:16] ||
            inv.asid != w.dw0[47:32])
          fail($sformatf("INVAL_ASID operation wrong: %p for %h", inv, w));
      end
      OP_INVAL_VMID: begin
        if (got.kind != COP_INVAL || inv.scope != INV_VMID || inv.vmid != w.dw0[31:16])
          fail($sformatf("INVAL_VMID operation wrong: %p for %h", inv, w));
      end
      OP_INVAL_CTX: begin
        if (got.kind != COP_INVAL || inv.scope != INV_CTX || inv.did != w.dw0[31:16] ||
            inv.pid_valid != w.dw0[8] || (w.dw0[8] && inv.pid != w.dw0[51:32]))
          fail($sformatf("INVAL_CTX operation wrong: %p for %h", inv, w));
      end
      OP_INVAL_ALL: begin
        if (got.kind != COP_INVAL || inv.scope != INV_ALL)
          fail($sformatf("INVAL_ALL operation wrong: %p", inv));
      end
      OP_PIN: begin
        if (got.kind != COP_PIN || !got.pin_req.pin || got.pin_req.req.prefetch ||
            got.pin_req.req.did != w.dw0[31:16] ||
            got.pin_req.req.pid != (w.dw0[9] ? w.dw0[51:32] : 20'd0) ||
            got.pin_req.req.vpn != w.dw1[63:12] || got.pin_req.req.access.write != w.dw0[8] ||
            got.pin_req.req.access.exec || got.pin_req.req.access.priv)
          fail($sformatf("PIN operation wrong: %p for %h", got.pin_req, w));
      end
      default: fail($sformatf("operation for a command that has none: %h", w));
    endcase
  endtask

  task automatic model_clear_command();
    issues = 0;
    issued_inval = 1'b0;
    pin_answered = 1'b0;
    pin_left = 0;
    resume_done = 1'b0;
    flip_seen = 1'b0;
    msi_acked = 1'b0;
    msi_outstanding = 1'b0;
  endtask

  task automatic model_reset();
    head_m = '0;
    window_valid = 1'b0;
    window_base = '0;
    early.delete();
    prgr_done.delete();
    blocker_seen.delete();
    model_clear_command();
    err_seen = 1'b0;
    inval_due.delete();
    for (int i = 0; i < 4; i++) stale_until[i] = 0;
    pin_due = NEVER;
    pin_fill_due = NEVER;
    inval_outstanding = 0;
    flip_cycle = NEVER - 4;
    for (int p = 0; p < NUM_PORTS; p++) drain_until[p] = 0;
    reads.delete();
    beat_index = 0;
    writes.delete();
    register_expect.delete();
    register_due = NEVER;
    irq_pulse_at = NEVER;
    err_pulse_at = NEVER;
    flush_inval_pending = 1'b0;
  endtask

  // the window of commands that a waiting sync may resume early
  // a resume early from the window of the last sync at the head, not yet retired

  function automatic logic in_window(input logic [11:0] index);
    logic [11:0] distance;
    distance = (index - window_base) & mask();
    return window_valid && distance >= 1 && distance <= LOOKAHEAD &&
        ((index - head_m) & mask()) < ((tail_sw - head_m) & mask());
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
      enable_prev = 1'b0;
    end else begin
      meta_t cur;
      logic  head_is_sync;
      cur = ring.exists(head_m) ? ring[head_m] : make_meta('0);
      head_is_sync = words_are(head_m, OP_SYNC);
      irq_consumed = 1'b0;
      if (head_is_sync && !csr.err) begin
        window_valid = 1'b1;
        window_base  = head_m;
      end else if (((head_m - window_base) & mask()) > LOOKAHEAD) begin
        window_valid = 1'b0;
      end

      if (csr.enable && !enable_prev) begin
        head_m = '0;
        window_valid = 1'b0;
        early.delete();
        prgr_done.delete();
        model_clear_command();
      end

      // retirement
      if (csr.head != head_m && !(csr.enable && !enable_prev)) begin
        if (csr.head != next(head_m)) fail($sformatf("head %0d after %0d", csr.head, head_m));
        if (cur.illegal || cur.poison) fail("illegal or unreadable command retired");
        case (cur.words.dw0[7:0])
          OP_PIN: begin
            count_pins++;
            count_pin(cur);
            if (!pin_answered) fail("PIN retired before its last answer");
            if (csr.pin_status !== pin_outcome(cur))
              fail($sformatf("PIN status %0d, expected %0d", csr.pin_status, pin_outcome(cur)));
          end
          OP_RESUME: begin
            if (!resume_done && !early.exists(head_m)) fail("RESUME retired without its marker");
            if (resume_done && early.exists(head_m)) fail("RESUME executed twice");
          end
          OP_PRGR: begin
            if (!prgr_done.exists(head_m)) fail("PRGR retired without its response");
            if (cur.behind_second_sync) count_prgr_second++;
          end
          OP_SYNC: begin
            if (!flip_seen) fail("SYNC retired without a flip");
            if (cur.prgr_blocked) count_prgr_blocked++;
            if (cur.prgr_blocked && cur.blocked) count_prgr_both++;
            for (int p = 0; p < NUM_PORTS; p++) begin
              if (cycle <= drain_until[p])
                fail($sformatf("SYNC retired before port %0d drained", p));
            end
            if (cur.words.dw0[8] && !msi_acked)
              fail("SYNC retired before its write was acknowledged");
            // the interrupt pulse comes with the step that retires the sync
            if (cur.words.dw0[9] != (irq_pulse_at == cycle - 1))
              fail("sync interrupt pulse differs from the IRQ flag of the retired sync");
            irq_consumed = 1'b1;
            if (cur.blocked) blocker_seen.delete(cur.blocker_tag);
          end
          default: if (!issued_inval) fail("invalidation retired without its operation");
        endcase
        early.delete(head_m);
        prgr_done.delete(head_m);
        head_m = next(head_m);
        model_clear_command();
        if (hold && hold_cycles > 1) retires_in_hold++;
        if (!csr.enable) retires_after_disable++;
      end

      cur = ring.exists(head_m) ? ring[head_m] : make_meta('0);
      head_is_sync = words_are(head_m, OP_SYNC);
      if (head_is_sync && !csr.err) begin
        window_valid = 1'b1;
        window_base  = head_m;
      end else if (((head_m - window_base) & mask()) > LOOKAHEAD) begin
        window_valid = 1'b0;
      end

      if (pending !== (csr.enable && csr.head != csr.tail)) fail("pending_o differs");

      // operations
      if (op.valid && op.ready) begin
        if (op.data.kind == COP_INVAL && inval_outstanding != 0)
          fail("invalidation issued while another is outstanding");
        if (flush_req && op.data.kind == COP_INVAL && op.data.inval.scope == INV_ALL &&
            !flush_inval_pending && flush_ops == 0) begin
          flush_ops++;
          flush_inval_pending = 1'b1;
        end else if (csr.err || (!is_inval(
                cur.words
            ) && cur.words.dw0[7:0] != OP_PIN) || cur.illegal || cur.poison) begin
          fail($sformatf("operation %p with command %h at the head", op.data, cur.words));
        end else begin
          check_op(op.data, cur.words);
          issues++;
          if (is_inval(cur.words)) begin
            if (issued_inval) fail("invalidation issued twice");
            issued_inval = 1'b1;
            count_invals++;
          end else begin
            if (pin_due != NEVER || pin_fill_due != NEVER)
              fail("PIN issued while one is outstanding");
            if (inval_outstanding != 0) fail("PIN issued while an invalidation is outstanding");
            pin_sent_at.push_back(cycle);
            if (issues > cur.pin_tries + 1) begin
              fail("PIN sent again after its last answer");
            end else begin
              pin_attempt_t a;
              a = cur.pin_plan[issues-1];
              pin_due = cycle + $urandom_range(2, 12);
              pin_answer = a.answer;
              pin_left = 1;
              if (a.fill) begin
                pin_fill_due = a.fill_first ? $urandom_range(cycle + 1, pin_due) :
                    pin_due + $urandom_range(0, 10);
                pin_fill_answer = a.fill_status;
                pin_left = 2;
              end
            end
          end
        end
        if (op.data.kind == COP_INVAL) begin
          int unsigned done;
          done = cycle + ((scan_cycles != 0) ? scan_cycles : $urandom_range(1, 16));
          inval_due.push_back(done);
          inval_outstanding++;
          for (int i = 0; i < 4; i++) begin
            int unsigned stale_end;
            stale_end = done + $urandom_range(0, 12);
            if (stale_end > stale_until[i] && $urandom_range(0, 1)) stale_until[i] = stale_end;
          end
        end
      end
      if (sync.inval_done) begin
        inval_outstanding--;
        inval_done_at = cycle;
        if (inval_outstanding == 0) flush_inval_pending = 1'b0;
      end
      if (pin.valid) begin
        pin_due = NEVER;
        pin_left--;
      end
      if (pin_fill.valid) begin
        pin_fill_due = NEVER;
        pin_left--;
      end
      if ((pin.valid || pin_fill.valid) && pin_left == 0 && issues == cur.pin_tries + 1) begin
        pin_answered = 1'b1;
      end

      // markers
      if (marker.valid && marker.ready) begin
        if (marker.data.kind == MARK_FLIP) begin
          if (!head_is_sync || csr.err) fail("flip marker without a sync at the head");
          if (flip_seen) fail("second flip marker for one sync attempt");
          if (inval_outstanding != 0 || sync.inval_busy) fail("flip before invalidations finished");
          if (sync.tlb_stale || sync.ctx_stale || sync.ptw_stale || sync.prq_stale)
            fail("flip with stale requests");
          flip_seen  = 1'b1;
          flip_cycle = cycle;
          for (int p = 0; p < NUM_PORTS; p++) drain_until[p] = cycle + 2 + $urandom_range(0, 30);
          register_seen = !cur.register_block;
          if (cur.blocked && !blocker_seen.exists(cur.blocker_tag)) drain_until[2] = NEVER;
          if (cur.prgr_blocked && !prgr_done.exists(cur.prgr_blocker)) drain_until[1] = NEVER;
          if (cur.register_block) begin
            drain_until[3] = NEVER;
            register_due   = cycle + $urandom_range(5, 40);
          end
          count_syncs++;
        end else if (marker.data.port == 2'd3) begin
          if (register_expect.size() == 0 || register_expect[0].tag[3:0] != marker.data.slot ||
              register_expect[0].retry != marker.data.retry)
            fail($sformatf("register resume marker %p not expected", marker.data));
          else void'(register_expect.pop_front());
          if (flip_seen && !register_seen) begin
            register_seen  = 1'b1;
            drain_until[3] = cycle + $urandom_range(0, 5);
          end
        end else begin
          logic matched;
          matched = 1'b0;
          // the head resume, or the first unexecuted resume of a waiting sync's window
          if (words_are(
                  head_m, OP_RESUME
              ) && !early.exists(
                  head_m
              ) && !cur.poison && !csr.err) begin
            matched = (marker.data.port == cur.words.dw0[21:20]) &&
                (marker.data.slot == cur.words.dw0[19:16]) &&
                (marker.data.retry == cur.words.dw0[8]);
            if (matched) resume_done = 1'b1;
          end else if (window_valid) begin
            for (int k = 1; k <= LOOKAHEAD && !matched; k++) begin
              logic [11:0] index;
              index = (window_base + 12'(k)) & mask();
              if (in_window(
                      index
                  ) && words_are(
                      index, OP_RESUME
                  ) && !ring[index].poison && !early.exists(
                      index
                  )) begin
                matched = (marker.data.port == ring[index].words.dw0[21:20]) &&
                    (marker.data.slot == ring[index].words.dw0[19:16]) &&
                    (marker.data.retry == ring[index].words.dw0[8]);
                if (matched) begin
                  early[index] = 1'b1;
                  count_early++;
                  if (ring[index].words.dw0[21:20] == 2'd2) begin
                    blocker_seen[ring[index].words.dw0[21:16]] = 1'b1;
                    if (flip_seen && ring[head_m].blocked &&
                        ring[index].words.dw0[21:16] == ring[head_m].blocker_tag)
                      drain_until[2] = cycle + $urandom_range(0, 5);
                  end
                end else begin
                  // a resume is skipped only if it waits for its own turn
                  fail($sformatf(
                       "early resume out of ring order: %p, slot %0d first", marker.data, index));
                  matched = 1'b1;
                end
              end
            end
          end
          if (!matched) begin
            fail($sformatf(
                 "resume marker %p not expected (head %0d %p, dut head %0d, err %0b, early %0b)",
                 marker.data,
                 head_m,
                 cur,
                 csr.head,
                 csr.err,
                 early.exists(
                     head_m
                 )
                 ));
            $display("  window %0b base %0d tail %0d", window_valid, window_base, tail_sw);
            for (int k = -9; k <= 9; k++)
            $display(
                "  %0d: %h %h early %0b poison %0b illegal %0b",
                (head_m + k) & mask(),
                ring[(head_m+k)&mask()].words.dw0,
                ring[(head_m+k)&mask()].words.dw1,
                early.exists(
                    (head_m + k) & mask()
                ),
                ring[(head_m+k)&mask()].poison,
                ring[(head_m+k)&mask()].illegal
            );
          end
          count_resumes++;
        end
      end

      // page responses: the PRGR at the head, or the first one not yet executed in the window of
      // a sync that has sent its flip, with no other SYNC or unreadable command before it
      if (csr.prgr_full !== (prgr.valid && !prgr.accept))
        fail($sformatf(
             "prgr_full %0b with valid %0b accept %0b", csr.prgr_full, prgr.valid, prgr.accept));
      if (prgr.valid) begin
        int found;
        found = -1;
        if (words_are(head_m, OP_PRGR) && !cur.poison && !prgr_done.exists(head_m)) begin
          found = int'(head_m);
        end else if (window_valid && (!head_is_sync || flip_seen)) begin
          for (int k = 1; k <= LOOKAHEAD; k++) begin
            logic [11:0] index;
            index = (window_base + 12'(k)) & mask();
            if (!in_window(index) || ring[index].poison || ring[index].words.dw0[7:0] == OP_SYNC)
              break;
            if (words_are(index, OP_PRGR) && !prgr_done.exists(index)) begin
              found = int'(index);
              break;
            end
          end
        end
        if (found < 0) begin
          fail($sformatf(
               "page response %p not expected (head %0d, window %0b base %0d, flip %0b)",
               prgr.data,
               head_m,
               window_valid,
               window_base,
               flip_seen
               ));
        end else begin
          words_t w;
          w = ring[found].words;
          if (prgr.data.port !== w.dw0[9:8] || prgr.data.rsp.did !== w.dw0[31:16] ||
              prgr.data.rsp.pid_valid !== w.dw0[10] ||
              prgr.data.rsp.pid !== (w.dw0[10] ? w.dw0[51:32] : 20'd0) ||
              prgr.data.rsp.group !== w.dw0[60:52] || prgr.data.rsp.code !== w.dw0[15:12])
            fail($sformatf("page response %p for command %h", prgr.data, w));
          prgr_done[found] = 1'b1;
          if (found == int'(head_m)) count_prgr_order++;
          else count_prgr_early++;
          if (!prgr.accept) count_prgr_refused++;
          if (window_valid && ring[window_base].prgr_blocked &&
              ring[window_base].prgr_blocker == 12'(found) && flip_seen)
            drain_until[1] = cycle + $urandom_range(0, 5);
        end
      end

      // sync writes
      if (wr.req_valid && wr.req_ready) begin
        write_t item;
        logic [PA_W-1:0] addr;
        addr = {cur.words.dw1[47:2], 2'b00};
        if (!head_is_sync || !cur.words.dw0[8] || !flip_seen || msi_outstanding)
          fail("sync write without a sync that asks for it");
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (cycle <= drain_until[p]) fail($sformatf("sync write before port %0d drained", p));
        end
        if (wr.req_addr !== addr || wr.req_beats !== '0 || wr.req_atomic ||
            wr.req_data[0] !== {cur.words.dw0[63:32], cur.words.dw0[63:32]} ||
            wr.req_strb[0] !== (addr[2] ? 8'hF0 : 8'h0F))
          fail($sformatf(
               "sync write wrong: addr %h data %h strb %h",
               wr.req_addr,
               wr.req_data[0],
               wr.req_strb[0]
               ));
        item.err = cur.msi_error;
        item.due = cycle + $urandom_range(0, 20);
        writes.push_back(item);
        msi_outstanding = 1'b1;
      end
      if (wr.rsp_valid) begin
        msi_outstanding = 1'b0;
        if (!wr.rsp_err) msi_acked = 1'b1;
        else ring[head_m].msi_error = 1'b0;
      end

      // command reads stay inside the ring, between head and tail
      if (rd.req_valid && rd.req_ready) begin
        read_t item;
        int unsigned first;
        int unsigned commands;
        first = index_of(rd.req_addr);
        commands = (int'(rd.req_beats) + 1) / 2;
        if (rd.req_addr[3:0] != 0 || rd.req_beats[0] != 1'b1 || first + commands > (1 << size_log2))
          fail($sformatf(
               "command read %h of %0d beats outside the ring", rd.req_addr, rd.req_beats + 1));
        for (int i = 0; i < commands; i++) begin
          if (((12'(first + i) - csr.head) & mask()) >= ((tail_sw - csr.head) & mask()))
            fail($sformatf(
                 "command %0d read outside head %0d to tail %0d", first + i, csr.head, tail_sw));
        end
        item.addr  = rd.req_addr;
        item.beats = rd.req_beats + 1;
        item.due   = cycle + $urandom_range(0, rd_latency);
        reads.push_back(item);
        if (hold && hold_cycles > 2) reads_in_hold++;
      end

      // errors
      if (csr.err && !err_seen) begin
        cq_err_e code;
        err_seen = 1'b1;
        count_errors++;
        code = cur.illegal ? CQ_ERR_ILLEGAL : cur.poison ? CQ_ERR_FETCH : CQ_ERR_MSI;
        if (csr.err_code !== code)
          fail($sformatf("error code %0d at head %0d, expected %0d", csr.err_code, head_m, code));
        if (cur.illegal && cur.words.dw0[7:0] == OP_PRGR) count_prgr_illegal++;
        if (err_pulse_at != cycle - 1) fail("no error interrupt pulse with the error");
        if (code == CQ_ERR_MSI && (!head_is_sync || msi_acked))
          fail("MSI error without a failed write");
      end else if (err_pulse_at == cycle - 1) begin
        fail("error interrupt without a new error");
      end
      if (csr.err_irq) err_pulse_at = cycle;
      if (!csr.err && err_seen) begin
        err_seen = 1'b0;
        model_clear_command();
      end

      // interrupts of completed syncs, in the cycle the head moves past them
      if (irq_pulse_at == cycle - 1 && !irq_consumed) fail("sync interrupt without a retired sync");
      if (csr.sync_irq) irq_pulse_at = cycle;
      enable_prev = csr.enable;
    end
  end

  // software error handler: repair the command and clear the error
  always @(negedge clk) begin
    csr.err_clear <= 1'b0;
    if (rst_n && csr.err && err_seen && $urandom_range(0, 19) == 0) begin
      if (ring[head_m].illegal) begin
        meta_t fixed;
        fixed = make_meta(make_command(OP_INVAL_ALL));
        ring[head_m] = fixed;
      end
      ring[head_m].poison = 1'b0;
      csr.err_clear <= 1'b1;
    end
  end

  // hold periods, some with an invalidate-mode flush
  logic flush_wanted = 1'b0;
  logic flush_done_seen = 1'b0;
  int   hold_pct = 0;

  always @(negedge clk) begin
    if (!rst_n) begin
      hold <= 1'b0;
      flush_req <= 1'b0;
      hold_cycles <= 0;
    end else if (!hold) begin
      if ($urandom_range(0, 999) < hold_pct) begin
        hold <= 1'b1;
        hold_cycles <= 0;
        retires_in_hold = 0;
        reads_in_hold = 0;
        flush_ops = 0;
        flush_wanted = $urandom_range(0, 1);
      end
    end else begin
      hold_cycles <= hold_cycles + 1;
      if (flush_wanted && hold_cycles == 60) flush_req <= 1'b1;
      if (flush_done_seen) begin
        flush_req <= 1'b0;
        flush_wanted = 1'b0;
      end
      if (hold_cycles > 120 && !flush_req && !flush_wanted && (!busy || hold_cycles > 600)) begin
        hold <= 1'b0;
        if (busy) fail("still busy after a long hold, a quiesce would never drain");
        if (retires_in_hold > 1)
          fail($sformatf("%0d commands retired while held", retires_in_hold));
        if (reads_in_hold > 1)
          fail($sformatf("%0d command reads started while held", reads_in_hold));
      end
    end
  end

  always @(posedge clk) begin
    flush_done_seen <= rst_n && flush_done;
    if (rst_n && flush_done) begin
      flushes_done++;
      if (!flush_req || !hold) fail("flush_done without a flush request");
      if (flush_ops != 1 || flush_inval_pending) fail("flush done before its INV_ALL finished");
      if (sync.tlb_stale || sync.ctx_stale || sync.ptw_stale)
        fail("flush done with stale requests");
    end
  end

  // phases
  task automatic start_ring(input int unsigned size, input logic [PA_W-1:0] ring_base);
    logic saved_enable;
    @(negedge clk);
    csr.enable  = 1'b0;
    software_on = 1'b0;
    wait (!csr.busy && !csr.err);

    // The ring checker compares with the last edge of the gated clock, which can be the edge
    // before the queue went idle, so the clock runs two more cycles before the ring moves.
    saved_enable = extra_enable;
    extra_enable = 1'b1;
    repeat (2) @(negedge clk);
    extra_enable = saved_enable;
    size_log2 = size;
    base = ring_base;
    tail_sw = '0;
    ring.delete();
    repeat (2) @(negedge clk);
    csr.enable  = 1'b1;
    software_on = 1'b1;
  endtask

  task automatic drain_ring(input int unsigned limit);
    int unsigned waited;
    software_on = 1'b0;
    hold_pct = 0;
    waited = 0;
    while ((csr.head != tail_sw || csr.err || hold) && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    if (csr.head != tail_sw) begin
      fail($sformatf(
           "ring not drained: head %0d tail %0d, state %s err %0b hold %0b",
           csr.head,
           tail_sw,
           dut.exec_q.name(),
           csr.err,
           hold
           ));
      $display("  head command %p", ring[head_m]);
      $display("  drain %p flip %0d cycle %0d epoch %b", drain_until, flip_cycle, cycle,
               sync.prev_epoch_empty);
      for (int k = 1; k <= LOOKAHEAD; k++)
      $display(
          "  +%0d %h early %0b",
          k,
          ring[(head_m+k)&mask()].words.dw0,
          early.exists(
              (head_m + k) & mask()
          )
      );
      $display("  fetch valid %b resume %b marked %b count %0d", dut.u_fetch.valid_q,
               dut.u_fetch.resume_q, dut.u_fetch.marked_q, dut.u_fetch.count_q);
    end
  endtask

  // watchdog
  initial begin
    #20ms;
    fail("simulation did not finish");
    $error("unit test failed");
    $finish;
  end

  initial begin
    csr.enable = 1'b0;
    csr.resume_tag = '0;
    csr.resume_retry = 1'b0;
    csr.err_clear = 1'b0;
    csr.resume_valid = 1'b0;
    base = 48'h0000_1000_0000;
    size_log2 = 4;
    tail_sw = '0;
    hold = 1'b0;
    flush_req = 1'b0;
    extra_enable = 1'b0;
    pin.data = '0;
    pin_fill.data = '0;
    rd.rsp_data = '0;
    wr.rsp_data = '0;
    wr.rsp_tag = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // plain traffic on a 16-entry ring
    start_ring(4, 48'h0000_1000_0000);
    repeat (3000) @(negedge clk);
    drain_ring(20000);

    // every size from 1 to 64 entries, backpressure and errors
    for (int phase = 0; phase < 10; phase++) begin
      start_ring($urandom_range(1, 6), {4'd0, 32'($urandom), 12'd0});
      op_ready_pct = $urandom_range(10, 100);
      marker_ready_pct = $urandom_range(10, 100);
      rd_ready_pct = $urandom_range(10, 100);
      wr_ready_pct = $urandom_range(10, 100);
      rd_latency = $urandom_range(0, 40);
      write_pct = $urandom_range(5, 50);
      register_pct = (phase % 2) ? 20 : 0;
      hold_pct = (phase % 3 == 1) ? 5 : 0;
      extra_enable = (phase % 4 == 3);
      repeat (4000) @(negedge clk);
      drain_ring(40000);
    end

    // syncs that wait on PRGRs and resumes, with the response buffers often full
    start_ring(6, 48'h0000_4000_0000);
    op_ready_pct = 100;
    marker_ready_pct = 100;
    rd_ready_pct = 100;
    wr_ready_pct = 100;
    rd_latency = 4;
    write_pct = 2;
    register_pct = 0;
    hold_pct = 0;
    extra_enable = 1'b0;
    pattern_pct = 100;
    accept_pct = 30;
    repeat (16000) @(negedge clk);
    drain_ring(40000);
    pattern_pct = 33;
    accept_pct  = 70;

    // disable in the middle of traffic: the command in execution finishes, the rest waits
    start_ring(5, 48'h0000_2000_0000);
    register_pct = 0;
    repeat (1500) @(negedge clk);
    software_on = 1'b0;
    retires_after_disable = 0;
    csr.enable = 1'b0;
    repeat (400) @(negedge clk);
    if (retires_after_disable > 1)
      fail($sformatf("%0d retires after disable", retires_after_disable));
    if (csr.busy && !csr.err) fail("busy long after disable");

    // reset in the middle of traffic
    start_ring(3, 48'h0000_3000_0000);
    hold_pct = 5;
    register_pct = 20;
    repeat (1700) @(negedge clk);
    software_on = 1'b0;
    csr.enable = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    hold_pct = 0;
    start_ring(4, 48'h0000_3000_0000);
    repeat (2000) @(negedge clk);
    drain_ring(20000);

    // a PIN behind an invalidation whose scan runs for 2,048 cycles waits for the scan's end
    start_ring(3, 48'h0000_5000_0000);
    software_on  = 1'b0;
    register_pct = 0;
    op_ready_pct = 100;
    scan_cycles  = 2048;
    for (int trial = 0; trial < 2; trial++) begin
      meta_t inval_cmd;
      meta_t pin_cmd;
      int unsigned trial_start;
      inval_cmd = make_meta(make_command(OP_INVAL_VMID));
      pin_cmd = make_meta(make_command(OP_PIN));
      pin_cmd.pin_tries = trial;
      for (int i = 0; i <= PIN_PLAN_MAX; i++) begin
        pin_cmd.pin_plan[i] = '{
            answer: '{pin_done: 1'b0, stale: 1'b0, status: XS_OK},
            fill: 1'b1,
            fill_status: (i < trial) ? PIN_FILL_DROPPED : PIN_FILL_PINNED,
            fill_first: 1'b0
        };
      end
      @(negedge clk);
      trial_start = cycle;
      pin_sent_at.delete();
      ring[tail_sw] = inval_cmd;
      tail_sw = next(tail_sw);
      ring[tail_sw] = pin_cmd;
      tail_sw = next(tail_sw);
      written += 2;
      drain_ring(3 * scan_cycles);
      if (inval_outstanding != 0 || inval_done_at < trial_start + scan_cycles) begin
        fail("PIN behind a scan completed before the scan ended");
      end else if (pin_sent_at.size() != trial + 1) begin
        fail($sformatf(
             "PIN behind a scan sent %0d times, expected %0d", pin_sent_at.size(), trial + 1));
      end else if (pin_sent_at[0] <= inval_done_at) begin
        fail($sformatf(
             "PIN sent in cycle %0d, before the scan ahead of it ended in cycle %0d",
             pin_sent_at[0],
             inval_done_at
             ));
      end else if (pin_sent_at[0] > inval_done_at + 8) begin
        fail($sformatf(
             "PIN sent %0d cycles after the scan ahead of it ended", pin_sent_at[0] - inval_done_at
             ));
      end
      if (csr.pin_status !== PIN_OK) fail("PIN behind a scan did not end OK");
    end
    scan_cycles = 0;
    repeat (100) @(negedge clk);

    $display(
        "cmdq: %0d commands written, %0d invalidations, %0d pins, %0d syncs (%0d blocked), %0d resumes (%0d early), %0d errors, %0d flushes",
        written, count_invals, count_pins, count_syncs, sync_blocked_count, count_resumes,
        count_early, count_errors, flushes_done);
    $display(
        "cmdq: PRGR %0d in order, %0d early, %0d refused, %0d illegal, %0d syncs waiting on a PRGR (%0d also on a resume), %0d behind a second sync",
        count_prgr_order, count_prgr_early, count_prgr_refused, count_prgr_illegal,
        count_prgr_blocked, count_prgr_both, count_prgr_second);
    $display(
        "cmdq: PIN from its fill %0d pinned, %0d at the limit (%0d reported before the answer), sent again %0d after a dropped fill and %0d after a stale answer",
        count_pin_pinned, count_pin_limit, count_pin_fill_first, count_pin_dropped,
        count_pin_stale);
    if (count_early < 10 || count_errors < 5 || count_pins < 20 || count_syncs < 20 ||
        flushes_done < 2 || count_prgr_order < 20 || count_prgr_early < 10 ||
        count_prgr_refused < 10 || count_prgr_illegal < 2 || count_prgr_blocked < 20 ||
        count_prgr_both < 5 || count_prgr_second < 10 || count_pin_pinned < 3 ||
        count_pin_limit < 3 || count_pin_fill_first < 3 || count_pin_dropped < 3 ||
        count_pin_stale < 3)
      fail("too little traffic of some kind");
    if (errors == 0) $display("PASS");
    else begin
      $display("FAIL %0d errors", errors);
      $error("unit test failed");
    end
    $finish;
  end

endmodule
