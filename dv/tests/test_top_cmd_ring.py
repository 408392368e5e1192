import pyuvm
from cocotb.triggers import ClockCycles
from env import TopTest
from perf_support import quiet_axi_logs

from lgn_model.formats import Command, Opcode, Reg

RING_LOG2 = 9
COMMANDS_PER_PAGE = 256
COMMAND_ID = 9


@pyuvm.test()
class CommandReadsStayInPage(TopTest):
    """A ring of two pages whose head is one entry past a multiple of four: no command read crosses 4 KiB."""

    busy = 0.0
    downstream_busy = 0.0
    memory_latency = 20

    async def body(self):
        quiet_axi_logs(self.dut)
        await self.setup_two_level(cq_log2=RING_LOG2)
        await self.write_reg(Reg.CTRL, 0x02)
        self.reads = []
        self.env.walker.read_listeners.append(self.walker_read)

        # one command first, so that later reads start at 4k + 1
        await self.submit(Command(Opcode.INVAL_CTX, did=0x2100))
        await self.wait_head(1)
        await self.submit(*[Command(Opcode.INVAL_CTX, did=0x2101 + index) for index in range(COMMANDS_PER_PAGE + 40)])
        await self.wait_head(self.ring.tail)
        await self.sync()

        crossing = [(cycle, address, length) for cycle, address, length in self.reads if address >> 12 != (address + 8 * length) >> 12]
        near_end = [address for _, address, _ in self.reads if (address & 0xFFF) >= 0xFD0]
        self.check(near_end, "no command read started in the last three entries of a page, so the case was not reached")
        for cycle, address, length in crossing:
            self.check(False, f"command read in cycle {cycle} at {address:#x} with ARLEN {length} crosses 4 KiB")

    def walker_read(self, read):
        if read.axi_id == COMMAND_ID:
            self.reads.append((self.cycle, read.address, read.length))

    async def wait_head(self, index, limit=200):
        for _ in range(limit):
            if await self.read_reg(Reg.CQ_HEAD) == index:
                return
            await ClockCycles(self.dut.clk_i, 50)
        raise AssertionError(f"CQ_HEAD never reached {index}")
