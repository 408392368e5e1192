import pytest
from images import GIB1, KIB4, MIB2, READ_WRITE
from test_model import enable_queues, model_with_directory, submit

from lgn_model.formats import PTE_A, PTE_D, PTE_R, PTE_U, PTE_W, Access, Command, DeviceContext, Mode, Opcode, PinStatus

DID = 6
VMID = 4
ASID = 9
PAGE = 0x0240_0000
HUGE = 0x10_0000_0000
CLEAN = PTE_R | PTE_W | PTE_A | PTE_U


@pytest.fixture
def block():
    model, image, directory = model_with_directory(0x02)
    ring, _ = enable_queues(model, image)
    table = image.stage1("sv39")
    directory.set_context(DID, DeviceContext(mode=Mode.S1, ade=True, vmid=VMID, asid=ASID, s1_root_ppn=table.root_ppn))
    return model, image, ring, table


def access(va, write=False, offset=0x40):
    return Access(va + offset, did=DID, write=write)


def use(model, request):
    """One access that the block answers alone: its walk's A/D updates land in memory, then its translation is used."""
    outcome = model.translate(request)
    assert not outcome.fault
    model.access_seen(request)
    for address, _, swap in outcome.updates:
        model.hardware_update(address, swap)
    model.translation_used(request)
    return outcome


def pin(model, ring, va, write=False):
    submit(model, ring, Command(Opcode.PIN, did=DID, address=va, write=write))
    return model.pin_status


def test_read_fills_a_clean_entry_and_the_write_walks_once(block):
    model, image, _, table = block
    leaf = table.map(PAGE, image.data_page(), KIB4, CLEAN)
    read = use(model, access(PAGE))
    assert not read.dirty
    assert model.expected_reads(access(PAGE, offset=0x80)) == ((0, 0), (0, 0))
    assert model.expected_reads(access(PAGE, write=True)) == ((1, 3), (0, 0))
    write = use(model, access(PAGE, write=True))
    assert write.dirty and [address for address, _, _ in write.updates] == [leaf]
    assert model.memory.read64(leaf) & PTE_D
    for _ in range(3):
        assert model.expected_reads(access(PAGE, write=True, offset=0x100)) == ((0, 0), (0, 0))
        use(model, access(PAGE, write=True, offset=0x100))
    assert model.expected_reads(access(PAGE, offset=0x200)) == ((0, 0), (0, 0))


def test_dirty_leaf_fills_an_entry_that_writes_hit(block):
    model, image, _, table = block
    table.map(PAGE, image.data_page(), KIB4, READ_WRITE | PTE_U)
    assert use(model, access(PAGE)).dirty
    assert model.expected_reads(access(PAGE, write=True)) == ((0, 0), (0, 0))


def test_read_after_the_write_keeps_the_entry_dirty(block):
    model, image, _, table = block
    table.map(PAGE, image.data_page(), KIB4, CLEAN)
    use(model, access(PAGE))
    use(model, access(PAGE, write=True))
    use(model, access(PAGE, offset=0x300))
    assert model.expected_reads(access(PAGE, write=True)) == ((0, 0), (0, 0))


def test_write_behind_an_unsettled_invalidation_may_leave_the_clean_entry(block):
    model, image, ring, table = block
    table.map(PAGE, image.data_page(), KIB4, CLEAN)
    write = access(PAGE, write=True)
    stamp = model.access_seen(write)
    submit(model, ring, Command(Opcode.INVAL_VA, vmid=VMID, address=PAGE), Command(Opcode.SYNC))
    model.sync_completed()
    use(model, access(PAGE))
    assert model.expected_reads(access(PAGE, write=True, offset=0x80)) == ((1, 3), (0, 0))
    # the write's walk may have been stale and filled nothing, so the clean entry may remain
    model.translation_used(write, stamp=stamp)
    assert model.expected_reads(access(PAGE, write=True, offset=0x80)) == ((0, 3), (0, 0))
    use(model, access(PAGE, write=True, offset=0xC0))
    assert model.expected_reads(access(PAGE, write=True, offset=0x80)) == ((0, 0), (0, 0))


def test_clean_superpage_walks_once_for_its_first_write(block):
    model, image, _, table = block
    frame = image.data_page(GIB1, tag=False)
    leaf = table.map(HUGE, frame, GIB1, CLEAN)
    use(model, access(HUGE + 5 * KIB4))
    assert model.expected_reads(access(HUGE + 5 * KIB4, write=True)) == ((1, 1), (0, 0))
    write = use(model, access(HUGE + 5 * KIB4, write=True))
    assert [address for address, _, _ in write.updates] == [leaf]
    assert model.expected_reads(access(HUGE + 5 * KIB4, write=True, offset=0x80)) == ((0, 0), (0, 0))


