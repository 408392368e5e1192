import cocotb
import pyuvm
from cocotb.triggers import ClockCycles
from env import PORTS
from test_top_fill_set import ASID, DID, VMID, FillSetTest, PinRaces, hot_page

from lgn_model.formats import Command, Opcode, PinStatus


@pyuvm.test()
class PinRacesFillsFastMemory(PinRaces):
    """The PIN races of the fill-set tests with a 4-cycle memory, so that fills of the set arrive every few cycles."""

    memory_latency = 4


@pyuvm.test()
class PinLimitRacesFillsFastMemory(FillSetTest):
    """A PIN that finds two pinned ways gives LIMIT while fills of its set race it, and pins nothing: the next free way takes one PIN only."""

    memory_latency = 4
    iterations = 4

    async def body(self):
        await self.prepare()
        rng = self.env.rng
        kept = hot_page(0)
        movers = [hot_page(1), hot_page(2)]
        third = hot_page(3)
        fillers = [hot_page(8 + index) for index in range(48)]
        for va in [kept, third] + movers + fillers:
            self.map(va)
        self.pinned_since[kept] = await self.pin(kept, PinStatus.OK)

        for iteration in range(self.iterations):
            mover, other = movers[iteration % 2], movers[1 - iteration % 2]
            await self.flush_micro_tlbs()
            running = [True]
            streams = [
                cocotb.start_soon(self.stream(fillers, port, 11 * port + 3 * lane, running)) for port in range(PORTS) for lane in range(4)
            ]
            await ClockCycles(self.dut.clk_i, rng.randrange(0, 3 * self.memory_latency))
            self.pinned_since[mover] = await self.pin(mover, PinStatus.OK)
            await ClockCycles(self.dut.clk_i, rng.randrange(0, 3 * self.memory_latency))
            since = self.walker_cycle
            await self.pin(third, PinStatus.LIMIT)
            walks = len(self.leaf_cycles(set(fillers), since))
            running[0] = False
            for stream in streams:
                await stream
            self.logger.info("LIMIT PIN of %#x retired with %d walks of the set in its lifetime", third, walks)
            self.check(walks > 0, f"no fill of the set reached the walker while the PIN of {third:#x} was open")

            await self.hammer(fillers[:16], [kept, mover])
            # a LIMIT PIN that pinned its page anyway would leave no way for this one
            await self.invalidate_and_sync(Command(Opcode.INVAL_VA, vmid=VMID, asid=ASID, asid_valid=True, address=mover))
            del self.pinned_since[mover]
            self.pinned_since[other] = await self.pin(other, PinStatus.OK)
            await self.flush_micro_tlbs()
            for va in (kept, other):
                await self.table_reads(va, rng.randrange(PORTS))
            await self.invalidate_and_sync(Command(Opcode.INVAL_VA, vmid=VMID, asid=ASID, asid_valid=True, address=other))
            del self.pinned_since[other]
        self.check_no_walks()


@pyuvm.test()
class PinSharesDemandWalk(FillSetTest):
    """A PIN posted while demand misses of its page walk, reads or writes alike: OK, and its page is never walked again while pinned."""

    rounds = 6

    async def body(self):
        await self.prepare()
        rng = self.env.rng
        targets = [hot_page(index) for index in range(self.rounds)]
        fillers = [hot_page(16 + index) for index in range(16)]
        for va in targets + fillers:
            self.map(va)

        for number, va in enumerate(targets):
            write = number % 2 == 1
            await self.flush_micro_tlbs()
            pending = [self.start(va, port, write) for port in range(PORTS)]
            await ClockCycles(self.dut.clk_i, rng.randrange(0, self.memory_latency))
            self.pinned_since[va] = await self.pin(va, PinStatus.OK, write=write)
            await self.finish(pending)

            await self.hammer(fillers, [va])
            await self.flush_micro_tlbs()
            await self.table_reads(va, rng.randrange(PORTS))
            await self.invalidate_and_sync(Command(Opcode.INVAL_VA, vmid=VMID, asid=ASID, asid_valid=True, address=va))
            del self.pinned_since[va]
        self.check_no_walks()
