import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge
from env import TopTest
from images import KIB4, READ_WRITE, page_tag

from lgn_model.formats import (
    PTE_U,
    PTE_V,
    Access,
    Cause,
    Command,
    DeviceContext,
    Irq,
    Mode,
    Opcode,
    PageRequest,
    PageResponse,
    Reg,
    ResponseCode,
    make_ddt_entry,
    make_pte,
)
from lgn_model.page_requests import PRQ_AUTO, PRQ_RECORD

S1_DID = 0x0A10
NESTED_DID = 0x0A11
VA = 0x0060_0000
GUEST_DATA = 0x0300_0000
OKAY = 0
SLVERR = 2
PAGE_QUEUE_REGISTERS = (
    Reg.PQ_BASE_LO,
    Reg.PQ_BASE_HI,
    Reg.PQ_SIZE,
    Reg.PQ_HEAD,
    Reg.PQ_TAIL,
    Reg.PQ_CTRL,
    Reg.PQ_STATUS,
    Reg.PQ_MSI_ADDR_LO,
    Reg.PQ_MSI_ADDR_HI,
    Reg.PQ_MSI_DATA,
)


class PageRequestTest(TopTest):
    memory_latency = 40
    pq_log2 = 4

    async def setup_pages(self, enable=True):
        directory = await self.setup_two_level(fq_log2=4)
        await self.write_reg(Reg.CTRL, 0x02)
        self.page_ring = self.image.fault_queue(self.pq_log2)
        await self.write_reg(Reg.PQ_BASE_LO, self.page_ring & 0xFFFF_FFFF)
        await self.write_reg(Reg.PQ_BASE_HI, self.page_ring >> 32)
        await self.write_reg(Reg.PQ_SIZE, self.pq_log2)
        if enable:
            await self.write_reg(Reg.PQ_CTRL, 1)
        self.hints = []
        for agent in self.env.upstream:
            agent.monitor.on("r_done", self.note_hint)
            agent.monitor.on("b_done", self.note_hint)
        return directory

    def note_hint(self, transaction):
        self.hints.append((transaction.port, transaction.address, transaction.write, list(transaction.users)))

    def hint_of(self, port, address, write):
        for seen_port, seen_address, seen_write, users in reversed(self.hints):
            if (seen_port, seen_address, seen_write) == (port, address, write):
                return users
        return None

    def page_port(self, port):
        return self.env.page_ports[port]

    async def send(self, port, request):
        return await self.page_port(port).send(
            request.did,
            request.pid,
            request.pid_valid,
            request.read,
            request.write,
            request.exec,
            request.priv,
            request.page,
            request.group,
            request.last,
        )

    async def wait_page_records(self, count, timeout=5_000):
        for _ in range(timeout):
            if len(self.model.page_requests.records) >= count:
                return self.model.page_requests.records
            await RisingEdge(self.dut.clk_i)
        raise AssertionError(f"{len(self.model.page_requests.records)} page-request records acknowledged, expected {count}")

    async def wait_page_responses(self, port, count, timeout=5_000):
        if not await self.page_port(port).wait_responses(count, timeout):
            raise AssertionError(f"port {port}: {len(self.page_port(port).responses)} page responses, expected {count}")
        return self.page_port(port).responses

    def response_of(self, entry):
        return PageResponse(entry["did"], entry["pid"], bool(entry["pid_valid"]), entry["group"], entry["code"])

    async def quiet(self, cycles=300):
        await ClockCycles(self.dut.clk_i, cycles)
        self.scoreboard.settle_page_requests()

    async def check_counters(self):
        for offset in (PRQ_RECORD, PRQ_AUTO):
            await self.read_reg(offset, expected=self.model.predicted_counter(offset))

    async def check_page_registers(self):
        for reg in (Reg.PQ_TAIL, Reg.PQ_STATUS, Reg.IRQ_STATUS, Reg.CQ_STATUS):
            await self.read_reg(reg, expected=self.model.read_register(reg)[0])
        self.check(int(self.dut.irq_o.value) == int(self.model.irq_line), f"irq_o is {self.dut.irq_o.value}, the model gives {int(self.model.irq_line)}")

    def ring_words(self, slot):
        return self.model.memory.read_words(self.page_ring + 32 * slot, 4)

    async def prgr(self, port, request, code=ResponseCode.SUCCESS):
        await self.submit(
            Command(Opcode.PRGR, port=port, did=request.did, pid=request.pid, pid_valid=request.pid_valid, group=request.group, code=code)
        )


