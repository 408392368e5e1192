import cocotb
from cocotb.triggers import ReadOnly, RisingEdge
from scoreboard import COMMAND_ID

from lgn_model.formats import Reg

SYNC_CYCLES = 2
EXECUTE_CYCLES = 4


class QChannel:
    """Drives qreqn_i and checks each answer of the block against the model."""

    def __init__(self, test):
        self.test = test
        self.dut = test.dut
        self.model = test.model
        self.command_reads = []
        self.outcome = None
        self.seen_cycle = None
        self.legal = None
        self.reasons = []
        test.env.walker.read_listeners.append(self.walker_read)
        test.env.walker.last_beat_listeners.append(self.walker_last_beat)

    def walker_read(self, read):
        if read.axi_id == COMMAND_ID:
            base = self.model.queue_base(Reg.CQ_BASE_LO, Reg.CQ_BASE_HI)
            first = (read.address - base) // 16
            self.command_reads.append([first, (read.length + 1) // 2, None])

    def walker_last_beat(self, axi_id):
        if axi_id == COMMAND_ID:
            read = next(read for read in self.command_reads if read[2] is None)
            read[2] = self.test.cycle

    def head_fetched(self, head, at_cycle):
        """Whether the read of the command at head had returned by at_cycle, or None while in flight."""
        entries = self.model.cq_entries
        state = False
        for first, count, done in self.command_reads:
            if (head - first) % entries < count:
                # the block needs a few cycles to take a returned command into execution
                if done is not None and done + EXECUTE_CYCLES <= at_cycle:
                    return True
                state = None
        return state

    async def unretired(self):
        head = await self.test.read_reg(Reg.CQ_HEAD)
        tail = self.model.registers[Reg.CQ_TAIL] & (self.model.cq_entries - 1)
        return head, (tail - head) % self.model.cq_entries

    async def request(self, limit=20_000, during=None):
        """Drop qreqn_i, start during(), and return 'accept', 'deny' or None after limit cycles."""
        dut = self.dut
        dut.qreqn_i.value = 0
        self.seen_cycle = self.test.cycle + SYNC_CYCLES
        if during is not None:
            cocotb.start_soon(during())
        for _ in range(limit):
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            if int(dut.qdeny_o.value):
                return "deny"
            if not int(dut.qacceptn_o.value):
                return "accept"
        return None

    async def quiesce(self, address_valid=False, during=None, limit=20_000, page_request_valid=False):
        """Request a quiesce, check the answer and the drain against the model, and return the answer.

        address_valid tells the model that the test raises an ARVALID or
        AWVALID before the drain can have ended, by itself or in during(),
        and page_request_valid the same for a prq_valid input.
        """
        test = self.test
        head, unretired = await self.unretired()
        stalled_before = bool(self.model.stalled)
        page_reasons = self.model.page_requests.quiesce_reasons()
        full = self.buffers_full()
        outcome = await self.request(limit, during)
        fetched = self.head_fetched(head, self.seen_cycle) if unretired == 1 else None
        legal, reasons = self.model.quiesce_outcomes(address_valid, unretired, fetched, page_request_valid, page_reasons, full)
        self.legal, self.reasons = legal, reasons
        if stalled_before:
            legal = legal | {"deny"}
        test.logger.info(
            "quiesce with %d unretired commands (head fetched %s): %s, model allows %s %s",
            unretired, fetched, outcome, sorted(legal), reasons,
        )  # fmt: skip
        test.check(outcome in legal, f"quiesce ended in {outcome}, the model allows {sorted(legal)} {reasons}")
        if outcome == "accept":
            for rule in self.model.quiesce_accepted():
                test.check(False, f"quiesce accepted with {rule}")
            waiting = [f"{upstream.address:#x}" for _, upstream, _ in test.scoreboard.in_flight.values()]
            test.check(not waiting, f"quiesce accepted with downstream transactions waiting for their response: {waiting}")
            walker = test.env.walker
            walker_busy = walker.r_queue or walker.r_current or walker.b_queue or walker.b_current or walker.pending_aw
            test.check(not walker_busy, "quiesce accepted with a transaction on the walker port unfinished")
        self.outcome = outcome
        return outcome

    def buffers_full(self):
        """Ports whose page-request buffer holds a request: one of their requests is unresolved and prq_ready is low in the run state."""
        dut = self.dut
        if not int(dut.qacceptn_o.value) or int(dut.qdeny_o.value) or not int(dut.qreqn_i.value):
            return []

        # prq_ready alone is not used, because the block has been seen to hold it low from reset until the first page request
        waiting = self.model.page_requests.waiting
        return [
            port
            for port in range(4)
            if waiting[port]
            and not int(getattr(dut, f"s{port}_prq_valid").value)
            and not int(getattr(dut, f"s{port}_prq_ready").value)
        ]

    async def release(self, limit=200):
        """Raise qreqn_i and wait for the run state; return whether it came."""
        dut = self.dut
        await RisingEdge(dut.clk_i)
        dut.qreqn_i.value = 1
        for _ in range(limit):
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            if int(dut.qacceptn_o.value) and not int(dut.qdeny_o.value):
                # leave the stopped state before the next edge, which may already carry a handshake
                if self.outcome == "accept":
                    self.model.quiesce_released()
                self.outcome = None
                await RisingEdge(dut.clk_i)
                return True
        self.test.check(False, "the Q-channel did not return to run after qreqn_i rose")
        await RisingEdge(dut.clk_i)
        return False

    async def check_status(self):
        await self.test.read_reg(Reg.PWR_STATUS, expected=self.model.read_register(Reg.PWR_STATUS)[0])

    def check_qactive(self, text):
        dut = self.dut
        address_valid = any(
            int(getattr(dut, f"s{port}_axi_{channel}valid").value) for port in range(4) for channel in ("ar", "aw")
        )
        if self.test.env.page_channels:
            address_valid = address_valid or any(int(getattr(dut, f"s{port}_prq_valid").value) for port in range(4))
        expected = self.model.qactive_when_idle(address_valid, bool(int(dut.apb_psel.value)))
        self.test.check(int(dut.qactive_o.value) == expected, f"qactive_o {int(dut.qactive_o.value)}, expected {int(expected)} {text}")
