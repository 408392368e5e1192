# Lignite-IOMMU

Lignite-IOMMU is a system MMU for four AXI4 masters. It translates their
DMA traffic through RISC-V two-stage page tables (Sv39 and Sv48 for stage 1,
Sv39x4 and Sv48x4 for stage 2), selected per device context at run time.
Software drives it through an APB4 register port and two rings in memory, a
command queue and a fault queue. Every unit except the register block and
the power controller runs on its own gated clock.

```
 s0..s3 AXI4 (128b, AxUSER = PID:DID) ──► TBU x4 ──────────────────► m0..m3 AXI4 (48b PA)
                                           │  ▲  requests / responses, markers
                                           ▼  │
                                      request arbiter and response router
                                           │  ▲
        command queue ──ops──► context cache ──► main TLB ──misses──► walker ◄──► walk cache
                                     │              ▲    fills ─────────┘
        fault queue ◄── faults ──────┴──────────────┴──────────────────────┐
                                                                           ▼
        registers (APB4, counters, irq)      memory interface ──► walker AXI4 (64b, AtomicCompare)
        power controller (clock enables, Q-channel)
```

## Features

- Four AXI4 translation ports with 128-bit data and 64-bit upstream
  addresses; AxUSER carries a 16-bit device ID and a 20-bit process ID.
- Per-port translation buffer unit: 32-entry fully associative micro-TLB,
  same-page filters, next-page prefetch, 16 misses outstanding with
  hit-under-miss, per-ID read order, AW write order, local error responses
  behind earlier same-ID traffic, stall and resume.
- Device contexts with bypass, stage 1, stage 2, nested and fault-all modes,
  a two-level device directory and process tables.
- Main TLB of 2,048 entries (512 sets, 4 ways, eight 256 x 128 SRAM macros)
  for 4 KiB and 2 MiB pages probed in predicted order, a 16-entry superpage
  array for 1 GiB and 512 GiB pages, and software-pinned entries.
- Walk cache for stage-1 and stage-2 non-leaf entries and stage-2 results of
  stage-1 table pages.
- Page-table walker with eight concurrent walks, merging of walks to the
  same page, A/D updates by AXI5 AtomicCompare, and stage-1, guest-page and
  access fault classification.
- Command queue with invalidation by address, address space, VMID, context
  and all, PIN, RESUME and SYNC completed by MSI or interrupt; SYNC waits for
  micro-TLB entries, walks and downstream transactions through per-port
  epoch counters.
- Fault queue with stall or terminate per context, overflow reporting and
  RESUME.
- Per-unit clock enables with idle hysteresis and a Q-channel quiesce
  handshake.

The specification is `doc/interface.rst`, the microarchitecture
`doc/microarchitecture.rst`, the design review `doc/design_review.rst` and
the protocol models `doc/protocol_model.rst`. Software sees the block through
`sw/include/lgn_iommu_regs.h`.

## Running

