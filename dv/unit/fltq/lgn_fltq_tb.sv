module lgn_fltq_tb;

  import lgn_pkg::*;


  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  lgn_fq_csr_if csr ();
  lgn_fault_if fault ();
  lgn_mem_wr_if mem ();
  lgn_perf_if perf ();
  logic busy;

  lgn_fltq dut (
      .clk_i (clk),
      .rst_ni(rst_n),
      .csr   (csr),
      .fault (fault),
      .mem_wr(mem),
      .perf  (perf),
      .busy_o(busy)
  );

  int errors = 0;
  int records_written = 0;
  int records_dropped = 0;
  int overflows = 0;
  int msis = 0;
  int msis_behind_record = 0;
  int stalled_dropped = 0;

  function automatic void fail(input string msg);
    errors++;
    if (errors <= 30) $display("FAIL t=%0t %s", $time, msg);
  endfunction

  // knobs of the current phase
  int   offer_pct = 30;
  int   ready_pct = 70;
  int   error_pct = 0;
  int   consume_pct = 20;
  int   latency_max = 8;
  int   msi_pct = 0;
  logic software_on = 1'b0;
  logic head_clear = 1'b0;

  // record layout, from the fault-record format
  typedef logic [3:0][63:0] record_words_t;

  function automatic record_words_t layout(input fault_rec_t rec);
    record_words_t words;
    words = '0;
    words[0][7:0] = rec.cause;
    words[0][8] = rec.access.write;
    words[0][9] = rec.access.exec;
    words[0][10] = rec.access.priv;
    words[0][11] = rec.s1_table;
    words[0][12] = rec.stalled;
    words[0][13] = rec.pide;
    words[0][21:16] = rec.stalled ? rec.stall_tag : 6'd0;
    words[0][39:24] = rec.did;
    words[0][59:40] = rec.pid;
    words[1] = {rec.iova_page, 12'd0};
    words[2] = (rec.cause == CAUSE_GUEST_PAGE_FAULT) ? {14'd0, rec.gpa_page, 12'd0} : '0;
    return words;
  endfunction

  function automatic fault_rec_t random_record();
    fault_rec_t rec;
    fault_cause_e causes[9] = '{
        CAUSE_DDT_INVALID,
        CAUSE_CTX_INVALID,
        CAUSE_CTX_MISCONFIG,
        CAUSE_PT_INVALID,
        CAUSE_DIR_ACCESS,
        CAUSE_FAULT_ALL,
        CAUSE_S1_PAGE_FAULT,
        CAUSE_GUEST_PAGE_FAULT,
        CAUSE_ACCESS_FAULT
    };
    rec.cause = causes[$urandom_range(0, 8)];
    rec.access = 3'($urandom);
    rec.s1_table = $urandom_range(0, 1);
    rec.stalled = $urandom_range(0, 1);
    rec.pide = $urandom_range(0, 1);
    rec.stall_tag = 6'($urandom);
    rec.did = 16'($urandom);
    rec.pid = 20'($urandom);
    rec.iova_page = {20'($urandom), 32'($urandom)};
    rec.gpa_page = {6'($urandom), 32'($urandom)};
    return rec;
  endfunction

  // memory: requests taken with random ready, answered in order after a random delay
  typedef struct {
    logic is_msi;
    logic err;
    int unsigned due;
    logic [PA_W-1:0] addr;
    record_words_t data;
  } pending_t;

  pending_t pending[$];
  logic response_kind;
  logic [63:0] memory[logic [PA_W-1:0]];
  int unsigned cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  always @(negedge clk) begin
    mem.req_ready <= rst_n && ($urandom_range(0, 99) < ready_pct);
    mem.rsp_valid <= 1'b0;
    mem.rsp_err   <= 1'b0;
    if (rst_n && pending.size() > 0 && pending[0].due <= cycle && $urandom_range(0, 1)) begin
      mem.rsp_valid <= 1'b1;
      mem.rsp_err   <= pending[0].err;
      if (!pending[0].err) begin
        for (int i = 0; i < 4; i++) begin
          if (!pending[0].is_msi) memory[pending[0].addr+8*i] = pending[0].data[i];
        end
      end
      response_kind <= pending[0].is_msi;
      void'(pending.pop_front());
    end
  end

  // fault offers from the router side
  always @(negedge clk) begin
    fault.valid <= rst_n && fault.room && ($urandom_range(0, 99) < offer_pct);
    fault.rec   <= random_record();
  end

  // reference model, updated at every rising edge from what the interfaces show
  fault_rec_t expect_records[$];
  fault_rec_t committed[$];
  logic [QUEUE_IDX_W-1:0] tail_m;
  logic [QUEUE_IDX_W-1:0] head_sw;
  logic enable_prev;
  int free_prev;
  int msi_owed;
  int records_ahead;

  function automatic logic [QUEUE_IDX_W-1:0] ring_mask();
    return ~(12'hFFF << csr.size_log2);
  endfunction

  function automatic int free_count(input logic [QUEUE_IDX_W-1:0] tail,
                                    input logic [QUEUE_IDX_W-1:0] head, input int reserved);
    int ring_free;
    int free;
    ring_free = int'(ring_mask()) - int'((tail - head) & ring_mask());
    free = ring_free - reserved;
    return (free < 0) ? 0 : free;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      expect_records.delete();
      committed.delete();
      tail_m = '0;
      enable_prev = 1'b0;
      free_prev = 0;
      msi_owed = 0;
      records_ahead = 0;
    end else begin
      logic expect_accept;
      logic enabled;
      enabled = csr.enable && enable_prev;

      // reservation answered in the cycle of the offer
      expect_accept = fault.valid && enabled && (free_prev > 0);
      if (fault.accept !== expect_accept)
        fail($sformatf("accept %0b, model %0b (free %0d)", fault.accept, expect_accept, free_prev));
      if (csr.overflow !== (fault.valid && enabled && free_prev == 0))
        fail($sformatf("overflow %0b with free %0d", csr.overflow, free_prev));
      if (fault.valid && !csr.enable && (fault.accept || csr.overflow))
        fail("record accepted or overflow counted while disabled");
      if (csr.tail !== tail_m) fail($sformatf("FQ_TAIL %0d, model %0d", csr.tail, tail_m));
      if (fault.accept) begin
        if (int'((tail_m - csr.head) & ring_mask()) + expect_records.size() + 1 > int'(ring_mask()))
          fail("slot granted although the ring cannot hold the record");
        expect_records.push_back(fault.rec);
      end
      if (csr.overflow) overflows++;

      // the register block asks for one MSI per pulse
      if (csr.msi_send) begin
        msi_owed++;
        records_ahead = 0;
      end

      // write requests, an MSI is the only one-beat write
      if (mem.req_valid && mem.req_ready) begin
        pending_t item;
        item.err  = ($urandom_range(0, 99) < error_pct);
        item.due  = cycle + $urandom_range(0, latency_max);
        item.addr = mem.req_addr;
        item.data = mem.req_data;
        if (mem.req_beats == '0) begin
          item.is_msi = 1'b1;
          msis++;
          if (msi_owed == 0) fail("MSI write without a request from the register block");
          else msi_owed--;
          if (records_ahead > 0) msis_behind_record++;
          if (mem.req_addr !== csr.msi_addr || mem.req_beats !== '0 ||
              mem.req_data[0] !== {csr.msi_data, csr.msi_data} ||
              mem.req_strb[0] !== (csr.msi_addr[2] ? 8'hF0 : 8'h0F))
            fail($sformatf(
                 "MSI write wrong: addr %h data %h strb %h",
                 mem.req_addr,
                 mem.req_data[0],
                 mem.req_strb[0]
                 ));
        end else begin
          item.is_msi = 1'b0;
          if (msi_owed > 0) begin
            records_ahead++;
            if (records_ahead > 1) fail("a second record written ahead of a requested MSI");
          end
          if (expect_records.size() == 0) begin
            fail("record write with no record accepted");
          end else if (mem.req_addr !== ({csr.base_ppn, 12'd0} + 48'(tail_m) * 32) ||
                       mem.req_beats !== 2'd3 || mem.req_strb !== '1 ||
                       mem.req_data !== layout(
                  expect_records[0]
              )) begin
            fail($sformatf(
                 "record write wrong: addr %h tail %0d data %h, expected %h",
                 mem.req_addr,
                 tail_m,
                 mem.req_data,
                 layout(
                     expect_records[0]
                 )
                 ));
          end
        end
        if (mem.req_atomic !== 1'b0) fail("record or MSI write marked atomic");
        pending.push_back(item);
      end

      // write responses, a lost stalled record terminates its owner
      if (csr.stall_drop && !(mem.rsp_valid && !response_kind && mem.rsp_err))
        fail("stalled owner terminated without a record write error");
      if (mem.rsp_valid && !response_kind) begin
        if (mem.rsp_err) begin
          if (!csr.write_error || csr.record_written) fail("record write error not reported");
          if (csr.stall_drop !== expect_records[0].stalled)
            fail($sformatf(
                 "stall_drop %0b for a lost record with STALLED=%0b",
                 csr.stall_drop,
                 expect_records[0].stalled
                 ));
          else if (expect_records[0].stalled && csr.stall_drop_tag !== expect_records[0].stall_tag)
            fail($sformatf(
                 "stall_drop_tag %h, record tag %h", csr.stall_drop_tag, expect_records[0].stall_tag
                 ));
          if (expect_records[0].stalled) stalled_dropped++;
          records_dropped++;
        end else begin
          if (!csr.record_written || !perf.fault_record || csr.write_error)
            fail("record write completion not reported");
          tail_m = (tail_m + 1'b1) & ring_mask();
          committed.push_back(expect_records[0]);
          records_written++;
        end
        void'(expect_records.pop_front());
      end else if (mem.rsp_valid && response_kind) begin
        if (csr.msi_error !== mem.rsp_err || csr.write_error || csr.record_written)
          fail("MSI response reported wrongly");
      end else if (csr.record_written || csr.write_error || csr.msi_error || perf.fault_record) begin
        fail("completion pulse without a response");
      end

      if (csr.enable && !enable_prev) tail_m = '0;
      enable_prev = csr.enable;
      free_prev   = csr.enable ? free_count(tail_m, csr.head, expect_records.size()) : 0;
    end
  end

  // register-block MSI pulses, at most one owed at a time
  always @(negedge clk) begin
    csr.msi_send <= rst_n && csr.msi_enable && (msi_owed == 0) && ($urandom_range(0, 99) < msi_pct);
  end

  // software consumer: checks the record at the head and moves it on
  always @(negedge clk) begin
    if (!rst_n || head_clear) begin
      head_sw <= '0;
    end else if (software_on && csr.enable && enable_prev && head_sw != tail_m && $urandom_range(
            0, 99
        ) < consume_pct) begin
      if (committed.size() == 0) begin
        fail($sformatf(
             "software sees a record that was never written (head %0d tail %0d)", head_sw, tail_m));
      end else begin
        for (int i = 0; i < 4; i++) begin
          logic [PA_W-1:0] addr;
          addr = {csr.base_ppn, 12'd0} + 48'(head_sw) * 32 + 8 * i;
          if (!memory.exists(addr) || memory[addr] !== layout(committed[0]) [i])
            fail($sformatf("record %0d word %0d in memory differs", head_sw, i));
        end
        void'(committed.pop_front());
      end
      head_sw <= (head_sw + 1'b1) & ring_mask();
    end
  end

  assign csr.head = head_sw;

  task automatic configure(input int size, input logic msi, input logic [47:0] base);
    @(negedge clk);
    csr.enable = 1'b0;
    head_clear = 1'b1;
    @(negedge clk);
    head_clear = 1'b0;
    committed.delete();
    csr.size_log2  = 4'(size);
    csr.base_ppn   = base[47:12];
    csr.msi_enable = msi;
    csr.msi_addr   = {16'($urandom), 30'($urandom), 2'b00};
    csr.msi_data   = $urandom;
    repeat (2) @(negedge clk);
    csr.enable = 1'b1;
  endtask

  task automatic drain();
    offer_pct   = 0;
    msi_pct     = 0;
    software_on = 1'b1;
    consume_pct = 100;
    repeat (400) @(negedge clk);
    if (expect_records.size() != 0 || pending.size() != 0) fail("records left after the drain");
    if (msi_owed != 0) fail("requested MSI never sent");
    if (busy) fail("busy with nothing to do");
  endtask

  initial begin
    csr.enable = 1'b0;
    csr.size_log2 = '0;
    csr.base_ppn = '0;
    csr.msi_enable = 1'b0;
    csr.msi_addr = '0;
    csr.msi_data = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // a size-0 ring holds nothing: every record overflows
    configure(0, 1'b0, 48'h0000_1234_5000);
    software_on = 1'b1;
    repeat (200) @(negedge clk);
    if (records_written != 0) fail("record written to a ring of one entry");

    // small rings that fill, no software for a while
    configure(2, 1'b0, 48'h0000_8000_0000);
    software_on = 1'b0;
    offer_pct   = 50;
    repeat (300) @(negedge clk);
    software_on = 1'b1;
    consume_pct = 10;
    repeat (1500) @(negedge clk);
    drain();

    // random traffic with backpressure, errors and MSI, several sizes
    for (int phase = 0; phase < 12; phase++) begin
      configure($urandom_range(1, 5), $urandom_range(0, 1), {4'd0, 32'($urandom), 12'd0});
      offer_pct   = $urandom_range(5, 60);
      ready_pct   = $urandom_range(20, 100);
      error_pct   = (phase % 3 == 0) ? 20 : 0;
      consume_pct = $urandom_range(5, 60);
      latency_max = $urandom_range(0, 30);
      msi_pct     = $urandom_range(2, 15);
      software_on = 1'b1;
      repeat (1500) @(negedge clk);
      drain();
    end

    // disable with records in flight, then enable again: tail restarts at zero
    configure(3, 1'b1, 48'h0000_4000_0000);
    offer_pct = 40;
    error_pct = 0;
    msi_pct   = 5;
    repeat (200) @(negedge clk);
    csr.enable = 1'b0;
    offer_pct  = 0;
    repeat (200) @(negedge clk);
    software_on = 1'b0;
    head_clear  = 1'b1;
    @(negedge clk);
    head_clear = 1'b0;
    committed.delete();
    csr.enable  = 1'b1;
    offer_pct   = 30;
    software_on = 1'b1;
    repeat (1000) @(negedge clk);
    drain();

    // reset in the middle of traffic
    configure(4, 1'b1, 48'h0000_2000_0000);
    offer_pct   = 50;
    consume_pct = 30;
    msi_pct     = 5;
    repeat (500) @(negedge clk);
    rst_n = 1'b0;
    pending.delete();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    csr.enable = 1'b0;
    committed.delete();
    repeat (3) @(negedge clk);
    csr.enable = 1'b1;
    repeat (1500) @(negedge clk);
    drain();

    if (records_written < 100 || overflows < 20 || msis < 20 || records_dropped < 5 ||
        msis_behind_record < 3 || stalled_dropped < 3)
      fail($sformatf(
           "too little traffic: %0d written, %0d overflows, %0d MSIs (%0d behind a record), %0d dropped (%0d stalled)",
           records_written,
           overflows,
           msis,
           msis_behind_record,
           records_dropped,
           stalled_dropped
           ));
    $display(
        "fltq: %0d records written, %0d dropped on error (%0d stalled), %0d overflows, %0d MSIs (%0d behind a record)",
        records_written, records_dropped, stalled_dropped, overflows, msis, msis_behind_record);
    if (errors == 0) $display("PASS");
    else begin
      $display("FAIL %0d errors", errors);
      $error("unit test failed");
    end
    $finish;
  end

endmodule
