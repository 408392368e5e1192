import random
from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import RisingEdge
from cocotbext.axi import AxiBus, AxiRam

from lgn_model.memory import BusError

ATOMIC_COMPARE = 0b110001
INCR = 1
WRAP = 2


class ByteView:
    """Byte-slice view of the model's memory for the downstream RAM models.

    Data traffic never opens a table epoch, so writes go in as hardware stores.
    """

    def __init__(self, memory):
        self.memory = memory

    def __len__(self):
        return 1 << 48

    def __getitem__(self, key):
        return self.memory.read_bytes(key.start, key.stop - key.start)

    def __setitem__(self, key, data):
        start = key.start
        aligned = start & ~7
        end = (start + len(data) + 7) & ~7
        buffer = bytearray(self.memory.read_bytes(aligned, end - aligned))
        buffer[start - aligned : start - aligned + len(data)] = data
        for offset in range(0, len(buffer), 8):
            self.memory.write64(aligned + offset, int.from_bytes(buffer[offset : offset + 8], "little"), hardware=True)


def pause_generator(rng, busy):
    """Random stall pattern: True holds the channel for a cycle."""
    while True:
        yield rng.random() < busy


class DownstreamRam:
    """cocotbext-axi RAM on one downstream port, behind a fixed read and write latency.

    Addresses that reach the RAM model are handed over only after the latency
    has run out, in arrival order, so that transactions stay pipelined.
    """

    def __init__(self, dut, prefix, clock, reset, memory, latency, rng, busy=0.2):
        self.reset = reset
        self.pending = []
        self.ram = AxiRam(AxiBus.from_prefix(dut, prefix), clock, reset, reset_active_level=False, mem=ByteView(memory))
        self.clock = clock
        self.latency = latency
        self.cycle = 0
        for channel in (
            self.ram.write_if.aw_channel,
            self.ram.write_if.w_channel,
            self.ram.write_if.b_channel,
            self.ram.read_if.ar_channel,
            self.ram.read_if.r_channel,
        ):
            channel.set_pause_generator(pause_generator(random.Random(rng.random()), busy))
        self._delay(self.ram.read_if, "ar_channel")
        self._delay(self.ram.write_if, "aw_channel")
        cocotb.start_soon(self._count())

    async def _count(self):
        while True:
            await RisingEdge(self.clock)
            self.cycle += 1
            if not int(self.reset.value):
                for pending in self.pending:
                    pending.clear()

    def _delay(self, interface, name):
        channel = getattr(interface, name)
        pending = deque()
        self.pending.append(pending)
        original = channel.recv

        async def collect():
            while True:
                item = await original()
                pending.append((self.cycle + self.latency, item))

        async def delayed_recv():
            while not pending or pending[0][0] > self.cycle:
                await RisingEdge(self.clock)
            return pending.popleft()[1]

        channel.recv = delayed_recv
        cocotb.start_soon(collect())


@dataclass
class WalkerRead:
    axi_id: int
    address: int
    length: int
    size: int
    burst: int
    cycle: int


@dataclass
class WalkerWrite:
    axi_id: int
    address: int
    length: int
    size: int
    burst: int
    atop: int
    cycle: int
    beats: list = field(default_factory=list)
    error: bool = False


