import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge
from env import TopTest
from images import KIB4, READ_WRITE
from qchannel import QChannel

from lgn_model.formats import ID_VALUE, Command, Opcode, PageRequest, PageResponse, Reg, ResponseCode

DID = 0x0033
PAGE = 0x0100_0000
QUIET_IN_RESET = {
    "s0_axi_awready": 0,
    "s0_axi_wready": 0,
    "s0_axi_arready": 0,
    "s0_axi_bvalid": 0,
    "s0_axi_rvalid": 0,
    "m0_axi_awvalid": 0,
    "m0_axi_wvalid": 0,
    "m0_axi_arvalid": 0,
    "m0_axi_bready": 0,
    "m0_axi_rready": 0,
    "mw_axi_awvalid": 0,
    "mw_axi_wvalid": 0,
    "mw_axi_arvalid": 0,
    "mw_axi_bready": 0,
    "mw_axi_rready": 0,
    "apb_pready": 0,
    "apb_pslverr": 0,
    "irq_o": 0,
    "qdeny_o": 0,
    "qacceptn_o": 1,
}


class ResetChecks(TopTest):
    def check_reset_outputs(self):
        for name, value in QUIET_IN_RESET.items():
            seen = getattr(self.dut, name).value
            self.check(seen.is_resolvable and int(seen) == value, f"{name} is {seen} in reset, expected {value}")


@pyuvm.test()
class ResetInMidTraffic(ResetChecks):
    """Reset with reads, writes, walks and a SYNC in flight; the block must come back clean."""

    async def body(self):
        directory = await self.setup_two_level()
        table = self.stage1_device(directory, DID)
        for index in range(12):
            table.map(PAGE + index * KIB4, self.image.data_page(), KIB4, READ_WRITE)
        for index in range(8):
            self.start_read(PAGE + index * KIB4, DID, axi_id=index)
        for index in range(4):
            self.start_write(PAGE + (8 + index) * KIB4, bytes(range(16)), DID, axi_id=index)
        await ClockCycles(self.dut.clk_i, 250)
        self.dut.rst_ni.value = 0
        for cycle in range(6):
            await RisingEdge(self.dut.clk_i)
            await ReadOnly()
            if cycle > 0:
                self.check_reset_outputs()
        await RisingEdge(self.dut.clk_i)
        self.model.reset()
        self.scoreboard.reset()
        self.dut.rst_ni.value = 1
        await RisingEdge(self.dut.clk_i)
        await ClockCycles(self.dut.clk_i, 200)
        for reg in (Reg.CTRL, Reg.CQ_CTRL, Reg.FQ_CTRL, Reg.CQ_HEAD, Reg.FQ_TAIL, Reg.IRQ_STATUS):
            await self.read_reg(reg, expected=self.model.read_register(reg)[0])
        directory = await self.setup_two_level()
        table = self.stage1_device(directory, DID)
        for index in range(4):
            table.map(PAGE + index * KIB4, self.image.data_page(), KIB4, READ_WRITE)
            response = await self.read(PAGE + index * KIB4 + 0x10, DID, axi_id=index)
            self.check(response.resp == 0, f"read after reset answered {response.resp}")
        await self.sync()


@pyuvm.test()
class AccessInFirstCycleAfterReset(ResetChecks):
    """An AR held through reset completes in the first cycle after it, and is terminated (directory OFF)."""

    manual_ports = frozenset({0})

    async def body(self):
        dut = self.dut
        page = self.image.data_page()
        dut.rst_ni.value = 0
        dut.s0_axi_arid.value = 0x5
        dut.s0_axi_araddr.value = page
        dut.s0_axi_arlen.value = 0
        dut.s0_axi_arsize.value = 4
        dut.s0_axi_arburst.value = 1
        dut.s0_axi_arlock.value = 0
        dut.s0_axi_arcache.value = 3
        dut.s0_axi_arprot.value = 1
        dut.s0_axi_arqos.value = 0
        dut.s0_axi_arregion.value = 0
        dut.s0_axi_aruser.value = DID
        dut.s0_axi_arvalid.value = 1
        for cycle in range(5):
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            if cycle > 0:
                self.check_reset_outputs()
        await RisingEdge(dut.clk_i)
        self.model.reset()
        self.scoreboard.reset()
        dut.rst_ni.value = 1
        await RisingEdge(dut.clk_i)
        release = self.cycle
        await ReadOnly()
        self.check(int(dut.s0_axi_arready.value) == 1, "ARREADY low in the first cycle after reset")
        await RisingEdge(dut.clk_i)
        dut.s0_axi_arvalid.value = 0
        accepted = self.env.upstream[0].monitor
        await self.read_reg(Reg.ID, expected=ID_VALUE)
        for _ in range(2000):
            if not accepted.outstanding():
                break
            await RisingEdge(dut.clk_i)
        self.check(self.cycle > release, "no cycle after reset")
        self.check(not accepted.outstanding(), "the first read after reset got no response")
        self.check(not self.scoreboard.records, "a record was written with the directory OFF")


