import pytest

from lgn_model import SV48, SV48X4, VersionedMemory, WalkFault
from lgn_model.formats import PTE_A, PTE_D, PTE_R, PTE_U, PTE_V, PTE_W, Access, Cause, make_pte
from lgn_model.walk import WALK_READ_LIMIT, translate_nested

# stage 2 (Sv48x4) root at PA 0x3000_0000, its tables from 0x3001_0000
# stage 1 (Sv48) tables at GPA 0x10_0000..0x10_3000 on PA pages 0x8000_0000..0x8000_3000
# VA 0x1234_5678_9000 maps to GPA 0x20_0000, which stage 2 maps to PA 0x9000_0000
S2_ROOT = 0x3000_0000
S1_TABLES = [0x10_0000 + 0x1000 * index for index in range(4)]
S1_TABLE_PA = 0x8000_0000
VA = 0x1234_5678_9000
GPA = 0x20_0000
PA = 0x9000_0000
CLEAN_S2 = PTE_V | PTE_R | PTE_W | PTE_U
CLEAN_S1 = PTE_V | PTE_R | PTE_W
RSW = 1 << 8


class NestedTables:
    def __init__(self):
        self.memory = VersionedMemory()
        self.next_page = 0x3001_0000
        self.s2_tables = {}
        self.table_leaves = []
        self.s1_entries = []
        for index, gpa in enumerate(S1_TABLES):
            self.table_leaves.append(self.s2_map(gpa, S1_TABLE_PA + 0x1000 * index))
        for level in range(3, -1, -1):
            entry = self.table_pa(S1_TABLES[3 - level]) + 8 * SV48.index(VA, level)
            self.s1_entries.append(entry)
            if level:
                self.memory.write64(entry, make_pte(S1_TABLES[4 - level] >> 12, PTE_V))
        self.s1_leaf = self.s1_entries[-1]
        self.memory.write64(self.s1_leaf, make_pte(GPA >> 12, CLEAN_S1))
        self.final_leaf = self.s2_map(GPA, PA)

    @staticmethod
    def table_pa(gpa):
        return gpa - S1_TABLES[0] + S1_TABLE_PA

    def s2_path(self, gpa):
        table = S2_ROOT
        entries = []
        for level in range(3, 0, -1):
            entries.append(table + 8 * SV48X4.index(gpa, level))
            key = (level, gpa >> (12 + 9 * level))
            if key not in self.s2_tables:
                self.s2_tables[key] = self.next_page
                self.next_page += 0x1000
                self.memory.write64(entries[-1], make_pte(self.s2_tables[key] >> 12, PTE_V))
            table = self.s2_tables[key]
        entries.append(table + 8 * SV48X4.index(gpa, 0))
        return entries

    def s2_map(self, gpa, pa, flags=CLEAN_S2):
        leaf = self.s2_path(gpa)[-1]
        self.memory.write64(leaf, make_pte(pa >> 12, flags))
        return leaf

    def walk(self, write, ade=True, interference=None):
        access = Access(VA, write=write, priv=True)
        return translate_nested(self.memory, SV48, S1_TABLES[0] >> 12, SV48X4, S2_ROOT >> 12, VA, access, ade=ade, interference=interference)

    def uncached_events(self):
        events = []
        for index, gpa in enumerate(S1_TABLES):
            events += [("read", address) for address in self.s2_path(gpa)]
            events += [("compare", self.table_leaves[index]), ("read", self.s1_entries[index])]
        events += [("read", address) for address in self.s2_path(GPA)]
        return events


@pytest.fixture
def tables():
    return NestedTables()


@pytest.mark.parametrize("write", [False, True])
def test_clean_nested_sv48x4_walk_reads_24_and_makes_seven_compares(tables, write):
    walk, _, s2 = tables.walk(write)
    dirty = PTE_D if write else 0
    assert s2.address == PA
    assert len(walk.reads) == WALK_READ_LIMIT
    assert walk.events == tables.uncached_events() + [
        ("compare", tables.table_leaves[3]),
        ("compare", tables.s1_leaf),
        ("compare", tables.final_leaf),
    ]
    assert walk.updates[4:] == [
        (tables.table_leaves[3], make_pte(S1_TABLE_PA + 0x3000 >> 12, CLEAN_S2 | PTE_A), make_pte(S1_TABLE_PA + 0x3000 >> 12, CLEAN_S2 | PTE_A | PTE_D)),
        (tables.s1_leaf, make_pte(GPA >> 12, CLEAN_S1), make_pte(GPA >> 12, CLEAN_S1 | PTE_A | dirty)),
        (tables.final_leaf, make_pte(PA >> 12, CLEAN_S2), make_pte(PA >> 12, CLEAN_S2 | PTE_A | dirty)),
    ]
    assert [new & (PTE_A | PTE_D) for _, _, new in walk.updates[:3]] == [PTE_A] * 3


