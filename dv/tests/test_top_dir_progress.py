import pyuvm
from cocotb.triggers import RisingEdge
from env import TopTest
from images import KIB4, READ_WRITE

from lgn_model.formats import Command, Opcode, Reg

DID = 0x0F30
VA = 0x0070_0000
STREAM = 700
RING_LOG2 = 10
DIRECTORY_ID = 8
COMMAND_ID = 9
MISS_BUFFER_ENTRIES = 18
DIRECTORY_READ_BOUND = 3 * (MISS_BUFFER_ENTRIES + 1)


@pyuvm.test()
class ContextMissUnderInvalidations(TopTest):
    """A context miss completes while the command queue delivers invalidations faster than a directory walk ends."""

    async def body(self):
        directory = await self.setup_two_level(cq_log2=RING_LOG2)
        await self.write_reg(Reg.CTRL, 0x02)
        table = self.stage1_device(directory, DID, vmid=71, asid=5)
        page = self.image.data_page()
        table.map(VA, page, KIB4, READ_WRITE)

        # invalidations of other VMIDs and devices, none of which covers the request
        commands = []
        for index in range(STREAM):
            if index % 2:
                commands.append(Command(Opcode.INVAL_CTX, did=0x3000 + index, pid_valid=False))
            else:
                commands.append(Command(Opcode.INVAL_VA, vmid=0x100 + index, address=0x0123_4000 + index * KIB4))
        self.command_reads = []
        self.directory_reads = []
        self.env.walker.read_listeners.append(self.walker_read)
        await self.submit(*commands)
        while len(self.command_reads) < 2:
            await RisingEdge(self.dut.clk_i)

        start = self.cycle
        response = await self.read(VA + 0x40, DID)
        answered = self.cycle
        self.check(response.resp == 0, f"read behind the context miss answered {response.resp}")
        directory_reads = sum(1 for cycle in self.directory_reads if start <= cycle <= answered)
        commands_during = sum(1 for cycle in self.command_reads if start <= cycle <= answered)

        # the stream ends and a SYNC behind it completes
        for _ in range(400):
            if await self.read_reg(Reg.CQ_HEAD) == self.ring.tail:
                break
            await self.wait_cycles(200)
        print(
            f"directory walk: context miss answered after {answered - start} cycles and {directory_reads} directory reads, "
            f"{commands_during} command reads meanwhile, commands read until {self.command_reads[-1] - start} cycles after the miss"
        )
        self.check(
            directory_reads < DIRECTORY_READ_BOUND,
            f"context miss answered after {directory_reads} directory reads, the bound is fewer than {DIRECTORY_READ_BOUND}",
        )
        self.check(commands_during >= 2, f"only {commands_during} command reads while the miss waited")
        self.check(self.command_reads[-1] > answered, "no command was read after the answer, so the invalidations did not outlast the miss")
        await self.sync()
        response = await self.read(VA + 0x80, DID)
        self.check(response.resp == 0, f"read after the SYNC answered {response.resp}")

    def walker_read(self, read):
        if read.axi_id == COMMAND_ID:
            self.command_reads.append(self.cycle)
        elif read.axi_id == DIRECTORY_ID:
            self.directory_reads.append(self.cycle)

    async def wait_cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk_i)
