import pyuvm
from cocotb.triggers import ClockCycles
from env import TopTest
from images import GIB1, KIB4, MIB2, READ_WRITE
from perf_support import read_counters, wait_drained

from lgn_model.formats import PTE_A, PTE_D, PTE_R, PTE_U, PTE_W, Access, Command, DeviceContext, Mode, Opcode, PinStatus, Reg
from scoreboard import WALK_IDS

DID = 0x00B3
VMID = 27
ASID = 0x41
PAGE = 0x0610_0000
HUGE = 0x14_0000_0000
FILLERS = 0x0800_0000
FILLER_COUNT = 36
FRESH = 0x0A00_0000
FRESH_COUNT = 16
CLEAN = PTE_R | PTE_W | PTE_A | PTE_U
DIRTY = READ_WRITE | PTE_U
ROUNDS = 4
GUEST_TABLES = 0x0100_0000
GUEST_PAGE = 0x0300_0000


def same_set(index):
    return PAGE + index * MIB2


class DirtyFillTest(TopTest):
    memory_latency = 24
    budget = 600_000

    async def prepare(self, nested=False):
        directory = await self.setup_two_level()
        await self.write_reg(Reg.CTRL, 0x02)
        self.leaves = {}
        self.walker_log = []
        self.compares = []
        self.env.walker.read_listeners.append(self.note_read)
        self.env.walker.write_listeners.append(self.note_write)
        if nested:
            self.nested_device(directory)
        else:
            self.table = self.stage1_device(directory, DID, vmid=VMID, asid=ASID, ade=True)
            self.translate_table = lambda address: address
        self.fillers = [FILLERS + index * KIB4 for index in range(FILLER_COUNT)]
        self.fresh = [FRESH + index * KIB4 for index in range(FRESH_COUNT)]
        for va in self.fillers + self.fresh:
            self.map(va, DIRTY)

    def nested_device(self, directory):
        stage2 = self.image.stage2("sv39x4")
        space, allocator = self.image.guest_space(stage2, (GUEST_TABLES, GUEST_TABLES + 0x1_0000))
        self.stage2 = stage2
        self.table = self.image.stage1("sv39", space, allocator)
        self.translate_table = space.translate
        self.next_guest_page = GUEST_PAGE
        context = DeviceContext(
            mode=Mode.NESTED, ade=True, vmid=VMID, asid=ASID, s1_root_ppn=self.table.root_ppn, s2_root_ppn=stage2.root_ppn
        )
        directory.set_context(DID, context)

    def note_read(self, read):
        if read.axi_id in WALK_IDS:
            self.walker_log.append(read.address)

    def note_write(self, write, original):
        if write.atop:
            self.compares.append((write.address, write.beats[0][0], write.beats[1][0]))

    def map(self, va, flags, size=KIB4):
        """Map va to a fresh tagged frame; in a nested context both stages get the flags."""
        frame = self.image.data_page(size, tag=size == KIB4)
        if size != KIB4:
            self.image.tag_page(frame + (va & (size - 1) & ~(KIB4 - 1)))
        if hasattr(self, "stage2"):
            guest = self.next_guest_page
            self.next_guest_page += size
            leaf = self.translate_table(self.table.map(va, guest, size, flags))
            self.leaves[va] = [leaf, self.stage2.map(guest, frame, size, flags)]
        else:
            self.leaves[va] = [self.table.map(va, frame, size, flags)]
        return self.leaves[va]

    # traffic and counts

    async def touch(self, va, write=False, port=0, offset=0x40):
        if write:
            response = await self.write(va + offset, bytes(range(16)), DID, port=port, prot=0)
        else:
            response = await self.read(va + offset, DID, port=port, prot=0)
        self.check(response.resp == 0, f"{'write' if write else 'read'} of {va + offset:#x} on port {port} answered {response.resp}")

    async def measured(self, va, write, port, predict=True, offset=0x40):
        """One access alone: its table reads against the model, and the counters and leaf reads it caused."""
        request = Access(va + offset, did=DID, write=write, port=port)
        expected = self.model.expected_reads(request)[0] if predict else None
        if expected and hasattr(self, "stage2"):
            # table pages here share stage-2 pointers, so a walk may reuse those it has read
            expected = (min(expected[0], len(self.model.translate(request, reuse=True).reads)), expected[1])
        await wait_drained(self)
        await ClockCycles(self.dut.clk_i, 10)
        names = ["TLB_LOOKUP", "TLB_HIT", "WALK_START", f"UTLB_HIT_P{port}"]
        before = await read_counters(self, names)
        mark, compares = len(self.walker_log), len(self.compares)
        await self.touch(va, write, port, offset)
        await ClockCycles(self.dut.clk_i, 20)
        after = await read_counters(self, names)
        reads = self.walker_log[mark:]
        seen = {
            "reads": len(reads),
            "leaf": sum(1 for address in reads if address in self.leaves[va]),
            "compares": self.compares[compares:],
            **{name.split("_P")[0]: (after[name] - before[name]) & 0xFFFF_FFFF for name in names},
        }
        kind = "write" if write else "read"
        if expected is not None:
            low, high = expected
            text = f"{kind} of {va:#x} on port {port} made {seen['reads']} table reads, model allows {low} to {high}"
            self.check(low <= seen["reads"] <= high, text)
        self.logger.info("%s of %#x on port %d: %s", kind, va, port, seen)
        return seen

    def check_one_walk(self, seen, va, port, text):
        """The first write to a clean entry walks once and sets D by one AtomicCompare on each clean leaf."""
        leaves = self.leaves[va]
        where = f"{text}: write of {va:#x} on port {port}"
        self.check(seen["leaf"] == len(leaves), f"{where} read its leaves {seen['leaf']} times, expected {len(leaves)} (one walk)")
        self.check(seen["WALK_START"] == 1, f"{where} started {seen['WALK_START']} walks, expected 1")
        updated = sorted(address for address, compare, swap in seen["compares"] if swap == compare | PTE_D)
        wanted = sorted(leaves)
        self.check(updated == wanted, f"{where} set D at {[hex(a) for a in updated]}, expected once on each of {[hex(a) for a in wanted]}")
        for leaf in leaves:
            self.check(self.model.memory.read64(leaf) & PTE_D, f"{text}: leaf {leaf:#x} of {va:#x} lacks D after the write")

    def check_hit(self, seen, va, port, text, write=True):
        """A later access finds the dirty entry: no walk, and a micro-TLB miss is a main-TLB hit."""
        where = f"{text}: {'write' if write else 'read'} of {va:#x} on port {port}"
        self.check(seen["reads"] == 0 and seen["WALK_START"] == 0, f"{where} walked ({seen['reads']} table reads, WALK_START +{seen['WALK_START']})")
        if seen["UTLB_HIT"] == 0:
            counts = f"TLB_LOOKUP +{seen['TLB_LOOKUP']} and TLB_HIT +{seen['TLB_HIT']}"
            self.check(seen["TLB_LOOKUP"] == 1 and seen["TLB_HIT"] == 1, f"{where} missed the micro-TLB with {counts}, expected one main-TLB hit")
        self.check(not seen["compares"], f"{where} made AtomicCompares {seen['compares']}")

    async def flush_micro_tlbs(self):
        # INVAL_CTX clears the micro-TLB entries and filters of the device and leaves the main TLB
        await self.invalidate_and_sync(Command(Opcode.INVAL_CTX, did=DID))
        # the reloaded context entry probes no 4 KiB entry until it has filled one, so a fresh page is walked first
        await self.touch(self.fresh.pop(0), port=3)

    async def thrash(self, port):
        """More pages than a micro-TLB holds on the port, and a write of another page to move the AW filter."""
        for va in self.fillers:
            await self.touch(va, port=port)
        await self.touch(self.fillers[0], write=True, port=port)

    async def written_after_read(self, va, text, by_thrash=False, offset=0x40):
        """Read va, write it, then write it again after each micro-TLB flush: one walk for the first write only."""
        await self.measured(va, False, 0, offset=offset)
        seen = await self.measured(va, True, 0, offset=offset)
        self.check_one_walk(seen, va, 0, f"{text}, first write")
        reached = 0
        for round_number in range(ROUNDS):
            if by_thrash:
                await self.thrash(0)
            else:
                await self.flush_micro_tlbs()
            seen = await self.measured(va, True, 0, offset=offset)
            self.check_hit(seen, va, 0, f"{text}, write {round_number + 2}")
            if not by_thrash:
                self.check(seen["UTLB_HIT"] == 0, f"{text}: write {round_number + 2} hit the micro-TLB after INVAL_CTX and a SYNC")
            reached += seen["UTLB_HIT"] == 0
        self.check(reached > 0, f"{text}: no write after the flushes reached the main TLB, so the test did not look at it")
        await self.flush_micro_tlbs()
        seen = await self.measured(va, False, 0, offset=offset)
        self.check_hit(seen, va, 0, f"{text}, read after the writes", write=False)

    # PIN

    async def pin(self, va, expected, write=False):
        await self.pin_and_check(va, DID, expected, write)

    async def refill_set(self, pages, rounds=2):
        """Reads of more pages of one set than it has ways, on every port, so that every unpinned way is replaced."""
        await self.flush_micro_tlbs()
        for round_number in range(rounds):
            for index, va in enumerate(pages):
                await self.touch(va, port=(index + round_number) % 4)