@pyuvm.test()
class PageRequestInFirstCycleAfterReset(ResetChecks):
    """Every prq_ready is high in the first cycle after an idle reset and after a quiesce exit; a request presented then is taken at once."""

    requests = (
        PageRequest(did=0x0044, page=0x0_0123_4567, pid=0x1_2345, pid_valid=True, group=0x1A5, last=True),
        PageRequest(did=0x0045, page=0x0_0007_0000, pid=0x0_0777, pid_valid=False, write=True, group=0x003, last=True),
    )

    def check_readies(self, text):
        for port in range(4):
            seen = getattr(self.dut, f"s{port}_prq_ready").value
            self.check(seen.is_resolvable and int(seen) == 1, f"s{port}_prq_ready is {seen} {text}, expected 1")

    def send(self, port, request):
        return cocotb.start_soon(
            self.env.page_ports[port].send(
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
        )

    async def taken_at_once(self, port, request, text):
        """Present request from the next edge on and check that the edge after it takes it."""
        dut = self.dut
        agent = self.env.page_ports[port]
        sent = len(agent.sent)
        # queued in mid-cycle, so the port presents it from the next edge on and not before
        await FallingEdge(dut.clk_i)
        handshake = self.send(port, request)
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        presented = self.cycle
        self.check(int(getattr(dut, f"s{port}_prq_valid").value) == 1, f"page request not presented {text}")
        self.check_readies(text)
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        self.check(len(agent.sent) == sent + 1, f"page request presented {text} was not taken at the next edge")
        if len(agent.sent) == sent + 1:
            self.check(agent.sent[-1]["cycle"] == presented + 1, f"page request presented {text} taken in cycle {agent.sent[-1]['cycle']}, expected {presented + 1}")
        await handshake
        return len(agent.responses)

    async def answered(self, port, request, before, text):
        """The directory mode is OFF, so a request with LAST=1 is answered with code 1 and its own fields."""
        agent = self.env.page_ports[port]
        self.check(await agent.wait_responses(before + 1, 2_000), f"no page response {text}")
        if len(agent.responses) > before:
            seen = agent.responses[before]
            response = PageResponse(seen["did"], seen["pid"], bool(seen["pid_valid"]), seen["group"], seen["code"])
            pid = request.pid if request.pid_valid else 0
            expected = PageResponse(request.did, pid, request.pid_valid, request.group, int(ResponseCode.INVALID))
            self.check(response == expected, f"page response {response} {text}, expected {expected}")

    async def body(self):
        dut = self.dut
        dut.rst_ni.value = 0
        for cycle in range(5):
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            if cycle > 0:
                self.check_reset_outputs()
                for port in range(4):
                    seen = getattr(dut, f"s{port}_prq_ready").value
                    self.check(seen.is_resolvable and int(seen) == 0, f"s{port}_prq_ready is {seen} in reset")
        await RisingEdge(dut.clk_i)
        self.model.reset()
        self.scoreboard.reset()
        dut.rst_ni.value = 1
        before = await self.taken_at_once(0, self.requests[0], "in the first cycle after reset")
        await self.answered(0, self.requests[0], before, "after reset")

        # quiesce with nothing pending, so the unit clock is off when the block runs again
        await ClockCycles(dut.clk_i, 50)
        qchannel = QChannel(self)
        outcome = await qchannel.quiesce()
        self.check(outcome == "accept", f"quiesce of an idle block ended in {outcome}")
        await RisingEdge(dut.clk_i)
        dut.qreqn_i.value = 1
        for _ in range(200):
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            if int(dut.qacceptn_o.value):
                break
        self.check(int(dut.qacceptn_o.value) == 1, "qacceptn_o did not rise after qreqn_i rose")
        self.check_readies("in the first cycle qacceptn_o is high again")
        self.model.quiesce_released()
        qchannel.outcome = None
        before = await self.taken_at_once(2, self.requests[1], "after the quiesce exit")
        await self.answered(2, self.requests[1], before, "after the quiesce exit")


@pyuvm.test()
class ReadiesAfterResetAndQuiesce(ResetChecks):
    """Every ARREADY, AWREADY and prq_ready is high in the first cycle after an idle reset, after quiesce exits in retain and invalidate mode and in the first cycle of a deny, with IDLE_HYST = 0."""

    budget = 100_000

    def check_readies(self, text):
        names = [f"s{port}_axi_{channel}ready" for port in range(4) for channel in ("ar", "aw")]
        names += [f"s{port}_prq_ready" for port in range(4)]
        for name in names:
            seen = getattr(self.dut, name).value
            self.check(seen.is_resolvable and int(seen) == 1, f"{name} is {seen} {text}, expected 1")

    async def exit_quiesce(self, qchannel, text):
        dut = self.dut
        await RisingEdge(dut.clk_i)
        dut.qreqn_i.value = 1
        for _ in range(200):
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            if int(dut.qacceptn_o.value):
                break
        self.check(int(dut.qacceptn_o.value) == 1, f"qacceptn_o did not rise after qreqn_i rose {text}")
        self.check_readies(f"in the first cycle qacceptn_o is high again {text}")
        self.model.quiesce_released()
        qchannel.outcome = None
        await RisingEdge(dut.clk_i)

    async def body(self):
        dut = self.dut
        dut.rst_ni.value = 0
        for cycle in range(5):
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            if cycle > 0:
                self.check_reset_outputs()
        await RisingEdge(dut.clk_i)
        self.model.reset()
        self.scoreboard.reset()
        dut.rst_ni.value = 1
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        self.check_readies("in the first cycle after reset")

        # with no hysteresis every idle unit clock is off when the hold ends
        qchannel = QChannel(self)
        for mode, text in ((0, "in retain mode"), (1, "in invalidate mode")):
            await RisingEdge(dut.clk_i)
            await self.write_reg(Reg.PWR_CTRL, mode)
            await ClockCycles(dut.clk_i, 20)
            outcome = await qchannel.quiesce()
            self.check(outcome == "accept", f"quiesce of an idle block {text} ended in {outcome}")
            await ClockCycles(dut.clk_i, 20)
            await self.exit_quiesce(qchannel, text)

        # a ring halted on an illegal command denies the request while every port is idle
        await ClockCycles(dut.clk_i, 20)
        await self.setup_two_level()
        msi_count = len(self.scoreboard.msi_seen)
        bad_index = self.ring.tail
        self.ring.push([Command(Opcode.INVAL_ALL).encode()[0] | 1 << 40, 0])
        self.ring.push(Command(Opcode.SYNC, msi=True, msi_data=0x7400, msi_address=0x0F00_0380))
        await self.write_reg(Reg.CQ_TAIL, self.ring.tail)
        for _ in range(100):
            if await self.read_reg(Reg.CQ_STATUS) & 2:
                break
            await ClockCycles(dut.clk_i, 20)
        await self.read_reg(Reg.CQ_HEAD, expected=bad_index)
        await ClockCycles(dut.clk_i, 20)
        outcome = await qchannel.quiesce()
        self.check(outcome == "deny", f"quiesce with a halted ring ended in {outcome}")
        if outcome == "deny":
            self.check_readies("in the first cycle of qdeny_o")
        await qchannel.release()

        self.model.write64(self.ring.base + 16 * bad_index, Command(Opcode.INVAL_ALL).encode()[0])
        await self.write_reg(Reg.CQ_STATUS, 2)
        for _ in range(20_000):
            if len(self.scoreboard.msi_seen) > msi_count:
                break
            await RisingEdge(dut.clk_i)
        self.check(len(self.scoreboard.msi_seen) > msi_count, "SYNC never completed after the error was cleared")
