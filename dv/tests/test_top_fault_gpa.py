import pyuvm
from cocotb.triggers import ClockCycles
from env import TopTest
from images import GIB1, KIB4, MIB2, READ_WRITE

from lgn_model.formats import PTE_U, Access, Cause, DeviceContext, Mode, Reg

DID = 0x0C40
VA = 0x0040_0000


class WholeGuestAddress(TopTest):
    """A stage-1 leaf whose output lies above 2^50 faults at stage 2 with the whole GPA in its record."""

    memory_latency = 40
    s2_format = "sv39x4"

    async def body(self):
        directory = await self.setup_two_level(fq_log2=5)
        await self.write_reg(Reg.CTRL, 0x02)
        stage2 = self.image.stage2(self.s2_format)
        space, gpa_tables = self.image.guest_space(stage2, (0x0100_0000, 0x0104_0000))
        stage1 = self.image.stage1("sv48", space, gpa_tables)
        directory.set_context(
            DID,
            DeviceContext(
                mode=Mode.NESTED,
                s1_sv48=True,
                s2_sv48=self.s2_format == "sv48x4",
                vmid=41,
                asid=3,
                s1_root_ppn=stage1.root_ppn,
                s2_root_ppn=stage2.root_ppn,
            ),
        )

        # in range, as a control
        target = self.image.data_page()
        self.image.tag_page(target + 0x10)
        stage2.map(0x0200_0000, target, KIB4, READ_WRITE | PTE_U)
        stage1.map(VA, 0x0200_0000, KIB4, READ_WRITE)

        # outputs at and above 2^50, the highest a PTE can name included
        leaves = [
            (VA + 1 * KIB4, (1 << 50) | 0x3000, KIB4),
            (VA + 2 * KIB4, (1 << 53) | 0x1_5000, KIB4),
            (VA + 3 * KIB4, (1 << 56) - KIB4, KIB4),
            (0x0080_0000, (1 << 55) | 0x4020_0000, MIB2),
            (0x8000_0000, (1 << 56) - GIB1, GIB1),
        ]
        if self.s2_format == "sv39x4":
            leaves.append((VA + 4 * KIB4, (1 << 49) | 0x7000, KIB4))
        for va, gpa, size in leaves:
            stage1.map(va, gpa, size, READ_WRITE)

        cases = [(VA + 0x10, False)]
        for va, gpa, size in leaves:
            cases.append((va + 0x20, False))
            cases.append((va + 0x40 + (size - KIB4 if size > KIB4 else 0), True))
        for address, write in cases:
            await self.check_case(address, write)

    async def check_case(self, address, write):
        access = Access(address, did=DID, write=write, priv=True)
        predicted = self.model.translate(access)
        records = len(self.scoreboard.records)
        if write:
            response = await self.write(address, bytes(range(16)), DID)
        else:
            response = await self.read(address, DID)
        name = f"{'write' if write else 'read'} va {address:#x}"
        self.check(response.resp == (2 if predicted.fault else 0), f"{name}: answered {response.resp}, model {predicted}")
        if not predicted.fault:
            await ClockCycles(self.dut.clk_i, 20)
            self.check(len(self.scoreboard.records) == records, f"{name}: a record was written for a translated access")
            return
        self.check(predicted.cause == Cause.GUEST_PAGE_FAULT, f"{name}: the model answers {predicted}")
        seen = await self.wait_records(records + 1)
        record = seen[records][1]
        self.check(
            record.without_stall() == predicted.record,
            f"{name}: record GPA {record.gpa:#x} cause {record.cause:#x}, model GPA {predicted.record.gpa:#x} cause {predicted.record.cause:#x}",
        )


@pyuvm.test()
class WholeGuestAddressSv39x4(WholeGuestAddress):
    s2_format = "sv39x4"


@pyuvm.test()
class WholeGuestAddressSv48x4(WholeGuestAddress):
    s2_format = "sv48x4"
