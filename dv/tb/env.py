import os
import random
import re
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, with_timeout
from cocotbext.apb import ApbBus, ApbMaster
from cocotbext.axi import AxiBus, AxiMaster
from pyuvm import uvm_component, uvm_env, uvm_test

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "model"))

from axi_memory import DownstreamRam, WalkerMemory, pause_generator  # noqa: E402
from images import Image  # noqa: E402
from monitors import AxiPortMonitor, PageChannelMonitor, Sampler, WalkerResponseMonitor  # noqa: E402
from page_req import REQUEST_FIELDS, PageRequestPort  # noqa: E402
from scoreboard import PAGE_QUEUE_ID, Scoreboard  # noqa: E402

from lgn_model import IommuModel  # noqa: E402
from lgn_model.formats import Command, DeviceContext, Mode, Opcode, Reg  # noqa: E402

CLOCK_PS = 2600
# A test starts its clock and reset together, so the first reset edge may not reset the block yet and the
# second still samples the cycle before, as the reset tests allow. The agents' reset checks count from the third.
RESET_LAG = re.compile(r"cycle [12] port \d: .* in reset$")
PORTS = 4
MSI_BASE = 0x0F00_0000


class UpstreamAgent(uvm_component):
    def __init__(self, name, parent, port):
        super().__init__(name, parent)
        self.port = port

    def build_phase(self):
        env = self.parent
        dut = env.dut
        prefix = f"s{self.port}_axi"
        self.master = None
        if self.port not in env.manual_ports:
            self.master = AxiMaster(AxiBus.from_prefix(dut, prefix), dut.clk_i, dut.rst_ni, reset_active_level=False)
            interfaces = (self.master.write_if, self.master.read_if)
            for channel in (
                interfaces[0].aw_channel,
                interfaces[0].w_channel,
                interfaces[0].b_channel,
                interfaces[1].ar_channel,
                interfaces[1].r_channel,
            ):
                channel.set_pause_generator(pause_generator(random.Random(env.rng.random()), env.busy))
        self.monitor = AxiPortMonitor(dut, prefix, self.port, env.sampler, True, env.errors)


class DownstreamAgent(uvm_component):
    def __init__(self, name, parent, port):
        super().__init__(name, parent)
        self.port = port

    def build_phase(self):
        env = self.parent
        dut = env.dut
        prefix = f"m{self.port}_axi"
        self.ram = DownstreamRam(
            dut, prefix, dut.clk_i, dut.rst_ni, env.model.memory, env.memory_latency, env.rng, env.downstream_busy
        )
        self.monitor = AxiPortMonitor(dut, prefix, self.port, env.sampler, False, env.errors)


class WalkerAgent(uvm_component):
    def build_phase(self):
        env = self.parent
        dut = env.dut
        self.memory = WalkerMemory(dut, "mw_axi", dut.clk_i, dut.rst_ni, env.model.memory, env.rng, env.memory_latency, env.busy)


class RegisterAgent(uvm_component):
    def build_phase(self):
        dut = self.parent.dut
        self.master = ApbMaster(ApbBus.from_prefix(dut, "apb"), dut.clk_i)


class TopEnv(uvm_env):
    def build_phase(self):
        test = self.parent
        self.dut = cocotb.top
        seed = int(os.environ.get("TEST_SEED", "1"))
        self.rng = random.Random(seed * 7919 + sum(map(ord, test.get_type_name())))
        self.busy = test.busy
        self.downstream_busy = test.downstream_busy
        self.memory_latency = test.memory_latency
        self.manual_ports = test.manual_ports
        self.errors = []
        self.model = IommuModel()
        self.image = Image(self.model)
        self.sampler = Sampler(self.dut.clk_i, self.dut.rst_ni)
        self.scoreboard = Scoreboard(self.model, self.errors, self.logger)
        self.scoreboard.cycle = lambda: self.sampler.cycle
        self.upstream = [UpstreamAgent(f"upstream{port}", self, port) for port in range(PORTS)]
        self.downstream = [DownstreamAgent(f"downstream{port}", self, port) for port in range(PORTS)]
        self.walker_agent = WalkerAgent("walker", self)
        self.registers = RegisterAgent("registers", self)
        self.page_channels = hasattr(self.dut, "s0_prq_valid")
        self.page_ports = []
        self.page_monitors = []
        if self.page_channels:
            for port in range(PORTS):
                for name in REQUEST_FIELDS:
                    getattr(self.dut, f"s{port}_prq_{name}").value = 0
                self.page_ports.append(PageRequestPort(self.dut, port, self.dut.clk_i, self.sampler, seed=self.rng.randrange(1 << 30)))
                self.page_monitors.append(PageChannelMonitor(self.dut, port, self.sampler))

    def connect_phase(self):
        board = self.scoreboard
        for agent in self.upstream:
            agent.monitor.on("ar", board.upstream_address)
            agent.monitor.on("aw", board.upstream_address)
            agent.monitor.on("r_done", board.upstream_read_done)
            agent.monitor.on("b_done", board.upstream_write_done)
        for agent in self.downstream:
            agent.monitor.on("ar", board.downstream_address)
            agent.monitor.on("aw", board.downstream_address)
            agent.monitor.on("r_done", board.downstream_done)
            agent.monitor.on("b_done", board.downstream_done)
        self.walker = self.walker_agent.memory
        self.walker.read_listeners.append(board.walker_read)
        self.walker.write_listeners.append(board.walker_write)
        for monitor in self.page_monitors:
            monitor.on("request", board.page_request)
            monitor.on("response", board.page_response)
        if self.page_channels:
            WalkerResponseMonitor(self.dut, "mw_axi", PAGE_QUEUE_ID, self.sampler, board.page_queue_response)

    def start(self):
        cocotb.start_soon(self.sampler.run())


