import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge
from env import TopTest
from images import KIB4, READ_WRITE

from lgn_model.formats import Reg

DID = 0x0077
PAGE = 0x0200_0000
MICRO_TLB_LIMIT = 1
MAIN_TLB_LIMIT = 10
PREFETCH_DISTANCES = (2, 3, 4, 5)


@pyuvm.test()
class AddedLatency(TopTest):
    """Added latency on AR and AW for micro-TLB and main-TLB hits, ready downstream, no other traffic."""

    busy = 0.0
    downstream_busy = 0.0

    async def body(self):
        directory = await self.setup_two_level()
        await self.write_reg(Reg.CTRL, 0x02)
        table = self.stage1_device(directory, DID)
        for index in range(48):
            table.map(PAGE + index * KIB4, self.image.data_page(), KIB4, READ_WRITE)
        self.issued = []
        self.env.upstream[0].monitor.on("ar", self.issued.append)
        self.env.upstream[0].monitor.on("aw", self.issued.append)

        micro = []
        await self.read(PAGE, DID)
        await self.write(PAGE + 0x40, bytes(16), DID)
        await self.read(PAGE + KIB4, DID)
        micro.append(await self.timed_read(PAGE + 0x10))
        micro.append(await self.timed_read(PAGE + 0x20))
        micro.append(await self.timed_write(PAGE + 0x50))
        micro.append(await self.timed_read(PAGE + KIB4 + 0x10))

        for index in range(2, 48):
            await self.read(PAGE + index * KIB4, DID)
        main = []
        for index in range(2):
            main.append(await self.timed_read(PAGE + index * KIB4 + 0x30))
        for index in range(2, 4):
            main.append(await self.timed_write(PAGE + index * KIB4 + 0x60))

        print(f"latency: micro-TLB hit {micro} cycles (limit {MICRO_TLB_LIMIT})")
        print(f"latency: after 46 other pages {main} cycles (limit {MAIN_TLB_LIMIT})")
        self.logger.info("micro-TLB hit latency %s, main-TLB hit latency %s", micro, main)
        self.check(all(value == MICRO_TLB_LIMIT for value in micro), f"micro-TLB hit latency {micro}, must be exactly 1")
        self.check(all(value is not None and value <= MAIN_TLB_LIMIT for value in main), f"main-TLB hit latency {main}")
        self.check(any(value is not None and value > MICRO_TLB_LIMIT for value in main), f"no main-TLB hit was measured: {main}")

    def latency(self):
        transaction = self.issued[-1]
        if transaction.downstream is None:
            return None
        return transaction.downstream.valid_cycle - transaction.cycle

    async def timed_read(self, address):
        await self.read(address, DID)
        return self.latency()

    async def timed_write(self, address):
        await self.write(address, bytes(16), DID)
        return self.latency()


@pyuvm.test()
class HitUnderWalks(TopTest):
    """A main-TLB hit on a port with six walks in flight is not held behind them."""

    busy = 0.0
    downstream_busy = 0.0

    async def body(self):
        directory = await self.setup_two_level()
        await self.write_reg(Reg.CTRL, 0x02)
        table = self.stage1_device(directory, DID)
        for index in range(48):
            table.map(PAGE + index * KIB4, self.image.data_page(), KIB4, READ_WRITE)
        for index in range(40):
            await self.read(PAGE + index * KIB4, DID)
        self.issued = []
        self.env.upstream[0].monitor.on("ar", self.issued.append)
        walks = [self.start_read(PAGE + (40 + index) * KIB4, DID, axi_id=index) for index in range(6)]
        await ClockCycles(self.dut.clk_i, 20)
        hit = await self.timed_read(PAGE + 0x40)
        print(f"latency: main-TLB hit under six walks {hit} cycles (limit {MAIN_TLB_LIMIT})")
        self.check(hit is not None and hit <= MAIN_TLB_LIMIT, f"hit under walks took {hit} cycles")
        self.check(not all(walk.is_set() for walk in walks), "the walks had finished before the hit was measured")
        for walk in walks:
            await walk.wait()

    def latency(self):
        transaction = self.issued[-1]
        if transaction.downstream is None:
            return None
        return transaction.downstream.valid_cycle - transaction.cycle

    async def timed_read(self, address):
        await self.read(address, DID, axi_id=7)
        return self.latency()


