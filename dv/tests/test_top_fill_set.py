import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge
from env import PORTS, TopTest
from images import GIB1, KIB4, MIB2, READ_WRITE, page_tag

from lgn_model.formats import PTE_U, Access, Command, Opcode, PinStatus, Reg
from scoreboard import WALK_IDS

DID = 0x00A4
VMID = 21
ASID = 0x35
REGION = 0x4000_0000
HOT_SET = 0x0A3
USER = READ_WRITE | PTE_U
TAG_OFFSET = 0x10
DATA_OFFSET = 0x800
WALK_SLOTS = 8
IDS_PER_PORT = 4


def hot_page(index):
    return REGION + index * MIB2 + HOT_SET * KIB4


def hot_superpage(index):
    return (2 + index) * GIB1 + HOT_SET * MIB2


class FillSetTest(TopTest):
    memory_latency = 40
    budget = 300_000

    async def prepare(self):
        directory = await self.setup_two_level()
        await self.write_reg(Reg.CTRL, 0x02)
        self.table = self.stage1_device(directory, DID, vmid=VMID, asid=ASID)
        self.frames = {}
        self.leaves = {}
        self.walker_log = []
        self.next_id = [0] * PORTS
        self.pinned_since = {}
        self.env.walker.read_listeners.append(self.note_read)

    def note_read(self, read):
        if read.axi_id in WALK_IDS:
            self.walker_log.append((read.cycle, read.address))

    @property
    def walker_cycle(self):
        return self.env.walker.cycle

    def map(self, va, size=KIB4):
        if size == KIB4:
            frame = self.image.data_page()
        else:
            frame = self.image.data_page(size, tag=False)
            self.image.tag_page(frame)
        self.leaves[self.table.map(va, frame, size, USER)] = va
        self.frames[va] = frame
        return frame

    def leaf_cycles(self, pages, since):
        return sorted(cycle for cycle, address in self.walker_log if cycle >= since and self.leaves.get(address) in pages)

    def tag_of(self, frame):
        return page_tag(frame >> 12) ^ (TAG_OFFSET // 8)

    # traffic

    def start(self, va, port, write=False):
        axi_id = self.next_id[port]
        self.next_id[port] = (axi_id + 1) % IDS_PER_PORT
        if write:
            data = bytes((port << 4 | index) for index in range(16))
            operation = self.start_write(va + DATA_OFFSET + 16 * port, data, DID, port=port, axi_id=axi_id, prot=0)
        else:
            operation = self.start_read(va + TAG_OFFSET, DID, port=port, axi_id=axi_id, prot=0, length=16)
        return va, port, write, operation

    async def finish(self, pending, legal=None):
        """Wait for every transaction and check each read's data against the frames that may back its page."""
        for va, port, write, operation in pending:
            await operation.wait()
            response = operation.data
            kind = "write" if write else "read"
            self.check(response.resp == 0, f"{kind} of {va:#x} on port {port} answered {response.resp}")
            if write:
                continue
            frames = legal.get(va, {self.frames[va]}) if legal else {self.frames[va]}
            seen = int.from_bytes(response.data[:8], "little")
            wanted = {self.tag_of(frame) for frame in frames}
            self.check(seen in wanted, f"read of {va:#x} on port {port} returned {seen:#x}, expected one of {sorted(map(hex, wanted))}")

    async def run(self, plan, legal=None):
        await self.finish([self.start(va, port, write) for va, port, write in plan], legal)

    async def stream(self, pages, port, step, running):
        # a stride through more pages than a micro-TLB holds, so that every read walks
        while running[0]:
            await self.run([(pages[step % len(pages)], port, False)])
            step += 7

    async def flush_micro_tlbs(self):
        # INVAL_CTX leaves the main TLB alone, so the next access of every page is a main-TLB lookup
        await self.invalidate_and_sync(Command(Opcode.INVAL_CTX, did=DID))

    async def table_reads(self, va, port):
        """Read va alone on port and check its walk reads against the model's range."""
        access = Access(va + TAG_OFFSET, did=DID, port=port)
        (low, high), _ = self.model.expected_reads(access)
        mark = len(self.walker_log)
        await self.run([(va, port, False)])
        await ClockCycles(self.dut.clk_i, 20)
        count = len(self.walker_log) - mark
        self.check(low <= count <= high, f"read of {va:#x} on port {port} made {count} table reads, model allows {low} to {high}")
        return count, (low, high)

    # commands

    async def pin(self, va, expected, write=False):
        await self.pin_and_check(va, DID, expected, write)
        return self.walker_cycle

    async def hammer(self, fillers, pinned, racing_pin=None):
        """Three rounds of misses to fillers on every port, with reads and writes of the pinned pages among them."""
        rng = self.env.rng
        await self.flush_micro_tlbs()
        since = self.walker_cycle
        for round_number in range(3):
            plan = []
            # a filler moves to another port every round, so that it misses in the micro-TLB
            for index, va in enumerate(rng.sample(fillers, min(len(fillers), 12))):
                plan.append((va, (fillers.index(va) + round_number) % PORTS, index % 4 == 3))
            for va in pinned:
                plan.insert(rng.randrange(len(plan) + 1), (va, rng.randrange(PORTS), rng.random() < 0.3))
            pending = [self.start(va, port, write) for va, port, write in plan]
            if racing_pin and round_number == 1:
                await ClockCycles(self.dut.clk_i, rng.randrange(0, 3 * self.memory_latency))
                va, expected = racing_pin
                retired = await self.pin(va, expected)
                if expected == PinStatus.OK:
                    self.pinned_since[va] = retired
            await self.finish(pending)
        walks = len(self.leaf_cycles(set(fillers), since))
        self.logger.info("hammer of %d pages: %d leaf reads of them, pinned %s", len(fillers), walks, [hex(va) for va in pinned])
        self.check(walks > len(fillers), f"{walks} walks for {len(fillers)} pages over three rounds, so the set was never refilled")
        self.check_no_walks()

    def check_no_walks(self):
        for va, since in self.pinned_since.items():
            cycles = self.leaf_cycles({va}, since)
            self.check(not cycles, f"pinned {va:#x} had its leaf read again at walker cycles {cycles[:4]}")


@pyuvm.test()
class HotSetFourPorts(FillSetTest):
    """Four ports miss on twelve pages of one set at a time, with writes and re-reads of evicted pages on other ports."""

    busy = 0.0

    async def body(self):
        await self.prepare()
        groups = [[hot_page(12 * group + index) for index in range(12)] for group in range(4)]
        superpages = [hot_superpage(index) for index in range(4)]
        for va in sum(groups, []):
            self.map(va)
        for va in superpages:
            self.map(va, MIB2)

        windows = []
        for number, group in enumerate(groups):
            plan = []
            for port in range(PORTS):
                mine = group[3 * port : 3 * port + 3]
                plan += [(mine[0], port, False), (mine[1], port, False), (mine[2], port, True)]
                if number:
                    evicted = groups[number - 1][3 * ((port + 1) % PORTS)]
                    plan.append((evicted, port, False))
            if number >= 2:
                plan += [(superpages[2 * (number - 2) + index], index, index % 2 == 1) for index in range(2)]
            since = self.walker_cycle
            await self.run(plan)
            cycles = self.leaf_cycles(set(group), since)
            window = min((cycles[index + WALK_SLOTS - 1] - cycles[index] for index in range(len(cycles) - WALK_SLOTS + 1)), default=None)
            windows.append(window)
            self.logger.info("group %d: %d leaf reads, eight within %s cycles", number, len(cycles), window)
        together = any(window is not None and window <= 2 * WALK_SLOTS for window in windows)
        self.check(together, f"no group had eight walks return together: {windows}")

        # every page again through the main TLB, one page a port at a time
        await self.flush_micro_tlbs()
        everything = sum(groups, []) + superpages
        for start in range(0, len(everything), PORTS):
            chunk = everything[start : start + PORTS]
            await self.run([(va, (start // PORTS + index) % PORTS, False) for index, va in enumerate(chunk)])

        # the same set under writes and reads together, from every port
        await self.run([(va, index % PORTS, index % 3 == 0) for index, va in enumerate(reversed(everything))])


@pyuvm.test()
class PinsInHotSet(FillSetTest):
    """Two pinned pages of one set keep translating without walks while the set is refilled; a third PIN gets LIMIT."""

    busy = 0.1

    async def body(self):
        await self.prepare()
        rng = self.env.rng
        pinned_pages = [hot_page(index) for index in range(6)]
        others = [hot_page(16 + index) for index in range(40)]
        for va in pinned_pages + others:
            self.map(va)

        self.pinned_since[pinned_pages[0]] = await self.pin(pinned_pages[0], PinStatus.OK)
        self.pinned_since[pinned_pages[1]] = await self.pin(pinned_pages[1], PinStatus.OK)
        await self.pin(pinned_pages[2], PinStatus.LIMIT)

        # refills around two pins, with a third PIN among them
        await self.hammer(others[0:12], [pinned_pages[0], pinned_pages[1]])
        await self.hammer(others[12:24], [pinned_pages[0], pinned_pages[1]], racing_pin=(pinned_pages[3], PinStatus.LIMIT))
        await self.hammer(others[24:36], [pinned_pages[0], pinned_pages[1]])

        await self.flush_micro_tlbs()
        for port in range(PORTS):
            for va in pinned_pages[:2]:
                await self.table_reads(va, port)

        # unpin one way by INVAL_VA, which must walk again
        await self.invalidate_and_sync(Command(Opcode.INVAL_VA, vmid=VMID, asid=ASID, asid_valid=True, address=pinned_pages[1]))
        del self.pinned_since[pinned_pages[1]]
        count, _ = await self.table_reads(pinned_pages[1], 2)
        self.check(count > 0, f"unpinned {pinned_pages[1]:#x} made no table read")
        await self.table_reads(pinned_pages[0], 3)

        # the freed way takes a PIN that races with fills of the set
        await self.hammer(others[0:12], [pinned_pages[0]], racing_pin=(pinned_pages[2], PinStatus.OK))
        await self.pin(pinned_pages[4], PinStatus.LIMIT)
        await self.hammer(others[12:24] + others[36:40], [pinned_pages[0], pinned_pages[2]])
        await self.hammer(others[24:36], [pinned_pages[0], pinned_pages[2]])
        await self.flush_micro_tlbs()
        for port in range(PORTS):
            for va in (pinned_pages[0], pinned_pages[2]):
                await self.table_reads(va, port)
        self.check_no_walks()

        # INVAL_ALL removes both pins
        await self.invalidate_and_sync(Command(Opcode.INVAL_ALL))
        self.pinned_since.clear()
        count, _ = await self.table_reads(pinned_pages[0], rng.randrange(PORTS))
        self.check(count > 0, f"{pinned_pages[0]:#x} made no table read after INVAL_ALL removed its pin")
        await self.pin(pinned_pages[3], PinStatus.OK)
        await self.pin(pinned_pages[4], PinStatus.OK)
        await self.pin(pinned_pages[5], PinStatus.LIMIT)


class PinRaces(FillSetTest):
    iterations = 6

    async def body(self):
        await self.prepare()
        rng = self.env.rng
        kept = hot_page(0)
        movers = [hot_page(1), hot_page(2)]
        fillers = [hot_page(8 + index) for index in range(48)]
        for va in [kept] + movers + fillers:
            self.map(va)
        self.pinned_since[kept] = await self.pin(kept, PinStatus.OK)

        for iteration in range(self.iterations):
            mover = movers[iteration % 2]
            await self.flush_micro_tlbs()
            running = [True]
            streams = [
                cocotb.start_soon(self.stream(fillers, port, 13 * port + 5 * lane, running)) for port in range(PORTS) for lane in range(4)
            ]
            await ClockCycles(self.dut.clk_i, rng.randrange(0, 3 * self.memory_latency))
            since = self.walker_cycle
            self.pinned_since[mover] = await self.pin(mover, PinStatus.OK)
            walks = len(self.leaf_cycles(set(fillers), since))
            await ClockCycles(self.dut.clk_i, rng.randrange(0, 3 * self.memory_latency))
            running[0] = False
            for stream in streams:
                await stream
            self.logger.info("PIN of %#x retired with %d walks of the set in its lifetime", mover, walks)
            self.check(walks > 0, f"no fill of the set reached the walker while the PIN of {mover:#x} was open")

            await self.hammer(fillers[:16], [kept, mover])
            await self.flush_micro_tlbs()
            for va in (kept, mover):
                await self.table_reads(va, rng.randrange(PORTS))
            await self.invalidate_and_sync(Command(Opcode.INVAL_VA, vmid=VMID, asid=ASID, asid_valid=True, address=mover))
            del self.pinned_since[mover]
        self.check_no_walks()


@pyuvm.test()
class PinRacesFills(PinRaces):
    """PINs that land at random points of a stream of fills to their set, beside a pinned way that stays."""


class InvalidationRaces(FillSetTest):
    busy = 0.1
    rounds_per_kind = 6

    async def body(self):
        await self.prepare()
        rng = self.env.rng
        kinds = [kind for kind in ("va", "asid", "all") for _ in range(self.rounds_per_kind)]
        rng.shuffle(kinds)
        bystanders = [hot_page(400 + index) for index in range(48)]
        for va in bystanders:
            self.map(va)
        older = []
        for number, kind in enumerate(kinds):
            fresh = [hot_page(8 * number + index) for index in range(8)]
            for va in fresh:
                self.map(va)
            plan = [(va, index % PORTS, False) for index, va in enumerate(fresh)]
            plan += [(va, (index + 1) % PORTS, True) for index, va in enumerate(fresh[:4])]
            plan += [(va, rng.randrange(PORTS), False) for va in rng.sample(older, min(len(older), 4))]
            since = self.walker_cycle
            pending = [self.start(va, port, write) for va, port, write in plan]
            running = [True]
            streams = [
                cocotb.start_soon(self.stream(bystanders, port, 11 * port + 5 * lane, running)) for port in range(PORTS) for lane in range(2)
            ]

            # edit and invalidate around the k-th leaf read of the new pages
            leaf = rng.randrange(1, WALK_SLOTS + 1)
            delay = rng.randrange(0, self.memory_latency + 24)
            for _ in range(3000):
                if len(self.leaf_cycles(set(fresh), since)) >= leaf:
                    break
                await RisingEdge(self.dut.clk_i)
            else:
                self.check(False, f"round {number}: leaf read {leaf} of the new pages never came")
            await ClockCycles(self.dut.clk_i, delay)

            targets = rng.sample(fresh, 2) if kind == "va" else fresh + older
            legal = {va: {self.frames[va]} for va in targets}
            for va in targets:
                legal[va].add(self.map(va))
            if kind == "va":
                for va in targets:
                    self.ring.push(Command(Opcode.INVAL_VA, vmid=VMID, asid=ASID, asid_valid=True, address=va))
            elif kind == "asid":
                self.ring.push(Command(Opcode.INVAL_ASID, vmid=VMID, asid=ASID))
            else:
                self.ring.push(Command(Opcode.INVAL_ALL))
            issued = self.walker_cycle
            await self.sync()
            running[0] = False
            checks = [self.start(va, port) for va in targets if va in fresh for port in range(PORTS)]
            checks += [self.start(va, rng.randrange(PORTS)) for va in targets if va not in fresh]
            checks += [self.start(va, rng.randrange(PORTS), True) for va in targets[:4]]
            self.logger.info(
                "round %d: %s after leaf read %d + %d cycles, SYNC done %d walker cycles later",
                number,
                kind,
                leaf,
                delay,
                self.walker_cycle - issued,
            )
            await self.finish(pending, legal)
            await self.finish(checks)
            for stream in streams:
                await stream
            older = (older + fresh)[-16:]


@pyuvm.test()
class InvalidationRacesHotSet(InvalidationRaces):
    """INVAL_VA, INVAL_ASID and INVAL_ALL with a SYNC land while walks fill the set; after the SYNC only the new frames answer."""


@pyuvm.test()
class InvalidationRacesHotSetFastMemory(InvalidationRaces):
    """The same races with a 4-cycle memory, so that fills of new walks follow the invalidation within a few cycles."""

    memory_latency = 4
