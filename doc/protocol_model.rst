Protocol models
===============

The invalidate-and-sync contract is checked on two small Murphi models
before its RTL is written. ``model/sync_protocol.m`` follows the
messages between the command queue, the central pipeline, the walker,
the response router, one TBU and memory. ``model/tlb_pipeline.m``
follows the main-TLB pipeline cycle by cycle. Both are explicit-state
models run by rumur at the smallest size at which requests collide.
``make model`` runs them outside CI.

Running the models
------------------

``make model`` needs the Debian package ``rumur`` and a C compiler, and
installs nothing. It generates each verifier into ``build/model``,
compiles it with ``-O2 -mcx16 -lpthread``, runs it on three threads
and prints the states explored. It fails when rumur or the compiler is
missing, when either model reports an error, or when the variant of
DR13 below does not report its counterexample. A cover point that a
run never reaches is an error as well. Rumur runs with
``--deadlock-detection stuck``, so a state with no enabled rule is an
error. The finished state of ``sync_protocol.m`` has an empty rule of
its own, so that it is not taken for a deadlock.

``make model-variants`` builds every variant of the table in
`Findings`_. A variant is the model with one constant set to true,
which undoes one decision. Each must report the property named in the
table, and the target fails if it reports anything else or nothing.

.. list-table:: Targets
   :header-rows: 1
   :widths: 25 75

   * - Target
     - Runs
   * - ``model``
     - both models as specified (must be clean) and the DR13 variant
       (must fail on the old frame)
   * - ``model-variants``
     - every variant of the findings table, each of which must fail on
       its own property, and the ``CLEAR_BEATS_FILL`` and
       ``FORCE_ONLY_WHEN_FULL`` alternatives, which must be clean and
       reach every cover point

Message model
-------------

``sync_protocol.m`` is asynchronous. Each rule is one step of one unit,
and any enabled rule may fire next, so every interleaving of the units
is explored. A message that its receiver does not expect in its present
state is an error (a response that no transaction waits for, a RESUME
for a transaction that is not stalled, a flip report that no SYNC waits
for).

The model contains the following units.

Memory
   The device context and the leaf PTE of page P. Page P maps the old
   frame read-write until software remaps it to the new frame,
   read-write or read-only. Software can instead switch the device
   context to new tables, in which page P maps the new frame. Page Q
   keeps one frame in both tables, and it is either mapped or unmapped
   from the start so that walks can fault.

Software
   It remaps page P and writes an INVAL (by address for page P, or of
   the whole context), or it switches the device context and writes an
   INVAL of the context. Two SYNCs follow in the ring. The fault handler
   consumes a fault record and resumes the transaction, which is
   terminated. In the second start state software instead starts a
   stream of INVAL commands of the context at a time of its choosing,
   described below.

Command and fault queues
   The ring holds up to five commands. A SYNC runs the five steps of
   the architecture in order, and while it waits the RESUME commands
   within the look-ahead are executed early and later skipped. The
   look-ahead is one command, standing in for eight, so a RESUME written
   behind the second SYNC is out of its reach. The APB RESUME register
   acts at once. The fault queue has one record slot, in stall mode,
   and a fault that finds the slot taken terminates its transaction.

Central pipeline
   Arbiter, context stage with a one-context cache that starts empty,
   context miss buffer, directory walker, main-TLB stage with a fill
   queue, and stale flags on every request from the context stage until
   the router accepts its response. A request that misses in the context
   cache waits on the directory walk in flight, or on the next walk when
   an invalidation has passed the context stage since the walk in
   flight started. A walk reads the device context at one instant and
   fills the cache later, unless an invalidation has passed the context
   stage meanwhile. When it completes, its waiters replay with the
   context that it read and keep their stale flags, and the other parked
   requests replay as new lookups. The next walk starts only when no
   replay is left. Commands enter the context stage ahead of replays and
   replays ahead of new requests, except that after a command a waiting
   replay goes first. An invalidation takes effect atomically as it
   passes the main-TLB stage. Its filter and scan are in the pipeline
   model.

Walker
   Two walk slots. A request attaches to an active walk of the same
   context, page and access type whose requests are stale exactly when
   it is, otherwise it takes a free slot. A walk reads the PTE at one instant. On completion every
   request of the walk gets a response that waits for the router, a
   fresh translation is queued as a fill, and a fault reserves the
   record slot (stall) or terminates.

Response router
   One FIFO per port holding responses, invalidation markers, flip
   markers and RESUMEs in the order accepted.

TBU
   Two upstream transactions, each a read or a write to page P or Q
   with AXI ID 0 or 1. A write may depend on the earlier read for its
   data (a copy engine). The micro-TLB starts with the old translation
   of page P. The miss buffer lets a miss to a page already pending wait
   on that entry. Held translations, the one-bit epoch with its two
   outstanding counts, binding at the head of ID order and for writes at
   the head of AW order, the flip and invalidation markers, local error
   responses behind earlier same-ID traffic and downstream transactions
   in flight are all modelled.

Invalidation stream
   Once the stream has started, an INVAL of the context always waits at
   the context stage, and every directory walk completes only after one
   has passed it, so no walk fills the cache. Transactions are reads.
   The stream's invalidation markers pass the main-TLB stage one at a
   time, which only shortens the router queue. Software does not remap
   or switch tables and writes no SYNC. New requests cannot enter
   behind the stream, so the stream checks requests that reached the
   context stage before it started.