PAGES = 64
CTRL_NO_PREFETCH = 0x02
CTRL_PREFETCH_ONE_PAGE = 0x12
HOT = PAGE + 60 * KIB4
MEASURED = 0
CALIBRATION = 3


class IssueStageTest(TopTest):
    """Ports 0 and 3 are driven by hand, because the AXI master does not place a handshake in a given cycle.

    Port 3 runs the parts of each arrangement alone, and its figures set the cycles used on port 0.
    """

    busy = 0.0
    downstream_busy = 0.0
    manual_ports = frozenset({MEASURED, CALIBRATION})

    async def prepare(self, ctrl):
        directory = await self.setup_two_level()
        await self.write_reg(Reg.CTRL, CTRL_NO_PREFETCH)
        table = self.stage1_device(directory, DID)
        for index in range(PAGES):
            table.map(PAGE + index * KIB4, self.image.data_page(), KIB4, READ_WRITE)

        # warm the main TLB through port 1 only
        for index in range(PAGES):
            await self.read(PAGE + index * KIB4, DID, port=1)
        await self.write_reg(Reg.CTRL, ctrl)

        self.seen = {port: [] for port in self.manual_ports}
        for port in self.manual_ports:
            self.env.upstream[port].monitor.on("ar", self.seen[port].append)
        for port in self.manual_ports:
            await self.drive(port, [(0, HOT, 0)])

    async def drive(self, port, schedule):
        """Send single-beat reads with handshakes at the given cycle offsets and wait for their data."""
        dut = self.dut
        clock = dut.clk_i
        signal = {name: getattr(dut, f"s{port}_axi_ar{name}") for name in ("valid", "ready", "id", "addr", "user")}
        for name, value in (("len", 0), ("size", 4), ("burst", 1), ("lock", 0), ("cache", 0), ("prot", 0b001), ("qos", 0), ("region", 0)):
            getattr(dut, f"s{port}_axi_ar{name}").value = value
        first = len(self.seen[port])

        await RisingEdge(clock)
        edge = 0
        for offset, address, axi_id in sorted(schedule):
            while edge < offset:
                await RisingEdge(clock)
                edge += 1
            signal["id"].value = axi_id
            signal["addr"].value = address
            signal["user"].value = DID
            signal["valid"].value = 1
            await RisingEdge(clock)
            edge += 1
            while not int(signal["ready"].value):
                await RisingEdge(clock)
                edge += 1
            signal["valid"].value = 0

        sent = self.seen[port][first:]
        for _ in range(5000):
            if len(sent) == len(schedule) and all(transaction.done_cycle is not None for transaction in sent):
                break
            await RisingEdge(clock)
            sent = self.seen[port][first:]
        await ClockCycles(clock, 20)
        if len(sent) != len(schedule) or any(transaction.downstream is None for transaction in sent):
            raise AssertionError(f"port {port}: reads {[hex(address) for _, address, _ in schedule]} did not all go downstream")

        start = sent[0].cycle
        handshakes = [transaction.cycle - start for transaction in sent]
        planned = [offset - schedule[0][0] for offset, _, _ in sorted(schedule)]
        if handshakes != planned:
            raise AssertionError(f"port {port}: handshakes at {handshakes}, planned {planned}")
        return [Timing(transaction, start) for transaction in sent]

    async def alone(self, address, axi_id=0):
        (timing,) = await self.drive(CALIBRATION, [(0, address, axi_id)])
        return timing.latency


class Timing:
    def __init__(self, transaction, start):
        self.handshake = transaction.cycle - start
        self.valid = transaction.downstream.valid_cycle - start
        self.latency = self.valid - self.handshake


