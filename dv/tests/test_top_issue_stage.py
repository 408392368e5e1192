import pyuvm
from cocotb.triggers import RisingEdge
from images import KIB4, READ_WRITE
from issue_stage import DID, HOT_PAGES, MEASURED, SECOND, StagedIssueTest, latency

from lgn_model.formats import Command, Opcode, pte_ppn

MICRO_TLB_LIMIT = 1
MAIN_TLB_LIMIT = 10
ANSWER_IN_HANDSHAKE_EXTRA = 2
STREAM = 12


def pte_target(pte):
    return pte_ppn(pte) << 12


def valid(transaction):
    return transaction.downstream.valid_cycle


def hot(index, offset):
    return HOT_PAGES[index % len(HOT_PAGES)] + offset


class IssueRulesTest(StagedIssueTest):
    """Rules of the issue stage that every arrangement checks from the ports."""

    def check_table_entries(self, port, channel, transactions, label):
        """A table entry never takes the register in a handshake cycle, and ready drops only to let one in."""
        handshakes = {transaction.cycle for transaction in transactions}
        first = min(handshakes)
        table = [transaction for transaction in transactions if latency(transaction) > MICRO_TLB_LIMIT]
        for entry in table:
            self.check(
                valid(entry) - 1 not in handshakes,
                f"{label}: table entry va {entry.address:#x} took the {channel.upper()} register in cycle "
                f"{valid(entry) - 1 - first}, which had an address handshake",
            )
        last = max(valid(transaction) for transaction in transactions)
        stalls = self.stalls(port, channel, first, last)
        taken = {valid(entry) - 1 for entry in table}
        for cycle in stalls:
            self.check(
                cycle in taken,
                f"{label}: {channel.upper()}READY low in cycle {cycle - first} with no table entry taking the register",
            )
        self.check(
            len(stalls) <= len(table),
            f"{label}: {len(stalls)} cycles of {channel.upper()}READY low for {len(table)} table entries",
        )
        return stalls

    def check_order(self, transactions, label):
        cycles = [valid(transaction) for transaction in transactions]
        self.check(cycles == sorted(cycles) and len(set(cycles)) == len(cycles), f"{label}: downstream order {cycles}")


@pyuvm.test()
class ReadHitsPastStagedRead(IssueRulesTest):
    """Read hits of other IDs on every cycle while a released read is chosen and waits in the AR issue stage."""

    async def body(self):
        await self.prepare()
        miss = self.fresh_page()
        pair = [(0, miss, 1), (3, hot(0, 0x10), 1)]
        head_alone, staged_alone = await self.run(SECOND, "ar", pair)
        release = valid(staged_alone) - valid(head_alone)

        stream = [(4, hot(index, 0x20 + 0x40 * index), 2 + index) for index in range(STREAM)]
        transactions = await self.run(MEASURED, "ar", pair + stream)
        head, staged, hits = transactions[0], transactions[1], transactions[2:]
        start = head.cycle
        print(
            f"latency: read hits past a staged read {[latency(hit) for hit in hits]} cycles, "
            f"handshakes {[hit.cycle - start for hit in hits]}, miss {latency(head)} ({latency(head_alone)} alone), "
            f"staged entry at cycle {valid(staged) - start} ({valid(staged_alone) - head_alone.cycle} alone)"
        )

        self.check(latency(staged_alone) > MICRO_TLB_LIMIT, "the same-ID hit was not held in the table alone")
        self.check(
            max(hit.cycle for hit in hits) >= valid(staged) - 1,
            f"the stream ended in cycle {max(hit.cycle for hit in hits) - start}, before the staged entry issued",
        )
        slow = [(hit.cycle - start, latency(hit)) for hit in hits if latency(hit) != MICRO_TLB_LIMIT]
        self.check(not slow, f"hits free to issue did not take 1 cycle (handshake, latency): {slow}")
        self.check(
            latency(head) <= min(latency(head_alone) + ANSWER_IN_HANDSHAKE_EXTRA, MAIN_TLB_LIMIT),
            f"main-TLB hit among handshakes took {latency(head)} cycles, {latency(head_alone)} alone",
        )
        self.check(
            valid(staged) <= valid(head) + release + 1,
            f"staged entry presented {valid(staged) - valid(head)} cycles after its predecessor, "
            f"{release} alone, so it waited for more than one handshake",
        )
        self.check(valid(staged) > valid(head), "same-ID read passed its predecessor")
        stalls = self.check_table_entries(MEASURED, "ar", transactions, "read hits past a staged read")
        print(f"latency: ARREADY low in cycles {[cycle - start for cycle in stalls]}")


