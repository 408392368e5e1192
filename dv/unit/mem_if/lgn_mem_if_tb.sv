module lgn_mem_if_tb;

  import lgn_pkg::*;

  localparam int unsigned SLOTS = 8;
  localparam int unsigned READS_EACH = 300;
  localparam int unsigned WRITES_EACH = 120;
  localparam int unsigned RESET_CYCLE = 1500;
  localparam int unsigned TIMEOUT_CYCLES = 100000;

  localparam logic [PA_W-1:0] READ_BASE = 48'h0000_1000_0000;
  localparam logic [PA_W-1:0] CMDQ_WRITE_BASE = 48'h0000_2000_0000;
  localparam logic [PA_W-1:0] FLTQ_WRITE_BASE = 48'h0000_2800_0000;
  localparam logic [PA_W-1:0] PRQ_WRITE_BASE = 48'h0000_2C00_0000;
  localparam logic [PA_W-1:0] PTE_BASE = 48'h0000_3000_0000;
  localparam int unsigned ERROR_BIT = 20;
  localparam logic [PAGE_W-1:0] PAGE_END_PTE = 12'hff8;

  typedef logic [MEM_DATA_W-1:0] word_t;
  typedef logic [PA_W-4:0] dword_addr_t;

  typedef struct {
    logic [PA_W-1:0] addr;
    int unsigned     len;
    logic [2:0]      size;
    logic [1:0]      burst;
    logic [5:0]      atop;
  } axi_addr_t;

  typedef struct {
    word_t                data;
    logic                 err;
    logic                 last;
    logic [MEM_TAG_W-1:0] tag;
  } beat_t;

  typedef struct {
    logic [MEM_ID_W-1:0] id;
    logic [PA_W-1:0]     addr;
    int unsigned         len;
    logic                atomic;
    word_t               atomic_data;
    logic                err;
    longint unsigned     due;
  } slave_read_t;

  typedef struct {
    logic [MEM_ID_W-1:0] id;
    logic                err;
    longint unsigned     due;
  } slave_write_t;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  longint unsigned cycle = 0;
  int unsigned failures = 0;

  always #5 clk_i = ~clk_i;

  always @(posedge clk_i) cycle <= cycle + 1;

  // design under test
  lgn_mem_rd_if ptw_rd ();
  lgn_mem_rd_if ctx_rd ();
  lgn_mem_rd_if cmdq_rd ();
  lgn_mem_wr_if ptw_wr ();
  lgn_mem_wr_if cmdq_wr ();
  lgn_mem_wr_if fltq_wr ();
  lgn_mem_wr_if prq_wr ();
  lgn_axi_if #(
      .ADDR_W(PA_W),
      .DATA_W(MEM_DATA_W),
      .ID_W  (MEM_ID_W),
      .USER_W(1)
  ) mem ();
  logic busy;

  lgn_mem_if dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .ptw_rd (ptw_rd),
      .ctx_rd (ctx_rd),
      .cmdq_rd(cmdq_rd),
      .ptw_wr (ptw_wr),
      .cmdq_wr(cmdq_wr),
      .fltq_wr(fltq_wr),
      .prq_wr (prq_wr),
      .mem    (mem),
      .busy_o (busy)
  );

  function automatic void fail(string message);
    $display("FAIL %0t %s", $time, message);
    failures++;
  endfunction

  // memory model
  word_t memory[dword_addr_t];

  function automatic word_t initial_word(logic [PA_W-1:0] addr);
    return {addr[31:3], 3'b101, ~addr[31:3], 3'b000} ^ 64'h5a5a_0000_0000_0000;
  endfunction

  function automatic word_t read_word(logic [PA_W-1:0] addr);
    dword_addr_t key = addr[PA_W-1:3];
    return memory.exists(key) ? memory[key] : initial_word({addr[PA_W-1:3], 3'b0});
  endfunction

  function automatic void write_word(logic [PA_W-1:0] addr, word_t data, logic [7:0] strb);
    automatic word_t value = read_word(addr);
    for (int b = 0; b < 8; b++) begin
      if (strb[b]) value[b*8+:8] = data[b*8+:8];
    end
    memory[addr[PA_W-1:3]] = value;
  endfunction

  function automatic logic is_error(logic [PA_W-1:0] addr);
    return addr[ERROR_BIT];
  endfunction

  function automatic logic chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  // expected walker-port addresses, one queue for each ID
  axi_addr_t expected_ar[16][$];
  axi_addr_t expected_aw[16][$];

  // expected responses, one queue for each walk slot and requester
  localparam int unsigned CTX_RD = SLOTS;
  localparam int unsigned CMDQ_RD = SLOTS + 1;
  localparam int unsigned PTW_WR = SLOTS + 2;
  localparam int unsigned CMDQ_WR = SLOTS + 3;
  localparam int unsigned FLTQ_WR = SLOTS + 4;
  localparam int unsigned PRQ_WR = SLOTS + 5;
  localparam int unsigned RESPONDERS = SLOTS + 6;
  beat_t expected_rsp[RESPONDERS][$];
  logic ptw_atomic_checks_data;

  // written doublewords and their expected values
  word_t expected_memory[dword_addr_t];
  bit uncertain[dword_addr_t];

  // walk slots and their page-table shadows
  bit slot_busy[SLOTS];
  word_t pte_shadow[dword_addr_t];

  int unsigned ptw_reads_done = 0;
  int unsigned ctx_reads_done = 0;
  int unsigned cmdq_reads_done = 0;
  int unsigned ptw_writes_done = 0;
  int unsigned cmdq_writes_done = 0;
  int unsigned fltq_writes_done = 0;
  int unsigned prq_writes_done = 0;
  int unsigned ptw_reads_issued = 0;
  int unsigned ctx_reads_issued = 0;
  int unsigned cmdq_reads_issued = 0;
  int unsigned ptw_writes_issued = 0;
  int unsigned cmdq_writes_issued = 0;
  int unsigned fltq_writes_issued = 0;
  int unsigned prq_writes_issued = 0;
  int unsigned atomic_failures_seen = 0;
  int unsigned page_end_atomics = 0;
  int unsigned errors_seen = 0;
  logic [PA_W-1:0] write_next[3] = '{CMDQ_WRITE_BASE, FLTQ_WRITE_BASE, PRQ_WRITE_BASE};
  bit traffic_on = 1'b1;

  function automatic logic [PA_W-1:0] random_read_addr(int unsigned beats);
    logic [PA_W-1:0] addr;
    int unsigned offset;
    offset = $urandom_range(512 - beats) * 8;
    addr   = READ_BASE + {$urandom_range(255), 12'h000} + offset;
    if (chance(10)) addr[ERROR_BIT] = 1'b1;
    return addr;
  endfunction

  function automatic void expect_read(int unsigned responder, logic [PA_W-1:0] addr,
                                      input int unsigned beats, input logic [MEM_TAG_W-1:0] tag);
    for (int unsigned beat = 0; beat < beats; beat++) begin
      beat_t expected;
      expected.data = read_word(addr + 8 * beat);
      expected.err  = is_error(addr);
      expected.last = (beat == beats - 1);
      expected.tag  = tag;
      expected_rsp[responder].push_back(expected);
    end
  endfunction

  function automatic void check_beat(string name, int unsigned responder, input word_t data,
                                     input logic err, input logic last,
                                     input logic [MEM_TAG_W-1:0] tag, input logic check_data);
    beat_t expected;
    if (expected_rsp[responder].size() == 0) begin
      fail($sformatf("%s: response with nothing outstanding (tag %0d)", name, tag));
      return;
    end
    expected = expected_rsp[responder].pop_front();
    if (err !== expected.err || last !== expected.last || tag !== expected.tag ||
        (check_data && !expected.err && data !== expected.data)) begin
      fail($sformatf(
           "%s: got data %h err %b last %b tag %0d, expected %h %b %b %0d",
           name,
           data,
           err,
           last,
           tag,
           expected.data,
           expected.err,
           expected.last,
           expected.tag
           ));
    end
    if (err) errors_seen++;
  endfunction

  // read requesters
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      ptw_rd.req_valid <= 1'b0;
      if (ptw_rd.req_ready) fail("ptw_rd accepted a request in reset");
    end else begin
      if (ptw_rd.req_valid && ptw_rd.req_ready) begin
        axi_addr_t ar;
        ar.addr  = ptw_rd.req_addr;
        ar.len   = ptw_rd.req_beats;
        ar.size  = 3'b011;
        ar.burst = AXI_BURST_INCR;
        ar.atop  = '0;
        expected_ar[ptw_rd.req_tag].push_back(ar);
        expect_read(int'(ptw_rd.req_tag), ptw_rd.req_addr, ptw_rd.req_beats + 1, ptw_rd.req_tag);
        ptw_reads_issued++;
      end
      if (!ptw_rd.req_valid || ptw_rd.req_ready) begin
        automatic int unsigned slot = $urandom_range(SLOTS - 1);
        ptw_rd.req_valid <= 1'b0;
        if (traffic_on && ptw_reads_issued + ptw_rd.req_valid < READS_EACH && !slot_busy[slot] &&
            chance(
                40
            )) begin
          automatic int unsigned beats = chance(80) ? 1 : $urandom_range(1, MEM_RD_BEATS);
          slot_busy[slot] = 1'b1;
          ptw_rd.req_valid <= 1'b1;
          ptw_rd.req_tag   <= MEM_TAG_W'(slot);
          ptw_rd.req_beats <= MEM_RD_BEAT_W'(beats - 1);
          ptw_rd.req_addr  <= random_read_addr(beats);
        end
      end
    end
  end

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      ctx_rd.req_valid <= 1'b0;
      if (ctx_rd.req_ready) fail("ctx_rd accepted a request in reset");
    end else begin
      if (ctx_rd.req_valid && ctx_rd.req_ready) begin
        axi_addr_t ar;
        ar.addr  = ctx_rd.req_addr;
        ar.len   = ctx_rd.req_beats;
        ar.size  = 3'b011;
        ar.burst = AXI_BURST_INCR;
        ar.atop  = '0;
        expected_ar[MEM_ID_CTX].push_back(ar);
        expect_read(CTX_RD, ctx_rd.req_addr, ctx_rd.req_beats + 1, ctx_rd.req_tag);
        ctx_reads_issued++;
      end
      if (!ctx_rd.req_valid || ctx_rd.req_ready) begin
        ctx_rd.req_valid <= 1'b0;
        if (traffic_on && ctx_reads_issued + ctx_rd.req_valid < READS_EACH && chance(30)) begin
          automatic int unsigned beats = $urandom_range(1, MEM_RD_BEATS);
          ctx_rd.req_valid <= 1'b1;
          ctx_rd.req_tag   <= MEM_TAG_W'($urandom);
          ctx_rd.req_beats <= MEM_RD_BEAT_W'(beats - 1);
          ctx_rd.req_addr  <= random_read_addr(beats);
        end
      end
    end
  end

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      cmdq_rd.req_valid <= 1'b0;
      if (cmdq_rd.req_ready) fail("cmdq_rd accepted a request in reset");
    end else begin
      if (cmdq_rd.req_valid && cmdq_rd.req_ready) begin
        axi_addr_t ar;
        ar.addr  = cmdq_rd.req_addr;
        ar.len   = cmdq_rd.req_beats;
        ar.size  = 3'b011;
        ar.burst = AXI_BURST_INCR;
        ar.atop  = '0;
        expected_ar[MEM_ID_CMDQ].push_back(ar);
        expect_read(CMDQ_RD, cmdq_rd.req_addr, cmdq_rd.req_beats + 1, cmdq_rd.req_tag);
        cmdq_reads_issued++;
      end
      if (!cmdq_rd.req_valid || cmdq_rd.req_ready) begin
        cmdq_rd.req_valid <= 1'b0;
        if (traffic_on && cmdq_reads_issued + cmdq_rd.req_valid < READS_EACH && chance(30)) begin
          cmdq_rd.req_valid <= 1'b1;
          cmdq_rd.req_tag   <= MEM_TAG_W'($urandom);
          cmdq_rd.req_beats <= MEM_RD_BEAT_W'(1);
          cmdq_rd.req_addr  <= random_read_addr(2);
        end
      end
    end
  end

  // read responses
  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (ptw_rd.rsp_valid) begin
        check_beat("ptw_rd", int'(ptw_rd.rsp_tag), ptw_rd.rsp_data, ptw_rd.rsp_err, ptw_rd.rsp_last,
                   ptw_rd.rsp_tag, 1'b1);
        if (ptw_rd.rsp_last) begin
          slot_busy[ptw_rd.rsp_tag] = 1'b0;
          ptw_reads_done++;
        end
      end
      if (ctx_rd.rsp_valid) begin
        check_beat("ctx_rd", CTX_RD, ctx_rd.rsp_data, ctx_rd.rsp_err, ctx_rd.rsp_last,
                   ctx_rd.rsp_tag, 1'b1);
        if (ctx_rd.rsp_last) ctx_reads_done++;
      end
      if (cmdq_rd.rsp_valid) begin
        check_beat("cmdq_rd", CMDQ_RD, cmdq_rd.rsp_data, cmdq_rd.rsp_err, cmdq_rd.rsp_last,
                   cmdq_rd.rsp_tag, 1'b1);
        if (cmdq_rd.rsp_last) cmdq_reads_done++;
      end
    end
  end

  // walker atomics, one at a time
  bit ptw_write_waiting = 1'b0;
  logic [PA_W-1:0] ptw_write_addr;
  word_t ptw_write_compare;
  word_t ptw_write_swap;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      ptw_wr.req_valid <= 1'b0;
      if (ptw_wr.req_ready) fail("ptw_wr accepted a request in reset");
    end else begin
      if (ptw_wr.req_valid && ptw_wr.req_ready) begin
        axi_addr_t aw;
        beat_t expected;
        word_t original;
        aw.addr  = ptw_wr.req_addr;
        aw.len   = 1;
        aw.size  = 3'b011;
        aw.burst = ptw_wr.req_addr[3] ? 2'b10 : AXI_BURST_INCR;
        aw.atop  = ATOP_COMPARE;
        expected_aw[ptw_wr.req_tag].push_back(aw);
        if (ptw_wr.req_addr[PAGE_W-1:0] == PAGE_END_PTE) page_end_atomics++;
        original = pte_shadow.exists(ptw_wr.req_addr[PA_W-1:3]) ?
            pte_shadow[ptw_wr.req_addr[PA_W-1:3]] : initial_word(ptw_wr.req_addr);
        expected.data = original;
        expected.err = is_error(ptw_wr.req_addr);
        expected.last = 1'b1;
        expected.tag = ptw_wr.req_tag;
        expected_rsp[PTW_WR].push_back(expected);
        if (!expected.err && original == ptw_write_compare) begin
          pte_shadow[ptw_wr.req_addr[PA_W-1:3]] = ptw_write_swap;
        end else if (!expected.err) begin
          atomic_failures_seen++;
        end
        ptw_write_waiting = 1'b1;
        ptw_writes_issued++;
      end
      if (!ptw_wr.req_valid || ptw_wr.req_ready) begin
        automatic int unsigned slot = $urandom_range(SLOTS - 1);
        ptw_wr.req_valid <= 1'b0;
        if (traffic_on && !ptw_write_waiting && ptw_writes_issued < WRITES_EACH &&
            !slot_busy[slot] && chance(
                20
            )) begin
          logic [PA_W-1:0] addr;
          word_t current;
          logic [MEM_WR_BEATS-1:0][MEM_DATA_W-1:0] data;
          // the last entry of a table wraps its swap beat back to the entry below
          if (page_end_atomics == 0 || chance(10)) begin
            addr = PTE_BASE + PAGE_END_PTE;
          end else begin
            addr = PTE_BASE + slot * 'h100 + $urandom_range(3) * 8;
          end
          if (chance(10)) addr[ERROR_BIT] = 1'b1;
          current = pte_shadow.exists(addr[PA_W-1:3]) ? pte_shadow[addr[PA_W-1:3]] :
              initial_word(addr);
          ptw_write_compare = chance(75) ? current : current ^ 64'h1;
          ptw_write_swap = current | 64'hc0 | {$urandom, 32'h0};
          slot_busy[slot] = 1'b1;
          ptw_wr.req_valid  <= 1'b1;
          ptw_wr.req_atomic <= 1'b1;
          ptw_wr.req_tag    <= MEM_TAG_W'(slot);
          ptw_wr.req_addr   <= addr;
          ptw_wr.req_beats  <= MEM_WR_BEAT_W'(1);
          data = '0;
          data[0] = ptw_write_compare;
          data[1] = ptw_write_swap;
          ptw_wr.req_data <= data;
          ptw_wr.req_strb <= {MEM_WR_BEATS{8'hff}};
        end
      end
      if (ptw_wr.rsp_valid) begin
        check_beat("ptw_wr", PTW_WR, ptw_wr.rsp_data, ptw_wr.rsp_err, 1'b1, ptw_wr.rsp_tag, 1'b1);
        slot_busy[ptw_wr.rsp_tag] = 1'b0;
        ptw_write_waiting = 1'b0;
        ptw_writes_done++;
      end
    end
  end

  // queue writes: records of 1 to 4 doublewords and MSIs
  function automatic void accept_queue_write(
      logic [MEM_ID_W-1:0] id, logic [PA_W-1:0] addr, int unsigned beats, logic [MEM_TAG_W-1:0] tag,
      logic [MEM_WR_BEATS-1:0][MEM_DATA_W-1:0] data, logic [MEM_WR_BEATS-1:0][MEM_STRB_W-1:0] strb,
      int unsigned responder);
    axi_addr_t aw;
    beat_t expected;
    logic msi;
    msi = (beats == 1) && (strb[0] == 8'h0f || strb[0] == 8'hf0);
    aw.addr = addr;
    aw.len = beats - 1;
    aw.size = msi ? 3'b010 : 3'b011;
    aw.burst = AXI_BURST_INCR;
    aw.atop = '0;
    expected_aw[id].push_back(aw);
    expected.data = '0;
    expected.err  = is_error(addr);
    expected.last = 1'b1;
    expected.tag  = tag;
    expected_rsp[responder].push_back(expected);
    for (int unsigned beat = 0; beat < beats; beat++) begin
      automatic logic [PA_W-1:0] beat_addr = addr + 8 * beat;
      word_t value;
      value = expected_memory.exists(beat_addr[PA_W-1:3]) ? expected_memory[beat_addr[PA_W-1:3]] :
          initial_word(beat_addr);
      for (int b = 0; b < 8; b++) begin
        if (strb[beat][b]) value[b*8+:8] = data[beat][b*8+:8];
      end
      if (!is_error(addr)) expected_memory[beat_addr[PA_W-1:3]] = value;
    end
  endfunction

  function automatic void next_queue_write(int unsigned queue_index, logic [PA_W-1:0] base_addr,
                                           output logic [PA_W-1:0] addr,
                                           output logic [MEM_WR_BEAT_W-1:0] beats_minus_one,
                                           output logic [MEM_WR_BEATS-1:0][MEM_DATA_W-1:0] data,
                                           output logic [MEM_WR_BEATS-1:0][MEM_STRB_W-1:0] strb);
    int unsigned beats;
    data = '0;
    strb = '0;
    if (chance(25)) begin
      beats = 1;
      addr = write_next[queue_index] + ($urandom_range(1) * 4);
      data[0] = {2{$urandom}};
      strb[0] = addr[2] ? 8'hf0 : 8'h0f;
    end else begin
      beats = $urandom_range(1, MEM_WR_BEATS);
      addr  = write_next[queue_index];
      for (int unsigned beat = 0; beat < beats; beat++) begin
        data[beat] = {$urandom, $urandom};
        strb[beat] = 8'hff;
      end
    end
    if (chance(10)) addr[ERROR_BIT] = 1'b1;
    write_next[queue_index] = write_next[queue_index] + 'h40;
    if (write_next[queue_index] - base_addr >= 'h10_0000) write_next[queue_index] = base_addr;
    beats_minus_one = MEM_WR_BEAT_W'(beats - 1);
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      cmdq_wr.req_valid <= 1'b0;
      if (cmdq_wr.req_ready) fail("cmdq_wr accepted a request in reset");
    end else begin
      if (cmdq_wr.req_valid && cmdq_wr.req_ready) begin
        accept_queue_write(MEM_ID_CMDQ, cmdq_wr.req_addr, cmdq_wr.req_beats + 1, cmdq_wr.req_tag,
                           cmdq_wr.req_data, cmdq_wr.req_strb, CMDQ_WR);
        cmdq_writes_issued++;
      end
      if (!cmdq_wr.req_valid || cmdq_wr.req_ready) begin
        cmdq_wr.req_valid <= 1'b0;
        if (traffic_on && cmdq_writes_issued + cmdq_wr.req_valid < WRITES_EACH &&
            expected_rsp[CMDQ_WR].size() < 3 && chance(
                15
            )) begin
          logic [PA_W-1:0] addr;
          logic [MEM_WR_BEAT_W-1:0] beats;
          logic [MEM_WR_BEATS-1:0][MEM_DATA_W-1:0] data;
          logic [MEM_WR_BEATS-1:0][MEM_STRB_W-1:0] strb;
          next_queue_write(0, CMDQ_WRITE_BASE, addr, beats, data, strb);
          cmdq_wr.req_valid  <= 1'b1;
          cmdq_wr.req_atomic <= 1'b0;
          cmdq_wr.req_tag    <= MEM_TAG_W'($urandom);
          cmdq_wr.req_addr   <= addr;
          cmdq_wr.req_beats  <= beats;
          cmdq_wr.req_data   <= data;
          cmdq_wr.req_strb   <= strb;
        end
      end
      if (cmdq_wr.rsp_valid) begin
        check_beat("cmdq_wr", CMDQ_WR, '0, cmdq_wr.rsp_err, 1'b1, cmdq_wr.rsp_tag, 1'b0);
        cmdq_writes_done++;
      end
    end
  end

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      fltq_wr.req_valid <= 1'b0;
      if (fltq_wr.req_ready) fail("fltq_wr accepted a request in reset");
    end else begin
      if (fltq_wr.req_valid && fltq_wr.req_ready) begin
        accept_queue_write(MEM_ID_FLTQ, fltq_wr.req_addr, fltq_wr.req_beats + 1, fltq_wr.req_tag,
                           fltq_wr.req_data, fltq_wr.req_strb, FLTQ_WR);
        fltq_writes_issued++;
      end
      if (!fltq_wr.req_valid || fltq_wr.req_ready) begin
        fltq_wr.req_valid <= 1'b0;
        if (traffic_on && fltq_writes_issued + fltq_wr.req_valid < WRITES_EACH &&
            expected_rsp[FLTQ_WR].size() < 3 && chance(
                15
            )) begin
          logic [PA_W-1:0] addr;
          logic [MEM_WR_BEAT_W-1:0] beats;
          logic [MEM_WR_BEATS-1:0][MEM_DATA_W-1:0] data;
          logic [MEM_WR_BEATS-1:0][MEM_STRB_W-1:0] strb;
          next_queue_write(1, FLTQ_WRITE_BASE, addr, beats, data, strb);
          fltq_wr.req_valid  <= 1'b1;
          fltq_wr.req_atomic <= 1'b0;
          fltq_wr.req_tag    <= MEM_TAG_W'($urandom);
          fltq_wr.req_addr   <= addr;
          fltq_wr.req_beats  <= beats;
          fltq_wr.req_data   <= data;
          fltq_wr.req_strb   <= strb;
        end
      end
      if (fltq_wr.rsp_valid) begin
        check_beat("fltq_wr", FLTQ_WR, '0, fltq_wr.rsp_err, 1'b1, fltq_wr.rsp_tag, 1'b0);
        fltq_writes_done++;
      end
    end
  end

  // page-request writer, the same mix of records and MSIs
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      prq_wr.req_valid <= 1'b0;
      if (prq_wr.req_ready) fail("prq_wr accepted a request in reset");
    end else begin
      if (prq_wr.req_valid && prq_wr.req_ready) begin
        accept_queue_write(MEM_ID_PRQ, prq_wr.req_addr, prq_wr.req_beats + 1, prq_wr.req_tag,
                           prq_wr.req_data, prq_wr.req_strb, PRQ_WR);
        prq_writes_issued++;
      end
      if (!prq_wr.req_valid || prq_wr.req_ready) begin
        prq_wr.req_valid <= 1'b0;
        if (traffic_on && prq_writes_issued + prq_wr.req_valid < WRITES_EACH &&
            expected_rsp[PRQ_WR].size() < 3 && chance(
                15
            )) begin
          logic [PA_W-1:0] addr;
          logic [MEM_WR_BEAT_W-1:0] beats;
          logic [MEM_WR_BEATS-1:0][MEM_DATA_W-1:0] data;
          logic [MEM_WR_BEATS-1:0][MEM_STRB_W-1:0] strb;
          next_queue_write(1, PRQ_WRITE_BASE, addr, beats, data, strb);
          prq_wr.req_valid  <= 1'b1;
          prq_wr.req_atomic <= 1'b0;
          prq_wr.req_tag    <= MEM_TAG_W'($urandom);
          prq_wr.req_addr   <= addr;
          prq_wr.req_beats  <= beats;
          prq_wr.req_data   <= data;
          prq_wr.req_strb   <= strb;
        end
      end
      if (prq_wr.rsp_valid) begin
        check_beat("prq_wr", PRQ_WR, '0, prq_wr.rsp_err, 1'b1, prq_wr.rsp_tag, 1'b0);
        prq_writes_done++;
      end
    end
  end

  // memory slave with random latency and backpressure, in order within an ID
  slave_read_t pending_reads[$];
  slave_write_t pending_writes[$];
  axi_addr_t write_addresses[$];
  logic [MEM_ID_W-1:0] write_ids[$];
  word_t write_data[$];
  logic [7:0] write_strobes[$];
  logic write_lasts[$];
  bit r_busy = 1'b0;
  slave_read_t r_current;
  int unsigned r_beat;

  function automatic void check_address(string channel, logic [MEM_ID_W-1:0] id, axi_addr_t seen,
                                        logic [3:0] cache, logic [2:0] prot);
    axi_addr_t expected;
    if ((channel == "AR" ? expected_ar[id].size() : expected_aw[id].size()) == 0) begin
      fail($sformatf("%s with id %0d that no request asked for", channel, id));
      return;
    end
    expected = (channel == "AR") ? expected_ar[id].pop_front() : expected_aw[id].pop_front();
    if (seen.addr !== expected.addr || seen.len !== expected.len || seen.size !== expected.size ||
        seen.burst !== expected.burst || seen.atop !== expected.atop) begin
      fail($sformatf(
           "%s id %0d: addr %h len %0d size %0d burst %0d atop %h, expected %h %0d %0d %0d %h",
           channel,
           id,
           seen.addr,
           seen.len,
           seen.size,
           seen.burst,
           seen.atop,
           expected.addr,
           expected.len,
           expected.size,
           expected.burst,
           expected.atop
           ));
    end
    if (cache !== 4'b0010 || prot !== 3'b011) begin
      fail($sformatf("%s id %0d: cache %b prot %b", channel, id, cache, prot));
    end
  endfunction

  function automatic int pick_due_read();
    int candidates[$];
    for (int i = 0; i < pending_reads.size(); i++) begin
      automatic bit first_of_id = 1'b1;
      for (int j = 0; j < i; j++) begin
        if (pending_reads[j].id == pending_reads[i].id) first_of_id = 1'b0;
      end
      if (first_of_id && pending_reads[i].due <= cycle) candidates.push_back(i);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  function automatic int pick_due_write();
    int candidates[$];
    for (int i = 0; i < pending_writes.size(); i++) begin
      automatic bit first_of_id = 1'b1;
      for (int j = 0; j < i; j++) begin
        if (pending_writes[j].id == pending_writes[i].id) first_of_id = 1'b0;
      end
      if (first_of_id && pending_writes[i].due <= cycle) candidates.push_back(i);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  // a write whose address and data have all arrived takes effect
  function automatic void complete_writes();
    while (write_addresses.size() > 0 && write_data.size() > write_addresses[0].len) begin
      automatic axi_addr_t aw = write_addresses.pop_front();
      automatic logic [MEM_ID_W-1:0] id = write_ids.pop_front();
      word_t beats[$];
      logic [7:0] strobes[$];
      slave_write_t response;
      for (int unsigned beat = 0; beat <= aw.len; beat++) begin
        automatic logic last = write_lasts.pop_front();
        beats.push_back(write_data.pop_front());
        strobes.push_back(write_strobes.pop_front());
        if (last !== (beat == aw.len))
          fail($sformatf("WLAST wrong on beat %0d of id %0d", beat, id));
      end
      response.id  = id;
      response.err = is_error(aw.addr);
      response.due = cycle + $urandom_range(1, 12);
      if (aw.atop == ATOP_COMPARE) begin
        slave_read_t atomic_read;
        automatic word_t original = read_word(aw.addr);
        if (aw.len != 1 || aw.size != 3'b011 || strobes[0] != 8'hff || strobes[1] != 8'hff) begin
          fail($sformatf("malformed AtomicCompare at %h", aw.addr));
        end
        if (!response.err && original == beats[0]) write_word(aw.addr, beats[1], 8'hff);
        atomic_read.id = id;
        atomic_read.addr = aw.addr;
        atomic_read.len = 0;
        atomic_read.atomic = 1'b1;
        atomic_read.atomic_data = original;
        atomic_read.err = response.err;
        atomic_read.due = cycle + $urandom_range(1, 12);
        pending_reads.push_back(atomic_read);
      end else if (!response.err) begin
        for (int unsigned beat = 0; beat <= aw.len; beat++) begin
          write_word(aw.addr + 8 * beat, beats[beat], strobes[beat]);
        end
      end
      pending_writes.push_back(response);
    end
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      mem.ar_ready <= 1'b0;
      mem.aw_ready <= 1'b0;
      mem.w_ready  <= 1'b0;
      mem.r_valid  <= 1'b0;
      mem.b_valid  <= 1'b0;
      r_busy = 1'b0;
      foreach (write_addresses[i]) begin
        for (int unsigned beat = 0; beat <= write_addresses[i].len; beat++) begin
          automatic logic [PA_W-1:0] addr = write_addresses[i].addr + 8 * beat;
          uncertain[addr[PA_W-1:3]] = 1'b1;
        end
      end
      pending_reads.delete();
      pending_writes.delete();
      write_addresses.delete();
      write_ids.delete();
      write_data.delete();
      write_strobes.delete();
      write_lasts.delete();
    end else begin
      if (mem.ar_valid && mem.ar_ready) begin
        axi_addr_t   seen;
        slave_read_t read;
        seen.addr  = mem.ar_addr;
        seen.len   = mem.ar_len;
        seen.size  = mem.ar_size;
        seen.burst = mem.ar_burst;
        seen.atop  = '0;
        check_address("AR", mem.ar_id, seen, mem.ar_cache, mem.ar_prot);
        read.id = mem.ar_id;
        read.addr = mem.ar_addr;
        read.len = mem.ar_len;
        read.atomic = 1'b0;
        read.atomic_data = '0;
        read.err = is_error(mem.ar_addr);
        read.due = cycle + $urandom_range(1, 20);
        pending_reads.push_back(read);
      end
      if (mem.aw_valid && mem.aw_ready) begin
        axi_addr_t seen;
        seen.addr  = mem.aw_addr;
        seen.len   = mem.aw_len;
        seen.size  = mem.aw_size;
        seen.burst = mem.aw_burst;
        seen.atop  = mem.aw_atop;
        check_address("AW", mem.aw_id, seen, mem.aw_cache, mem.aw_prot);
        write_addresses.push_back(seen);
        write_ids.push_back(mem.aw_id);
      end
      if (mem.w_valid && mem.w_ready) begin
        write_data.push_back(mem.w_data);
        write_strobes.push_back(mem.w_strb);
        write_lasts.push_back(mem.w_last);
      end
      complete_writes();

      mem.ar_ready <= chance(70);
      mem.aw_ready <= chance(60);
      mem.w_ready  <= chance(70);

      // read data, one burst at a time
      if (mem.r_valid && mem.r_ready) begin
        r_beat++;
        if (r_beat > r_current.len) r_busy = 1'b0;
      end
      if (!mem.r_valid || mem.r_ready) begin
        mem.r_valid <= 1'b0;
        if (!r_busy) begin
          automatic int index = pick_due_read();
          if (index >= 0) begin
            r_current = pending_reads[index];
            pending_reads.delete(index);
            r_busy = 1'b1;
            r_beat = 0;
          end
        end
        if (r_busy && chance(75)) begin
          mem.r_valid <= 1'b1;
          mem.r_id <= r_current.id;
          mem.r_data <= r_current.atomic ? r_current.atomic_data : read_word(
              r_current.addr + 8 * r_beat
          );
          mem.r_resp <= r_current.err ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
          mem.r_last <= (r_beat == r_current.len);
        end
      end

      // write responses
      if (!mem.b_valid || mem.b_ready) begin
        automatic int index = pick_due_write();
        mem.b_valid <= 1'b0;
        if (index >= 0 && chance(75)) begin
          mem.b_valid <= 1'b1;
          mem.b_id    <= pending_writes[index].id;
          mem.b_resp  <= pending_writes[index].err ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
          pending_writes.delete(index);
        end
      end
    end
  end

  // stimulus, reset in mid-traffic and end checks
  function automatic void forget_outstanding();
    for (int id = 0; id < 16; id++) begin
      for (int i = 0; i < expected_aw[id].size(); i++) begin
        for (int unsigned beat = 0; beat <= expected_aw[id][i].len; beat++) begin
          automatic logic [PA_W-1:0] addr = expected_aw[id][i].addr + 8 * beat;
          uncertain[addr[PA_W-1:3]] = 1'b1;
        end
      end
      expected_ar[id].delete();
      expected_aw[id].delete();
    end
    for (int responder = 0; responder < RESPONDERS; responder++) begin
      expected_rsp[responder].delete();
    end
    for (int slot = 0; slot < SLOTS; slot++) slot_busy[slot] = 1'b0;
    ptw_write_waiting = 1'b0;
    // page-table entries take the memory's word again, whatever the lost atomic did
    pte_shadow.delete();
    foreach (memory[key]) pte_shadow[key] = memory[key];
  endfunction

  function automatic int unsigned outstanding();
    automatic int unsigned count = 0;
    for (int responder = 0; responder < RESPONDERS; responder++) begin
      count += expected_rsp[responder].size();
    end
    return count;
  endfunction

  initial begin
    automatic int unsigned checked_words = 0;
    repeat (5) @(posedge clk_i);
    rst_ni <= 1'b1;

    // reset in mid-traffic, then traffic again from the first cycle after it
    repeat (RESET_CYCLE) @(posedge clk_i);
    if (outstanding() == 0) fail("no traffic in flight when reset is asserted");
    rst_ni <= 1'b0;
    repeat (4) @(posedge clk_i);
    if (busy) fail("busy in reset");
    forget_outstanding();
    rst_ni <= 1'b1;

    fork
      begin
        while (ptw_reads_issued < READS_EACH || ctx_reads_issued < READS_EACH ||
               cmdq_reads_issued < READS_EACH || ptw_writes_issued < WRITES_EACH ||
               cmdq_writes_issued < WRITES_EACH || fltq_writes_issued < WRITES_EACH ||
               prq_writes_issued < WRITES_EACH) begin
          @(posedge clk_i);
        end
        traffic_on = 1'b0;
        repeat (10) @(posedge clk_i);
        while (outstanding() != 0) @(posedge clk_i);
        repeat (5) @(posedge clk_i);
      end
      begin
        repeat (TIMEOUT_CYCLES) @(posedge clk_i);
        fail($sformatf("time-out with %0d responses outstanding", outstanding()));
      end
    join_any
    disable fork;

    if (busy) fail("busy after every response returned");
    foreach (expected_memory[key]) begin
      if (!uncertain.exists(key)) begin
        automatic word_t seen = memory.exists(key) ? memory[key] : initial_word({key, 3'b0});
        if (seen !== expected_memory[key]) begin
          fail($sformatf(
               "memory at %h holds %h, expected %h", {key, 3'b0}, seen, expected_memory[key]));
        end
        checked_words++;
      end
    end
    if (atomic_failures_seen == 0 || errors_seen == 0) begin
      fail("the run made no failed compare or no error response");
    end
    if (page_end_atomics == 0) fail("no AtomicCompare at the last entry of a page");

    $display(
        "reads %0d/%0d/%0d, atomics %0d (%0d compares failed, %0d at a page end), writes %0d/%0d/%0d, errors %0d, words checked %0d",
        ptw_reads_done, ctx_reads_done, cmdq_reads_done, ptw_writes_done, atomic_failures_seen,
        page_end_atomics,
        cmdq_writes_done, fltq_writes_done, prq_writes_done, errors_seen, checked_words);
    if (failures == 0) $display("PASS lgn_mem_if_tb");
    else $display("FAIL lgn_mem_if_tb with %0d failures", failures);
    $finish;
  end

endmodule
