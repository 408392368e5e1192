module lgn_regs_tb;

  import lgn_pkg::*;

  `include "lgn_regmap.svh"

  localparam int unsigned NUM_EVENTS = 17;
  localparam int unsigned RANDOM_OPS = 3000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  lgn_apb_if apb ();
  lgn_cfg_if cfg ();
  lgn_cq_csr_if cq ();
  lgn_fq_csr_if fq ();
  lgn_pq_csr_if pq ();
  lgn_perf_if perf ();
  logic quiesced;
  logic irq;

  lgn_regs dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .apb       (apb),
      .cfg       (cfg),
      .cq        (cq),
      .fq        (fq),
      .pq        (pq),
      .perf      (perf),
      .quiesced_i(quiesced),
      .irq_o     (irq)
  );

  int errors = 0;

  function automatic void fail(input string msg);
    errors++;
    if (errors <= 30) $display("FAIL t=%0t %s", $time, msg);
  endfunction

  // stimulus on the unit side, changed at the falling edge
  logic [NUM_EVENTS-1:0] events;
  logic [8:0] irq_events;
  logic busy_in;
  logic pq_busy_in;
  logic random_events = 1'b0;

  assign perf.xlate = events[3:0];
  assign perf.utlb_hit = events[7:4];
  assign perf.tlb_lookup = events[8];
  assign perf.tlb_hit = events[9];
  assign perf.tlb_sram_read = events[10];
  assign perf.walk_start = events[11];
  assign perf.walk_read = events[12];
  assign perf.fault_record = events[13];
  assign perf.gated_idle = events[14];
  assign perf.prq_record = events[15];
  assign perf.prq_auto = events[16];
  assign cq.sync_irq = irq_events[0];
  assign cq.err_irq = irq_events[1];
  assign fq.record_written = irq_events[2];
  assign fq.overflow = irq_events[3];
  assign fq.write_error = irq_events[4];
  assign pq.record_written = irq_events[5];
  assign pq.overflow = irq_events[6];
  assign pq.write_error = irq_events[7];
  assign cq.prgr_full = irq_events[8];

  // failed MSIs, driven by the directed tests only
  logic msi_error = 1'b0;
  logic pq_msi_error = 1'b0;

  assign fq.msi_error = msi_error;
  assign pq.msi_error = pq_msi_error;
  assign cq.busy = busy_in;
  assign fq.busy = 1'b0;
  assign pq.busy = pq_busy_in;

  // lost stalled records, random ones at least four cycles apart as the fault queue sends them
  logic drop_random;
  logic [5:0] drop_random_tag;
  logic drop_directed = 1'b0;
  logic [5:0] drop_directed_tag = '0;
  int drop_gap = 0;

  always @(negedge clk) begin
    drop_random <= 1'b0;
    if (random_events && drop_gap == 0 && $urandom_range(0, 7) == 0) begin
      drop_random <= 1'b1;
      drop_random_tag <= 6'($urandom);
      drop_gap = 3;
    end else if (drop_gap > 0) begin
      drop_gap--;
    end
  end

  assign fq.stall_drop = drop_random || drop_directed;
  assign fq.stall_drop_tag = drop_directed ? drop_directed_tag : drop_random_tag;

  initial begin
    events = '0;
    irq_events = '0;
    busy_in = 1'b0;
    pq_busy_in = 1'b0;
    pq.tail = '0;
    quiesced = 1'b0;
    cq.head = '0;
    cq.err = 1'b0;
    cq.err_code = CQ_ERR_NONE;
    cq.pin_status = PIN_OK;
    fq.tail = '0;
    apb.psel = 1'b0;
    apb.penable = 1'b0;
    apb.pwrite = 1'b0;
    apb.paddr = '0;
    apb.pwdata = '0;
    apb.pstrb = '0;
    apb.pprot = '0;
  end

  always @(negedge clk) begin
    if (random_events) begin
      events <= NUM_EVENTS'($urandom) & NUM_EVENTS'($urandom);
      irq_events <= ($urandom_range(0, 15) == 0) ? 9'($urandom) : '0;
      busy_in <= ($urandom_range(0, 3) == 0);
      pq_busy_in <= ($urandom_range(0, 3) == 0);
      pq.tail <= 12'($urandom);
      quiesced <= $urandom_range(0, 1);
      cq.head <= 12'($urandom);
      cq.err <= $urandom_range(0, 1);
      cq.err_code <= cq_err_e'($urandom_range(0, 3));
      cq.pin_status <= pin_status_e'($urandom_range(0, 2));
      fq.tail <= 12'($urandom);
    end
  end

  // reference model of the register state
  logic [31:0] rw_q[int unsigned];
  logic [8:0] irq_status_m;
  logic [1:0] fq_status_m;
  logic [1:0] pq_status_m;
  logic prgr_full_m;
  logic [31:0] count_m[NUM_EVENTS];
  logic irq_m;
  logic err_clear_m;
  logic resume_valid_m;
  logic [5:0] resume_tag_m;
  logic resume_retry_m;
  logic in_reset_m;
  logic msi_send_m;
  logic msi_armed_m;
  logic msi_blocked_m;
  logic pq_msi_send_m;
  logic pq_msi_armed_m;
  logic pq_msi_blocked_m;
  logic [5:0] drops_m[$];

  function automatic int find(input int unsigned offset);
    for (int i = 0; i < REGMAP_COUNT; i++) begin
      if (regmap[i].offset == offset) return i;
    end
    return -1;
  endfunction

  function automatic logic [11:0] size_mask(input logic [31:0] size);
    return ~(12'hFFF << size[3:0]);
  endfunction

  task automatic model_reset();
    rw_q.delete();
    for (int i = 0; i < REGMAP_COUNT; i++) begin
      if (regmap[i].access == ACC_RW) rw_q[regmap[i].offset] = regmap[i].reset;
    end
    irq_status_m = '0;
    fq_status_m  = '0;
    pq_status_m  = '0;
    prgr_full_m  = 1'b0;
    for (int i = 0; i < NUM_EVENTS; i++) count_m[i] = '0;
    irq_m = 1'b0;
    err_clear_m = 1'b0;
    resume_valid_m = 1'b0;
    resume_tag_m = '0;
    resume_retry_m = 1'b0;
    msi_send_m = 1'b0;
    msi_armed_m = 1'b0;
    msi_blocked_m = 1'b0;
    pq_msi_send_m = 1'b0;
    pq_msi_armed_m = 1'b0;
    pq_msi_blocked_m = 1'b0;
    drops_m.delete();
  endtask

  function automatic logic [31:0] model_read(input int unsigned offset);
    int index;
    index = find(offset);
    if (index < 0) return '0;
    case (regmap[index].name)
      "ID", "CAP", "VERSION": return regmap[index].reset;
      "CQ_HEAD": return 32'(cq.head);
      "CQ_TAIL": return rw_q[offset] & 32'(size_mask(rw_q['h028]));
      "FQ_HEAD": return rw_q[offset] & 32'(size_mask(rw_q['h048]));
      "FQ_TAIL": return 32'(fq.tail);
      "CQ_STATUS": return {21'd0, prgr_full_m, cq.pin_status, cq.err_code, 2'd0, cq.err, cq.busy};
      "FQ_STATUS": return 32'(fq_status_m);
      "PQ_HEAD": return rw_q[offset] & 32'(size_mask(rw_q['h098]));
      "PQ_TAIL": return 32'(pq.tail);
      "PQ_STATUS": return {29'd0, pq.busy, pq_status_m};
      "IRQ_STATUS": return 32'(irq_status_m);
      "PWR_STATUS": return 32'(quiesced);
      "RESUME": return '0;
      default: begin
        if (regmap[index].access == ACC_RC) return count_m[(offset-'h100)/4];
        return rw_q[offset];
      end
    endcase
  endfunction

  function automatic logic model_error(input int unsigned offset, input logic write,
                                       input logic [3:0] strb);
    int index;
    index = find(offset);
    if (index < 0) return 1'b1;
    if (!write) return 1'b0;
    if (strb != 4'hF) return 1'b1;
    return regmap[index].access == ACC_RO;
  endfunction

  // one clock edge of the model: unit events and an APB write that completes at this edge
  task automatic model_edge(input logic write_now, input int unsigned offset,
                            input logic [31:0] data);
    logic [8:0] irq_clear;
    logic [1:0] fq_clear;
    logic [1:0] pq_clear;
    logic prgr_clear;
    logic [NUM_EVENTS-1:0] count_clear;
    int index;
    logic cq_open;
    logic fq_open;
    logic pq_open;
    logic [8:0] line_mask;

    irq_clear = '0;
    fq_clear = '0;
    pq_clear = '0;
    prgr_clear = 1'b0;
    count_clear = '0;
    index = find(offset);
    cq_open = !rw_q['h034][0] && !busy_in;
    fq_open = !rw_q['h054][0];
    pq_open = !rw_q['h0A4][0] && !pq_busy_in;

    line_mask = 9'h1FF;
    if (rw_q['h054][1]) line_mask[4:2] = 3'b000;
    if (rw_q['h0A4][1]) line_mask[7:5] = 3'b000;
    irq_m = |(irq_status_m & rw_q['h064][8:0] & line_mask);
    err_clear_m = 1'b0;
    resume_valid_m = 1'b0;

    if (write_now) begin
      case (regmap[index].name)
        "CTRL": begin
          if (data[1:0] != 2'd3) rw_q[offset][1:0] = data[1:0];
          if (data[5:4] != 2'd3) rw_q[offset][5:4] = data[5:4];
        end
        "CQ_BASE_LO", "CQ_BASE_HI": if (cq_open) rw_q[offset] = data & regmap[index].mask;
        "CQ_SIZE": if (cq_open && data[3:0] <= 12) rw_q[offset] = 32'(data[3:0]);
        "FQ_BASE_LO", "FQ_BASE_HI": if (fq_open) rw_q[offset] = data & regmap[index].mask;
        "FQ_SIZE": if (fq_open && data[3:0] <= 12) rw_q[offset] = 32'(data[3:0]);
        "CQ_TAIL": rw_q[offset] = data & 32'(size_mask(rw_q['h028]));
        "FQ_HEAD": rw_q[offset] = data & 32'(size_mask(rw_q['h048]));
        "PQ_BASE_LO", "PQ_BASE_HI": if (pq_open) rw_q[offset] = data & regmap[index].mask;
        "PQ_SIZE": if (pq_open && data[3:0] <= 12) rw_q[offset] = 32'(data[3:0]);
        "PQ_HEAD": rw_q[offset] = data & 32'(size_mask(rw_q['h098]));
        "CQ_STATUS": begin
          err_clear_m = data[1];
          prgr_clear  = data[10];
        end
        "FQ_STATUS": fq_clear = data[1:0];
        "PQ_STATUS": pq_clear = data[1:0];
        "IRQ_STATUS": irq_clear = data[8:0];
        "RESUME": begin
          resume_valid_m = 1'b1;
          resume_tag_m   = data[13:8];
          resume_retry_m = data[0];
        end
        default: begin
          if (regmap[index].access == ACC_RW) rw_q[offset] = data & regmap[index].mask;
          if (regmap[index].access == ACC_RC) count_clear[(offset-'h100)/4] = 1'b1;
        end
      endcase
    end

    // a lost stalled record terminates its owner as a RESUME with RETRY=0, after a register write
    if (fq.stall_drop) drops_m.push_back(fq.stall_drop_tag);
    if (!resume_valid_m && drops_m.size() != 0) begin
      resume_valid_m = 1'b1;
      resume_tag_m   = drops_m.pop_front();
      resume_retry_m = 1'b0;
    end

    irq_status_m = (irq_status_m & ~irq_clear) | irq_events | {1'b0, pq.msi_error, 2'b0,
                                                               fq.msi_error, 4'b0};
    fq_status_m = (fq_status_m & ~fq_clear) | {irq_events[4] || fq.msi_error, irq_events[3]};
    pq_status_m = (pq_status_m & ~pq_clear) | {irq_events[7] || pq.msi_error, irq_events[6]};
    prgr_full_m = (prgr_full_m && !prgr_clear) || irq_events[8];

    // one MSI each time the enabled fault-queue bits go from none to some while FQ_CTRL.MSI=1
    begin
      logic armed;
      armed = rw_q['h054][1] && |(irq_status_m & rw_q['h064][8:0] & 9'h01C);
      msi_blocked_m = fq.msi_error || (msi_blocked_m && msi_armed_m);
      msi_send_m = armed && !msi_armed_m && !msi_blocked_m;
      msi_armed_m = armed;
    end

    // the same rule for the page-request bits under PQ_CTRL.MSI
    begin
      logic armed;
      armed = rw_q['h0A4][1] && |(irq_status_m & rw_q['h064][8:0] & 9'h0E0);
      pq_msi_blocked_m = pq.msi_error || (pq_msi_blocked_m && pq_msi_armed_m);
      pq_msi_send_m = armed && !pq_msi_armed_m && !pq_msi_blocked_m;
      pq_msi_armed_m = armed;
    end

    for (int i = 0; i < NUM_EVENTS; i++) begin
      if (count_clear[i]) count_m[i] = '0;
      else if (events[i]) count_m[i] = count_m[i] + 1;
    end
  endtask

  // MSI requests and resume pulses seen by the directed tests
  int msi_pulses = 0;
  int pq_msi_pulses = 0;
  logic [6:0] resume_log[$];
  longint resume_cycles[$];
  longint cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && fq.msi_send) msi_pulses++;
    if (rst_n && pq.msi_send) pq_msi_pulses++;
    if (rst_n && cq.resume_valid) begin
      resume_log.push_back({cq.resume_retry, cq.resume_tag});
      resume_cycles.push_back(cycle);
    end
  end

  task automatic expect_msis(input string step, input int want);
    repeat (2) @(negedge clk);
    if (msi_pulses != want)
      fail($sformatf("fault MSI, %s: %0d requests, expected %0d", step, msi_pulses, want));
  endtask

  task automatic expect_pq_msis(input string step, input int want);
    repeat (2) @(negedge clk);
    if (pq_msi_pulses != want)
      fail($sformatf("page-request MSI, %s: %0d requests, expected %0d", step, pq_msi_pulses, want
           ));
  endtask

  // transfer currently completing, seen by the model at the next edge
  logic write_pending = 1'b0;
  int unsigned write_offset;
  logic [31:0] write_data;

  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
      in_reset_m <= 1'b1;
    end else begin
      model_edge(write_pending, write_offset, write_data);
      in_reset_m <= 1'b0;
    end
  end

  // output checks in the middle of every cycle
  always @(negedge clk) begin
    #1;
    if (rst_n && !in_reset_m) begin
      if (irq !== irq_m) fail($sformatf("irq_o %0b, model %0b", irq, irq_m));
      if (cq.err_clear !== err_clear_m) fail("err_clear pulse differs from the model");
      if (cq.resume_valid !== resume_valid_m) fail("resume_valid pulse differs from the model");
      if (resume_valid_m && (cq.resume_tag !== resume_tag_m || cq.resume_retry !== resume_retry_m))
        fail("resume tag or retry differs from the model");
      if (fq.msi_send !== msi_send_m)
        fail($sformatf("fq.msi_send %0b, model %0b", fq.msi_send, msi_send_m));
      if (cfg.cfg.dir_mode !== rw_q['h008][1:0]) fail("cfg.dir_mode differs");
      if (cfg.cfg.pf_dist !== rw_q['h008][5:4]) fail("cfg.pf_dist differs");
      if (cfg.cfg.ddt_ppn !== {rw_q['h014][15:0], rw_q['h010][31:12]}) fail("cfg.ddt_ppn differs");
      if (cfg.cfg.quiesce_invalidate !== rw_q['h080][0]) fail("cfg.quiesce_invalidate differs");
      if (cfg.cfg.idle_hyst !== rw_q['h080][15:8]) fail("cfg.idle_hyst differs");
      if (cq.base_ppn !== {rw_q['h024][15:0], rw_q['h020][31:12]}) fail("cq.base_ppn differs");
      if (cq.size_log2 !== rw_q['h028][3:0]) fail("cq.size_log2 differs");
      if (cq.tail !== 12'(model_read('h030))) fail("cq.tail differs");
      if (cq.enable !== rw_q['h034][0]) fail("cq.enable differs");
      if (fq.base_ppn !== {rw_q['h044][15:0], rw_q['h040][31:12]}) fail("fq.base_ppn differs");
      if (fq.size_log2 !== rw_q['h048][3:0]) fail("fq.size_log2 differs");
      if (fq.head !== 12'(model_read('h04C))) fail("fq.head differs");
      if (fq.enable !== rw_q['h054][0] || fq.msi_enable !== rw_q['h054][1])
        fail("fq enables differ");
      if (fq.msi_addr !== {rw_q['h06C][15:0], rw_q['h068][31:2], 2'b00})
        fail("fq.msi_addr differs");
      if (fq.msi_data !== rw_q['h070]) fail("fq.msi_data differs");
      if (pq.msi_send !== pq_msi_send_m)
        fail($sformatf("pq.msi_send %0b, model %0b", pq.msi_send, pq_msi_send_m));
      if (pq.base_ppn !== {rw_q['h094][15:0], rw_q['h090][31:12]}) fail("pq.base_ppn differs");
      if (pq.size_log2 !== rw_q['h098][3:0]) fail("pq.size_log2 differs");
      if (pq.head !== 12'(model_read('h09C))) fail("pq.head differs");
      if (pq.enable !== rw_q['h0A4][0] || pq.msi_enable !== rw_q['h0A4][1])
        fail("pq enables differ");
      if (pq.werr !== pq_status_m[1]) fail("pq.werr differs from PQ_STATUS.WERR");
      if (pq.msi_addr !== {rw_q['h0B0][15:0], rw_q['h0AC][31:2], 2'b00})
        fail("pq.msi_addr differs");
      if (pq.msi_data !== rw_q['h0B4]) fail("pq.msi_data differs");
    end
    if (in_reset_m && (apb.pready !== 1'b0 || apb.pslverr !== 1'b0 || irq !== 1'b0))
      fail("pready, pslverr or irq_o high in reset");
  end

  // APB transfers, driven at the falling edge and checked in the access phase
  task automatic apb_transfer(input int unsigned offset, input logic write, input logic [31:0] data,
                              input logic [3:0] strb, output logic [31:0] rdata,
                              output logic slverr);
    logic [31:0] expect_data;
    logic expect_err;

    @(negedge clk);
    apb.psel = 1'b1;
    apb.penable = 1'b0;
    apb.pwrite = write;
    apb.paddr = 12'(offset) | 12'($urandom_range(0, 3));
    apb.pwdata = data;
    apb.pstrb = strb;
    apb.pprot = 3'($urandom);
    @(negedge clk);
    apb.penable = 1'b1;
    #1;
    expect_err  = model_error(offset, write, strb);
    expect_data = (write || expect_err) ? '0 : model_read(offset);
    if (apb.pready !== 1'b1) fail($sformatf("no pready in the access phase at 0x%03x", offset));
    if (apb.pslverr !== expect_err)
      fail($sformatf(
           "pslverr %0b at 0x%03x (write %0b strb %h), model %0b",
           apb.pslverr,
           offset,
           write,
           strb,
           expect_err
           ));
    if (!write && apb.prdata !== expect_data)
      fail($sformatf("read 0x%03x gave %h, model %h", offset, apb.prdata, expect_data));
    rdata = apb.prdata;
    slverr = apb.pslverr;
    write_pending = write && !expect_err;
    write_offset = offset;
    write_data = data;
    @(posedge clk);
    #1;
    write_pending = 1'b0;
    @(negedge clk);
    apb.psel = 1'b0;
    apb.penable = 1'b0;
  endtask

  // a write whose access phase meets unit events in the same cycle
  task automatic write_with_events(input int unsigned offset, input logic [31:0] data,
                                   input logic [8:0] irq_in, input logic [NUM_EVENTS-1:0] perf_in,
                                   input logic drop_in = 1'b0, input logic [5:0] drop_tag_in = '0);
    @(negedge clk);
    apb.psel = 1'b1;
    apb.penable = 1'b0;
    apb.pwrite = 1'b1;
    apb.paddr = 12'(offset);
    apb.pwdata = data;
    apb.pstrb = 4'hF;
    @(negedge clk);
    apb.penable = 1'b1;
    irq_events = irq_in;
    events = perf_in;
    drop_directed = drop_in;
    drop_directed_tag = drop_tag_in;
    write_pending = 1'b1;
    write_offset = offset;
    write_data = data;
    @(posedge clk);
    #1;
    write_pending = 1'b0;
    @(negedge clk);
    apb.psel = 1'b0;
    apb.penable = 1'b0;
    irq_events = '0;
    events = '0;
    drop_directed = 1'b0;
  endtask

  // unit events for one cycle without a register access
  task automatic pulse_events(input logic [8:0] irq_in, input logic drop_in = 1'b0,
                              input logic [5:0] drop_tag_in = '0);
    @(negedge clk);
    irq_events = irq_in;
    drop_directed = drop_in;
    drop_directed_tag = drop_tag_in;
    @(negedge clk);
    irq_events = '0;
    drop_directed = 1'b0;
    repeat (2) @(negedge clk);
  endtask

  task automatic wr(input int unsigned offset, input logic [31:0] data);
    logic [31:0] rdata;
    logic slverr;
    apb_transfer(offset, 1'b1, data, 4'hF, rdata, slverr);
  endtask

  task automatic rd(input int unsigned offset, output logic [31:0] rdata);
    logic slverr;
    apb_transfer(offset, 1'b0, '0, 4'h0, rdata, slverr);
  endtask

  function automatic int unsigned random_offset();
    if ($urandom_range(0, 9) == 0) return 4 * $urandom_range(0, 1023);
    return regmap[$urandom_range(0, REGMAP_COUNT-1)].offset;
  endfunction

  task automatic random_traffic(input int unsigned ops);
    logic [31:0] rdata;
    logic slverr;
    int unsigned offset;
    logic [31:0] data;
    for (int n = 0; n < ops; n++) begin
      offset = random_offset();
      data   = $urandom;
      if ($urandom_range(0, 3) == 0) data[3:0] = 4'($urandom_range(10, 15));
      apb_transfer(offset, $urandom_range(0, 1), data, ($urandom_range(0, 7
                   ) == 0) ? 4'($urandom) : 4'hF, rdata, slverr);
    end
  endtask

  task automatic reset_cycles(input int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    logic [31:0] rdata;
    logic slverr;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // reset values of every register in the table
    for (int i = 0; i < REGMAP_COUNT; i++) begin
      rd(regmap[i].offset, rdata);
      if (regmap[i].access != ACC_WO && rdata !== regmap[i].reset)
        fail($sformatf("%s reset value %h, table %h", regmap[i].name, rdata, regmap[i].reset));
    end

    // every unmapped offset answers with an error, reads and writes
    for (int unsigned offset = 0; offset < 'h1000; offset += 4) begin
      if (find(offset) < 0) begin
        apb_transfer(offset, 1'b0, '0, 4'h0, rdata, slverr);
        apb_transfer(offset, 1'b1, 32'hFFFF_FFFF, 4'hF, rdata, slverr);
      end
    end

    // access types, one register at a time
    for (int i = 0; i < REGMAP_COUNT; i++) begin
      wr(regmap[i].offset, 32'hFFFF_FFFF);
      rd(regmap[i].offset, rdata);
      apb_transfer(regmap[i].offset, 1'b1, 32'h0, 4'h3, rdata, slverr);
      rd(regmap[i].offset, rdata);
      wr(regmap[i].offset, 32'h0);
      rd(regmap[i].offset, rdata);
    end

    // release 1.1 with page requests, whatever is written
    apb_transfer('h00C, 1'b1, 32'hFFFF_FFFF, 4'hF, rdata, slverr);
    if (slverr !== 1'b1) fail("write to VERSION completed without an error");
    apb_transfer('h00C, 1'b1, 32'h0, 4'hF, rdata, slverr);
    rd('h00C, rdata);
    if (rdata !== 32'h0000_0101)
      fail($sformatf("VERSION reads %h after writes, not 00000101", rdata));
    rd('h004, rdata);
    if (rdata[9] !== 1'b1) fail("CAP.PRI is not set");

    // reserved encodings and ring masking
    wr('h008, 32'h0000_0032);
    rd('h008, rdata);
    wr('h008, 32'h0000_0013);
    rd('h008, rdata);
    wr('h028, 32'd13);
    rd('h028, rdata);
    wr('h028, 32'd3);
    wr('h030, 32'hFFF);
    rd('h030, rdata);
    wr('h034, 32'h1);
    wr('h028, 32'd5);
    rd('h028, rdata);
    wr('h020, 32'hABCD_E000);
    rd('h020, rdata);
    wr('h034, 32'h0);
    wr('h048, 32'd2);
    wr('h04C, 32'h7);
    rd('h04C, rdata);

    // events in the cycle of their clearing write: status stays set, counter reads zero
    write_with_events('h060, 32'h1F, 5'h1F, '1);
    rd('h060, rdata);
    if (rdata[4:0] !== 5'h1F) fail("IRQ_STATUS event lost to a clearing write in the same cycle");
    write_with_events('h058, 32'h3, 5'h18, '1);
    rd('h058, rdata);
    if (rdata[1:0] !== 2'h3) fail("FQ_STATUS event lost to a clearing write in the same cycle");
    write_with_events('h120, 32'h0, 5'h0, '1);
    rd('h120, rdata);
    if (rdata !== 32'h0) fail("TLB_LOOKUP counted an event in the cycle of its clear");
    rd('h124, rdata);
    if (rdata !== 32'd3) fail("TLB_HIT does not hold three events");
    write_with_events('h060, 32'h1F, 5'h0, '0);
    write_with_events('h058, 32'h3, 5'h0, '0);

    // fault MSI: one request per rise of the enabled fault-queue bits
    wr('h064, 32'h1C);
    wr('h054, 32'h3);
    msi_pulses = 0;
    pulse_events(5'h04);
    expect_msis("first record", 1);
    pulse_events(5'h04);
    pulse_events(5'h08);
    expect_msis("bits already set", 1);
    wr('h060, 32'h04);
    expect_msis("FQ_OVF still set", 1);
    wr('h060, 32'h08);
    pulse_events(5'h10);
    expect_msis("write error after the bits were cleared", 2);
    pulse_events(5'h03);
    expect_msis("SYNC and CQ_ERR", 2);
    wr('h060, 32'h1F);
    wr('h064, 32'h04);
    pulse_events(5'h18);
    expect_msis("disabled bits", 2);
    pulse_events(5'h04);
    expect_msis("FAULT enabled", 3);
    write_with_events('h060, 32'h04, 5'h04, '0);
    expect_msis("event in the cycle of its clear", 3);
    wr('h060, 32'h1F);
    wr('h054, 32'h1);
    pulse_events(5'h04);
    expect_msis("FQ_CTRL.MSI=0", 3);
    if (irq !== 1'b1) fail("FAULT does not drive irq_o with FQ_CTRL.MSI=0");
    wr('h054, 32'h3);
    expect_msis("MSI enabled with FAULT set", 4);
    wr('h060, 32'h1F);

    // a failed fault MSI after software cleared the bits sends nothing until the next clear
    wr('h064, 32'h1C);
    @(negedge clk);
    msi_error = 1'b1;
    @(negedge clk);
    msi_error = 1'b0;
    repeat (2) @(negedge clk);
    expect_msis("MSI error after the bits were cleared", 4);
    pulse_events(5'h04);
    expect_msis("fault while the failed MSI blocks", 4);
    wr('h060, 32'h14);
    pulse_events(5'h04);
    expect_msis("fault after the clear that follows the failed MSI", 5);
    wr('h060, 32'h1F);
    wr('h054, 32'h0);
    wr('h064, 32'h0);

    // a lost stalled record becomes a RESUME with RETRY=0, held a cycle behind a register write
    resume_log.delete();
    resume_cycles.delete();
    pulse_events(5'h0, 1'b1, 6'h2A);
    write_with_events('h088, 32'h0000_1501, 5'h0, '0, 1'b1, 6'h33);
    wr('h088, 32'h0000_0700);
    repeat (2) @(negedge clk);
    if (resume_log.size() != 4 || resume_log[0] !== 7'h2A || resume_log[1] !== 7'h55 ||
        resume_log[2] !== 7'h33 || resume_log[3] !== 7'h07)
      fail($sformatf("resume requests %p, expected 2A, 55, 33, 07", resume_log));
    else if (resume_cycles[2] != resume_cycles[1] + 1)
      fail("held terminate request not sent in the cycle after the register write");

    // PQ_BASE and PQ_SIZE take writes only while EN=0 and BUSY=0
    wr('h098, 32'd4);
    wr('h0A4, 32'h1);
    wr('h090, 32'h1234_5000);
    wr('h098, 32'd6);
    rd('h090, rdata);
    if (rdata !== 32'h0) fail("PQ_BASE_LO written while PQ_CTRL.EN=1");
    rd('h098, rdata);
    if (rdata !== 32'd4) fail("PQ_SIZE written while PQ_CTRL.EN=1");
    wr('h0A4, 32'h0);
    pq_busy_in = 1'b1;
    wr('h094, 32'h0000_00AB);
    rd('h094, rdata);
    if (rdata !== 32'h0) fail("PQ_BASE_HI written while PQ_STATUS.BUSY=1");
    rd('h0A8, rdata);
    if (rdata !== 32'h4) fail($sformatf("PQ_STATUS reads %h with the unit busy, not 4", rdata));
    pq_busy_in = 1'b0;
    wr('h094, 32'h0000_00AB);
    rd('h094, rdata);
    if (rdata !== 32'hAB) fail("PQ_BASE_HI not written with the ring disabled and idle");
    wr('h098, 32'd13);
    rd('h098, rdata);
    if (rdata !== 32'd4) fail("PQ_SIZE took a value above 12");
    wr('h09C, 32'hFFF);
    rd('h09C, rdata);
    if (rdata !== 32'hF) fail($sformatf("PQ_HEAD reads %h in a ring of 16, not f", rdata));
    wr('h09C, 32'h0);
    wr('h094, 32'h0);
    wr('h098, 32'h0);

    // page-request status bits and PRGR_FULL keep an event that meets their clear
    write_with_events('h0A8, 32'h3, 9'h0C0, '0);
    rd('h0A8, rdata);
    if (rdata[1:0] !== 2'h3) fail("PQ_STATUS event lost to a clearing write in the same cycle");
    write_with_events('h038, 32'h400, 9'h100, '0);
    rd('h038, rdata);
    if (rdata[10] !== 1'b1) fail("CQ_STATUS.PRGR_FULL lost to a clearing write in the same cycle");
    write_with_events('h060, 32'h1E0, 9'h1E0, '0);
    rd('h060, rdata);
    if (rdata[8:5] !== 4'hF) fail("page-request IRQ_STATUS bits lost to a clearing write");
    wr('h0A8, 32'h3);
    wr('h038, 32'h400);
    wr('h060, 32'h1FF);
    rd('h0A8, rdata);
    if (rdata !== 32'h0) fail("PQ_STATUS not cleared by writing ones");
    rd('h038, rdata);
    if (rdata[10] !== 1'b0) fail("CQ_STATUS.PRGR_FULL not cleared by writing one");

    // page-request counters
    wr('h13C, 32'h0);
    wr('h140, 32'h0);
    write_with_events('h13C, 32'h0, 9'h0, NUM_EVENTS'(2'b11) << 15);
    rd('h13C, rdata);
    if (rdata !== 32'h0) fail("PRQ_RECORD counted an event in the cycle of its clear");
    rd('h140, rdata);
    if (rdata !== 32'd1) fail("PRQ_AUTO does not hold one event");
    write_with_events('h060, 32'h0, 9'h0, NUM_EVENTS'(2'b01) << 15);
    rd('h13C, rdata);
    if (rdata !== 32'd1) fail("PRQ_RECORD does not hold one event");

    // page-request MSI on each rise of the enabled bits 5 to 7, PRGR_FULL stays on irq_o
    wr('h064, 32'h1E0);
    wr('h0A4, 32'h2);
    pq_msi_pulses = 0;
    pulse_events(9'h020);
    expect_pq_msis("first record", 1);
    if (irq !== 1'b0) fail("PRQ drives irq_o with PQ_CTRL.MSI=1");
    pulse_events(9'h040);
    expect_pq_msis("bits already set", 1);
    wr('h060, 32'h020);
    expect_pq_msis("PQ_OVF still set", 1);
    wr('h060, 32'h040);
    pulse_events(9'h080);
    expect_pq_msis("write error after the bits were cleared", 2);
    pulse_events(9'h100);
    expect_pq_msis("PRGR_FULL", 2);
    if (irq !== 1'b1) fail("PRGR_FULL does not drive irq_o with PQ_CTRL.MSI=1");
    wr('h064, 32'h1E4);
    pulse_events(9'h004);
    expect_pq_msis("fault-queue record", 2);
    wr('h060, 32'h1FF);
    wr('h064, 32'h1E0);

    // a failed page-request MSI blocks the next one until the enabled bits are cleared
    @(negedge clk);
    pq_msi_error = 1'b1;
    @(negedge clk);
    pq_msi_error = 1'b0;
    repeat (2) @(negedge clk);
    rd('h0A8, rdata);
    if (rdata[1] !== 1'b1) fail("failed page-request MSI does not set PQ_STATUS.WERR");
    expect_pq_msis("MSI error after the bits were cleared", 2);
    pulse_events(9'h020);
    expect_pq_msis("record while the failed MSI blocks", 2);
    wr('h060, 32'h0A0);
    pulse_events(9'h020);
    expect_pq_msis("record after the clear that follows the failed MSI", 3);
    if (msi_pulses != 5) fail("page-request events sent a fault MSI");
    wr('h060, 32'h1FF);
    wr('h0A8, 32'h3);
    wr('h0A4, 32'h0);
    wr('h064, 32'h0);

    // sticky status, interrupt line and counters under random unit events
    wr('h064, 32'h1FF);
    random_events = 1'b1;
    random_traffic(RANDOM_OPS);

    // reset in the middle of an access and of unit events; the write must not land
    @(negedge clk);
    apb.psel = 1'b1;
    apb.penable = 1'b0;
    apb.pwrite = 1'b1;
    apb.paddr = 12'h080;
    apb.pwdata = 32'h0;
    apb.pstrb = 4'hF;
    rst_n = 1'b0;
    @(negedge clk);
    apb.penable = 1'b1;
    repeat (4) begin
      #1;
      if (apb.pready !== 1'b0) fail("pready high during reset");
      @(negedge clk);
    end
    apb.psel = 1'b0;
    apb.penable = 1'b0;
    rst_n = 1'b1;
    random_events = 1'b0;
    repeat (2) @(negedge clk);
    for (int i = 0; i < REGMAP_COUNT; i++) begin
      rd(regmap[i].offset, rdata);
    end
    random_events = 1'b1;
    random_traffic(RANDOM_OPS / 2);
    random_events = 1'b0;

    repeat (4) @(negedge clk);
    if (errors == 0) $display("PASS");
    else begin
      $display("FAIL %0d errors", errors);
      $error("unit test failed");
    end
    $finish;
  end

endmodule
