import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge
from env import TopTest
from images import KIB4, READ_WRITE

from lgn_model.formats import Irq, Reg

DID = 0x0D10
VA = 0x0030_0000
MSI_ADDRESS = 0x0F80_0040
MSI_DATA = 0xFA17_0C01
FAULT_BITS = Irq.FAULT | Irq.FQ_OVF | Irq.FQ_WERR
QUIET = 800


@pyuvm.test()
class FaultMsiErrorResponse(TopTest):
    """Fault MSIs to an address that answers with an error, with the status bits cleared while one is in flight."""

    async def body(self):
        directory = await self.setup_two_level(fq_log2=4)
        await self.write_reg(Reg.CTRL, 0x02)
        table = self.stage1_device(directory, DID, vmid=51, asid=2)
        table.map(VA, self.image.data_page(), KIB4, READ_WRITE)
        self.msis = []
        self.env.walker.write_listeners.append(self.walker_write)
        self.model.memory.error_pages.add(MSI_ADDRESS >> 12)
        await self.write_reg(Reg.FQ_MSI_ADDR_LO, MSI_ADDRESS)
        await self.write_reg(Reg.FQ_MSI_DATA, MSI_DATA)
        await self.write_reg(Reg.IRQ_ENABLE, FAULT_BITS)
        await self.write_reg(Reg.FQ_CTRL, 3)
        self.faults = 0

        # the bits are cleared while the failing MSI is in flight
        await self.fault()
        await self.wait_msis(1)
        seen = self.cycle
        await self.write_reg(Reg.IRQ_STATUS, 0x1F)
        self.check(self.cycle - seen < self.memory_latency // 2, f"the clear took {self.cycle - seen} cycles, the MSI may have ended")
        self.model.fault_msi_error()
        await self.expect("error after a clear in flight")

        # a fault while the bits are still set sends nothing
        await self.fault()
        await self.expect("fault while FQ_WERR is set")

        # clearing after the error allows the next MSI, which fails too
        await self.write_reg(Reg.IRQ_STATUS, 0x1F)
        await self.write_reg(Reg.FQ_STATUS, 3)
        await self.expect("clear after the error")
        await self.fault()
        await self.wait_msis(2)
        await ClockCycles(self.dut.clk_i, 2 * self.memory_latency)
        self.model.fault_msi_error()
        await self.expect("second failed MSI, bits left set")

        # with the error gone, the next clear and fault give a good MSI
        self.model.memory.error_pages.discard(MSI_ADDRESS >> 12)
        await self.write_reg(Reg.IRQ_STATUS, 0x1F)
        await self.write_reg(Reg.FQ_STATUS, 3)
        await self.fault()
        await self.wait_msis(3)
        await self.expect("good MSI")
        self.check(self.scoreboard.fault_msi_seen == 1, f"{self.scoreboard.fault_msi_seen} good fault MSIs, expected 1")
        self.check([error for _, error in self.msis] == [True, True, False], f"MSI responses {self.msis}")

    def walker_write(self, write, original):
        if write.size == 2 and write.length == 0 and write.axi_id == 10:
            self.msis.append((self.cycle, write.error))

    async def fault(self):
        """One terminated read of an unmapped page, and its record."""
        records = len(self.scoreboard.records)
        response = await self.read(VA + (1 + self.faults) * KIB4 + 0x10, DID)
        self.faults += 1
        self.check(response.resp == 2, f"fault {self.faults} answered {response.resp}")
        await self.wait_records(records + 1)
        for _ in range(self.memory_latency * 2):
            if await self.read_reg(Reg.FQ_TAIL) == self.faults:
                break
        self.model.registers[Reg.FQ_TAIL] = self.faults
        self.model.raise_irq(Irq.FAULT)

    async def wait_msis(self, count):
        for _ in range(4 * self.memory_latency):
            if len(self.msis) >= count:
                return
            await RisingEdge(self.dut.clk_i)
        self.check(False, f"{len(self.msis)} fault MSIs seen, expected {count}")

    async def expect(self, step):
        await ClockCycles(self.dut.clk_i, QUIET)
        self.check(
            len(self.msis) == self.model.fault_msis,
            f"{step}: {len(self.msis)} fault MSIs sent, the specification allows {self.model.fault_msis}",
        )
        for reg in (Reg.IRQ_STATUS, Reg.FQ_STATUS):
            expected, _ = self.model.read_register(reg)
            value = await self.read_reg(reg)
            self.check(value == expected, f"{step}: register {reg.name} reads {value:#x}, expected {expected:#x}")
        self.check(int(self.dut.irq_o.value) == int(self.model.irq_line), f"{step}: irq_o {self.dut.irq_o.value}")
