import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge
from env import TopTest
from images import KIB4, READ_WRITE
from qchannel import QChannel

from lgn_model.formats import PTE_U, Access, Command, Opcode, PinStatus, Reg
from scoreboard import DIRECTORY_ID, WALK_IDS

DID = 0x0091
VMID = 13
ASID = 14
PAGE = 0x0380_0000
USER = READ_WRITE | PTE_U


class QuiesceTest(TopTest):
    memory_latency = 60
    budget = 150_000

    async def prepare(self, pages=4, stall=False):
        directory = await self.setup_two_level()
        await self.write_reg(Reg.CTRL, 0x02)
        self.table = self.stage1_device(directory, DID, vmid=VMID, asid=ASID, stall=stall)
        for index in range(pages):
            self.table.map(PAGE + index * KIB4, self.image.data_page(), KIB4, USER)
        self.table_reads = 0
        self.directory_reads = 0
        self.env.walker.read_listeners.append(self.count_read)
        self.qchannel = QChannel(self)
        return directory

    # the pages are U=1 so that PIN can translate them, so every access is unprivileged

    async def read(self, *args, prot=0, **options):
        return await super().read(*args, prot=prot, **options)

    def start_read(self, *args, prot=0, **options):
        return super().start_read(*args, prot=prot, **options)

    def start_write(self, *args, prot=0, **options):
        return super().start_write(*args, prot=prot, **options)

    def count_read(self, read):
        if read.axi_id in WALK_IDS:
            self.table_reads += 1
        elif read.axi_id == DIRECTORY_ID:
            self.directory_reads += 1

    async def reads_for(self, va, port=0, text=None):
        """Read va alone and check its walker reads against the model; return (table, directory) reads."""
        (table_low, table_high), (directory_low, directory_high) = self.model.expected_reads(Access(va, did=DID))
        tables, directory = self.table_reads, self.directory_reads
        response = await self.read(va, DID, port=port)
        self.check(response.resp == 0, f"read {va:#x} on port {port} answered {response.resp}")
        await ClockCycles(self.dut.clk_i, 10)
        tables, directory = self.table_reads - tables, self.directory_reads - directory
        text = text or f"read {va:#x} on port {port}"
        self.logger.info(
            "%s: %d table reads (model %d to %d), %d directory reads (model %d to %d)",
            text, tables, table_low, table_high, directory, directory_low, directory_high,
        )  # fmt: skip
        self.check(table_low <= tables <= table_high, f"{text}: {tables} table reads, the model allows {table_low} to {table_high}")
        self.check(
            directory_low <= directory <= directory_high,
            f"{text}: {directory} directory reads, the model allows {directory_low} to {directory_high}",
        )
        return tables, directory

    async def request(self, **options):
        return await self.qchannel.quiesce(**options)

    async def release(self):
        return await self.qchannel.release()

    async def normal_operation(self, offset=0x70):
        for port in range(4):
            response = await self.read(PAGE + offset, DID, port=port)
            self.check(response.resp == 0, f"read on port {port} after the quiesce answered {response.resp}")
        await self.invalidate_and_sync(Command(Opcode.INVAL_VMID, vmid=VMID + 1))


class WarmCachesThenQuiesce(QuiesceTest):
    mode = 1

    async def body(self):
        await self.prepare()
        await self.write_reg(Reg.PWR_CTRL, self.mode)
        await self.submit(Command(Opcode.PIN, did=DID, address=PAGE + 3 * KIB4))
        self.check(self.model.pin_status == PinStatus.OK, f"model gives PIN_STATUS {self.model.pin_status}")
        await self.sync()
        for va in (PAGE, PAGE + KIB4):
            await self.reads_for(va + 0x10)
        await self.reads_for(PAGE + 2 * KIB4 + 0x10, port=1)
        await self.reads_for(PAGE + 0x20, text="second access to a warm page")

        outcome = await self.request()
        self.check(outcome == "accept", f"quiesce of an idle block ended in {outcome}")
        await RisingEdge(self.dut.clk_i)
        await self.qchannel.check_status()
        await self.release()
        await self.qchannel.check_status()

        await self.reads_for(PAGE + 0x30, text="micro-TLB page")
        await self.reads_for(PAGE + KIB4 + 0x30, port=2, text="main-TLB page")
        await self.reads_for(PAGE + 3 * KIB4 + 0x30, port=3, text="pinned page")
        await self.normal_operation()


