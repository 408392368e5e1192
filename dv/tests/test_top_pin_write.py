import pyuvm
from cocotb.triggers import ClockCycles
from env import TopTest
from images import KIB4, MIB2, READ_WRITE

from lgn_model.formats import PTE_A, PTE_D, PTE_R, PTE_U, PTE_W, Access, PinStatus, Reg
from scoreboard import WALK_IDS

DID = 0x0066
VMID = 31
ASID = 32
# VPN[8:0] and VPN[17:9] are both 1, at 512 sets and at 64
PAGE = 0x0020_1000
UNRELATED = 0x0300_5000
FILLERS = 8
ROUNDS = 2
PORTS = 4


class WritePinTest(TopTest):
    """Read PINs and then a write PIN of one page, whose 4 KiB and 2 MiB set indices are equal, just after reset.

    Every PIN answers OK. The write PIN's fill replaces the clean pinned entry, so the dirty translation stays
    through reads of more pages of its set than it has ways, and writes to the page then walk no table.
    """

    memory_latency = 24
    budget = 400_000
    accessed = False
    read_pins = 1
    unrelated = False

    async def body(self):
        directory = await self.setup_two_level()
        await self.write_reg(Reg.CTRL, 0x02)
        table = self.stage1_device(directory, DID, vmid=VMID, asid=ASID, ade=True)
        flags = PTE_R | PTE_W | PTE_U | (PTE_A if self.accessed else 0)
        leaf = table.map(PAGE, self.image.data_page(), KIB4, flags)
        fillers = [PAGE + number * MIB2 for number in range(1, FILLERS + 1)]
        for va in fillers + [UNRELATED]:
            table.map(va, self.image.data_page(), KIB4, READ_WRITE | PTE_U)
        self.table_reads = 0
        self.compares = 0
        self.env.walker.read_listeners.append(self.count_read)
        self.env.walker.write_listeners.append(self.count_write)

        if self.unrelated:
            await self.pin_and_check(UNRELATED, DID, PinStatus.OK)
        for _ in range(self.read_pins):
            await self.pin_and_check(PAGE, DID, PinStatus.OK)
        await self.pin_and_check(PAGE, DID, PinStatus.OK, write=True)
        self.check(self.model.memory.read64(leaf) & (PTE_A | PTE_D) == PTE_A | PTE_D, f"leaf of {PAGE:#x} lacks A or D after the write PIN")

        # reads of other pages of the set, on every port
        for round_number in range(ROUNDS):
            for index, va in enumerate(fillers):
                response = await self.read(va + 0x20, DID, port=(index + round_number) % PORTS, prot=0)
                self.check(response.resp == 0, f"filler read of {va:#x} answered {response.resp}")

        for port in range(PORTS):
            request = Access(PAGE + 0x40, did=DID, write=True, port=port)
            low, high = self.model.expected_reads(request)[0]
            self.check((low, high) == (0, 0), f"model gives {low} to {high} table reads of pinned {PAGE:#x}, test expects none")
            reads, compares = self.table_reads, self.compares
            response = await self.write(PAGE + 0x40, bytes(range(16)), DID, port=port, prot=0)
            self.check(response.resp == 0, f"write of {PAGE:#x} on port {port} answered {response.resp}")
            await ClockCycles(self.dut.clk_i, 20)
            made = self.table_reads - reads
            self.check(low <= made <= high, f"write of pinned {PAGE:#x} on port {port} made {made} table reads, model allows {low} to {high}")
            self.check(self.compares == compares, f"write of pinned {PAGE:#x} on port {port} made {self.compares - compares} AtomicCompares")

    def count_read(self, read):
        if read.axi_id in WALK_IDS:
            self.table_reads += 1

    def count_write(self, write, original):
        if write.atop:
            self.compares += 1


@pyuvm.test()
class CleanPageOneReadPin(WritePinTest):
    """A and D clear, one read PIN."""


@pyuvm.test()
class CleanPageTwoReadPins(WritePinTest):
    """A and D clear, two read PINs."""

    read_pins = 2


@pyuvm.test()
class AccessedPageOneReadPin(WritePinTest):
    """A set and D clear, one read PIN."""

    accessed = True


@pyuvm.test()
class AccessedPageTwoReadPins(WritePinTest):
    """A set and D clear, two read PINs."""

    accessed = True
    read_pins = 2


@pyuvm.test()
class CleanPageAfterUnrelatedPin(WritePinTest):
    """A PIN of a page of another set first, then A and D clear, one read PIN."""

    unrelated = True


@pyuvm.test()
class CleanPageTwoReadPinsAfterUnrelatedPin(WritePinTest):
    """A PIN of a page of another set first, then A and D clear, two read PINs."""

    unrelated = True
    read_pins = 2


@pyuvm.test()
class AccessedPageAfterUnrelatedPin(WritePinTest):
    """A PIN of a page of another set first, then A set and D clear, one read PIN."""

    unrelated = True
    accessed = True


@pyuvm.test()
class AccessedPageTwoReadPinsAfterUnrelatedPin(WritePinTest):
    """A PIN of a page of another set first, then A set and D clear, two read PINs."""

    unrelated = True
    accessed = True
    read_pins = 2
