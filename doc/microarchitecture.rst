Lignite-IOMMU microarchitecture
===============================

The block splits translation into a fast path at each port and a shared
slow path. Every upstream port has a translation buffer unit (TBU) that
sits in the address path and answers most transactions from its own
micro-TLB in one cycle. Misses go through a request arbiter to one
central pipeline, which holds the context cache, the main TLB and the
hand-off to an eight-slot page-table walker with its walk cache. The
command queue feeds software's operations into the same pipeline, the
fault queue reports faults back to software, and all of the block's
own memory traffic leaves through one memory interface on the walker
port.

::

   s0..s3 ──► lgn_tbu x4 ─────────────────────────────────────► m0..m3
                │  ▲
                ▼  │ responses, markers
             lgn_xreq_arb
                │  ▲
                ▼  │
   lgn_cmdq ─► lgn_ctx_cache ─► lgn_main_tlb ─► lgn_ptw ◄─► lgn_walk_cache
                                     ▲   fills    │
                                     └────────────┤
                                     lgn_fltq ◄───┘ faults

   lgn_cmdq, lgn_ctx_cache, lgn_ptw, lgn_fltq, lgn_prq ─► lgn_mem_if ─► mw_axi (64-bit)
   lgn_regs (APB4, counters, irq)      lgn_pwr_ctrl (clock enables, Q-channel)

   s0..s3 page requests ─► lgn_prq ─► lgn_xreq_arb (fifth requester)
   s0..s3 page responses ◄─ lgn_prq ◄─ outcomes (router), PRGR (lgn_cmdq)

There is one clock and one synchronous reset. The quiesce request is
the only asynchronous input and passes through a synchronizer wrapper.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 16 50 34

   * - Module
     - Job
     - State
   * - ``lgn_tbu`` (x4)
     - Upstream slave and downstream master of one port: micro-TLB,
       same-page filters, next-page prefetch, miss buffer, per-ID and
       AW ordering, local error responses with the page-request hint,
       epoch counts.
     - 32-entry fully associative micro-TLB with four context slots,
       16-entry miss buffer, tracker for 32 downstream transactions.
       The three sizes are parameters of the unit.
   * - ``lgn_xreq_arb``
     - Grants one request per cycle among the ports and the page-request
       unit while they hold a credit, routes responses and markers back
       to each port in the order it accepted them, and hands the outcome
       of a page request to the page-request unit.
     - Credit counters, one response register.
   * - ``lgn_ctx_cache``
     - Maps {device ID, process ID} to a context, walks the two-level
       directory and the process table, and keeps the size predictor of
       each context.
     - 16-entry fully associative cache, 18-entry miss buffer.
   * - ``lgn_main_tlb``
     - Selects the operation that enters the pipeline, looks up the
       set-associative and superpage arrays, pins entries and PIN fills
       and reports each PIN fill to the command queue, filters hits
       against an active invalidation and scans.
     - 8 SRAM macros of 256 x 128 bits, 16-entry superpage array, valid,
       pinned and tree-PLRU bits in flops, fill queue of eight.
   * - ``lgn_walk_cache``
     - Stage-1 non-leaf entries, stage-2 non-leaf entries, and stage-2
       results for the table pages of stage 1.
     - Three 16-entry fully associative arrays.
   * - ``lgn_ptw``
     - Eight concurrent walks, merging, A/D updates, fault
       classification.
     - 8 walk slots, 65-entry request queue whose payload is held in
       four 64 x 64 register-file macros and one entry of flops, with its
       stale flags in flops.
   * - ``lgn_cmdq``
     - Fetches the command ring, issues invalidations, pins, resumes and
       page responses, and sequences SYNC with its MSI.
     - Command buffer with eight look-ahead entries.
   * - ``lgn_fltq``
     - Reserves record slots, writes records, reports overflow and
       sends the fault interrupt or MSI.
     - Free-slot count, record buffer.
   * - ``lgn_regs``
     - APB4 slave, configuration and status of the command, fault and
       page-request queues, interrupt, performance counters.
     - Registers.
   * - ``lgn_pwr_ctrl``
     - Per-unit clock enables, idle hysteresis, Q-channel handshake.
     - Hysteresis counters, Q-channel state.
   * - ``lgn_prq``
     - Page-request and page-response channels of the four ports, the
       page-request ring's record writes, automatic answers, PRGR
       delivery, its MSI.
     - One-entry request buffer and two-entry response buffer per port,
       four-entry record buffer, ring tail.
   * - ``lgn_mem_if``
     - Only master of the walker port: round-robin read and write
       arbitration, fixed ID map, AtomicCompare.
     - Outstanding table per ID.

Every RAM sits behind ``lgn_sram_sp`` (single port, no write mask, a
behavioural model in simulation and the ASAP7 macro in synthesis),
every clock gate behind ``lgn_clock_gate`` and every synchronizer behind
``lgn_sync``. Units are connected through SystemVerilog interfaces with
modports, the top level ``lgn_iommu`` has flat ports, and shared types
and widths live in ``lgn_pkg``.

Translation buffer unit
-----------------------

The TBU compares every AR and AW against its micro-TLB in the
handshake cycle and loads the downstream address register on a hit.
The compare and the hit are the only logic between the upstream
address and a flop. The register takes the untranslated address, and
the physical page of the hit is read from the micro-TLB by the
registered entry index one cycle later, driven straight to the
downstream port in that cycle and kept in the register after it. A
fill of the handshake cycle that writes over the hit entry leaves the
old translation in a copy of its own for that read. Everything else
that follows the lookup takes the registered copy as well: the
translation held in the table, the miss-buffer match and allocation,
the table state of a transaction that was not loaded downstream, the
filter loads, the prefetch trigger, the epoch count of a transaction
loaded at its handshake and the event counts. Until then the table
entry is new, which no other logic reads but the same-ID check that
keeps a later transaction behind it. A flip marker in that cycle drops
a hit that the registered copy would make ready, as it drops ready
entries, because an invalidation marker of the handshake cycle may not
have removed the entry before the compare.

