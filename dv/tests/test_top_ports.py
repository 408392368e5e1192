import pyuvm
from env import TopTest
from images import KIB4, MIB2, READ_WRITE
from issue_stage import latency
from perf_support import clear_counters, read_counters, target_line

from lgn_model.formats import Command, Opcode, Reg

DID = 0x0088
PAGE = 0x0600_0000
PORTS = 4
MAIN_TLB_LIMIT = 10
LARGE = 0x4000_0000
SMALL = 0x6000_0000
WALKED_SMALL = 0x7000_0000
WALKED_LARGE = 0x7020_0000
CTRL_NO_PREFETCH = 0x02
PROBE_COUNTERS = ["TLB_LOOKUP", "TLB_HIT", "TLB_SRAM_READ"]


def large_pages(group):
    return [LARGE + (PORTS * group + port) * MIB2 for port in range(PORTS)]


def small_pages(group):
    return [SMALL + (PORTS * group + port) * KIB4 for port in range(PORTS)]


@pyuvm.test()
class FourPortsMissTogether(TopTest):
    """Four ports miss their micro-TLBs in one cycle and hit the main TLB; every port keeps its own order."""

    busy = 0.0
    downstream_busy = 0.0

    async def body(self):
        directory = await self.setup_two_level()
        await self.write_reg(Reg.CTRL, 0x02)
        table = self.stage1_device(directory, DID)
        for index in range(48):
            table.map(PAGE + index * KIB4, self.image.data_page(), KIB4, READ_WRITE)
        for index in range(PORTS):
            await self.read(PAGE + index * KIB4, DID)
        for index in range(PORTS, 48):
            await self.read(PAGE + index * KIB4, DID)

        issued = {port: [] for port in range(PORTS)}
        for port in range(PORTS):
            self.env.upstream[port].monitor.on("ar", issued[port].append)
        operations = [self.start_read(PAGE + port * KIB4 + 0x20, DID, port=port, axi_id=port) for port in range(PORTS)]
        for operation in operations:
            await operation.wait()
        cycles = {transaction.cycle for port in range(PORTS) for transaction in issued[port]}
        latencies = [
            issued[port][0].downstream.valid_cycle - issued[port][0].cycle if issued[port][0].downstream else None
            for port in range(PORTS)
        ]
        passed = all(value is not None and value <= MAIN_TLB_LIMIT for value in latencies)
        measured = ", ".join(str(value) for value in latencies)
        target_line(
            "main-TLB hit latency, four ports, AR, 4 KiB pages", f"{measured} cycles on ports 0 to 3", f"{MAIN_TLB_LIMIT} cycles", passed
        )
        print(f"latency: four ports missing together {latencies} cycles (handshakes in {len(cycles)} cycle(s))")
        self.check(passed, f"latencies {latencies}")

        streams = []
        for port in range(PORTS):
            for burst in range(6):
                address = PAGE + (8 + 4 * port + burst % 4) * KIB4 + 0x100 * burst
                streams.append(self.start_read(address, DID, port=port, axi_id=burst % 2, length=64))
                streams.append(self.start_write(address + 0x800, bytes(range(32)), DID, port=port, axi_id=burst % 3))
        for operation in streams:
            await operation.wait()


