// test sequences of lgn_ptw_tb

logic [15:0] next_vmid = 16'h10;
longint unsigned data_next = 64'h4000_0000;  // system page numbers of data pages
localparam longint unsigned GUEST_DATA_BASE = 64'h800_0000;  // guest page of the data region
longint unsigned guest_data_base = GUEST_DATA_BASE;

function automatic longint unsigned alloc_data(int level);
  longint unsigned align;
  longint unsigned page;
  align = 64'h1 << (9 * level);
  page = (data_next + align - 1) / align * align;
  data_next = page + align;
  return page;
endfunction

function automatic ctx_t new_ctx(ctx_mode_e mode, bit s1_fmt, bit s2_fmt, bit ade);
  next_vmid++;
  return make_ctx(mode, s1_fmt, s2_fmt, ade, next_vmid, next_vmid ^ 16'h5a5a);
endfunction

// map one page at both stages; returns the guest or system page the request reaches
function automatic void map_page(ctx_t ctx, longint unsigned vpn, int s1_level, int s2_level,
                                 longint unsigned s1_flags = LEAF_RW | PTE_X,
                                 longint unsigned s2_flags = LEAF_RW | PTE_X);
  longint unsigned out_page;
  longint unsigned gpa;
  if (ctx.mode == MODE_S2) begin
    s2_map(ctx, vpn, alloc_data(s2_level), s2_level, s2_flags);
    return;
  end
  if (ctx.mode == MODE_S1) begin
    s1_map(ctx, vpn, alloc_data(s1_level), s1_level, s1_flags);
    return;
  end
  out_page = guest_data_base + ((vpn >> 18) << 18) + ((vpn & 64'h3ffff) & ~low_mask(s1_level));
  s1_map(ctx, vpn, out_page, s1_level, s1_flags);
  gpa = out_page | (vpn & low_mask(s1_level));
  s2_map(ctx, gpa, alloc_data(s2_level), s2_level, s2_flags);
endfunction

task automatic one_walk(ctx_t ctx, longint unsigned vpn, bit write = 0, bit exec = 0, bit priv = 0,
                        bit prefetch = 0);
  send(make_request(ctx, vpn, write, exec, priv, prefetch));
  drain();
endtask

typedef struct {
  ctx_mode_e mode;
  bit s1_fmt;
  bit s2_fmt;
  int cold;
  int warm;
} mode_case_t;

// every mode and format, uncached and with the walk cache warm
task automatic test_modes();
  mode_case_t cases[8] = '{
      '{MODE_S1, 0, 0, 3, 1},
      '{MODE_S1, 1, 0, 4, 1},
      '{MODE_S2, 0, 0, 3, 1},
      '{MODE_S2, 0, 1, 4, 1},
      '{MODE_NESTED, 0, 0, 15, 2},
      '{MODE_NESTED, 1, 0, 19, 2},
      '{MODE_NESTED, 0, 1, 19, 2},
      '{MODE_NESTED, 1, 1, 24, 2}
  };
  guest_stride = 64'h1 << 27;
  foreach (cases[i]) begin
    ctx_t ctx;
    longint unsigned vpn;
    ctx = new_ctx(cases[i].mode, cases[i].s1_fmt, cases[i].s2_fmt, 0);
    vpn = 64'h12345 + (i << 20);
    guest_data_base = cases[i].s2_fmt ? (64'h5 << 27) : GUEST_DATA_BASE;
    map_page(ctx, vpn, 0, 0);
    map_page(ctx, vpn + 1, 0, 0);
    clear_counts();
    one_walk(ctx, vpn);
    expect_reads($sformatf("mode %0d/%0d/%0d cold", cases[i].mode, cases[i].s1_fmt, cases[i].s2_fmt
                 ), cases[i].cold);
    if (walk_starts != 1) fail($sformatf("case %0d: %0d walks started", i, walk_starts));
    clear_counts();
    one_walk(ctx, vpn + 1, 1);
    expect_reads($sformatf("mode %0d/%0d/%0d warm", cases[i].mode, cases[i].s1_fmt, cases[i].s2_fmt
                 ), cases[i].warm);
  end
  guest_stride = 1;
  guest_data_base = GUEST_DATA_BASE;
  check_fills();
endtask

// leaves at every level of both stages
task automatic test_superpages();
  for (int s1_fmt = 0; s1_fmt < 2; s1_fmt++) begin
    for (int s2_fmt = 0; s2_fmt < 2; s2_fmt++) begin
      for (int s1_level = 0; s1_level < 3; s1_level++) begin
        for (int s2_level = 0; s2_level < 3; s2_level++) begin
          ctx_t ctx;
          longint unsigned vpn;
          ctx = new_ctx(MODE_NESTED, s1_fmt, s2_fmt, 0);
          vpn = (64'h5 << 18) + $urandom_range(64'h3ffff);
          map_page(ctx, vpn, s1_level, s2_level);
          send(make_request(ctx, vpn, 0, 0, 0));
        end
        begin
          ctx_t ctx;
          longint unsigned vpn;
          ctx = new_ctx(s2_fmt ? MODE_S2 : MODE_S1, s1_fmt, s2_fmt, 0);
          vpn = (64'h9 << 18) + $urandom_range(64'h3ffff);
          map_page(ctx, vpn, s1_level, s1_level);
          send(make_request(ctx, vpn, 1, 0, 0));
          send(make_request(ctx, vpn ^ 1, 0, 0, 0));
        end
      end
    end
  end
  begin
    ctx_t ctx;
    longint unsigned vpn;
    ctx = new_ctx(MODE_S1, 1, 0, 0);
    vpn = (64'h3 << 27) + $urandom_range(64'h7ffffff);
    s1_map(ctx, vpn, 64'h2 << 27, 3, LEAF_RW);
    send(make_request(ctx, vpn, 0, 0, 0));
    ctx = new_ctx(MODE_S2, 0, 1, 0);
    vpn = (64'h1 << 27) + $urandom_range(64'h7ffffff);
    s2_map(ctx, vpn, 64'h3 << 27, 3, LEAF_RW);
    send(make_request(ctx, vpn, 0, 0, 0));
  end
  drain();
  check_fills();
endtask

// one page per fault condition
task automatic test_faults();
  ctx_t s1;
  ctx_t s2;
  ctx_t nested;
  ctx_t nested39;
  longint unsigned vpn;
  longint unsigned flags[$];
  s1 = new_ctx(MODE_S1, 0, 0, 0);
  s1.sum = 1;
  flags = '{
      LEAF_RW & ~PTE_V,
      LEAF_RW | (64'h1 << 60),
      LEAF_RW | (64'h1 << 54),
      (LEAF_RW & ~PTE_R),
      PTE_V | PTE_X | PTE_U | PTE_A,
      LEAF_RW & ~PTE_U,
      LEAF_RW & ~PTE_A,
      LEAF_RW & ~PTE_D,
      PTE_V | PTE_R | PTE_U | PTE_A | PTE_D
  };
  foreach (flags[i]) begin
    vpn = (64'h40 + i) << 18;
    map_page(s1, vpn, 0, 0, flags[i]);
    send(make_request(s1, vpn, 0, 0, 0));
    send(make_request(s1, vpn, 1, 0, 0));
    send(make_request(s1, vpn, 0, 1, 0));
    send(make_request(s1, vpn, 0, 0, 1));
    send(make_request(s1, vpn, 0, 1, 1));
  end

  // non-leaf faults: A, D or U set, and a pointer at level 0
  vpn = 64'h60 << 18;
  map_page(s1, vpn, 0, 0);
  memory.poke(s1_entry_addr(s1, vpn, 1), memory.peek(s1_entry_addr(s1, vpn, 1)) | PTE_A);
  send(make_request(s1, vpn, 0, 0, 0));
  vpn = 64'h61 << 18;
  map_page(s1, vpn, 0, 0);
  memory.poke(s1_entry_addr(s1, vpn, 2), memory.peek(s1_entry_addr(s1, vpn, 2)) | PTE_U);
  send(make_request(s1, vpn, 0, 0, 0));
  vpn = 64'h62 << 18;
  s1_map(s1, vpn, alloc_data(0), 0, PTE_V);
  send(make_request(s1, vpn, 0, 0, 0));

  // misaligned superpage and a physical page beyond 48 bits
  vpn = 64'h63 << 18;
  s1_map(s1, vpn, alloc_data(1) + 1, 1, LEAF_RW);
  send(make_request(s1, vpn, 0, 0, 0));
  vpn = 64'h64 << 18;
  s1_map(s1, vpn, 64'h1 << 37, 0, LEAF_RW);
  send(make_request(s1, vpn, 0, 0, 0));

  // error response on a table read
  vpn = 64'h65 << 18;
  map_page(s1, vpn, 0, 0);
  memory.error_pages[s1_entry_addr(s1, vpn, 0)>>12] = 1;
  send(make_request(s1, vpn, 0, 0, 0));

  // stage 2 alone: U clear, guest page beyond the format
  s2  = new_ctx(MODE_S2, 0, 0, 0);
  vpn = 64'h7 << 18;
  map_page(s2, vpn, 0, 0, 0, LEAF_RW & ~PTE_U);
  send(make_request(s2, vpn, 0, 0, 0));
  send(make_request(s2, 64'h1 << 30, 0, 0, 0));
  vpn = 64'h8 << 18;
  map_page(s2, vpn, 0, 1, 0, LEAF_RW & ~PTE_W);
  send(make_request(s2, vpn, 1, 0, 0));

  // stage 2 alone: misaligned 2 MiB leaf
  vpn = 64'h9 << 18;
  s2_map(s2, vpn, alloc_data(1) + 1, 1, LEAF_RW);
  send(make_request(s2, vpn, 0, 0, 0));

  // nested: table page, final guest page, out of range
  nested = new_ctx(MODE_NESTED, 1, 1, 0);
  vpn = 64'h11 << 18;
  map_page(nested, vpn, 0, 0);
  send(make_request(nested, vpn + 1, 0, 0, 0));
  vpn = 64'h12 << 18;
  map_page(nested, vpn, 0, 0);
  begin
    longint unsigned table_gpa;
    longint unsigned pte;
    pte = memory.peek(s1_entry_addr(nested, vpn, 1));
    table_gpa = (pte >> 10) & PPN_FIELD;
    s2_map(nested, table_gpa, guest_to_system[{nested.vmid, table_gpa[43:0]}], 0,
           LEAF_RW & ~PTE_R & ~PTE_W);
  end
  send(make_request(nested, vpn, 0, 0, 0));
  vpn = 64'h13 << 18;
  map_page(nested, vpn, 0, 0);
  memory.poke(s1_entry_addr(nested, vpn, 1), (memory.peek(s1_entry_addr(nested, vpn, 1)
              ) & 64'h3ff) | (64'h1 << 48));
  send(make_request(nested, vpn, 0, 0, 0));
  nested39 = new_ctx(MODE_NESTED, 0, 0, 0);
  vpn = 64'h14 << 18;
  s1_map(nested39, vpn, 64'h1 << 30, 0, LEAF_RW);
  send(make_request(nested39, vpn, 0, 0, 0));
  vpn = 64'h15 << 18;
  map_page(nested39, vpn, 1, 0, LEAF_RW, LEAF_RW & ~PTE_U);
  send(make_request(nested39, vpn, 0, 0, 0));
  drain();
  check_fills();
endtask

// guest-page faults keep the whole GPA, here beyond 2^50
task automatic expect_gpa(ctx_t ctx, longint unsigned vpn, bit s1_table, longint unsigned gppn);
  walk_req_t request;
  longint unsigned id;
  request = make_request(ctx, vpn, 0, 0, 0);
  id = request_id(request.req);
  send(request);
  drain();
  if (!answers.exists(id)) begin
    fail($sformatf("no answer for the walk of vpn %h", vpn));
  end else if (answers[id].status != XS_FAULT || answers[id].cause != CAUSE_GUEST_PAGE_FAULT ||
               answers[id].s1_table != s1_table || answers[id].gppn != VPN_W'(gppn)) begin
    fail($sformatf(
         "vpn %h: cause %h s1_table %0b gpa page %h, expected guest-page fault %0b %h",
         vpn,
         answers[id].cause,
         answers[id].s1_table,
         answers[id].gppn,
         s1_table,
         gppn
         ));
  end
endtask

task automatic test_wide_gpa();
  ctx_t nested39;
  ctx_t nested48;
  ctx_t s2;
  longint unsigned vpn;

  // stage-1 leaves whose GPA is at or above 2^50, 4 KiB and 2 MiB
  nested39 = new_ctx(MODE_NESTED, 0, 0, 0);
  nested48 = new_ctx(MODE_NESTED, 1, 1, 0);
  vpn = 64'h16 << 18;
  s1_map(nested39, vpn, 64'h40_0000_0000, 0, LEAF_RW);
  expect_gpa(nested39, vpn, 0, 64'h40_0000_0000);
  vpn = (64'h17 << 18) | 64'h5;
  s1_map(nested39, vpn, 64'hab_cdef_0123, 0, LEAF_RW);
  expect_gpa(nested39, vpn, 0, 64'hab_cdef_0123);
  vpn = (64'h18 << 18) | 64'h1a5;
  s1_map(nested48, vpn, 64'hfff_ffff_fe00, 1, LEAF_RW);
  expect_gpa(nested48, vpn, 0, 64'hfff_ffff_ffa5);
  vpn = 64'h19 << 18;
  s1_map(nested48, vpn, 64'hfff_ffff_ffff, 0, LEAF_RW);
  expect_gpa(nested48, vpn, 0, 64'hfff_ffff_ffff);

  // a stage-1 table page at and above 2^50
  vpn = 64'h1a << 18;
  map_page(nested48, vpn, 0, 0);
  memory.poke(s1_entry_addr(nested48, vpn, 1), (64'h40_0000_0000 << 10) | PTE_V);
  expect_gpa(nested48, vpn, 1, 64'h40_0000_0000);
  vpn = 64'h1b << 18;
  map_page(nested39, vpn, 0, 0);
  memory.poke(s1_entry_addr(nested39, vpn, 1), (64'h812_3456_789a << 10) | PTE_V);
  expect_gpa(nested39, vpn, 1, 64'h812_3456_789a);

  // stage 2 alone, the upstream address whole
  s2 = new_ctx(MODE_S2, 0, 1, 0);
  expect_gpa(s2, 64'h4_0000_0000_0, 0, 64'h4_0000_0000_0);
  expect_gpa(s2, 64'hf_edcb_a987_6543, 0, 64'hf_edcb_a987_6543);
  check_fills();
endtask

// accessed and dirty updates, a compare that fails, an error on the update
task automatic test_access_dirty();
  ctx_t s1;
  ctx_t s2;
  ctx_t nested;
  longint unsigned vpn;
  longint unsigned addr;
  longint unsigned value;
  s1  = new_ctx(MODE_S1, 1, 0, 1);
  vpn = 64'h21 << 18;
  map_page(s1, vpn, 0, 0, LEAF_RW & ~PTE_A & ~PTE_D);
  addr = s1_entry_addr(s1, vpn, 0);
  clear_counts();
  one_walk(s1, vpn);
  value = memory.peek(addr);
  if (!value[6] || value[7] || atomics != 1) fail("read did not set A alone");
  one_walk(s1, vpn, 1);
  value = memory.peek(addr);
  if (!value[7] || atomics != 2) fail("write did not set D");

  // prefetch never updates
  vpn = 64'h22 << 18;
  map_page(s1, vpn, 0, 0, LEAF_RW & ~PTE_A);
  clear_counts();
  one_walk(s1, vpn, 0, 0, 0, 1);
  if (atomics != 0) fail("prefetch updated a PTE");

  // the compare fails once, the walk rereads the PTE and updates again
  vpn = 64'h23 << 18;
  map_page(s1, vpn, 0, 0, LEAF_RW & ~PTE_D);
  addr = s1_entry_addr(s1, vpn, 0);
  one_walk(s1, vpn);
  interfere[addr] = 1;
  clear_counts();
  one_walk(s1, vpn, 1);
  value = memory.peek(addr);
  if (atomics != 2 || walk_reads != 2 || !value[7] || !value[8]) begin
    fail($sformatf("restart after a failed compare: %0d atomics %0d reads", atomics, walk_reads));
  end

  // error response on the update
  vpn = 64'h24 << 18;
  map_page(s1, vpn, 0, 0, LEAF_RW & ~PTE_A);
  atomic_error[s1_entry_addr(s1, vpn, 0)] = 1;
  one_walk(s1, vpn);

  // stage 2 alone
  s2  = new_ctx(MODE_S2, 0, 1, 1);
  vpn = 64'h25 << 18;
  map_page(s2, vpn, 0, 1, 0, LEAF_RW & ~PTE_A & ~PTE_D);
  clear_counts();
  one_walk(s2, vpn, 1);
  if (atomics != 1) fail("stage-2 update");

  // nested: table page without A, stage-1 leaf without A and D, final leaf without D
  nested = new_ctx(MODE_NESTED, 1, 1, 1);
  vpn = 64'h26 << 18;
  map_page(nested, vpn, 0, 0, LEAF_RW & ~PTE_A & ~PTE_D, LEAF_RW & ~PTE_D);
  begin
    longint unsigned table_gpa;
    table_gpa = (memory.peek(s1_entry_addr(nested, vpn, 1)) >> 10) & PPN_FIELD;
    s2_map(nested, table_gpa, guest_to_system[{nested.vmid, table_gpa[43:0]}], 0,
           LEAF_RW & ~PTE_A & ~PTE_D);
  end
  clear_counts();
  one_walk(nested, vpn, 1);
  if (atomics != 4) fail($sformatf("nested updates: %0d atomics, expected 4", atomics));

  // failed compares on a final stage-2 leaf, a table page and the write check of a table page
  vpn = 64'h29 << 18;
  map_page(s2, vpn, 0, 0, 0, LEAF_RW & ~PTE_D);
  interfere[s2_entry_addr(s2, vpn, 0)] = 1;
  clear_counts();
  one_walk(s2, vpn, 1);
  if (atomics != 2) fail($sformatf("stage-2 restart: %0d atomics", atomics));
  vpn = 64'h2a << 18;
  map_page(nested, vpn, 0, 0, LEAF_RW & ~PTE_D);
  begin
    longint unsigned table_gpa;
    table_gpa = (memory.peek(s1_entry_addr(nested, vpn, 1)) >> 10) & PPN_FIELD;
    s2_map(nested, table_gpa, guest_to_system[{nested.vmid, table_gpa[43:0]}], 0,
           LEAF_RW & ~PTE_A & ~PTE_D);
    interfere[s2_entry_addr(nested, table_gpa, 0)] = 1;
    clear_counts();
    one_walk(nested, vpn);
    if (atomics != 2) fail($sformatf("table-page restart: %0d atomics", atomics));
    interfere[s2_entry_addr(nested, table_gpa, 0)] = 1;
    clear_counts();
    one_walk(nested, vpn, 1);
    if (atomics != 3) fail($sformatf("table-page write restart: %0d atomics", atomics));
    if ((memory.peek(
            s2_entry_addr(nested, table_gpa, 0)
        ) & (PTE_A | PTE_D)) != (PTE_A | PTE_D)) begin
      fail("table page not marked dirty");
    end
  end

  // nested: a walk that faults keeps the A it set on its table page, and sets no D
  vpn = 64'h28 << 18;
  map_page(nested, vpn, 0, 0, LEAF_RW & ~PTE_V);
  begin
    longint unsigned table_gpa;
    table_gpa = (memory.peek(s1_entry_addr(nested, vpn, 1)) >> 10) & PPN_FIELD;
    s2_map(nested, table_gpa, guest_to_system[{nested.vmid, table_gpa[43:0]}], 0,
           LEAF_RW & ~PTE_A & ~PTE_D);
    clear_counts();
    one_walk(nested, vpn, 1);
    value = memory.peek(s2_entry_addr(nested, table_gpa, 0));
    if (atomics != 1 || !value[6] || value[7]) begin
      fail($sformatf(
           "faulted walk: %0d atomics, table page A %0b D %0b", atomics, value[6], value[7]));
    end
  end

  // nested: the table page of the stage-1 leaf is read-only at stage 2
  vpn = 64'h27 << 18;
  map_page(nested, vpn, 0, 0, LEAF_RW & ~PTE_A);
  begin
    longint unsigned table_gpa;
    table_gpa = (memory.peek(s1_entry_addr(nested, vpn, 1)) >> 10) & PPN_FIELD;
    s2_map(nested, table_gpa, guest_to_system[{nested.vmid, table_gpa[43:0]}], 0, LEAF_RW & ~PTE_W);
  end
  clear_counts();
  one_walk(nested, vpn);
  if (atomics != 0) fail("update through a read-only table page");
  check_fills();
endtask

function automatic atomic_t expect_atomic(longint unsigned addr, longint unsigned compare,
                                          longint unsigned set);
  return '{due: 0, tag: '0, addr: addr, compare: compare, swap: compare | set};
endfunction

task automatic check_walk_order(string name, longint unsigned want_reads[$],
                                atomic_t want_atomics[$]);
  if (read_log.size() < want_reads.size()) begin
    fail($sformatf("%s: %0d reads, expected %0d", name, read_log.size(), want_reads.size()));
  end else begin
    foreach (want_reads[i]) begin
      if (read_log[i] != want_reads[i]) begin
        fail($sformatf("%s: read %0d at %h, expected %h", name, i, read_log[i], want_reads[i]));
      end
    end
  end
  if (atomic_log.size() != want_atomics.size()) begin
    fail($sformatf(
         "%s: %0d AtomicCompares, expected %0d", name, atomic_log.size(), want_atomics.size()));
  end else begin
    foreach (want_atomics[i]) begin
      if (atomic_log[i].addr != want_atomics[i].addr ||
          atomic_log[i].compare != want_atomics[i].compare ||
          atomic_log[i].swap != want_atomics[i].swap) begin
        fail($sformatf(
             "%s: AtomicCompare %0d at %h %h to %h, expected at %h %h to %h",
             name,
             i,
             atomic_log[i].addr,
             atomic_log[i].compare,
             atomic_log[i].swap,
             want_atomics[i].addr,
             want_atomics[i].compare,
             want_atomics[i].swap
             ));
      end
    end
  end
endtask

// nested Sv48x4 write walk with every table page's stage-2 leaf and both final leaves lacking A
// and D, in a fresh VMID whose table pages sit under separate stage-2 root entries
task automatic full_walk_setup(output ctx_t nested, output longint unsigned vpn,
                               output longint unsigned table_gpa[4],
                               output longint unsigned final_gpa, input bit table_accessed);
  guest_stride = 64'h1 << 27;
  guest_data_base = 64'h5 << 27;
  nested = new_ctx(MODE_NESTED, 1, 1, 1);
  vpn = 64'h3_2345;
  map_page(nested, vpn, 0, 0, LEAF_RW & ~PTE_A & ~PTE_D, LEAF_RW & ~PTE_A & ~PTE_D);
  table_gpa[3] = nested.s1_root;
  for (int l = 2; l >= 0; l--) begin
    table_gpa[l] = (memory.peek(s1_entry_addr(nested, vpn, l + 1)) >> 10) & PPN_FIELD;
  end
  for (int l = 0; l < 4; l++) begin
    longint unsigned addr;
    addr = s2_entry_addr(nested, table_gpa[l], 0);
    memory.poke(addr, memory.peek(addr) & ~PTE_A & ~PTE_D);
  end
  if (table_accessed) begin
    longint unsigned addr;
    addr = s2_entry_addr(nested, table_gpa[0], 0);
    memory.poke(addr, memory.peek(addr) | PTE_A);
  end
  final_gpa = (memory.peek(s1_entry_addr(nested, vpn, 0)) >> 10) & PPN_FIELD;
  guest_stride = 1;
  guest_data_base = GUEST_DATA_BASE;
endtask

// 24 reads and seven AtomicCompares in walk order, then a failed compare of the table page's D
task automatic test_full_walk();
  ctx_t nested;
  longint unsigned vpn;
  longint unsigned table_gpa[4];
  longint unsigned final_gpa;
  longint unsigned want_reads[$];
  atomic_t want_atomics[$];
  longint unsigned table_leaf;
  longint unsigned s1_leaf;
  longint unsigned s2_leaf;
  longint unsigned table_value;
  longint unsigned s1_value;
  longint unsigned s2_value;

  full_walk_setup(nested, vpn, table_gpa, final_gpa, 0);
  table_leaf = s2_entry_addr(nested, table_gpa[0], 0);
  s1_leaf = s1_entry_addr(nested, vpn, 0);
  s2_leaf = s2_entry_addr(nested, final_gpa, 0);
  s1_value = memory.peek(s1_leaf);
  s2_value = memory.peek(s2_leaf);
  for (int l = 3; l >= 0; l--) begin
    longint unsigned addr;
    for (int s = 3; s >= 0; s--) want_reads.push_back(s2_entry_addr(nested, table_gpa[l], s));
    want_reads.push_back(s1_entry_addr(nested, vpn, l));
    addr = s2_entry_addr(nested, table_gpa[l], 0);
    want_atomics.push_back(expect_atomic(addr, memory.peek(addr), PTE_A));
  end
  for (int s = 3; s >= 0; s--) want_reads.push_back(s2_entry_addr(nested, final_gpa, s));
  table_value = memory.peek(table_leaf) | PTE_A;
  want_atomics.push_back(expect_atomic(table_leaf, table_value, PTE_D));
  want_atomics.push_back(expect_atomic(s1_leaf, s1_value, PTE_A | PTE_D));
  want_atomics.push_back(expect_atomic(s2_leaf, s2_value, PTE_A | PTE_D));
  clear_counts();
  one_walk(nested, vpn, 1);
  expect_reads("nested Sv48x4 write walk without A and D", 24);
  check_walk_order("nested Sv48x4 write walk without A and D", want_reads, want_atomics);
  for (int l = 1; l < 4; l++) begin
    if ((memory.peek(s2_entry_addr(nested, table_gpa[l], 0)) & (PTE_A | PTE_D)) != PTE_A)
      fail($sformatf("stage-2 leaf of the level-%0d table page not accessed alone", l));
  end
  if ((memory.peek(
          table_leaf
      ) & (PTE_A | PTE_D)) != (PTE_A | PTE_D) || (memory.peek(
          s1_leaf
      ) & (PTE_A | PTE_D)) != (PTE_A | PTE_D) || (memory.peek(
          s2_leaf
      ) & (PTE_A | PTE_D)) != (PTE_A | PTE_D)) begin
    fail("full walk left a leaf without A or D");
  end

  // the compare of update 1 fails, and the walk rereads the table page's stage-2 leaf
  want_reads.delete();
  want_atomics.delete();
  full_walk_setup(nested, vpn, table_gpa, final_gpa, 1);
  table_leaf = s2_entry_addr(nested, table_gpa[0], 0);
  s1_leaf = s1_entry_addr(nested, vpn, 0);
  s2_leaf = s2_entry_addr(nested, final_gpa, 0);
  s1_value = memory.peek(s1_leaf);
  s2_value = memory.peek(s2_leaf);
  table_value = memory.peek(table_leaf);
  for (int l = 3; l >= 1; l--) begin
    longint unsigned addr;
    addr = s2_entry_addr(nested, table_gpa[l], 0);
    want_atomics.push_back(expect_atomic(addr, memory.peek(addr), PTE_A));
  end
  want_atomics.push_back(expect_atomic(table_leaf, table_value, PTE_D));
  want_atomics.push_back(expect_atomic(table_leaf, table_value ^ 64'h100, PTE_D));
  want_atomics.push_back(expect_atomic(s1_leaf, s1_value, PTE_A | PTE_D));
  want_atomics.push_back(expect_atomic(s2_leaf, s2_value, PTE_A | PTE_D));
  for (int l = 3; l >= 0; l--) begin
    for (int s = 3; s >= 0; s--) want_reads.push_back(s2_entry_addr(nested, table_gpa[l], s));
    want_reads.push_back(s1_entry_addr(nested, vpn, l));
  end
  for (int s = 3; s >= 0; s--) want_reads.push_back(s2_entry_addr(nested, final_gpa, s));
  want_reads.push_back(table_leaf);
  want_reads.push_back(s1_leaf);
  interfere[table_leaf] = 1;
  clear_counts();
  one_walk(nested, vpn, 1);
  check_walk_order("restart at the table page's D", want_reads, want_atomics);
  if (read_log.size() < 27 || read_log.size() > 24 + 6 || read_log[$] != s2_leaf) begin
    fail($sformatf(
         "restart at the table page's D: %0d reads, the last at %h", read_log.size(), read_log[$]));
  end
  if ((memory.peek(table_leaf) & (PTE_A | PTE_D)) != (PTE_A | PTE_D)) begin
    fail("restart at the table page's D: table page not dirty");
  end
  check_fills();
endtask

// eight walks advance together, more wait in the queue
task automatic test_concurrent();
  ctx_t ctx;
  ctx = new_ctx(MODE_NESTED, 1, 0, 0);
  for (int i = 0; i < 12; i++) map_page(ctx, (64'h30 + i) << 18, 0, 0);
  latency_min = 30;
  latency_max = 40;
  max_outstanding = 0;
  for (int i = 0; i < 12; i++) send(make_request(ctx, (64'h30 + i) << 18, 0, 0, 0));
  drain();
  if (max_outstanding != WALK_SLOTS) fail($sformatf("%0d reads at once", max_outstanding));
  latency_min = 2;
  latency_max = 12;
  check_fills();
endtask

// requests for the same page and access share a walk
task automatic test_merge();
  ctx_t ctx;
  walk_req_t request;
  ctx = new_ctx(MODE_S1, 1, 0, 0);
  map_page(ctx, 64'h50 << 18, 0, 0);
  map_page(ctx, 64'h51 << 18, 0, 0);
  latency_min = 20;
  latency_max = 30;
  clear_counts();
  for (int i = 0; i < 4; i++) send(make_request(ctx, 64'h50 << 18, 0, 0, 0));
  drain();
  if (walk_starts != 1) fail($sformatf("four equal requests took %0d walks", walk_starts));
  clear_counts();
  for (int i = 0; i < 6; i++) send(make_request(ctx, 64'h51 << 18, 1, 0, 0));
  send(make_request(ctx, 64'h51 << 18, 0, 0, 0));
  send(make_request(ctx, 64'h51 << 18, 0, 1, 0));
  drain();
  if (walk_starts != 4) fail($sformatf("merge limit: %0d walks, expected 4", walk_starts));
  latency_min = 2;
  latency_max = 12;
  check_fills();
endtask

// invalidations make every held request stale
task automatic test_stale();
  ctx_t ctx;
  int   held;
  ctx = new_ctx(MODE_NESTED, 0, 1, 0);
  for (int i = 0; i < 12; i++) map_page(ctx, (64'h70 + i) << 18, 0, 0);
  latency_min = 10;
  latency_max = 20;

  // held in slots and queue, no more than the queue takes at once
  held = (WALK_QUEUE_DEPTH < 12) ? WALK_QUEUE_DEPTH : 12;
  for (int i = 0; i < held; i++) send(make_request(ctx, (64'h70 + i) << 18, 0, 0, 0));
  repeat (40) @(posedge clk);
  invalidate(INV_CTX);
  drain();
  if (fills.size() != 0) fail("stale walks filled the main TLB");

  // arriving stale
  send(make_request(ctx, 64'h70 << 18, 0, 0, 0, 0, 1));
  drain();
  if (fills.size() != 0) fail("a stale request filled the main TLB");

  // a fresh request never joins a stale walk
  clear_counts();
  send(make_request(ctx, 64'h71 << 18, 0, 0, 0));
  repeat (12) @(posedge clk);
  invalidate(INV_VMID, ctx.vmid);
  send(make_request(ctx, 64'h71 << 18, 0, 0, 0));
  drain();
  if (walk_starts != 2)
    fail($sformatf("fresh request joined a stale walk (%0d walks)", walk_starts));
  if (fills.size() != 1) fail("fresh walk after the invalidation did not fill");

  // answers held by backpressure
  ready_percent = 0;
  for (int i = 0; i < 6; i++) send(make_request(ctx, (64'h72 + i) << 18, 0, 0, 0));
  repeat (400) @(posedge clk);
  invalidate(INV_ALL);
  repeat (5) @(posedge clk);
  ready_percent = 100;
  drain();
  latency_min = 2;
  latency_max = 12;
  check_fills();
endtask

// walk-cache entries go with the invalidations that cover them
task automatic test_walk_cache_inval();
  ctx_t s1;
  ctx_t s2;
  ctx_t nested;
  longint unsigned vpn;
  longint unsigned addr;

  s1  = new_ctx(MODE_S1, 0, 0, 0);
  vpn = 64'h10 << 18;
  map_page(s1, vpn, 0, 0);
  map_page(s1, vpn + 1, 0, 0);
  map_page(s1, vpn + 2, 0, 0);
  one_walk(s1, vpn);
  clear_counts();
  invalidate(INV_CTX);
  one_walk(s1, vpn + 1);
  expect_reads("context invalidation kept the walk cache", 1);
  invalidate(INV_VA, s1.vmid ^ 16'h8000, s1.asid, 1);
  invalidate(INV_GPA, s1.vmid ^ 16'h8000);
  invalidate(INV_ASID, s1.vmid ^ 16'h8000, s1.asid);
  invalidate(INV_VMID, s1.vmid ^ 16'h8000);
  clear_counts();
  one_walk(s1, vpn + 2);
  expect_reads("invalidations of another VMID kept the walk cache", 1);
  invalidate(INV_ASID, s1.vmid, s1.asid ^ 16'h1);
  clear_counts();
  one_walk(s1, vpn + 2);
  expect_reads("after an invalidation of another address space of the VMID", 3);

  // move the level-0 table: only an invalidation of the address space shows it
  addr = s1_entry_addr(s1, vpn, 1);
  memory.poke(addr, (alloc_pages(1, 1) << 10) | PTE_V);
  map_page(s1, vpn + 3, 0, 0);
  invalidate(INV_ASID, s1.vmid, s1.asid);
  clear_counts();
  one_walk(s1, vpn + 3);
  expect_reads("after an address-space invalidation", 3);
  invalidate(INV_VA, s1.vmid, s1.asid, 1);
  clear_counts();
  one_walk(s1, vpn + 3, 1);
  expect_reads("after an address invalidation", 3);
  invalidate(INV_GPA, s1.vmid);
  clear_counts();
  one_walk(s1, vpn + 3);
  expect_reads("stage 1 after a guest-address invalidation", 3);
  invalidate(INV_ALL);
  clear_counts();
  one_walk(s1, vpn + 3);
  expect_reads("after invalidate all", 3);

  // global non-leaf entries serve every address space of the VMID
  begin
    ctx_t other;
    vpn = 64'h13 << 18;
    map_page(s1, vpn, 0, 0);
    map_page(s1, vpn + 1, 0, 0);
    addr = s1_entry_addr(s1, vpn, 2);
    memory.poke(addr, memory.peek(addr) | PTE_G);
    other = s1;
    other.asid = s1.asid ^ 16'h0f0f;
    invalidate(INV_VMID, s1.vmid);
    one_walk(s1, vpn);
    clear_counts();
    one_walk(other, vpn + 1);
    expect_reads("global entries shared by address spaces", 1);
    invalidate(INV_ASID, s1.vmid, other.asid);
    clear_counts();
    one_walk(other, vpn + 1);
    expect_reads("global entries cleared by an address-space invalidation", 3);
  end

  // stage 2: guest-address invalidation
  s2  = new_ctx(MODE_S2, 0, 0, 0);
  vpn = 64'h11 << 18;
  map_page(s2, vpn, 0, 0);
  map_page(s2, vpn + 1, 0, 0);
  one_walk(s2, vpn);
  invalidate(INV_ASID, s2.vmid, s2.asid);
  clear_counts();
  one_walk(s2, vpn + 1);
  expect_reads("stage 2 after an address-space invalidation", 3);
  invalidate(INV_VA, s2.vmid, s2.asid, 1);
  clear_counts();
  one_walk(s2, vpn + 1);
  expect_reads("stage 2 after an address invalidation", 3);
  invalidate(INV_GPA, s2.vmid);
  clear_counts();
  one_walk(s2, vpn + 1);
  expect_reads("after a guest-address invalidation", 3);

  // nested: the table page moves at stage 2
  nested = new_ctx(MODE_NESTED, 0, 0, 0);
  vpn = 64'h12 << 18;
  map_page(nested, vpn, 0, 0);
  map_page(nested, vpn + 1, 0, 0);
  one_walk(nested, vpn);
  begin
    longint unsigned table_gpa;
    longint unsigned old_page;
    longint unsigned new_page;
    table_gpa = (memory.peek(s1_entry_addr(nested, vpn, 1)) >> 10) & PPN_FIELD;
    old_page  = guest_to_system[{nested.vmid, table_gpa[43:0]}];
    new_page  = alloc_pages(1, 1);
    for (int i = 0; i < 512; i++) begin
      memory.poke(new_page * 4096 + i * 8, memory.peek(old_page * 4096 + i * 8));
    end
    s2_map(nested, table_gpa, new_page, 0, LEAF_RW);
    guest_to_system[{nested.vmid, table_gpa[43:0]}] = new_page;
  end
  map_page(nested, vpn + 1, 0, 0);
  invalidate(INV_GPA, nested.vmid);
  one_walk(nested, vpn + 1);
  invalidate(INV_VMID, nested.vmid);
  clear_counts();
  one_walk(nested, vpn + 1, 1);
  expect_reads("nested after a VMID invalidation", 11);
  check_fills();
endtask

// a leaf table moved at stage 2, or replaced by a stage-1 non-leaf edit, is read at its new place
// after an address, address-space or guest-address invalidation of its VMID
task automatic test_walk_cache_moved_tables();
  inval_scope_e scopes[3] = '{INV_VA, INV_ASID, INV_GPA};
  foreach (scopes[s]) begin
    for (int move_stage2 = 1; move_stage2 >= 0; move_stage2--) begin
      ctx_t nested;
      longint unsigned vpn;
      longint unsigned table_gpa;
      longint unsigned old_page;
      longint unsigned new_page;
      longint unsigned new_gpa;
      longint unsigned new_data;
      int moved_reads;
      string name;

      name = $sformatf(
          "%s after %s",
          move_stage2 ? "table moved at stage 2" : "stage-1 non-leaf edit",
          scopes[s].name()
      );
      nested = new_ctx(MODE_NESTED, s % 2, move_stage2, 0);
      vpn = (64'h20 + 2 * s + move_stage2) << 18;
      map_page(nested, vpn, 0, 0);
      map_page(nested, vpn + 64'h200, 0, 0);
      one_walk(nested, vpn);
      one_walk(nested, vpn + 64'h200);

      // copy the leaf table to a new page, clear the old one and point the leaf at a new guest page
      table_gpa = (memory.peek(s1_entry_addr(nested, vpn, 1)) >> 10) & PPN_FIELD;
      old_page  = guest_to_system[{nested.vmid, table_gpa[43:0]}];
      if (move_stage2) begin
        new_page = alloc_pages(1, 1);
        s2_map(nested, table_gpa, new_page, 0, LEAF_RW);
        guest_to_system[{nested.vmid, table_gpa[43:0]}] = new_page;
      end else begin
        longint unsigned new_table;
        new_table = alloc_table(nested, LEAF_RW);
        new_page  = guest_to_system[{nested.vmid, new_table[43:0]}];
        memory.poke(s1_entry_addr(nested, vpn, 1), (new_table << 10) | PTE_V);
      end
      for (int i = 0; i < 512; i++) begin
        memory.poke(new_page * 4096 + i * 8, memory.peek(old_page * 4096 + i * 8));
        memory.poke(old_page * 4096 + i * 8, 0);
      end
      new_gpa  = ((memory.peek(s1_entry_addr(nested, vpn, 0)) >> 10) & PPN_FIELD) + 64'h3f;
      new_data = alloc_data(0);
      s2_map(nested, new_gpa, new_data, 0, LEAF_RW | PTE_X);
      s1_map(nested, vpn, new_gpa, 0, LEAF_RW | PTE_X);

      invalidate(scopes[s], nested.vmid, nested.asid, scopes[s] == INV_VA);
      clear_counts();
      one_walk(nested, vpn);
      moved_reads = walk_reads;
      if (fresh_ok.size() == 0 || fresh_ok[fresh_ok.size()-1].entry.ppn != PPN_W'(new_data))
        fail($sformatf("%s: no translation to the new page", name));

      // nothing of the VMID was left, so the walk reads as much as after a VMID invalidation
      invalidate(INV_VMID, nested.vmid);
      clear_counts();
      one_walk(nested, vpn);
      expect_reads(name, moved_reads);
    end
  end
  check_fills();
endtask

// the write permission of a table-page hit must be known, and must equal W and D of the stage-2
// leaf wherever a test has set that leaf up
bit page_write_expect[longint unsigned];
int page_write_checks = 0;
logic [TAG_VPN_W-1:0] lookup_page_q;
logic [VMID_W-1:0] lookup_vmid_q;
logic lookup_stage2_q;

function automatic longint unsigned table_key(logic [VMID_W-1:0] vmid, logic [TAG_VPN_W-1:0] page);
  return {vmid, page};
endfunction

always @(posedge clk) begin
  if (rst_n && wc.result_valid && wc.result_page_hit) begin
    if ($isunknown(wc.result_page_write)) begin
      fail("walk-cache table-page hit with an unknown write permission");
    end else if (lookup_stage2_q && page_write_expect.exists(
            table_key(lookup_vmid_q, lookup_page_q)
        )) begin
      page_write_checks++;
      if (wc.result_page_write !== page_write_expect[table_key(lookup_vmid_q, lookup_page_q)])
        fail($sformatf(
             "table page %h: write permission %0b, stage-2 leaf gives %0b",
             lookup_page_q,
             wc.result_page_write,
             page_write_expect[table_key(
                 lookup_vmid_q, lookup_page_q
             )]
             ));
    end
  end
  if (wc.lookup_valid) begin
    lookup_page_q   = wc.lookup_page;
    lookup_vmid_q   = wc.lookup_vmid;
    lookup_stage2_q = wc.lookup_stage2;
  end
end

// stage-2 non-leaf replacement: after 18 fills of 16 entries the last two are still held
task automatic test_walk_cache_replacement();
  ctx_t s2;
  s2 = new_ctx(MODE_S2, 0, 0, 0);
  for (int i = 0; i < 18; i++) map_page(s2, (64'h100 + i) << 18, 0, 1);
  invalidate(INV_ALL);

  // each 1 GiB region takes one root entry and one 2 MiB leaf
  for (int i = 0; i < 18; i++) begin
    clear_counts();
    one_walk(s2, (64'h100 + i) << 18);
    expect_reads($sformatf("stage-2 region %0d, uncached", i), 2);
  end
  clear_counts();
  one_walk(s2, 64'h110 << 18);
  expect_reads("17th stage-2 region after 18 fills", 1);
  clear_counts();
  one_walk(s2, 64'h111 << 18);
  expect_reads("18th stage-2 region after 18 fills", 1);
  check_fills();
endtask

// nested: a stage-1 dirty update through a table page cached as writable needs no stage-2 read
task automatic test_walk_cache_table_page();
  ctx_t nested;
  longint unsigned vpn;
  longint unsigned table_gpa;
  longint unsigned value;

  nested = new_ctx(MODE_NESTED, 0, 0, 1);
  vpn = 64'hb0 << 18;
  map_page(nested, vpn, 0, 0, LEAF_RW & ~PTE_D);
  table_gpa = (memory.peek(s1_entry_addr(nested, vpn, 1)) >> 10) & PPN_FIELD;
  page_write_expect[table_key(nested.vmid, TAG_VPN_W'(table_gpa))] = 1'b1;
  page_write_checks = 0;
  one_walk(nested, vpn);
  clear_counts();
  one_walk(nested, vpn, 1);
  expect_reads("dirty update through a cached writable table page", 2);
  value = memory.peek(s1_entry_addr(nested, vpn, 0));
  if (atomics != 1 || !value[7])
    fail($sformatf("dirty update through a cached table page: %0d atomics, D %0b", atomics, value[7]
         ));

  // the table page of a second leaf table is read-only at stage 2: the walker reads its leaf
  // again before the final guest page, and faults there
  vpn = vpn + 64'h200;
  map_page(nested, vpn, 0, 0, LEAF_RW & ~PTE_D);
  table_gpa = (memory.peek(s1_entry_addr(nested, vpn, 1)) >> 10) & PPN_FIELD;
  s2_map(nested, table_gpa, guest_to_system[{nested.vmid, table_gpa[43:0]}], 0, LEAF_RW & ~PTE_W);
  page_write_expect[table_key(nested.vmid, TAG_VPN_W'(table_gpa))] = 1'b0;
  one_walk(nested, vpn);
  clear_counts();
  one_walk(nested, vpn, 1);
  expect_reads("dirty update through a cached read-only table page", 2);
  if (atomics != 0) fail("dirty update through a read-only table page");
  if (page_write_checks < 3)
    fail($sformatf("%0d table-page answers checked, expected at least 3", page_write_checks));
  page_write_expect.delete();
  check_fills();
endtask

// random traffic over random tables
task automatic test_random(int requests, int contexts);
  ctx_t ctxs[$];
  longint unsigned vpns[$][$];
  for (int c = 0; c < contexts; c++) begin
    ctx_t ctx;
    ctx_mode_e mode;
    longint unsigned list[$];
    case ($urandom_range(
        2
    ))
      0: mode = MODE_S1;
      1: mode = MODE_S2;
      default: mode = MODE_NESTED;
    endcase
    ctx = new_ctx(mode, $urandom_range(1), $urandom_range(1), $urandom_range(1));
    ctx.sum = $urandom_range(1);
    for (int m = 0; m < 12; m++) begin
      longint unsigned vpn;
      longint unsigned s1_flags;
      longint unsigned s2_flags;
      int s1_level;
      int s2_level;
      s1_level = $urandom_range(2);
      s2_level = $urandom_range(2);
      vpn = ((64'h80 + m) << 18) + ($urandom_range(64'h3ffff) & ~low_mask(s1_level));
      s1_flags = PTE_V | PTE_A | PTE_D;
      s1_flags |= $urandom_range(9) ? PTE_R : 0;
      s1_flags |= ($urandom_range(3) && s1_flags[1]) ? PTE_W : 0;
      s1_flags |= $urandom_range(1) ? PTE_X : 0;
      s1_flags |= (s1_flags & (PTE_R | PTE_X)) ? 0 : PTE_R;
      s1_flags |= $urandom_range(9) ? PTE_U : 0;
      s1_flags |= $urandom_range(4) ? 0 : PTE_G;
      if (!$urandom_range(4)) s1_flags &= ~PTE_D;
      if (!$urandom_range(4)) s1_flags &= ~PTE_A;
      s2_flags = LEAF_RW | PTE_X;
      if (!$urandom_range(5)) s2_flags &= ~PTE_W;
      if (!$urandom_range(5)) s2_flags &= ~PTE_D;
      if (!$urandom_range(15)) s2_flags &= ~PTE_V;
      if (!$urandom_range(4)) s2_flags &= ~PTE_A;
      map_page(ctx, vpn, s1_level, s2_level, s1_flags, s2_flags);
      list.push_back(vpn);
    end
    ctxs.push_back(ctx);
    vpns.push_back(list);
  end
  read_ready_percent = 60;
  ready_percent = 70;
  push_percent = 40;
  latency_min = 2;
  latency_max = 30;
  for (int r = 0; r < requests; r++) begin
    int c;
    longint unsigned vpn;
    int kind;
    c   = $urandom_range(contexts - 1);
    vpn = vpns[c][$urandom_range(vpns[c].size()-1)];
    vpn += $urandom_range(3) ? 0 : $urandom_range(3);
    kind = $urandom_range(2);

    // one PIN of a context at a time, so that no two PINs share a walk
    if (!(pins_inside.exists(
            ctxs[c].vmid
        ) && pins_inside[ctxs[c].vmid] != 0) && $urandom_range(
            7
        ) == 0) begin
      send(make_request(ctxs[c], vpn, kind == 1, 0, 0, 0, $urandom_range(19) == 0, 1));
    end else begin
      send(make_request(
           ctxs[c],
           vpn,
           kind == 1,
           kind == 2,
           $urandom_range(
               1
           ),
           $urandom_range(
               9
           ) == 0,
           $urandom_range(
               19) == 0
           ));
    end
    if ($urandom_range(99) == 0) begin
      fork
        invalidate($urandom_range(1) ? INV_CTX : INV_VMID, ctxs[c].vmid);
      join_none
    end
    if ($urandom_range(3) == 0) repeat ($urandom_range(20)) @(posedge clk);
  end
  drain(100000);
  read_ready_percent = 100;
  ready_percent = 100;
  push_percent = 100;
  latency_max = 12;
  check_fills();
endtask

// reset with walks, atomics and answers in flight
task automatic test_reset();
  ctx_t ctx;
  ctx = new_ctx(MODE_NESTED, 1, 1, 1);
  for (int i = 0; i < 10; i++) map_page(ctx, (64'h90 + i) << 18, 0, 0, LEAF_RW & ~PTE_A);
  ready_percent = 30;
  for (int i = 0; i < 10; i++) send(make_request(ctx, (64'h90 + i) << 18, 1, 0, 0));
  repeat (150) @(posedge clk);
  reset_dut();
  ready_percent = 100;
  repeat (5) @(posedge clk);
  if (ptw_busy || rsp.valid || rd.req_valid || wr.req_valid) fail("state left after reset");
  clear_counts();
  for (int i = 0; i < 10; i++) send(make_request(ctx, (64'h90 + i) << 18, 1, 0, 0));
  drain();
  check_fills();
endtask

// the pin flag and replace hint of fills, and the stale flag of a PIN's answer
function automatic int pinned_fills();
  int count;
  count = 0;
  foreach (fills[i]) if (fills[i].pin) count++;
  return count;
endfunction

task automatic expect_pin_fill(string name, int want_fills, int want_pinned,
                               tlb_replace_t want_replace);
  if (fills.size() != want_fills || pinned_fills() != want_pinned) begin
    fail($sformatf(
         "%s: %0d fills, %0d pinned, expected %0d and %0d",
         name,
         fills.size(),
         pinned_fills(),
         want_fills,
         want_pinned
         ));
  end else if (want_fills != 0 && fills[0].replace != want_replace) begin
    fail($sformatf("%s: replace hint %p, expected %p", name, fills[0].replace, want_replace));
  end
endtask

task automatic expect_answer(string name, walk_req_t request, bit want_stale);
  longint unsigned id;
  id = request_id(request.req);
  if (!answers.exists(id)) fail($sformatf("%s: no answer", name));
  else if (answers[id].status != XS_OK || answers[id].stale != want_stale)
    fail($sformatf(
         "%s: status %0d stale %0b, expected OK and stale %0b",
         name,
         answers[id].status,
         answers[id].stale,
         want_stale
         ));
endtask

task automatic test_pin();
  ctx_t ctx;
  walk_req_t pin;
  walk_req_t demand;
  ctx = new_ctx(MODE_S1, 1, 0, 0);
  for (int i = 0; i < 8; i++) map_page(ctx, (64'hc0 + i) << 18, 0, 0);
  latency_min = 20;
  latency_max = 30;

  // a PIN's own walk, and a demand walk beside it
  clear_counts();
  pin = make_request(ctx, 64'hc0 << 18, 0, 0, 0, 0, 0, 1);
  send(pin);
  drain();
  expect_answer("PIN alone", pin, 0);
  expect_pin_fill("PIN alone", 1, 1, pin.replace);
  check_fills();
  demand = make_request(ctx, 64'hc1 << 18, 0, 0, 0);
  send(demand);
  drain();
  expect_pin_fill("demand alone", 1, 0, demand.replace);
  check_fills();

  // a PIN that joins a demand walk, and a demand request that joins a PIN's walk
  clear_counts();
  demand = make_request(ctx, 64'hc2 << 18, 1, 0, 0);
  pin = make_request(ctx, 64'hc2 << 18, 1, 0, 0, 0, 0, 1);
  send(demand);
  send(pin);
  drain();
  if (walk_starts != 1) fail($sformatf("PIN behind a demand request took %0d walks", walk_starts));
  expect_answer("PIN on a demand walk", pin, 0);
  expect_pin_fill("PIN on a demand walk", 1, 1, demand.replace);
  check_fills();
  clear_counts();
  pin = make_request(ctx, 64'hc3 << 18, 0, 0, 0, 0, 0, 1);
  demand = make_request(ctx, 64'hc3 << 18, 0, 0, 0);
  send(pin);
  send(demand);
  drain();
  if (walk_starts != 1) fail($sformatf("demand behind a PIN took %0d walks", walk_starts));
  expect_answer("demand on a PIN walk", pin, 0);
  expect_pin_fill("demand on a PIN walk", 1, 1, pin.replace);
  check_fills();

  // a PIN whose walk goes stale gets no fill and a stale answer
  pin = make_request(ctx, 64'hc4 << 18, 0, 0, 0, 0, 0, 1);
  send(pin);
  repeat (12) @(posedge clk);
  invalidate(INV_VMID, ctx.vmid);
  drain();
  expect_answer("PIN on a stale walk", pin, 1);
  expect_pin_fill("PIN on a stale walk", 0, 0, '0);
  check_fills();

  // an invalidation after the fill of a demand walk leaves the attached PIN's answer fresh
  ready_percent = 0;
  demand = make_request(ctx, 64'hc5 << 18, 0, 0, 0);
  pin = make_request(ctx, 64'hc5 << 18, 0, 0, 0, 0, 0, 1);
  send(demand);
  send(pin);
  while (fills.size() == 0) @(posedge clk);
  repeat (4) @(posedge clk);
  invalidate(INV_VMID, ctx.vmid);
  ready_percent = 100;
  drain();
  expect_answer("PIN after its fill and an invalidation", pin, 0);
  expect_pin_fill("PIN after its fill and an invalidation", 1, 1, demand.replace);
  check_fills();

  // the same with the PIN first, held in the answer register
  ready_percent = 0;
  pin = make_request(ctx, 64'hc6 << 18, 0, 0, 0, 0, 0, 1);
  demand = make_request(ctx, 64'hc6 << 18, 0, 0, 0);
  send(pin);
  send(demand);
  while (fills.size() == 0) @(posedge clk);
  repeat (4) @(posedge clk);
  invalidate(INV_VMID, ctx.vmid);
  ready_percent = 100;
  drain();
  expect_answer("PIN held after its fill", pin, 0);
  expect_pin_fill("PIN held after its fill", 1, 1, pin.replace);
  check_fills();
  latency_min = 2;
  latency_max = 12;
endtask

task automatic expect_status(string name, walk_req_t request, xlate_status_e want);
  longint unsigned id;
  id = request_id(request.req);
  if (!answers.exists(id)) fail($sformatf("%s: no answer", name));
  else if (answers[id].status != want)
    fail($sformatf("%s: status %0d, expected %0d", name, answers[id].status, want));
endtask

// a PIN shares no walk whose checks differ from its own
task automatic test_pin_apart();
  ctx_t ctx;
  ctx_t ade_ctx;
  walk_req_t pin;
  walk_req_t demand;
  walk_req_t prefetch;
  ctx = new_ctx(MODE_S1, 1, 0, 0);
  map_page(ctx, 64'hd0 << 18, 0, 0, LEAF_RW & ~PTE_U);
  map_page(ctx, 64'hd1 << 18, 0, 0, LEAF_RW & ~PTE_U);
  latency_min = 20;
  latency_max = 30;

  // a privileged read of a supervisor page and an unprivileged PIN, in both orders
  clear_counts();
  demand = make_request(ctx, 64'hd0 << 18, 0, 0, 1);
  pin = make_request(ctx, 64'hd0 << 18, 0, 0, 0, 0, 0, 1);
  send(demand);
  send(pin);
  drain();
  if (walk_starts != 2)
    fail($sformatf("PIN behind a privileged read took %0d walks, expected 2", walk_starts));
  expect_status("PIN behind a privileged read", pin, XS_FAULT);
  expect_answer("privileged read before a PIN", demand, 0);
  expect_pin_fill("PIN behind a privileged read", 1, 0, demand.replace);
  check_fills();
  clear_counts();
  pin = make_request(ctx, 64'hd1 << 18, 0, 0, 0, 0, 0, 1);
  demand = make_request(ctx, 64'hd1 << 18, 0, 0, 1);
  send(pin);
  send(demand);
  drain();
  if (walk_starts != 2)
    fail($sformatf("privileged read behind a PIN took %0d walks, expected 2", walk_starts));
  expect_status("PIN before a privileged read", pin, XS_FAULT);
  expect_answer("privileged read behind a PIN", demand, 0);
  expect_pin_fill("PIN before a privileged read", 1, 0, demand.replace);
  check_fills();

  // a prefetch sets no A bit, so a PIN and a demand read behind it walk on their own and set A
  ade_ctx = new_ctx(MODE_S1, 1, 0, 1);
  map_page(ade_ctx, 64'hd2 << 18, 0, 0, LEAF_RW & ~(PTE_A | PTE_D));
  clear_counts();
  prefetch = make_request(ade_ctx, 64'hd2 << 18, 0, 0, 0, 1);
  pin = make_request(ade_ctx, 64'hd2 << 18, 0, 0, 0, 0, 0, 1);
  demand = make_request(ade_ctx, 64'hd2 << 18, 0, 0, 0);
  send(prefetch);
  send(pin);
  send(demand);
  drain();
  if (walk_starts != 2)
    fail($sformatf("PIN and read behind a prefetch took %0d walks, expected 2", walk_starts));
  if (atomics == 0) fail("PIN behind a prefetch set no A bit");
  expect_answer("PIN behind a prefetch", pin, 0);
  expect_answer("read behind a prefetch", demand, 0);
  expect_pin_fill("PIN behind a prefetch", 1, 1, pin.replace);
  check_fills();
  latency_min = 2;
  latency_max = 12;
endtask

task automatic run_tests();
  test_modes();
  $display("modes done at %0d", cycle);
  test_superpages();
  $display("superpages done at %0d", cycle);
  test_faults();
  test_wide_gpa();
  $display("faults done at %0d", cycle);
  test_access_dirty();
  test_full_walk();
  $display("accessed/dirty done at %0d", cycle);
  test_concurrent();
  test_merge();
  test_pin();
  test_pin_apart();
  $display("concurrency and merging done at %0d", cycle);
  test_stale();
  $display("stale done at %0d", cycle);
  test_walk_cache_inval();
  test_walk_cache_moved_tables();
  $display("walk-cache invalidation done at %0d", cycle);
  test_walk_cache_replacement();
  test_walk_cache_table_page();
  $display("walk-cache replacement and table pages done at %0d", cycle);
  test_random(600, 8);
  $display("random done at %0d", cycle);
  test_reset();
  test_random(300, 6);
  $display("reset done at %0d", cycle);
endtask
