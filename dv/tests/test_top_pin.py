import pyuvm
from cocotb.triggers import ClockCycles
from env import TopTest
from images import GIB1, KIB4, MIB2, READ_WRITE

from lgn_model.formats import PTE_U, Access, Command, Opcode, PinStatus, Reg
from scoreboard import WALK_IDS

DID = 0x0081
VMID = 11
ASID = 12
SMALL = 0x0040_0000
LARGE = 0x01_0060_0000
HUGE = 0x10_0000_0000
USER = READ_WRITE | PTE_U
SCAN_REGION = 0x2000_0000
SCAN_SETS = tuple(0x01F + 0x40 * index for index in range(8))
SET_FILLERS = 8
FILL_ROUNDS = 3


class PinTest(TopTest):
    memory_latency = 24
    budget = 400_000

    async def prepare(self):
        directory = await self.setup_two_level()
        await self.write_reg(Reg.CTRL, 0x02)
        self.table = self.stage1_device(directory, DID, vmid=VMID, asid=ASID)
        self.table_reads = 0
        self.env.walker.read_listeners.append(self.count_read)
        self.small_frame = self.image.data_page(KIB4)
        self.large_frame = self.image.data_page(MIB2, tag=False)
        self.huge_frame = self.image.data_page(GIB1, tag=False)
        return directory

    def count_read(self, read):
        if read.axi_id in WALK_IDS:
            self.table_reads += 1

    def map_small(self, va):
        self.table.map(va, self.small_frame, KIB4, USER)

    def map_large(self, va):
        self.table.map(va, self.large_frame, MIB2, USER)
        self.image.tag_page(self.large_frame + (va & (MIB2 - 1)))

    def map_huge(self, va):
        self.table.map(va, self.huge_frame, GIB1, USER)
        self.image.tag_page(self.huge_frame + (va & (GIB1 - 1)))

    async def pin(self, va, expected, write=False):
        await self.submit(Command(Opcode.PIN, did=DID, address=va & ~0xFFF, write=write))
        predicted = self.model.pin_status
        self.check(predicted == expected, f"model gives PIN_STATUS {predicted} for {va:#x}, test expects {expected}")
        for _ in range(200):
            if await self.read_reg(Reg.CQ_HEAD) == self.ring.tail:
                break
            await ClockCycles(self.dut.clk_i, 10)
        else:
            self.check(False, f"PIN of {va:#x} never retired")
        status = await self.read_reg(Reg.CQ_STATUS)
        self.check(status & 0x2 == 0, f"CQ_STATUS {status:#x} after PIN of {va:#x} has ERR set")
        self.check(status >> 8 & 0x3 == predicted, f"PIN of {va:#x}: PIN_STATUS {status >> 8 & 3}, expected {predicted}")
        return status >> 8 & 0x3

    async def reads_for(self, va, port, offset=0x10):
        """Read va on port and return the number of page-table reads that it caused."""
        before = self.table_reads
        response = await self.read(va + offset, DID, port=port, prot=0)
        self.check(response.resp == 0, f"read {va + offset:#x} on port {port} answered {response.resp}")
        await ClockCycles(self.dut.clk_i, 20)
        return self.table_reads - before

    async def evict(self, addresses, port=0):
        for va in addresses:
            await self.read(va + 0x20, DID, port=port, prot=0)


@pyuvm.test()
class PinEachPageSize(PinTest):
    """PIN of a 4 KiB, 2 MiB and 1 GiB page answers OK, and the first access from a port walks no table."""

    async def body(self):
        await self.prepare()
        for va, mapper in ((SMALL, self.map_small), (LARGE, self.map_large), (HUGE, self.map_huge)):
            mapper(va)
        await self.pin(SMALL, PinStatus.OK)
        await self.pin(LARGE, PinStatus.OK, write=True)
        await self.pin(HUGE, PinStatus.OK)
        await self.pin(SMALL, PinStatus.OK)
        for port, va in ((1, SMALL), (2, LARGE), (3, HUGE)):
            count = await self.reads_for(va, port)
            self.check(count == 0, f"first access to pinned {va:#x} on port {port} made {count} table reads")