class WalkerMemory:
    """AXI4 slave on the walker port with AXI5 AtomicCompare.

    Backed by the model's memory, so table reads see every software edit
    and accessed/dirty updates land where the model reads them. Listeners
    see every transaction: on_read(read), on_write(write, original) where
    original is the value an AtomicCompare returned. An after_read hook runs
    once the read's data has been taken, so a store made there is seen by
    the next access only.
    """

    def __init__(self, dut, prefix, clock, reset, memory, rng, latency=150, busy=0.2):
        self.dut = dut
        self.prefix = prefix
        self.clock = clock
        self.reset = reset
        self.memory = memory
        self.rng = rng
        self.latency = latency
        self.busy = busy
        self.read_listeners = []
        self.write_listeners = []
        self.last_beat_listeners = []
        self.before_atomic = None
        self.after_read = None
        self.errors = []
        self.cycle = 0
        self.signals = {name: getattr(dut, f"{prefix}_{name}") for name in self.SIGNALS}
        self.clear()
        cocotb.start_soon(self.run())

    SIGNALS = [
        "awid", "awaddr", "awlen", "awsize", "awburst", "awatop", "awvalid", "awready",
        "wdata", "wstrb", "wlast", "wvalid", "wready",
        "bid", "bresp", "bvalid", "bready",
        "arid", "araddr", "arlen", "arsize", "arburst", "arvalid", "arready",
        "rid", "rdata", "rresp", "rlast", "rvalid", "rready",
    ]  # fmt: skip

    def clear(self):
        self.pending_aw = deque()
        self.w_beats = deque()
        self.r_queue = deque()
        self.b_queue = deque()
        self.r_current = None
        self.b_current = None

    def value(self, name):
        return int(self.signals[name].value)

    def drive(self, name, value):
        self.signals[name].value = value

    def error(self, text):
        self.errors.append(f"cycle {self.cycle}: {text}")

    async def run(self):
        for name in ("awready", "wready", "arready", "rvalid", "bvalid"):
            self.drive(name, 0)
        while True:
            await RisingEdge(self.clock)
            self.cycle += 1
            if not int(self.reset.value):
                self.clear()
                for name in ("awready", "wready", "arready", "rvalid", "bvalid"):
                    self.drive(name, 0)
                continue
            self.sample()
            self.respond()

    def sample(self):
        if self.value("arvalid") and self.value("arready"):
            read = WalkerRead(
                self.value("arid"),
                self.value("araddr"),
                self.value("arlen"),
                self.value("arsize"),
                self.value("arburst"),
                self.cycle,
            )
            self.check_read(read)
            for listener in self.read_listeners:
                listener(read)
            self.queue_read(read)
            if self.after_read is not None:
                self.after_read(read)
        if self.value("awvalid") and self.value("awready"):
            self.pending_aw.append(
                WalkerWrite(
                    self.value("awid"),
                    self.value("awaddr"),
                    self.value("awlen"),
                    self.value("awsize"),
                    self.value("awburst"),
                    self.value("awatop"),
                    self.cycle,
                )
            )
        if self.value("wvalid") and self.value("wready"):
            self.w_beats.append((self.value("wdata"), self.value("wstrb"), self.value("wlast")))
        if self.r_current is not None and self.value("rready"):
            if self.r_current[4]:
                for listener in self.last_beat_listeners:
                    listener(self.r_current[1])
            self.r_current = None
        if self.b_current is not None and self.value("bready"):
            self.b_current = None
        self.complete_writes()

    def check_read(self, read):
        if read.size != 3 or read.burst != INCR:
            self.error(f"read at {read.address:#x} with size {read.size} burst {read.burst}")
        if (read.address & 0xFFF) + 8 * (read.length + 1) > 0x1000:
            self.error(f"read at {read.address:#x} crosses 4 KiB")

    def queue_read(self, read):
        due = self.cycle + self.latency
        for beat in range(read.length + 1):
            address = read.address + 8 * beat
            try:
                data, response = self.memory.read64(address), 0
            except BusError:
                data, response = 0, 2
            self.r_queue.append((due, read.axi_id, data, response, beat == read.length))

    def complete_writes(self):
        while self.pending_aw:
            write = self.pending_aw[0]
            beats = write.length + 1
            last_seen = [index for index, beat in enumerate(self.w_beats) if beat[2]]
            if len(self.w_beats) < beats:
                return
            self.pending_aw.popleft()
            write.beats = [self.w_beats.popleft() for _ in range(beats)]
            if not write.beats[-1][2] or any(beat[2] for beat in write.beats[:-1]):
                self.error(f"write at {write.address:#x}: WLAST not on beat {beats - 1} ({last_seen})")
            self.perform(write)

    def perform(self, write):
        due = self.cycle + self.latency
        original = None
        error = False
        if write.atop == ATOMIC_COMPARE:
            if write.size != 3 or write.length != 1 or write.address & 7:
                self.error(f"AtomicCompare at {write.address:#x} size {write.size} length {write.length}")
            expected_burst = WRAP if write.address & 8 else INCR
            if write.burst != expected_burst:
                self.error(f"AtomicCompare at {write.address:#x} with burst {write.burst}")
            compare, swap = write.beats[0][0], write.beats[1][0]
            if any(beat[1] != 0xFF for beat in write.beats):
                self.error(f"AtomicCompare at {write.address:#x} with partial strobes")
            if self.before_atomic is not None:
                self.before_atomic(write.address)
            try:
                if write.address >> 12 in self.memory.atomic_error_pages:
                    raise BusError(write.address)
                original = self.memory.read64(write.address)
                if original == compare:
                    self.memory.write64(write.address, swap, hardware=True)
            except BusError:
                error = True
            self.r_queue.append((due, write.axi_id, original or 0, 2 if error else 0, True))
        elif write.atop:
            self.error(f"unexpected AWATOP {write.atop:#x}")
        else:
            lanes = 1 << write.size
            for index, (data, strobe, _) in enumerate(write.beats):
                address = write.address + lanes * index
                base = address & ~7
                try:
                    old = self.memory.read64(base)
                except BusError:
                    error = True
                    continue
                new = old
                for byte in range(8):
                    if strobe >> byte & 1:
                        new = (new & ~(0xFF << 8 * byte)) | (data & (0xFF << 8 * byte))
                self.memory.write64(base, new, hardware=True)
        write.error = error
        for listener in self.write_listeners:
            listener(write, original)
        self.b_queue.append((due, write.axi_id, 2 if error else 0))

    def respond(self):
        self.drive("arready", int(self.rng.random() >= self.busy))
        self.drive("awready", int(self.rng.random() >= self.busy))
        self.drive("wready", int(self.rng.random() >= self.busy))
        if self.r_current is None and self.r_queue and self.r_queue[0][0] <= self.cycle and self.rng.random() >= self.busy:
            self.r_current = self.r_queue.popleft()
        if self.r_current is None:
            self.drive("rvalid", 0)
        else:
            _, axi_id, data, response, last = self.r_current
            self.drive("rid", axi_id)
            self.drive("rdata", data)
            self.drive("rresp", response)
            self.drive("rlast", int(last))
            self.drive("rvalid", 1)
        if self.b_current is None and self.b_queue and self.b_queue[0][0] <= self.cycle and self.rng.random() >= self.busy:
            self.b_current = self.b_queue.popleft()
        if self.b_current is None:
            self.drive("bvalid", 0)
        else:
            _, axi_id, response = self.b_current
            self.drive("bid", axi_id)
            self.drive("bresp", response)
            self.drive("bvalid", 1)
