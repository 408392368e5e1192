# Lignite-IOMMU

Lignite-IOMMU is a system MMU for four AXI4 masters. It translates their
DMA traffic through RISC-V two-stage page tables (Sv39 and Sv48 for stage 1,
Sv39x4 and Sv48x4 for stage 2), selected per device context at run time.
Software drives it through an APB4 register port and three rings in
memory, a command queue, a fault queue and a page-request queue. Every
unit except the register block and the power controller runs on its own
gated clock.

This is release 1.0 with the page-request interface added, the first
feature of the later work, and it is reported as version 1.1 in the
VERSION register (major 1, minor 1). A micro-TLB hit adds one cycle also
behind a table entry staged for issue, a PIN is pinned as its fill is
written, and a write's fill replaces a clean TLB entry of its page. The
design meets 2.6 ns in four full-design `make synth` runs. One latency
target is missed: four ports whose main-TLB hits each need a second probe
in the same cycle take up to 13 cycles against 10 (see Known issues).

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

 s0..s3 page requests  ──► page-request unit ──► request arbiter (one credit of its own)
 s0..s3 page responses ◄──  (buffers, ring)  ◄── outcome from the router, PRGR from the command queue
                                   └── records ──► memory interface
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
- Page-request interface for recoverable device faults, in the manner of
  PCIe PRI. A page fault of a device whose context has PRE set ends with
  SLVERR and a hint, and the page request that the device then sends is
  recorded in a ring in memory or answered by the block itself, with
  software's PRGR answer returned on the port's page-response channel.
- Per-unit clock enables with idle hysteresis and a Q-channel quiesce
  handshake.
- Unit sizes (micro-TLB, miss buffer, downstream tracker, context cache and
  its miss buffer, main-TLB sets, superpage array and fill queue, walk
  cache, walk slots and walker queue) are parameters of `lgn_iommu`. The
  specification defines only the shipped sizes. The reduced
  configurations that lint, elaboration, some suites and the unit
  layouts run serve the project's own checks.

The specification is `doc/interface.rst`, the microarchitecture
`doc/microarchitecture.rst`, the design review `doc/design_review.rst` and
the protocol models `doc/protocol_model.rst`. Software sees the block through
`sw/include/lgn_iommu_regs.h`.

## Running

