import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, Combine, RisingEdge
from env import MSI_BASE, PORTS, TopTest
from images import KIB4, READ_WRITE
from perf_support import quiet_axi_logs

from lgn_model.formats import Command, DeviceContext, Mode, Opcode, ProcessEntry, Reg

STREAM_DID = 0x0C10
STREAM_VMID = 40
STREAM_ASID = 6
STREAM_VA = 0x0090_0000
KEPT_PAGES = 48
CHURNED_PAGES = 16

GUEST_DID = 0x0C20
GUEST_VMID = 41
GUEST_ASID = 0x70
GUEST_VA = 0x00B0_0000
GUEST_PAGES = 8
GUEST_PIDS = 8
GUEST_OUTSTANDING = 4

RING_LOG2 = 8
STORM_COMMANDS = 2000
REFILL = 32
MEMORY_LATENCY = 10
DIRECTORY_ID = 8
COMMAND_ID = 9
MISS_BUFFER_ENTRIES = 17

# added latency of a port-0 main-TLB hit
HIT_BUDGET = 7
SECOND_PROBE = 2
CONTEXT_WAIT = 4
OTHER_PORTS = PORTS - 1
HIT_BOUND = HIT_BUDGET + SECOND_PROBE + OTHER_PORTS * (CONTEXT_WAIT + 1) + CONTEXT_WAIT
ALONE_BOUND = HIT_BUDGET + SECOND_PROBE + CONTEXT_WAIT

# The time of one walker-port read is not specified. Allow the memory latency and four
# 8-beat command or directory bursts ahead of it on the shared read channel.
READ_ALLOWANCE = MEMORY_LATENCY + 4 * 8
WALK_BOUND = HIT_BOUND + 3 * READ_ALLOWANCE
DIRECTORY_BOUND = 3 * (MISS_BUFFER_ENTRIES + 1) * READ_ALLOWANCE
ANSWER_MARGIN = MEMORY_LATENCY + 8


class RingWriter:
    def __init__(self, memory):
        self.memory = memory

    def write64(self, address, value):
        self.memory.write64(address, value, hardware=True)