def test_early_accessed_bit_precedes_the_table_read(tables):
    walk, _, _ = tables.walk(False)
    for index, leaf in enumerate(tables.table_leaves):
        compare = walk.events.index(("compare", leaf))
        assert walk.events[compare + 1] == ("read", tables.s1_entries[index])


def test_table_page_already_dirty_needs_no_first_update(tables):
    tables.memory.write64(tables.table_leaves[3], make_pte(S1_TABLE_PA + 0x3000 >> 12, CLEAN_S2 | PTE_A | PTE_D))
    walk, _, _ = tables.walk(True)
    assert len(walk.reads) == WALK_READ_LIMIT
    assert [address for _, address in walk.events if _ == "compare"] == tables.table_leaves[:3] + [tables.s1_leaf, tables.final_leaf]


def test_clean_stage1_leaf_alone_still_dirties_its_table_page(tables):
    for index, leaf in enumerate(tables.table_leaves):
        tables.memory.write64(leaf, make_pte(S1_TABLE_PA + 0x1000 * index >> 12, CLEAN_S2 | PTE_A))
    tables.memory.write64(tables.final_leaf, make_pte(PA >> 12, CLEAN_S2 | PTE_A))
    walk, _, _ = tables.walk(False)
    assert [address for kind, address in walk.events if kind == "compare"] == [tables.table_leaves[3], tables.s1_leaf]
    assert walk.updates[0][2] & PTE_D


def test_without_ade_the_first_clean_table_leaf_faults(tables):
    with pytest.raises(WalkFault) as fault:
        tables.walk(True, ade=False)
    assert fault.value.cause == Cause.GUEST_PAGE_FAULT
    assert fault.value.s1_table
    assert fault.value.gpa >> 12 == S1_TABLES[0] >> 12
    assert not fault.value.walk.atomics


def test_fault_after_early_accessed_bits_keeps_them(tables):
    tables.memory.write64(tables.final_leaf, 0)
    with pytest.raises(WalkFault) as fault:
        tables.walk(True)
    assert fault.value.cause == Cause.GUEST_PAGE_FAULT
    assert not fault.value.s1_table
    assert [address for address, _, _ in fault.value.walk.updates] == tables.table_leaves


def test_read_only_table_page_faults_before_the_final_gpa(tables):
    tables.memory.write64(tables.table_leaves[3], make_pte(S1_TABLE_PA + 0x3000 >> 12, PTE_V | PTE_R | PTE_U))
    tables.memory.write64(tables.final_leaf, 0)
    with pytest.raises(WalkFault) as fault:
        tables.walk(False)
    assert fault.value.cause == Cause.GUEST_PAGE_FAULT
    assert fault.value.s1_table
    assert fault.value.gpa >> 12 == S1_TABLES[3] >> 12
    assert len(fault.value.walk.reads) == WALK_READ_LIMIT - 4
    assert [address for address, _, _ in fault.value.walk.updates] == tables.table_leaves


def test_read_only_table_page_is_enough_when_the_leaf_needs_no_update(tables):
    tables.memory.write64(tables.table_leaves[3], make_pte(S1_TABLE_PA + 0x3000 >> 12, PTE_V | PTE_R | PTE_U | PTE_A))
    tables.memory.write64(tables.s1_leaf, make_pte(GPA >> 12, CLEAN_S1 | PTE_A | PTE_D))
    walk, _, s2 = tables.walk(True)
    assert s2.address == PA
    assert [address for kind, address in walk.events if kind == "compare"] == tables.table_leaves[:3] + [tables.final_leaf]