@pyuvm.test()
class PinSurvivesEviction(PinTest):
    """Pinned entries stay through traffic that overfills their set; an unpinned neighbour is only logged."""

    async def body(self):
        await self.prepare()
        small = [SMALL + index * MIB2 for index in range(20)]
        large = [LARGE + index * GIB1 for index in range(12)]
        huge = [HUGE + index * GIB1 for index in range(24)]
        for va in small:
            self.map_small(va)
        for va in large:
            self.map_large(va)
        for va in huge:
            self.map_huge(va)

        await self.pin(small[0], PinStatus.OK)
        await self.pin(large[0], PinStatus.OK)
        await self.pin(huge[0], PinStatus.OK)
        await self.read(small[1] + 0x10, DID, port=0, prot=0)
        await self.evict(small[2:] + large[1:] + huge[1:])

        for port, va in ((1, small[0]), (2, large[0]), (3, huge[0])):
            count = await self.reads_for(va, port)
            self.check(count == 0, f"pinned {va:#x} walked again ({count} table reads) after eviction traffic")
        neighbour = await self.reads_for(small[1], 1)
        self.logger.info("unpinned page in the pinned set: %d table reads after the eviction traffic", neighbour)

        await self.invalidate_and_sync(Command(Opcode.INVAL_CTX, did=DID))
        for port, va in ((1, small[0]), (2, large[0]), (3, huge[0])):
            count = await self.reads_for(va, port, 0x30)
            self.check(count == 0, f"pinned {va:#x} made {count} table reads after INVAL_CTX")


@pyuvm.test()
class PinLimitsAndFault(PinTest):
    """A third pin in one set and a ninth superpage pin give LIMIT; an unmapped page gives FAULT and no record."""

    async def body(self):
        await self.prepare()
        same_set = [SMALL + index * MIB2 for index in range(3)]
        huge = [HUGE + index * GIB1 for index in range(9)]
        for va in same_set:
            self.map_small(va)
        for va in huge:
            self.map_huge(va)
        self.map_large(LARGE)

        await self.pin(same_set[0], PinStatus.OK)
        await self.pin(same_set[1], PinStatus.OK, write=True)
        await self.pin(same_set[2], PinStatus.LIMIT)
        await self.pin(same_set[0], PinStatus.OK)
        await self.pin(SMALL + KIB4, PinStatus.FAULT)
        for va in huge[:8]:
            await self.pin(va, PinStatus.OK)
        await self.pin(huge[8], PinStatus.LIMIT)
        await self.pin(LARGE, PinStatus.OK)
        await self.pin(0x7F_F000_0000, PinStatus.FAULT)
        await ClockCycles(self.dut.clk_i, 500)
        self.check(not self.scoreboard.records, f"{len(self.scoreboard.records)} fault records written for PIN faults")
        await self.read_reg(Reg.FQ_TAIL, expected=0)

        # the freed way takes the next pin
        await self.invalidate_and_sync(Command(Opcode.INVAL_VA, vmid=VMID, asid=ASID, asid_valid=True, address=same_set[1]))
        await self.pin(same_set[2], PinStatus.OK)
        await self.invalidate_and_sync(Command(Opcode.INVAL_VA, vmid=VMID, address=huge[3]))
        await self.pin(huge[8], PinStatus.OK)


@pyuvm.test()
class InvalidationRemovesPin(PinTest):
    """An invalidation that covers a pinned entry removes it, so the next access walks; others leave it."""

    async def body(self):
        await self.prepare()
        for va in (SMALL, SMALL + KIB4):
            self.map_small(va)
        self.map_large(LARGE)
        self.map_huge(HUGE)
        await self.pin(SMALL, PinStatus.OK)
        await self.pin(SMALL + KIB4, PinStatus.OK)
        await self.pin(LARGE, PinStatus.OK)
        await self.pin(HUGE, PinStatus.OK)

        await self.invalidate_and_sync(Command(Opcode.INVAL_VA, vmid=VMID, asid=ASID, asid_valid=True, address=SMALL))
        count = await self.reads_for(SMALL, 1)
        self.check(count > 0, "access after INVAL_VA of a pinned page made no table read")
        count = await self.reads_for(SMALL + KIB4, 1)
        self.check(count == 0, f"pinned neighbour of the invalidated page made {count} table reads")

        await self.invalidate_and_sync(Command(Opcode.INVAL_VMID, vmid=VMID + 1))
        count = await self.reads_for(LARGE, 2)
        self.check(count == 0, f"INVAL_VMID of another VMID removed a pin ({count} table reads)")

        await self.invalidate_and_sync(Command(Opcode.INVAL_ASID, vmid=VMID, asid=ASID))
        count = await self.reads_for(LARGE, 3)
        self.check(count > 0, "access after INVAL_ASID of a pinned 2 MiB page made no table read")

        await self.invalidate_and_sync(Command(Opcode.INVAL_ALL))
        count = await self.reads_for(HUGE, 3, 0x40)
        self.check(count > 0, "access after INVAL_ALL of a pinned 1 GiB page made no table read")