The micro-TLB keeps the {device ID, process ID} of up to four contexts
in slots, and each entry names its slot by one bit, so a lookup
compares its context once per slot and each entry compares its page
number and one slot bit. A fill takes the slot of its context or a
free one; while at most one slot is free, the entries of a used slot
are dropped in turn, so a fill never waits and a free slot is always
there.

An entry of the page gives a hit only when its permissions, and D for a
write, allow the access. A fill drops every other entry of its context
whose pages overlap its own, so at most one entry of a page is present,
and the hit and the entry index read one cycle later need no priority
choice. A miss whose lookup found the entry of its page, one that did
not allow the access, keeps that entry's index in its miss-buffer
entry, and its fill writes that entry instead of a victim. This is the
case of a write to a page that a read or a prefetch filled without D,
and of a privileged access to a page that only user accesses have
used. The dirty translation then takes the place of the clean one, and
no other entry is evicted. The index can be stale when the answer
arrives, because the entry may have been invalidated or replaced in
the meantime. The fill then evicts whatever the entry holds, which is
harmless because no entry is pinned, and the overlap drop still leaves
one entry of the page. Any other fill takes the first free entry, else
the entry under a round-robin pointer, which moves only on such fills.

Each channel also keeps its last translation as a same-page filter, so
a master that stays in one page costs no micro-TLB compare at all. A
filter hits under the same rule as an entry, so a filter that holds a
translation without D, or one not yet used privileged, leaves the
access to the micro-TLB compare. When
the filter moves to a new page it sends a prefetch for the page one or
two pages ahead, whose answer fills the micro-TLB before the master
gets there. The page that entered the filter is registered first, and
the distance is added to that copy in the next cycle, so that no add
follows the registered lookup in its own cycle. The carry into the
upper page bits is formed by a prefix tree of AND gates. The prefetch
is offered to the table's lookup port three cycles after the handshake
of a hit that enters a new page, or three cycles after the answer of a
miss that does. Table lookups go ahead of it, and a later new page of
the same channel replaces a prefetch that is still waiting. The query
of the table's lookup port is chosen one cycle ahead, from the table's
next lookup and the next state of the prefetch registers, and
registered together with the flag of the prefetch it takes, so the
micro-TLB compare of that port starts from a flop.

A miss, a transaction that has to wait for its turn, and a prefetch
each take one of 16 miss-buffer entries, shared by both channels. The
three ports of the lookup may each take an entry in one cycle. The
k-th of them takes the free entry whose rank among the free entries
below it is k, and the ranks come from a prefix tree of counts that
saturate at three, which keeps the depth and the fan-out of the free
flags low in front of every entry's write. A miss
to a page that is already pending waits on that entry instead of
sending a second request. Reads keep per-ID order and writes keep AW
order, because the TBU holds no write data. Translations of queued
writes are still requested in parallel.

The miss buffer's request register takes a queued entry first, else a
new miss of AR or AW straight from its registered lookup. A miss of the
table's lookup port or a prefetch is always queued first and sent one
cycle later, because its grant follows the micro-TLB compare of the
table's query in the same cycle.

Each channel issues from the transaction table through an issue stage
(``lgn_tbu_issue``). The arbiter's one-hot choice among the eligible
entries is registered there, and in the next cycle the stage reads the
chosen entry's address fields and translation and loads the downstream
address register. The stage holds its entry while the port does not take
the register, and the arbiter chooses again only when the stage moves, so
the table still issues one transaction a cycle on each channel. Ready
entries go first, then the owner of this cycle's answer. The owner
bypasses the stage and is loaded straight from the answer when the stage
is empty, no entry is ready and its channel has no address handshake in
that cycle. Otherwise it enters the stage.

A hit at the handshake goes straight to the address register when the
register has room and its order lets it go. A read may go when no earlier
read of its ID is unissued in the table or waits in the AR stage. A write
may go when every earlier write has passed and the AW stage is empty, so
AW order never changes. A table entry chosen in the same cycle enters the
stage. The staged entry does not take the register in a cycle with an
address handshake on its channel, and such a handshake decides this
whether or not it hits, which keeps the micro-TLB compare off the
arbiters, the stage and the table state. The staged entry yields when
such a handshake falls in a cycle in which the register has room. A
registered flag then holds the channel's AxREADY low from the next cycle
until the entry has taken the register, so the entry is loaded in the
cycle after its yield, or later only while the register is full, and it
yields at most once.

The owner of an answer that is free to issue but misses a register with
room in its arrival cycle, behind the chosen or staged entry or a
handshake, is held in the same way. The stage records it one-hot, and
its channel's AxREADY stays low from the next cycle until it has taken
the register. When it enters the stage in its arrival cycle it is loaded
in the next. When it waits ready in the table, the arbiter is given it
as its only request in the next cycle, so it enters the stage then and
is loaded one cycle later, two after its arrival. While the register is
full the flag stays set and the entry keeps its place. A held entry
that a flip returns to the lookup state before it is chosen drops the
flag. The flag is decided by the handshake and never by the micro-TLB
compare, and it reaches the arbiter only through its register.

An entry in the stage counts as issued for the order of later transactions, except that a read
hit waits for a staged read of its ID. Write data is forwarded only once
its AW has left the stage.

The TBU binds a transaction to its translation when it becomes
eligible to issue, and counts bound transactions per one-bit epoch
until their last response. A transaction is bound in the cycle the
arbiter chooses it, so an entry that waits in the issue stage is
already bound and counted in the epoch of that cycle, also when it yields
to a hit. Its address is presented two cycles after that choice, three
after a yield, or later while the port stalls. A hit loaded at its
handshake is bound in that cycle, and in one cycle a read can bind both a
hit and a table entry. The completions of a
cycle are registered per epoch and taken off the counts in the next
cycle, to keep the downstream response IDs off the counts. A count is
never low, and the previous-epoch report rises in the second cycle
after the last response of its epoch. An invalidation marker
from the router clears matching micro-TLB entries and both filters in
the cycle it arrives. A flip marker toggles the epoch and drops every
translation still held by an unbound transaction.

