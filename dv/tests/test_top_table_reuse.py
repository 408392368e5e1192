import pyuvm
from cocotb.triggers import ClockCycles
from env import TopTest
from images import KIB4, READ, page_tag

from lgn_model.formats import PTE_U, PTE_V, Access, Command, DeviceContext, Mode, Opcode, Reg, make_pte
from scoreboard import WALK_IDS

DID = 0x0055
VMID = 21
ASID = 22
VA = 0x20_0000_5000
NEIGHBOUR = 0x20_00E0_0000
GUEST_TABLES = 0x1000_0000
GUEST_DATA = 0x4000_0000
LEAF = READ | PTE_U
PORTS = 4


class TableReuseTest(TopTest):
    """Nested device whose stage-1 leaf table moves to a new page, and whose old page is reused after the SYNC.

    Until the SYNC both tables are legal. After its MSI the walk cache holds no entry of the VMID, so the
    walk of VA starts at S1_ROOT_PPN, reads only PTEs of the current tables, and reaches the new data page.
    """

    memory_latency = 24
    sv48 = False
    opcode = Opcode.INVAL_VA

    async def body(self):
        directory = await self.setup_two_level()
        await self.write_reg(Reg.CTRL, 0x02)
        self.stage2 = self.image.stage2("sv48x4" if self.sv48 else "sv39x4")
        self.space, self.guest_tables = self.image.guest_space(self.stage2, (GUEST_TABLES, GUEST_TABLES + 0x1_0000))
        self.stage1 = self.image.stage1("sv48" if self.sv48 else "sv39", self.space, self.guest_tables)
        directory.set_context(
            DID,
            DeviceContext(
                mode=Mode.NESTED,
                s1_sv48=self.sv48,
                s2_sv48=self.sv48,
                vmid=VMID,
                asid=ASID,
                s1_root_ppn=self.stage1.root_ppn,
                s2_root_ppn=self.stage2.root_ppn,
            ),
        )
        self.next_gpa = GUEST_DATA
        self.frame_of = {}
        for va in (VA, NEIGHBOUR):
            self.guest_page(va)
        self.reads = []
        self.env.walker.read_listeners.append(self.note_read)

        # warm the TLBs and the walk cache
        for va in (VA, NEIGHBOUR):
            await self.read_tag(va, 0, self.frame_of[va])

        # move the leaf table of VA and map VA to a new guest page
        self.leaf_gpa = self.stage1.pte_address(VA, 0) & ~(KIB4 - 1)
        self.old_page = self.space.translate(self.leaf_gpa)
        self.move_leaf_table()
        second = self.guest_page(VA, remap=True)
        for offset in range(0, KIB4, 8):
            self.model.write64(self.old_page + offset, 0)

        await self.invalidate_and_sync(self.invalidation())

        # reuse the old page, with leaves to a frame that no current table maps
        stray = self.image.data_page()
        stray_gpa = self.next_gpa
        self.next_gpa += KIB4
        self.stage2.map(stray_gpa, stray, KIB4, LEAF)
        for offset in range(0, KIB4, 8):
            self.model.write64(self.old_page + offset, make_pte(stray_gpa >> 12, PTE_V | LEAF))

        mark = len(self.reads)
        request = Access(VA, did=DID, port=0)
        low, high = self.model.expected_reads(request)[0]
        # the table GPAs share stage-2 pointers, so the walk may reuse those it has read itself
        low = min(low, len(self.model.translate(request, reuse=True).reads))
        cold = set(self.model.translate(request).reads)
        self.check(self.old_page not in {address & ~(KIB4 - 1) for address in cold}, "arrangement: the current tables reach the old page")

        await self.read_tag(VA, 0, second)
        walk = self.reads[mark:]
        self.check(low <= len(walk) <= high, f"{self.name}: walk of {VA:#x} made {len(walk)} table reads, model allows {low} to {high}")
        stray_reads = [hex(address) for address in walk if address not in cold]
        self.check(not stray_reads, f"{self.name}: walk of {VA:#x} read {stray_reads}, which are not on its path in the current tables")
        for level, address in self.stage1_entries().items():
            self.check(address in walk, f"{self.name}: walk of {VA:#x} did not read the level-{level} stage-1 PTE at {address:#x}")
        for port in range(1, PORTS):
            await self.read_tag(VA, port, second)
        await ClockCycles(self.dut.clk_i, 20)
        freed = [hex(address) for address in self.reads[mark:] if address & ~(KIB4 - 1) == self.old_page]
        self.check(not freed, f"{self.name}: walker read the freed table page at {freed} after the SYNC")

    @property
    def name(self):
        return f"{self.opcode.name}, {'Sv48' if self.sv48 else 'Sv39'}"

    def invalidation(self):
        if self.opcode == Opcode.INVAL_ASID:
            return Command(Opcode.INVAL_ASID, vmid=VMID, asid=ASID)
        if self.opcode == Opcode.INVAL_GPA:
            return Command(Opcode.INVAL_GPA, vmid=VMID, address=self.leaf_gpa)
        return Command(Opcode.INVAL_VA, vmid=VMID, address=VA)

    def note_read(self, read):
        if read.axi_id in WALK_IDS:
            self.reads.append(read.address)

    def guest_page(self, va, remap=False):
        frame = self.image.data_page()
        gpa = self.next_gpa
        self.next_gpa += KIB4
        self.stage2.map(gpa, frame, KIB4, LEAF)
        if remap:
            self.write_new_leaf(va, gpa)
        else:
            self.stage1.map(va, gpa, KIB4, LEAF)
        self.frame_of[va] = frame
        return frame

    def move_leaf_table(self):
        """Copy the leaf table to a new system page and point the stage-2 leaf of its GPA there."""
        new_page = self.image.tables.take()
        for offset in range(0, KIB4, 8):
            self.model.write64(new_page + offset, self.model.memory.read64(self.old_page + offset))
        self.stage2.map(self.leaf_gpa, new_page, KIB4, LEAF)
        self.leaf_table_pa = new_page

    def write_new_leaf(self, va, gpa):
        offset = 8 * self.stage1.fmt.index(va, 0)
        self.model.write64(self.leaf_table_pa + offset, make_pte(gpa >> 12, PTE_V | LEAF))

    def stage1_entries(self):
        """System addresses of the stage-1 PTEs of VA in the current tables, by level."""
        entries = {}
        for level in range(1, self.stage1.fmt.levels):
            entries[level] = self.space.translate(self.stage1.pte_address(VA, level, create=False))
        entries[0] = self.leaf_table_pa + 8 * self.stage1.fmt.index(VA, 0)
        return entries

    async def read_tag(self, va, port, frame):
        response = await self.read(va, DID, port=port, prot=0)
        words = [int.from_bytes(response.data[index : index + 8], "little") for index in (0, 8)]
        tag = page_tag(frame >> 12)
        self.check(response.resp == 0, f"read of {va:#x} on port {port} answered {response.resp}")
        self.check(words == [tag, tag ^ 1], f"read of {va:#x} on port {port} returned {[hex(word) for word in words]}, frame {frame:#x} holds {tag:#x}")