@pyuvm.test()
class InvalCtxLeavesMainTlb(DirtyFillTest):
    """The flush that the other tests use: after INVAL_CTX, a SYNC and the walk of a fresh page, pages read before hit the main TLB."""

    async def body(self):
        await self.prepare()
        clean, dirty = PAGE, same_set(1)
        self.map(clean, CLEAN)
        self.map(dirty, DIRTY)
        await self.measured(clean, False, 0)
        await self.measured(dirty, False, 0)
        for round_number in range(2):
            await self.flush_micro_tlbs()
            seen = await self.measured(clean, False, round_number)
            self.check_hit(seen, clean, round_number, f"clean page after INVAL_CTX {round_number + 1}", write=False)
            seen = await self.measured(dirty, True, round_number)
            self.check_hit(seen, dirty, round_number, f"dirty page after INVAL_CTX {round_number + 1}")


@pyuvm.test()
class PageWrittenAfterRead(DirtyFillTest):
    """A 4 KiB page with A=1 and D=0 is read, then written five times with INVAL_CTX between the writes: only the first write walks."""

    async def body(self):
        await self.prepare()
        self.map(PAGE, CLEAN)
        await self.written_after_read(PAGE, "4 KiB page")


@pyuvm.test()
class PageWrittenAfterReadMicroTlbThrash(DirtyFillTest):
    """The same with 36 other pages read and one written on the port between the writes instead of INVAL_CTX."""

    async def body(self):
        await self.prepare()
        self.map(PAGE, CLEAN)
        for va in self.fillers:
            await self.touch(va)
        await self.written_after_read(PAGE, "4 KiB page, thrashed micro-TLB", by_thrash=True)


