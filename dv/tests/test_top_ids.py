from collections import Counter

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, Combine
from env import PORTS, TopTest
from images import KIB4, READ, READ_WRITE

from lgn_model.formats import Command, DeviceContext, Mode, Opcode

DID = 0x00A4
VMID = 21
ASID = 5
PAGE = 0x0500_0000
PAGES = 40
BURSTS_PER_ID = 2
SLVERR = 2


@pyuvm.test()
class EveryIdRandomTraffic(TopTest):
    """Bursts of same-ID reads and writes on every ID of every port, over hits, misses and faulting pages."""

    budget = 400_000
    memory_latency = 60

    async def body(self):
        rng = self.env.rng
        id_count = 1 << len(self.dut.s0_axi_arid)
        directory = await self.setup_two_level(fq_log2=9)
        table = self.stage1_device(directory, DID, vmid=VMID, asid=ASID)
        directory.set_context(DID + 1, DeviceContext(mode=Mode.BYPASS))
        self.bypass_page = self.image.data_page()
        kinds = ["rw", "rw", "rw", "ro", "none"] * (PAGES // 5)
        rng.shuffle(kinds)
        self.pages = {kind: [] for kind in ("rw", "ro", "none")}
        for index, kind in enumerate(kinds):
            self.pages[kind].append(PAGE + index * KIB4)
            if kind != "none":
                table.map(PAGE + index * KIB4, self.image.data_page(), KIB4, READ_WRITE if kind == "rw" else READ)

        self.seen = Counter()
        self.most_outstanding = Counter()
        for agent in self.env.upstream:
            agent.monitor.on("ar", self.accepted)
            agent.monitor.on("aw", self.accepted)
        traffic = [cocotb.start_soon(self.port_traffic(port, id_count)) for port in range(PORTS)]

        # drop every cached translation once in mid-traffic, so that warm pages miss again
        await ClockCycles(self.dut.clk_i, 3000)
        await self.invalidate_and_sync(Command(Opcode.INVAL_VMID, vmid=VMID))
        await Combine(*traffic)

        # every ID of every port must have seen reads, writes and local errors
        for port in range(PORTS):
            for axi_id in range(id_count):
                for kind in ("read", "write", "error"):
                    count = self.seen[(port, axi_id, kind)]
                    self.check(count > 0, f"port {port} ID {axi_id}: no {kind} completed, so the ID was not exercised")
                most = self.most_outstanding[(port, axi_id)]
                self.check(most >= 2, f"port {port} ID {axi_id}: at most {most} reads or writes outstanding at once")
        self.logger.info(
            "every-ID traffic: %d to %d reads or writes of one ID outstanding at once, over every ID and port",
            min(self.most_outstanding.values()),
            max(self.most_outstanding.values()),
        )
        self.logger.info(
            "every-ID traffic: %d reads, %d writes, %d local errors on %d IDs of %d ports",
            sum(count for key, count in self.seen.items() if key[2] == "read"),
            sum(count for key, count in self.seen.items() if key[2] == "write"),
            sum(count for key, count in self.seen.items() if key[2] == "error"),
            id_count,
            PORTS,
        )

    async def port_traffic(self, port, id_count):
        rng = self.env.rng
        bursts = [axi_id for axi_id in range(id_count) for _ in range(BURSTS_PER_ID)]
        rng.shuffle(bursts)
        pending = []
        first_burst = set()
        for axi_id in bursts:
            # the first burst of an ID holds a read, a write and a faulting access among its random ones
            plan = [None] * rng.randrange(4, 7)
            if axi_id not in first_burst:
                first_burst.add(axi_id)
                plan = ["read", "write", "fault"] + plan[3:]
            rng.shuffle(plan)
            for kind in plan:
                pending.append(self.start(port, axi_id, kind))
            while len(pending) > 40:
                await self.finish(pending.pop(0))
            await ClockCycles(self.dut.clk_i, rng.randrange(0, 12))
        for operation in pending:
            await self.finish(operation)

    def start(self, port, axi_id, kind=None):
        rng = self.env.rng
        write = kind == "write" or (kind is None and rng.random() < 0.45)
        offset = 16 * rng.randrange(250)
        if kind == "fault":
            write = rng.random() < 0.5
            did, address = DID, rng.choice(self.pages["none"] + (self.pages["ro"] if write else [])) + offset
        elif kind is None and rng.random() < 0.1:
            did, address = DID + 1, self.bypass_page + 16 * rng.randrange(256)
        elif rng.random() < 0.15:
            did, address = DID, rng.choice(self.pages["ro"] + self.pages["none"]) + offset
        else:
            did, address = DID, rng.choice(self.pages["rw"]) + offset
        if write:
            data = bytes(rng.randrange(256) for _ in range(16 * rng.choice((1, 1, 2))))
            event = self.start_write(address, data, did, port=port, axi_id=axi_id)
        else:
            event = self.start_read(address, did, port=port, axi_id=axi_id, length=16 * rng.choice((1, 1, 2, 4)))
        return port, axi_id, write, event

    def accepted(self, transaction):
        monitor = self.env.upstream[transaction.port].monitor
        key = (transaction.port, transaction.axi_id)
        queues = monitor.writes if transaction.write else monitor.reads
        outstanding = len(queues[transaction.axi_id])
        self.most_outstanding[key] = max(self.most_outstanding[key], outstanding)

    async def finish(self, operation):
        port, axi_id, write, event = operation
        await event.wait()
        self.seen[(port, axi_id, "write" if write else "read")] += 1
        if event.data.resp == SLVERR:
            self.seen[(port, axi_id, "error")] += 1
