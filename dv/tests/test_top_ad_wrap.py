import pyuvm
from axi_memory import ATOMIC_COMPARE, WRAP
from env import TopTest
from images import KIB4, READ_WRITE, page_tag

from lgn_model.formats import PTE_A, PTE_D, Access

DID = 0x0075
# VPN[0] = 511, so the leaf is the last entry of its table
LAST_ENTRY_VA = 0x401F_F000
CLEAN = READ_WRITE & ~(PTE_A | PTE_D)
WRITE_OFFSET = 0x40


class LastTableEntry(TopTest):
    async def prepare(self):
        directory = await self.setup_two_level()
        table = self.stage1_device(directory, DID, ade=True)
        self.data = self.image.data_page()
        self.entry = table.map(LAST_ENTRY_VA, self.data, KIB4, CLEAN)
        self.check(self.entry & 0xFFF == 0xFF8, f"leaf PTE at {self.entry:#x}, not at offset 0xff8 of its table")
        self.compares = []
        self.env.walker.write_listeners.append(self.write_seen)

    def write_seen(self, write, original):
        if write.atop:
            self.compares.append(write)

    async def access(self, name, write):
        memory = self.model.memory
        offset = WRITE_OFFSET if write else 0
        predicted = self.model.translate(Access(LAST_ENTRY_VA + offset, did=DID, write=write, priv=True))

        # the single update by hand: A, and D for a write
        before = memory.read64(self.entry)
        swap = before | PTE_A | (PTE_D if write else 0)
        self.check(not predicted.fault and predicted.pa == self.data + offset, f"{name}: model answers {predicted}")
        expected = [(self.entry, before, swap)]
        modelled = [(address, compare, new) for address, compare, new, _ in predicted.atomics]
        self.check(modelled == expected, f"{name}: model AtomicCompares {modelled}, by hand {expected}")

        start = len(self.compares)
        if write:
            data = bytes(range(0x30, 0x40))
            response = await self.write(LAST_ENTRY_VA + offset, data, DID)
        else:
            response = await self.read(LAST_ENTRY_VA + offset, DID)
        self.check(response.resp == 0, f"{name}: answered {response.resp}")

        seen = self.compares[start:]
        self.check(len(seen) == 1, f"{name}: {len(seen)} AtomicCompares on the walker port, expected 1")
        for update in seen:
            fields = (update.address, update.length, update.size, update.burst, update.atop)
            self.check(
                fields == (self.entry, 1, 3, WRAP, ATOMIC_COMPARE),
                f"{name}: AtomicCompare AWADDR {update.address:#x} AWLEN {update.length} AWSIZE {update.size} "
                f"AWBURST {update.burst} AWATOP {update.atop:#x}, expected {self.entry:#x} 1 3 {WRAP} {ATOMIC_COMPARE:#x}",
            )
            beats = [(data, strobe, last) for data, strobe, last in update.beats]
            wanted = [(before, 0xFF, 0), (swap, 0xFF, 1)]
            self.check(beats == wanted, f"{name}: W beats {[(hex(d), hex(s), l) for d, s, l in beats]}, expected compare {before:#x} then swap {swap:#x}")
        self.check(memory.read64(self.entry) == swap, f"{name}: PTE is {memory.read64(self.entry):#x} after the update, expected {swap:#x}")

        # the data page itself answers
        if write:
            stored = memory.read64(self.data + offset) | memory.read64(self.data + offset + 8) << 64
            self.check(stored == int.from_bytes(data, "little"), f"{name}: data page holds {stored:#x} after the write")
        else:
            words = [int.from_bytes(response.data[index : index + 8], "little") for index in (0, 8)]
            tag = page_tag(self.data >> 12)
            self.check(words == [tag, tag ^ 1], f"{name}: read returned {[hex(word) for word in words]}, not the page at {self.data:#x}")


@pyuvm.test()
class ReadThenWriteLastEntry(LastTableEntry):
    """ADE=1 and a clean leaf at offset 0xff8: the read's A update and the write's D update are WRAP AtomicCompares at the PTE."""

    async def body(self):
        await self.prepare()
        await self.access("read", False)
        await self.access("write after the read", True)


@pyuvm.test()
class WriteLastEntry(LastTableEntry):
    """The same leaf written first: one WRAP AtomicCompare sets A and D together."""

    async def body(self):
        await self.prepare()
        await self.access("first write", True)
