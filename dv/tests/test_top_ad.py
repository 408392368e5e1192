from collections import defaultdict

import pyuvm
from env import TopTest
from images import KIB4, READ_WRITE, Allocator, Space
from scoreboard import WALK_IDS

from lgn_model.formats import PTE_A, PTE_D, PTE_R, PTE_U, PTE_V, PTE_W, Access, Cause, Command, DeviceContext, Mode, Opcode, Reg, make_pte
from lgn_model.walk import WALK_READ_LIMIT

DID = 0x0071
PAGE = 0x0500_0000
CLEAN = READ_WRITE & ~(PTE_A | PTE_D)
SOFTWARE_BIT = 1 << 8
GIB512_SHIFT = 39


@pyuvm.test()
class AccessedDirtyStage1(TopTest):
    """With ADE=1 a read sets A only and a write sets D, each by one AtomicCompare."""

    async def body(self):
        directory = await self.setup_two_level()
        table = self.stage1_device(directory, DID, ade=True)
        entries = [table.map(PAGE + index * KIB4, self.image.data_page(), KIB4, CLEAN) for index in range(3)]
        memory = self.model.memory
        await self.read(PAGE + 0x10, DID)
        self.check(memory.read64(entries[0]) & (PTE_A | PTE_D) == PTE_A, f"PTE after a read {memory.read64(entries[0]):#x}")
        await self.write(PAGE + 0x20, bytes(16), DID)
        self.check(memory.read64(entries[0]) & (PTE_A | PTE_D) == PTE_A | PTE_D, f"PTE after a write {memory.read64(entries[0]):#x}")
        await self.write(PAGE + KIB4 + 0x20, bytes(16), DID)
        self.check(memory.read64(entries[1]) & (PTE_A | PTE_D) == PTE_A | PTE_D, "A and D not set by a first write")
        self.check(memory.read64(entries[2]) & (PTE_A | PTE_D) == 0, "a page never accessed was updated")
        addresses = [address for address, _, _, _ in self.scoreboard.updates]
        self.check(set(addresses) == {entries[0], entries[1]}, f"AtomicCompare addresses {[hex(a) for a in addresses]}")


@pyuvm.test()
class AccessedDirtyNested(TopTest):
    """A nested write with every leaf clean: the updates follow walk order."""

    async def body(self):
        directory = await self.setup_two_level()
        stage2 = self.image.stage2("sv39x4")
        table_base = self.image.tables.take(0x4000, 0x4000)
        for index in range(4):
            stage2.map(0x0100_0000 + index * KIB4, table_base + index * KIB4, KIB4, CLEAN | PTE_U)
        space = Space(self.model, lambda gpa: gpa - 0x0100_0000 + table_base)
        stage1 = self.image.stage1("sv39", space, Allocator(0x0100_0000, 0x0100_4000))
        stage1.map(PAGE, 0x0200_0000, KIB4, CLEAN)
        stage2.map(0x0200_0000, self.image.data_page(), KIB4, CLEAN | PTE_U)
        directory.set_context(
            DID,
            DeviceContext(mode=Mode.NESTED, vmid=4, asid=5, ade=True, s1_root_ppn=stage1.root_ppn, s2_root_ppn=stage2.root_ppn),
        )
        predicted = self.model.translate(Access(PAGE + 0x30, did=DID, write=True, priv=True))
        await self.write(PAGE + 0x30, bytes(range(16)), DID)
        expected = []
        for address, _, _ in predicted.updates:
            if address not in expected:
                expected.append(address)
        seen = []
        for address, _, _, _ in self.scoreboard.updates:
            if address not in seen:
                seen.append(address)
        self.check(seen == expected, f"updates at {[hex(a) for a in seen]}, walk order {[hex(a) for a in expected]}")
        for address, _, new in predicted.updates:
            self.check(self.model.memory.read64(address) & new == new, f"PTE at {address:#x} lacks bits of {new:#x}")