An answer with the page-request status terminates its owner exactly as a
fault does, and the transaction table keeps one hint bit per entry for the
local error response. The bit is written with every answer that an entry
takes as owner of its miss-buffer entry and cleared when the entry is
allocated, so only a terminated entry can hold it. It travels with the ID
and length of a terminated read into the register of the error burst, and
with the ID of a terminated write into the B buffer, so RUSER is set on
every beat of that burst and BUSER on its B through the same output
registers as the rest of R and B. A transaction that waits on the miss-buffer
entry of another looks up again after an answer it cannot use, as after a
fault, and gets the hint with the answer to its own request. Responses from
downstream and the other local errors carry user 0, and the downstream user
inputs are not read. A prefetch answered with the page-request status is
dropped like a prefetch fault.

Request arbiter and response router
-----------------------------------

Each port has four credits, the command queue has one for PIN
requests, and the page-request unit has one (PRQ_CREDITS). A credit
returns when its request leaves the main-TLB stage, whether it was
answered there or handed to the walker, so a port with walks
outstanding still reaches the main TLB. The credit of a page request
comes back with ``credit.page_req`` set and never counts for its port.
The context miss buffer has 18 entries, one per credit, and the walker
request queue has 65 entries, one per miss-buffer entry of every port
plus the pin, because a page request never reaches the walker. Neither
can overflow, so the pipeline never stalls and responses to the TBUs need
no ready signal.

The four ports and the page-request unit are served round robin in the
order port 0 to port 3, then the page-request unit, so a waiting
requester with a credit is passed by at most four grants. A grant that
the context stage refuses is held on its requester until it is taken.

The router accepts responses from the TLB stage and the walker, and
markers from the command queue, into one order per port. It returns
them in that order, so a marker never overtakes a response accepted
before it. The outcome of a page request (its port, whether the context
stage passed it, and its stale flag) goes to the page-request unit from
the same register, in the cycle in which a port would have seen it. The
answer to a PIN goes to the command queue in the same way, with its
completion flag, stale flag and status. The router also tells the
page-request unit in every cycle in which an invalidation marker leaves
the register. None of these can be refused.

A demand translation that ends in a stage-1 or guest page fault on a
context with PRE set writes no fault record and never stalls, whatever
STALL and SUPPRESS say. The router passes it without asking the fault
queue for room and answers the TBU with ``TBU_PAGE_REQ``, which the TBU
ends like a termination with the page-request hint on its R and B
beats. Prefetches, PINs, access faults and context faults follow the
fault queue's rules whatever PRE says.

Central pipeline
----------------

One operation enters the pipeline per cycle. Command-queue operations
go first, then replays from the context miss buffer, then new requests
from the arbiter. A replay waits once its grant is registered (see
Context stage). A replay that has waited behind a command goes before
the next command. A counter of the commands and replays taken while the
arbiter's request waits moves that request ahead of both once it reaches
four, and is cleared when the request enters the stage. A waiting port
request is therefore passed by at most four commands or replays in a
row, and a waiting command by at most two other operations (a replay
and a port request).

Context stage
~~~~~~~~~~~~~

The context cache is looked up by device ID and process ID. On a miss
the request parks in the context miss buffer and the directory walker
reads the level-1 entry, the device context and, for contexts with
process IDs, the process-table entry. When the directory walk ends, the
parked requests replay whether or not the fill was written. A request
that waited on the walk takes the walk's context or fault from the
walker's output registers, and keeps its stale flag. Other requests of
the device look the cache up again, which clears their stale flag, and
park again on a miss. The walker's outputs must hold until every
waiter has replayed, so the next walk starts only when no replay is
left, and after each command a waiting replay goes before the next
command. An invalidation during a walk stops only its fill, so a miss
is answered within a bounded number of walks. The answer of a waiter
carries the index of the entry that the walk filled and clear size
bits, as a lookup of that entry would. Bypass, fault-all and context
errors are answered here but still pass through the TLB stage, so
every response leaves the pipeline in order. An INVAL_CTX operation
clears its entries as it passes this stage.

A page request is looked up, parked behind a directory walk and
replayed like a translation, and keeps its stale flag the same way. It always leaves
this stage resolved. It passes (``XS_OK``) only when the directory mode
is TWO_LEVEL and the context is valid, without error, not FAULT_ALL and
has PRE set. Otherwise it leaves with ``XS_FAULT`` and the context's
cause, which is CAUSE_NONE when the directory is OFF or BARE or PRE is
clear. Its address is not checked against the context's formats, and
it never touches the size predictor or the sticky bits.

The replay grant is chosen a cycle ahead and held in flops, one bit an
entry with its index beside it, so the replayed request is selected from
registers into the lookup and the output register. Each cycle the
arbiter takes the first ready entry above the entry granted last, in
round-robin order, and leaves out the entry whose replay is taken in
that cycle. A grant is held until its replay is taken. An entry leaves
the ready state only by its own replay, which also loads the next grant,
so a held grant always names a ready entry, whatever invalidations,
fills or new misses arrive meanwhile. A replay that misses again parks
in its own entry and can be granted again from the next cycle.

The flags of the entry are read in the cycle of its replay, so a replay
sees an invalidation that passed the stage while its grant was held.

An entry that becomes ready while no grant is held is granted in the
next cycle and can enter the stage in the cycle after that. Replays of
entries that are ready together can enter in consecutive cycles. A
ready entry is passed by at most CTX_MB_DEPTH-1 replays of other
entries.

Main-TLB stage
~~~~~~~~~~~~~~

The set-associative array holds 4 KiB and 2 MiB entries in 512 sets of
four ways. Each way is two 256 x 128 macros, and a lookup enables one
macro per way. The set index is VA[20:12] for 4 KiB and VA[29:21] for
2 MiB, or the low bits of these in a configuration with fewer sets. The
size predictor in the context entry picks the size to probe first.
Sticky bits, one per size, record whether the context has filled
an entry of that size since its context entry was loaded, and a size
that was never filled is not probed unless some way of the
set-associative array is pinned, so that a pinned entry is found by a
context loaded after it was pinned. A pinned superpage entry does not
count, because the superpage array is compared on every first probe. A miss on the first size probes
the other in the next free slot, and a hit there updates the predictor
unless the request is stale.
The superpage array is compared in parallel with the first probe.
A page request arrives resolved and leaves the compare stage unchanged,
so it is not looked up or counted as a lookup. Every response carries
PRE of its context as ``ctx_pre`` for the router.