The test command is `make lint test elab formal coverage mutants`. `.ci/run`
installs the Debian and Python packages that the checks use and runs it. On
a clean clone of this landing, on eight cores, it ran in 20 minutes, of
which `make formal` took 4. Of its 466 tests 462 passed, and the 4 of
`top_ports_second_probe` failed as a listed known issue. Only a comment of
that suite and this file changed after the run.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the synthesis and simulation builds |
| `make test` | every suite of `dv/tests/suites.ini` on the simulator: unit testbenches, top-level cocotb tests against the reference model, the model's own tests, and the target measurements |
| `make elab` | whole design read by synthesis: no combinational loop, undriven or multiply driven net, and every latch and warning matched to a waiver with its reason (see `tools/`) |
| `make coverage` | line and branch coverage measured with Verilator |
| `make formal` | SymbiYosys proofs |
| `make mutants` | the mutant table run against the unit suites |
| `make model` | the rumur protocol models (outside CI; needs Debian's `rumur`) |
| `make synth` | full-size synthesis and timing at the slow corner (outside CI) |
| `make pnr` | place and route (outside CI) |
| `make gatesim` | the synthesized netlist of `make synth` in the simulator: one top-level test and the reset from unknown state (outside CI) |

The tools behind each step, their versions and their commands are in
`tools/README.rst`. Synthesis and layout settings are described in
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
| Added latency of a same-page-filter or micro-TLB hit on AR and AW, channel idle | 1 cycle | 1 cycle | `make test` (`top_latency` AddedLatency) |
| Added latency of a micro-TLB hit that is free to issue, on AR in the cycle after its channel chose a table entry, and in every cycle of a stream of read hits past a staged read | 1 cycle | 1 cycle | `make test` (`top_latency` HitAfterTableChoice, `top_issue_stage` ReadHitsPastStagedRead) |
| Added latency of a main-TLB hit, no other traffic | 6 cycles | 10 cycles | `make test` (`top_latency`) |
| Added latency of a main-TLB hit whose answer meets a table choice of its channel or an address handshake on it, or whose request meets a queued prefetch | 8, 7 and 7 cycles | 10 cycles | `make test` (`top_latency` AnswerAfterTableChoice, `top_issue_stage` AnswerInHandshakeCycle, `top_latency` MissAfterPrefetch) |
| Added latency of a main-TLB hit that needs a second probe, no other traffic | 8 cycles | 10 cycles | `make test` (`top_ports`) |
| Added latency of a main-TLB hit, four ports missing together, one probe each (4 KiB pages on AR, and 2 MiB pages with the predictor on 2 MiB on AR and AW) | 6 to 9 cycles | 10 cycles | `make test` (`top_ports`) |
| Added latency of a main-TLB hit, four ports missing together, each hit needing a second probe, AR and AW | missed: 13, 8, 9 and 12 cycles on ports 0 to 3, for 4 KiB pages with the predictor on 2 MiB and for 2 MiB pages with it on 4 KiB | 10 cycles | `make test` (`top_ports_second_probe`, a known issue) |
| Downstream address issue against the untranslated rate, four ports streaming, Sv39 and nested Sv48x4, reads and writes | 100% | at least 95% | `make test` (`top_perf`) |
| Walker reads per main-TLB miss, nested Sv48x4 with page locality | 2.68 | at most 3 | `make test` (`top_perf`) |
| Reads of one walk, nested Sv48x4 write on tables whose leaves all lack A and D, cold walk cache | 24 reads and 7 AtomicCompares | at most 24 reads | `make test` (`top_ad`) |
| Idle cycles with every unit clock enable off, 90%-idle trace | 99.6% | at least 90% | `make test` (`top_perf`) |
| Main-TLB SRAM reads per translation, streaming | 1/16.4 (Sv39), 1/16.0 (nested) | at most 1/8 | `make test` (`top_perf`) |
| RTL line and branch coverage | 99.7% of lines (4,075 of 4,089), 99.3% of branches (1,190 of 1,198), all 43 cover points hit | 90% each, every cover point | `make coverage` |
| Formal proofs | 61 tasks of 15 harnesses pass, 56 unbounded proofs and 5 cover tasks (listed in `formal/README.rst`) | every proof decided, every cover reached | `make formal` |
| Mutants killed | 41 of 43 rows killed and 2 waived as equivalent. The waived rows are m12 (padding beats that are never sent) and m39 (a barrier test on slots that are always valid). No row was drawn on the lines added since the last draw, and the rows whose lines moved follow them | all but two waived | `make mutants` |
| Full-design synthesis at the slow corner, 2.6 ns | four runs of the final RTL (default seed and `SYNTH_SEED` 1, 2 and 3) give 617,182 to 619,029 cells, an area of 99,412 to 99,497 um2 and worst setup slacks of 20.5, 171.3, 81.4 and 148.6 ps, with no failing endpoint | no negative slack | `make synth` |
| Layout unit by unit | 12 of 12 units laid out with every net routed and no router DRC violation, worst setup slack 220.7 ps at WC and hold 15.8 ps at BC, and each routed netlist proved equal to its RTL. The TBU, the main TLB and the walker are laid out at the reduced sizes of `syn/README.rst` (37,854, 33,823 and 35,062 cells). The walk cache, the main TLB and the power controller, whose sources changed last, were laid out on the current RTL, and the other nine keep their earlier figures | every net routed, no DRC, no negative slack | `make pnr` |
| Gate-level check of the synthesized netlist (final RTL, default seed) | the top-level test `BypassAndFaultAll` and the reset from unknown state pass, in about 16 minutes on a loaded machine | one top-level test, every control output known after reset | `make gatesim` |

The idle figure counts cycles in which every gated enable is off, which is
stricter than the requirement's per-unit figure. Throughput is measured
over 16 pages per port after 4 pages of warm-up, and the untranslated rate
is the same traffic with the contexts in bypass.

## Known issues

One list holds every failing or unrun check, missed target, known weakness
and feature not yet built, a line and a reason each. One suite,
`top_ports_second_probe`, fails and is marked as a known issue, because it
measures the missed target below. No data corruption or hang is known. The
hang of a PRGR written too far behind its SYNC is a rule for software that
the specification states.

Missed targets

| Item | Reason |
| --- | --- |
| Four ports whose main-TLB hits arrive in one cycle and each need a second probe take up to 13 cycles against the requirement's 10 (`make test`, `top_ports_second_probe`, known issue) | the set-associative array is one single-port array that serves one probe a cycle, so the four requests take up to eight reads in a row. With the first read three cycles after the handshakes, the eighth answer reaches its port no earlier than cycle 13, and a faster arbiter or router order cannot shorten that. Meeting the target would take a second read port or a probe of both sizes at once, which the macros and the activity target rule out, so no RTL change is planned. A hit alone with a second probe takes 8 cycles, and four hits of one probe each take 6 to 9 |

Limits by design, stated by the specification or the microarchitecture

| Item | Reason |
| --- | --- |
| The physical page of a downstream address does not come from a flop in the first cycle of a micro-TLB hit | it is read from the micro-TLB by the entry index registered at the handshake, which the timing rework needed; the specification states the exception |
| A walk is restarted after a failed AtomicCompare as often as the compare fails, and its 24 reads are counted again from each restart | software changed the PTE, so the block does not bound the restarts; a walk without a failed compare issues at most 24 reads, which the walker proof shows |
| The D that a nested walk sets on the stage-2 leaf of its stage-1 leaf's table page stays when the stage-1 leaf's own AtomicCompare then fails and the re-read leaf needs no update | the table page's D is set first, because the leaf's update is a write at stage 2; the case needs a software write to the stage-1 leaf between the two compares |
| Lookups and second probes wait while the main TLB's fill queue is at its forced level and fills keep arriving in most cycles | a forced fill takes the SRAMs in every cycle that is not a due scan step; fills come only from walks, so the eight walk slots and the memory latency of each walk limit such a run, which is reasoned and not measured at the top level |
| Directory walks run one at a time | a burst of context misses for many devices waits about three memory reads per device; requests that hit are not blocked |
| Context errors are not cached | every new request to a device whose context is faulty walks the directory again |
| At most four requests share one walk | a fifth request with the same key starts its own walk or waits in the walker queue |
| A main-TLB fill that finds the fill queue full is dropped | it costs only a later walk; the fill of a walk that a PIN waits on is kept, which the directed test reaches in each of its eight rounds (`cp_pin_fill_full`) |
| A main-TLB answer that arrives in the cycle its channel chooses another ready entry, or in a cycle with an address handshake on its channel, takes up to 2 cycles more than alone, and a demand miss in the cycle a queued prefetch is sent reaches the arbiter one cycle later | the TBU's registered issue choice and its queued lookup-port requests, which the clock needs. The specification states both, and the hit stays within 10 cycles (`make test`, `top_latency` AnswerAfterTableChoice 8, MissAfterPrefetch 7, `top_issue_stage` AnswerInHandshakeCycle 7) |
| An entry in the AR issue stage waits for one address handshake on its channel, a miss included, and while table entries are ready a stream of hits is taken in every second cycle | the stage yields to the handshake, not to the hit, so that the micro-TLB compare stays off the table state and the issue choice. The specification states the rule and its bound |
| On AW a hit in the cycle after a table choice still issues behind the staged write, 4 cycles after its handshake | every write in the AW issue stage is earlier in AW order, which W data follows; the requirement's one cycle holds on AW for a hit that is free to issue |
| A write in the AW issue stage also waits for one handshake on AW, although a write hit can never pass it | the stage follows one rule on both channels; the wait is one cycle per staged write, because AWREADY is then low until the write has issued |
| A main-TLB answer that arrives while the downstream address register is full, and a transaction that uses the answer of another transaction's miss, are not held and wait as table entries | only an answer that meets a free register is held with AxREADY low; the specification states it |
| A PIN is sent again, without bound, after a stale walk answer or a dropped fill | neither can occur while the PIN executes, because commands run one at a time, a quiesce waits for the command in execution and a PIN waits for an active scan; a bound would end a PIN on a mapped page with FAULT. A main-TLB fault that reported a dropped fill for ever would stop the command queue, and nothing watches for it |
| A PIN fill of a page that is already pinned in another way of its set becomes a second pinned copy within the limit, or ends with LIMIT | the fill does not compare tags with its set. It needs a PIN lookup that skipped a page size just after the array's first pin, or a write that named another clean copy |
| The answer of a PIN that carries its walk's fill leaves the walker one cycle later | it is held for a cycle so that an invalidation in that cycle drops the answer's freshness and the fill together |
| A parked context request replays one cycle later after its directory walk ends, and a previous epoch reads empty in the second cycle after its last response | the context cache's replay grant and the TBU's per-epoch completions are registered for the clock; each costs one cycle of a context miss or of a SYNC's step 4 |
| A PRGR that a device needs before a waiting SYNC can complete hangs that SYNC when it is more than eight commands behind it or behind a second SYNC | a page response has no register path like RESUME's, so only the look-ahead of eight commands runs it early. The specification states the rule for software. `top_prq_races` shows that such a PRGR is not run early, and a copy of the sync-protocol model with a second SYNC deadlocks |
| A command of the look-ahead window that could not be read stops the search for early PRGRs behind it, and in a ring of fewer than 16 entries the window of RESUME and PRGR does not reach past the ring's end | the unread command may be a SYNC, and the command buffer takes its 16 slots in ring order. The specification states both |
| A port's next page request waits until its previous one has been recorded or answered | each port holds at most one reservation of its two-entry response buffer, which keeps each port's records in order. Page requests of different ports overlap up to the four-entry record buffer |
| An early PRGR is offered two cycles after the command queue's look-ahead first finds it | the look-ahead result and the command are registered in turn for the clock |
| SYNC step 2 sees the page-request unit's stale flags only because the main TLB reports an invalidation done a cycle after the router took its marker and step 2 is looked at a cycle later still | the spacing comes from registered signals and is not asserted. The sync-protocol model shows the record that a SYNC can miss without it (M4 in the protocol models) |

Checks that the release runs outside CI

| Item | Reason |
| --- | --- |
| `make synth`, `make pnr`, `make gatesim`, `make model` and `make model-variants` run outside CI | together they take over two hours. This landing changed no RTL. On the current RTL `make synth` ran at the four seeds given above and `make gatesim` on the default seed's netlist, and `make pnr` ran for the three units whose sources changed last (results above and in `syn/README.rst`). `make model` and `make model-variants` were not run on it, because neither protocol model covers those changes (the walk cache's invalidation scope, the replace hint of the main TLB and the quiesce busy flag); their figures below are from earlier RTL |
| `lgn_tbu`, `lgn_main_tlb` and `lgn_ptw` are laid out at reduced sizes only (`make pnr`), and the main TLB with a superpage array of 8 entries instead of 16 | at the shipped sizes they are past the 40,000 cells taken whole (`syn/README.rst`); the main TLB's victim stage reads its set state through a second set decoder, which took it to 40,893 cells at 256 sets and 16 superpage entries |
| The pipeline model's alternatives run cut down, with one address invalidation and no PIN, and `FORCE_ONLY_WHEN_FULL` also without lookups of the second page. `CLEAR_BEATS_FILL` ran clean in 1,356,586 states (267 s under heavy load) and `FORCE_ONLY_WHEN_FULL` in 765,657 states (225 s), each reaching the model's four cover points (`make model-variants`) | without PINs the fill hold and the PIN clash of the alternatives are checked only at the design's forced level. A copy of `FORCE_ONLY_WHEN_FULL` that kept the PINs ran clean but took 917 s of CPU |
| The pipeline model itself took 474 s in `make model` at a load of 7 to 13, past five minutes, and its variants `HOLD_READ_DATA` and `NO_PIN_ENTRY` took 472 and 302 s | it took 264 s on an idle machine before the page-request interface; its state count (4,594,631) did not change, and it was not cut further |
| The pipeline model keeps the PIN of release 1.0, which pins at its lookup | the PIN that is pinned as its fill is written, and its report to the command queue, are shown by the main-TLB proofs (`pin`, `pin_count`) and the unit and top-level tests, not by the model |
| Connections between units are timed by `make synth` of the whole design, and not after layout | every unit is laid out apart against the port delays of the constraints, and hold between units is never timed, because synthesis does not time hold |