def test_nested_entry_is_dirty_only_with_both_leaves_dirty(block):
    model, image, _, _ = block
    directory = image.directory
    stage2 = image.stage2("sv39x4")
    space, gpa_tables = image.guest_space(stage2, (0x0100_0000, 0x0101_0000))
    stage1 = image.stage1("sv39", space, gpa_tables)
    did = DID + 1
    directory.set_context(
        did, DeviceContext(mode=Mode.NESTED, ade=True, vmid=VMID + 2, asid=ASID, s1_root_ppn=stage1.root_ppn, s2_root_ppn=stage2.root_ppn)
    )
    stage1.map(PAGE, 0x2000_0000, KIB4, READ_WRITE | PTE_U)
    s2_leaf = stage2.map(0x2000_0000, image.data_page(), KIB4, CLEAN)
    read = Access(PAGE + 0x10, did=did)
    write = Access(PAGE + 0x20, did=did, write=True)
    outcome = model.translate(read)
    assert not outcome.dirty
    model.access_seen(read)
    model.translation_used(read)
    low, high = model.expected_reads(write)[0]
    assert low >= 1 and high == len(model.translate(write).reads)
    outcome = model.translate(write)
    assert outcome.dirty and s2_leaf in [address for address, _, _ in outcome.updates]
    for address, _, swap in outcome.updates:
        model.hardware_update(address, swap)
    model.access_seen(write)
    model.translation_used(write)
    assert model.expected_reads(Access(PAGE + 0x30, did=did, write=True)) == ((0, 0), (0, 0))


def test_write_to_a_clean_pin_walks_once_and_keeps_one_pin(block):
    model, image, ring, table = block
    pages = [PAGE + index * MIB2 for index in range(4)]
    for va in pages:
        table.map(va, image.data_page(), KIB4, CLEAN)
    assert pin(model, ring, pages[0]) == PinStatus.OK
    assert model.expected_reads(access(pages[0])) == ((0, 0), (0, 0))
    assert model.expected_reads(access(pages[0], write=True)) == ((1, 3), (0, 0))
    use(model, access(pages[0], write=True))
    assert model.expected_reads(access(pages[0], write=True, offset=0x80)) == ((0, 0), (0, 0))
    assert len(model.pins) == 1 and not model.pins[0].clean
    assert pin(model, ring, pages[1]) == PinStatus.OK
    assert pin(model, ring, pages[2]) == PinStatus.LIMIT


def test_write_pin_on_a_clean_pin_is_already_pinned(block):
    model, image, ring, table = block
    pages = [PAGE + index * MIB2 for index in range(3)]
    for va in pages:
        table.map(va, image.data_page(), KIB4, CLEAN)
    assert pin(model, ring, pages[0]) == PinStatus.OK
    assert pin(model, ring, pages[1]) == PinStatus.OK
    assert model.expected_reads(access(pages[0], write=True)) == ((1, 3), (0, 0))
    assert pin(model, ring, pages[0], write=True) == PinStatus.OK
    assert model.expected_reads(access(pages[0], write=True)) == ((0, 0), (0, 0))
    assert pin(model, ring, pages[2]) == PinStatus.LIMIT
    assert len(model.pins) == 2


def test_read_pin_of_a_written_page_pins_a_dirty_entry(block):
    model, image, ring, table = block
    table.map(PAGE, image.data_page(), KIB4, CLEAN)
    use(model, access(PAGE))
    use(model, access(PAGE, write=True))
    assert pin(model, ring, PAGE) == PinStatus.OK
    assert model.pins[0].dirty and not model.pins[0].clean
    assert model.expected_reads(access(PAGE, write=True)) == ((0, 0), (0, 0))


def test_pin_of_a_mapped_page_ends_ok_or_limit(block):
    model, image, ring, table = block
    pages = [PAGE + index * MIB2 for index in range(3)]
    for va in pages:
        table.map(va, image.data_page(), KIB4, CLEAN)
    read_only = PAGE + KIB4
    table.map(read_only, image.data_page(), KIB4, PTE_R | PTE_A | PTE_U)
    statuses = [pin(model, ring, va, write) for va in pages for write in (False, True)]
    assert statuses == [PinStatus.OK, PinStatus.OK, PinStatus.OK, PinStatus.OK, PinStatus.LIMIT, PinStatus.LIMIT]
    assert pin(model, ring, read_only) == PinStatus.OK
    assert pin(model, ring, read_only, write=True) == PinStatus.FAULT
    assert pin(model, ring, PAGE + 2 * KIB4) == PinStatus.FAULT