@pyuvm.test()
class SuperpageWrittenAfterRead(DirtyFillTest):
    """A clean 1 GiB page is read and then written: the first write walks once and every later write of the page hits."""

    async def body(self):
        await self.prepare()
        self.map(HUGE, CLEAN, GIB1)
        await self.written_after_read(HUGE, "1 GiB page", offset=0x5040)
        # another 4 KiB page of the same superpage needs the same dirty entry
        await self.flush_micro_tlbs()
        seen = await self.measured(HUGE, True, 1, predict=False, offset=0x9040)
        self.check_hit(seen, HUGE, 1, "1 GiB page, write of another 4 KiB page")


@pyuvm.test()
class NestedPageWrittenAfterRead(DirtyFillTest):
    """Nested Sv39 over Sv39x4 with both leaves clean: the first write walks once and sets D on both, later writes hit."""

    async def body(self):
        await self.prepare(nested=True)
        self.map(PAGE, CLEAN)
        await self.written_after_read(PAGE, "nested page")


@pyuvm.test()
class PageReadOnOnePortWrittenOnAnother(DirtyFillTest):
    """A page read on port 0 and written on port 1 walks once for the write; writes on ports 0, 2 and 3 then hit the main TLB."""

    async def body(self):
        await self.prepare()
        self.map(PAGE, CLEAN)
        await self.measured(PAGE, False, 0)
        seen = await self.measured(PAGE, True, 1)
        self.check_one_walk(seen, PAGE, 1, "write on port 1")
        for port in (0, 2, 3, 1):
            seen = await self.measured(PAGE, True, port)
            self.check_hit(seen, PAGE, port, "write after the write of port 1")
            self.check(port == 1 or seen["UTLB_HIT"] == 0, f"write of {PAGE:#x} on port {port} hit its micro-TLB, which held at most the clean entry")
        await self.flush_micro_tlbs()
        for port in range(4):
            seen = await self.measured(PAGE, True, port)
            self.check_hit(seen, PAGE, port, "write after INVAL_CTX")