Limits of the proofs, the reference model and the tests

| Item | Reason |
| --- | --- |
| No main-TLB lookup returns an entry that an invalidation covered is proved unbounded only at two sets, with page numbers, VMIDs and ASIDs from a reduced set (`make formal`, task `gone`) | with every value free, `gone_array` took 889 s and `gone_queues` ran past 900 s; simulation asserts the property and its helper invariants at every size |
| The TBU order proof covers a downstream slave that takes W beats behind their AW, with single-beat write bursts | these are limits of the proof's slave model, not AXI rules, and nothing asserts them; the AXI rules the proof assumes are asserted on every TBU's downstream port in simulation |
| Some helper invariants of the TBU order and epoch proofs are proved only and not run in simulation | they name the proof's slave model or its watched transaction, which simulation does not have; the invariants on the transaction table, the staged entries, the epoch counts and the per-ID counts run in every simulation that contains a TBU |
| The context-stage bound on port requests is proved for a port request that finds a free context miss-buffer entry | the entries equal the credits, so the specification states that a waiting request always finds one; this is not proved at the top level |
| The walker's cover of a nested Sv48x4 walk of 24 reads with every A and D set (`make formal`, task `reads_cover`) is reached in a fixed environment | with free memory answers neither solver decided the cover's depth of 150 steps within 15 minutes; the bound itself is proved with every input free |
| `top_cmd_storm` also passes on a design without the context-stage bound | the command queue reads at most four commands at a time, so a storm reaches about 0.09 commands a cycle and rarely holds a port request back; the bound is shown by the context-cache unit tests and proof |
| The main-TLB unit testbench reads design state (the fill-queue level and the array's forced-fill and scan choice) to decide when an operation must not wait, and its predictor-lane model reads the compare stage's hit | the port checks of the independent main-TLB testbench take neither from the design and check the same update rules |
| The independent walker testbench checks the 24-read bound only in its directed single walks | in its random traffic it cannot tell where one walk of a slot ends and the next begins; the walker proof and the top-level A/D tests cover the bound |
| The reference model predicts the reads of a walk exactly only when every walk-cache lookup misses, and with more than one restart it can differ from the block in which stage-2 pointers a walk reuses | the specification lets a walk start below any stage-2 non-leaf entry it has read, and tests arrange table pages that share none |
| The reference model predicts exact UTLB_HIT counts only for ports that use at most 32 pages | the specification gives no micro-TLB replacement rule |
| The reference model's walker-read counts after a quiesce take a used entry as held only while at most 32 pages and 4 contexts have been used, and are not predicted with prefetch on | the specification lets any unpinned entry be evicted at any time, and prefetches walk pages of their own |
| The model's quiesce prediction is told by the testbench how many commands were left at CQ_HEAD, whether the command there had been read, and whether an address was raised during the drain | the model runs commands at once and has no cycles |
| The reference model slows down as table edits accumulate | its search for legal answers loops over pairs of table epochs; `top_cmd_storm` writes its ring as plain memory to avoid it |
| The Spike cross-check covers stage-1 walks only | hardware A/D updating is not enabled on the hart, and its 56-bit physical addresses and memory map leave out PPN bits 53:46 and aligned 512 GiB leaves; the model's own tests cover these |
| The cover point of an invalidate-mode quiesce clearing a pinned entry cannot tell the quiesce flush from an INVAL_ALL | both reach the main TLB in the same form; the directed quiesce test is what produces it |
| The TBU unit testbench no longer checks the exact cycle in which a held translation is bound: it accepts an old translation presented one cycle later than a transaction that bypasses the issue stage may use it, one presented two cycles after a handshake on its channel that is bound one cycle earlier, and any presented after a stall that began by the flip | an entry issued through the stage is bound two cycles before its address appears and one that bypasses it one cycle before, and a chosen entry can wait in the stage while the port stalls, which the ports do not show; the proof's `a_bind_fresh`, also asserted in every simulation of the TBU, checks the binding exactly |
| The independent main-TLB testbench cannot tell from the ports whether a scan clear landed in a fill's victim cycle, nor which of an address invalidation's two probes ran first | races of a lost scan clear show only when an entry comes back, disappears or changes the pin count; an aliasing two-probe race closes the second gap, and the proof's `a_victim_state` covers the first |
| The top-level fill-set tests reach the victim and write stages' races by random timing and do not count them, and do not check which way a fill takes | the top level cannot see fills; the unit and independent main-TLB testbenches check every victim exactly and count each race |
| The context-cache proof's helper invariants of the registered replay grant are proved in the rules tasks only | the bound and wait tasks delete them and pass without them |
| The page-request unit's proof shows that no page request ends twice and none is lost while held, not that a held record is eventually written or answered | the proof is of safety properties. The unit and top-level tests reach every end. The helper invariants on the record buffer's rows are proved only and not run in simulation |
| That an early PRGR runs exactly once is proved in two pieces, the look-ahead's take and mark in `cmdq_fetch` and the head's retire in `cmdq`, joined through the mark bit that the `cmdq` harness cuts out | that a mark is set only by a take follows from the command buffer's structure and is not proved. The decode of the slot flags is checked in simulation only, because a proof that read the slot memory failed induction. Its counterexample was not shown to be reachable or unreachable |
| The TBU hint proof follows the watched transaction only up to the start of its local error response | beyond it the proof rests on the per-burst property and the skid buffer's FIFO proof. The beat-by-beat check of each transaction runs in simulation |
| The reference model cannot predict which port gets the last free slots of the page-request ring, and decides a PRGR when CQ_TAIL is written | the full-ring tests fill the ring from one port, and the tests send no page request on a port while a PRGR for it is pending |
| The one-cycle races of a page request's outcome against a change of PQ_CTRL.EN or a record write's error are not forced at the top level, and no top-level test has several record writes issued when an error arrives | `prq_unit` checks the outcome of such a race whenever its random traffic produces one, but does not count them, so how often they occur is not known. The specification states the outcome of each race |
| Some checks of `top_prq_races` count a record write as issued before a write error or a disable when its AWVALID rose by then, and accept a page request presented during a drain that is not taken at its first chance | a write whose AWVALID has risen cannot be withdrawn, and the test cannot hold the channel closed for the whole drain. The context miss buffer's 18 entries are reached by timing and not counted |
| An early PRGR's fields are compared with its command only by the command-queue unit testbench and the top-level tests | the proof's check of the offered payload repeats the register it is read from, and no bound assertion reads the command buffer |
| The reference model predicts PQ_STATUS.BUSY from the record writes seen on the walker port | a record queued inside the block before its write is issued is not visible at the ports, so tests wait for BUSY instead of predicting each cycle of it |
| The latency tests check most figures against their limit and not their exact value. `top_ports` FourPortsMissTogether checks neither that its four handshakes fall in one cycle nor the TLB counters. `top_latency` AddedLatency requires only one of its four main-TLB accesses to take more than a cycle, and its AW case is a same-page-filter hit. MissAfterPrefetch does not check the one added cycle that it prints. `top_ports_second_probe` accepts 5 to 8 SRAM reads | the figures in the documents are read from the lines these suites print, so a figure that moves within its limit fails no suite. A 1-cycle micro-TLB hit on AW is checked by `top_issue_stage` WriteHitsBehindStagedWrite |
| No mutant row was drawn on the lines added since the last draw | the rows whose lines moved follow them; a new draw adds rows that each must be killed or proved equivalent, and both waivers are taken |
| `lgn_main_tlb.sv` holds about 647 lines of logic, past the split size of about 600 | the PIN-fill report and the update port were moved into modules of their own; the remaining stages share the pipeline registers and were not split |
| `top_issue_stage` HitPastStagedReadAtFlip places the flip marker to within one cycle of the hit's handshake, and assumes walks of fixed length | the flip is not seen at the ports, and the test finds it from the staged read's downstream page |
| `top_dirty_fill` cannot see at the ports whether the fill of a write overwrote an unpinned clean entry, and assumes that an unpinned entry stays while its set has free ways | the specification gives no replacement rule; the pinned cases show a missing overwrite, and the unit testbenches of the micro-TLB and the main TLB check the overwrite exactly |
| The quiesce-exit checks of `top_reset` cannot fail from a missing start-up count alone | no unit needs a clock edge at the end of a hold in this RTL; the checker's `a_wake_hold` covers that part of the rule |
| The walker proof's `a_pin_fill` finds the PINs of a walk in the design's own waiter storage, and the independent walker testbench sends no PIN | only `a_pin_watched`, which follows one PIN, is independent of that storage, in one direction; the unit testbench's directed cases and the top-level PIN tests cover the rest |
| The command-queue proof assumes that the main TLB sends no fill report after a stale or faulted PIN answer, and the main-TLB proof that a PIN fill arrives only after the report of the one before | simulation asserts the second at the ports and the first only in part |
| The quiesce flush waits for the main TLB's, the context cache's and the walker's stale flags, not for the page-request unit's | no page request can be stale after the drain, because the drain waits for the page request in the central path and for every record write. This is reasoned and not tested |
| The check of refused PRGRs in `prq_unit` uses an upper bound | the testbench does not predict the cycle in which a dropped last=0 request frees its reservation |
| The sync-protocol model's page requests use one port and leave out quiesce, the context miss buffer's depth, context faults, process IDs, MSI and interrupts | the model is cut to the smallest size at which a page request, a PRGR and a SYNC collide. The top-level tests reach each left-out case, though not every one together with a PRGR and a SYNC. Quiesce is reached in `top_prq_races` QuiesceDeniedByPageRequest, QuiesceWithPageResponsesWaiting and QuiesceWithRequestInItsBuffer, and the context miss buffer's depth in ParkedContextMissesAfterQuiesce. Context faults are reached in `top_prq` AutomaticAnswers, process IDs in GroupsOnFourPorts and MixedTrafficWithBackpressure, MSI in PageQueueMsi, and interrupts in FullRing, RecordWriteError and PrgrToFullBuffer |

Features not yet built

| Item | Reason |
| --- | --- |
| Later work named by the requirements: hardware dirty logging, MSI remapping, parity with scrub on the TLB arrays, debug translation port | they follow the page-request interface, one feature at a time |