@pyuvm.test()
class WriteHitsBehindStagedWrite(IssueRulesTest):
    """Write hits on every cycle behind a write miss: AW order holds and no hit passes a staged write."""

    async def body(self):
        await self.prepare()
        miss = self.fresh_page()
        (alone,) = await self.run(SECOND, "aw", [(0, miss, 1)])

        burst = [(1, hot(index, 0x100 + 0x40 * index), 2 + index % 3) for index in range(10)]
        late = [(60, hot(0, 0x300), 9)]
        transactions = await self.run(MEASURED, "aw", [(0, miss, 1)] + burst + late)
        head, hits, free = transactions[0], transactions[1:-1], transactions[-1]
        start = head.cycle
        print(
            f"latency: writes behind a staged write {[latency(hit) for hit in hits]} cycles, "
            f"miss {latency(head)} ({latency(alone)} alone), later write {latency(free)}"
        )

        self.check_order(transactions, "writes in AW order")
        passed = [hit.cycle - start for hit in hits if valid(hit) <= valid(head)]
        self.check(not passed, f"write hits with handshakes in cycles {passed} went ahead of the earlier write miss")
        self.check(
            latency(head) <= min(latency(alone) + ANSWER_IN_HANDSHAKE_EXTRA, MAIN_TLB_LIMIT),
            f"write miss among handshakes took {latency(head)} cycles, {latency(alone)} alone",
        )
        self.check(
            max(valid(hit) for hit in hits) < free.cycle,
            f"arrangement: the later write's handshake in cycle {free.cycle - start} met writes not yet issued",
        )
        self.check(latency(free) == MICRO_TLB_LIMIT, f"write hit with no earlier write waiting took {latency(free)} cycles")
        stalls = self.check_table_entries(MEASURED, "aw", transactions[:-1], "writes behind a staged write")
        print(f"latency: AWREADY low in cycles {[cycle - start for cycle in stalls]}")


@pyuvm.test()
class SameIdHitBehindStagedRead(IssueRulesTest):
    """A read hit with the ID of the staged read, in the staged read's first cycle in the stage, waits behind it."""

    async def body(self):
        await self.prepare()
        miss = self.fresh_page()
        pair = [(0, miss, 1), (3, hot(0, 0x10), 1)]
        head_alone, staged_alone = await self.run(SECOND, "ar", pair)
        stage = valid(staged_alone) - head_alone.cycle - 1

        transactions = await self.run(MEASURED, "ar", pair + [(4, hot(1, 0x20), 1), (stage, hot(2, 0x30), 1)])
        head, staged, queued, probe = transactions
        start = head.cycle
        print(
            f"latency: same-ID hits behind a staged read {latency(queued)} and {latency(probe)} cycles, "
            f"staged entry at cycle {valid(staged) - start} ({stage + 1} alone)"
        )

        self.check(probe.cycle - start == stage, f"arrangement: the probe's handshake fell in cycle {probe.cycle - start}, not {stage}")
        self.check_order(transactions, "reads of one ID")
        self.check(latency(queued) > MICRO_TLB_LIMIT, "a same-ID hit behind a table entry issued at its handshake")
        self.check(latency(probe) > MICRO_TLB_LIMIT, "a same-ID hit behind a staged entry issued at its handshake")
        self.check(
            valid(staged) - start == stage + 2,
            f"staged entry presented in cycle {valid(staged) - start}; after one handshake in its stage cycle {stage} "
            f"it takes the register in cycle {stage + 1}",
        )
        self.check(
            self.ready_low(MEASURED, "ar", stage + 1 + start),
            f"ARREADY not low in cycle {stage + 1}, after the handshake that the staged entry waited for",
        )
        self.check_table_entries(MEASURED, "ar", transactions, "same-ID hits behind a staged read")


