import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge
from env import TopTest
from images import KIB4, READ_WRITE
from perf_support import UTLB_HIT, XLATE, open_write_buffers, quiet_axi_logs

from lgn_model.formats import DeviceContext, Mode, Reg

DID = 0x0E20
FAULT_DID = 0x0E21
READ_PAGES = [0x0050_0000 + index * KIB4 for index in range(4)]
WRITE_PAGES = [0x0058_0000 + index * KIB4 for index in range(2)]
UNMAPPED = 0x4000_0000
STREAM_CYCLES = 1300
BOTH_EVERY_CYCLE = 1000
FAULT_EVERY = 160
AR_FIELDS = {"len": 0, "size": 4, "burst": 1, "lock": 0, "cache": 2, "prot": 1, "qos": 0, "region": 0}


class FullRate(TopTest):
    """AR and AW accepted in every cycle of a long run; XLATE and UTLB_HIT must count every event."""

    busy = 0.0
    downstream_busy = 0.0
    memory_latency = 6
    ports = (0,)

    async def body(self):
        quiet_axi_logs(self.dut)
        open_write_buffers(self.env)
        directory = await self.setup_two_level()
        await self.write_reg(Reg.CTRL, 0x02)
        table = self.stage1_device(directory, DID, vmid=61, asid=1)
        for page in READ_PAGES + WRITE_PAGES:
            table.map(page, self.image.data_page(), KIB4, READ_WRITE)
        directory.set_context(
            FAULT_DID, DeviceContext(mode=Mode.S1, vmid=62, asid=1, suppress=True, s1_root_ppn=table.root_ppn)
        )

        self.predicted_hits = []
        for port in self.ports:
            monitor = self.env.upstream[port].monitor
            monitor.on("ar", self.handshake)
            monitor.on("aw", self.handshake)
            monitor.on("r_done", self.completed)
            monitor.on("b_done", self.completed)
            self.drive_idle(port)

        # warm the filters and the micro-TLBs, then count from zero
        await self.streams([(0, page, DID) for page in READ_PAGES], [page for page in WRITE_PAGES])
        await self.wait_idle()
        for offset in XLATE + UTLB_HIT:
            await self.write_reg(offset, 0)

        reads, writes = [], []
        faults = 0
        for index in range(STREAM_CYCLES):
            if index % FAULT_EVERY == FAULT_EVERY // 2:
                reads.append((1, UNMAPPED + faults * KIB4, FAULT_DID))
                faults += 1
            else:
                reads.append((0, READ_PAGES[index // 16 % len(READ_PAGES)] + 16 * (index % 256), DID))
            writes.append(WRITE_PAGES[index // 32 % len(WRITE_PAGES)] + 16 * (index % 256))
        self.predicted_hits.clear()
        runs = await self.streams(reads, writes)
        await self.wait_idle()
        for port, both in zip(self.ports, runs):
            self.check(
                both >= BOTH_EVERY_CYCLE,
                f"port {port}: AR and AW were accepted together in {both} consecutive cycles, fewer than {BOTH_EVERY_CYCLE}",
            )
        hits = sum(self.predicted_hits)
        self.check(0 < hits < len(self.predicted_hits), f"{hits} hits predicted of {len(self.predicted_hits)}, so hits and misses are not both covered")

        for offset in XLATE + UTLB_HIT:
            value = await self.read_reg(offset)
            expected = self.model.predicted_counter(offset)
            self.check(value == expected, f"counter {offset:#x} reads {value}, the model counts {expected}")
        print(
            f"counters: {len(reads)} reads and {len(writes)} writes on each of ports {list(self.ports)}, accepted together in "
            f"{runs} consecutive cycles, {hits} micro-TLB hits predicted"
        )

    def handshake(self, transaction):
        access = self.scoreboard.access_of(transaction)
        self.predicted_hits.append(self.model.port_handshake(transaction.port, transaction.write, access))

    def completed(self, transaction):
        if transaction.downstream is not None and transaction.response == 0:
            self.model.port_counters.used(transaction.port, transaction.write, self.scoreboard.access_of(transaction))

    def drive_idle(self, port):
        signal = self.signals(port)
        for name in ("arvalid", "awvalid", "wvalid"):
            signal(name).value = 0
        for name in ("rready", "bready"):
            signal(name).value = 1
        for channel in ("ar", "aw"):
            for name, value in AR_FIELDS.items():
                signal(channel + name).value = value
        signal("wstrb").value = 0xFFFF
        signal("wlast").value = 1

    def signals(self, port):
        return lambda name: getattr(self.dut, f"s{port}_axi_{name}")

    async def streams(self, reads, writes):
        tasks = [cocotb.start_soon(self.stream(port, reads, writes)) for port in self.ports]
        return [await task for task in tasks]

    async def stream(self, port, reads, writes):
        """Hold AR, AW and W valid until every address is taken; return the longest run of cycles that took both."""
        signal = self.signals(port)

        def present_read(read):
            axi_id, address, did = read
            signal("arid").value = axi_id
            signal("araddr").value = address
            signal("aruser").value = did
            signal("arvalid").value = 1

        def present_write(address):
            signal("awid").value = 2
            signal("awaddr").value = address
            signal("awuser").value = DID
            signal("awvalid").value = 1

        ar_next = aw_next = w_sent = 0
        run = best = 0
        if reads:
            present_read(reads[0])
        if writes:
            present_write(writes[0])
        signal("wdata").value = 0x5A5A_0000
        signal("wvalid").value = int(bool(writes))
        for _ in range(20 * (len(reads) + len(writes)) + 1000):
            if ar_next >= len(reads) and aw_next >= len(writes) and w_sent >= len(writes):
                break
            await RisingEdge(self.dut.clk_i)
            took_ar = int(signal("arvalid").value) and int(signal("arready").value)
            took_aw = int(signal("awvalid").value) and int(signal("awready").value)
            took_w = int(signal("wvalid").value) and int(signal("wready").value)
            run = run + 1 if took_ar and took_aw else 0
            best = max(best, run)
            if took_ar:
                ar_next += 1
                if ar_next < len(reads):
                    present_read(reads[ar_next])
                else:
                    signal("arvalid").value = 0
            if took_aw:
                aw_next += 1
                if aw_next < len(writes):
                    present_write(writes[aw_next])
                else:
                    signal("awvalid").value = 0
            if took_w:
                w_sent += 1
                signal("wdata").value = 0x5A5A_0000 + w_sent
                if w_sent >= len(writes):
                    signal("wvalid").value = 0
        self.check(ar_next == len(reads) and aw_next == len(writes), f"port {port}: stream stopped at read {ar_next} and write {aw_next}")
        return best

    async def wait_idle(self):
        for _ in range(20_000):
            if not self.outstanding():
                break
            await RisingEdge(self.dut.clk_i)
        await ClockCycles(self.dut.clk_i, 100)


@pyuvm.test()
class CountersUnderFullRate(FullRate):
    ports = (0,)
    manual_ports = frozenset(ports)


@pyuvm.test()
class CountersUnderFullRateTwoPorts(FullRate):
    ports = (1, 3)
    manual_ports = frozenset(ports)