class PredictorTest(TopTest):
    """Main-TLB hits on four ports in one cycle, after INVAL_CTX has reloaded the context and its size state.

    The size predictor moves only on a second-probe hit, so the two walks after INVAL_CTX set both sticky bits
    and leave it on 4 KiB, and a main-TLB hit of one more 2 MiB page then moves it to 2 MiB.
    """

    busy = 0.0
    downstream_busy = 0.0

    async def prepare(self, predict_large):
        directory = await self.setup_two_level()
        await self.write_reg(Reg.CTRL, CTRL_NO_PREFETCH)
        table = self.stage1_device(directory, DID)
        warm = [page for group in range(3) for page in large_pages(group)]
        for page in warm:
            table.map(page, self.image.data_page(MIB2), MIB2, READ_WRITE)
        for page in small_pages(0):
            table.map(page, self.image.data_page(), KIB4, READ_WRITE)
        table.map(WALKED_SMALL, self.image.data_page(), KIB4, READ_WRITE)
        table.map(WALKED_LARGE, self.image.data_page(MIB2), MIB2, READ_WRITE)

        # main-TLB entries
        for page in warm + small_pages(0):
            await self.read(page, DID)

        # micro-TLBs and context entry cleared, main TLB kept
        await self.invalidate_and_sync(Command(Opcode.INVAL_CTX, did=DID))

        # both sizes filled since the context was loaded
        await self.read(WALKED_SMALL, DID)
        await self.read(WALKED_LARGE, DID)

        if predict_large:
            issued = []
            self.env.upstream[0].monitor.on("ar", issued.append)
            await clear_counters(self, PROBE_COUNTERS)
            await self.read(large_pages(2)[0], DID)
            counters = await read_counters(self, PROBE_COUNTERS)
            expected = {"TLB_LOOKUP": 1, "TLB_HIT": 1, "TLB_SRAM_READ": 2}
            self.check(counters == expected, f"hit that moves the predictor gave counters {counters}, expected {expected}")

            alone = latency(issued[-1]) if issued and issued[-1].downstream else None
            passed = alone is not None and alone <= MAIN_TLB_LIMIT
            target_line("main-TLB hit latency, one port, AR, 2 MiB page, second probe", f"{alone} cycles", f"{MAIN_TLB_LIMIT} cycles", passed)
            self.check(passed, f"second-probe hit alone took {alone} cycles")

    async def four_ports(self, channel, pages, second_probe, name):
        """Handshakes of every port in one cycle, each on its own page, with the predictor on the other size or not."""
        issued = {port: [] for port in range(PORTS)}
        for port in range(PORTS):
            self.env.upstream[port].monitor.on(channel, issued[port].append)
        await clear_counters(self, PROBE_COUNTERS)

        if channel == "ar":
            operations = [self.start_read(page + 0x20, DID, port=port, axi_id=port) for port, page in enumerate(pages)]
        else:
            operations = [
                self.start_write(page + 0x40, bytes(range(16)), DID, port=port, axi_id=port) for port, page in enumerate(pages)
            ]
        for operation in operations:
            await operation.wait()
        counters = await read_counters(self, PROBE_COUNTERS)

        first = [issued[port][0] for port in range(PORTS)]
        cycles = sorted({transaction.cycle for transaction in first})
        latencies = [latency(transaction) if transaction.downstream else None for transaction in first]
        passed = all(value is not None and value <= MAIN_TLB_LIMIT for value in latencies)
        measured = ", ".join(str(value) for value in latencies)
        target_line(f"main-TLB hit latency, {name}", f"{measured} cycles on ports 0 to 3", f"{MAIN_TLB_LIMIT} cycles", passed)
        print(f"latency: {name}, handshakes in cycles {cycles}, counters {counters}")

        # the second-probe hit of the first request can move the predictor before a later request reads it
        reads = counters["TLB_SRAM_READ"]
        allowed = range(PORTS + 1, 2 * PORTS + 1) if second_probe else range(PORTS, PORTS + 1)
        self.check(len(cycles) == 1, f"{name}: handshakes in cycles {cycles}, not in one cycle")
        self.check(counters["TLB_LOOKUP"] == PORTS and counters["TLB_HIT"] == PORTS, f"{name}: counters {counters}, not four main-TLB hits")
        self.check(reads in allowed, f"{name}: {reads} SRAM reads, not {allowed.start} to {allowed.stop - 1}")
        self.check(passed, f"{name}: latencies {latencies}, limit {MAIN_TLB_LIMIT}")


@pyuvm.test()
class LargePagesPredictedReads(PredictorTest):
    """Four 2 MiB main-TLB hits on AR with the predictor on 2 MiB, one probe each."""

    async def body(self):
        await self.prepare(predict_large=True)
        await self.four_ports("ar", large_pages(1), False, "four ports, AR, 2 MiB pages, predictor on 2 MiB")


@pyuvm.test()
class LargePagesPredictedWrites(PredictorTest):
    """Four 2 MiB main-TLB hits on AW with the predictor on 2 MiB, one probe each."""

    async def body(self):
        await self.prepare(predict_large=True)
        await self.four_ports("aw", large_pages(1), False, "four ports, AW, 2 MiB pages, predictor on 2 MiB")