@pyuvm.test()
class AnswerInHandshakeCycle(IssueRulesTest):
    """A main-TLB answer that arrives in a cycle with an AR handshake enters the issue stage."""

    async def body(self):
        await self.prepare()
        page = self.fresh_page()
        (alone,) = await self.run(SECOND, "ar", [(0, page, 2)])
        answer = latency(alone) - 1

        stream = [(answer - 2, hot(index, 0x40 + 0x40 * index), 3 + index) for index in range(6)]
        transactions = await self.run(MEASURED, "ar", [(0, page, 2)] + stream)
        head, hits = transactions[0], transactions[1:]
        start = head.cycle
        print(
            f"latency: main-TLB hit answered in a handshake cycle {latency(head)} cycles, {latency(alone)} alone "
            f"(limit {MAIN_TLB_LIMIT}), hits {[latency(hit) for hit in hits]}"
        )

        self.check(
            any(hit.cycle - start == answer for hit in hits),
            f"arrangement: no handshake in cycle {answer}, where the answer arrives alone",
        )
        self.check(latency(head) <= latency(alone) + ANSWER_IN_HANDSHAKE_EXTRA, f"answer took {latency(head)} cycles")
        self.check(latency(head) <= MAIN_TLB_LIMIT, f"main-TLB hit took {latency(head)} cycles, limit {MAIN_TLB_LIMIT}")
        slow = [(hit.cycle - start, latency(hit)) for hit in hits if latency(hit) != MICRO_TLB_LIMIT]
        self.check(not slow, f"hits free to issue did not take 1 cycle (handshake, latency): {slow}")
        self.check_table_entries(MEASURED, "ar", transactions, "answer in a handshake cycle")


CHOICE_STREAM = 8


class ChoiceArrangement:
    def __init__(self, miss, answered, head_latency, choice, alone):
        self.miss = miss
        self.answered = answered
        self.head_latency = head_latency
        self.choice = choice
        self.alone = alone
        self.offset = choice - (alone - 1)
        self.schedule = [(0, miss, 1), (2, hot(0, 0x10), 1), (self.offset, answered, 2)]