@pyuvm.test()
class PinBehindActiveScan(PinTest):
    """A PIN right behind an INVAL_VMID of its VMID in the ring keeps its pin through refills of its set.

    The INVAL_VMID scans the main TLB, and the PIN's page is mapped and not in any TLB, so the PIN walks and
    its fill is written at the end of the walk. A PIN sent while the scan runs would have that fill cleared
    when the scan reaches its set later. Eight pages in sets spread over the index range are pinned in turn,
    each behind its own INVAL_VMID and followed by a SYNC. The page's set is then refilled by three rounds of
    reads of eight other pages of the set, on a new port each round, the micro-TLBs are cleared by INVAL_CTX,
    and the page is read. Its leaf must not be read on the walker port after the PIN has retired.
    """

    memory_latency = 8

    async def body(self):
        await self.prepare()
        self.leaf_log = []
        self.env.walker.read_listeners.append(self.note_leaf)
        pages = [SCAN_REGION + set_index * KIB4 for set_index in SCAN_SETS]
        self.leaves = {}
        fillers = {}
        for va in pages:
            fillers[va] = [va + number * MIB2 for number in range(1, SET_FILLERS + 1)]
            for page in [va] + fillers[va]:
                self.leaves[self.table.map(page, self.image.data_page(KIB4), KIB4, USER)] = page

        start = self.cycle
        await self.invalidate_and_sync(Command(Opcode.INVAL_VMID, vmid=VMID))
        print(f"pin: INVAL_VMID and SYNC alone took {self.cycle - start} cycles")

        for number, va in enumerate(pages):
            label = f"set {va >> 12 & 0x1FF:#05x}"
            access = Access(va + 0x10, did=DID, port=number % 4)
            (low, _), _ = self.model.expected_reads(access)
            self.check(low > 0, f"arrangement: the model holds {va:#x} before its PIN, so the PIN would not walk")

            # invalidation, PIN and SYNC in one tail write
            self.ring.push(Command(Opcode.INVAL_VMID, vmid=VMID))
            self.ring.push(Command(Opcode.PIN, did=DID, address=va))
            start = self.env.walker.cycle
            await self.sync()
            retired = self.env.walker.cycle
            predicted = self.model.pin_status
            self.check(predicted == PinStatus.OK, f"model gives PIN_STATUS {predicted} for {va:#x}, test expects OK")
            status = await self.read_reg(Reg.CQ_STATUS)
            self.check(status & 0x2 == 0, f"CQ_STATUS {status:#x} after PIN of {va:#x} has ERR set")
            self.check(
                status >> 8 & 0x3 == predicted,
                f"PIN of {va:#x} behind INVAL_VMID: PIN_STATUS {status >> 8 & 3}, model gives {predicted}",
            )
            walk = [cycle - start for cycle in self.leaf_cycles({va}, start)]
            self.check(walk, f"arrangement: the PIN of {va:#x} read no leaf, so it did not walk")
            print(f"pin: {label}, leaf read by the PIN {walk} cycles after CQ_TAIL, SYNC done at {retired - start}")

            since = self.env.walker.cycle
            for round_number in range(FILL_ROUNDS):
                pending = [
                    self.start_read(page + 0x20, DID, port=(index + round_number + number) % 4, axi_id=index % 4, prot=0)
                    for index, page in enumerate(fillers[va])
                ]
                for operation in pending:
                    await operation.wait()
                    self.check(operation.data.resp == 0, f"{label}: filler read answered {operation.data.resp}")
            refills = len(self.leaf_cycles(set(fillers[va]), since))
            self.check(
                refills > SET_FILLERS,
                f"{label}: {refills} leaf reads of {SET_FILLERS} fillers over {FILL_ROUNDS} rounds, so the set was never refilled",
            )

            await self.invalidate_and_sync(Command(Opcode.INVAL_CTX, did=DID))
            (low, high), _ = self.model.expected_reads(access)
            self.check((low, high) == (0, 0), f"model gives {low} to {high} table reads of pinned {va:#x}, test expects none")
            count = await self.reads_for(va, access.port)
            self.check(low <= count <= high, f"read of pinned {va:#x} made {count} table reads, model allows {low} to {high}")
            again = [cycle - retired for cycle in self.leaf_cycles({va}, retired)]
            self.check(not again, f"pinned {va:#x} had its leaf read {again} cycles after its PIN retired")
            print(f"pin: {label}, {refills} leaf reads of fillers, {count} table reads of the pinned page")

    def note_leaf(self, read):
        if read.axi_id in WALK_IDS and read.address in self.leaves:
            self.leaf_log.append((read.cycle, read.address))

    def leaf_cycles(self, pages, since):
        return [cycle for cycle, address in self.leaf_log if cycle >= since and self.leaves[address] in pages]
