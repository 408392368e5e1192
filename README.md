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
- Unit sizes (micro-TLB, miss buffer, downstream tracker, context cache and
  its miss buffer, main-TLB sets, superpage array and fill queue, walk
  cache, walk slots and walker queue) are parameters of `lgn_iommu`, which
  can be reduced below their defaults. Lint, elaboration and some suites
  also run a reduced configuration.

The specification is `doc/interface.rst`, the microarchitecture
`doc/microarchitecture.rst`, the design review `doc/design_review.rst` and
the protocol models `doc/protocol_model.rst`. Software sees the block through
`sw/include/lgn_iommu_regs.h`.

## Running

The test command is `make lint test elab formal coverage mutants`. `.ci/run`
installs the Debian and Python packages that the checks use and runs it; on
eight cores it took about 25 minutes, of which coverage takes 14 and the
proofs 4.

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
| Added latency of a main-TLB hit, no other traffic | 6 cycles | 10 cycles | `make test` (`top_latency`) |
| Added latency of a main-TLB hit, four ports missing together | 6 to 9 cycles | 10 cycles | `make test` (`top_ports`) |
| Downstream address issue against the untranslated rate, four ports streaming, Sv39 and nested Sv48x4, reads and writes | 100% | at least 95% | `make test` (`top_perf`) |
| Walker reads per main-TLB miss, nested Sv48x4 with page locality | 2.68 | at most 3 | `make test` (`top_perf`) |
| Idle cycles with every unit clock enable off, 90%-idle trace | 99.6% | at least 90% | `make test` (`top_perf`) |
| Main-TLB SRAM reads per translation, streaming | 1/16.3 (Sv39), 1/16.0 (nested) | at most 1/8 | `make test` (`top_perf`) |
| RTL line and branch coverage | 99.5% of lines, 99.2% of branches; all 14 cover points hit | 90% each, every cover point | `make coverage` |
| Formal proofs | 37 tasks of 14 harnesses, all pass: 26 unbounded (FIFO, skid buffer, round-robin arbiter, request arbiter and router, command queue and its fetch, walker slots, steps and queue, context cache, main-TLB pins and credits, TBU epoch counter, held translations, stale fills and micro-TLB invalidation), 11 bounded at depths 7 to 13 (TBU order and epoch events, main-TLB covered entries) | every proof decided | `make formal` |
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
| Full-design synthesis misses 2.6 ns at the slow corner by 56.2 ps (`make synth`), after two rounds of rework of the TBU's lookup path that took it from -304.8 ps | 4 endpoints in the TBU, bits of the prefetch page, which adds the prefetch distance to the page of the registered micro-TLB query in the same cycle; synthesis results moved by up to 140 ps between runs of nearly the same logic, so the margin elsewhere is thin (the context cache's worst path has 19.5 ps) |
| The physical page of a downstream address does not come from a flop in the first cycle of a micro-TLB hit | it is read from the micro-TLB by the entry index registered at the handshake, which the timing rework needed; the specification states the exception |
| `lgn_tbu`, `lgn_main_tlb` and `lgn_ptw` are laid out at reduced sizes only (`make pnr`) | at the shipped sizes they are past the 40,000 cells taken whole (about 107,000, 55,645 and 69,865 cells); the main TLB's layout size is 39,231 cells, less than 800 under the limit |
| Connections between units are timed by `make synth` of the whole design, and not after layout | every unit is laid out apart against the port delays of the constraints, and hold between units is never timed, because synthesis does not time hold |
| The gate-level check (`make gatesim`) is outside CI | one top-level test on the synthesized netlist of the final RTL and the reset from unknown state passed, in about 33 minutes on a loaded machine |
| The TBU's order and completeness, and its epoch count end to end, are proved only to a depth of 7 to 10 cycles (`make formal`) | the unbounded search gave no result in ten minutes, and these depths do not reach a transaction that waits behind an earlier one of its ID, so they barely test order; simulation checks the same properties in every run that contains the TBU |
| No main-TLB lookup returns an entry that a completed invalidation covered is proved only to 13 cycles on two sets (`make formal`) | the unbounded search did not finish in 30 minutes; a scan held back by lookups is covered only in part |
| The walker's 24-read bound is proved only up to a walk's first accessed/dirty update | a walk that sets A or D re-reads its PTE, and a failed AtomicCompare restarts from the PTE that changed, so such a walk has no fixed bound |
| Some proof assumptions are not asserted in simulation | the delay of a port's previous-epoch report after a flip marker, the size of a nested micro-TLB entry against its stage-1 size, and the downstream slave's AXI rules |
| Elaboration warns in 21 places that registers on one unit's gated clock read registers that another clock loads on the same edge (`make elab`) | the warnings were there before this round too; in simulation a gated clock edge comes a step after `clk_i`, so the order of those reads rests on the clock-gate model, and every test passes in both simulators |
| Directory walks run one at a time | a burst of context misses for many devices waits about three memory reads per device; requests that hit are not blocked |
| Context errors are not cached | every new request to a device whose context is faulty walks the directory again |
| New port requests have no bound on their wait at the context stage under a steady stream of commands | commands and replays go first; a context miss itself is bounded at 3 x (M + 1) directory reads |
| At most four requests share one walk | a fifth request to the same page starts its own walk or waits in the walker queue |
| After an invalidation stops a walk, its waiters' answers carry the size-predictor index of another context-cache entry | the index only steers which page size is probed first, so a later lookup may take a second probe |
| A main-TLB fill that finds the fill queue full is dropped (the specification's rule) | it costs only a later walk; the first fill that serves a waiting PIN is kept, and the directed test reaches that case in one cycle of its bursts only |
| The order of predictor and sticky-bit updates on the main TLB's update port, and their delay, are not specified | the independent main-TLB testbench allows one cycle of delay for every other update the port carries |
| The independent main-TLB testbench accepts any unpinned way when the tree-PLRU way is pinned | it was written before the documents stated the choice (the lowest unpinned way) |
| The reference model predicts exact UTLB_HIT counts only for ports that use at most 32 pages | the specification gives no micro-TLB replacement rule |
| The walker request queue holds 65 entries in two 256 x 128 macros | the only macro shape the SRAM wrapper maps today; a smaller register-file macro would save area |
| The Spike cross-check covers stage-1 walks only | hardware A/D updating is not enabled on the hart, and its 56-bit physical addresses and memory map leave out PPN bits 53:46 and aligned 512 GiB leaves; the model's own tests cover these |
| The reference model has no Q-channel | quiesce outcomes in the tests are checked against the specification directly |
| The cover point of an invalidate-mode quiesce clearing a pinned entry cannot tell the quiesce flush from an INVAL_ALL | both reach the main TLB in the same form; the directed quiesce test is what produces it |
| `top_basic_id4` runs 4-bit AXI IDs with IDs 0 to 3 only | the test reuses the basic sequences |
| Later work named by the requirements is not built | page-request interface, hardware dirty logging, MSI remapping, parity with scrub on the TLB arrays, debug translation port |
