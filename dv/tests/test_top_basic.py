import pyuvm
from env import TopTest
from images import GIB1, KIB4, MIB2, READ_WRITE

from lgn_model.formats import PTE_U, REGISTERS, Cause, DeviceContext, Mode, Reg

DID = 0x0123
PERF_OFFSETS = range(0x100, 0x13C, 4)


@pyuvm.test()
class RegisterResetAndAccess(TopTest):
    """Reset values, RO writes, unmapped offsets and partial strobes."""

    async def body(self):
        for reg, spec in REGISTERS.items():
            if spec.access != "WO":
                await self.read_reg(reg, expected=spec.reset)
        for offset in PERF_OFFSETS:
            await self.read_reg(offset)
        for reg in (Reg.ID, Reg.CAP, Reg.VERSION, Reg.CQ_HEAD, Reg.FQ_TAIL, Reg.PWR_STATUS):
            await self.write_reg(reg, 0xFFFF_FFFF)
            await self.read_reg(reg, expected=REGISTERS[reg].reset)
        for offset in (0x018, 0x01C, 0x03C, 0x05C, 0x074, 0x08C, 0x0FC, 0x144, 0x200, 0xFFC):
            await self.read_reg(offset, expected=0)
            await self.write_reg(offset, 0x1234_5678)
        await self.write_reg(Reg.IRQ_ENABLE, 0x1F, strobe=0x1)
        await self.read_reg(Reg.IRQ_ENABLE, expected=0)
        for reg, value, expected in (
            (Reg.DDT_BASE_LO, 0xFFFF_FFFF, 0xFFFF_E000),
            (Reg.DDT_BASE_HI, 0xFFFF_FFFF, 0xFFFF),
            (Reg.CQ_BASE_LO, 0xFFFF_FFFF, 0xFFFF_F000),
            (Reg.CQ_SIZE, 0xC, 0xC),
            (Reg.CQ_SIZE, 0xD, 0xC),
            (Reg.FQ_MSI_ADDR_LO, 0xFFFF_FFFF, 0xFFFF_FFFC),
            (Reg.FQ_MSI_DATA, 0xDEAD_BEEF, 0xDEAD_BEEF),
            (Reg.IRQ_ENABLE, 0xFFFF_FFFF, 0x1FF),
            (Reg.PWR_CTRL, 0xFFFF_FFFF, 0xFF01),
            (Reg.CTRL, 0x33, 0x10),
            (Reg.CTRL, 0x21, 0x21),
        ):
            await self.write_reg(reg, value)
            await self.read_reg(reg, expected=expected)
        await self.read_reg(Reg.RESUME, expected=0)


@pyuvm.test()
class DirectoryOffAndBare(TopTest):
    """OFF terminates without a record, BARE passes the address."""

    expect_records = True

    async def body(self):
        page = self.image.data_page()
        response = await self.read(page + 0x40, DID)
        self.check(response.resp == 2, f"OFF mode read answered {response.resp}")
        await self.write_reg(Reg.CTRL, 0x11)
        response = await self.read(page + 0x10, DID)
        self.check(response.resp == 0, f"BARE read answered {response.resp}")
        await self.write(page + 0x20, bytes(range(16)), DID)
        response = await self.read(1 << 48 | page, DID)
        self.check(response.resp == 2, f"BARE read above 48 bits answered {response.resp}")
        self.check(not self.scoreboard.records, "a record was written in OFF or BARE mode")


@pyuvm.test()
class BypassAndFaultAll(TopTest):
    async def body(self):
        directory = await self.setup_two_level()
        directory.set_context(DID, DeviceContext(mode=Mode.BYPASS))
        directory.set_context(DID + 1, DeviceContext(mode=Mode.FAULT_ALL))
        page = self.image.data_page()
        response = await self.read(page, DID)
        self.check(response.resp == 0, "bypass read failed")
        await self.write(page + 0x100, bytes(range(32)), DID)
        response = await self.read(1 << 50 | page, DID)
        self.check(response.resp == 2, "bypass read above 48 bits not terminated")
        response = await self.read(page, DID + 1)
        self.check(response.resp == 2, "FAULT_ALL read not terminated")
        response = await self.write(page, bytes(16), DID + 1)
        self.check(response.resp == 2, "FAULT_ALL write not terminated")
        records = await self.wait_records(3)
        causes = sorted(record.cause for _, record in records)
        self.check(causes == [Cause.FAULT_ALL, Cause.FAULT_ALL, Cause.ACCESS_FAULT], f"causes {causes}")


class Stage1Pages(TopTest):
    fmt = "sv39"

    async def body(self):
        directory = await self.setup_two_level()
        table = self.image.stage1(self.fmt)
        directory.set_context(
            DID, DeviceContext(mode=Mode.S1, s1_sv48=self.fmt == "sv48", vmid=1, asid=2, s1_root_ppn=table.root_ppn)
        )
        high = 0x7F80_0000_0000 if self.fmt == "sv48" else 0
        mappings = [
            (high | 0x0040_0000, KIB4, self.image.data_page(KIB4)),
            (high | 0x0040_1000, KIB4, self.image.data_page(KIB4)),
            (high | 0x0060_0000, MIB2, self.image.data_page(MIB2)),
            (high | 0x4000_0000, GIB1, self.image.data_page(GIB1, tag=False)),
        ]
        offsets = (0, 0x10, -0x10, 0x800)
        for va, size, pa in mappings:
            table.map(va, pa, size, READ_WRITE)
            for offset in offsets:
                self.image.tag_page(pa + offset % size)
        for va, size, pa in mappings:
            for offset in offsets:
                response = await self.read(va + offset % size, DID)
                self.check(response.resp == 0, f"read {va + offset % size:#x} answered {response.resp}")
            await self.write(va + 0x20, bytes(range(16)), DID)
        for va, size, pa in mappings:
            response = await self.read(va + 0x30, DID, axi_id=3)
            self.check(response.resp == 0, f"second read {va:#x} answered {response.resp}")


