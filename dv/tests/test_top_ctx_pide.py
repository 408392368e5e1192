import pyuvm
from env import TopTest
from images import KIB4, READ, page_tag

from lgn_model.formats import Access, Command, DeviceContext, Mode, Opcode, ProcessEntry

DID = 0x0123
VMID = 5
PROCESS_ASID = 0x20
NEW_ASID = 0x30


class PideChange(TopTest):
    """Device 0x123 goes from PIDE=1 with a process table to a context without process IDs."""

    bypass = False

    async def prepare(self):
        self.directory = await self.setup_two_level()
        self.scoreboard.pids = (0, 1, 2, 3)

        # the bypass page doubles as the VA of every stage-1 mapping
        self.va = self.image.data_page()
        self.process_pages = {}
        process_table = self.image.process_table(4)
        for pid in (1, 2):
            table = self.image.stage1("sv39")
            self.process_pages[pid] = self.image.data_page()
            table.map(self.va, self.process_pages[pid], KIB4, READ)
            process_table.set(pid, ProcessEntry(asid=PROCESS_ASID + pid, s1_root_ppn=table.root_ppn))
        self.directory.set_context(DID, DeviceContext(mode=Mode.S1, vmid=VMID, pide=True, pt_size=4, pt_ppn=process_table.ppn))

        if self.bypass:
            self.new_page = self.va
            self.new_context = DeviceContext(mode=Mode.BYPASS)
        else:
            table = self.image.stage1("sv39")
            self.new_page = self.image.data_page()
            table.map(self.va, self.new_page, KIB4, READ)
            self.new_context = DeviceContext(mode=Mode.S1, vmid=VMID, asid=NEW_ASID, s1_root_ppn=table.root_ppn)

    def legal_pages(self, pid, port):
        outcomes = self.model.legal_outcomes(Access(self.va, did=DID, pid=pid, priv=True, port=port))
        return {outcome.pa & ~0xFFF for outcome in outcomes if not outcome.fault}, [outcome for outcome in outcomes if outcome.fault]

    async def read_page(self, name, pid, port, expected):
        """Read the VA with pid on port and return the data page that answered; expected are the pages the test allows."""
        pages, faults = self.legal_pages(pid, port)
        self.check(
            pages == set(expected) and not faults,
            f"{name}: the model allows {sorted(hex(page) for page in pages)} and {len(faults)} faults, "
            f"the test expects {sorted(hex(page) for page in expected)}",
        )
        response = await self.read(self.va, DID, pid=pid, port=port)
        self.check(response.resp == 0, f"{name}: answered {response.resp}")
        word = int.from_bytes(response.data[:8], "little")
        tags = {page_tag(page >> 12): page for page in expected}
        self.check(word in tags, f"{name}: read returned {word:#x}, from none of {sorted(hex(page) for page in expected)}")
        page = tags.get(word)
        self.logger.info("%s: answered from %s", name, f"{page:#x}" if page is not None else "no legal page")
        return page

    async def change_context(self):
        await self.read_page("PID 1 before the change", 1, 0, [self.process_pages[1]])

        # the PID-1 context stays cached, because this INVAL_CTX names another PID
        self.directory.set_context(DID, self.new_context)
        await self.invalidate_and_sync(Command(Opcode.INVAL_CTX, did=DID, pid_valid=True, pid=2))

        # PID 3 has no old context, so only the new one can answer it
        await self.read_page("PID 3 after the change", 3, 1, [self.new_page])

        # ports 1 to 3 hold no micro-TLB entry of PID 1, so each looks the context up again
        for port in (1, 2, 3):
            await self.read_page(f"PID 1 on port {port} after the change", 1, port, [self.process_pages[1], self.new_page])


class StaleAndNewContext(PideChange):
    async def body(self):
        await self.prepare()
        await self.change_context()


@pyuvm.test()
class StaleProcessContextBesideStage1(StaleAndNewContext):
    """A stale PID-1 context and the new stage-1 context without process IDs both match a PID-1 read: either may answer."""


@pyuvm.test()
class StaleProcessContextBesideBypass(StaleAndNewContext):
    """The same with the new context in bypass."""

    bypass = True


@pyuvm.test()
class DeviceInvalidationLeavesNewContext(PideChange):
    """After INVAL_CTX of the whole device and a SYNC, every PID-1 read takes the new context."""

    async def body(self):
        await self.prepare()
        await self.change_context()
        await self.invalidate_and_sync(Command(Opcode.INVAL_CTX, did=DID))
        for port in range(4):
            await self.read_page(f"PID 1 on port {port} after INVAL_CTX of the device", 1, port, [self.new_page])