The model leaves out more than one port and the per-port credits, the
same-page filter and next-page prefetch, eviction from either TLB,
pinning, the walk cache, stage 2 and nested walks, accessed and dirty
updates, invalidations other than by address and by context, a RESUME
that retries, a full fault queue beyond its one slot, MSI writes and
quiesce. The same-page filter follows the micro-TLB's fill and clear
rules, so it adds no message of its own. All requests have one device
ID and process ID, so a parked request replays as a new lookup only when
it missed behind an invalidation, never for another process ID, and no
directory walk faults. The liveness property shows that a context miss
completes under the stream, but not the specification's bound of
3 x (M + 1) directory reads.

.. list-table:: Properties of ``sync_protocol.m``
   :header-rows: 1
   :widths: 40 60

   * - Property
     - Checked as
   * - No transaction is issued downstream with the old frame after a
       SYNC behind the invalidation has completed
     - assertion at binding
   * - A SYNC completes only when no old-frame transaction is in flight
       downstream
     - assertion at completion
   * - No old translation is in the micro-TLB, the main TLB or the
       fill queue once such a SYNC has completed
     - invariant
   * - A write is never issued through a read-only translation
     - assertion at binding
   * - A fault is reported only for an access that the page table
       denied at some time while the transaction was pending
     - assertion at the TBU
   * - Every transaction gets exactly one response, and every response
       and RESUME reaches a transaction that waits for it
     - assertions, unexpected-message errors
   * - The outstanding counts equal the bound transactions of each
       epoch
     - invariant
   * - Stale and fresh requests never share a page walk
     - assertion at walk completion
   * - No walk reads the old context's tables once a SYNC behind the
       context invalidation has completed
     - assertion at the PTE read
   * - No deadlock
     - rumur's stuck-state detection
   * - From every reachable state outside the stream, a state in which
       every transaction has its response and every command has executed
       can be reached
     - rumur liveness property ``all work completes``
   * - From every reachable state, also under the stream, a state can be
       reached in which no request is in the context stage, parked or
       waiting to replay
     - rumur liveness property ``context misses complete``

Pipeline model
--------------

``tlb_pipeline.m`` has one rule, the clock, and each firing is one
cycle. Its parameters are the input of that cycle, which is nothing, a
lookup of page A (4 KiB or 2 MiB predicted first), a lookup of page B,
a PIN of page A (4 KiB first), an address invalidation of page A or an
invalidate-all, the fill that the walker
delivers in that cycle, and whether that fill is the first to serve a
PIN that went to the walker. An old fill of page A can arrive only until
the first invalidation has entered the context stage, because after that
every walk of the old table is stale. A fill can arrive in every cycle,
as the specification allows. A PIN's fill is marked only when it finds
the queue full, and two such fills are at least two cycles apart,
because the second PIN goes to the walker after the first fill.

The array has two sets of two ways. Each set has a row of flops (a
valid and a pinned bit per way and one victim bit, which stands in for
the PLRU bits) and an SRAM tag per way. A fill takes the lowest invalid
way, else the way of the victim bit when it is not pinned, else the
lowest unpinned way. A hit or a fill points the victim bit at the other
way. A scan clear or an invalidate-all leaves the cleared ways without a
tag, so a valid way without a tag is an invalidated entry that came
back. Page A has an old and a new 4 KiB entry in set 0 and a new
2 MiB entry in set 1. Page B is never filled, so its lookups miss both
probes and only load the SRAM. The pipeline has a context stage, a
read stage that owns the SRAM access of a first probe, and a compare
stage. A first-probe miss takes a second probe of the other size from
the compare stage, and the read stage starts no first probe while the
compare stage holds an invalidation or a request waiting for its second
probe. The fill queue holds three entries and one more for the fill of
a waiting PIN. A fill that finds three entries and none leaving is
dropped, unless it serves a waiting PIN. An invalidation takes effect
in the cycle that it leaves the compare stage. No fill is written in
that cycle, and the queue and the fill arriving in it are dropped. From
then on the filter treats every page-A hit as a miss until the scan has
read both sets and cleared what matched, one cycle after each read. A
second invalidation waits in the compare stage until the first has
finished. An invalidate-all clears every row in its cycle and starts no
scan.