@pyuvm.test()
class DemandPaging(PageRequestTest):
    """A fault of a PRE context ends with the hint, the device asks for the page, and the retry after PRGR translates."""

    async def body(self):
        directory = await self.setup_pages()
        await self.write_reg(Reg.IRQ_ENABLE, Irq.PRQ)
        stage1 = self.stage1_device(directory, S1_DID, vmid=21, asid=4, pre=True)
        stalling = self.stage1_device(directory, S1_DID + 2, vmid=23, asid=4, pre=True, stall=True)
        stage2 = self.image.stage2("sv39x4")
        space, gpa_tables = self.image.guest_space(stage2, (0x0100_0000, 0x0104_0000))
        guest = self.image.stage1("sv39", space, gpa_tables)
        directory.set_context(
            NESTED_DID,
            DeviceContext(mode=Mode.NESTED, vmid=22, asid=5, s1_root_ppn=guest.root_ppn, s2_root_ppn=stage2.root_ppn, pre=True),
        )
        guest.map(VA + 8 * KIB4, GUEST_DATA, KIB4, READ_WRITE)
        guest.map(VA + 9 * KIB4, GUEST_DATA + KIB4, KIB4, READ_WRITE)

        def map_stage1(va):
            page = self.image.data_page()
            stage1.map(va, page, KIB4, READ_WRITE)
            return page

        def map_guest_stage1(va):
            gpa = GUEST_DATA + 0x10 * KIB4 + (va - VA)
            page = self.image.data_page()
            stage2.map(gpa, page, KIB4, READ_WRITE | PTE_U)
            guest.map(va, gpa, KIB4, READ_WRITE)
            return page

        def map_guest_stage2(va):
            gpa = GUEST_DATA + (va - VA - 8 * KIB4)
            page = self.image.data_page()
            stage2.map(gpa, page, KIB4, READ_WRITE | PTE_U)
            return page

        def map_stalling(va):
            page = self.image.data_page()
            stalling.map(va, page, KIB4, READ_WRITE)
            return page

        cases = [
            (0, S1_DID, VA, False, Cause.S1_PAGE_FAULT, map_stage1),
            (1, S1_DID, VA + KIB4, True, Cause.S1_PAGE_FAULT, map_stage1),
            (2, NESTED_DID, VA + 4 * KIB4, False, Cause.S1_PAGE_FAULT, map_guest_stage1),
            (3, NESTED_DID, VA + 5 * KIB4, True, Cause.S1_PAGE_FAULT, map_guest_stage1),
            (0, NESTED_DID, VA + 8 * KIB4, False, Cause.GUEST_PAGE_FAULT, map_guest_stage2),
            (1, NESTED_DID, VA + 9 * KIB4, True, Cause.GUEST_PAGE_FAULT, map_guest_stage2),
            (2, S1_DID + 2, VA + 12 * KIB4, False, Cause.S1_PAGE_FAULT, map_stalling),
        ]
        for index, case in enumerate(cases):
            await self.demand_page(index, *case)
        await self.check_counters()
        await self.check_page_registers()
        self.check(self.scoreboard.hints[True] == len(cases), f"{self.scoreboard.hints[True]} hints checked, expected {len(cases)}")

    async def demand_page(self, index, port, did, va, write, cause, fix):
        name = f"{'write' if write else 'read'} va {va:#x} did {did:#x}"
        address = va
        predicted = self.model.translate(Access(address, did=did, write=write, priv=True))
        self.check(predicted.cause == cause and predicted.hint, f"{name}: the model answers {predicted} without the expected hint")
        records = len(self.scoreboard.records)
        response = await self.access(port, did, address, write)
        self.check(response.resp == SLVERR, f"{name}: answered {response.resp}, expected SLVERR")
        users = self.hint_of(port, address, write)
        self.check(users is not None and users and all(user & 1 for user in users), f"{name}: user bits {users}, expected the hint on every beat")

        # the device asks for the page
        request = PageRequest(
            did=did, page=va >> 12, pid=0, pid_valid=False, read=not write, write=write, priv=True, group=0x40 + index, last=True
        )
        count = len(self.model.page_requests.records)
        await self.send(port, request)
        records_now = await self.wait_page_records(count + 1)
        address_seen, port_seen, recorded = records_now[-1]
        slot = (address_seen - self.page_ring) // 32
        tail = await self.read_reg(Reg.PQ_TAIL, expected=self.model.registers[Reg.PQ_TAIL])
        self.check(tail == (slot + 1) % (1 << self.pq_log2), f"{name}: PQ_TAIL {tail} after a record in slot {slot}")
        words = self.ring_words(slot)
        self.check(words == request.record(port), f"{name}: ring slot {slot} holds {[hex(word) for word in words]}")
        seen_port, seen_request = PageRequest.from_record(words)
        self.check((seen_port, seen_request) == (port, request), f"{name}: record decodes to port {seen_port} {seen_request}")
        self.check(len(self.scoreboard.records) == records, f"{name}: a fault record was written for a PRE page fault")

        # software maps the page and answers the group
        page = fix(va)
        await self.write_reg(Reg.PQ_HEAD, tail)
        await self.write_reg(Reg.IRQ_STATUS, Irq.PRQ)
        responses = len(self.page_port(port).responses)
        await self.prgr(port, seen_request)
        seen = await self.wait_page_responses(port, responses + 1)
        self.check(
            self.response_of(seen[-1]) == PageResponse(did, 0, False, request.group, ResponseCode.SUCCESS),
            f"{name}: page response {seen[-1]}",
        )

        # the retry walks again and reaches the new page
        response = await self.access(port, did, address, write)
        self.check(response.resp == OKAY, f"{name}: retry answered {response.resp}")
        if not write:
            self.check(response.data[:8] == page_tag(page >> 12).to_bytes(8, "little"), f"{name}: retry read {response.data[:8].hex()}")
        users = self.hint_of(port, address, write)
        self.check(users is not None and not any(user & 1 for user in users), f"{name}: user bits {users} on the retry")

    async def access(self, port, did, address, write):
        if write:
            response = await self.write(address, bytes(range(16)), did, port=port, axi_id=3)
        else:
            response = await self.read(address, did, port=port, axi_id=3)
        await ClockCycles(self.dut.clk_i, 2)
        return response


