from collections import deque

from cocotb.triggers import ClockCycles, RisingEdge
from env import TopTest
from images import KIB4, READ_WRITE

from lgn_model.formats import Reg

DID = 0x0077
PAGE = 0x0200_0000
PAGES = 64
HOT_PAGES = tuple(PAGE + index * KIB4 for index in range(56, 64))
CTRL_NO_PREFETCH = 0x02
MEASURED = 0
SECOND = 3
FIELDS = ("len", "size", "burst", "lock", "cache", "prot", "qos", "region")
SINGLE_BEAT = (0, 4, 1, 0, 0, 0b001, 0, 0)


class AddressDriver:
    """Places AR or AW handshakes of one port in given cycles of the common sampler.

    It runs as a sampler callback, after the monitors, so a value written in cycle t is seen by the block at
    the edge of cycle t + 1 and the cycle numbers match those of the monitors. A transaction is presented
    from its cycle on, or from the cycle after the handshake of the one before, and held until its handshake.
    """

    def __init__(self, dut, port, channel, sampler):
        self.channel = channel
        self.signal = {name: getattr(dut, f"s{port}_axi_{channel}{name}") for name in ("valid", "ready", "id", "addr", "user")}
        for name, value in zip(FIELDS, SINGLE_BEAT):
            getattr(dut, f"s{port}_axi_{channel}{name}").value = value
        self.signal["valid"].value = 0
        self.queue = deque()
        self.current = None
        self.handshakes = []
        self.ready = {}
        self.presented = set()
        self.data = WriteData(dut, port, sampler) if channel == "aw" else None
        sampler.callbacks.append(self.sample)

    def add(self, cycle, address, axi_id, user):
        self.queue.append((cycle, address, axi_id, user))

    def idle(self):
        return self.current is None and not self.queue

    def sample(self, cycle):
        valid = int(self.signal["valid"].value)
        self.ready[cycle] = int(self.signal["ready"].value)
        if valid:
            self.presented.add(cycle)
        if self.current is not None and valid and self.ready[cycle]:
            self.current = None
            self.handshakes.append(cycle)
            if self.data is not None:
                self.data.owed += 1
        if self.current is None and self.queue and self.queue[0][0] <= cycle + 1:
            self.current = self.queue.popleft()
            _, address, axi_id, user = self.current
            self.signal["addr"].value = address
            self.signal["id"].value = axi_id
            self.signal["user"].value = user
            self.signal["valid"].value = 1
        elif self.current is None:
            self.signal["valid"].value = 0

    def stalls(self, first, last):
        """Cycles from first to last in which the channel held its ready low against a presented address."""
        return [cycle for cycle in range(first, last + 1) if cycle in self.presented and self.ready[cycle] == 0]

    def ready_low(self, cycle):
        return self.ready.get(cycle) == 0

    def offered(self, cycle):
        return cycle in self.presented


class WriteData:
    """One W beat per accepted AW, in AW order."""

    def __init__(self, dut, port, sampler):
        self.signal = {name: getattr(dut, f"s{port}_axi_w{name}") for name in ("valid", "ready", "data", "strb", "last")}
        self.signal["valid"].value = 0
        self.signal["strb"].value = 0xFFFF
        self.signal["last"].value = 1
        self.owed = 0
        self.sent = 0
        sampler.callbacks.append(self.sample)

    def sample(self, cycle):
        if int(self.signal["valid"].value) and int(self.signal["ready"].value):
            self.owed -= 1
            self.sent += 1
        if self.owed > 0:
            self.signal["data"].value = 0x5EED_0000_0000_0000_0000_0000_0000_0000 | self.sent
            self.signal["valid"].value = 1
        else:
            self.signal["valid"].value = 0


class StagedIssueTest(TopTest):
    """Ports 0 and 3 are driven cycle by cycle, port 1 warms the main TLB and port 2 is left to the AXI master.

    Every page is in the main TLB, the hot pages are in the micro-TLBs of ports 0 and 3, and each arrangement
    takes pages that its port has not used, so that they miss in its micro-TLB and hit in the main TLB.
    """

    busy = 0.0
    downstream_busy = 0.0
    manual_ports = frozenset({MEASURED, SECOND})

    async def prepare(self):
        directory = await self.setup_two_level()
        await self.write_reg(Reg.CTRL, CTRL_NO_PREFETCH)
        self.table = self.stage1_device(directory, DID)
        for index in range(PAGES):
            self.table.map(PAGE + index * KIB4, self.image.data_page(), KIB4, READ_WRITE)
        for index in range(PAGES):
            await self.read(PAGE + index * KIB4, DID, port=1)

        self.seen = {}
        self.drivers = {}
        for port in self.manual_ports:
            self.seen[port] = {"ar": [], "aw": []}
            for channel in ("ar", "aw"):
                self.env.upstream[port].monitor.on(channel, self.seen[port][channel].append)
                self.drivers[(port, channel)] = AddressDriver(self.dut, port, channel, self.env.sampler)
        self.fresh = iter(range(PAGES - len(HOT_PAGES)))
        for port in self.manual_ports:
            await self.warm(port, HOT_PAGES)

    def fresh_page(self):
        return PAGE + next(self.fresh) * KIB4

    async def warm(self, port, pages):
        await self.run(port, "ar", [(0, page, 0) for page in pages])
        await self.run(port, "aw", [(0, page + 0x800, 0) for page in pages])

    async def run(self, port, channel, schedule, user=DID, start=None):
        """Drive a schedule of (cycle offset, address, ID) from start (default: two cycles ahead), wait for every response."""
        transactions = await self.launch(port, channel, schedule, user, start)
        await self.complete(port, channel, transactions)
        return transactions

    async def launch(self, port, channel, schedule, user=DID, start=None):
        """Queue the schedule and wait for its handshakes; return the upstream transactions in handshake order."""
        driver = self.drivers[(port, channel)]
        seen = self.seen[port][channel]
        first = len(seen)
        base = self.cycle + 2 if start is None else start
        for offset, address, axi_id in sorted(schedule, key=lambda item: item[0]):
            driver.add(base + offset, address, axi_id, user)
        for _ in range(5000):
            if driver.idle() and len(seen) - first == len(schedule):
                break
            await RisingEdge(self.dut.clk_i)
        else:
            raise AssertionError(f"port {port} {channel}: {len(seen) - first} of {len(schedule)} handshakes")
        return seen[first:]

    async def complete(self, port, channel, transactions):
        clock = self.dut.clk_i
        for _ in range(8000):
            if all(transaction.done_cycle is not None for transaction in transactions):
                break
            await RisingEdge(clock)
        await ClockCycles(clock, 20)
        missing = [hex(transaction.address) for transaction in transactions if transaction.downstream is None]
        if missing:
            raise AssertionError(f"port {port} {channel}: {missing} did not go downstream")

    def stalls(self, port, channel, first, last):
        return self.drivers[(port, channel)].stalls(first, last)

    def ready_low(self, port, channel, cycle):
        return self.drivers[(port, channel)].ready_low(cycle)

    def offered(self, port, channel, cycle):
        return self.drivers[(port, channel)].offered(cycle)


def latency(transaction):
    return transaction.downstream.valid_cycle - transaction.cycle