@pyuvm.test()
class ReadPinThenWrites(DirtyFillTest):
    """A PIN with WRITE=0 of a clean page, then writes: one walk, one pinned entry that is dirty and outlives refills of its set."""

    async def body(self):
        await self.prepare()
        pinned, second, third = same_set(0), same_set(1), same_set(2)
        others = [same_set(3 + index) for index in range(8)]
        self.map(pinned, CLEAN)
        for va in [second, third] + others:
            self.map(va, DIRTY)
        await self.pin(pinned, PinStatus.OK)

        seen = await self.measured(pinned, True, 1)
        self.check_one_walk(seen, pinned, 1, "first write to the pinned page")
        for round_number in range(ROUNDS):
            await self.flush_micro_tlbs()
            seen = await self.measured(pinned, True, round_number % 4)
            self.check_hit(seen, pinned, round_number % 4, f"write {round_number + 2} to the pinned page")

        # the set holds one pinned way, so one more PIN fits
        await self.pin(second, PinStatus.OK)
        await self.pin(third, PinStatus.LIMIT)

        # refills replace every unpinned way, so a write that still hits found the pinned entry dirty
        await self.refill_set(others)
        await self.flush_micro_tlbs()
        for port in range(4):
            seen = await self.measured(pinned, True, port)
            self.check_hit(seen, pinned, port, "write to the pinned page after refills of its set")
        seen = await self.measured(second, False, 2)
        self.check_hit(seen, second, 2, "read of the second pinned page after refills", write=False)


@pyuvm.test()
class WritePinOfCleanPin(DirtyFillTest):
    """A PIN with WRITE=1 of a page pinned clean walks once, answers OK and adds no pin; later writes hit the pinned entry."""

    async def body(self):
        await self.prepare()
        pinned, second, third = same_set(0), same_set(1), same_set(2)
        others = [same_set(3 + index) for index in range(8)]
        self.map(pinned, CLEAN)
        for va in [second, third] + others:
            self.map(va, DIRTY)
        await self.pin(pinned, PinStatus.OK)
        await self.pin(second, PinStatus.OK)

        await wait_drained(self)
        before = await read_counters(self, ["WALK_START"])
        mark, compares = len(self.walker_log), len(self.compares)
        await self.pin(pinned, PinStatus.OK, write=True)
        after = await read_counters(self, ["WALK_START"])
        seen = {
            "reads": len(self.walker_log) - mark,
            "leaf": sum(1 for address in self.walker_log[mark:] if address in self.leaves[pinned]),
            "compares": self.compares[compares:],
            "WALK_START": (after["WALK_START"] - before["WALK_START"]) & 0xFFFF_FFFF,
        }
        self.check_one_walk(seen, pinned, 0, "write PIN of the clean pinned page")
        await self.pin(third, PinStatus.LIMIT)

        await self.refill_set(others)
        await self.flush_micro_tlbs()
        for port in range(4):
            seen = await self.measured(pinned, True, port)
            self.check_hit(seen, pinned, port, "write to the page pinned clean and pinned again for writing")