class TopTest(uvm_test):
    """Base of the top-level tests: clock, reset, register and queue helpers, checks at the end."""

    budget = 200_000
    busy = 0.2
    downstream_busy = 0.2
    memory_latency = 150
    manual_ports = frozenset()
    expect_records = True

    def build_phase(self):
        self.env = TopEnv("env", self)

    @property
    def dut(self):
        return self.env.dut

    @property
    def model(self):
        return self.env.model

    @property
    def image(self):
        return self.env.image

    @property
    def scoreboard(self):
        return self.env.scoreboard

    @property
    def cycle(self):
        return self.env.sampler.cycle

    async def run_phase(self):
        self.raise_objection()
        dut = self.dut
        dut.rst_ni.value = 0
        dut.qreqn_i.value = 1
        for port in self.manual_ports:
            self.idle_port(port)
        self.clock = Clock(dut.clk_i, CLOCK_PS, unit="ps")
        self.clock.start()
        self.env.start()
        await ClockCycles(dut.clk_i, 4)
        dut.rst_ni.value = 1
        await RisingEdge(dut.clk_i)
        try:
            await with_timeout(self.body(), self.budget * CLOCK_PS, "ps")
        except BaseException:
            self.log_errors()
            self.logger.error("scoreboard: %d transactions waiting upstream", self.outstanding())
            raise
        await self.drain()
        for _ in range(2000):
            if not self.scoreboard.missing_records():
                break
            await RisingEdge(self.dut.clk_i)
        if self.env.page_channels:
            self.scoreboard.final_page_check()
            for agent in self.env.page_ports:
                self.env.errors.extend(error for error in agent.errors if not RESET_LAG.match(error))
        self.scoreboard.final_check(self.expect_records)
        board = self.scoreboard
        self.logger.info(
            "checked: %d reads, %d writes upstream, %d fault records, %d SYNC MSIs, %d A/D updates, %d walker reads",
            board.completed["read"],
            board.completed["write"],
            len(board.records),
            len(board.msi_seen),
            len(board.updates),
            board.walker_reads,
        )
        self.env.errors.extend(self.env.walker.errors)
        self.log_errors()
        assert not self.env.errors, f"{len(self.env.errors)} checks failed, first: {self.env.errors[0]}"
        self.drop_objection()

    async def body(self):
        raise NotImplementedError

    def log_errors(self):
        errors = self.env.errors + self.env.walker.errors
        shown = errors if len(errors) <= 30 else errors[:20] + ["..."] + errors[-9:]
        for line in shown:
            self.logger.error(line)

    def idle_port(self, port):
        for name in ("awvalid", "wvalid", "arvalid"):
            getattr(self.dut, f"s{port}_axi_{name}").value = 0
        for name in ("bready", "rready"):
            getattr(self.dut, f"s{port}_axi_{name}").value = 1

    def outstanding(self):
        return sum(agent.monitor.outstanding() for agent in self.env.upstream)

    async def drain(self, limit=20_000):
        for _ in range(limit):
            if not any(agent.monitor.outstanding() for agent in self.env.upstream):
                return
            await RisingEdge(self.dut.clk_i)

    # registers

    async def write_reg(self, offset, value, strobe=0xF):
        if offset == Reg.CQ_TAIL and strobe == 0xF:
            self.scoreboard.command_tail(self.model.registers[Reg.CQ_TAIL], value & 0xFFF, self.model.cq_entries)
        slverr = self.model.write_register(offset, value, strobe)
        self.logger.debug("APB write %#05x = %#010x strobe %#x, PSLVERR expected %d", offset, value, strobe, slverr)
        await self.env.registers.master.write(offset, value, strb=strobe, error_expected=slverr)

    async def read_reg(self, offset, expected=None):
        _, slverr = self.model.read_register(offset)
        self.logger.debug("APB read %#05x, PSLVERR expected %d", offset, slverr)
        data = await self.env.registers.master.read(offset, error_expected=slverr)
        value = int.from_bytes(data, "little")
        if slverr and value != 0:
            self.env.errors.append(f"register {offset:#x}: PSLVERR read returned {value:#x}, not 0")
        if expected is not None and value != expected:
            self.env.errors.append(f"register {offset:#x} reads {value:#x}, expected {expected:#x}")
        return value

    async def setup_two_level(self, cq_log2=6, fq_log2=4, fq_enable=True):
        directory = self.image.make_directory()
        self.ring = self.image.command_queue(cq_log2)
        self.fault_queue = self.image.fault_queue(fq_log2)
        await self.write_reg(Reg.DDT_BASE_LO, directory.base & 0xFFFF_FFFF)
        await self.write_reg(Reg.DDT_BASE_HI, directory.base >> 32)
        await self.write_reg(Reg.CQ_BASE_LO, self.ring.base & 0xFFFF_FFFF)
        await self.write_reg(Reg.CQ_SIZE, cq_log2)
        await self.write_reg(Reg.FQ_BASE_LO, self.fault_queue & 0xFFFF_FFFF)
        await self.write_reg(Reg.FQ_SIZE, fq_log2)
        await self.write_reg(Reg.CQ_CTRL, 1)
        if fq_enable:
            await self.write_reg(Reg.FQ_CTRL, 1)
        await self.write_reg(Reg.CTRL, 0x12)
        return directory

    # commands

    async def submit(self, *commands):
        for command in commands:
            self.ring.push(command)
        await self.write_reg(Reg.CQ_TAIL, self.ring.tail)

    async def pin_and_check(self, va, did, expected, write=False):
        """Issue a PIN, wait until it retires, and check PIN_STATUS against the model and the test."""
        await self.submit(Command(Opcode.PIN, did=did, address=va & ~0xFFF, write=write))
        predicted = self.model.pin_status
        self.check(predicted == expected, f"model gives PIN_STATUS {predicted} for {va:#x}, test expects {expected}")
        for _ in range(400):
            if await self.read_reg(Reg.CQ_HEAD) == self.ring.tail:
                break
            await ClockCycles(self.dut.clk_i, 5)
        else:
            self.check(False, f"PIN of {va:#x} never retired")
        status = await self.read_reg(Reg.CQ_STATUS)
        self.check(status & 0x2 == 0, f"CQ_STATUS {status:#x} after PIN of {va:#x} has ERR set")
        self.check(status >> 8 & 0x3 == predicted,
                   f"PIN of {va:#x} (WRITE={int(write)}): PIN_STATUS {status >> 8 & 3}, model gives {predicted}")

    async def sync(self, irq=False, timeout=20_000):
        """Issue a SYNC with an MSI and wait until the MSI is seen."""
        count = len(self.scoreboard.msi_seen)
        data = 0x5900_0000 | (len(self.model.syncs) & 0xFFFF)
        await self.submit(Command(Opcode.SYNC, msi=True, irq=irq, msi_data=data, msi_address=MSI_BASE + 4 * (count % 128)))
        for _ in range(timeout):
            if len(self.scoreboard.msi_seen) > count:
                return self.cycle
            await RisingEdge(self.dut.clk_i)
        self.env.errors.append(f"SYNC {data:#x} never completed")
        raise AssertionError(f"SYNC {data:#x} never completed")

    async def invalidate_and_sync(self, *commands):
        await self.submit(*commands)
        return await self.sync()

    # upstream traffic

    def master(self, port=0):
        return self.env.upstream[port].master

    async def read(self, address, did, pid=0, port=0, axi_id=0, length=16, prot=0b001):
        return await self.master(port).read(address, length, arid=axi_id, prot=prot, user=(pid << 16) | did)

    def start_read(self, address, did, pid=0, port=0, axi_id=0, length=16, prot=0b001):
        return self.master(port).init_read(address, length, arid=axi_id, prot=prot, user=(pid << 16) | did)

    async def write(self, address, data, did, pid=0, port=0, axi_id=0, prot=0b001):
        return await self.master(port).write(address, data, awid=axi_id, prot=prot, user=(pid << 16) | did)

    def start_write(self, address, data, did, pid=0, port=0, axi_id=0, prot=0b001):
        return self.master(port).init_write(address, data, awid=axi_id, prot=prot, user=(pid << 16) | did)

    async def wait_records(self, count, timeout=10_000):
        for _ in range(timeout):
            if len(self.scoreboard.records) >= count:
                return self.scoreboard.records
            await RisingEdge(self.dut.clk_i)
        seen = ", ".join(f"{record.cause:#x}@{record.iova:#x}/{record.did:#x}" for _, record in self.scoreboard.records)
        raise AssertionError(f"{len(self.scoreboard.records)} fault records written, expected {count}: {seen}")

    def stage1_device(self, directory, did, vmid=1, asid=1, fmt="sv39", **options):
        table = self.image.stage1(fmt)
        directory.set_context(
            did, DeviceContext(mode=Mode.S1, s1_sv48=fmt == "sv48", vmid=vmid, asid=asid, s1_root_ppn=table.root_ppn, **options)
        )
        return table

    async def reset(self, cycles=4):
        self.dut.rst_ni.value = 0
        await ClockCycles(self.dut.clk_i, cycles)
        self.model.reset()
        self.scoreboard.reset()
        for agent in self.env.page_ports:
            agent.idle()
        self.dut.rst_ni.value = 1
        await RisingEdge(self.dut.clk_i)

    def check(self, condition, text):
        if not condition:
            self.env.errors.append(f"cycle {self.cycle}: {text}")
