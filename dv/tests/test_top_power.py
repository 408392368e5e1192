import pyuvm
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge
from env import TopTest
from images import KIB4, READ_WRITE
from qchannel import QChannel
from scoreboard import WALK_IDS

from lgn_model.formats import Access, Command, Opcode, Reg

DID = 0x0061
PAGE = 0x0300_0000


@pyuvm.test()
class QuiesceWithWalksAndSync(TopTest):
    """Quiesce requested while walks and a SYNC are in flight; the block accepts only after both have drained."""

    budget = 150_000

    async def body(self):
        dut = self.dut
        qchannel = QChannel(self)
        self.table_reads = 0
        self.env.walker.read_listeners.append(self.count_read)
        directory = await self.setup_two_level()
        await self.write_reg(Reg.CTRL, 0x02)
        table = self.stage1_device(directory, DID, vmid=3, asid=4)
        for index in range(7):
            table.map(PAGE + index * KIB4, self.image.data_page(), KIB4, READ_WRITE)
        invalidated = PAGE + 5 * KIB4
        response = await self.read(invalidated, DID, axi_id=5)
        self.check(response.resp == 0, f"read of {invalidated:#x} answered {response.resp}")

        # Walks of five pages, then an invalidation of the sixth and a SYNC that waits for their
        # downstream responses. The downstream memory holds those back for long enough that the
        # SYNC is still waiting when a walk of a seventh page starts just before the request.
        downstream = self.env.downstream[0].ram
        normal_latency = downstream.latency
        downstream.latency = 3000
        reads = [self.start_read(PAGE + index * KIB4, DID, axi_id=index) for index in range(5)]
        msi_count = len(self.scoreboard.msi_seen)
        await ClockCycles(dut.clk_i, 50)
        sync_index = (self.ring.tail + 1) % self.model.cq_entries
        await self.submit(
            Command(Opcode.INVAL_VA, vmid=3, address=invalidated),
            Command(Opcode.SYNC, msi=True, msi_data=0x7100, msi_address=0x0F00_0200),
        )
        for _ in range(200):
            if await self.read_reg(Reg.CQ_HEAD) == sync_index:
                break
            await ClockCycles(dut.clk_i, 5)
        downstream.latency = normal_latency
        late = self.start_read(PAGE + 6 * KIB4, DID, axi_id=6)
        await ClockCycles(dut.clk_i, 20)
        self.check(len(self.scoreboard.msi_seen) == msi_count, "the SYNC completed before the quiesce request")
        self.check(not all(read.is_set() for read in reads), "every read finished before the quiesce request")
        self.check(not late.is_set(), "the walk of the seventh page finished before the quiesce request")
        outcome = await qchannel.quiesce()
        self.check(outcome == "accept", f"quiesce with walks and a SYNC in flight ended in {outcome}")
        self.check(len(self.scoreboard.msi_seen) > msi_count, "quiesce accepted before the SYNC in flight completed")
        self.check(late.is_set(), "quiesce accepted before the read of the seventh page was answered")
        await RisingEdge(dut.clk_i)
        await qchannel.check_status()

        # an AR held while stopped
        held = self.start_read(PAGE + KIB4 + 0x10, DID, axi_id=7)
        for _ in range(20):
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            if int(dut.s0_axi_arvalid.value):
                self.check(int(dut.qactive_o.value) == 1, "qactive_o low in the first cycle of an AR while quiesced")
                break
        await ClockCycles(dut.clk_i, 50)
        await ReadOnly()
        qchannel.check_qactive("with an AR waiting while quiesced")
        self.check(not held.is_set(), "a read was served while quiesced")
        table_reads = self.walker_reads(PAGE + KIB4 + 0x10)
        self.check(await qchannel.release(), "qacceptn_o did not rise after the request was withdrawn")
        await held.wait()
        self.check(held.data.resp == 0, f"read after quiesce answered {held.data.resp}")
        await ClockCycles(dut.clk_i, 10)
        self.check_reads(table_reads, "retained page read after the exit")

        # the invalidated page walks again
        table_reads = self.walker_reads(invalidated + 0x20)
        response = await self.read(invalidated + 0x20, DID, axi_id=8)
        self.check(response.resp == 0, f"read of the invalidated page answered {response.resp}")
        await ClockCycles(dut.clk_i, 10)
        self.check_reads(table_reads, "invalidated page read after the exit")

    def walker_reads(self, va):
        expected, _ = self.model.expected_reads(Access(va, did=DID, priv=True))
        return self.table_reads, expected

    def count_read(self, read):
        if read.axi_id in WALK_IDS:
            self.table_reads += 1

    def check_reads(self, start, text):
        first, (low, high) = start
        made = self.table_reads - first
        self.logger.info("%s: %d table reads, the model allows %d to %d", text, made, low, high)
        self.check(low <= made <= high, f"{text}: {made} table reads, the model allows {low} to {high}")


@pyuvm.test()
class ReviewCase7QuiescePendingCommands(TopTest):
    """Quiesce requested with commands left in the enabled ring is denied, and the commands still run."""

    async def body(self):
        dut = self.dut
        qchannel = QChannel(self)
        await self.setup_two_level()
        msi_count = len(self.scoreboard.msi_seen)
        self.ring.push(Command(Opcode.INVAL_VMID, vmid=9))
        self.ring.push(Command(Opcode.SYNC, msi=True, msi_data=0x7200, msi_address=0x0F00_0280))
        self.ring.push(Command(Opcode.INVAL_ALL))
        await self.write_reg(Reg.CQ_TAIL, self.ring.tail)
        outcome = await qchannel.quiesce()
        self.check(outcome == "deny", f"quiesce with commands in the ring ended in {outcome}")
        await RisingEdge(dut.clk_i)
        dut.qreqn_i.value = 1
        for _ in range(20_000):
            if len(self.scoreboard.msi_seen) > msi_count:
                break
            await RisingEdge(dut.clk_i)
        self.check(len(self.scoreboard.msi_seen) > msi_count, "SYNC in the ring never completed after the deny")
        await ClockCycles(dut.clk_i, 5)
        await ReadOnly()
        self.check(int(dut.qdeny_o.value) == 0, "qdeny_o still high after the request was withdrawn")