@pyuvm.test()
class AnswerAfterChoiceThenHits(IssueRulesTest):
    """A main-TLB answer that arrives in the cycle its channel chooses another entry, with read hits after it.

    Port 3 runs the parts alone. A read miss with a same-ID hit two cycles behind it gives the cycle in which
    the hit is chosen from the table, two cycles before it is presented downstream, and the main-TLB hit of
    another ID gives its own figure, its answer arriving in the cycle before it is presented. On port 0 the
    main-TLB hit's handshake is placed that figure before the choice, so its answer arrives in the choice
    cycle. A first run on port 0 without the stream must show the miss with its latency from port 3 and the
    chosen hit presented two cycles after the choice cycle, so the choice falls where the calibration put it.
    A second run on fresh pages repeats the calibration and the schedule, and checks the same figures, the
    same handshake cycles and no other handshake up to the choice cycle, so the inputs up to that cycle
    match the first run. Its hits of other IDs are presented in every cycle from the one after the choice,
    and the test fails if any of these conditions is not met.
    """

    async def body(self):
        await self.prepare()
        setup = await self.arrange()
        head, staged, answered = await self.placed(setup, [], "run without hits")
        print(
            f"latency: main-TLB hit answered in the cycle of a table choice {latency(answered)} cycles, "
            f"{setup.alone} alone, handshake in cycle {setup.offset}, choice in cycle {setup.choice}"
        )
        self.check(
            valid(staged) - head.cycle == setup.choice + 2,
            f"run without hits: same-ID hit presented in cycle {valid(staged) - head.cycle}, "
            f"so it was not chosen in cycle {setup.choice}",
        )
        self.check(
            latency(answered) <= setup.alone + ANSWER_IN_HANDSHAKE_EXTRA,
            f"run without hits: answer took {latency(answered)} cycles, {setup.alone} alone",
        )

        first = setup
        setup = await self.arrange()
        self.check(
            (setup.head_latency, setup.choice, setup.alone) == (first.head_latency, first.choice, first.alone),
            f"arrangement: the calibration on fresh pages gave miss {setup.head_latency}, choice {setup.choice} and "
            f"answer {setup.alone}, against {first.head_latency}, {first.choice} and {first.alone}",
        )
        stream = [(setup.choice + 1 + index, hot(index + 1, 0x100 + 0x40 * index), 3 + index) for index in range(CHOICE_STREAM)]
        head, staged, answered, hits, transactions = await self.placed(setup, stream, "run with hits")
        start = head.cycle
        arrival = start + setup.choice
        print(
            f"latency: main-TLB hit answered in the cycle of a table choice, hits after it: {latency(answered)} cycles, "
            f"{setup.alone} alone (limit {MAIN_TLB_LIMIT}), hits {[latency(hit) for hit in hits]}, "
            f"handshakes {[hit.cycle - start for hit in hits]}, answer presented in cycle {valid(answered) - start}"
        )

        self.check(self.offered(MEASURED, "ar", arrival + 1), f"arrangement: no hit presented in cycle {setup.choice + 1}")
        last = max(hit.cycle for hit in hits)
        gaps = [cycle - start for cycle in range(arrival + 1, last + 1) if not self.offered(MEASURED, "ar", cycle)]
        self.check(not gaps, f"arrangement: no hit presented in cycles {gaps}")
        early = [hit.cycle - start for hit in hits if hit.cycle <= arrival]
        self.check(not early, f"arrangement: hits with handshakes in cycles {early}, up to the choice cycle")
        self.check(
            latency(answered) > setup.alone,
            f"arrangement: the answer took {latency(answered)} cycles, as alone, so it took the register in its arrival "
            "cycle and the rule of a held answer was not reached",
        )

        # held answer
        self.check(
            latency(answered) <= min(setup.alone + ANSWER_IN_HANDSHAKE_EXTRA, MAIN_TLB_LIMIT),
            f"answer in the choice cycle took {latency(answered)} cycles, {setup.alone} alone, limit {MAIN_TLB_LIMIT}",
        )
        high = [cycle - start for cycle in range(arrival + 1, valid(answered)) if not self.ready_low(MEASURED, "ar", cycle)]
        self.check(
            not high,
            f"ARREADY high in cycles {high}, between the answer's arrival in cycle {setup.choice} and its register "
            f"in cycle {valid(answered) - 1 - start}",
        )
        self.check(
            valid(staged) - start == setup.choice + 2,
            f"same-ID hit chosen in cycle {setup.choice} presented in cycle {valid(staged) - start}, "
            f"so it did not take the register in the cycle after its choice",
        )

        # hits and order
        slow = [(hit.cycle - start, latency(hit)) for hit in hits if latency(hit) != MICRO_TLB_LIMIT]
        self.check(not slow, f"hits free to issue did not take 1 cycle (handshake, latency): {slow}")
        by_id = {}
        for transaction in transactions:
            by_id.setdefault(transaction.axi_id, []).append(transaction)
        for axi_id, reads in by_id.items():
            self.check_order(reads, f"reads of ID {axi_id}")
        self.check(valid(staged) > valid(head), "same-ID read passed the miss ahead of it")
        stalls = self.check_table_entries(MEASURED, "ar", transactions, "answer in a choice cycle, hits after it")
        print(f"latency: ARREADY low in cycles {[cycle - start for cycle in stalls]}")

    async def arrange(self):
        miss, answered = self.fresh_page(), self.fresh_page()
        head, staged = await self.run(SECOND, "ar", [(0, miss, 1), (2, hot(0, 0x10), 1)])
        (alone,) = await self.run(SECOND, "ar", [(0, answered, 2)])
        setup = ChoiceArrangement(miss, answered, latency(head), valid(staged) - 2 - head.cycle, latency(alone))
        if setup.offset <= 0 or setup.offset == 2:
            raise AssertionError(f"no free handshake cycle puts the answer into cycle {setup.choice} (needs {setup.offset})")
        return setup

    async def placed(self, setup, stream, label):
        transactions = await self.run(MEASURED, "ar", setup.schedule + stream)
        by_address = {transaction.address: transaction for transaction in transactions}
        head, staged, answered = (by_address[address] for _, address, _ in setup.schedule)
        start = head.cycle
        self.check(
            (staged.cycle - start, answered.cycle - start) == (2, setup.offset),
            f"arrangement, {label}: handshakes in cycles {staged.cycle - start} and {answered.cycle - start}, "
            f"planned 2 and {setup.offset}",
        )
        self.check(
            latency(head) == setup.head_latency,
            f"arrangement, {label}: the miss took {latency(head)} cycles, {setup.head_latency} on port {SECOND}",
        )
        if not stream:
            return head, staged, answered
        hits = [by_address[address] for _, address, _ in stream]
        return head, staged, answered, hits, transactions