Lookups and second probes take the SRAMs before fills. Fills are blind
writes of one way held in a queue of eight, and each fill passes a
victim stage and a write stage. The victim stage runs in every cycle.
It registers the valid, pinned and PLRU bits of the set of the entry
that will be the head of the queue in the next cycle. That entry is the
current head when the queue is not empty and no fill is written, the
entry behind the head when a fill is written and at least two are
queued, and the fill arriving in that cycle otherwise. The write stage
is the cycle in which the head is granted. It chooses the victim way
from the registered bits, writes that SRAM way, and writes the row from
the same bits merged with a compare-stage update of the same set in
that cycle. A fill is forced into the SRAM when one queue entry is
left, and a scan step that is due wins over a forced fill, so a scan
gets at least one cycle in four. A lookup that misses while a fill of
its page is still queued can create a duplicate, which does no harm
because a lookup takes the lowest matching way that allows the access
and an invalidation clears every matching way. The permission and D
check of each way runs beside its tag compare, so the choice costs no
second compare. An invalidation waits at
the stage's input while the compare stage still holds an earlier
request, so every earlier response has either left or is marked stale
when it passes.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Register
     - Contents
   * - Victim bits
     - Valid, pinned and PLRU bits of the next head's set, with every
       write of the cycle applied except a compare-stage update.
   * - Held update
     - Valid bit, set and row of the compare-stage update of the cycle
       before.
   * - Set behind the head
     - Set of the queue entry behind the head, loaded a cycle ahead in
       the same way as the head. It is kept in a copy of the queue's
       set fields with its own pointers.

The bits that the write stage uses must equal the bits that the head's
set holds at the start of that cycle. The writes of the victim cycle to
the same set reach them as follows:

* The fill written in that cycle is forwarded into the victim bits, so
  two fills to one set in consecutive cycles take two ways.
* A clear of the whole array by an invalidate-all clears the victim bits
  and the held update.
* A compare-stage update (touch, pin or scan clear) is held for one
  cycle. In the next cycle the held row replaces the victim bits when
  its set is the set of the head. A fill of the same set in the cycle of
  the update has already merged the update into its own row, so that
  update is not held. A head that is not granted registers these
  replaced bits again as its victim bits, so a held update is never lost
  while the head waits.

A pin or a scan clear of the set between the two stages thus changes
the victim and the row that the write stage writes. A fill in a free
slot is not granted while a PIN compares in its set, so the PIN never
loses its way. A forced fill into that set may take the way. A PIN
that would pin a way then counts as a miss and walks, and its own fill
pins the page. A PIN that finds its way pinned already, or its set at
the limit, changes no pin bit and is answered beside the forced fill.
A PIN of the compare stage and a fill of the same set therefore never
both set a pin bit in one cycle, so neither limit check misses the
other's pin. A fill in the cycle after a pinned fill of its set sees
the new pin through the forwarded victim bits. An invalidate-all
also drops every queued fill as it passes, and no fill is granted in
the cycle of any invalidation, so no fill whose bits were registered
before it is written. The clear of a quiesce in invalidate mode is an
invalidate-all sent by the command queue, so it drops the queued fills
in the same way. The compare-stage hit comes late in
its cycle and already drives the row writes of every set, so in the
victim stage it only loads the held update. The grant only chooses, at
the end of the cycle, between the bits of the current head and those
of the set that was read. The set read for the victim stage is the
registered set behind the head or the set of the arriving fill, and
neither waits for the grant.

The walker has no ready signal, so a fill that arrives while the queue
holds eight and none is written in that cycle is dropped. A forced fill
is written in every cycle that is not a due scan step, so the queue
stays full only while fills keep arriving in most cycles. A fill with
``pin`` set may take a ninth queue entry, so it is never dropped. The
next cycle always writes a fill, so the ninth entry is free again before
it can be needed, as long as only one PIN fill waits at a time. The queue has a tenth entry for a
push in the cycle of a pop at that level, which the common FIFO refuses
while it is full. A dropped fill still sets its size's sticky bit.

Predictor and sticky-bit updates go to the context cache on the update
port (``pred_out``, type ``pred_update_t``, in ``lgn_main_tlb_update``),
which has no ready signal.
The port has two lanes, each with its own valid bit and context index,
so a sticky update and a predictor update leave in the same cycle, for
the same context index or for two different ones. ``pred_out.valid`` is
asserted exactly when either lane is valid.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Field
     - Meaning
   * - ``sticky.valid``
     - The sticky lane carries an update.
   * - ``sticky.idx``
     - Context-cache entry whose sticky bits are set.
   * - ``sticky.set_seen_4k``, ``sticky.set_seen_2m``
     - Set the sticky bit of that size.
   * - ``predictor.valid``
     - The predictor lane carries an update.
   * - ``predictor.idx``
     - Context-cache entry whose predictor is written.
   * - ``predictor.first_2m``
     - New predictor value, 1 to probe 2 MiB first.

Each lane is registered, and an update caused by an event in cycle *t*
is on its lane in cycle *t* + 1 and in no other cycle. At most one event
of each kind occurs in a cycle, so nothing is queued, merged or dropped.

.. list-table::
   :header-rows: 1
   :widths: 36 18 46

   * - Event in cycle *t*
     - Lane in cycle *t* + 1
     - Fields
   * - A 4 KiB or 2 MiB fill is valid on ``fill_in`` and no TLB
       invalidation passes the stage (``inval_out`` valid) in that
       cycle. The fill counts whether the queue takes it or drops it.
     - ``sticky``
     - ``sticky.idx`` is the fill's ``ctx_idx``, and ``set_seen_4k`` or
       ``set_seen_2m`` is 1 for the fill's size.
   * - A second probe of a request that is not stale hits in the
       set-associative array, that is, its response leaves the compare
       stage in cycle *t*.
     - ``predictor``
     - ``predictor.idx`` is the request's ``pred.idx``, and ``first_2m``
       is 1 when the probe that hit was the 2 MiB one.