@pyuvm.test()
class HitAfterTableChoice(IssueStageTest):
    """A micro-TLB hit whose handshake follows the cycle in which its channel chose a released table entry."""

    async def body(self):
        await self.prepare(CTRL_NO_PREFETCH)
        miss = PAGE + 8 * KIB4
        hit = await self.alone(HOT + 0x40, axi_id=2)
        self.check(hit == MICRO_TLB_LIMIT, f"the hit page takes {hit} cycles alone, not a micro-TLB hit")

        # predecessor miss and its same-ID hit, alone
        reference = await self.drive(CALIBRATION, [(0, miss, 1), (3, HOT + 0x10, 1)])
        released = reference[1].valid
        choice = released - 2

        # same pair, and a hit of another ID one cycle after the choice
        timings = await self.drive(MEASURED, [(0, miss, 1), (3, HOT + 0x10, 1), (choice + 1, HOT + 0x20, 2)])
        head, successor, probe = timings
        print(
            f"latency: micro-TLB hit one cycle after its channel chose a table entry {probe.latency} cycles "
            f"(miss answered in cycle {head.valid - 1}, successor chosen in cycle {choice} and presented in cycle {successor.valid}, "
            f"hit handshake in cycle {probe.handshake})"
        )
        self.check(head.latency == reference[0].latency, f"predecessor took {head.latency} cycles, {reference[0].latency} alone")
        self.check(successor.latency > MICRO_TLB_LIMIT, f"successor took {successor.latency} cycles, it was not held in the table")
        self.check(probe.latency == MICRO_TLB_LIMIT, f"micro-TLB hit after a table choice took {probe.latency} cycles")

        # the staged successor waits for the hit's handshake and takes the register in the next cycle
        self.check(
            successor.valid == released + 1,
            f"successor presented in cycle {successor.valid}, {released} alone, so it did not wait for exactly one handshake",
        )


@pyuvm.test()
class AnswerAfterTableChoice(IssueStageTest):
    """A main-TLB hit answered in the cycle its channel chooses a released table entry."""

    async def body(self):
        await self.prepare(CTRL_NO_PREFETCH)
        miss = PAGE + 8 * KIB4
        answered = PAGE + 12 * KIB4
        alone = await self.alone(answered, axi_id=2)

        reference = await self.drive(CALIBRATION, [(0, miss, 1), (2, HOT + 0x10, 1)])
        choice = reference[1].valid - 2
        offset = choice - (alone - 1)
        if offset <= 0 or offset == 2:
            raise AssertionError(f"no free handshake cycle puts the answer into cycle {choice} (needs {offset})")

        timings = await self.drive(MEASURED, [(0, miss, 1), (2, HOT + 0x10, 1), (offset, answered, 2)])
        by_handshake = {timing.handshake: timing for timing in timings}
        head, successor, probe = by_handshake[0], by_handshake[2], by_handshake[offset]
        print(
            f"latency: main-TLB hit answered in the cycle of a table choice {probe.latency} cycles, "
            f"{alone} alone (limit {MAIN_TLB_LIMIT})"
        )
        self.check(head.latency == reference[0].latency, f"predecessor took {head.latency} cycles, {reference[0].latency} alone")
        self.check(successor.valid - 2 == choice, f"successor chosen in cycle {successor.valid - 2}, not {choice}")
        self.check(probe.latency <= MAIN_TLB_LIMIT, f"main-TLB hit behind a table choice took {probe.latency} cycles")


@pyuvm.test()
class MissAfterPrefetch(IssueStageTest):
    """A demand miss placed around the cycle in which a prefetch takes a miss-buffer entry."""

    async def body(self):
        await self.prepare(CTRL_PREFETCH_ONE_PAGE)
        added = {}
        for trial, distance in enumerate(PREFETCH_DISTANCES):
            entering = PAGE + (8 * trial) * KIB4
            demand = PAGE + (8 * trial + 4) * KIB4
            entering_alone = await self.alone(entering, axi_id=1)
            demand_alone = await self.alone(demand, axi_id=2)

            # the prefetch is offered three cycles after the answer that enters the page
            answer = entering_alone - 1
            head, probe = await self.drive(MEASURED, [(0, entering, 1), (answer + distance, demand, 2)])
            (prefetched,) = await self.drive(MEASURED, [(0, entering + KIB4, 1)])
            added[distance] = probe.latency - demand_alone
            print(
                f"latency: demand miss {distance} cycles after a page-entering answer {probe.latency} cycles, "
                f"{demand_alone} alone (limit {MAIN_TLB_LIMIT})"
            )
            self.check(head.latency == entering_alone, f"page-entering miss took {head.latency} cycles, {entering_alone} alone")
            self.check(
                prefetched.latency == MICRO_TLB_LIMIT, f"prefetched page took {prefetched.latency} cycles, so the prefetch did not fill"
            )
            self.check(probe.latency <= MAIN_TLB_LIMIT, f"demand miss behind a prefetch took {probe.latency} cycles")
        print(f"latency: added by a prefetch, by distance from the answer {added}")
