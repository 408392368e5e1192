Design review
=============

The plan was reviewed before design work with only the requirements and
the plan at hand, by working concrete cases through it. DR1 to DR12 come
from that review. DR13 to DR17 come from a second review of the fixed
plan. DR18 to DR20 were found in the built design. The fix of DR18
changed the plan's priority at the context stage, that of DR19 the order
of accessed and dirty updates in a walk, and that of DR20 the main TLB's
update port. DR21 to DR30 come from a review of the pipeline stages that
were added so that the whole design meets its clock: the main TLB's
victim stage, the TBU's issue stage and its queued lookup-port requests,
the context cache's registered replay grant, the TBU's registered epoch
completions and the walker's slot payload without reset. That review had
the requirements, the plan and the changed microarchitecture, and no
RTL. Rows PR1 to PR5 come from a review of the page-request interface in
the plan, made with the requirements and the whole plan. DR31 and DR32
are faults of the built release, and DL4 comes from the review of dirty
logging in the plan. DR33 to DR42 come from a review of their fixes and
of the start-up count of the clock enables, made with the requirements,
the specification and a description of the changes, and no RTL. Rows M1 to M5
come from the protocol models, which the document "Protocol models"
describes. Each model variant undoes one decision and must show its
counterexample. Every finding below was confirmed and fixed in the plan,
or stated where no fix was made, and each row names the test or run that
covers it.