def test_failed_early_compare_rereads_the_table_leaf(tables):
    leaf = tables.table_leaves[1]
    by_other = make_pte(S1_TABLE_PA + 0x1000 >> 12, CLEAN_S2 | PTE_A)
    walk, _, s2 = tables.walk(True, interference={leaf: by_other})
    assert s2.address == PA
    assert walk.failed_compares == 1
    assert len(walk.atomics) == 7
    assert walk.reads[walk.restarts[0]] == leaf
    assert walk.reads_since_restart == 1 + 1 + 5 + 5 + 4
    assert len(walk.reads) == WALK_READ_LIMIT + 1
    assert leaf not in [address for address, _, _ in walk.updates]


def test_failed_first_update_rereads_the_table_leaf_and_the_stage1_leaf(tables):
    leaf = tables.table_leaves[3]
    tables.memory.write64(leaf, make_pte(S1_TABLE_PA + 0x3000 >> 12, CLEAN_S2 | PTE_A))
    by_other = make_pte(S1_TABLE_PA + 0x3000 >> 12, CLEAN_S2 | PTE_A | RSW)
    walk, _, _ = tables.walk(True, interference={leaf: by_other})
    assert walk.failed_compares == 1
    assert walk.reads[walk.restarts[0] :] == [leaf, tables.s1_leaf] + tables.s2_path(GPA)
    assert (leaf, by_other, by_other | PTE_D) in walk.updates


def test_failed_stage1_update_retranslates_the_new_gpa(tables):
    other_gpa, other_pa = 0x40_0000, 0x9100_0000
    other_leaf = tables.s2_map(other_gpa, other_pa)
    by_other = make_pte(other_gpa >> 12, CLEAN_S1)
    walk, _, s2 = tables.walk(True, interference={tables.s1_leaf: by_other})
    assert s2.address == other_pa
    assert walk.reads[walk.restarts[0] :] == [tables.s1_leaf] + tables.s2_path(other_gpa)
    assert [address for address, _, _ in walk.updates][-3:] == [tables.table_leaves[3], tables.s1_leaf, other_leaf]
    assert len(walk.atomics) == 8
    assert tables.final_leaf not in [address for address, _, _ in walk.updates]


def test_failed_final_update_rereads_only_the_final_leaf(tables):
    by_other = make_pte(PA >> 12, CLEAN_S2 | PTE_A)
    walk, _, _ = tables.walk(True, interference={tables.final_leaf: by_other})
    assert walk.reads[walk.restarts[0] :] == [tables.final_leaf]
    assert walk.updates[-1] == (tables.final_leaf, by_other, by_other | PTE_D)


def test_restart_that_finds_the_update_done_makes_no_compare(tables):
    by_other = make_pte(GPA >> 12, CLEAN_S1 | PTE_A | PTE_D)
    walk, _, _ = tables.walk(True, interference={tables.s1_leaf: by_other})
    compares = [address for kind, address in walk.events if kind == "compare"]
    assert compares.count(tables.s1_leaf) == 1
    assert (tables.s1_leaf, by_other, by_other) not in walk.updates
    # the D of the first update stays although the stage-1 leaf was not written
    assert tables.table_leaves[3] in [address for address, _, new in walk.updates if new & PTE_D]


def test_reuse_starts_below_the_deepest_stage2_pointer_already_read(tables):
    access = Access(VA, write=True, priv=True)
    walk, _, s2 = translate_nested(tables.memory, SV48, S1_TABLES[0] >> 12, SV48X4, S2_ROOT >> 12, VA, access, ade=True, reuse=True)
    assert s2.address == PA
    assert len(walk.reads) == 13
    assert walk.reads[-2:] == tables.s2_path(GPA)[2:]
    assert len(walk.atomics) == 7


def test_restart_with_reuse_reads_only_the_final_leaf_again(tables):
    leaf = tables.table_leaves[3]
    tables.memory.write64(leaf, make_pte(S1_TABLE_PA + 0x3000 >> 12, CLEAN_S2 | PTE_A))
    by_other = make_pte(S1_TABLE_PA + 0x3000 >> 12, CLEAN_S2 | PTE_A | RSW)
    access = Access(VA, write=True, priv=True)
    walk, _, _ = translate_nested(
        tables.memory, SV48, S1_TABLES[0] >> 12, SV48X4, S2_ROOT >> 12, VA, access, ade=True, interference={leaf: by_other}, reuse=True
    )
    assert walk.reads[walk.restarts[0] :] == [leaf, tables.s1_leaf, tables.final_leaf]