class StageOneTableMoveTest(TableReuseTest):
    """The same with the leaf table copied to a new guest page, and the level-1 stage-1 entry pointed at it.

    The old table page keeps its stage-2 leaf, so a walk that starts from the stage-1 entry cached before
    the SYNC reads the old page.
    """

    def move_leaf_table(self):
        new_gpa = self.guest_tables.take()
        new_page = self.space.translate(new_gpa)
        for offset in range(0, KIB4, 8):
            self.model.write64(new_page + offset, self.model.memory.read64(self.old_page + offset))
        self.stage1.set_entry(VA, 1, make_pte(new_gpa >> 12, PTE_V))
        self.leaf_table_pa = new_page


@pyuvm.test()
class InvalVaSv39(TableReuseTest):
    """INVAL_VA of VA and a SYNC, Sv39 over Sv39x4."""


@pyuvm.test()
class InvalVaSv48(TableReuseTest):
    """INVAL_VA of VA and a SYNC, Sv48 over Sv48x4."""

    sv48 = True


@pyuvm.test()
class InvalAsidSv39(TableReuseTest):
    """INVAL_ASID and a SYNC, Sv39 over Sv39x4."""

    opcode = Opcode.INVAL_ASID


@pyuvm.test()
class InvalAsidSv48(TableReuseTest):
    """INVAL_ASID and a SYNC, Sv48 over Sv48x4."""

    sv48 = True
    opcode = Opcode.INVAL_ASID


@pyuvm.test()
class InvalGpaSv39(StageOneTableMoveTest):
    """INVAL_GPA of the old table page and a SYNC, Sv39 over Sv39x4."""

    opcode = Opcode.INVAL_GPA


@pyuvm.test()
class InvalGpaSv48(StageOneTableMoveTest):
    """INVAL_GPA of the old table page and a SYNC, Sv48 over Sv48x4."""

    sv48 = True
    opcode = Opcode.INVAL_GPA