@pyuvm.test()
class PortRequestsUnderCommandStorm(TopTest):
    """Port 0 streams through 2,000 back-to-back invalidations and guest context replays, with a SYNC behind them."""

    budget = 400_000
    busy = 0.0
    downstream_busy = 0.0
    memory_latency = MEMORY_LATENCY

    # Bound on the added latency of a port-0 transaction (handshake to downstream AxVALID).
    # A main-TLB hit is budgeted at 7 cycles, 9 with a second probe. Each of the three other
    # ports can win the arbiter once ahead of it, and each such request waits at most four
    # commands or replays at the context stage before it enters, so 3 x 5 cycles. The port-0
    # request then waits at most four more, for 28 cycles. A transaction whose leaf PTE is read
    # meanwhile walked, and gets three walker reads on top. An answer adds the downstream
    # latency and the beats. Guest reads on ports 1 to 3 can miss the context cache, which
    # the specification bounds at 3 x (17 + 1) directory reads.

    async def body(self):
        quiet_axi_logs(self.dut)
        directory = await self.setup_two_level(cq_log2=RING_LOG2)
        await self.write_reg(Reg.CTRL, 0x02)

        # Write the ring as plain memory, not as table edits. The model searches its legal
        # answers over every table epoch, and each refill would open one.
        self.ring.writer = RingWriter(self.model.memory)

        # stream device on port 0
        stream = self.stage1_device(directory, STREAM_DID, vmid=STREAM_VMID, asid=STREAM_ASID)
        self.leaf_pages = {}
        for index in range(KEPT_PAGES + CHURNED_PAGES):
            va = STREAM_VA + index * KIB4
            self.leaf_pages[stream.map(va, self.image.data_page(), KIB4, READ_WRITE)] = va
        self.kept = [STREAM_VA + index * KIB4 for index in range(KEPT_PAGES)]
        self.churned = [STREAM_VA + (KEPT_PAGES + index) * KIB4 for index in range(CHURNED_PAGES)]

        # guest device with process IDs on ports 1 to 3
        guest = self.image.stage1("sv39")
        for index in range(GUEST_PAGES):
            guest.map(GUEST_VA + index * KIB4, self.image.data_page(), KIB4, READ_WRITE)
        process_table = self.image.process_table(4)
        for pid in range(1, GUEST_PIDS + 1):
            process_table.set(pid, ProcessEntry(asid=GUEST_ASID + pid, s1_root_ppn=guest.root_ppn))
        directory.set_context(
            GUEST_DID, DeviceContext(mode=Mode.S1, vmid=GUEST_VMID, pide=True, pt_size=4, pt_ppn=process_table.ppn)
        )
        self.scoreboard.pids = tuple(range(GUEST_PIDS + 1))

        # warm the stream's translations
        for va in self.kept + self.churned:
            await self.read(va + 0x20, STREAM_DID)

        # listeners
        self.walks = {}
        self.command_reads = []
        self.directory_reads = []
        self.env.walker.read_listeners.append(self.walker_read)
        self.stream = []
        self.guest = []
        self.env.upstream[0].monitor.on("ar", self.stream.append)
        self.env.upstream[0].monitor.on("aw", self.stream.append)
        for port in range(1, PORTS):
            self.env.upstream[port].monitor.on("ar", self.guest.append)

        # storm under traffic, then a SYNC behind it
        self.running = True
        traffic = [cocotb.start_soon(self.stream_traffic())]
        traffic += [cocotb.start_soon(self.guest_traffic(port)) for port in range(1, PORTS)]
        start = self.cycle
        syncs = len(self.scoreboard.msi_seen)
        await self.storm()
        await self.ring_room(1)
        await self.submit(Command(Opcode.SYNC, msi=True, msi_data=0x5A00_0000, msi_address=MSI_BASE + 0x80))
        await self.wait_sync(syncs + 1)
        storm_cycles = self.cycle - start
        self.running = False
        await Combine(*traffic)
        await self.drain()

        self.check_stream()
        self.check_guests()
        hits = [value for value in self.hit_latencies if value > 1]
        self.check(len(hits) >= 100, f"only {len(hits)} port-0 main-TLB hits during the storm, too few to test the wait")
        self.check(len(self.directory_reads) >= 100, f"only {len(self.directory_reads)} directory reads, so few guest context misses")
        print(
            f"command storm: {STORM_COMMANDS} commands and the SYNC in {storm_cycles} cycles, "
            f"{len(self.command_reads)} command reads, {len(self.directory_reads)} directory reads"
        )
        print(
            f"command storm: {len(self.stream)} port-0 transactions, {len(hits)} main-TLB hits with added latency "
            f"{min(hits, default=0)} to {max(hits, default=0)} cycles (bound {HIT_BOUND}, {sum(value > ALONE_BOUND for value in hits)} "
            f"over the {ALONE_BOUND} of a request that meets no other port), {len(self.walk_latencies)} walked "
            f"in up to {max(self.walk_latencies, default=0)} cycles (bound {WALK_BOUND})"
        )
        print(f"command storm: {len(self.guest)} guest reads answered in at most {max(self.guest_answers, default=0)} cycles")

    def storm_command(self, index):
        rng = self.env.rng
        if index % 300 == 150:
            return Command(Opcode.INVAL_VMID, vmid=0x400 + index)
        if index % 300 == 299:
            return Command(Opcode.INVAL_ASID, vmid=GUEST_VMID, asid=GUEST_ASID + rng.randrange(1, GUEST_PIDS + 1))
        choice = rng.random()
        if choice < 0.4:
            return Command(Opcode.INVAL_CTX, did=0x2000 + index % 0x1000)
        if choice < 0.6:
            return Command(Opcode.INVAL_CTX, did=GUEST_DID)
        if choice < 0.85:
            unused = STREAM_VA + (KEPT_PAGES + CHURNED_PAGES + rng.randrange(256)) * KIB4
            return Command(Opcode.INVAL_VA, vmid=STREAM_VMID, asid=STREAM_ASID, asid_valid=True, address=unused)
        if choice < 0.95:
            return Command(Opcode.INVAL_VA, vmid=0x300 + index % 64, address=rng.choice(self.kept))
        return Command(Opcode.INVAL_VA, vmid=STREAM_VMID, asid=STREAM_ASID, asid_valid=True, address=rng.choice(self.churned))

    async def ring_room(self, needed):
        """Waits until the ring has at least this many free entries, and returns their count."""
        entries = 1 << RING_LOG2
        while True:
            head = await self.read_reg(Reg.CQ_HEAD)
            free = (head - self.ring.tail - 1) % entries
            if free >= needed:
                return free
            await ClockCycles(self.dut.clk_i, 20)

    async def storm(self):
        index = 0
        while index < STORM_COMMANDS:
            free = await self.ring_room(REFILL if index else 0)
            count = min(free, STORM_COMMANDS - index)
            await self.submit(*[self.storm_command(index + offset) for offset in range(count)])
            index += count

    async def wait_sync(self, count, limit=100_000):
        for _ in range(limit):
            if len(self.scoreboard.msi_seen) >= count:
                return
            await RisingEdge(self.dut.clk_i)
        raise AssertionError("the SYNC behind the storm never completed")

    # traffic

    async def stream_traffic(self):
        rng = self.env.rng
        serial = 0
        while self.running:
            page = rng.choice(self.churned) if rng.random() < 0.2 else rng.choice(self.kept)
            address = page + 16 * rng.randrange(250)
            if rng.random() < 0.25:
                data = bytes(rng.randrange(256) for _ in range(16))
                await self.write(address, data, STREAM_DID, axi_id=serial % 4)
            else:
                await self.read(address, STREAM_DID, axi_id=serial % 4, length=16 * rng.choice((1, 2, 4)))
            serial += 1
            await ClockCycles(self.dut.clk_i, rng.randrange(0, 3))

    async def guest_traffic(self, port):
        rng = self.env.rng
        pending = []
        serial = 0
        while self.running:
            address = GUEST_VA + rng.randrange(GUEST_PAGES) * KIB4 + 16 * rng.randrange(250)
            pid = rng.randrange(1, GUEST_PIDS + 1)
            pending.append(self.start_read(address, GUEST_DID, pid=pid, port=port, axi_id=serial % GUEST_OUTSTANDING))
            serial += 1
            if len(pending) >= GUEST_OUTSTANDING:
                await pending.pop(0).wait()
            await ClockCycles(self.dut.clk_i, rng.randrange(0, 4))
        for operation in pending:
            await operation.wait()

    def walker_read(self, read):
        if read.axi_id == COMMAND_ID:
            self.command_reads.append(self.cycle)
        elif read.axi_id == DIRECTORY_ID:
            self.directory_reads.append(self.cycle)
        elif read.address in self.leaf_pages:
            self.walks.setdefault(self.leaf_pages[read.address], []).append(self.cycle)

    # checks

    def walked(self, transaction, until):
        page = transaction.address & ~0xFFF
        return any(transaction.cycle <= cycle <= until for cycle in self.walks.get(page, ()))

    def check_stream(self):
        self.hit_latencies = []
        self.walk_latencies = []
        for transaction in self.stream:
            kind = "write" if transaction.write else "read"
            where = f"port 0 {kind} va {transaction.address:#x} accepted in cycle {transaction.cycle}"
            if transaction.downstream is None or transaction.done_cycle is None:
                self.check(False, f"{where} was not issued downstream or not answered")
                continue
            added = transaction.downstream.valid_cycle - transaction.cycle
            answered = transaction.done_cycle - transaction.cycle
            walked = self.walked(transaction, transaction.downstream.valid_cycle)
            bound = WALK_BOUND if walked else HIT_BOUND
            (self.walk_latencies if walked else self.hit_latencies).append(added)
            self.check(added <= bound, f"{where} reached downstream after {added} cycles, bound {bound}")
            self.check(answered <= bound + ANSWER_MARGIN, f"{where} answered after {answered} cycles, bound {bound + ANSWER_MARGIN}")

    def check_guests(self):
        self.guest_answers = []
        bound = DIRECTORY_BOUND + WALK_BOUND + ANSWER_MARGIN
        for transaction in self.guest:
            where = f"port {transaction.port} read va {transaction.address:#x} pid {transaction.pid} accepted in cycle {transaction.cycle}"
            if transaction.done_cycle is None:
                self.check(False, f"{where} never answered")
                continue
            answered = transaction.done_cycle - transaction.cycle
            self.guest_answers.append(answered)
            self.check(answered <= bound, f"{where} answered after {answered} cycles, bound {bound}")