@pyuvm.test()
class QuiesceInvalidateMode(WarmCachesThenQuiesce):
    """QMODE=1 clears every cache, pinned entries and the context cache included, so warm pages walk again."""

    mode = 1


@pyuvm.test()
class QuiesceRetainMode(WarmCachesThenQuiesce):
    """QMODE=0 keeps the caches, so warm pages make no table read after the exit."""

    mode = 0


@pyuvm.test()
class QuiesceDeniedByStall(QuiesceTest):
    """A stalled transaction denies the request; after its RESUME the block quiesces."""

    async def body(self):
        await self.prepare(stall=True)
        missing = PAGE + 8 * KIB4
        stalled = self.start_read(missing + 0x10, DID, axi_id=3)
        records = await self.wait_records(1)
        self.check(records[0][1].stalled, "the fault of a stall-mode context was not stalled")

        outcome = await self.request()
        self.check(outcome == "deny", f"quiesce with a stalled read ended in {outcome}")
        await self.release()
        self.check(not stalled.is_set(), "stalled read answered before its RESUME")
        response = await self.read(PAGE + 0x40, DID, axi_id=4)
        self.check(response.resp == 0, f"read of another ID after the deny answered {response.resp}")

        self.table.map(missing, self.image.data_page(), KIB4, USER)
        await self.submit(Command(Opcode.RESUME, retry=True, stall_tag=records[0][1].stall_tag))
        await stalled.wait()
        self.check(stalled.data.resp == 0, f"retried read answered {stalled.data.resp}")
        outcome = await self.request()
        self.check(outcome == "accept", f"quiesce after the RESUME ended in {outcome}")
        await self.release()
        await self.normal_operation()


@pyuvm.test()
class QuiesceDeniedByAddressValid(QuiesceTest):
    """An ARVALID, then an AWVALID, raised while a walk drains denies the request."""

    async def body(self):
        await self.prepare(pages=8)
        dut = self.dut
        for index, write in enumerate((False, True)):
            first = self.start_read(PAGE + (2 * index) * KIB4 + 0x10, DID, axi_id=1)
            await ClockCycles(dut.clk_i, 12)
            address = PAGE + (2 * index + 1) * KIB4 + 0x20
            started = []

            async def raise_late(address=address, write=write, started=started):
                await ClockCycles(dut.clk_i, 4)
                if write:
                    started.append(self.start_write(address, bytes(range(16)), DID, port=2, axi_id=2))
                else:
                    started.append(self.start_read(address, DID, port=1, axi_id=2))

            outcome = await self.request(address_valid=True, during=raise_late)
            late = started[0]
            kind = "AWVALID" if write else "ARVALID"
            self.check(outcome == "deny", f"quiesce with an {kind} during the drain ended in {outcome}")
            self.check(not first.is_set(), f"the walk finished before the {kind} was raised, so the case was not reached")
            await self.release()
            await first.wait()
            await late.wait()
            self.check(late.data.resp == 0, f"{kind} transaction after the deny answered {late.data.resp}")
        outcome = await self.request()
        self.check(outcome == "accept", f"quiesce of an idle block ended in {outcome}")
        await self.release()
        await self.normal_operation()