@pyuvm.test()
class AtomicCompareAgainstSoftwareWrite(TopTest):
    """Software rewrites a PTE just before the walker's AtomicCompare lands: the compare fails and the walk reads it again."""

    async def body(self):
        directory = await self.setup_two_level()
        await self.write_reg(0x008, 0x02)
        table = self.stage1_device(directory, DID, ade=True)
        old, new = self.image.data_page(), self.image.data_page()
        entry = table.map(PAGE, old, KIB4, CLEAN)
        changed = []

        def rewrite(address):
            if address == entry and not changed:
                changed.append(address)
                self.model.write64(entry, make_pte(new >> 12, 1 | CLEAN))

        self.env.walker.before_atomic = rewrite
        response = await self.read(PAGE + 0x40, DID)
        self.check(response.resp == 0, f"read answered {response.resp}")
        self.check(changed == [entry], "no AtomicCompare reached the PTE")
        final = self.model.memory.read64(entry)
        self.check(final == make_pte(new >> 12, 1 | CLEAN | PTE_A), f"PTE {final:#x} after the retried update")
        failed = [update for update in self.scoreboard.updates if update[3] != update[1]]
        self.check(len(failed) == 1 and len(self.scoreboard.updates) == 2, f"updates {self.scoreboard.updates}")


class WalkTrace:
    """Reads and AtomicCompares of the walk slots on the walker port, in order, per AXI ID."""

    def __init__(self, walker):
        self.events = defaultdict(list)
        self.restarts = defaultdict(list)
        walker.read_listeners.append(self.read)
        walker.write_listeners.append(self.write)

    def read(self, read):
        if read.axi_id in WALK_IDS:
            self.events[read.axi_id].append(("read", read.address))

    def write(self, write, original):
        if write.atop:
            self.events[write.axi_id].append(("compare", write.address))
            compare = write.beats[0][0]
            if original is not None and original != compare:
                self.restarts[write.axi_id].append(len(self.events[write.axi_id]))

    def clear(self):
        self.events.clear()
        self.restarts.clear()

    def reads_since_restart(self, slot):
        start = self.restarts[slot][-1] if self.restarts[slot] else 0
        return sum(1 for kind, _ in self.events[slot][start:] if kind == "read")


class GuestTablePages:
    """Gives each stage-1 table page a guest page of its own 512 GiB region, mapped by a clean stage-2 leaf."""

    def __init__(self, test, stage2):
        self.test = test
        self.stage2 = stage2
        self.pages = {}
        self.region = 1

    def take(self, size=KIB4, align=None):
        gpa = self.region << GIB512_SHIFT
        self.region += 1
        self.pages[gpa] = self.test.image.tables.take()
        self.stage2.map(gpa, self.pages[gpa], KIB4, CLEAN | PTE_U)
        return gpa

    def translate(self, gpa):
        return self.pages[gpa & ~0xFFF] | (gpa & 0xFFF)