COLD = 0x10_0000_0000
CHAIN_LENGTHS = (3, 6, 10)
SWEEP = range(-2, 40)
HELD_RESPONSE = 400
HIT_HELD = 100
HIT_ID = 2
MSI_ADDRESS = 0x0F00_0800


class Trial:
    def __init__(self, offset, transactions, remote, old, msi):
        self.offset = offset
        self.head, *self.chain, self.staged, self.hit = transactions
        self.remote = remote
        self.old = old
        self.msi = msi

    def row(self, start):
        staged = valid(self.staged) - start
        return (
            f"remote walk {self.offset:+d} presented at cycle {valid(self.remote) - start}: staged entry {'old' if self.old else 'new'} page at cycle {staged}, "
            f"hit handshake {self.hit.cycle - start} latency {latency(self.hit)}, SYNC MSI {self.msi - start}, "
            f"responses staged {self.staged.downstream.done_cycle - start} hit {self.hit.downstream.done_cycle - start}"
        )


@pyuvm.test()
class HitPastStagedReadAtFlip(IssueRulesTest):
    """A read hit that passes a staged read around the cycle in which a SYNC's flip marker arrives.

    The staged read holds a micro-TLB translation of a page that was remapped and then invalidated by an
    INVAL_VA ahead of the SYNC. It waits in the table behind a chain of same-ID reads headed by a walk that the
    invalidation makes stale, so SYNC step 2 holds the flip until that walk has answered. A stale walk on port 3,
    placed one cycle later in each trial, holds the flip one cycle later in each trial. The flip cannot be seen
    at the ports, so it is located by the staged read's address: the old page means it was bound before the
    flip, the new page that the flip discarded its translation. In the first trial with the old page after one
    with the new page the flip falls in the cycle of the staged read's choice or the next one, where the hit of
    another ID has its handshake. That trial or the next therefore places the flip in the hit's handshake
    cycle, one cycle apart at most, and every later trial places it after the handshake. From the next trial on
    the SYNC must wait for the hit's response, which takes a hit bound in the cycle of the flip to count in the
    epoch before it.

    Port 0's downstream responses are held for 400 cycles, so a SYNC that did not wait for a read would write
    its MSI long before that read's last beat. The downstream slave answers in address order, and the hit's
    read, which goes downstream ahead of the staged read, is moved behind it and answered 100 cycles late. A
    SYNC that waited for the staged read only is then told apart from one that waited for both.
    """

    budget = 600_000

    async def body(self):
        await self.prepare()
        self.env.downstream[MEASURED].ram.latency = HELD_RESPONSE
        self.table.map(COLD, self.image.data_page(), KIB4, READ_WRITE)
        self.table.map(COLD + KIB4, self.image.data_page(), KIB4, READ_WRITE)
        self.remapped = self.fresh_page()
        self.msi_cycles = {}
        self.env.walker.write_listeners.append(self.walker_write)

        for length in CHAIN_LENGTHS:
            trials = await self.sweep(length)
            if trials is not None:
                break
        else:
            self.check(False, "no chain length placed the flip after the staged read's choice: every trial bound the old page")
            return
        if any(trial.old for trial in trials):
            self.judge(trials)

    def walker_write(self, write, original):
        if write.address == MSI_ADDRESS and write.beats:
            self.msi_cycles[write.beats[0][0] & 0xFFFF_FFFF] = self.cycle

    async def sweep(self, length):
        span = await self.calibrate(length)
        trials = []
        for offset in SWEEP:
            trial = await self.trial(length, span, offset)
            trials.append(trial)
            print(f"flip: chain {length}, {trial.row(trial.head.cycle)}")
            if offset == SWEEP[0] and trial.old:
                return None
            old_after_new = [index for index in range(1, len(trials)) if trials[index].old and not trials[index - 1].old]
            if old_after_new and len(trials) >= old_after_new[0] + 3:
                return trials
        self.check(False, f"chain {length}: the staged read bound the new page in every trial up to offset {SWEEP[-1]}")
        return trials

    def chain(self, length, head, staged):
        return [(0, head, 1)] + [(1 + index, hot(index, 0x80), 1) for index in range(length)] + [(length + 1, staged, 1)]

    async def calibrate(self, length):
        transactions = await self.run(MEASURED, "ar", self.chain(length, self.fresh_page(), hot(length, 0xC0)))
        span = valid(transactions[-1]) - valid(transactions[0])
        self.check_order(transactions, f"chain of {length} alone")
        return span

    async def trial(self, length, span, offset):
        await self.run(MEASURED, "ar", [(0, self.remapped, 0)] + [(0, page, 0) for page in HOT_PAGES])
        old = self.table_target()
        self.table.map(self.remapped, self.image.data_page(), KIB4, READ_WRITE)

        data = 0x5A00_0000 | len(self.msi_cycles)
        await self.submit(
            Command(Opcode.INVAL_VA, vmid=1, asid=1, asid_valid=True, address=self.remapped),
            Command(Opcode.SYNC, msi=True, msi_data=data, msi_address=MSI_ADDRESS),
        )
        start = self.cycle + 4
        port0 = self.drivers[(MEASURED, "ar")]
        for step, address, axi_id in self.chain(length, COLD, self.remapped + 0x40):
            port0.add(start + step, address, axi_id, DID)
        self.drivers[(SECOND, "ar")].add(start + offset, COLD + KIB4, 5, DID)

        seen = self.seen[MEASURED]["ar"]
        first = len(seen)
        remote_first = len(self.seen[SECOND]["ar"])
        placed = []

        def place_hit(cycle):
            if placed or len(seen) <= first or seen[first].downstream is None:
                return
            placed.append(valid(seen[first]) + span - 1)
            port0.add(placed[0], hot(length + 1, 0x100), HIT_ID, DID)

        # the slave answers in address order, so the hit's read is moved behind the staged read and held longer
        waiting = self.env.downstream[MEASURED].ram.pending[0]
        delayed = []

        def hold_hit(cycle):
            for index, (due, item) in enumerate(waiting):
                if int(item.arid) == HIT_ID:
                    if not delayed:
                        delayed.append(item)
                        waiting[index] = (due + HIT_HELD, item)
                    if index < len(waiting) - 1:
                        entry = waiting[index]
                        del waiting[index]
                        waiting.append(entry)
                    return

        callbacks = self.env.sampler.callbacks
        callbacks.insert(callbacks.index(port0.sample), place_hit)
        callbacks.append(hold_hit)
        try:
            for _ in range(20_000):
                if data in self.msi_cycles and len(seen) - first == length + 3:
                    break
                await RisingEdge(self.dut.clk_i)
        finally:
            callbacks.remove(place_hit)
        transactions = seen[first:]
        for _ in range(8000):
            if all(transaction.done_cycle is not None for transaction in transactions):
                break
            await RisingEdge(self.dut.clk_i)
        callbacks.remove(hold_hit)
        if data not in self.msi_cycles:
            raise AssertionError(f"offset {offset}: the SYNC never wrote its MSI")
        remote = self.seen[SECOND]["ar"][remote_first:]
        await self.complete(MEASURED, "ar", transactions)
        await self.complete(SECOND, "ar", remote)

        trial = Trial(offset, transactions, remote[0], transactions[-2].downstream.address >> 12 == old >> 12, self.msi_cycles[data])
        label = f"offset {offset}"
        self.check(trial.hit.cycle == placed[0], f"{label}: the hit's handshake fell in cycle {trial.hit.cycle}, not {placed[0]}")
        self.check(latency(trial.hit) == MICRO_TLB_LIMIT, f"{label}: hit of another ID took {latency(trial.hit)} cycles")
        self.check_order(transactions[:-1], f"{label}: reads of one ID")
        if trial.old:
            self.check(
                valid(trial.staged) == trial.hit.cycle + 2 and self.ready_low(MEASURED, "ar", trial.hit.cycle + 1),
                f"{label}: staged read presented in cycle {valid(trial.staged)}, hit handshake in cycle {trial.hit.cycle}; "
                "it must wait for that handshake and take the register in the next cycle, with ARREADY low",
            )
            self.check(
                trial.msi > trial.staged.downstream.done_cycle,
                f"{label}: SYNC wrote its MSI in cycle {trial.msi}, before the last beat of the staged read bound before "
                f"the flip (cycle {trial.staged.downstream.done_cycle})",
            )
        return trial

    def table_target(self):
        entry = self.table.pte_address(self.remapped, 0)
        return pte_target(self.model.memory.read64(entry))

    def judge(self, trials):
        first_old = next(index for index in range(1, len(trials)) if trials[index].old and not trials[index - 1].old)
        later = [trial for trial in trials[first_old + 1 :] if trial.old]
        before, after = trials[first_old - 1], trials[first_old]
        moved = (valid(after.remote) - after.head.cycle) - (valid(before.remote) - before.head.cycle)
        self.check(moved == 1, f"arrangement: the remote walk's answer moved by {moved} cycles between the trials around the flip, not 1")
        print(
            f"flip: staged read first bound before the flip at remote offset {trials[first_old].offset:+d}, "
            f"so the flip falls in the hit's handshake cycle at offset {trials[first_old].offset:+d} or "
            f"{trials[first_old].offset + 1:+d}"
        )
        for trial in later:
            self.check(
                trial.msi > trial.hit.downstream.done_cycle,
                f"offset {trial.offset}: SYNC wrote its MSI in cycle {trial.msi}, before the last beat of the hit "
                f"(cycle {trial.hit.downstream.done_cycle}) whose handshake was not after the flip",
            )
        flipped = [trial.offset for trial in trials[first_old:] if not trial.old]
        self.check(not flipped, f"the staged read bound the new page again at offsets {flipped}, after the old page")