A first-probe hit, a second-probe hit of a stale request, a superpage
hit, a 1 GiB or 512 GiB fill, and a fill in the cycle that an
invalidation passes cause no update. Every field of a lane whose valid
bit is 0 is 0, so the whole port is 0 in a cycle without an update.

The context cache applies both lanes at the end of the cycle in which
they are on the port. When both name one entry, its sticky bit and its
predictor are written together. An entry that an invalidation clears
in that cycle, or that a directory walk fills, takes neither lane. The
fill clears the entry's predictor and sticky bits, so an update meant
for the context that was there before has no effect.

The port never holds back a second probe or an operation, and no update
waits longer than one cycle.

The valid, pinned and PLRU bits of each set are flops with two read
ports. One reads the set for the victim stage, which is the set of the
entry behind the head while two or more fills are queued and the set of
the arriving fill otherwise. The other reads the set that the SRAMs
read, and its value is registered for the compare stage and the scan
compare, with the update of the same cycle to that set forwarded. The
compare stage writes back the whole row of the set it read (touch, pin
or scan clear), and a fill writes the row of its own set, winning its
own way and the PLRU bits when both meet in one set. A count of pinned
ways, moved by PINs, PIN fills and scan clears, tells whether any way
is pinned.

TLB_SETS, SP_ENTRIES and TLB_FILLQ_DEPTH can be reduced below their
package values for layout and proofs, never raised. TLB_SETS must be a
power of two from 2, SP_ENTRIES is from 4 and TLB_FILLQ_DEPTH from 2.
With fewer than 256 sets each way uses the low rows of one macro. A
reduced superpage array pins at most half of its entries, so a fill
always finds a victim that is neither pinned nor being pinned.

A TLB invalidation takes effect as it passes this stage. It drops every
queued fill, clears the walk cache for its VMID, sends a marker towards
the ports, and stays active as a hit filter until its probes or its
background scan have cleared every matching entry. The scan uses the
slots that lookups leave free and at least one slot in four. A second
invalidation waits for the active one to finish.

A miss goes to the walker with its context. A fill takes the lowest
invalid way of its set. In a full set it takes the tree-PLRU way (bit 2
of the set's PLRU bits picks the upper half when set, bit 0 then picks
way 3 over way 2 and bit 1 way 1 over way 0), and when that way is
pinned, the lowest unpinned way. A hit or a fill points the bits away
from the way it used.

PIN fills
^^^^^^^^^

The walker sets ``pin`` on the fill of a walk that a fresh PIN waits
on, and the main TLB pins that fill as it writes it. A 4 KiB or 2 MiB
PIN fill is pinned in the write stage when its set holds fewer than
TLB_PIN_WAYS_MAX pinned ways by the victim bits. A superpage PIN fill
is pinned as it arrives when fewer than SP_PIN_MAX entries (half of a
reduced array) are pinned, counting a PIN of the compare stage in the
same cycle. A PIN fill that the limits refuse is written as an ordinary
entry. The fill compares no tag with the ways of its set, so a PIN fill
of a page that is already pinned in another way is written as a second
pinned copy while the limit allows and unpinned otherwise. Both pinned
copies count towards the limit, and an invalidation that covers the
page clears both. This can happen only when the PIN's lookup skipped
the size of the pinned copy, in the cycle after the first pin of the
array, or when the lookup named another clean copy.

Every fill with ``pin`` set that arrives at ``fill_in`` ends in exactly
one report on ``pin_fill`` to the command queue, a one-cycle valid that
the command queue always takes. The report is registered in
``lgn_main_tlb_pin_report`` and leaves in the cycle after the end.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Status
     - End of the PIN fill
   * - ``PIN_FILL_PINNED``
     - Written pinned, including a write over a pinned clean copy that
       keeps its pin.
   * - ``PIN_FILL_LIMIT``
     - Written unpinned, because the set or the superpage array is at
       its pin limit.
   * - ``PIN_FILL_DROPPED``
     - Not written, because an invalidation or the full clear of a
       quiesce passed while the fill was queued or in its arrival
       cycle. A 4 KiB or 2 MiB PIN fill that the active invalidation's
       filter covers at its write is also reported dropped and written
       unpinned, because the invalidation's scan may still clear it.

The command queue sends a PIN again after a dropped report. It lets one
PIN wait at a time, so at most one PIN fill is queued or has its report
due, and no two reports meet in one cycle. The checker asserts this
rule at the port.

Clean and dirty copies
^^^^^^^^^^^^^^^^^^^^^^

A write that matches only copies without D misses. When one of the
matching ways or superpage entries fails only the D check, the miss
names it to the walker in ``walk_req_t.replace``: the lowest such way
of the probe's set, or else the lowest such superpage entry, with the
pin bit it has at the lookup. A way that the active invalidation's
filter covers is a miss and is never named. A hint found by the first
probe waits with the request in its second-probe slot, and a clean way
of the second probe's set takes its place.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Field
     - Meaning
   * - ``valid``
     - A clean copy is named.
   * - ``superpage``
     - The copy is a superpage entry.
   * - ``index``
     - Superpage entry, or for the set-associative array the way in
       bits 1:0 and in bit 2 the size class of the entry in that way
       (1 for 2 MiB), whichever probe found it.
   * - ``pinned``
     - The copy's pin bit at the lookup.

