import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge
from env import TopTest
from images import KIB4, READ, READ_WRITE, page_tag
from qchannel import QChannel

from lgn_model.formats import PTE_U, Command, Irq, Opcode, PageRequest, Reg, ResponseCode
from lgn_model.page_requests import PRQ_AUTO, PRQ_RECORD

PORTS = 4
VMID = 21
PAGE = 0x0420_0000
PAGE_NUMBER = PAGE >> 12
MSI_BASE = 0x0F00_0800
PQ_EN = 1
PQ_WERR = 1 << 1
PQ_BUSY = 1 << 2
CQ_ERR = 1 << 1
CQ_PRGR_FULL = 1 << 10
PRQ_WRITE_ID = 11

SUCCESS = ResponseCode.SUCCESS
INVALID = ResponseCode.INVALID
FAILURE = ResponseCode.FAILURE


class PageRequestRaces(TopTest):
    memory_latency = 60
    budget = 120_000

    def connect_phase(self):
        self.record_writes = []
        self.record_errors = []
        self.record_responses = []
        self.register_writes = []
        self.presented = None
        self.env.sampler.callbacks.append(self.watch_record_writes)

    def watch_record_writes(self, cycle):
        """Record writes as (handshake cycle, address, cycle AWVALID rose), B responses, and completed APB writes."""
        dut = self.dut
        valid = int(dut.mw_axi_awvalid.value) and int(dut.mw_axi_awid.value) == PRQ_WRITE_ID
        if valid and self.presented is None:
            self.presented = cycle
        if valid and int(dut.mw_axi_awready.value):
            self.record_writes.append((cycle, int(dut.mw_axi_awaddr.value), self.presented))
        if not valid or int(dut.mw_axi_awready.value):
            self.presented = None
        if int(dut.mw_axi_bvalid.value) and int(dut.mw_axi_bready.value) and int(dut.mw_axi_bid.value) == PRQ_WRITE_ID:
            self.record_responses.append((cycle, int(dut.mw_axi_bresp.value)))
            if int(dut.mw_axi_bresp.value):
                self.record_errors.append(cycle)
        if int(dut.apb_psel.value) and int(dut.apb_penable.value) and int(dut.apb_pready.value) and int(dut.apb_pwrite.value):
            self.register_writes.append((cycle, int(dut.apb_paddr.value), int(dut.apb_pwdata.value)))

    async def write_reg_cycle(self, reg, value):
        """Write a register and return the cycle of the APB completion, at which the write takes effect."""
        count = len(self.register_writes)
        await self.write_reg(reg, value)

        # the APB master returns at the completing edge, which the sampler may not have seen yet
        await RisingEdge(self.dut.clk_i)
        done = [cycle for cycle, address, data in self.register_writes[count:] if address == reg and data == value]
        self.check(len(done) == 1, f"APB writes of {reg.name} seen: {self.register_writes[count:]}")
        return done[0] if done else self.cycle

    @property
    def pages(self):
        return self.model.page_requests

    def device_port(self, port):
        return self.env.page_ports[port]

    async def prepare(self, pq_log2=4):
        self.directory = await self.setup_two_level()
        await self.write_reg(Reg.CTRL, 0x02)
        self.pq_entries = 1 << pq_log2
        self.pq_base = self.image.fault_queue(pq_log2)
        await self.write_reg(Reg.PQ_BASE_LO, self.pq_base & 0xFFFF_FFFF)
        await self.write_reg(Reg.PQ_BASE_HI, self.pq_base >> 32)
        await self.write_reg(Reg.PQ_SIZE, pq_log2)
        await self.write_reg(Reg.IRQ_ENABLE, 0x1FF)

    def device(self, did, pre=True, pages=1, flags=READ_WRITE):
        table = self.stage1_device(self.directory, did, vmid=VMID, asid=did & 0xFF, pre=pre)
        for index in range(pages):
            table.map(PAGE + index * KIB4, self.image.data_page(), KIB4, flags)
        return table

    async def send(self, port, request):
        return await self.device_port(port).send(
            request.did,
            request.pid,
            request.pid_valid,
            request.read,
            request.write,
            request.exec,
            request.priv,
            request.page,
            request.group,
            request.last,
        )

    def start(self, port, request):
        return cocotb.start_soon(self.send(port, request))

    def refuse_responses(self, port, refuse=True):
        self.device_port(port).set_ready(0.0 if refuse else 1.0)
        self.pages.stop_taking(port, refuse)

    def sync_command(self, tag):
        count = len(self.model.syncs)
        return Command(Opcode.SYNC, msi=True, msi_data=0x5A00_0000 | tag << 8 | count & 0xFF, msi_address=MSI_BASE + 4 * (count % 64))

    def prgr(self, port, request, code):
        return Command(Opcode.PRGR, port=port, did=request.did, pid=request.pid, pid_valid=request.pid_valid, group=request.group, code=code)

    async def wait_msis(self, count, limit=20_000):
        for _ in range(limit):
            if len(self.scoreboard.msi_seen) >= count:
                return self.cycle
            await RisingEdge(self.dut.clk_i)
        return None

    async def wait_register(self, reg, mask, value, limit=5_000, step=10):
        for _ in range(limit // step):
            if await self.read_reg(reg) & mask == value:
                return True
            await ClockCycles(self.dut.clk_i, step)
        self.check(False, f"{reg.name} never reached {value:#x} under mask {mask:#x}")
        return False

    async def wait_responses(self, port, count, limit=5_000):
        if not await self.device_port(port).wait_responses(count, limit):
            self.check(False, f"port {port}: {len(self.device_port(port).responses)} page responses, expected {count}")

    def responses(self, port, first=0):
        return [
            (entry["did"], entry["pid"], bool(entry["pid_valid"]), entry["group"], entry["code"])
            for entry in self.device_port(port).responses[first:]
        ]

    def check_answers(self, port, requests, code, text, first=0):
        """Independent check from the automatic-answer rule: code for each last=1 request, in order, nothing for last=0."""
        wanted = [(r.did, r.pid_valid, r.group, int(code)) for r in requests if r.last]
        seen = self.responses(port, first)
        fields = [(did, pid_valid, group, code) for did, _, pid_valid, group, code in seen]
        self.check(fields == wanted, f"{text}: port {port} page responses {seen}, expected {wanted} (did, pid_valid, group, code)")

        # an automatic answer carries the PID of its request, or 0 when that is not valid
        pids = [r.pid if r.pid_valid else 0 for r in requests if r.last]
        if fields == wanted:
            self.check([entry[1] for entry in seen] == pids, f"{text}: port {port} answers carry PIDs {[entry[1] for entry in seen]}, the requests {pids}")

    async def quiet(self, cycles=300):
        await ClockCycles(self.dut.clk_i, cycles)
        self.scoreboard.settle_page_requests()

    async def check_model_registers(self, text, registers=(Reg.PQ_TAIL, Reg.PQ_STATUS, Reg.IRQ_STATUS, Reg.CQ_STATUS)):
        # the model has no CQ_STATUS.BUSY, so wait for the queue to retire its last command
        if self.model.registers[Reg.CQ_CTRL] & 1:
            await self.wait_register(Reg.CQ_HEAD, 0xFFF, self.model.registers[Reg.CQ_TAIL] & (self.model.cq_entries - 1))
        for reg in registers:
            expected = self.model.read_register(reg)[0]
            value = await self.read_reg(reg)
            self.check(value == expected, f"{text}: {reg.name} reads {value:#x}, the model gives {expected:#x}")
        for offset in (PRQ_RECORD, PRQ_AUTO):
            expected = self.model.predicted_counter(offset)
            value = await self.read_reg(offset)
            self.check(value == expected, f"{text}: counter {offset:#x} reads {value}, the model gives {expected}")
        self.check(int(self.dut.irq_o.value) == int(self.model.irq_line), f"{text}: irq_o {self.dut.irq_o.value}, the model gives {int(self.model.irq_line)}")

    def ring_words(self, slot):
        return self.model.memory.read_words(self.pq_base + 32 * slot, 4)

    def poison_ring(self):
        for slot in range(self.pq_entries):
            self.model.memory.write_words(self.pq_base + 32 * slot, self.poison(slot))

    @staticmethod
    def poison(slot):
        return [0xDEAD_0000_0000_0000 | slot << 8 | index for index in range(4)]

    def hold_walker_writes(self, hold):
        """Keep AWREADY and WREADY of the walker port low while hold is set."""
        walker = self.env.walker
        if not hasattr(walker, "plain_respond"):
            walker.plain_respond = walker.respond
            walker.hold_writes = False

            def respond():
                walker.plain_respond()
                if walker.hold_writes:
                    walker.drive("awready", 0)
                    walker.drive("wready", 0)

            walker.respond = respond
        walker.hold_writes = hold

    async def warm(self, devices):
        """Read each device's first page on its port, so that its context is cached."""
        operations = [self.start_read(PAGE + 0x10, did, port=port) for port, did in devices]
        for operation in operations:
            await operation.wait()
            self.check(operation.data.resp == 0, f"warm-up read answered {operation.data.resp}")


@pyuvm.test()
class RecordWriteErrorAndDisable(PageRequestRaces):
    """Records queued from four ports meet a write error, a SYNC waits for a held record write, and a ring is disabled under held records; SYNCs after each complete."""

    budget = 150_000

    async def body(self):
        await self.prepare()
        dids = [0x0C10 + port for port in range(PORTS)]
        for did in dids:
            self.device(did)
        await self.write_reg(Reg.PQ_CTRL, PQ_EN)
        await self.warm(list(enumerate(dids)))

        # error responses on record writes, with records of every port queued
        self.env.walker.latency = 300
        self.model.memory.error_pages.add(self.pq_base >> 12)
        lasts = {0: [1], 1: [0, 1], 2: [1, 0], 3: [0, 1, 1]}
        groups = {port: [] for port in range(PORTS)}
        tasks = []
        for port, pattern in lasts.items():
            for index, last in enumerate(pattern):
                request = PageRequest(dids[port], PAGE_NUMBER + 0x100 + index, pid=port + 1, group=0x10 * port + index, last=bool(last))
                groups[port].append(request)
                tasks.append(self.start(port, request))
        for task in tasks:
            await task
        for port in range(PORTS):
            await self.wait_responses(port, sum(lasts[port]), 8_000)
        await self.quiet(800)
        for port in range(PORTS):
            self.check_answers(port, groups[port], FAILURE, "write error")
        self.check(self.record_errors, "no record write got its error response, so the case was not reached")
        if self.record_errors:
            first_taken = [self.device_port(port).sent[0]["cycle"] for port in range(PORTS)]
            self.check(
                max(first_taken) < self.record_errors[0],
                f"first requests taken at cycles {first_taken}, not all before the error response at {self.record_errors[0]}",
            )
            # a write whose AWVALID rose by the error response was issued before it and must complete
            late = [write for write in self.record_writes if write[2] > self.record_errors[0]]
            self.check(not late, f"record writes (handshake, address, AWVALID rose) issued after the first error response at cycle {self.record_errors[0]}: {late}")
        self.logger.info("write error: record writes %s, error responses at %s", self.record_writes, self.record_errors)
        await self.check_model_registers("after the write error")
        await self.read_reg(Reg.PQ_TAIL, expected=0)
        await self.read_reg(Reg.PQ_STATUS, expected=PQ_WERR)
        await self.sync()

        # the ring runs again once WERR is cleared
        self.env.walker.latency = self.memory_latency
        self.model.memory.error_pages.discard(self.pq_base >> 12)
        self.poison_ring()
        await self.write_reg(Reg.PQ_STATUS, PQ_WERR)
        await self.write_reg(Reg.IRQ_STATUS, Irq.PQ_WERR)
        answered = [len(self.device_port(port).responses) for port in range(PORTS)]
        recorded = []
        for port in range(PORTS):
            request = PageRequest(dids[port], PAGE_NUMBER + 0x200 + port, pid=0x77, group=0x50 + port)
            recorded.append(request.record(port))
            await self.send(port, request)
        await self.wait_register(Reg.PQ_TAIL, 0xFFF, PORTS)
        await self.quiet(100)
        slots = [self.ring_words(slot) for slot in range(PORTS)]
        for words in recorded:
            self.check(words in slots, f"no record {[hex(word) for word in words]} in the first four slots")
        for port in range(PORTS):
            self.check(not self.responses(port, answered[port]), f"port {port}: a recorded request was answered")
        await self.check_model_registers("after recording again")
        await self.write_reg(Reg.PQ_HEAD, PORTS)

        # a SYNC without MSI behind INVAL_CTX waits for a record whose write is held
        await self.write_reg(Reg.IRQ_STATUS, 0x1FF)
        await self.write_reg(Reg.IRQ_ENABLE, Irq.SYNC)
        self.hold_walker_writes(True)
        request = PageRequest(dids[2], PAGE_NUMBER + 0x280, group=0x58)
        await self.send(2, request)
        for _ in range(2_000):
            if self.presented is not None:
                break
            await RisingEdge(self.dut.clk_i)
        self.check(self.presented is not None, "the record write was never presented, so the case was not reached")
        writes_before = len(self.record_writes)
        await self.submit(Command(Opcode.INVAL_CTX, did=dids[2]), Command(Opcode.SYNC, irq=True))
        await ClockCycles(self.dut.clk_i, 400)
        self.check(int(self.dut.irq_o.value) == 0, "the SYNC completed while the record write was held")
        self.check(await self.read_reg(Reg.CQ_HEAD) != self.ring.tail, "CQ_HEAD moved past the SYNC while the record write was held")
        self.check(not await self.read_reg(Reg.IRQ_STATUS) & Irq.SYNC, "IRQ_STATUS.SYNC set while the record write was held")
        released = self.cycle
        self.hold_walker_writes(False)
        completed = None
        for _ in range(5_000):
            await RisingEdge(self.dut.clk_i)
            if int(self.dut.irq_o.value):
                completed = self.cycle
                break
        self.check(completed is not None, "the SYNC never completed after the record write was released")
        if completed is not None:
            self.scoreboard.sync_check(self.model.sync_completed())
        okays = [cycle for cycle, resp in self.record_responses if cycle > released and resp == 0]
        self.logger.info("record write presented at %s, released at %d, OKAY at %s, SYNC interrupt at %s", self.record_writes[writes_before:], released, okays, completed)
        self.check(len(self.record_writes) == writes_before + 1 and okays, f"record writes after the release {self.record_writes[writes_before:]}, OKAY responses {okays}")
        if completed is not None and okays:
            self.check(completed > okays[0], f"the SYNC completed at cycle {completed}, the record's OKAY came at {okays[0]}")
        await self.wait_register(Reg.CQ_HEAD, 0xFFF, self.ring.tail)
        await self.read_reg(Reg.PQ_TAIL, expected=PORTS + 1)
        self.check(self.ring_words(PORTS) == request.record(2), f"record {[hex(word) for word in self.ring_words(PORTS)]}")
        self.check(not self.responses(2, answered[2]), "the recorded request was answered")
        await self.check_model_registers("after the SYNC behind a held record")
        await self.write_reg(Reg.IRQ_STATUS, Irq.SYNC)
        await self.write_reg(Reg.IRQ_ENABLE, 0x1FF)
        await self.write_reg(Reg.PQ_HEAD, PORTS + 1)
        base_slot = PORTS + 1

        # ring disabled while records wait behind held writes, a SYNC waiting on them
        self.hold_walker_writes(True)
        msi_count = len(self.scoreboard.msi_seen)
        held = {port: [PageRequest(dids[port], PAGE_NUMBER + 0x300 + port, group=0x60 + port, last=port != 1)] for port in range(PORTS)}
        for task in [self.start(port, requests[0]) for port, requests in held.items()]:
            await task
        behind = PageRequest(dids[1], PAGE_NUMBER + 0x310, group=0x61)
        held[1].append(behind)
        behind_task = self.start(1, behind)
        await ClockCycles(self.dut.clk_i, 200)
        # independent check: the model cannot see records that wait inside the block
        await self.read_reg(Reg.PQ_STATUS, expected=PQ_BUSY)
        await self.submit(Command(Opcode.INVAL_CTX, did=dids[0]), self.sync_command(1))
        await ClockCycles(self.dut.clk_i, 200)
        disabled = await self.write_reg_cycle(Reg.PQ_CTRL, 0)
        await behind_task
        await ClockCycles(self.dut.clk_i, 100)
        self.hold_walker_writes(False)
        await self.wait_register(Reg.PQ_STATUS, PQ_BUSY, 0)
        idle = self.cycle
        synced = await self.wait_msis(msi_count + 1)
        self.check(synced is not None, "the SYNC behind the disabled ring never completed")
        for port in range(PORTS):
            await self.wait_responses(port, answered[port] + sum(request.last for request in held[port]))
        await self.quiet(400)

        # only a write whose AWVALID rose before the disable took effect may still be handshaken
        after = [write for write in self.record_writes if write[0] > disabled]
        self.logger.info("disable took effect at cycle %d: record writes (handshake, address, AWVALID rose) after it %s", disabled, after)
        issued_late = [write for write in after if write[2] > disabled]
        self.check(not issued_late, f"record writes issued after the disable took effect at cycle {disabled}: {issued_late}")
        self.check(all(cycle <= idle for cycle, _, _ in after), f"record write after PQ_STATUS.BUSY read 0 at cycle {idle}: {after}")

        # the SYNC comes after the answers of the requests taken before its INVAL_CTX
        if synced is not None:
            for port in (0, 2, 3):
                answer = self.device_port(port).responses[answered[port]]["cycle"]
                self.check(answer < synced, f"port {port}: the SYNC completed by cycle {synced}, before the answer at {answer}")
        written = [slot for slot in range(base_slot, self.pq_entries) if self.ring_words(slot) != self.poison(slot)]
        self.check(len(written) == len(after), f"ring slots {written} written, {len(after)} record writes seen after the disable")
        for port in range(PORTS):
            self.check_answers(port, held[port], FAILURE, "disable", first=answered[port])
        await self.read_reg(Reg.PQ_TAIL, expected=base_slot)
        await self.check_model_registers("after the disable")
        await self.sync()


@pyuvm.test()
class CopyEngineSyncThenPrgr(PageRequestRaces):
    """A write bound before a SYNC waits for data from a read whose page is answered by the PRGR behind that SYNC."""

    async def body(self):
        await self.prepare()
        did = 0x0C31
        table = self.device(did, pages=2)
        destination = PAGE + KIB4
        source = PAGE + 0x40 * KIB4
        moved = PAGE + 0x41 * KIB4
        table.map(moved, self.image.data_page(), KIB4, READ)
        await self.write_reg(Reg.PQ_CTRL, PQ_EN)
        for port in range(PORTS):
            response = await self.read(moved + 0x8, did, port=port)
            self.check(response.resp == 0, f"read of the moved page on port {port} answered {response.resp}")

        write_channel = self.master(0).write_if.w_channel
        write_channel.set_pause_generator(iter(lambda: True, None))
        copy = self.start_write(destination + 0x40, bytes(range(16)), did, axi_id=1)
        await ClockCycles(self.dut.clk_i, 300)
        self.check(not copy.is_set(), "the copy write finished without its data")

        response = await self.read(source + 0x10, did, axi_id=2)
        self.check(response.resp == 2, f"read of the absent source page answered {response.resp}")
        request = PageRequest(did, source >> 12, group=0x1A5)
        await self.send(0, request)
        await self.wait_register(Reg.PQ_TAIL, 0xFFF, 1)
        self.check(self.ring_words(0) == request.record(0), f"record {[hex(word) for word in self.ring_words(0)]}")

        new_page = self.image.data_page()
        table.map(source, self.image.data_page(), KIB4, READ)
        table.map(moved, new_page, KIB4, READ)
        msi_count = len(self.scoreboard.msi_seen)
        await self.submit(Command(Opcode.INVAL_VA, vmid=VMID, address=moved), self.sync_command(2), self.prgr(0, request, SUCCESS))
        await self.write_reg(Reg.PQ_HEAD, 1)
        await self.wait_responses(0, 1, 6_000)
        answered = self.cycle
        self.check_answers(0, [request], SUCCESS, "PRGR behind a waiting SYNC")
        self.check(len(self.scoreboard.msi_seen) == msi_count, "the SYNC completed before the write it waits for had its data")

        # independent check: a PRGR after a SYNC is seen after every micro-TLB applied the invalidations before it
        for port in range(PORTS):
            response = await self.read(moved + 0x8, did, port=port)
            first = int.from_bytes(response.data[:8], "little")
            self.check(first == page_tag(new_page >> 12) ^ 1, f"port {port} read the moved page as {first:#x} after the PRGR")

        retry = await self.read(source + 0x10, did, axi_id=2)
        self.check(retry.resp == 0, f"retried read answered {retry.resp}")
        write_channel.set_pause_generator(None)
        write_channel.pause = False
        await copy.wait()
        self.check(copy.data.resp == 0, f"copy write answered {copy.data.resp}")
        done = await self.wait_msis(msi_count + 1)
        self.check(done is not None and done > answered, f"SYNC completed at cycle {done}, the PRGR response at {answered}")
        await self.wait_register(Reg.CQ_HEAD, 0xFFF, self.ring.tail)
        await self.quiet(400)
        self.check(len(self.device_port(0).responses) == 1, "the early PRGR was executed again")
        await self.check_model_registers("after the copy")


@pyuvm.test()
class PrgrNotEarlyPastSecondSyncOrWindow(PageRequestRaces):
    """A PRGR behind a second SYNC, or ninth behind a waiting SYNC, waits until that SYNC completes."""

    async def body(self):
        await self.prepare()
        did = 0x0C41
        self.device(did, pages=2)
        await self.warm([(0, did)])
        write_channel = self.master(0).write_if.w_channel
        cases = (
            ("behind a second SYNC", lambda tag: [self.sync_command(tag)]),
            ("ninth behind the SYNC", lambda tag: [Command(Opcode.INVAL_VMID, vmid=0x100 + index) for index in range(8)]),
        )
        for index, (text, between) in enumerate(cases):
            write_channel.set_pause_generator(iter(lambda: True, None))
            held = self.start_write(PAGE + KIB4 + 0x40 * index, bytes(range(16)), did, axi_id=1)
            await ClockCycles(self.dut.clk_i, 300)
            self.check(not held.is_set(), f"{text}: the held write finished without its data")

            request = PageRequest(did, PAGE_NUMBER + 0x900 + index, group=0x120 + index)
            msi_count = len(self.scoreboard.msi_seen)
            answered = len(self.device_port(3).responses)
            await self.submit(self.sync_command(8 + index), *between(9 + index), self.prgr(3, request, SUCCESS))
            await ClockCycles(self.dut.clk_i, 1_500)
            self.check(len(self.scoreboard.msi_seen) == msi_count, f"{text}: the SYNC completed while the write it waits for had no data")
            self.check(len(self.device_port(3).responses) == answered, f"{text}: the PRGR ran while the SYNC ahead of it waited")

            write_channel.set_pause_generator(None)
            write_channel.pause = False
            await held.wait()
            self.check(held.data.resp == 0, f"{text}: held write answered {held.data.resp}")
            self.check(await self.wait_msis(msi_count + 1) is not None, f"{text}: the SYNC never completed")
            await self.wait_responses(3, answered + 1)
            self.check_answers(3, [request], SUCCESS, text, first=answered)
            await self.wait_register(Reg.CQ_HEAD, 0xFFF, self.ring.tail)
        await self.check_model_registers("after the late PRGRs")


class QuiesceRaces(PageRequestRaces):
    async def prepare_quiesce(self):
        await self.prepare()
        self.recording = 0x0C51
        self.refused = 0x0C52
        self.device(self.recording, pages=4)
        self.device(self.refused, pre=False)
        await self.write_reg(Reg.PQ_CTRL, PQ_EN)
        self.qchannel = QChannel(self)

    async def denied(self, text, **options):
        """Quiesce, check the answer against the model and that the model asks for a deny."""
        outcome = await self.qchannel.quiesce(**options)
        self.check(self.qchannel.legal == {"deny"}, f"quiesce with {text}: the model allows {sorted(self.qchannel.legal)}, so the case was not reached")
        await self.qchannel.release()
        return outcome


@pyuvm.test()
class QuiesceDeniedByPageRequest(QuiesceRaces):
    """A page request presented while a walk drains denies the quiesce, and is taken after the deny."""

    async def body(self):
        await self.prepare_quiesce()
        await self.warm([(1, self.recording)])
        self.env.walker.latency = 200
        walk = self.start_read(PAGE + 2 * KIB4 + 0x10, self.recording, axi_id=1)
        await ClockCycles(self.dut.clk_i, 12)
        request = PageRequest(self.recording, PAGE_NUMBER + 0x500, group=0x10)
        sent = []

        # present the request well inside the drain, which the walk keeps open for about 600 cycles
        async def present():
            await ClockCycles(self.dut.clk_i, 20)
            sent.append((self.cycle, self.start(1, request)))

        await self.denied("a page request presented during the drain", during=present, page_request_valid=True)
        self.check(not walk.is_set(), "the walk ended before the page request came, so the case was not reached")
        presented, task = sent[0]
        taken = await task
        self.logger.info("page request presented after cycle %d, taken at %d", presented, taken)

        # an open channel takes a request at the second edge after send(), so a later handshake shows that the drain held it
        self.check(taken > presented + 2, f"the page request presented after cycle {presented} was taken at once, at {taken}, during the drain")
        await walk.wait()
        self.env.walker.latency = self.memory_latency
        await self.wait_register(Reg.PQ_TAIL, 0xFFF, 1)
        self.check(self.ring_words(0) == request.record(1), f"record {[hex(word) for word in self.ring_words(0)]}")
        outcome = await self.qchannel.quiesce()
        self.check(outcome == "accept", f"quiesce of an idle block ended in {outcome}")
        await self.qchannel.release()
        await self.check_model_registers("after the quiesce")


@pyuvm.test()
class QuiesceWithPageResponsesWaiting(QuiesceRaces):
    """Responses and a request waiting in the buffers deny the quiesce; while stopped a page request raises QACTIVE and waits."""

    async def body(self):
        await self.prepare_quiesce()
        self.refuse_responses(2)
        requests = [PageRequest(self.refused, 0x900 + index, group=0x20 + index) for index in range(3)]
        await self.send(2, requests[0])
        await ClockCycles(self.dut.clk_i, 300)
        await self.denied("a page response waiting")

        await self.send(2, requests[1])
        await self.send(2, requests[2])
        await ClockCycles(self.dut.clk_i, 300)
        await self.denied("a page request waiting in its buffer")
        self.refuse_responses(2, False)
        await self.wait_responses(2, 3)
        self.check_answers(2, requests, INVALID, "PRE=0 device")

        await self.quiet(100)
        outcome = await self.qchannel.quiesce()
        self.check(outcome == "accept", f"quiesce with empty page-request buffers ended in {outcome}")
        await ClockCycles(self.dut.clk_i, 400)
        await ReadOnly()
        self.check(int(self.dut.qactive_o.value) == 0, "qactive_o high in a stopped, idle block")
        await RisingEdge(self.dut.clk_i)
        request = PageRequest(self.recording, PAGE_NUMBER + 0x600, group=0x30)
        stopped = self.start(3, request)
        valid_cycles = 0
        for _ in range(200):
            await RisingEdge(self.dut.clk_i)
            await ReadOnly()
            if int(self.dut.s3_prq_valid.value):
                valid_cycles += 1
                self.check(int(self.dut.qactive_o.value) == 1, "qactive_o low with a page request valid while stopped")
                self.check(
                    int(self.dut.s3_prq_ready.value) == 0,
                    f"page-request channel ready while stopped (qacceptn_o {self.dut.qacceptn_o.value}, qdeny_o {self.dut.qdeny_o.value})",
                )
        self.check(valid_cycles > 0, "the page request was never presented while stopped")
        self.check(not stopped.done(), "a page request was taken while stopped")
        await RisingEdge(self.dut.clk_i)
        await self.qchannel.release()
        await stopped
        await self.wait_register(Reg.PQ_TAIL, 0xFFF, 1)
        self.check(self.ring_words(0) == request.record(3), f"record {[hex(word) for word in self.ring_words(0)]}")
        await self.check_model_registers("after the exit")


@pyuvm.test()
class QuiesceWithRequestInItsBuffer(QuiesceRaces):
    """A page request waits in its channel buffer behind two records of its port, with no response waiting, and the quiesce is denied."""

    async def body(self):
        await self.prepare_quiesce()
        await self.warm([(0, self.recording)])
        self.hold_walker_writes(True)
        requests = [PageRequest(self.recording, PAGE_NUMBER + 0x580 + index, group=0x28 + index) for index in range(3)]
        for request in requests[:2]:
            await self.send(0, request)
        await ClockCycles(self.dut.clk_i, 300)

        # a third request only when the second has left the buffer, so that exactly one waits there and none is presented
        await ReadOnly()
        if int(self.dut.s0_prq_ready.value):
            await RisingEdge(self.dut.clk_i)
            await self.send(0, requests[2])
            await ClockCycles(self.dut.clk_i, 300)
        else:
            await RisingEdge(self.dut.clk_i)
            requests = requests[:2]
        self.logger.info("%d requests sent with the first record write held", len(requests))
        self.check(self.presented is not None and not self.record_writes, "the first record write was not held on the walker port")
        self.check(not self.device_port(0).responses, "a page response came for a recordable request")
        await self.denied("a page request waiting in its buffer and no response waiting")

        self.hold_walker_writes(False)
        await self.wait_register(Reg.PQ_TAIL, 0xFFF, len(requests))
        for slot, request in enumerate(requests):
            self.check(self.ring_words(slot) == request.record(0), f"slot {slot}: record {[hex(word) for word in self.ring_words(slot)]}")
        await self.quiet(100)
        outcome = await self.qchannel.quiesce()
        self.check(outcome == "accept", f"quiesce with the records written ended in {outcome}")
        await self.qchannel.release()
        await self.check_model_registers("after the quiesce")


@pyuvm.test()
class ResponsesRefusedWhilePrgrsArrive(PageRequestRaces):
    """A device takes no responses; the PRGR that finds its buffer full completes, and the commands behind it still run."""

    async def body(self):
        await self.prepare()
        did = 0x0C71
        table = self.device(did, pages=2)
        await self.warm([(1, did)])
        self.refuse_responses(1)
        table.map(PAGE, self.image.data_page(), KIB4, READ_WRITE)
        first = PageRequest(did, 0, pid=0x123, pid_valid=False, group=0x101)
        second = PageRequest(did, 0, pid=0x45, pid_valid=True, group=0x102)
        third = PageRequest(did, 0, group=0x103)
        other = PageRequest(did, 0, group=0x104)
        msi_count = len(self.scoreboard.msi_seen)
        await self.submit(
            self.prgr(1, first, SUCCESS),
            self.prgr(1, second, INVALID),
            self.prgr(1, third, FAILURE),
            Command(Opcode.INVAL_VA, vmid=VMID, address=PAGE),
            self.sync_command(4),
            self.prgr(2, other, SUCCESS),
        )
        self.check(await self.wait_msis(msi_count + 1) is not None, "the SYNC behind a PRGR to a full buffer never completed")
        await self.wait_register(Reg.CQ_HEAD, 0xFFF, self.ring.tail)
        status = await self.read_reg(Reg.CQ_STATUS)
        self.check(status & CQ_PRGR_FULL and not status & CQ_ERR, f"CQ_STATUS {status:#x} after a PRGR to a full buffer")
        await self.wait_responses(2, 1)
        self.check_answers(2, [other], SUCCESS, "PRGR to another port")
        self.check(not self.device_port(1).responses, "a device that refuses responses took one")
        await self.check_model_registers("PRGR to a full buffer")

        await self.write_reg(Reg.CQ_STATUS, CQ_PRGR_FULL)
        await self.write_reg(Reg.IRQ_STATUS, Irq.PRGR_FULL)
        await self.check_model_registers("PRGR_FULL cleared")
        response = await self.read(PAGE + 0x20, did, port=1)
        self.check(response.resp == 0, f"read after the SYNC answered {response.resp}")
        self.refuse_responses(1, False)
        await self.wait_responses(1, 2)
        await self.quiet(300)
        self.check(
            self.responses(1) == [(did, 0, False, 0x101, SUCCESS), (did, 0x45, True, 0x102, INVALID)],
            f"buffered PRGRs answered {self.responses(1)}",
        )


@pyuvm.test()
class ParkedContextMissesAfterQuiesce(PageRequestRaces):
    """After an invalidate-mode quiesce, sixteen port misses, a PIN and a page request park together and all complete."""

    budget = 150_000

    async def body(self):
        await self.prepare()
        dids = [0x0C90 + port for port in range(PORTS)]
        for did in dids:
            self.device(did, pages=4)
        pin_did, request_did = 0x0C98, 0x0C99
        # PIN translates as an unprivileged read
        self.device(pin_did, pre=False, flags=READ_WRITE | PTE_U)
        self.device(request_did)
        await self.write_reg(Reg.PQ_CTRL, PQ_EN)
        await self.warm(list(enumerate(dids)))
        await self.write_reg(Reg.PWR_CTRL, (await self.read_reg(Reg.PWR_CTRL)) & ~0xFF | 1)
        qchannel = QChannel(self)
        outcome = await qchannel.quiesce()
        self.check(outcome == "accept", f"invalidate-mode quiesce ended in {outcome}")
        await qchannel.release()

        self.env.walker.latency = 400
        reads = []
        for port, did in enumerate(dids):
            for index in range(4):
                reads.append(self.start_read(PAGE + index * KIB4 + 0x10, did, port=port, axi_id=index))
        head = self.ring.tail
        request = PageRequest(request_did, PAGE_NUMBER + 0x700, group=0x77)
        await self.submit(Command(Opcode.PIN, did=pin_did, address=PAGE))
        task = self.start(2, request)
        for read in reads:
            await read.wait()
            self.check(read.data.resp == 0, f"parked read answered {read.data.resp}")
        await task
        await self.wait_register(Reg.CQ_HEAD, 0xFFF, (head + 1) % self.model.cq_entries, limit=20_000)
        await self.wait_register(Reg.PQ_TAIL, 0xFFF, 1, limit=20_000)
        self.env.walker.latency = self.memory_latency
        status = await self.read_reg(Reg.CQ_STATUS)
        self.check(status >> 8 & 3 == self.model.pin_status, f"PIN_STATUS {status >> 8 & 3}, the model gives {int(self.model.pin_status)}")
        self.check(self.ring_words(0) == request.record(2), f"record {[hex(word) for word in self.ring_words(0)]}")
        self.check(not self.device_port(2).responses, "the recorded page request was answered")
        await self.sync()
        await self.check_model_registers("after the parked misses")


@pyuvm.test()
class ResetWithPageRequestsInFlight(PageRequestRaces):
    """Reset with requests in buffers, a record in flight and responses waiting, then accesses in the first cycle after it."""

    manual_ports = frozenset({1})

    async def body(self):
        await self.prepare()
        recording, refused = 0x0CB1, 0x0CB2
        self.device(recording, pages=2)
        self.device(refused, pre=False)
        await self.write_reg(Reg.PQ_CTRL, PQ_EN)
        await self.warm([(0, recording)])

        self.refuse_responses(2)
        self.refuse_responses(3)
        await self.submit(self.prgr(2, PageRequest(recording, 0, group=0x1E1), SUCCESS), self.prgr(2, PageRequest(recording, 0, group=0x1E2), SUCCESS))
        await self.wait_register(Reg.CQ_HEAD, 0xFFF, self.ring.tail)
        for task in [self.start(3, PageRequest(refused, 0xA00 + index, group=0x1F0 + index)) for index in range(3)]:
            await task
        self.env.walker.latency = 1_000
        self.start(0, PageRequest(recording, PAGE_NUMBER + 0x800, group=0x1D0))
        await self.wait_register(Reg.PQ_STATUS, PQ_BUSY, PQ_BUSY)
        await ClockCycles(self.dut.clk_i, 50)
        self.check(self.record_writes, "no record write in flight at the reset")
        self.check(len(self.device_port(3).sent) == 3, "the third request of port 3 was not waiting in its buffer")

        # the first accesses after reset are presented from inside it
        dut = self.dut
        dut.rst_ni.value = 0
        await RisingEdge(dut.clk_i)
        for port in range(PORTS):
            self.device_port(port).idle()
            self.device_port(port).set_ready(1.0)
        before = [len(self.device_port(port).responses) for port in range(PORTS)]
        self.env.walker.latency = self.memory_latency
        first = PageRequest(recording, PAGE_NUMBER + 0x810, pid=0x99, pid_valid=True, group=0x1D1)
        dropped = PageRequest(recording, PAGE_NUMBER + 0x811, group=0x1D2, last=False)
        first_task = self.start(0, first)
        dropped_task = self.start(3, dropped)
        self.present_read(PAGE + 0x10, recording)
        for _ in range(5):
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            if int(dut.s0_prq_valid.value):
                self.check(int(dut.qactive_o.value) == 1, "qactive_o low in reset with a page request valid")
        await RisingEdge(dut.clk_i)
        self.model.reset()
        self.scoreboard.reset()
        writes_at_reset = len(self.record_writes)
        dut.rst_ni.value = 1
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        release = self.cycle
        self.check(int(dut.s1_axi_arready.value) == 1, "ARREADY low in the first cycle after reset")
        for port in range(PORTS):
            self.check(int(getattr(dut, f"s{port}_prq_ready").value) == 1, f"s{port}_prq_ready low in the first cycle after reset")
        await RisingEdge(dut.clk_i)
        dut.s1_axi_arvalid.value = 0
        taken = await first_task
        await dropped_task
        self.check(taken == release + 1, f"first page request after reset taken at cycle {taken}, reset ended at {release}")
        await self.wait_responses(0, before[0] + 1)
        await self.quiet(600)
        self.check_answers(0, [first], INVALID, "first page request after reset", first=before[0])
        for port in (1, 2, 3):
            self.check(not self.responses(port, before[port]), f"port {port}: page responses after reset {self.responses(port, before[port])}")
        self.check(len(self.record_writes) == writes_at_reset, f"record writes after reset: {self.record_writes[writes_at_reset:]}")
        self.check(not self.scoreboard.records, "a fault record was written with the directory OFF")
        for reg in (Reg.PQ_BASE_LO, Reg.PQ_SIZE, Reg.PQ_CTRL):
            await self.read_reg(reg, expected=self.model.read_register(reg)[0])
        await self.check_model_registers("after reset")

        # normal operation again, the ring from slot 0
        await self.prepare()
        self.device(recording, pages=2)
        await self.write_reg(Reg.PQ_CTRL, PQ_EN)
        request = PageRequest(recording, PAGE_NUMBER + 0x820, group=0x1D3)
        await self.send(0, request)
        await self.wait_register(Reg.PQ_TAIL, 0xFFF, 1)
        self.check(self.ring_words(0) == request.record(0), f"record {[hex(word) for word in self.ring_words(0)]} after reset")
        await self.sync()

    def present_read(self, address, did):
        dut = self.dut
        for name, value in (("id", 3), ("addr", address), ("len", 0), ("size", 4), ("burst", 1), ("lock", 0), ("cache", 3)):
            getattr(dut, f"s1_axi_ar{name}").value = value
        for name, value in (("prot", 1), ("qos", 0), ("region", 0), ("user", did), ("valid", 1)):
            getattr(dut, f"s1_axi_ar{name}").value = value