@pyuvm.test()
class GroupsOnFourPorts(PageRequestTest):
    """Groups of three requests on every port at once: every record in its port's order, byte for byte."""

    groups = 3
    pq_log2 = 6

    async def body(self):
        directory = await self.setup_pages()
        await self.write_reg(Reg.IRQ_ENABLE, Irq.PRQ)
        for port in range(4):
            self.stage1_device(directory, S1_DID + port, vmid=30 + port, asid=1, pre=True)
        sent = {port: [] for port in range(4)}
        for group in range(self.groups):
            for member in range(3):
                for port in range(4):
                    request = PageRequest(
                        did=S1_DID + port,
                        page=(VA >> 12) + 0x100 * port + 4 * group + member,
                        pid=0x1_2000 + port if port != 2 else 0x5_5555,
                        pid_valid=port != 2,
                        read=member != 1,
                        write=member == 1,
                        exec=port == 3 and member == 0,
                        priv=bool(member & 1),
                        group=0x10 * port + group,
                        last=member == 2,
                    )
                    sent[port].append(request)
        tasks = [cocotb.start_soon(self.run_port(port, sent[port])) for port in range(4)]
        for task in tasks:
            await task
        total = 4 * 3 * self.groups
        records = await self.wait_page_records(total, timeout=20_000)
        by_port = {port: [request for _, seen_port, request in records if seen_port == port] for port in range(4)}
        for port in range(4):
            self.check(by_port[port] == sent[port], f"port {port}: records in the order {[request.page for request in by_port[port]]}")
        slots = sorted((address - self.page_ring) // 32 for address, _, _ in records)
        self.check(slots == list(range(total)), f"record slots {slots}")
        for address, port, request in records:
            words = self.model.memory.read_words(address, 4)
            self.check(words == request.record(port), f"record at {address:#x}: {[hex(word) for word in words]}")
        await self.read_reg(Reg.PQ_TAIL, expected=total)

        # one response per group, in ring order per port
        await self.write_reg(Reg.PQ_HEAD, total)
        for group in range(self.groups):
            for port in range(4):
                await self.prgr(port, sent[port][3 * group + 2], code=ResponseCode.SUCCESS)
        for port in range(4):
            seen = await self.wait_page_responses(port, self.groups)
            groups = [entry["group"] for entry in seen]
            self.check(groups == [0x10 * port + group for group in range(self.groups)], f"port {port}: responses for groups {groups}")
        await self.quiet()
        await self.check_counters()
        await self.check_page_registers()

    async def run_port(self, port, requests):
        for request in requests:
            await self.send(port, request)


@pyuvm.test()
class FullRing(PageRequestTest):
    """A full ring answers a last request with success, drops the others, and reports the overflow."""

    pq_log2 = 2

    async def body(self):
        directory = await self.setup_pages()
        await self.write_reg(Reg.IRQ_ENABLE, Irq.PQ_OVF)
        self.stage1_device(directory, S1_DID, vmid=40, asid=1, pre=True)

        def request(group, last=True, page=0):
            return PageRequest(did=S1_DID, page=(VA >> 12) + page, pid=7, pid_valid=True, group=group, last=last)

        for group in range(3):
            await self.send(1, request(group, page=group))
            await self.wait_page_records(group + 1)
        await self.read_reg(Reg.PQ_TAIL, expected=3)
        self.check(int(self.dut.irq_o.value) == 0, "irq_o high before the overflow")

        await self.send(1, request(8, last=False, page=8))
        await self.send(1, request(8, last=False, page=9))
        await self.send(1, request(8, last=True, page=10))
        seen = await self.wait_page_responses(1, 1)
        self.check(self.response_of(seen[0]) == PageResponse(S1_DID, 7, True, 8, ResponseCode.SUCCESS), f"overflow answer {seen[0]}")
        await self.quiet()
        self.check(self.model.page_requests.overflow, "the model saw no overflow")
        await self.read_reg(Reg.PQ_STATUS, expected=1)
        await self.check_page_registers()
        self.check(int(self.dut.irq_o.value) == 1, "irq_o low with PQ_OVF enabled")
        await self.check_counters()

        # a last=0 request alone meets the full ring
        await self.write_reg(Reg.PQ_STATUS, 1)
        await self.write_reg(Reg.IRQ_STATUS, Irq.PQ_OVF)
        await self.read_reg(Reg.PQ_STATUS, expected=0)
        self.check(int(self.dut.irq_o.value) == 0, "irq_o high after the overflow was cleared")
        await self.send(1, request(10, last=False, page=13))
        await self.quiet()
        self.check(len(self.page_port(1).responses) == 1, f"a dropped request was answered: {self.page_port(1).responses[1:]}")
        self.check(len(self.scoreboard.page_records) == 3, f"{len(self.scoreboard.page_records)} record writes with the ring full")
        await self.read_reg(Reg.PQ_STATUS, expected=1)
        await self.read_reg(Reg.PQ_TAIL, expected=3)
        await self.check_page_registers()
        self.check(int(self.dut.irq_o.value) == 1, "irq_o low after a last=0 request met the full ring")
        await self.check_counters()

        # software takes two records and clears the overflow
        await self.write_reg(Reg.PQ_HEAD, 2)
        await self.write_reg(Reg.PQ_STATUS, 1)
        await self.write_reg(Reg.IRQ_STATUS, Irq.PQ_OVF)
        await self.send(1, request(9, last=False, page=11))
        await self.send(1, request(9, last=True, page=12))
        await self.wait_page_records(5)
        await self.read_reg(Reg.PQ_TAIL, expected=1)
        await self.read_reg(Reg.PQ_STATUS, expected=0)
        self.check(int(self.dut.irq_o.value) == 0, "irq_o high after the clear")
        await self.quiet()
        await self.check_counters()


@pyuvm.test()
class AutomaticAnswers(PageRequestTest):
    """PRE=0, a faulty context and a disabled ring answer by themselves; last=0 requests are dropped."""

    async def body(self):
        directory = await self.setup_pages()
        await self.write_reg(Reg.IRQ_ENABLE, 0x1FF)
        table = self.stage1_device(directory, S1_DID, vmid=50, asid=1, pre=False)
        pre_table = self.stage1_device(directory, S1_DID + 1, vmid=51, asid=1, pre=True)
        directory.set_context(S1_DID + 2, DeviceContext(valid=False, mode=Mode.S1, s1_root_ppn=table.root_ppn, pre=True))
        directory.set_context(S1_DID + 3, DeviceContext(mode=Mode.FAULT_ALL, pre=True))
        invalid_did = 0x3C0
        directory.set_l1(invalid_did, make_ddt_entry(0, valid=False))

        # a page fault without PRE still writes its record and gives no hint
        records = len(self.scoreboard.records)
        response = await self.read(VA, S1_DID, port=2, axi_id=1)
        self.check(response.resp == SLVERR, f"PRE=0 fault answered {response.resp}")
        await self.wait_records(records + 1)
        self.model.raise_irq(Irq.FAULT)
        users = self.hint_of(2, VA, False)
        self.check(users is not None and not any(user & 1 for user in users), f"PRE=0 fault with user bits {users}")

        # an access fault of a PRE context keeps its record
        error_page = self.image.tables.take()
        self.model.memory.error_pages.add(error_page >> 12)
        pre_table.set_entry(VA + 0x4000_0000, 1, make_pte(error_page >> 12, PTE_V))
        records = len(self.scoreboard.records)
        response = await self.read(VA + 0x4000_0000, S1_DID + 1, port=3, axi_id=1)
        self.check(response.resp == SLVERR, f"access fault answered {response.resp}")
        await self.wait_records(records + 1)
        users = self.hint_of(3, VA + 0x4000_0000, False)
        self.check(users is not None and not any(user & 1 for user in users), f"access fault with user bits {users}")

        cases = [
            (S1_DID, ResponseCode.INVALID, "PRE=0"),
            (S1_DID + 2, ResponseCode.INVALID, "context V=0"),
            (S1_DID + 3, ResponseCode.INVALID, "fault-all context"),
            (invalid_did, ResponseCode.INVALID, "invalid directory entry"),
        ]
        for index, (did, code, name) in enumerate(cases):
            port = index % 4
            dropped = PageRequest(did=did, page=(VA >> 12) + index, pid=3, pid_valid=True, group=index, last=False)
            last = PageRequest(did=did, page=(VA >> 12) + index, pid=3, pid_valid=True, group=index, last=True)
            before = len(self.page_port(port).responses)
            await self.send(port, dropped)
            await self.send(port, last)
            seen = await self.wait_page_responses(port, before + 1)
            self.check(self.response_of(seen[-1]) == last.response(code), f"{name}: answer {seen[-1]}, expected code {int(code)}")
        await self.quiet()
        self.check(not self.model.page_requests.records, "a record was written for an automatic answer")

        # a disabled ring answers response failure
        await self.write_reg(Reg.PQ_CTRL, 0)
        for port in range(4):
            # a process ID without its valid bit is answered as 0
            request = PageRequest(did=S1_DID + 1, page=(VA >> 12) + 0x20 + port, pid=0x4321 * port, pid_valid=False, group=0x100 + port, last=True)
            before = len(self.page_port(port).responses)
            await self.send(port, PageRequest(did=S1_DID + 1, page=request.page, group=request.group, last=False))
            await self.send(port, request)
            seen = await self.wait_page_responses(port, before + 1)
            self.check(seen[-1]["code"] == ResponseCode.FAILURE and seen[-1]["pid"] == 0, f"disabled ring: port {port} answer {seen[-1]}")
        await self.quiet()
        self.check(self.scoreboard.page_records == [], "a record was written while the ring was disabled")
        await self.check_counters()
        await self.check_page_registers()

        # with the ring enabled again the same request is recorded
        await self.write_reg(Reg.PQ_CTRL, 1)
        await self.send(0, PageRequest(did=S1_DID + 1, page=(VA >> 12) + 0x30, group=0x1F0, last=True))
        await self.wait_page_records(1)
        await self.check_counters()


@pyuvm.test()
class RecordWriteError(PageRequestTest):
    """An error response on a record write stops the ring, answers response failure, and the tail stays."""

    async def body(self):
        directory = await self.setup_pages(enable=False)
        await self.write_reg(Reg.IRQ_ENABLE, Irq.PQ_WERR | Irq.PRQ)
        self.stage1_device(directory, S1_DID, vmid=60, asid=1, pre=True)
        self.model.memory.error_pages.add(self.page_ring >> 12)
        await self.write_reg(Reg.PQ_CTRL, 1)
        request = PageRequest(did=S1_DID, page=VA >> 12, group=1, last=True)
        await self.send(0, request)
        seen = await self.wait_page_responses(0, 1)
        self.check(self.response_of(seen[0]) == request.response(ResponseCode.FAILURE), f"answer after a write error {seen[0]}")
        await self.send(1, PageRequest(did=S1_DID, page=(VA >> 12) + 1, group=2, last=True))
        await self.wait_page_responses(1, 1)
        await self.quiet()
        self.check(len(self.scoreboard.page_records) == 1, f"{len(self.scoreboard.page_records)} record writes, expected 1")
        await self.read_reg(Reg.PQ_STATUS, expected=2)
        await self.check_page_registers()
        await self.check_counters()

        # clearing WERR starts the ring again
        self.model.memory.error_pages.discard(self.page_ring >> 12)
        await self.write_reg(Reg.PQ_STATUS, 2)
        await self.write_reg(Reg.IRQ_STATUS, Irq.PQ_WERR)
        await self.send(2, PageRequest(did=S1_DID, page=(VA >> 12) + 2, group=3, last=True))
        await self.wait_page_records(1)
        await self.read_reg(Reg.PQ_TAIL, expected=1)
        await self.check_counters()


@pyuvm.test()
class WriteErrorWithRecordsInFlight(PageRequestTest):
    """The first record write gets its error response while three more records wait behind held walker writes: none of them is issued after the error, and all are answered."""

    memory_latency = 150

    async def body(self):
        directory = await self.setup_pages(enable=False)
        await self.write_reg(Reg.IRQ_ENABLE, Irq.PQ_WERR)
        self.stage1_device(directory, S1_DID, vmid=61, asid=1, pre=True)
        self.model.memory.error_pages.add(self.page_ring >> 12)
        await self.write_reg(Reg.PQ_CTRL, 1)
        self.writes = []
        self.errors_seen = []
        self.presented = None
        self.hold_writes = False
        self.env.sampler.callbacks.append(self.watch_walker)
        walker = self.env.walker
        plain_respond = walker.respond

        def respond():
            plain_respond()
            if self.hold_writes:
                walker.drive("awready", 0)
                walker.drive("wready", 0)

        walker.respond = respond
        requests = [PageRequest(did=S1_DID, page=(VA >> 12) + port, pid=port, pid_valid=True, group=port, last=True) for port in range(4)]
        await self.send(0, requests[0])
        for _ in range(2_000):
            if self.scoreboard.page_records:
                break
            await RisingEdge(self.dut.clk_i)
        self.check(bool(self.scoreboard.page_records), "the first record write was not seen")

        # hold the walker's AW and W so that the later records stay queued until the error response
        self.hold_writes = True
        tasks = [cocotb.start_soon(self.send(port, requests[port])) for port in range(1, 4)]
        for task in tasks:
            await task
        for _ in range(2_000):
            if self.errors_seen:
                break
            await RisingEdge(self.dut.clk_i)
        self.check(bool(self.errors_seen), "the first record write got no error response")
        await ClockCycles(self.dut.clk_i, 100)
        self.hold_writes = False
        for port in range(4):
            seen = await self.wait_page_responses(port, 1)
            self.check(self.response_of(seen[0]) == requests[port].response(ResponseCode.FAILURE), f"port {port}: answer {seen[0]}")
        await self.quiet(2 * self.memory_latency)
        self.logger.info("record writes (handshake, AWVALID rose) %s, error responses %s", self.writes, self.errors_seen)

        # a write whose AWVALID rose by the error response was issued before it and may complete
        if self.errors_seen:
            late = [write for write in self.writes if write[1] > self.errors_seen[0]]
            self.check(not late, f"record writes issued after the error response at cycle {self.errors_seen[0]}: {late}")
        self.check(len(self.writes) <= 2, f"{len(self.writes)} record writes, the first and at most one presented while held")
        await self.read_reg(Reg.PQ_TAIL, expected=0)
        await self.read_reg(Reg.PQ_STATUS, expected=2)
        await self.check_page_registers()
        await self.check_counters()

    def watch_walker(self, cycle):
        dut = self.dut
        valid = int(dut.mw_axi_awvalid.value) and int(dut.mw_axi_awid.value) == 11
        if valid and self.presented is None:
            self.presented = cycle
        if valid and int(dut.mw_axi_awready.value):
            self.writes.append((cycle, self.presented))
        if not valid or int(dut.mw_axi_awready.value):
            self.presented = None
        if int(dut.mw_axi_bvalid.value) and int(dut.mw_axi_bready.value) and int(dut.mw_axi_bid.value) == 11 and int(dut.mw_axi_bresp.value):
            self.errors_seen.append(cycle)


@pyuvm.test()
class PrgrToFullBuffer(PageRequestTest):
    """A PRGR that finds its port's two response entries taken completes with PRGR_FULL."""

    async def body(self):
        await self.setup_pages()
        await self.write_reg(Reg.IRQ_ENABLE, Irq.PRGR_FULL)
        self.page_port(2).set_ready(0.0)
        self.model.page_requests.stop_taking(2)
        requests = [PageRequest(did=0x77, page=0, pid=0x10 + group, pid_valid=True, group=group) for group in range(3)]
        for request in requests:
            await self.prgr(2, request, ResponseCode.INVALID)
        await self.sync()
        await ClockCycles(self.dut.clk_i, 50)
        self.check(self.page_port(2).responses == [], "a response was taken while the device was not ready")
        status = await self.read_reg(Reg.CQ_STATUS, expected=self.model.read_register(Reg.CQ_STATUS)[0])
        self.check(status & 1 << 10, f"CQ_STATUS {status:#x} without PRGR_FULL")
        await self.check_page_registers()
        self.check(int(self.dut.irq_o.value) == 1, "irq_o low with PRGR_FULL enabled")
        await self.write_reg(Reg.CQ_STATUS, 1 << 10)
        await self.write_reg(Reg.IRQ_STATUS, Irq.PRGR_FULL)
        await self.check_page_registers()

        # the two buffered responses leave in ring order
        self.page_port(2).set_ready(1.0)
        self.model.page_requests.stop_taking(2, False)
        seen = await self.wait_page_responses(2, 2)
        self.check([entry["group"] for entry in seen] == [0, 1], f"responses {seen}")
        await self.prgr(2, requests[2], ResponseCode.INVALID)
        seen = await self.wait_page_responses(2, 3)
        self.check(self.response_of(seen[2]) == PageResponse(0x77, 0x12, True, 2, 1), f"reissued response {seen[2]}")


@pyuvm.test()
class DisableWithRecordInFlight(PageRequestTest):
    """Clearing PQ_CTRL.EN while a record is written: BUSY until its OKAY, which then moves no tail and answers failure."""

    memory_latency = 150

    async def body(self):
        directory = await self.setup_pages()
        self.stage1_device(directory, S1_DID, vmid=70, asid=1, pre=True)
        request = PageRequest(did=S1_DID, page=VA >> 12, pid=4, pid_valid=True, group=6, last=True)
        await self.send(3, request)
        for _ in range(2_000):
            if self.scoreboard.page_records:
                break
            await RisingEdge(self.dut.clk_i)
        self.check(bool(self.scoreboard.page_records), "no record write seen")
        await self.write_reg(Reg.PQ_CTRL, 0)
        await self.read_reg(Reg.PQ_STATUS, expected=self.model.read_register(Reg.PQ_STATUS)[0])
        self.check(self.model.page_requests.busy, "the record's response came before the test could disable the ring")
        seen = await self.wait_page_responses(3, 1)
        self.check(self.response_of(seen[0]) == request.response(ResponseCode.FAILURE), f"answer {seen[0]}")
        await self.quiet()
        await self.read_reg(Reg.PQ_STATUS, expected=0)
        await self.read_reg(Reg.PQ_TAIL, expected=0)
        await self.check_counters()


@pyuvm.test()
class PageQueueMsi(PageRequestTest):
    """With PQ_CTRL.MSI the page-queue bits send one MSI per rise and leave irq_o low."""

    async def body(self):
        directory = await self.setup_pages(enable=False)
        self.stage1_device(directory, S1_DID, vmid=80, asid=1, pre=True)
        await self.write_reg(Reg.PQ_MSI_ADDR_LO, 0x0F80_0100)
        await self.write_reg(Reg.PQ_MSI_DATA, 0x5051_0001)
        await self.write_reg(Reg.IRQ_ENABLE, Irq.PRQ | Irq.PQ_OVF)
        await self.write_reg(Reg.PQ_CTRL, 3)
        for group in range(2):
            await self.send(0, PageRequest(did=S1_DID, page=(VA >> 12) + group, group=group, last=True))
            await self.wait_page_records(group + 1)
        await ClockCycles(self.dut.clk_i, 2 * self.memory_latency)
        self.check(self.scoreboard.page_msi_seen == self.model.page_requests.msis == 1, f"{self.scoreboard.page_msi_seen} MSIs, the model counts {self.model.page_requests.msis}")
        await self.write_reg(Reg.IRQ_STATUS, Irq.PRQ)
        await self.send(1, PageRequest(did=S1_DID, page=(VA >> 12) + 2, group=2, last=True))
        await self.wait_page_records(3)
        await ClockCycles(self.dut.clk_i, 2 * self.memory_latency)
        self.check(self.scoreboard.page_msi_seen == self.model.page_requests.msis == 2, f"{self.scoreboard.page_msi_seen} MSIs, the model counts {self.model.page_requests.msis}")
        await self.check_page_registers()


@pyuvm.test()
class PreClearedThenInvalidated(PageRequestTest):
    """Clearing PRE may take effect at once or only after INVAL_CTX and SYNC, and after that SYNC it must have."""

    async def body(self):
        directory = await self.setup_pages()
        table = self.stage1_device(directory, S1_DID, vmid=90, asid=1, pre=True)
        first = PageRequest(did=S1_DID, page=VA >> 12, pid=0, pid_valid=False, group=1, last=True)
        await self.send(0, first)
        await self.wait_page_records(1)

        # the cached context may still have PRE set
        directory.set_context(S1_DID, DeviceContext(mode=Mode.S1, vmid=90, asid=1, s1_root_ppn=table.root_ppn, pre=False))
        second = PageRequest(did=S1_DID, page=(VA >> 12) + 1, group=2, last=True)
        await self.send(0, second)
        for _ in range(3_000):
            if len(self.model.page_requests.records) == 2 or self.page_port(0).responses:
                break
            await RisingEdge(self.dut.clk_i)
        recorded = len(self.model.page_requests.records) == 2
        answered = bool(self.page_port(0).responses)
        self.check(recorded != answered, f"second request recorded {recorded}, answered {answered}")
        self.logger.info("request after the PRE clear, before INVAL_CTX: %s", "recorded" if recorded else "answered")

        await self.submit(Command(Opcode.INVAL_CTX, did=S1_DID))
        await self.sync()
        before = len(self.page_port(0).responses)
        third = PageRequest(did=S1_DID, page=(VA >> 12) + 2, group=3, last=True)
        await self.send(0, third)
        seen = await self.wait_page_responses(0, before + 1)
        self.check(self.response_of(seen[-1]) == third.response(ResponseCode.INVALID), f"answer after the SYNC {seen[-1]}")
        await self.quiet()
        await self.check_counters()


@pyuvm.test()
class MixedTrafficWithBackpressure(PageRequestTest):
    """Recorded, answered and dropped requests on four ports at once while every device takes responses half the time."""

    pq_log2 = 6
    per_port = 16

    async def body(self):
        directory = await self.setup_pages()
        rng = self.env.rng
        table = self.stage1_device(directory, S1_DID, vmid=95, asid=1, pre=True)
        self.stage1_device(directory, S1_DID + 1, vmid=96, asid=1, pre=False)
        directory.set_context(S1_DID + 2, DeviceContext(valid=False, mode=Mode.S1, s1_root_ppn=table.root_ppn, pre=True))
        plans = {}
        for port in range(4):
            plan = []
            group = 0
            for index in range(self.per_port):
                did = rng.choices([S1_DID, S1_DID + 1, S1_DID + 2], weights=[6, 2, 2])[0]
                last = rng.random() < 0.7
                pid_valid = rng.random() < 0.5
                plan.append(
                    PageRequest(
                        did=did,
                        page=(VA >> 12) + 0x40 * port + index,
                        pid=rng.randrange(1 << 20) if pid_valid else rng.randrange(2),
                        pid_valid=pid_valid,
                        read=True,
                        write=rng.random() < 0.5,
                        priv=rng.random() < 0.5,
                        group=0x20 * port + group,
                        last=last,
                    )
                )
                group += int(last)
            plans[port] = plan
            self.page_port(port).set_ready(0.5)
        tasks = [cocotb.start_soon(self.run_port(port, plans[port])) for port in range(4)]
        for task in tasks:
            await task

        recorded = sum(1 for plan in plans.values() for request in plan if request.did == S1_DID)
        answers = {port: sum(1 for request in plans[port] if request.did != S1_DID and request.last) for port in range(4)}
        dropped = sum(1 for plan in plans.values() for request in plan if request.did != S1_DID and not request.last)
        self.check(recorded and sum(answers.values()) and dropped, f"{recorded} recorded, {answers} answered, {dropped} dropped")
        await self.wait_page_records(recorded, timeout=20_000)
        for port in range(4):
            await self.wait_page_responses(port, answers[port])
        await self.quiet()
        self.check(
            [len(self.page_port(port).responses) for port in range(4)] == [answers[port] for port in range(4)],
            f"responses per port {[len(self.page_port(port).responses) for port in range(4)]}, expected {answers}",
        )
        by_port = {port: [request for _, seen_port, request in self.model.page_requests.records if seen_port == port] for port in range(4)}
        for port in range(4):
            wanted = [request for request in plans[port] if request.did == S1_DID]
            self.check(by_port[port] == wanted, f"port {port}: {len(by_port[port])} records out of order or missing")
        await self.check_counters()
        await self.check_page_registers()

        # software answers every recorded group that ended
        await self.write_reg(Reg.PQ_HEAD, recorded)
        for port in range(4):
            self.page_port(port).set_ready(1.0)
        for port in range(4):
            for request in plans[port]:
                if request.did == S1_DID and request.last:
                    await self.prgr(port, request)
        for port in range(4):
            closed = sum(1 for request in plans[port] if request.did == S1_DID and request.last)
            await self.wait_page_responses(port, answers[port] + closed)
        await self.quiet()
        await self.check_counters()

    async def run_port(self, port, requests):
        for request in requests:
            await self.send(port, request)


@pyuvm.test()
class Registers(PageRequestTest):
    """Reset values and access of the page-queue registers, CAP, VERSION and the new counters."""

    async def body(self):
        for reg in PAGE_QUEUE_REGISTERS + (Reg.CAP, Reg.VERSION, Reg.IRQ_STATUS, Reg.IRQ_ENABLE, Reg.CQ_STATUS):
            await self.read_reg(reg, expected=self.model.read_register(reg)[0])
        await self.check_counters()
        values = {
            Reg.PQ_BASE_LO: 0xFFFF_FFFF,
            Reg.PQ_BASE_HI: 0xFFFF_FFFF,
            Reg.PQ_SIZE: 0xC,
            Reg.PQ_HEAD: 0xFFFF_FFFF,
            Reg.PQ_MSI_ADDR_LO: 0xFFFF_FFFF,
            Reg.PQ_MSI_ADDR_HI: 0xFFFF_FFFF,
            Reg.PQ_MSI_DATA: 0xFFFF_FFFF,
            Reg.IRQ_ENABLE: 0xFFFF_FFFF,
        }
        for reg, value in values.items():
            await self.write_reg(reg, value)
            await self.read_reg(reg, expected=self.model.read_register(reg)[0])
        await self.write_reg(Reg.PQ_SIZE, 0xD)
        await self.read_reg(Reg.PQ_SIZE, expected=0xC)
        await self.write_reg(Reg.PQ_SIZE, 3)
        await self.write_reg(Reg.PQ_TAIL, 5)
        await self.write_reg(Reg.PQ_STATUS, 0xFFFF_FFFF)
        await self.write_reg(Reg.PQ_HEAD, 0)
        await self.write_reg(Reg.PQ_CTRL, 0xFFFF_FFFF)
        await self.write_reg(Reg.PQ_CTRL, 0)
        await self.write_reg(Reg.PQ_BASE_LO, 0x0123_4000)
        await self.write_reg(Reg.PQ_CTRL, 1)
        await self.write_reg(Reg.PQ_BASE_LO, 0x0555_5000)
        await self.write_reg(Reg.PQ_SIZE, 5)
        await self.write_reg(Reg.PQ_CTRL, 0)
        await self.write_reg(Reg.IRQ_ENABLE, 0)
        for reg in PAGE_QUEUE_REGISTERS + (Reg.IRQ_STATUS, Reg.IRQ_ENABLE, Reg.CQ_STATUS):
            await self.read_reg(reg, expected=self.model.read_register(reg)[0])
        for offset in (PRQ_RECORD, PRQ_AUTO):
            await self.write_reg(offset, 0)
        await self.read_reg(0x144)
        await self.write_reg(0x0B8, 1)
        await self.check_counters()