The test command is `make lint test elab formal coverage mutants`. `.ci/run`
installs the Debian and Python packages that the checks use and runs it; on
eight cores it takes about eight minutes.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the synthesis and simulation builds |
| `make test` | every suite of `dv/tests/suites.ini` on the team simulator: unit testbenches, top-level cocotb tests against the reference model, the model's own tests, and the target measurements |
| `make elab` | whole design read by synthesis: no latch, combinational loop, undriven or multiply driven net |
| `make coverage` | line and branch coverage measured with Verilator |
| `make formal` | SymbiYosys proofs |
| `make mutants` | the mutant table run against the unit suites |
| `make model` | the rumur protocol models (outside CI; needs Debian's `rumur`) |
| `make synth` | full-size synthesis and timing at the slow corner (outside CI) |
| `make pnr` | place and route (outside CI) |

The tools behind each step, their versions and their commands are in
`tools/README.rst`; synthesis and layout settings are described in
`syn/README.rst`.

Spike is not a Debian package here, so the cross-check of stage-1 walks
uses the Spike simulator shipped by the PyPI package `spike` (pinned to its
only served version, a prerelease). Its test programs are built with Debian's
`gcc-riscv64-unknown-elf`.

## Measured results

Figures measured by the named make target on this repository, with the
limits of the customer's requirements.

| Figure | Measured | Limit | Make target (suite) |
| --- | --- | --- | --- |
| Added latency of a micro-TLB hit on AR and AW | 1 cycle | 1 cycle | `make test` (`top_latency`) |
| Added latency of a main-TLB hit, no other traffic | 5 cycles | 10 cycles | `make test` (`top_latency`) |
| Added latency of a main-TLB hit, four ports missing together | 5 to 8 cycles | 10 cycles | `make test` (`top_ports`) |
| Downstream address issue against the untranslated rate, four ports streaming, Sv39 and nested Sv48x4, reads and writes | 100% | at least 95% | `make test` (`top_perf`) |
| Walker reads per main-TLB miss, nested Sv48x4 with page locality | 2.67 | at most 3 | `make test` (`top_perf`) |
| Idle cycles with every unit clock enable off, 90%-idle trace | 99.6% | at least 90% | `make test` (`top_perf`) |
| Main-TLB SRAM reads per translation, streaming | 1/16.3 (Sv39), 1/16.0 (nested) | at most 1/8 | `make test` (`top_perf`) |
| RTL line and branch coverage | 99.5% of lines, 99.1% of branches; all nine cover points hit | 90% each, every cover point | `make coverage` |
| Formal proofs | 10 unbounded proofs (FIFO, skid buffer, round-robin arbiter at several sizes, request arbiter and router), all decided | every proof decided | `make formal` |
| Mutants killed | 29 of 30 killed, 1 waived as equivalent (m12, padding beats never sent) | all but two waived | `make mutants` |
| Full-design synthesis at the slow corner, 2.6 ns | 602,400 cells, area 98,886 um2, worst setup slack -56.2 ps by the path report (4 failing endpoints, all in the TBU's prefetch page); every other unit's worst path has positive slack | no negative slack | `make synth` |
| Layout unit by unit | 11 of 11 units laid out with every net routed, no router DRC violation, worst setup slack 133.6 ps at WC and hold 16.5 ps at BC, each routed netlist proved equal to its RTL; the TBU, the main TLB and the walker at the reduced sizes of `syn/README.rst` (36,482, 39,231 and 37,619 cells) | every net routed, no DRC, no negative slack | `make pnr` |

The idle figure counts cycles in which every gated enable is off, which is
stricter than the requirement's per-unit figure. Throughput is measured
over 16 pages per port after 4 pages of warm-up, and the untranslated rate
is the same traffic with the contexts in bypass.

## Known issues

One list holds every failing or unrun check, missed target, known weakness
and feature not yet built, a line and a reason each.

| Item | Reason |
| --- | --- |
| Full-design synthesis misses 2.6 ns at the slow corner by 56.2 ps (`make synth`) | 4 endpoints in the TBU, bits of the prefetch page, which adds the prefetch distance to the page of the registered micro-TLB query in the same cycle |
| `lgn_tbu`, `lgn_main_tlb` and `lgn_ptw` are laid out at reduced sizes only (`make pnr`) | at the shipped sizes they are past the 40,000 cells taken whole (about 110,000, 55,645 and 69,865 cells); the main TLB's layout size is 39,231 cells, less than 800 under the limit |
| Connections between units are timed by `make synth` of the whole design, and not after layout | every unit is laid out apart against the port delays of the constraints, and their hold is not timed, because synthesis does not time hold |
| The gate-level check (`make gatesim`) is outside CI and was run once | one top-level test on the synthesized netlist took about 35 minutes; it passed, and so did the reset from unknown state |
| Directory walks run one at a time | a burst of context misses for many devices waits about three memory reads per device; requests that hit are not blocked |
| Context errors are not cached | every new request to a device whose context is faulty walks the directory again |
| A steady stream of invalidations can keep restarting directory walks | every invalidation stops the walk in flight, as the sync contract requires; requests wait until the stream pauses |
| At most four requests share one walk | a fifth request to the same page starts its own walk or waits in the walker queue |
| Per-port XLATE and UTLB_HIT counters can undercount | the TBU's event pulses are one bit wide and queue up to 63 owed events; longer runs of AR and AW accepted in the same cycle lose counts |
| A guest-page fault on a stage-1 output address above 2^50 records its GPA cut to 50 bits | the walker keeps guest page numbers at the Sv48x4 width; out-of-range addresses of the request itself are recorded whole |
| A fault MSI whose write fails after software cleared the status bits can be followed by one more MSI | the register block cannot tell a fault-MSI write error from a record write error |
| Main-TLB fills are lost-free only while at most three arrive in any four cycles | analysis of the forced-fill rule; no test has produced a longer burst, and the checker flags an overflow |
| Main-TLB pseudo-LRU order is not checked by any test | only its effects on pinning and eviction are checked |
| The independent main-TLB testbench expects a predictor update when a 4 KiB and a 2 MiB set index alias (seeds 120, 138 and 158) | testbench defect; the suite runs seed 1, where it does not arise |
| The walker request queue holds 65 entries in two 256 x 128 macros | the only macro shape the SRAM wrapper maps today; a smaller register-file macro would save area |
| The Spike cross-check covers stage-1 walks only | hardware A/D updating is not enabled on the hart, and its 56-bit physical addresses and memory map leave out PPN bits 53:46 and aligned 512 GiB leaves; the model's own tests cover these |
| The TBU epoch counters have no proof in `make formal` | a bounded proof at four entries took 6.5 minutes and the full size gave no result in 7 minutes |
| The reference model has no Q-channel | quiesce outcomes in the tests are checked against the specification directly |
| Three test-plan cases have no cover property | a misaligned superpage, two guests with one process ID in one set, and an invalidate-mode quiesce clearing a pinned entry are tracked by their directed tests only |
| `ID_WIDTH` below 8 is not exercised by any test | every test uses the default |
| Later work named by the requirements is not built | page-request interface, hardware dirty logging, MSI remapping, parity with scrub on the TLB arrays, debug translation port |