class CleanNestedTables(TopTest):
    """Sv48 over Sv48x4 tables whose every leaf lacks A and D, walked with ADE=1 and a cold walk cache.

    Every stage-1 table page and data page lies in its own 512 GiB guest
    region, so no stage-2 translation of a walk shares a non-leaf entry with
    another and every walk-cache lookup of the walk misses. Only a GPA that
    a restart translates again may find its own pointers.
    """

    data_region = 0x100

    async def build(self, vas):
        directory = await self.setup_two_level()
        await self.write_reg(Reg.CTRL, 0x02)
        self.trace = WalkTrace(self.env.walker)
        self.stage2 = self.image.stage2("sv48x4")
        self.guest_pages = GuestTablePages(self, self.stage2)
        self.space = Space(self.model, self.guest_pages.translate)
        self.stage1 = self.image.stage1("sv48", self.space, self.guest_pages)
        self.gpas = {}
        for index, va in enumerate(vas):
            self.gpas[va] = (self.data_region + index) << GIB512_SHIFT
            self.stage1.map(va, self.gpas[va], KIB4, CLEAN)
            self.stage2.map(self.gpas[va], self.image.data_page(), KIB4, CLEAN | PTE_U)
        directory.set_context(
            DID,
            DeviceContext(
                mode=Mode.NESTED,
                s1_sv48=True,
                s2_sv48=True,
                vmid=6,
                asid=7,
                ade=True,
                s1_root_ppn=self.stage1.root_ppn,
                s2_root_ppn=self.stage2.root_ppn,
            ),
        )

    def table_leaf(self, va, level):
        """Stage-2 leaf of the page of the stage-1 table at level for va."""
        return self.stage2.pte_address(self.stage1.pte_address(va, level, create=False) & ~0xFFF, 0, create=False)

    def stage1_leaf(self, va):
        return self.space.translate(self.stage1.pte_address(va, 0, create=False))

    def final_leaf(self, va):
        return self.stage2.pte_address(self.gpas[va], 0, create=False)

    async def walk(self, name, va, write, interference=None, cold=True, cause=None):
        """One walk, checked against the model's reads, AtomicCompares and PTE values.

        A walk that may use the walk cache (cold=False) reads a number of
        PTEs that the model does not predict, so only its AtomicCompares,
        its bound and the PTE values are checked.
        """
        if cold:
            await self.invalidate_and_sync(Command(Opcode.INVAL_ALL))
        self.trace.clear()
        memory = self.model.memory
        access = Access(va, did=DID, write=write, priv=True)
        interference = interference or {}
        predicted = self.model.translate(access, interference=interference)
        # a stage-2 translation repeated after a restart may start below the pointers the walk read before
        reusing = self.model.translate(access, interference=interference, reuse=True)
        if predicted.cause != cause:
            self.check(False, f"{name}: the model answers {predicted}, the test expects {cause}")
            return predicted
        before = {address: memory.read64(address) for address in predicted.reads}
        stored = []

        def interfere(read):
            if read.axi_id in WALK_IDS and read.address in interference and read.address not in stored:
                stored.append(read.address)
                self.model.write64(read.address, interference[read.address])

        self.env.walker.after_read = interfere
        if write:
            response = await self.write(va + 0x40, bytes(range(16)), DID)
        else:
            response = await self.read(va + 0x40, DID)
        self.env.walker.after_read = None
        self.check(response.resp == (2 if cause else 0), f"{name}: answered {response.resp}")
        self.check(sorted(stored) == sorted(interference), f"{name}: stores after the walker's read made at {[hex(a) for a in stored]}")

        slots = [slot for slot, events in self.trace.events.items() if events]
        self.check(len(slots) == 1, f"{name}: walk traffic on walk slots {slots}")
        seen = self.trace.events[slots[0]] if slots else []
        if seen != list(predicted.events) and seen == list(reusing.events):
            predicted = reusing
        expected = list(predicted.events)
        reads = [address for kind, address in seen if kind == "read"]
        compares = [address for kind, address in seen if kind == "compare"]
        failed = self.trace.restarts[slots[0]] if slots else []
        since_restart = self.trace.reads_since_restart(slots[0]) if slots else 0
        if cold:
            self.check(seen == expected, f"{name}: walker port {format_events(seen)}, model {format_events(expected)}")
            self.check(
                since_restart == predicted.reads_since_restart,
                f"{name}: {since_restart} reads since the walk's start or restart, model {predicted.reads_since_restart}",
            )
        else:
            expected_compares = [address for kind, address in expected if kind == "compare"]
            self.check(
                compares == expected_compares,
                f"{name}: AtomicCompares {[hex(a) for a in compares]}, model {[hex(a) for a in expected_compares]} ({format_events(seen)})",
            )
        self.check(since_restart <= WALK_READ_LIMIT, f"{name}: {since_restart} reads since the walk's start or restart, limit {WALK_READ_LIMIT}")
        self.check(len(compares) == len(predicted.atomics), f"{name}: {len(compares)} AtomicCompares, model {len(predicted.atomics)}")

        final = {address: interference.get(address, value) for address, value in before.items()}
        for address, _, new in predicted.updates:
            final[address] = new
        for address, value in final.items():
            self.check(memory.read64(address) == value, f"{name}: PTE at {address:#x} is {memory.read64(address):#x}, model {value:#x}")
        self.logger.info("%s: %d reads, %d AtomicCompares, %d failed", name, len(reads), len(compares), len(failed))
        return predicted


def format_events(events):
    return " ".join(f"{'R' if kind == 'read' else 'C'}{address:#x}" for kind, address in events)



@pyuvm.test()
class NestedCleanWalks(CleanNestedTables):
    """Uncached nested Sv48x4 reads and writes over clean tables: walker reads, AtomicCompares and PTEs against the model."""

    async def body(self):
        vas = [(index + 1) << 39 for index in range(3)]
        await self.build(vas)
        first = await self.walk("clean write", vas[0], True)
        self.check(
            len(first.reads) == WALK_READ_LIMIT and len(first.atomics) == 7,
            f"model gives {len(first.reads)} reads and {len(first.atomics)} AtomicCompares for a clean write",
        )
        await self.walk("clean read", vas[1], False)
        await self.walk("write after a read", vas[1], True)
        await self.walk("clean write below an accessed root", vas[2], True)
        await self.walk("write again", vas[0], True)


