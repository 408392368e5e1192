import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer
from env import CLOCK_PS, TopTest
from images import KIB4, READ_WRITE
from issue_stage import FIELDS, SINGLE_BEAT
from qchannel import QChannel

from lgn_model.formats import Command, Opcode, Reg

DID = 0x0093
PAGE = 0x0390_0000
PAGES = 8
WAKE_PORT = 3
STOPPED_SAMPLES = 20
GAPS = (300, 0, 1, 2, 3, 4)


class Handshakes:
    """Holds the valids raised on a manual port until their handshakes, then drops them."""

    def __init__(self, dut, sampler):
        self.dut = dut
        self.pending = []
        sampler.callbacks.append(self.sample)

    def hold(self, channel):
        self.pending.append((getattr(self.dut, f"s{WAKE_PORT}_axi_{channel}valid"), getattr(self.dut, f"s{WAKE_PORT}_axi_{channel}ready")))

    def sample(self, cycle):
        for valid, ready in list(self.pending):
            if int(valid.value) and int(ready.value):
                valid.value = 0
                self.pending.remove((valid, ready))


class QactiveTest(TopTest):
    memory_latency = 60
    budget = 300_000
    qmode = 1
    hysteresis = 16
    manual_ports = frozenset({WAKE_PORT})

    async def prepare(self):
        self.directory = await self.setup_two_level()
        await self.write_reg(Reg.CTRL, 0x02)
        table = self.stage1_device(self.directory, DID, vmid=7, asid=8)
        for index in range(PAGES):
            table.map(PAGE + index * KIB4, self.image.data_page(), KIB4, READ_WRITE)
        await self.write_reg(Reg.PWR_CTRL, self.hysteresis << 8 | self.qmode)
        self.qchannel = QChannel(self)
        self.handshakes = Handshakes(self.dut, self.env.sampler)

    async def traffic(self):
        """Eight reads spread over the ports that the AXI masters drive."""
        ports = [port for port in range(4) if port not in self.manual_ports]
        reads = [
            self.start_read(PAGE + index * KIB4 + 0x10 * (index % 4), DID, port=ports[index % len(ports)], axi_id=index)
            for index in range(PAGES)
        ]
        for read in reads:
            await read.wait()
            self.check(read.data.resp == 0, f"read answered {read.data.resp}")

    def idle_inputs(self):
        dut = self.dut
        valids = [
            f"s{port}_axi_{channel}valid" for port in range(4) for channel in ("ar", "aw") if int(getattr(dut, f"s{port}_axi_{channel}valid").value)
        ]
        valids += [f"s{port}_prq_valid" for port in range(4) if int(getattr(dut, f"s{port}_prq_valid").value)]
        if int(dut.apb_psel.value):
            valids.append("apb_psel")
        return valids

    async def stop(self, name):
        """Request a quiesce of the idle block at once and check qactive_o when qacceptn_o falls."""
        valids = self.idle_inputs()
        self.check(not valids, f"{name}: {valids} high before the request")
        legal, reasons = self.model.quiesce_outcomes()
        outcome = await self.qchannel.request()
        self.check(outcome == "accept" and outcome in legal, f"{name}: quiesce ended in {outcome}, the model allows {sorted(legal)} {reasons}")
        if outcome != "accept":
            return False
        self.qchannel.check_qactive(f"when qacceptn_o fell, {name}")
        for rule in self.model.quiesce_accepted():
            self.check(False, f"{name}: quiesce accepted with {rule}")
        self.qchannel.outcome = outcome
        return True

    async def watch_running(self, cycles, name):
        """qactive_o in every cycle of the stopped state with the clock running."""
        for _ in range(cycles):
            await RisingEdge(self.dut.clk_i)
            await ReadOnly()
            self.qchannel.check_qactive(f"while stopped with the clock running, {name}")

    async def stop_clock(self, name):
        """Stop the clock in the cycle after the accept and sample qactive_o while it stays stopped."""
        await RisingEdge(self.dut.clk_i)
        await ReadOnly()
        self.qchannel.check_qactive(f"in the cycle after the accept, {name}")
        await FallingEdge(self.dut.clk_i)
        self.clock.stop()
        await self.watch_stopped(f"with the clock stopped, {name}")

    async def watch_stopped(self, name):
        for _ in range(STOPPED_SAMPLES):
            await Timer(CLOCK_PS, "ps")
            await ReadOnly()
            self.qchannel.check_qactive(name)

    async def start_clock(self):
        await Timer(CLOCK_PS // 2, "ps")
        self.clock.start()

    async def release(self, name):
        self.check(await self.qchannel.release(), f"{name}: the block did not leave the stopped state")


class IdleAccept(QactiveTest):
    manual_ports = frozenset()

    async def body(self):
        await self.prepare()
        for round_number, gap in enumerate(GAPS):
            await self.traffic()
            await ClockCycles(self.dut.clk_i, gap)
            name = f"QMODE {self.qmode} IDLE_HYST {self.hysteresis}, {gap} cycles after the last response"
            if not await self.stop(name):
                await self.release(name)
                continue
            if round_number % 2:
                await self.stop_clock(name)
                await self.start_clock()
            else:
                await self.watch_running(self.hysteresis + 40, name)
            await self.release(name)


@pyuvm.test()
class IdleAcceptInvalidate(IdleAccept):
    """QMODE 1, IDLE_HYST 16: qactive_o stays low from the accept on, with the clock running or stopped."""


@pyuvm.test()
class IdleAcceptRetain(IdleAccept):
    """QMODE 0, IDLE_HYST 16: the same."""

    qmode = 0


@pyuvm.test()
class IdleAcceptInvalidateLongHysteresis(IdleAccept):
    """QMODE 1, IDLE_HYST 100: the same."""

    hysteresis = 100


@pyuvm.test()
class IdleAcceptRetainLongHysteresis(IdleAccept):
    """QMODE 0, IDLE_HYST 100: the same."""

    qmode = 0
    hysteresis = 100


@pyuvm.test()
class WakeWhileStopped(QactiveTest):
    """Each wake input raises qactive_o while stopped, and the block runs again once qreqn_i rises."""

    async def quiesced(self, name):
        await self.traffic()
        await ClockCycles(self.dut.clk_i, 2)
        self.check(await self.stop(name), f"{name}: not quiesced")
        await self.watch_running(4, name)

    def present(self, channel, address, data=None):
        dut = self.dut
        prefix = f"s{WAKE_PORT}_axi_{channel}"
        for field, value in zip(FIELDS, SINGLE_BEAT):
            getattr(dut, prefix + field).value = value
        getattr(dut, prefix + "addr").value = address
        getattr(dut, prefix + "id").value = 1
        getattr(dut, prefix + "user").value = DID
        getattr(dut, prefix + "valid").value = 1
        self.handshakes.hold(channel)
        if data is not None:
            getattr(dut, f"s{WAKE_PORT}_axi_wdata").value = data
            getattr(dut, f"s{WAKE_PORT}_axi_wstrb").value = 0xFFFF
            getattr(dut, f"s{WAKE_PORT}_axi_wlast").value = 1
            getattr(dut, f"s{WAKE_PORT}_axi_wvalid").value = 1
            self.handshakes.hold("w")

    async def address_wake(self, channel):
        name = f"{channel.upper()}VALID raised with the clock stopped"
        await self.quiesced(name)
        await FallingEdge(self.dut.clk_i)
        self.clock.stop()
        await self.watch_stopped(f"before the {channel.upper()}VALID, with the clock stopped")
        await Timer(1, "ns")
        self.present(channel, PAGE + 0x40, 0x5A5A_0000 if channel == "aw" else None)
        await Timer(1, "ns")
        await ReadOnly()
        self.check(int(self.dut.qactive_o.value) == 1, f"qactive_o low with {channel.upper()}VALID high and the clock stopped")
        await self.watch_stopped(name)
        await self.start_clock()
        await self.watch_running(10, name)
        await self.release(name)
        await self.drain()
        self.check(not self.handshakes.pending, f"{name}: the transaction was not taken after the exit")

    async def page_request_wake(self):
        name = "page request while stopped"
        await self.quiesced(name)
        agent = self.env.page_ports[WAKE_PORT]
        responses = len(agent.responses)
        sent = cocotb.start_soon(agent.send(DID, 0, False, True, False, False, True, PAGE >> 12, 0x12, True))
        for _ in range(10):
            await RisingEdge(self.dut.clk_i)
            await ReadOnly()
            if int(getattr(self.dut, f"s{WAKE_PORT}_prq_valid").value):
                self.check(int(self.dut.qactive_o.value) == 1, "qactive_o low in the first cycle of a page request while stopped")
                break
        else:
            self.check(False, "the page request was never presented")
        await FallingEdge(self.dut.clk_i)
        self.clock.stop()
        await self.watch_stopped(name)
        await self.start_clock()
        await self.release(name)
        await sent
        self.check(await agent.wait_responses(responses + 1), "the page request of a device without PRE was not answered after the exit")

    async def register_wake(self):
        name = "APB transfers while stopped"
        await self.quiesced(name)
        seen = []

        async def watch_select():
            while True:
                await RisingEdge(self.dut.clk_i)
                await ReadOnly()
                if int(self.dut.apb_psel.value):
                    seen.append(int(self.dut.qactive_o.value))
                else:
                    self.qchannel.check_qactive(f"between APB transfers, {name}")

        watcher = cocotb.start_soon(watch_select())
        await self.qchannel.check_status()
        # a CQ_TAIL write of its own value leaves nothing to execute
        await self.write_reg(Reg.CQ_TAIL, self.ring.tail)
        await ClockCycles(self.dut.clk_i, 4)
        watcher.cancel()
        self.check(seen and all(seen), f"qactive_o during APB transfers while stopped: {seen}")
        await self.watch_running(self.hysteresis + 20, name)
        await self.release(name)

        name = "CQ_TAIL write while stopped"
        await self.quiesced(name)
        head = self.ring.tail
        samples = []

        async def watch_write():
            while True:
                await RisingEdge(self.dut.clk_i)
                await ReadOnly()
                samples.append((int(self.dut.apb_psel.value), int(self.dut.qactive_o.value)))

        watcher = cocotb.start_soon(watch_write())
        await self.submit(Command(Opcode.INVAL_VMID, vmid=9))
        self.check(self.model.qactive_when_idle(), "the model has no command waiting after the CQ_TAIL write")
        await ClockCycles(self.dut.clk_i, 4)
        watcher.cancel()

        # from the first cycle after the write's access, a clock stopped by QACTIVE low would miss the command
        first_select = next((index for index, (select, _) in enumerate(samples) if select), None)
        after = [active for select, active in samples[first_select or 0:] if not select]
        self.check(first_select is not None and after and all(after),
                   f"qactive_o after the CQ_TAIL write while stopped, (psel, qactive_o) per cycle: {samples}")
        await self.watch_running(self.hysteresis + 20, name)
        await FallingEdge(self.dut.clk_i)
        self.clock.stop()
        await self.watch_stopped(name)
        await self.start_clock()
        await self.release(name)
        for _ in range(200):
            if await self.read_reg(Reg.CQ_HEAD) != head:
                break
            await ClockCycles(self.dut.clk_i, 5)
        await self.read_reg(Reg.CQ_HEAD, expected=self.ring.tail)

    async def body(self):
        await self.prepare()
        await self.address_wake("ar")
        await self.address_wake("aw")
        await self.page_request_wake()
        await self.register_wake()
