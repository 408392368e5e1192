import pytest
from images import KIB4, READ
from test_model import enable_queues, model_with_directory, submit

from lgn_model.formats import PAGE_SHIFT, PTE_U, Access, Command, DeviceContext, Mode, Opcode

DID = 0x55
VMID = 21
ASID = 22
VA = 0x20_0000_5000
OTHER_VA = 0x20_00E0_0000
FRESH_VA = VA + KIB4
GUEST_TABLES = 0x1000_0000
DATA_GPA = 0x4000_0000


@pytest.fixture
def nested():
    """A nested Sv39 device whose stage-1 leaf table is then moved to a new system page."""
    model, image, directory = model_with_directory(0x02)
    ring, _ = enable_queues(model, image)
    stage2 = image.stage2("sv39x4")
    space, allocator = image.guest_space(stage2, (GUEST_TABLES, GUEST_TABLES + 0x1_0000))
    stage1 = image.stage1("sv39", space, allocator)
    for index, va in enumerate((VA, OTHER_VA, FRESH_VA)):
        gpa = DATA_GPA + index * KIB4
        stage1.map(va, gpa, KIB4, READ | PTE_U)
        stage2.map(gpa, image.data_page(), KIB4, READ | PTE_U)
    directory.set_context(
        DID, DeviceContext(mode=Mode.NESTED, vmid=VMID, asid=ASID, s1_root_ppn=stage1.root_ppn, s2_root_ppn=stage2.root_ppn)
    )
    for va in (VA, OTHER_VA):
        request = Access(va, did=DID)
        model.access_seen(request)
        model.translation_used(request)
    model.reachable_pages()

    # copy the leaf table to a new page, point the stage-2 leaf of its GPA there, and clear the old page
    leaf_table = stage1.pte_address(VA, 0) & ~(KIB4 - 1)
    old_page = space.translate(leaf_table)
    new_page = image.tables.take()
    for offset in range(0, KIB4, 8):
        model.write64(new_page + offset, model.memory.read64(old_page + offset))
    stage2.map(leaf_table, new_page, KIB4, READ | PTE_U)
    for offset in range(0, KIB4, 8):
        model.write64(old_page + offset, 0)
    return model, ring, old_page, new_page


@pytest.mark.parametrize(
    "command",
    [
        Command(Opcode.INVAL_VA, vmid=VMID, address=VA),
        Command(Opcode.INVAL_VA, vmid=VMID, asid=ASID, asid_valid=True, address=OTHER_VA),
        Command(Opcode.INVAL_GPA, vmid=VMID, address=GUEST_TABLES),
        Command(Opcode.INVAL_ASID, vmid=VMID, asid=ASID),
        Command(Opcode.INVAL_VMID, vmid=VMID),
        Command(Opcode.INVAL_ALL),
    ],
)
def test_freed_table_page_unreachable_after_sync(nested, command):
    model, ring, old_page, new_page = nested
    submit(model, ring, command, Command(Opcode.SYNC))
    assert old_page >> PAGE_SHIFT in model.reachable_pages()
    model.sync_completed()
    pages = model.reachable_pages()
    assert old_page >> PAGE_SHIFT not in pages
    assert new_page >> PAGE_SHIFT in pages


@pytest.mark.parametrize(
    "command",
    [
        Command(Opcode.INVAL_CTX, did=DID),
        Command(Opcode.INVAL_VMID, vmid=VMID + 1),
        Command(Opcode.INVAL_VA, vmid=VMID + 1, address=VA),
    ],
)
def test_walk_cache_outside_scope_keeps_old_tables(nested, command):
    model, ring, old_page, _ = nested
    submit(model, ring, command, Command(Opcode.SYNC))
    model.sync_completed()
    assert old_page >> PAGE_SHIFT in model.reachable_pages()


@pytest.mark.parametrize(
    "command, reads",
    [
        (Command(Opcode.INVAL_VA, vmid=VMID, address=OTHER_VA), (15, 15)),
        (Command(Opcode.INVAL_GPA, vmid=VMID, address=GUEST_TABLES), (15, 15)),
        (Command(Opcode.INVAL_ASID, vmid=VMID, asid=ASID), (15, 15)),
        (Command(Opcode.INVAL_VMID, vmid=VMID), (15, 15)),
        (Command(Opcode.INVAL_ALL), (15, 15)),
        (Command(Opcode.INVAL_CTX, did=DID), (1, 15)),
        (Command(Opcode.INVAL_VMID, vmid=VMID + 1), (1, 15)),
    ],
)
def test_walk_after_sync_starts_at_the_root(nested, command, reads):
    model, ring, _, _ = nested
    fresh = Access(FRESH_VA, did=DID)
    submit(model, ring, command, Command(Opcode.SYNC))
    assert model.expected_reads(fresh)[0][0] == 1
    model.sync_completed()
    assert model.expected_reads(fresh)[0] == reads


def test_walk_after_the_invalidation_refills_the_walk_cache(nested):
    model, ring, _, _ = nested
    submit(model, ring, Command(Opcode.INVAL_VMID, vmid=VMID), Command(Opcode.SYNC))
    model.sync_completed()
    request = Access(OTHER_VA, did=DID)
    model.access_seen(request)
    model.translation_used(request)
    assert model.expected_reads(Access(FRESH_VA, did=DID))[0] == (1, 15)