Every update of a row has the RTL's timing. The compare stage writes
the whole row of the set it read in the cycle before, on a hit (victim
bit moved off the hit way) or a PIN (way pinned), and the scan writes
the row of its set with the matching ways cleared. A PIN that hits is
answered OK, unless the set already has one pinned way and the hit way
is not it (the design's limit of two pinned ways in four), and a PIN
that misses walks.

A fill passes a victim stage and a write stage. In every cycle the
victim stage registers the row of the set of the entry that will be the
head of the queue in the next cycle: the present head while it is not
granted, the entry behind it when the head is written and two or more
are queued, and the arriving fill otherwise. A waiting head keeps the
bits that its write stage would have used in that cycle. A row update
of the cycle is held for one cycle and replaces the registered bits in
the next one when it is of the head's set. A fill written in the cycle
is forwarded into the registered bits when the next head is of its
set. The write stage is the cycle in which the head is granted. It
takes the victim way from the registered (or held) bits and writes the
row from the same bits, or from the row update of the same set in that
cycle when there is one, with its own way valid and unpinned and the
victim bit moved off it. An update merged into a fill is not held.

A fill in a free slot waits while a PIN compares in its set. A forced
fill does not wait, and when it is of the PIN's set the PIN is treated
as a miss and walks, because the fill may take the PIN's way.

One SRAM access is granted each cycle, in this order.

.. list-table:: SRAM priority
   :header-rows: 1
   :widths: 10 90

   * - Rank
     - User
   * - 1
     - the scan, when it has had no SRAM cycle in the last three
   * - 2
     - a fill, when the queue holds two of its three entries (the
       design's seven of eight) or more
   * - 3
     - a second probe
   * - 4
     - a first probe
   * - 5
     - the scan, in a free cycle
   * - 6
     - the oldest queued fill, unless a PIN compares in its set

The model leaves out the superpage array, tree PLRU beyond one victim
bit, the size predictor and its sticky bits, the count of pinned ways,
operations that pass the stage unchanged (bypass and context errors),
and the router. The scan length is two sets, not 512. The
specification's rate of at most one dropped fill in four cycles is not
checked. The PIN's own fill is the marked fill of the clock rule, not a
walk of the PIN operation.

To stay within five minutes, PINs are sent only until the first
invalidation enters, and an invalidate-all is sent only as the one
invalidation of a run. No PIN therefore compares while a scan runs or
after an invalidate-all, and no address invalidation comes before or
after an invalidate-all.

The two alternatives are cut further. Each sends exactly one
invalidation, by address, and no PIN. Both change only how fills meet
the scan and the full queue, and a second invalidation repeats the same
scan. The second invalidation and the invalidate-all are therefore left
out, and the model as specified checks their own rules. The marked fill
of a waiting PIN is still sent, so the extra entry is used. Without PIN
operations no way is pinned, and the fill hold and the PIN clash of
decision 17 are checked only at the design's forced level. The
``FORCE_ONLY_WHEN_FULL`` alternative also sends no lookup of page B,
so only page-A lookups that miss their first probe load the SRAM with
second probes. A copy of that alternative that kept the PINs ran clean
in 3,471,622 states (75,038,434 rules fired) but needed 917 seconds of
processor time.

Every clean run of the pipeline model must reach the following cover
points, which show that the cases the alternatives reorder still occur.

.. list-table:: Cover points of ``tlb_pipeline.m``
   :header-rows: 1
   :widths: 45 55

   * - Cover point
     - Reached when
   * - ``forced fill yields to the scan``
     - a forced fill and a due scan want the same SRAM cycle
   * - ``fill written to a way that the scan clears``
     - a scan clear and a fill write of the same way fall in one cycle
   * - ``fill dropped at a full queue``
     - a fill finds the queue full with none leaving
   * - ``fill of a waiting PIN takes the extra entry``
     - the marked fill finds the queue full and is queued

The model also leaves out two registers of the RTL whose effect it
cannot observe. The compare stage and the scan take the row of their
set from the flops in the cycle of the update, not from the copy
registered in the read cycle with that cycle's update forwarded. The
two are equal, because the SRAM port admits no fill in the read cycle.
The reset of the victim bits and of the held update by an invalidate-all
is not modelled. An invalidate-all passes in a cycle without a grant or
a row update, and drops the queue and the arriving fill, so the next
head's bits are read from the cleared rows and no held update survives
it.

.. list-table:: Properties of ``tlb_pipeline.m``
   :header-rows: 1
   :widths: 55 45

   * - Property
     - Checked as
   * - A lookup that entered behind an invalidation never hits the old
       entry
     - assertion at compare
   * - No old fill is queued once an invalidation has passed, and no old
       entry is valid once it has finished
     - invariants
   * - The scan gets at least one SRAM cycle in four
     - assertion
   * - The first fill that serves a waiting PIN is never dropped
     - assertion at the fill queue
   * - While an operation is in the read or compare stage, one is
       answered at least every 12 cycles in which no fill arrives
     - assertion on a cycle counter
   * - While the queue is not empty, the bits that the write stage would
       use (held or registered) equal the row of the head's set
     - invariant
   * - No entry cleared by an invalidation becomes valid again
     - invariant (a valid way always has a tag)
   * - A PIN answered OK still holds its entry, valid and pinned, until
       an invalidation passes
     - invariant

Rumur's deadlock check adds nothing here, because the clock is always
enabled. The progress counter stands in for it. It counts only cycles
without a fill, because forced fills hold the SRAM for as long as the
walker delivers one in every cycle, and with every cycle counted the
model reports that the pipeline made no progress. In the design such a
run of fills is bounded, because walks start only from requests that
have passed the main-TLB stage.

Decisions
---------

The models had to fix the following rules, which the specification
must state.

1. A main-TLB hit whose permissions do not allow the access is treated
   as a miss and walked, as in the micro-TLB, because the entry may
   predate a table edit that added the permission.
2. The stale flag is set on requests from the context stage until the
   router accepts their response. A response already accepted is not
   marked, and it reaches the TBU ahead of the invalidation marker.
3. An invalidation that enters the context stage while a directory walk
   is in flight stops the walk's fill, and a request that misses after
   it waits on the next walk. The waiters of the walk still replay with
   the context that it read, and keep their stale flag, so a context
   miss completes however many invalidations arrive. The next walk starts
   only when every replay of the last one has left, and after a command a
   waiting replay goes before the next command. A parked request that
   was not a waiter replays as a new lookup, which clears its stale
   flag.
4. A walk's requests are all stale or all fresh. A fresh request
   attaches only to a walk whose requests are fresh.
5. A translation that reaches a transaction at the head of its order
   is bound in that cycle, and a transaction that becomes the head
   binds in the cycle it does.
6. A RESUME, from the register or from the ring, reaches the TBU
   through the port's response stream. The fault queue makes a stall
   record visible (moves its tail) only after the router has accepted
   the stall response. This is finding M1.
7. A fault record's slot is released when software consumes the
   record, not when the transaction is resumed.
8. A RESUME in the ring is executed early only within the look-ahead
   and only while a SYNC waits. Software that has a SYNC pending
   resumes through the RESUME register.
9. The TBU reports the drained previous epoch once per flip marker.
10. An invalidation takes effect in the cycle that it leaves the
    main-TLB compare stage. No fill is written in that cycle, and the
    fill that arrives in it is dropped with the queue.
11. The SRAM priority is the one in the table above. A fill is forced
    when the queue has one free entry left, and a scan that is due wins
    over a forced fill. A fill that finds the queue full with none
    leaving is dropped, which costs only a later walk, except the first
    fill that serves a PIN gone to the walker, which takes one more
    entry. This is finding M2.
12. The read stage starts no first probe while the compare stage holds
    an invalidation or a request waiting for its second probe. Read data
    of a lookup that still cannot move into the compare stage, because
    the request ahead missed its first probe in the same cycle, is
    discarded and the set is read again. This is finding M3.
13. A scan clear and a fill write of the same way in one cycle may be
    ordered either way. The ``CLEAR_BEATS_FILL`` alternative runs clean,
    because a lost fresh fill is only a later miss.
14. Fills may be forced only when the queue is full. The
    ``FORCE_ONLY_WHEN_FULL`` alternative runs clean, because the fill
    that finds the queue full is dropped and a PIN's fill still finds its
    extra entry free.
15. The victim stage registers the row of the next head's set, and a
    waiting head keeps the bits that its write stage would have used.
    A row update is held for one cycle and taken by the head of its set
    (V1, V2), and a fill is forwarded to the next head of its set (V3).
16. A fill writes the row from the row update of its set in that cycle
    when there is one, and that update is then not held (V4).
17. A fill in a free slot waits while a PIN compares in its set (V5). A
    forced fill of that set does not wait, and the PIN is then answered
    as a miss and walks (V6).

Findings
--------

The four fixes of the second design review (DR13 to DR16) are part of
the message model as specified, and each variant below removes one.
The fix of DR14 is now decision 3, which bounds a context miss under any
number of invalidations, and its two variants remove one half of it
each. The models found three further faults. M1 is an ordering that the
architecture leaves open and that loses a RESUME. M2 is a conflict
between two rules of the architecture (a fill is never lost, and a scan
cycle at least one in four), which the rule that drops a fill finding
the queue full resolves, except for the fill that a waiting PIN needs.
M3 is a hazard in an implementation choice that the architecture leaves
open.

V1 to V6 are the rules of the main TLB's victim and write stages
(decisions 15 to 17). Each variant removes one of them.

.. list-table::
   :header-rows: 1
   :widths: 8 30 26 36

   * - Label
     - Variant constant
     - Model
     - Property reported without the fix
   * - DR13
     - ``FLIP_KEEPS_HELD``
     - ``sync_protocol.m``
     - old frame used after its SYNC completed
   * - DR14
     - ``REPLAY_LOOKS_UP``
     - ``sync_protocol.m``
     - liveness property ``context misses complete`` violated
   * - DR14
     - ``COMMANDS_FIRST``
     - ``sync_protocol.m``
     - liveness property ``context misses complete`` violated
   * - DR15
     - ``MERGE_BY_PAGE``
     - ``sync_protocol.m``
     - write issued through a read-only translation, or fault reported
       for an access that the page table allowed
   * - DR16
     - ``RING_RESUME_ONLY``
     - ``sync_protocol.m``
     - deadlock
   * - M1
     - ``RECORD_BEFORE_RESPONSE``
     - ``sync_protocol.m``
     - RESUME for a transaction that is not stalled
   * - M2
     - ``FORCED_FILL_FIRST``
     - ``tlb_pipeline.m``
     - scan got no SRAM cycle in four
   * - M2
     - ``NO_PIN_ENTRY``
     - ``tlb_pipeline.m``
     - fill that serves a waiting PIN dropped
   * - M3
     - ``HOLD_READ_DATA``
     - ``tlb_pipeline.m``
     - lookup behind an invalidation hit the entry it covers
   * - V1
     - ``NO_HELD_UPDATE``
     - ``tlb_pipeline.m``
     - victim bits differ from the row of the head set
   * - V2
     - ``HELD_ONE_CYCLE``
     - ``tlb_pipeline.m``
     - victim bits differ from the row of the head set
   * - V3
     - ``NO_FILL_FORWARD``
     - ``tlb_pipeline.m``
     - victim bits differ from the row of the head set
   * - V4
     - ``NO_FILL_MERGE``
     - ``tlb_pipeline.m``
     - entry cleared by an invalidation valid again, or PIN answered OK
       lost its entry
   * - V5
     - ``NO_FILL_HOLD``
     - ``tlb_pipeline.m``
     - PIN answered OK lost its entry
   * - V6
     - ``NO_PIN_CLASH``
     - ``tlb_pipeline.m``
     - PIN answered OK lost its entry

Counterexamples as tests
------------------------

Each counterexample below is written as a test. Page P maps frame F0
and is cached in the port's micro-TLB, and software remaps it to F1
before it writes the commands. Page Q is unmapped where a fault is
needed, and the context is in stall mode.

DR13, held translation across two SYNCs
   Stimulus: a write W0 to page Q, then a write W1 to page P, both
   before software writes the commands, so that W1 hits the micro-TLB
   and waits behind W0 in AW order. W0 faults and stalls. Software
   writes INVAL for page P and two SYNCs, and writes the RESUME register
   for W0 only after the second flip marker.
   Expected: W0 gets SLVERR, W1 is looked up again and issued to F1.
   Seen without the fix: W1 is issued to F0 after the first SYNC has
   completed.

DR14, context miss under invalidations
   Stimulus: with the context cache cold, a read to page Q parks on the
   context miss. The command queue then offers an INVAL of the context
   in every cycle, so one enters the context stage during every
   directory walk.
   Expected: the read replays with the context of its walk, marked
   stale, and is answered.
   Seen when the waiters look the cache up again (``REPLAY_LOOKS_UP``):
   no walk fills the cache, and the read parks and replays for ever.
   Seen when commands always go before replays (``COMMANDS_FIRST``): the
   read's replay never enters the context stage.

DR15, merge by page
   Stimulus: page P is remapped read-only and the INVAL and SYNC have
   completed. A read and then a write to page P arrive while the read's
   miss is pending.
   Expected: the read completes through F1 and the write faults.
   Seen without the fix: the write takes the read's read-only answer and
   is issued downstream. With the write first, the read takes the
   write's fault.

DR16, RESUME behind the look-ahead
   Stimulus: a read to page Q stalls. A copy-engine write to page P,
   whose data follows the read's data, is bound and issued. The ring
   holds INVAL, SYNC, SYNC, and the fault handler adds its RESUME behind
   them, beyond the look-ahead of the first SYNC.
   Expected: with the handler using the RESUME register, the read gets
   SLVERR, the write completes and both SYNCs complete.
   Seen with ring RESUME only: the first SYNC waits in step 4 on the
   write, the write on the read, and the read on the RESUME (deadlock).

M1, RESUME ahead of its stall response
   Stimulus: a read to page Q faults in stall mode. The router is kept
   busy (responses for the other ports) while the stall response waits
   for it. The fault handler polls the fault-queue tail and writes the
   RESUME register as soon as the record is visible.
   Expected: the read gets exactly one SLVERR and nothing hangs.
   Seen when the record may become visible first: the RESUME reaches the
   TBU before the stall response, for a transaction that is not yet
   stalled. In hardware the RESUME would find nothing to resume, and the
   read would stall for ever.

M2, forced fill against the scan
   Stimulus (main-TLB unit test): lookups every cycle that need second
   probes, walker fills arriving in every cycle, a PIN of a page that
   misses and goes to the walker, and an address invalidation whose scan
   becomes due in a cycle in which the queue is full and the PIN's fill
   arrives.
   Expected: the scan reads in that cycle, and the PIN's fill takes the
   extra entry. Another fill in its place may be dropped.
   Seen: when the forced fill wins, the scan goes four cycles without
   the SRAM. Without the extra entry (``NO_PIN_ENTRY``), the PIN's fill
   is dropped and the PIN does not find its entry when it is sent
   again.

M3, held read data
   Stimulus (main-TLB unit test): the old entry of page A is in set 0
   way 0. An invalidation of page A passes. Lookup L misses its first
   probe, and lookup R of page A directly behind it reads set 0 in that
   same cycle. L's second probe is then delayed by forced fills and scan
   cycles while R waits with its data. Meanwhile the scan clears set 0,
   a fresh fill of page A writes set 0 way 0, and the scan finishes.
   R then compares.
   Expected: R misses or hits the new entry.
   Seen when R keeps its read data: R hits the old entry, because its
   held tag matches and the valid bit of the way is set again.

V1 to V3, registered victim bits
   Stimulus (main-TLB unit test): set 0 holds one valid way. A lookup
   of set 0 hits in the cycle in which the victim stage registers set 0
   for the next head. A PIN then hits set 0 while that head waits
   ungranted behind the PIN's second probe. Two fills of set 0 arrive in
   consecutive cycles with the queue empty.
   Expected: every fill's row and victim are those of its set at the
   start of its write cycle, and the two fills take two ways.
   Seen without the held update (``NO_HELD_UPDATE``): the head keeps the
   victim bit from before the hit. Seen when the held update is taken
   only in its own cycle (``HELD_ONE_CYCLE``): the pin is lost from the
   waiting head's bits one cycle later. Seen without the fill forward
   (``NO_FILL_FORWARD``): the second fill finds its way invalid and
   writes over the first.

V4, fill merged with a row update
   Stimulus: an address invalidation of page A passes while set 0 holds
   page-A entries and a fill of set 0 is queued. The scan clear of set 0
   lands in the cycle in which that fill is written.
   Expected: the cleared ways stay invalid, and the fill's way is valid.
   Seen without the merge: the fill writes the row from the bits
   registered before the clear, and the cleared entry is valid again.

V5 and V6, PIN against a fill of its set
   Stimulus: set 0 is full and its victim bit points at way 0, which
   holds page A. A PIN of page A compares in set 0 while a fill of set 0
   heads the queue, once with the queue below the forced level and once
   with it at that level.
   Expected: the fill in a free slot waits a cycle and then takes way 1.
   The forced fill is written, and the PIN misses and walks.
   Seen without the fill hold (``NO_FILL_HOLD``) or without the clash
   (``NO_PIN_CLASH``): the fill takes way 0, and the PIN is answered OK
   for an entry that is gone.

Results
-------

.. list-table:: Runs of ``make model`` and ``make model-variants``
   :header-rows: 1
   :widths: 40 18 18 12 12

   * - Model or variant
     - States
     - Rules fired
     - Seconds
     - Outcome
   * - ``sync_protocol.m``
     - 3,232,977
     - 9,937,030
     - 139
     - clean
   * - ``tlb_pipeline.m``
     - 4,594,631
     - 85,560,067
     - 264
     - clean
   * - ``tlb_pipeline.m``, ``CLEAR_BEATS_FILL``
     - 1,356,586
     - 19,432,376
     - 267
     - clean
   * - ``tlb_pipeline.m``, ``FORCE_ONLY_WHEN_FULL``
     - 765,657
     - 11,604,510
     - 225
     - clean
   * - ``sync_protocol.m``, ``FLIP_KEEPS_HELD``
     - 606,580
     - 1,793,390
     - 10
     - DR13 found
   * - ``sync_protocol.m``, ``REPLAY_LOOKS_UP``
     - 2,830,266
     - 8,716,512
     - 122
     - DR14 found
   * - ``sync_protocol.m``, ``COMMANDS_FIRST``
     - 3,226,789
     - 9,918,120
     - 116
     - DR14 found
   * - ``sync_protocol.m``, ``MERGE_BY_PAGE``
     - 784,385
     - 2,297,512
     - 6
     - DR15 found
   * - ``sync_protocol.m``, ``RING_RESUME_ONLY``
     - 2,251,071
     - 6,842,459
     - 20
     - DR16 found
   * - ``sync_protocol.m``, ``RECORD_BEFORE_RESPONSE``
     - 21,062
     - 52,004
     - 0
     - M1 found
   * - ``tlb_pipeline.m``, ``FORCED_FILL_FIRST``
     - 1,661,220
     - 23,417,412
     - 77
     - M2 found
   * - ``tlb_pipeline.m``, ``NO_PIN_ENTRY``
     - 3,403,923
     - 61,415,488
     - 213
     - M2 found
   * - ``tlb_pipeline.m``, ``HOLD_READ_DATA``
     - 4,109,680
     - 57,272,368
     - 203
     - M3 found
   * - ``tlb_pipeline.m``, ``NO_HELD_UPDATE``
     - 47,574
     - 82,093
     - 0
     - V1 found
   * - ``tlb_pipeline.m``, ``HELD_ONE_CYCLE``
     - 257,881
     - 1,393,158
     - 5
     - V2 found
   * - ``tlb_pipeline.m``, ``NO_FILL_FORWARD``
     - 29
     - 30
     - 0
     - V3 found
   * - ``tlb_pipeline.m``, ``NO_FILL_MERGE``
     - 1,024,204
     - 12,474,188
     - 39
     - V4 found
   * - ``tlb_pipeline.m``, ``NO_FILL_HOLD``
     - 98,836
     - 351,509
     - 1
     - V5 found
   * - ``tlb_pipeline.m``, ``NO_PIN_CLASH``
     - 155,247
     - 493,392
     - 1
     - V6 found

The runs shared the eight cores with other jobs at a load average
between 2 and 13, so the times vary from run to run. A clean run
explores the whole state space and always reports the same counts. A
run that finds an error stops at the first one, so its counts depend on
thread timing, and ``MERGE_BY_PAGE`` and ``NO_FILL_MERGE`` can report
either of their two properties. ``REPLAY_LOOKS_UP`` and
``COMMANDS_FIRST`` explore their whole state space before they report,
because rumur decides a liveness property after exploration.

``make model`` took about 6 minutes 40 seconds, compiles included, and
both models finished within five minutes. After the page requests were
added it took 602 seconds at a load average between 7 and 17, and
``tlb_pipeline.m``, unchanged, took 394 seconds of it. The
``sync_protocol.m`` rows are from that run and from the model's
variants run one by one after it. The ``tlb_pipeline.m`` rows are from
``make model-variants`` after the change, except the six V variants,
which were run one by one through their ``model-run-`` targets. With
the cover points of the pipeline model, ``make model`` took 708 seconds
at a load average between 7 and 13 and reported the same counts.
``tlb_pipeline.m`` took 474 seconds of it, so at that load the model as
specified runs past five minutes.
The nine variants of ``tlb_pipeline.m`` were then run again one by one
through their ``model-run-`` targets, and each reported its property.
``HOLD_READ_DATA`` needed 5,960,086 states and 472 seconds to find M3,
and ``NO_PIN_ENTRY`` 3,293,312 states and 302 seconds to find M2.

The two alternatives ran side by side through their ``model-run-``
targets, with the cut described in `Pipeline model`_, at a load average
between 14 and 27. ``CLEAR_BEATS_FILL`` used 245 seconds of processor
time and ``FORCE_ONLY_WHEN_FULL`` 154, compiles included. A copy of
``CLEAR_BEATS_FILL`` with one more cover point explored the same states
in 101 seconds at a load average between 8 and 14.

Copies of the cut alternatives with one variant constant set as well
still report that variant's property, so the cut keeps the cases that
the two rules decide. With ``FORCE_ONLY_WHEN_FULL``, ``NO_PIN_ENTRY``
reported a dropped PIN fill after 389,103 states and
``FORCED_FILL_FIRST`` a scan without an SRAM cycle in four after
391,314. With ``CLEAR_BEATS_FILL``, ``NO_FILL_MERGE`` reported an entry
cleared by an invalidation valid again after 257,726 states. These
copies are not targets.

Page requests
-------------

``sync_protocol.m`` follows the page-request interface in start states
of its own, next to the release-1.0 ones. In three of them the device
context has PRE set, page Q is unmapped, and the port's master
is a copy engine. It reads page Q and then writes page P with the data
of that read, and the write hits the micro-TLB, so it can be bound and
issued downstream before the read has its data. The read page-faults,
the walker answers with the hint instead of a fault record, and the TBU
ends the read with SLVERR behind its ID order. The device then asks for
page Q. The ring of page-request records starts free, full with a
record of another device, or disabled, one start state each. In the
fourth a device under reset has two page responses waiting
in its port's buffer and takes neither, and the command ring holds a
PRGR for its port.

The page-request runs add the following to the units of the message
model.

Device
   It sends a group of one or two page requests through its port's
   one-entry request buffer, the last one with last=1, and waits for
   the group's response. Success retries the read from its micro-TLB
   lookup. Any other code ends the read with an error, which also gives
   the copy engine's write its data.

Page-request unit
   A buffered request enters the central path while the unit holds its
   credit and the port's response buffer can take one more response,
   and that entry is reserved for it. The request has a request slot of
   its own in the central path, so it is arbitrated, looked up at the
   context stage, parked, replayed and marked stale as a translation
   request is, and it passes the main-TLB stage unchanged. Its outcome
   leaves the router in the port's order. A context with PRE=1, an
   enabled ring without a write error, and a free slot queue a record.
   Every other outcome answers a request with last=1 automatically
   (invalid request, response failure, or success for a full ring) and
   drops one with last=0. A queued record's write is issued and then
   acknowledged with OKAY or an error. The tail moves on OKAY while the
   ring is enabled. An error sets the write-error flag, and the error,
   an OKAY after the ring was disabled, or disabling the ring while the
   record waits to be issued each turn the record into an automatic
   answer. An invalidation marker that leaves the router marks the held
   record stale, and step 2 of a SYNC waits while a stale record is
   held. The response buffer holds two responses.

Software
   The page-request handler reads the visible record and frees its
   slot. For a record with last=1 it maps page Q and writes a PRGR with
   code success to the command ring. Software may disable the ring at
   any time. It either remaps page P and writes an INVAL of the page and
   one SYNC, or clears PRE in the device context and writes an INVAL of
   the context and one SYNC.

Command queue
   A PRGR runs in ring order, or early while a SYNC waits, when it is
   within the look-ahead, no other SYNC lies between, and the SYNC's
   flip marker has reached the port. A PRGR that finds its port's buffer
   full, counting the reserved entry, completes with PRGR_FULL and puts
   nothing in the buffer.

The page-request runs leave out more than one port, so the record
buffer never holds more than one record and records of two ports never
interleave. The ring has one slot and the record has no fields. Also
left out are MSI writes and interrupts, quiesce (PR2), the depth of the
context miss buffer (PR4), context faults, process IDs, software that
clears the write error or enables the ring again, and PRGR codes other
than success. The device under reset is a start state rather than a
state reached from a running device.

.. list-table:: Properties of the page-request runs
   :header-rows: 1
   :widths: 55 45

   * - Property
     - Checked as
   * - Every page request that the device sends ends exactly once: its
       record is written and the tail moved, it is answered
       automatically, or it is dropped, and only a request with last=0
       is dropped
     - assertions at each end, and the liveness property
       ``all work completes``
   * - An automatic answer always finds the entry reserved for it
     - assertions
   * - Every page response reaches a device that waits for one
     - unexpected-message error
   * - No record of a device is written after the SYNC that followed
       clearing its PRE and invalidating its context
     - assertion at the tail move
   * - A record is never written into a slot that software has not read
     - assertion at the tail move
   * - No deadlock, and all work completes
     - as for the release-1.0 runs

Page-request decisions
~~~~~~~~~~~~~~~~~~~~~~

1. A SYNC leaves step 1 only once the markers of its invalidations have
   left the router. The page-request unit marks a held request stale in
   the cycle a marker leaves, so a request whose outcome left the router
   just ahead of the marker is not yet stale while the marker waits.
   When step 2 looked in that window, the model wrote a record of the
   device after the SYNC that cleared its PRE had completed. The command
   queue meets the rule by timing. The router takes the marker in the
   cycle of ``inval_done`` and delivers it in the next, and the queue
   evaluates step 2 one cycle after its count of accepted markers has
   reached zero. A queue that evaluates step 2 in the cycle of
   ``inval_done`` would break it. The rule also applies to the release-1.0
   runs, whose state count it lowers.
2. An early PRGR waits until the SYNC's flip marker has reached the
   port, and not only until it has been sent. Because of decision 1 both
   readings of step 3 give the same result in the model, since the
   invalidation markers have left the router before the flip is sent.
3. The handler of the full-ring run frees the slot of the other
   device's record at a time of its choosing. Until then every request
   with last=1 is answered with success while page Q is still unmapped,
   and the device retries, faults and asks again. Liveness holds
   because the slot is always freed in the end.
4. Page-request runs write one SYNC. A PRGR behind a second SYNC never
   runs early, so the loop of PR1 hangs when software has two SYNCs
   queued ahead of the PRGR. A run with a look-ahead of two and a second
   SYNC in the page-request start states reported that deadlock in
   60,006 states. A PRGR more than eight commands behind the waiting
   SYNC hangs in the same way. The specification states the rule that
   software must follow to avoid both cases, and the model leaves them
   out.

Page-request findings
~~~~~~~~~~~~~~~~~~~~~

The model found decision 1 (M4) and the hang behind a second SYNC of
decision 4 (M5). M4 is a timing rule that the specification leaves
implicit, and M5 is a case that its rule for early PRGRs does not
cover. Each variant below removes one decision, and
``make model-variants`` runs them with the others.

.. list-table::
   :header-rows: 1
   :widths: 8 30 62

   * - Label
     - Variant constant
     - Property reported without the fix
   * - PR1
     - ``NO_EARLY_PRGR``
     - deadlock
   * - PR3
     - ``SYNC_IGNORES_PRQ``
     - record of a device after the SYNC that disabled its page
       requests
   * - PR5
     - ``PRGR_WAITS_FULL``
     - deadlock
   * - M4
     - ``EARLY_STALE_CHECK``
     - record of a device after the SYNC that disabled its page
       requests

Page-request tests
~~~~~~~~~~~~~~~~~~

The device context has PRE set and page Q is unmapped in each test
below, unless the test says otherwise.

PR1, PRGR behind a waiting SYNC
   Stimulus: PQ_CTRL.EN is set and the ring is empty. Page P is
   cached in the port's micro-TLB, and software remaps it and writes an
   INVAL of page P and a SYNC. A copy engine reads page Q and writes
   page P with the data of that read, and the write is bound and issued
   before the SYNC sends its flip marker. The read ends with SLVERR and
   RUSER[0]=1, and the device sends a page request with last=1 for
   page Q. When the record appears, software maps page Q and writes the
   PRGR behind the SYNC.
   Expected: the SYNC reaches step 4, the PRGR runs early, the device
   receives code 0 and reads again, the write receives its data and its
   B response, and the SYNC completes.
   Seen without the early PRGR: the SYNC waits in step 4 for the write,
   the write for the read, the device for its response, and the PRGR
   for the SYNC.

PR3, record write behind the disabling SYNC
   Stimulus: the context cache is cold and the memory model holds back
   the B response of page-request record writes. A read of page Q
   misses the context cache, and its directory walk reads the context
   with PRE set. Software then clears PRE and writes an INVAL of the
   context and a SYNC. The read replays with the context of its walk,
   ends with the hint, and the device sends a page request with
   last=0, which is recorded. The record write is issued before the
   INVAL executes, and its B response is held back until the SYNC would
   otherwise have completed.
   Expected: the SYNC completes only after the tail has moved, and no
   record of the device appears after it.
   Seen when step 2 ignores the page-request unit: the SYNC completes
   while the record write is in flight, and the tail moves after it.

M4, outcome just ahead of the invalidation marker
   Stimulus: as for PR3, with the INVAL of the context reaching the
   router in the cycle after the page request's outcome, so that the
   marker follows the outcome directly.
   Expected: the record is marked stale when the marker leaves the
   router, and the SYNC completes only after the tail has moved.
   Seen when step 2 looks while the marker is still in the router: the
   record is not yet stale, the SYNC completes, and the tail moves
   after it.

PR5, PRGR for a device that takes no responses
   Stimulus: the device holds ``sp_prs_ready`` low with two page
   responses in its port's buffer. Software writes a PRGR for that
   port, then an INVAL and a SYNC.
   Expected: the PRGR completes at once with CQ_STATUS.PRGR_FULL and
   IRQ_STATUS.PRGR_FULL set, and the INVAL and the SYNC complete.
   Seen when a PRGR waits for room: the PRGR stays at the head of the
   ring and the SYNC never completes.

Page-request results
~~~~~~~~~~~~~~~~~~~~

.. list-table:: Runs of the page-request model
   :header-rows: 1
   :widths: 40 18 18 12 12

   * - Model or variant
     - States
     - Rules fired
     - Seconds
     - Outcome
   * - ``sync_protocol.m``, page-request start states only
     - 235,735
     - 914,786
     - 14
     - clean
   * - ``sync_protocol.m``, ``NO_EARLY_PRGR``
     - 198,958
     - 565,663
     - 3
     - PR1 found
   * - ``sync_protocol.m``, ``SYNC_IGNORES_PRQ``
     - 221,014
     - 628,079
     - 4
     - PR3 found
   * - ``sync_protocol.m``, ``PRGR_WAITS_FULL``
     - 673
     - 838
     - 0
     - PR5 found
   * - ``sync_protocol.m``, ``EARLY_STALE_CHECK``
     - 228,844
     - 661,196
     - 1
     - M4 found

The run of the whole model is in `Results`_. The first row is a copy
of the model without the release-1.0 start states, so the release-1.0
runs now hold 2,997,242 states, against 3,189,222 before decision 1.
The variants ran through their ``model-run-`` targets. The release-1.0
variants of ``sync_protocol.m`` were run again after the change, and
each still reports its property. The run with two SYNCs of decision 4
was also a copy of the model and is not a target.