@pyuvm.test()
class Stage1Sv39(Stage1Pages):
    fmt = "sv39"


@pyuvm.test()
class Stage1Sv48(Stage1Pages):
    fmt = "sv48"


class Stage2Pages(TopTest):
    nested = False
    s2_fmt = "sv39x4"

    async def body(self):
        directory = await self.setup_two_level()
        stage2 = self.image.stage2(self.s2_fmt)
        gpa_pages = [0x0020_0000, 0x0020_1000, 0x0060_0000]
        sizes = [KIB4, KIB4, MIB2]
        targets = [self.image.data_page(size) for size in sizes]
        for gpa, size, pa in zip(gpa_pages, sizes, targets):
            stage2.map(gpa, pa, size, READ_WRITE | PTE_U)
        if self.nested:
            space, gpa_tables = self.image.guest_space(stage2, (0x0100_0000, 0x0104_0000))
            stage1 = self.image.stage1("sv48", space, gpa_tables)
            vas = [0x7000_0000_0000 | gpa for gpa in gpa_pages]
            for va, gpa, size in zip(vas, gpa_pages, sizes):
                stage1.map(va, gpa, size, READ_WRITE)
            stage1.map(0x7000_4000_0000, 0x0060_0000, MIB2, READ_WRITE)
            vas.append(0x7000_4000_0000)
            context = DeviceContext(
                mode=Mode.NESTED,
                s1_sv48=True,
                s2_sv48=self.s2_fmt == "sv48x4",
                vmid=5,
                asid=6,
                s1_root_ppn=stage1.root_ppn,
                s2_root_ppn=stage2.root_ppn,
            )
        else:
            vas = gpa_pages
            context = DeviceContext(mode=Mode.S2, s2_sv48=self.s2_fmt == "sv48x4", vmid=5, s2_root_ppn=stage2.root_ppn)
        directory.set_context(DID, context)
        for va in vas:
            for offset in (0, 0x10, 0xFF0):
                response = await self.read(va + offset, DID)
                self.check(response.resp == 0, f"read {va + offset:#x} answered {response.resp}")
            await self.write(va + 0x40, bytes(range(16, 32)), DID)


@pyuvm.test()
class Stage2Sv39x4(Stage2Pages):
    s2_fmt = "sv39x4"


@pyuvm.test()
class Stage2Sv48x4(Stage2Pages):
    s2_fmt = "sv48x4"


@pyuvm.test()
class NestedSv48Sv39x4(Stage2Pages):
    nested = True
    s2_fmt = "sv39x4"


@pyuvm.test()
class NestedSv48Sv48x4(Stage2Pages):
    nested = True
    s2_fmt = "sv48x4"




@pyuvm.test()
class PerformanceCounters(TopTest):
    """Counters count accepted transactions exactly, stay ordered among themselves, and clear on a write."""

    async def body(self):
        directory = await self.setup_two_level()
        table = self.image.stage1("sv39")
        directory.set_context(DID, DeviceContext(mode=Mode.S1, vmid=1, asid=2, s1_root_ppn=table.root_ppn))
        for index in range(6):
            table.map(0x0040_0000 + index * KIB4, self.image.data_page(), KIB4, READ_WRITE)
        for offset in PERF_OFFSETS:
            await self.write_reg(offset, 0)
        accepted = 0
        for index in range(6):
            for offset in (0, 0x10, 0x20):
                await self.read(0x0040_0000 + index * KIB4 + offset, DID)
                accepted += 1
            await self.write(0x0040_0000 + index * KIB4 + 0x40, bytes(16), DID)
            accepted += 1
        await self.read(0x0090_0000, DID)
        accepted += 1
        await self.wait_records(1)
        for _ in range(100):
            if await self.read_reg(Reg.FQ_TAIL) == 1:
                break
        counters = {offset: await self.read_reg(offset) for offset in PERF_OFFSETS}
        self.check(counters[0x100] == accepted, f"XLATE_P0 {counters[0x100]}, expected {accepted}")
        self.check(all(counters[0x100 + 4 * port] == 0 for port in (1, 2, 3)), "XLATE of an idle port counted")
        self.check(0 < counters[0x110] < accepted, f"UTLB_HIT_P0 {counters[0x110]} of {accepted}")
        self.check(counters[0x124] <= counters[0x120], f"TLB_HIT {counters[0x124]} above TLB_LOOKUP {counters[0x120]}")
        self.check(counters[0x12C] >= 1 and counters[0x130] >= counters[0x12C], "WALK_START or WALK_READ not counted")
        self.check(counters[0x134] == 1, f"FAULT_RECORD {counters[0x134]}, expected 1")
        await self.write_reg(0x100, 0x1234)
        await self.read_reg(0x100, expected=0)