.. list-table::
   :header-rows: 1
   :widths: 6 34 12 28 20

   * - Label
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR1
     - Two devices of one guest run nested without process IDs, each
       with its own stage-1 tables, and use the same IOVA. With tags of
       kind, VMID and process ID the second device hits the first
       one's entry or joins its walk.
     - data corruption
     - The context supplies an ASID (from the process-table entry, or
       from the device context without process IDs). TLB and stage-1
       walk-cache tags, walk merging and the TLB's address-space
       invalidation use kind, VMID and ASID.
     - ``top_inval`` ReviewCase1SharedGuestDevices
   * - DR2
     - A write holds a micro-TLB translation while it waits behind a
       stalled or missing write. An invalidation and SYNC complete with
       no old-epoch transaction bound, then the write binds in the new
       epoch with the old frame. A stale response, or a same-page filter
       loaded from one, does the same.
     - data corruption
     - A held, unbound translation is discarded when the epoch moves
       on, and stale responses never fill the micro-TLB or a filter.
     - ``top_inval`` ReviewCase2HeldTranslation, ``tbu_unit``, ``tbu_ind``,
       ``make formal`` ``tbu_epoch`` bind_fresh (``a_bind_fresh``),
       ``tbu_fill`` (``a_stale_no_fill``), ``tbu_utlb``
       (``a_covered_no_hit``)
   * - DR3
     - A 2 MiB stage-1 page over 4 KiB stage-2 pages is split into 4 KiB
       nested entries in many sets. An invalidation of one stage-1
       address probes two sets and misses the rest, and a stage-2
       invalidation by GPA cannot find nested entries by probing.
     - data corruption
     - Nested entries record their stage-1 page size and invalidations
       match on it. Stage-2 invalidations scan, and stage-1 address
       invalidations scan while split entries may exist.
     - ``top_inval`` ReviewCase3SplitSuperpage, ``main_tlb_unit``,
       ``make formal`` ``main_tlb`` gone (``a_covered_gone``, unbounded,
       with its helper tasks and the cover task ``gone_cover``)
   * - DR4
     - A request reads the old context just before a context
       invalidation, or waits in the walker queue with it. It later
       hits or walks with the old context, is not stale, fills the
       TLBs, and the SYNC does not wait for it.
     - data corruption, reads of unreachable tables
     - Staleness belongs to requests, and an invalidation marks every
       request that entered the context stage before it. Context
       invalidation acts at the context stage, and SYNC waits until no
       stale request remains.
     - ``top_inval`` ReviewCase4ContextChangeInFlight, ``top_race``,
       ``make formal`` ``ptw`` slots (``a_stale_slot``, ``a_stale_held``,
       ``a_stale_answer``), ``ptw_queue`` (``a_head_stale``,
       ``a_stale_held``), ``ctx_cache`` (``a_no_stale_fill``)
   * - DR5
     - A directory walk completes but an unrelated invalidation drops
       its context-cache fill. Parked requests replay only on a written
       fill, so they wait forever and the port's credits leak.
     - hang
     - Parked requests replay when their directory walk completes,
       whether or not the fill was written.
     - ``top_inval`` ReviewCase5DroppedContextFill, ``ctx_cache_unit``
   * - DR6
     - A copy engine feeds write data from read data. The read stalls
       on a fault while the write is bound and issued. A SYNC waits for
       the write's B, and the RESUME for the read sits behind the SYNC
       in the ring.
     - hang
     - While a SYNC waits, the command queue executes the RESUME
       commands among the next eight. The head still moves in ring
       order.
     - ``top_inval`` ReviewCase6ResumeBehindSync, ``cmdq_unit``,
       ``make formal`` ``cmdq`` resume (``a_ahead_served``: a waiting SYNC
       never holds back a RESUME of the look-ahead)
   * - DR7
     - Quiesce arrives after an invalidation has run with its SYNC
       still in the ring. The drain ends, the block is quiesced with
       the SYNC unexecuted, and nothing wakes it.
     - hang
     - An enabled command queue with head not equal to tail denies the
       request at the end of the drain and raises QACTIVE while
       quiesced.
     - ``top_power`` ReviewCase7QuiescePendingCommands
   * - DR8
     - A streaming master with one ID enters a page that is not in the
       main TLB. The walk (165 cycles stage 1, 320 nested) cannot hide
       behind about eleven reads in flight, so throughput drops to 45
       to 62%, and writes get no cover at all.
     - missed target
     - Next-page prefetch from the same-page filter at a programmable
       distance. Prefetch answers fill the micro-TLB, and a faulting
       prefetch is dropped without a record.
     - ``top_perf`` StreamThroughput
   * - DR9
     - Credits are held for the whole walk. Four walks on one port
       block a fifth request that would hit the main TLB for 160 to
       310 cycles, and a port never has more than four misses in
       flight.
     - missed target
     - Credits return when a request leaves the main-TLB stage. The
       walker request queue holds every request that can be past that
       stage (4 x 16 + 1).
     - ``top_latency`` HitUnderWalks, ``xreq_arb_unit``,
       ``make formal`` ``main_tlb`` stage (``a_credit_owed``,
       ``a_credit_held``, ``a_walk_credit``), ``xreq_arb``
   * - DR10
     - Fills win the SRAM over lookups and second probes queue behind
       other ports, so a main-TLB hit takes 10 to 14 cycles under
       ordinary load.
     - missed target
     - Lookups and second probes take the SRAM before fills, sticky
       size bits skip sizes never filled, and the TBU loads its address
       register from the router register, for a base of 6 cycles.
     - ``top_latency`` AddedLatency
   * - DR11
     - A true miss reads both sizes, so cold streaming sits at one SRAM
       read per eight translations, and above it once prefetch and
       demand both look up.
     - missed target
     - Sticky size bits make a miss read one set, and prefetch answers
       fill the micro-TLB so demand accesses stay off the main TLB.
     - ``top_perf`` SramReadsPerTranslation
   * - DR12
     - The request arbiter and response router have no clock gate and
       run every cycle of an idle trace.
     - missed target
     - ``lgn_xreq_arb`` has its own clock gate, enabled by its inputs
       and the common hysteresis count.
     - ``top_perf`` IdleActivity
   * - DR13
     - A transaction holds an unbound translation through two SYNCs.
       The one-bit epoch is the same again after the second flip, so
       binding keeps a translation that the first SYNC's invalidation
       covered.
     - data corruption
     - A flip marker discards every translation held by an unbound
       transaction, which is then looked up again. The epoch serves
       only the outstanding counts.
     - ``top_inval`` ReviewCase13HeldThroughTwoSyncs, ``tbu_ind``, ``make model-variants``,
       ``make formal`` ``tbu_epoch`` bind_fresh (``a_bind_fresh``) and
       prev_empty (``a_prev_epoch_empty``, unbounded)
   * - DR14
     - A request parked on a context miss is marked stale by an
       invalidation. Its directory walk then fills nothing, its replay
       is still stale and misses again, and this repeats for ever.
     - hang
     - The waiters of a directory walk are replayed with the context it
       read and answered, stale if an invalidation passed, so they fill
       nothing and do not miss again. A parked request of another
       process ID is replayed as a new lookup. The next walk waits for
       the replays, and a replay enters the context stage before the
       next command, which bounds a context miss at 3 x (M + 1)
       directory reads.
     - ``ctx_cache_unit``, ``top_dir_progress``, ``make model-variants``
       (REPLAY_LOOKS_UP, COMMANDS_FIRST), ``make formal`` ``ctx_cache``
       (``a_ready_after_walk``, ``a_replay_wait``, ``a_start_wait``,
       ``a_miss_walks``)
   * - DR15
     - The TBU merges misses by page alone. A write waits on a read's
       pending entry, or on a prefetch, and the shared answer is a
       read-only translation, a fault or a dropped prefetch. The walker
       merges a write into a read walk by page, so D is never set.
     - wrong response, data corruption
     - A waiter sends its own request when the shared answer is a
       dropped prefetch, a fault or does not allow its access. The
       walker merges only requests with equal kind, VMID, ASID, 4 KiB
       page and access type.
     - ``top_inval`` ReviewCase15MissMergeFallback, ``tbu_unit``, ``make model-variants``,
       ``make formal`` ``ptw`` slots (``a_merge_key``, ``a_answer_once``,
       ``a_one_place``)
   * - DR16
     - A SYNC waits on a bound write that depends on a stalled read,
       and the RESUME for the read is more than eight commands behind
       the SYNC.
     - hang
     - The RESUME register acts at once, whatever the state of the
       command ring.
     - ``top_inval`` ReviewCase16ResumeRegister, ``cmdq_unit``, ``make model-variants``,
       ``make formal`` ``cmdq`` resume (``a_resume_order``, ``a_resume_pressed``)
   * - DR17
     - While quiesced the SoC stops the clock. QACTIVE comes from a
       flop, so a new upstream address or a CQ_TAIL write never raises
       it and the block is never woken.
     - hang
     - QACTIVE is the combinational OR of the upstream ARVALID, AWVALID
       and ``prq_valid`` inputs, ``apb_psel``, the command queue's
       pending flag and a registered busy flag, a stated exception to
       the rule that outputs come from flops.
     - ``top_power`` QuiesceWithWalksAndSync (QACTIVE while stopped),
       ``top_quiesce`` QactiveWhileStopped (CQ_TAIL write while stopped)
   * - DR18
     - Software issues invalidations back to back while a master
       streams. Commands and context replays always go ahead of new
       port requests at the context stage, so a port request can wait
       for as long as the stream lasts.
     - hang
     - A waiting port request is taken after at most four consecutive
       commands or replays, and a waiting command passes at most two
       other operations.
     - ``ctx_cache_unit`` (``test_cmd_stream``, ``test_replay_stream``),
       ``top_cmd_storm``, ``make formal`` ``ctx_cache`` wait tasks
       (``a_req_wait``, ``a_cmd_wait``)
   * - DR19
     - A nested Sv48x4 write walk with ADE=1 meets tables whose leaves
       all lack A and D. Each update of a table page's stage-2 leaf, and
       the D of the stage-1 leaf's table page, translates that page at
       stage 2 again, so the walk issues up to 44 reads against the
       requirements' 24.
     - missed requirement
     - A table page's stage-2 leaf gets its A before the stage-1 table
       read, and the walk keeps the leaf of its last table page for the
       D that the stage-1 leaf's update needs. A page is translated again
       only when the table-page array gave it, within the reads that the
       array saved. A walk issues at most 24 reads from its start or its
       last restart.
     - ``ptw_unit`` (``test_full_walk``), ``top_ad`` and
       ``top_ad_reduced`` (NestedCleanWalks, NestedCompareRestarts,
       NestedWarmTablePage, NestedFaultAfterEarlyAccess), ``ptw_ind``
       (``test_nested_updates``), ``make formal`` ``ptw`` reads
       (``a_read_bound``) and the cover task ``reads_cover``
   * - DR20
     - Fills of other contexts reach the main TLB in consecutive cycles
       while second-probe hits wait to move their context's size
       predictor. The updates wait for as long as the fills last, and
       with two waiting no second probe or new operation enters the
       stage.
     - hang
     - The update port carries a sticky lane and a predictor lane, so
       every update is on the port in the cycle after its event, with no
       queue and no hold-back of second probes.
     - ``main_tlb_unit`` (``test_updates_beside_fills``),
       ``ctx_cache_unit`` (``test_predictor``), ``main_tlb_ind`` phase
       ``fill runs``, ``make formal`` ``main_tlb`` update
       (``a_update_sticky``, ``a_update_predictor``, ``a_update_valid``)
   * - DR21
     - A read of one ID is chosen from the TBU's transaction table in
       cycle c and waits in the issue stage in c+1, when a micro-TLB hit
       of another ID arrives at its handshake. The hit cannot load the
       address register in c+1, joins the table and issues through the
       stage, 4 cycles after its handshake instead of 1.
     - missed target under traffic
     - None in the design. Registering the issue choice is what keeps
       the table's issue select off the handshake path. The
       specification states the 4 cycles and the condition for exactly
       1, and the known issues list the case.
     - ``top_latency`` HitAfterTableChoice (exactly 1 since DR31), AddedLatency
       (exactly 1)
   * - DR22
     - A main-TLB answer arrives in the cycle its channel chooses another
       ready entry. The owner waits for that entry and the stage, 2
       cycles more than alone, where release 1.0 cost 1. The plan said
       only "one cycle or more".
     - missed target (budget not stated)
     - The specification gives the 2 cycles. The hit stays within 10
       cycles.
     - ``top_latency`` AnswerAfterTableChoice (8 cycles), ``top_ports``
   * - DR23
     - A prefetch takes a miss-buffer entry and is queued, and a demand
       miss of AR or AW follows in the cycle it is sent. The request
       register takes the queued entry first, so the demand reaches the
       arbiter one cycle later.
     - missed target (budget not stated)
     - The specification states the cycle. The hit stays within 10
       cycles.
     - ``top_latency`` MissAfterPrefetch (7 cycles at the worst
       placement)
   * - DR24
     - The issue arbiter chooses an entry that holds a translation from
       before an invalidation in the cycle a SYNC's flip marker arrives.
       If the choice binds after the flip, the entry counts in the new
       epoch and issues on a covered frame after the SYNC completed.
     - data corruption if built that way
     - A transaction is bound in the cycle the arbiter chooses it, so an
       entry in the stage is already counted, and a binding never uses a
       translation that arrived in an earlier epoch.
     - ``make formal`` ``tbu_epoch`` bind_fresh (``a_bind_fresh``),
       ``tbu_unit``
   * - DR25
     - A PIN hits the PLRU way of a full set in the compare stage in the
       cycle a fill of that set is written. The fill takes the way and
       wins its own way in the row merge, so the PIN would answer OK for
       an entry that is gone.
     - missed rule
     - A fill in a free slot is not granted while a PIN compares in its
       set. A forced fill may take the way, and the PIN then counts as a
       miss and is retried. The microarchitecture now states both rules,
       which release 1.0 already had.
     - ``main_tlb_ind`` phase ``fill races`` (PIN of the victim way in
       the write cycle), ``main_tlb_unit`` (``test_fill_forwarding``)
   * - DR26
     - A scan clear or a PIN of the head's set is held for the cycle
       after the compare stage while the head is not granted. If the
       head's victim bits kept their old value, the held update would be
       lost, and the whole-row write of the fill would make a scanned
       entry valid again after its SYNC.
     - data corruption if built that way
     - A head that is not granted registers the bits with the held row
       applied again, so they always equal the row of its set.
     - ``make formal`` ``main_tlb`` gone_state (``a_victim_state``,
       ``a_victim_set_copy``), ``main_tlb_unit``
       (``test_fill_forwarding``), ``main_tlb_ind`` phases ``fill
       races`` and ``random fill races``
   * - DR27
     - A fill of a set is granted in the cycle an invalidate-all passes,
       and its row write brings back covered entries. A quiesce in
       invalidate mode leaves fills queued after its clear.
     - data corruption if built that way
     - No fill is granted in the cycle of any invalidation, every
       invalidation drops the queued fills, and the quiesce clear is an
       invalidate-all from the command queue.
     - ``main_tlb_ind`` phase ``fill races`` (invalidate-all beside a
       fill), ``top_quiesce`` QuiesceInvalidateMode
   * - DR28
     - The victim stage reads a set's state a cycle before the write
       stage writes it, and the pipeline model still chose the victim in
       the cycle of the write.
     - gap
     - The pipeline model has the victim and write stages, the held
       update and the fill forward, with variants that leave each out.
     - ``make model`` and ``make model-variants`` (``tlb_pipeline``)
   * - DR29
     - The plan did not say what the previous-epoch report shows in the
       cycle after a flip. Formed from the epoch before the flip, it
       would let a SYNC's step 4 pass with transactions still bound.
     - gap
     - The report is formed from the counts of the previous epoch after
       the flip and rises two cycles after its last response. It is
       never high while that epoch's count is not zero.
     - ``make formal`` ``tbu_epoch`` counter (``a_prev_empty``),
       prev_empty and events, ``a_flip_report`` of the TBU checker
   * - DR30
     - The walker's PTE stage names its slot by a registered select. If
       it used a stale flag copied in the cycle of the choice, a walk
       marked stale in that cycle would fill the TLBs.
     - gap
     - The stage reads the slot's state and stale flag in the cycle it
       uses them, and an invalidation in that cycle also stops the fills.
     - ``make formal`` ``ptw`` slots (``a_stale_slot``,
       ``a_stale_answer``), ``ptw_unit``
   * - PR1
     - A copy engine with PRE=1 has a write bound in epoch *e* whose data
       waits on a read that ended with the page-request hint. The ring
       holds a SYNC and then the PRGR for the read's page. The SYNC
       waits in step 4 for the write's B, the write for its data, the
       device for the page response, and the PRGR for the SYNC.
     - hang
     - A PRGR among the eight commands after a waiting SYNC runs early
       once that SYNC has sent its flip markers to every port, if no
       other SYNC lies between them. The head still moves in ring order.
     - ``top_prq_races`` CopyEngineSyncThenPrgr, ``cmdq_unit``,
       ``make formal`` ``cmdq`` prgr and ``cmdq_fetch``,
       ``make model-variants`` (NO_EARLY_PRGR)
   * - PR2
     - A device is asked to quiesce before it sends its page request.
       The drain takes no page request and waits for the device's bound
       write, which waits for the page response, and nothing denies the
       request.
     - hang
     - A page request presented during the drain, or one waiting in a
       request buffer, or a response waiting in a response buffer,
       denies the quiesce. While quiesced a page request asserts
       QACTIVE.
     - ``top_prq_races`` QuiesceDeniedByPageRequest,
       QuiesceWithPageResponsesWaiting, QuiesceWithRequestInItsBuffer
   * - PR3
     - A record write gets an error response, or software disables the
       ring with records queued. The tail never moves, so a later SYNC
       waits for ever and the device never gets its answer, and a write
       after the disable lands in memory that software has taken back.
     - hang, memory corruption
     - The automatic answer stays reserved until the record write is
       acknowledged. A write error stops the ring, and that record and
       every queued one become automatic answers (response failure for
       last=1), as do queued records when the ring is disabled. These
       count as done for the SYNC.
     - ``top_prq_races`` RecordWriteErrorAndDisable, ``top_prq``
       RecordWriteError and DisableWithRecordInFlight, ``prq_unit``,
       ``make formal`` ``prq`` flow, ``make model-variants``
       (SYNC_IGNORES_PRQ)
   * - PR4
     - After an invalidate-mode quiesce every port parks four context
       misses, a PIN parks as the 17th, and a page request parks as the
       18th in a 17-entry context miss buffer that has no stall path.
     - lost answer, hang
     - The context miss buffer holds the sum of all credits, 18.
     - ``top_prq_races`` ParkedContextMissesAfterQuiesce,
       ``ctx_cache_unit``
   * - PR5
     - A device under reset stops taking page responses with two
       buffered. The next PRGR for its port waits at the head of the
       command queue, and every guest's invalidations and SYNCs behind
       it wait too.
     - hang
     - A PRGR that finds its port's buffer full completes at once with
       CQ_STATUS.PRGR_FULL and the interrupt.
     - ``top_prq_races`` ResponsesRefusedWhilePrgrsArrive, ``top_prq``
       PrgrToFullBuffer, ``cmdq_unit``, ``prq_unit``,
       ``make model-variants`` (PRGR_WAITS_FULL)
   * - M1
     - A read faults in stall mode while the router is busy, so its stall
       response waits. Software sees the record and writes the RESUME
       register, and the RESUME reaches the port before the stall
       response, finds nothing stalled, and the transaction stays
       stalled for ever.
     - hang
     - The fault-record slot is reserved in the cycle the router accepts
       the stall response, and RESUME markers travel the port's response
       stream behind it, so the record can never be seen before the
       response is ahead of any RESUME.
     - ``make model-variants`` (RECORD_BEFORE_RESPONSE), ``top_faults``
       StallRetryAfterFix
   * - M2
     - Lookups every cycle keep the fill queue full while a scan step is
       due. A forced fill starves the scan, or a due scan leaves no room
       for the arriving fill, which may be the one that a waiting PIN
       needs.
     - missed rule (scan progress), lost PIN fill
     - Fills are forced with one free entry left, and a due scan step
       wins over a forced fill. A fill that finds the queue full is
       dropped, except the first that serves a waiting PIN, which takes
       one more entry.
     - ``make model-variants`` (FORCED_FILL_FIRST, NO_PIN_ENTRY),
       ``main_tlb_unit``
   * - M3
     - A lookup holds its SRAM read data behind a second probe while an
       invalidation scan clears the set and a fill rewrites the way. The
       held data then hits the invalidated entry.
     - data corruption
     - The read stage starts no probe behind an invalidation or a pending
       second probe, and read data that cannot move on is dropped and
       read again.
     - ``make model-variants`` (HOLD_READ_DATA), ``main_tlb_unit``
   * - M4
     - A page request's outcome leaves the router just ahead of the
       marker of the INVAL_CTX that follows a cleared PRE. If SYNC step 2
       looks while that marker is still in the router, the page-request
       unit has not yet marked the request stale, the SYNC completes, and
       the device's record is written after it.
     - ordering (record after the disabling SYNC)
     - Step 2 is looked at only after the invalidation's marker has left
       the router. The main TLB reports the invalidation done a cycle
       after the router took the marker, and the command queue looks at
       step 2 a cycle later still, so the page-request unit's stale flags
       already cover the request.
     - ``make model-variants`` (EARLY_STALE_CHECK), ``top_prq``
       PreClearedThenInvalidated
   * - M5
     - A copy engine's PRGR is written behind a second SYNC, or more than
       eight commands behind the waiting SYNC. It never runs early, and
       the first SYNC waits for the device for ever.
     - hang
     - No fix in the block: a page response has no register path. The
       specification requires software to write such a PRGR among the
       eight commands after its SYNC with no other SYNC between, and the
       known-issues list states the limit.
     - ``top_prq_races`` PrgrNotEarlyPastSecondSyncOrWindow
   * - DR31
     - A read hit whose handshake falls in the cycle after its channel
       chose a table entry finds the downstream address register taken
       by the staged entry, joins the table and issues through the issue
       stage, 4 cycles after its handshake.
     - missed target
     - A hit that is free to issue takes the register in its handshake
       cycle past the staged entry. The staged entry does not take the
       register in a cycle with a handshake, and the channel then holds
       AxREADY low until it has, so it waits at most once.
     - ``top_latency`` HitAfterTableChoice, ``top_issue_stage``,
       ``tbu_unit``, ``make formal`` ``tbu_order`` yield
   * - DR32
     - A PIN that misses walks, and the command queue sends it again so
       that its lookup pins the filled entry. Fills of other pages of the
       set evict the entry before each of the four resends, and the PIN
       ends with FAULT on a mapped page.
     - rule broken (PIN status)
     - The fill of the PIN's walk is written pinned, never dropped for a
       full fill queue, and the PIN completes from its fill. The resend
       loop is gone.
     - ``top_pin_fill_race`` (three seeds), ``main_tlb_unit``,
       ``main_tlb_ind``, ``ptw_unit``, ``cmdq_unit``, ``make formal``
       ``main_tlb`` pin and pin_count, ``cmdq`` pin, ``ptw``
   * - DL4
     - A read or a prefetch fills a clean entry of a page, and the
       write's dirty fill goes to another way. Every later lookup takes
       the lowest matching way, the clean one, so each micro-TLB miss of
       a write walks again, and a pinned clean entry never leaves.
     - missed target (throughput, walk efficiency, pinned latency)
     - A lookup prefers a matching entry that allows the access, and the
       fill of a write whose lookup matched an entry that failed only
       the D check overwrites that entry and keeps its pin. The same
       holds in the superpage array and the micro-TLB.
     - ``top_dirty_fill``, ``tbu_unit`` (directed_utlb_overwrite,
       directed_utlb_choice), ``main_tlb_unit``, ``main_tlb_ind``,
       ``make formal`` ``tbu_utlb`` (``a_one_entry_a_page``)
   * - DR33
     - With IDLE_HYST = 0 a quiesce exits. The start-up count turns every
       enable on in the first cycle after the hold ends, where the
       specification said that an enable is on only in active cycles, so
       a model counts one more gated idle cycle per exit.
     - rule broken (specification)
     - The specification states that every enable is on in the last
       cycle of reset and in the first cycle after a hold ends, that
       these cycles do not start the IDLE_HYST count and are not gated
       idle cycles.
     - ``top_reset`` ReadiesAfterResetAndQuiesce, ``top_power``,
       ``lgn_pwr_ctrl_chk`` (``a_wake_reset``, ``a_wake_hold``,
       ``a_enable_rule``) in every top-level simulation
   * - DR34
     - An answer arrives as its channel chooses another entry E. A free
       hit then makes E wait, E issues, and a second hit makes the
       answer wait in the stage. The answer issues 4 cycles later than
       alone, 11 cycles in all.
     - missed target
     - A free answer that meets a register with room and cannot take it
       holds AxREADY low until it has, and is the next entry chosen, so
       it takes at most 2 cycles more than alone.
     - ``tbu_unit`` directed_answer_held, ``top_issue_stage``
       AnswerInHandshakeCycle, ``make formal`` ``tbu_order`` answer
   * - DR35
     - With 31 reads outstanding and an entry in the issue stage, a free
       hit takes the register. The staged entry then issues as the 33rd
       transaction, or waits past its bound.
     - rule broken (outstanding limit)
     - No fix. Every accepted transaction holds one of the 32 table
       places from its handshake, so ARREADY is low in this case. The
       specification now says so.
     - ``lgn_tbu_chk`` (downstream transactions in flight) in every
       simulation that contains a TBU
   * - DR36
     - The old binding sentence binds a head-of-order table entry that
       holds a translation, the new one binds table entries only in the
       issue stage. A flip marker that meets such an entry has two
       readings. A free hit also did not wait for a same-ID read still
       sending its local error response.
     - rule broken (specification)
     - A transaction is bound when it is chosen to issue, and a free hit
       needs no earlier same-ID read in the table, a read sending its
       error response included.
     - ``make formal`` ``tbu_epoch`` bind_fresh (``a_bind_fresh``),
       ``top_issue_stage`` HitPastStagedReadAtFlip and
       SameIdHitBehindStagedRead
   * - DR37
     - An invalidation of a VMID starts its scan, and the next command,
       a PIN of a page of that VMID, walks. Its pinned fill lands in a
       set that the scan has not reached and the PIN completes OK, then
       the scan clears the pinned entry.
     - rule broken (PIN lost)
     - The command queue sends a PIN only when no TLB invalidation is
       active. A PIN fill that an active invalidation covers is written
       unpinned and reported dropped, so the PIN is sent again.
     - ``cmdq_unit``, ``main_tlb_unit``, ``main_tlb_ind_seed120``,
       ``make formal`` ``cmdq``
   * - DR38
     - A privileged read of a page with U=0 starts a walk, and a PIN, an
       unprivileged read, attaches to it. The PIN fails its own check and
       ends with FAULT, but the walk's fill is written pinned.
     - rule broken (pin count)
     - No fix. A request attaches only to a walk with its whole key,
       which holds the privilege bit, SUM, the A/D update enable and the
       prefetch flag, so the PIN starts a walk of its own, and every
       request on a walk gets the walk's status. The specification now
       lists the key.
     - ``ptw_unit`` (a privileged read and a PIN of a U=0 page, a
       prefetch and a PIN of a page with A clear), ``make formal``
       ``ptw`` (``a_merge_key``, ``a_pin_fill_ok``)
   * - DR39
     - A write matches only a clean 1 GiB entry, and its walk now gives a
       2 MiB leaf after a table change. The fill cannot overwrite the
       superpage entry from the set-associative array.
     - data corruption if followed literally
     - The fill overwrites the named entry only when it belongs in the
       same array and set, and takes a victim otherwise.
     - ``main_tlb_unit``, ``main_tlb_ind``
   * - DR40
     - A write matches an unpinned clean superpage entry, and a PIN of
       another page then takes that entry as its victim and pins it. The
       write's fill would overwrite the pinned entry.
     - rule broken (pin lost)
     - The rule that a fill takes a victim when its named entry has been
       pinned since the lookup holds in the superpage array too.
     - ``main_tlb_unit``, ``main_tlb_ind``
   * - DR41
     - A set holds two pinned ways, one a clean copy of page P. A PIN
       with WRITE=1 of P overwrites the pinned clean way. Read literally,
       the limit gives LIMIT, and the entry is said not to be pinned.
     - rule broken (PIN status)
     - A fill that overwrites a pinned entry of its own page adds no pin,
       and LIMIT is given only when a pin would be added.
     - ``top_dirty_fill`` WritePinOfCleanPin, ``main_tlb_unit``
   * - DR42
     - A write's fill overwrites micro-TLB entry k in the cycle in which
       an instruction fetch hits k's old contents. The fetch reads its
       page through the index registered at its handshake, one cycle
       later, and could take the new page, which forbids execution.
     - data corruption (if the page were read late)
     - No fix. The micro-TLB keeps the old translation of an entry written
       in the handshake cycle for the next cycle, and the hit uses it.
     - ``tbu_unit`` directed_utlb_overwrite_race