@pyuvm.test()
class NestedCompareRestarts(CleanNestedTables):
    """Another agent stores to a PTE between the walker's read of it and its AtomicCompare: re-read, restart and outcome against the model."""

    async def body(self):
        vas = [(index + 1) << 39 for index in range(4)]
        await self.build(vas)
        memory = self.model.memory
        other_gpa = (self.data_region + len(vas)) << GIB512_SHIFT
        self.stage2.map(other_gpa, self.image.data_page(), KIB4, CLEAN | PTE_U)

        leaf = self.table_leaf(vas[0], 2)
        await self.walk("table page's leaf accessed by another agent", vas[0], True, {leaf: memory.read64(leaf) | PTE_A})

        leaf = self.stage1_leaf(vas[1])
        await self.walk("stage-1 leaf moved to another page", vas[1], True, {leaf: make_pte(other_gpa >> 12, PTE_V | CLEAN)})

        leaf = self.final_leaf(vas[2])
        await self.walk("final leaf accessed by another agent", vas[2], False, {leaf: memory.read64(leaf) | PTE_A})

        # the leaf table page is already accessed, so its first AtomicCompare is the D of the stage-1 leaf's update
        leaf = self.table_leaf(vas[3], 0)
        self.model.write64(leaf, memory.read64(leaf) | PTE_A)
        await self.walk("leaf table page's leaf rewritten by another agent", vas[3], True, {leaf: memory.read64(leaf) | SOFTWARE_BIT})


@pyuvm.test()
class NestedWarmTablePage(CleanNestedTables):
    """A write whose leaf table page comes from a warm walk cache with D=0 at stage 2: that page is translated again for its D."""

    async def body(self):
        base = 1 << 39
        vas = [base, base + KIB4]
        await self.build(vas)
        memory = self.model.memory
        for level in range(4):
            leaf = self.table_leaf(base, level)
            self.model.write64(leaf, memory.read64(leaf) | PTE_A)
        for leaf in (self.stage1_leaf(base), self.final_leaf(base)):
            self.model.write64(leaf, memory.read64(leaf) | PTE_A | PTE_D)

        await self.walk("read that fills the walk cache", base, False)
        await self.walk("write beside it", base + KIB4, True, cold=False)
        kept = self.table_leaf(base, 0)
        seen = next((events for events in self.trace.events.values() if events), [])
        self.check(("compare", kept) in seen, f"no D on the leaf table page's stage-2 leaf at {kept:#x}")
        if ("read", kept) in seen and ("read", self.stage1_leaf(base + KIB4)) in seen:
            repeated = seen.index(("read", kept)) > seen.index(("read", self.stage1_leaf(base + KIB4)))
            self.logger.info("leaf table page %s", "translated again after the stage-1 leaf" if repeated else "read before the stage-1 leaf")


@pyuvm.test()
class NestedFaultAfterEarlyAccess(CleanNestedTables):
    """Walks that fault after setting A on table pages keep those A bits and make no other update."""

    async def body(self):
        vas = [(index + 1) << 39 for index in range(2)]
        await self.build(vas)
        memory = self.model.memory

        leaf = self.final_leaf(vas[0])
        self.model.write64(leaf, memory.read64(leaf) & ~PTE_V)
        predicted = await self.walk("final GPA not mapped", vas[0], True, cause=Cause.GUEST_PAGE_FAULT)
        self.check(len(predicted.atomics) == 4, f"model gives {len(predicted.atomics)} AtomicCompares before the fault")

        # the leaf table page is read-only at stage 2, so the stage-1 leaf's update faults on it
        leaf = self.table_leaf(vas[1], 0)
        self.model.write64(leaf, memory.read64(leaf) & ~PTE_W | PTE_R)
        predicted = await self.walk("leaf table page read-only", vas[1], False, cause=Cause.GUEST_PAGE_FAULT)
        self.check(predicted.record is not None and predicted.record.s1_table, f"model record {predicted.record}")
        self.check(len(predicted.reads) == WALK_READ_LIMIT - 4, f"model gives {len(predicted.reads)} reads before the fault")
        await self.wait_records(2)