@pyuvm.test()
class QuiesceDeniedByHaltedRing(QuiesceTest):
    """A ring halted on an illegal command keeps CQ_HEAD behind CQ_TAIL, so the request is denied."""

    async def body(self):
        await self.prepare()
        msi_count = len(self.scoreboard.msi_seen)
        bad_index = self.ring.tail
        self.ring.push([Command(Opcode.INVAL_ALL).encode()[0] | 1 << 40, 0])
        self.ring.push(Command(Opcode.SYNC, msi=True, msi_data=0x7300, msi_address=0x0F00_0300))
        await self.write_reg(Reg.CQ_TAIL, self.ring.tail)
        for _ in range(100):
            if await self.read_reg(Reg.CQ_STATUS) & 2:
                break
            await ClockCycles(self.dut.clk_i, 20)
        await self.read_reg(Reg.CQ_HEAD, expected=bad_index)

        outcome = await self.request()
        self.check(outcome == "deny", f"quiesce with a halted ring ended in {outcome}")
        await self.release()

        self.model.write64(self.ring.base + 16 * bad_index, Command(Opcode.INVAL_ALL).encode()[0])
        await self.write_reg(Reg.CQ_STATUS, 2)
        for _ in range(20_000):
            if len(self.scoreboard.msi_seen) > msi_count:
                break
            await RisingEdge(self.dut.clk_i)
        self.check(len(self.scoreboard.msi_seen) > msi_count, "SYNC never completed after the error was cleared")
        outcome = await self.request()
        self.check(outcome == "accept", f"quiesce with an empty ring ended in {outcome}")
        await self.release()
        await self.normal_operation()


@pyuvm.test()
class QactiveWhileStopped(QuiesceTest):
    """While stopped, qactive_o follows ARVALID and APB PSEL, and falls once the block is idle."""

    async def body(self):
        dut = self.dut
        await self.prepare()
        await self.reads_for(PAGE + 0x10)
        outcome = await self.request()
        self.check(outcome == "accept", f"quiesce of an idle block ended in {outcome}")
        await ClockCycles(dut.clk_i, 400)
        await ReadOnly()
        self.qchannel.check_qactive("in a stopped, idle block")

        seen = []

        async def watch_apb():
            while True:
                await RisingEdge(dut.clk_i)
                await ReadOnly()
                if int(dut.apb_psel.value):
                    seen.append(int(dut.qactive_o.value))

        watcher = cocotb.start_soon(watch_apb())
        await self.qchannel.check_status()
        await self.read_reg(Reg.CQ_HEAD, expected=self.ring.tail)
        watcher.cancel()
        self.check(seen and all(seen), f"qactive_o during APB transfers while stopped: {seen}")
        await ClockCycles(dut.clk_i, 20)
        await ReadOnly()
        self.qchannel.check_qactive("after the APB transfers ended")

        # a command posted while stopped waits for the exit
        msi_count = len(self.scoreboard.msi_seen)
        await self.submit(Command(Opcode.SYNC, msi=True, msi_data=0x7400, msi_address=0x0F00_0380))
        await ClockCycles(dut.clk_i, 300)
        await ReadOnly()
        self.qchannel.check_qactive("with a command posted while stopped")
        self.check(len(self.scoreboard.msi_seen) == msi_count, "a command posted while stopped ran before the exit")
        await RisingEdge(dut.clk_i)

        held = self.start_read(PAGE + 0x20, DID, port=2, axi_id=5)
        valid_cycles = 0
        for _ in range(100):
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            if int(dut.s2_axi_arvalid.value):
                valid_cycles += 1
                self.check(int(dut.qactive_o.value) == 1, "qactive_o low with ARVALID high while stopped")
                self.check(int(dut.s2_axi_arready.value) == 0, "ARREADY high while stopped")
        self.check(valid_cycles > 0, "ARVALID never seen while stopped")
        self.check(not held.is_set(), "a read was served while stopped")

        await self.release()
        await held.wait()
        self.check(held.data.resp == 0, f"read held over the quiesce answered {held.data.resp}")
        for _ in range(20_000):
            if len(self.scoreboard.msi_seen) > msi_count:
                break
            await RisingEdge(dut.clk_i)
        self.check(len(self.scoreboard.msi_seen) > msi_count, "the SYNC posted while stopped never ran after the exit")