The walker copies the hint of the walk's first request into
``tlb_fill_t.replace``. A fill of the same size class and set as the
hint (bit 2 of the index equal to the fill's 2 MiB size) overwrites the
named way instead of the replacement victim when the way's pin bit still
equals the hint's. A pinned way leaves only by an invalidation, which
drops every queued fill and makes every walk in flight stale, so a way
that is still pinned still holds the clean copy. An unpinned way may
hold another unpinned entry by now, whose eviction is allowed. When the
way's pin bit has changed, the fill takes its ordinary victim. A
written way keeps the pin bit it has after the updates of its cycle,
and a fill whose hint is pinned never adds a pin, so it leaves the
pinned count unchanged. A PIN write fill over a pinned clean way
reports ``PIN_FILL_PINNED`` without a second pin. The superpage array
takes the named entry in the same way, except an entry that a PIN is
hitting in that cycle.

Walker and walk cache
~~~~~~~~~~~~~~~~~~~~~

The walker allocates one of eight walk slots for a request, or
attaches the request to an active walk with the same kind, VMID, ASID,
table formats and roots, 4 KiB page and access type whose requests are
not stale. The access
type includes the privilege bit, and the key also holds the context's
SUM and A/D-update enable and the request's prefetch flag, so the
walk's permission and A/D checks are those of every request on it. A
PIN therefore never joins a privileged walk whose page it may not use,
nor a prefetch walk, which sets no A or D bit. The slots share
one walk-cache lookup port, one memory read port and one PTE stage,
each used once per cycle, so the eight walks advance together.

A walk first looks up the deepest stage-1 non-leaf entry in the walk
cache. Every guest physical address that needs stage 2 is looked up in
the table-page array and then for the deepest stage-2 non-leaf entry.
Accessed and dirty bits are set by AtomicCompare through the memory
interface. The A bit of a table page's stage-2 leaf is set as soon as
that leaf has passed its checks, and the leaf's address and value then
stay in the slot's update registers until the next table page replaces
them. The D bit that the stage-1 leaf's update needs on its table page
is set from these registers, so the page is translated again only when
the table-page array translated it. A failed compare puts the slot back
in a read state at the changed PTE. At the end of a walk
the walker answers every attached request with the walk's status and
fault, queues the main-TLB fill and fills the walk cache. A walk
whose requests are stale fills nothing. The fill carries the replace
hint of the request that started the walk, and its pin flag is set when
a PIN is among the requests the walk answers, whether the PIN started
the walk or joined it. A fill leaves only after a walk without a fault,
and every request on a walk is given the walk's status, so a PIN on a
filled walk is answered OK. Before a fault response leaves,
the walker asks the fault queue for a record slot and learns in the same
cycle whether the transaction stalls or terminates. Each attached
request keeps the STALL, SUPPRESS, PIDE and PRE bits of its own context,
and its response carries them.

Each of the walk cache's three arrays has WC_ENTRIES entries, 16 in the
shipped build. A fill replaces an entry with the same tag, else a free
entry, else the one under the array's round-robin pointer. The pointer
wraps at a power of two, so a reduced WC_ENTRIES must be a power of two
from 2.

WALK_SLOTS and WALK_QUEUE_DEPTH can be reduced below their package
values for layout and proofs, never raised, and both are at least 2.
Every request past the main TLB must fit in the queue, because it has
no ready signal. CTX_ENTRIES and CTX_MB_DEPTH of the context cache are
reduced in the same way, each from 2.

A walker queue of up to 1,024 payload bits is held in flops. A larger
one keeps its last entry in flops and the others in 64-bit lanes of
single-port RAM through the RAM wrapper, which maps a lane of up to 64
rows onto a 64 x 64 register-file macro used with one address. The
shipped queue of 65 entries of 227 bits takes four such macros.

A guest-page fault keeps its whole guest page in the walk slot (52
bits), so the record holds the address beyond the range of the stage-2
format as well.

The stale flag of a PIN's OK answer follows the walk's fill rather than
the invalidations, so that the command queue waits for the main TLB's
report of the fill exactly when one will come. The fill leaves the cycle
after the walk's first answer is loaded, unless an invalidation arrives
in that cycle, and each slot keeps a flag that it has left. A PIN's
answer loaded after that cycle is fresh exactly when the flag is set. A
PIN's answer that carries the fill itself is held in the answer
register for one cycle, so that an invalidation that drops the fill
also marks the answer stale. Once that decision is made, a later
invalidation no longer changes the answer, which holds no translation
for anyone. A PIN's answer therefore never counts towards
``ptw_stale`` after its fill has left.

The PTE stage names its slot by a one-hot select registered from the
read response's tag, and reads the slot's state, key and stale flag in
the cycle it uses them, so an invalidation in the cycle of the response
still stops the walk's fills.

Only the control state of a walk slot is reset: its state, its stale and
fault flags, the stage-2 purpose, the update kind, the pending-update and
table-page flags, and the waiter count and answer index. The key,
addresses, PTE values, results and fault details have no reset, to keep
the reset, which arrives late in the cycle, out of the write enables of
about 830 bits in each slot. They are written when the slot is allocated
and are read only while it is active. The waiter entries have no reset
either. Simulation starts these fields unknown, and the proofs start them
free.

Command and fault queues
------------------------

The command queue fetches commands from the ring in memory, up to four
in one read, and runs them one at a time. A read stops at the tail, at
the end of the ring and at the end of a 4 KiB page (256 commands), so no
walker-port read crosses a page. Invalidations are sent into the pipeline, PIN uses
the command queue's credit, and RESUME goes straight to the named TBU.

A TLB invalidation is sent only when the previous one has finished its
scan in the main TLB, and a PIN waits in the same way, each time it is
sent. The main TLB treats every hit that an active invalidation covers
as a miss, and the scan clears entries it has not yet reached, so a PIN
that ran during the scan could complete OK and lose its pinned entry
afterwards. The queue counts invalidations sent and not yet reported
done, and both kinds of operation wait until that count is zero.

A PIN that hits in the main TLB ends with the answer of that stage
(``pin_done`` set, status OK or PIN_LIMIT), and a FAULT answer ends it
with PIN_STATUS FAULT. A fresh OK answer from the walker means that the
walk's fill carries the pin flag, and the PIN then ends with the main
TLB's report of that fill: PINNED gives OK and LIMIT gives LIMIT. The
report can arrive before the answer, so it is kept while the PIN
executes. A stale answer, or a report that the fill was dropped by an
invalidation, sends the PIN again. There is no bound on these repeats,
because each one needs an invalidation or a quiesce flush to pass the
main TLB after the PIN entered the context stage. The queue executes
one command at a time and a quiesce waits for the command in execution,
so neither happens while a PIN executes, and a bound could only end a
PIN on a mapped page with FAULT.
PRGR is registered, offered to the page-request unit for one cycle and
retired in that cycle, whether the unit placed the response or refused
it. A refusal pulses ``prgr_full`` to the register block, so a port that
takes no responses never stops the queue.

SYNC runs its five steps in order: wait for invalidations and scans to
finish, wait until no stale request or page request remains, send an
epoch flip marker, wait until every TBU's previous-epoch count is zero,
then write the MSI or raise the interrupt. The page-request unit marks
its held requests stale in the cycle an invalidation marker leaves the
router, and the main TLB reports the invalidation done only a cycle
after the router took that marker, so step 2, which is looked at a
cycle after the done count reaches zero, always sees those flags. The
spacing is kept by the registered done pulse and the registered count
and is not asserted. While a SYNC waits it keeps up
to eight later commands in its buffer and runs the RESUME commands among
them, since a bound write may wait on a stalled read. Once its flip
marker has been taken it also runs the first PRGR among them that has no
other SYNC before it, one per cycle, because a bound write may equally
wait on a page response. A command with a read error stops that search,
since it may be a SYNC. The buffer marks every command run early, and the
head retires a marked command without running it again, also after an
error halt. The look-ahead takes the buffer's 16 slots in ring order, so
in a ring of fewer than 16 entries it does not see past the ring's end.
The RESUME register in the register block reaches the TBUs directly for a
RESUME further away.

The fault queue keeps a free-slot count that already subtracts the
slots reserved for records not yet written, and answers the walker in
the cycle it asks. It writes one record at a time and moves the tail
only after the write response.

Register block
--------------

The register block holds the configuration of the three rings and
reads their indices and busy flags from the units. The page-request
queue follows the fault queue's rules. Its base and size take writes
only while the ring is disabled and ``lgn_prq`` reports it idle, and
``lgn_prq`` clears its own tail when it sees the enable rise. Sticky
status and interrupt bits keep an event that arrives in the cycle of
their clearing write.

Each queue whose MSI bit is set takes its interrupt bits (2 to 4 for the
fault queue, 5 to 7 for the page-request queue) off ``irq_o`` and
instead asks its unit for one MSI write each time the OR of its enabled
bits rises. A failed MSI sets the queue's WERR, which would raise that
OR again, so the next MSI of that queue is blocked until software has
cleared its enabled bits. PRGR_FULL always drives ``irq_o``.

Counter clears are decoded in the setup phase of the APB write, so the
late address of the access phase reaches no counter.

Page-request unit
-----------------

``lgn_prq`` takes page requests from the four ports into the central path,
writes the records of the page-request ring and returns page responses to
the devices. It owns one request buffer and one response buffer per port,
a record buffer and the ring's tail.

Each port's request channel has a one-entry buffer. Its ready is a
flop that is set while the buffer is empty, gated by ``hold_i``, a
decode of the power controller's state register, so the channel stops
in the first cycle of a drain, as the address channels do. The flop
ignores the hold, so it is still set when a quiesce ends with the clock
stopped. It is set at the edge that ends reset, which the power
controller's start-up count enables (see `Power`_). A round-robin pick
chooses among the full buffers whose port holds no reservation and has
at most one response buffered. Nothing is picked while a page request is
in the central path or during a hold. The pick loads the register that
drives ``req_out``, keeps the whole request for its outcome and reserves
a response entry of its port. The request counts as in the central path
from the pick until its outcome arrives, so at most one is there and the
unit needs no credit count of its own.

The outcome is taken in the cycle the router delivers it. ``record`` set
and the ring open (PQ_CTRL.EN set for more than one cycle, no WERR, no
write error seen and not yet shown in WERR) lead to a record when a slot
is free. The other cases are answered at once, and a request with
last=0 is then dropped instead.

.. list-table::
   :header-rows: 1

   * - Outcome
     - Ring
     - Result
   * - ``record`` = 1
     - open, slot free
     - record queued, the reservation kept until its write is answered
   * - ``record`` = 1
     - open, full
     - success (0), PQ_STATUS.OVF set
   * - ``record`` = 1
     - disabled or stopped by a write error
     - response failure (15)
   * - ``record`` = 0
     - any
     - invalid request (1)

The record buffer holds four entries. A port holds at most one
reservation, so it never holds more records than there are ports. The
free-slot count is registered as in the fault queue and subtracts every
record held. Records are written one at a time as four 64-bit beats at
PQ_BASE + 32 x PQ_TAIL, and PQ_TAIL moves on the OKAY response, which
also releases the port's reservation and counts PRQ_RECORD. An MSI
request of the register block is written ahead of the next record.

While the ring is closed, every record held is taken back. A counter of
records to take back is set to the number held in every cycle in which
EN is clear, WERR or the local stop flag is set, or a write fails. The
records at the head of the buffer are then answered with response
failure (or dropped for last=0) one a cycle. A record whose write is
already issued stays at the head until its response arrives, and that
response then moves neither the tail nor anything else, whether OKAY or
not. The local stop flag is set by an error response to a record or MSI
write and held until WERR is
seen, so that no record is issued or completed in the cycles before the
register block shows the error.

Each port's response buffer holds two entries. In one cycle it can lose
its head to the device and take an automatic answer and a PRGR, in that
order. ``rsp_valid`` and the head come from flops. A PRGR is accepted
when the port's entries, its reservation and a pick for that port in the
same cycle leave room. An automatic answer for a request without a
valid process ID carries PID 0, as a PRGR does. An automatic answer of
an outcome and one of a taken-back record never fall in one cycle,
because the outcome goes first and the record waits, so PRQ_AUTO counts
at most one event a cycle.

Every held record has a stale flag, set by an outcome delivered stale
and by every ``inval_valid`` while it is held. ``prq_stale`` is the OR of
those flags, of ``inval_valid`` while any record is held, and of a stale
outcome or one in the cycle of ``inval_valid``, so it is already high in
the cycle of the invalidation. ``pending_o`` is the OR of the request
buffers' full flags and the response buffers' valid flags. ``busy_o``
adds the request in the central path, reservations, the ring writer, a
pending MSI and changes of EN or PQ_HEAD, which keep the clock running
until the free count follows them. The response channel is not blocked
by a hold, because a valid response must stay until taken, and the
quiesce is denied while ``pending_o`` is set.

Memory interface
----------------

The memory interface is the only master on the walker port. Walk slots
use their slot number as ID, and the directory walker, the command
queue, the fault queue and the page-request unit have fixed IDs of
their own. Reads are arbitrated round robin among the walker, the
directory walker and the command queue, and writes among the walker,
the command queue, the fault queue and the page-request unit. The
writers other than the walker keep their tags in order in a FIFO each,
so their write responses return in request order. An error response
goes back to its requester, which turns it into an access fault or a
queue error.

Power
-----

Each unit except the register block and the power controller has a
clock gate. Its enable is the unit's busy flag, or the valid of anything
arriving at it, or the hysteresis count since it last went idle. An
arriving valid enables the clock in the same cycle, so no latency has a
wake-up cycle. Every enable is forced on while ``rst_ni`` is low, so the
synchronous reset reaches every flop, and SRAM chip enables are raised
only for an access.

Every enable also stays on for WAKE_CYCLES cycles (1, in ``lgn_pkg``)
once ``rst_ni`` is high, and as many once the Q-channel hold ends, that
is when the state goes from drain or stopped to run or denied. One
counter, loaded in reset and at the end of a hold, gives these cycles
whatever IDLE_HYST is, so with IDLE_HYST = 0 an enable is on only in
active cycles once the count has run out. The value covers the edge
that ends reset, at which the TBU's ready flop and the page-request
unit's ready flops leave their reset values. No other flop of an idle
unit has to change after that edge. None has to change at the end of a
hold either, because the readies pass the hold decode directly and
their flops ignore the hold. A unit that gains such a flop needs a
larger count, not a busy term of its own.

The Q-channel handshake drains the block: the ports stop taking
addresses, the command queue finishes its current command, and the
power controller waits for downstream transactions, walks, syncs,
queue writes and the page-request unit. In invalidate mode it then
clears every cache. A stalled transaction, an upstream address during
the drain, or commands left in an enabled queue deny the request. A
page request presented during the drain, or a request or response
waiting in a page-request buffer, also denies it, because the device
may owe a bound write that the drain waits for. ``qactive_o`` is an OR
of the upstream address valids, the page-request valids, ``apb_psel``,
the command queue's pending flag and a registered busy flag, so it can
wake a block whose clock has been stopped.

Budgets
-------

Main-TLB hit latency
~~~~~~~~~~~~~~~~~~~~

Counted from the upstream AR handshake to downstream ARVALID, for a
lookup that meets no other request at the arbiter:

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Cycle
     - Step
   * - 0
     - AR handshake, micro-TLB miss.
   * - 1
     - Registered lookup, miss-buffer entry written.
   * - 2
     - Request presented to the arbiter and granted, context stage,
       context cache compared.
   * - 3
     - Predicted set index at the SRAMs.
   * - 4
     - SRAM data, tag compare, superpage compare.
   * - 5
     - Response in the router register.
   * - 6
     - Downstream ARVALID, the TBU's address register loaded straight
       from the router register past the empty issue stage.

A second probe adds two cycles to this budget. Measured by
``make test``, a hit alone takes 6 cycles (suite ``top_latency``) and 8
with a second probe (suite ``top_ports``). An
owner that is free to issue but misses the address register in the
cycle of its answer, behind an entry of the issue stage, a ready entry
or an address handshake, waits one or two cycles while its channel
holds AxREADY low, or longer only while the address register is full.
Four ports that miss in the same cycle add up to three cycles of
arbitration to the last of them, and four hits of one probe each take 6
to 9 cycles (suite ``top_ports``). Four hits that need a second probe
take up to 13 cycles and miss the target of ten (suite
``top_ports_second_probe``, a known issue). The array serves one probe
per cycle, so their first and second probes take up to eight reads in a
row. Queued fills add nothing, because lookups and second probes take
the SRAM first.

Throughput
~~~~~~~~~~

A 256-byte burst holds the 128-bit data channel for 16 cycles, so a
4 KiB page lasts 256 data cycles, and 95% leaves about 13 stall cycles
per page. Against a 150-cycle memory about ten reads per port must be
in flight, and the TBU allows 32. A page change that misses the main
TLB would cost a walk of one read for stage 1 (about 165 cycles) or two
for nested (about 320), which a master with few reads outstanding
cannot hide. The prefetch, one page ahead for stage 1 and two for
nested, starts that walk 256 or 512 cycles early, so the demand access
hits the micro-TLB. The central pipeline accepts one lookup per cycle
against a demand of at most two per 16 cycles per port.

Walk efficiency
~~~~~~~~~~~~~~~

On a nested Sv48x4 stream with page locality, a miss costs one stage-1
leaf read, whose table page is translated by the table-page array, and
one stage-2 leaf read below a cached stage-2 non-leaf entry. That is
two reads per miss against the limit of three.

Activity
~~~~~~~~

One SRAM read is one read access of the set-associative array,
whichever macros it enables. On the streaming workload the same-page
filter, the micro-TLB and the prefetch absorb every demand translation,
and each page costs one prefetch lookup. That lookup reads one set,
because the sticky size bits skip the size the context never filled.
This is one read per 16 translations against the limit of one per
eight. On an idle trace every gated unit is off once its hysteresis
count has run out.

Timing
~~~~~~

Every top-level output comes from a flop except the following, which
are timed against the input and output delays of the constraints:

* ``qactive_o``, an OR of the upstream address and page-request
  valids, ``apb_psel``, the command queue's pending flag and the
  registered busy flag,
* the physical page of a downstream address in the first cycle of a
  micro-TLB hit, which passes the micro-TLB's read multiplexer after the
  registered entry index,
* ``apb_pready``, ``apb_pslverr`` and ``apb_prdata``, decoded from
  ``apb_psel``, ``apb_penable``, ``apb_paddr``, ``apb_pwrite`` and
  ``apb_pstrb``, with ``apb_prdata`` through the read multiplexer,
* the downstream BREADY and RREADY and the upstream WREADY, which are
  gated by ``rst_ni``.

An upstream address passes only the micro-TLB compare before a flop. No
path holds more than one SRAM access, one 4-way tag compare or one
64-bit add.
