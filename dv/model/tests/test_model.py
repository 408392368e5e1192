import pytest
from images import KIB4, MIB2, READ, READ_WRITE, Image

from lgn_model import IommuModel
from lgn_model.formats import (
    PTE_G,
    PTE_U,
    Access,
    Cause,
    Command,
    DeviceContext,
    FaultRecord,
    Irq,
    Mode,
    Opcode,
    PinStatus,
    ProcessEntry,
    Reg,
    make_ddt_entry,
)

DID = 5
PAGE_VA = 0x8040_3000


def model_with_directory(ctrl):
    """A model with its device directory at DDT_BASE and CTRL as given."""
    model = IommuModel()
    image = Image(model)
    directory = image.make_directory()
    model.write_register(Reg.DDT_BASE_LO, directory.base)
    model.write_register(Reg.CTRL, ctrl)
    return model, image, directory


@pytest.fixture
def setup():
    return model_with_directory(0x12)


def stage1_device(setup, did=DID, asid=7, vmid=3, **options):
    model, image, directory = setup
    table = image.stage1("sv39")
    directory.set_context(did, DeviceContext(mode=Mode.S1, vmid=vmid, asid=asid, s1_root_ppn=table.root_ppn, **options))
    return table


def outcome_pas(model, access):
    return sorted(outcome.pa for outcome in model.legal_outcomes(access) if not outcome.fault)


def test_image_layout_is_as_computed(setup):
    model, image, directory = setup
    assert directory.base == 0x1000_0000
    assert directory.context_address(DID) == 0x1000_2140
    assert model.memory.read64(0x1000_0000) == 0x0400_0801


def test_directory_off_terminates_without_record(setup):
    model, _, _ = setup
    model.write_register(Reg.CTRL, 0x10)
    outcome = model.translate(Access(0x1234, did=DID))
    assert outcome.fault and outcome.record is None


def test_bare_passes_the_address(setup):
    model, _, _ = setup
    model.write_register(Reg.CTRL, 0x11)
    assert model.translate(Access(0xABCD_1234_5678, did=99)).pa == 0xABCD_1234_5678
    outcome = model.translate(Access(1 << 48, did=99))
    assert outcome.fault and outcome.record is None


def test_ctrl_reserved_values_are_ignored(setup):
    model, _, _ = setup
    model.write_register(Reg.CTRL, 0x33)
    assert model.read_register(Reg.CTRL) == (0x12, False)


def test_bypass_and_its_address_check(setup):
    model, _, directory = setup
    directory.set_context(DID, DeviceContext(mode=Mode.BYPASS))
    assert model.translate(Access(0x7FFF_0000_1234, did=DID)).pa == 0x7FFF_0000_1234
    outcome = model.translate(Access(0x1_0000_0000_1234, did=DID, write=True))
    assert outcome.cause == Cause.ACCESS_FAULT
    assert outcome.record == FaultRecord(cause=0x12, write=True, did=DID, iova=0x1_0000_0000_1000)
    assert not outcome.stallable


@pytest.mark.parametrize(
    "context, cause",
    [
        (DeviceContext(valid=False), Cause.CTX_INVALID),
        (DeviceContext(mode=5), Cause.CTX_MISCONFIG),
        (DeviceContext(mode=Mode.S1, pide=True, pt_size=21), Cause.CTX_MISCONFIG),
        (DeviceContext(mode=Mode.S1, pide=True, pt_size=9, pt_ppn=0x10001), Cause.CTX_MISCONFIG),
        (DeviceContext(mode=Mode.NESTED, s2_root_ppn=0x10002), Cause.CTX_MISCONFIG),
        (DeviceContext(mode=Mode.S2, s2_root_ppn=0x10001), Cause.CTX_MISCONFIG),
        (DeviceContext(mode=Mode.S1, reserved_words=(0, 0, 0, 0, 1, 0, 0, 0)), Cause.CTX_MISCONFIG),
        (DeviceContext(mode=Mode.S1, reserved_words=(1 << 49, 0, 0, 0, 0, 0, 0, 0)), Cause.CTX_MISCONFIG),
        (DeviceContext(mode=Mode.FAULT_ALL), Cause.FAULT_ALL),
        (DeviceContext(mode=Mode.S1, pide=True, pt_size=1), Cause.PT_INVALID),
    ],
)
def test_context_faults(setup, context, cause):
    model, _, directory = setup
    directory.set_context(DID, context)
    outcome = model.translate(Access(0x1000, did=DID, pid=2))
    assert outcome.cause == cause
    assert outcome.record.cause == cause
    assert not outcome.stallable


def test_stage2_mode_ignores_stage1_fields(setup):
    model, image, directory = setup
    stage2 = image.stage2("sv39x4")
    stage2.map(0x3000, 0x4000_0000, flags=READ | PTE_U)
    directory.set_context(DID, DeviceContext(mode=Mode.S2, pide=True, pt_size=21, pt_ppn=1, s2_root_ppn=stage2.root_ppn))
    assert model.translate(Access(0x3008, did=DID, pid=5)).pa == 0x4000_0008


@pytest.mark.parametrize(
    "context, recorded",
    [
        (DeviceContext(mode=5, suppress=True), False),
        (DeviceContext(mode=Mode.FAULT_ALL, suppress=True), False),
        (DeviceContext(valid=False, suppress=True), True),
    ],
)
def test_suppress_applies_to_valid_contexts(setup, context, recorded):
    model, _, directory = setup
    directory.set_context(DID, context)
    assert (model.translate(Access(0x1000, did=DID)).record is not None) == recorded


def test_missing_directory_entry(setup):
    model, _, _ = setup
    assert model.translate(Access(0x1000, did=0x40)).cause == Cause.DDT_INVALID


def test_directory_entry_reserved_bit(setup):
    model, _, directory = setup
    directory.leaf(DID)
    directory.set_l1(DID, make_ddt_entry(0x10002) | 1 << 5)
    assert model.translate(Access(0x1000, did=DID)).cause == Cause.DDT_INVALID


def test_directory_read_error(setup):
    model, _, directory = setup
    directory.set_context(DID, DeviceContext(mode=Mode.BYPASS))
    model.memory.error_pages.add(0x10002)
    assert model.translate(Access(0x1000, did=DID)).cause == Cause.DIR_ACCESS


def test_process_table_selects_asid_and_root(setup):
    model, image, directory = setup
    process_table = image.process_table(2)
    table = image.stage1("sv39")
    page = image.data_page()
    table.map(PAGE_VA, page, flags=READ | PTE_U)
    process_table.set(3, ProcessEntry(asid=0x55, s1_root_ppn=table.root_ppn))
    process_table.set(2, ProcessEntry(valid=False))
    directory.set_context(DID, DeviceContext(mode=Mode.S1, pide=True, pt_size=2, pt_ppn=process_table.ppn))
    outcome = model.translate(Access(PAGE_VA + 0x10, did=DID, pid=3))
    assert outcome.pa == page + 0x10
    assert outcome.asid == 0x55
    assert model.translate(Access(PAGE_VA, did=DID, pid=2)).cause == Cause.PT_INVALID
    assert model.translate(Access(PAGE_VA, did=DID, pid=4)).cause == Cause.PT_INVALID


def test_stage1_translation_and_record(setup):
    model, image, _ = setup
    table = stage1_device(setup, stall=True)
    page = image.data_page()
    assert page == 0x1_0000_0000
    table.map(PAGE_VA, page, flags=READ)
    assert model.translate(Access(PAGE_VA + 0x123, did=DID, priv=True)).pa == 0x1_0000_0123
    outcome = model.translate(Access(PAGE_VA + 0x123, did=DID, pid=9, write=True, priv=True))
    assert outcome.cause == Cause.S1_PAGE_FAULT
    assert outcome.stallable
    assert outcome.record == FaultRecord(cause=0x10, write=True, priv=True, did=DID, pid=9, iova=PAGE_VA)


def test_suppress_writes_no_record(setup):
    model, _, _ = setup
    stage1_device(setup, stall=True, suppress=True)
    outcome = model.translate(Access(PAGE_VA, did=DID, priv=True))
    assert outcome.cause == Cause.S1_PAGE_FAULT
    assert outcome.record is None and not outcome.stallable


def test_fault_record_encoding():
    record = FaultRecord(cause=0x11, write=True, s1_table=True, did=5, pid=3, iova=0x8040_3000, gpa=0x4_0000_0000)
    assert record.encode() == [0x0000_0300_0500_0911, 0x8040_3000, 0x4_0000_0000, 0]
    stalled = FaultRecord(cause=0x10, stalled=True, stall_tag=0x2A, pide=True)
    assert stalled.encode()[0] == 0x2A_3010
    assert FaultRecord.decode(record.encode()) == record


def test_command_encoding():
    sync = Command(Opcode.SYNC, msi=True, irq=True, msi_data=0xCAFE, msi_address=0x9000_0004)
    assert sync.encode() == [0x0000_CAFE_0000_0309, 0x9000_0004]
    inval = Command(Opcode.INVAL_VA, vmid=3, asid=7, asid_valid=True, address=0x8040_3000)
    assert inval.encode() == [0x0000_0007_0003_0101, 0x8040_3000]
    resume = Command(Opcode.RESUME, retry=True, stall_tag=0x31)
    assert resume.encode() == [0x31_0108, 0]
    pin = Command(Opcode.PIN, write=True, pid_valid=True, did=5, pid=0x12345, address=0x2000)
    assert pin.encode() == [0x0001_2345_0005_0307, 0x2000]
    assert Command.decode(pin.encode()).pid_valid


@pytest.mark.parametrize(
    "words, legal",
    [
        ([0x0000_0007_0003_0101, 0x8040_3000], True),
        ([0x0000_0007_0003_0101, 0x8040_3001], False),
        ([0x0001_0000_0000_0001, 0], False),
        ([0x0000_0000_0000_0106, 0], False),
        ([0x0000_0000_0000_000B, 0], False),
        ([0x0000_0000_0000_0000, 0], False),
        ([0x0000_0000_0000_0009, 0x1_0000_0000_0000], False),
        ([0x0000_0000_0000_0009, 0x9000_0002], False),
        ([0x0000_0000_0040_0008, 0], False),
    ],
)
def test_command_reserved_bits(words, legal):
    assert Command.decode(words).is_legal() == legal


def enable_queues(model, image, cq_log2=4, fq_log2=2):
    ring = image.command_queue(cq_log2)
    model.write_register(Reg.CQ_BASE_LO, ring.base)
    model.write_register(Reg.CQ_SIZE, cq_log2)
    model.write_register(Reg.CQ_CTRL, 1)
    fault_queue = image.fault_queue(fq_log2)
    model.write_register(Reg.FQ_BASE_LO, fault_queue)
    model.write_register(Reg.FQ_SIZE, fq_log2)
    model.write_register(Reg.FQ_CTRL, 1)
    return ring, fault_queue


def submit(model, ring, *commands):
    for command in commands:
        ring.push(command)
    model.write_register(Reg.CQ_TAIL, ring.tail)


def test_illegal_command_halts_the_queue(setup):
    model, image, _ = setup
    ring, _ = enable_queues(model, image)
    ring.push([0x0000_0000_0000_0106, 0])
    ring.push(Command(Opcode.SYNC, msi=True, msi_address=0x9000_0000))
    model.write_register(Reg.CQ_TAIL, ring.tail)
    assert model.read_register(Reg.CQ_HEAD) == (0, False)
    assert model.read_register(Reg.CQ_STATUS) == (0x12, False)
    assert model.irq_status & Irq.CQ_ERR
    assert model.expected_msi == []
    model.write64(ring.base, 0x06)
    model.write_register(Reg.CQ_STATUS, 2)
    assert model.read_register(Reg.CQ_HEAD) == (2, False)
    assert model.expected_msi == [(0x9000_0000, 0, 0)]


def test_sync_completion_and_irq(setup):
    model, image, _ = setup
    ring, _ = enable_queues(model, image)
    submit(model, ring, Command(Opcode.SYNC, irq=True), Command(Opcode.SYNC, msi=True, msi_data=5, msi_address=0x9000_0010))
    assert model.expected_msi == [(0x9000_0010, 5, 1)]
    assert len(model.open_syncs()) == 2
    model.sync_completed()
    assert model.irq_status == Irq.SYNC
    model.write_register(Reg.IRQ_ENABLE, Irq.SYNC)
    assert model.irq_line
    model.write_register(Reg.IRQ_STATUS, Irq.SYNC)
    assert not model.irq_line


def test_invalidate_and_sync_retire_the_old_translation(setup):
    model, image, _ = setup
    ring, _ = enable_queues(model, image)
    table = stage1_device(setup)
    old_page, new_page = image.data_page(), image.data_page()
    table.map(PAGE_VA, old_page, flags=READ)
    access = Access(PAGE_VA, did=DID, priv=True)
    assert outcome_pas(model, access) == [old_page]

    table.map(PAGE_VA, new_page, flags=READ)
    assert outcome_pas(model, access) == [old_page, new_page]

    submit(model, ring, Command(Opcode.INVAL_VA, vmid=3, asid=7, asid_valid=True, address=PAGE_VA), Command(Opcode.SYNC))
    assert outcome_pas(model, access) == [old_page, new_page]
    model.sync_completed()
    assert outcome_pas(model, access) == [new_page]


def test_invalidate_other_address_retires_nothing(setup):
    model, image, _ = setup
    ring, _ = enable_queues(model, image)
    table = stage1_device(setup)
    old_page, new_page = image.data_page(), image.data_page()
    table.map(PAGE_VA, old_page, flags=READ)
    access = Access(PAGE_VA, did=DID, priv=True)
    model.legal_outcomes(access)
    table.map(PAGE_VA, new_page, flags=READ)
    submit(model, ring, Command(Opcode.INVAL_VA, vmid=3, address=PAGE_VA + KIB4), Command(Opcode.SYNC))
    model.sync_completed()
    assert outcome_pas(model, access) == [old_page, new_page]


def test_superpage_invalidated_by_any_address_inside(setup):
    model, image, _ = setup
    ring, _ = enable_queues(model, image)
    table = stage1_device(setup)
    old_page = image.data_page(MIB2, tag=False)
    new_page = image.data_page()
    table.map(0x4000_0000, old_page, MIB2, READ)
    access = Access(0x4000_0000 + 0x5_4321, did=DID, priv=True)
    assert outcome_pas(model, access) == [old_page + 0x5_4321]
    table.set_entry(0x4000_0000, 1, 0)
    table.map(0x4005_4000, new_page, KIB4, READ)
    submit(model, ring, Command(Opcode.INVAL_VA, vmid=3, address=0x401F_F000), Command(Opcode.SYNC))
    model.sync_completed()
    assert outcome_pas(model, access) == [new_page + 0x321]


def test_asid_scoped_invalidation_keeps_global_entries(setup):
    model, image, _ = setup
    ring, _ = enable_queues(model, image)
    table = stage1_device(setup)
    old_page, new_page = image.data_page(), image.data_page()
    table.map(PAGE_VA, old_page, flags=READ | PTE_G)
    access = Access(PAGE_VA, did=DID, priv=True)
    model.legal_outcomes(access)
    table.map(PAGE_VA, new_page, flags=READ | PTE_G)
    submit(model, ring, Command(Opcode.INVAL_VA, vmid=3, asid=7, asid_valid=True, address=PAGE_VA), Command(Opcode.SYNC))
    model.sync_completed()
    assert outcome_pas(model, access) == [old_page, new_page]
    submit(model, ring, Command(Opcode.INVAL_ASID, vmid=3, asid=7), Command(Opcode.SYNC))
    model.sync_completed()
    assert outcome_pas(model, access) == [old_page, new_page]
    submit(model, ring, Command(Opcode.INVAL_VA, vmid=3, address=PAGE_VA), Command(Opcode.SYNC))
    model.sync_completed()
    assert outcome_pas(model, access) == [new_page]


def test_context_invalidation_leaves_tlb_entries(setup):
    model, image, directory = setup
    ring, _ = enable_queues(model, image)
    table = stage1_device(setup)
    old_page, new_page = image.data_page(), image.data_page()
    table.map(PAGE_VA, old_page, flags=READ)
    access = Access(PAGE_VA, did=DID, priv=True)
    model.legal_outcomes(access)
    other = image.stage1("sv39")
    other.map(PAGE_VA, new_page, flags=READ)
    directory.set_context(DID, DeviceContext(mode=Mode.S1, vmid=3, asid=7, s1_root_ppn=other.root_ppn))
    submit(model, ring, Command(Opcode.INVAL_CTX, did=DID), Command(Opcode.SYNC))
    model.sync_completed()
    assert outcome_pas(model, access) == [old_page, new_page]
    submit(model, ring, Command(Opcode.INVAL_ASID, vmid=3, asid=7), Command(Opcode.SYNC))
    model.sync_completed()
    assert outcome_pas(model, access) == [new_page]


def test_mode_change_to_bypass_after_context_invalidation(setup):
    model, image, directory = setup
    ring, _ = enable_queues(model, image)
    table = stage1_device(setup)
    page = image.data_page()
    table.map(PAGE_VA, page, flags=READ)
    access = Access(PAGE_VA, did=DID, priv=True)
    model.legal_outcomes(access)
    directory.set_context(DID, DeviceContext(mode=Mode.BYPASS))
    assert outcome_pas(model, access) == sorted([page, PAGE_VA])
    submit(model, ring, Command(Opcode.INVAL_CTX, did=DID, pid_valid=True, pid=1), Command(Opcode.SYNC))
    model.sync_completed()
    assert outcome_pas(model, access) == sorted([page, PAGE_VA])
    submit(model, ring, Command(Opcode.INVAL_CTX, did=DID), Command(Opcode.SYNC))
    model.sync_completed()
    assert outcome_pas(model, access) == [PAGE_VA]


def test_two_devices_of_one_guest_keep_their_own_tables(setup):
    model, image, _ = setup
    camera = stage1_device(setup, did=DID, asid=1)
    display = stage1_device(setup, did=DID + 1, asid=2)
    camera_page, display_page = image.data_page(), image.data_page()
    camera.map(PAGE_VA, camera_page, flags=READ)
    display.map(PAGE_VA, display_page, flags=READ)
    assert outcome_pas(model, Access(PAGE_VA, did=DID, priv=True)) == [camera_page]
    assert outcome_pas(model, Access(PAGE_VA, did=DID + 1, priv=True)) == [display_page]


def test_nested_and_gpa_invalidation(setup):
    model, image, directory = setup
    ring, _ = enable_queues(model, image)
    stage2 = image.stage2("sv39x4")
    space, gpa_tables = image.guest_space(stage2, (0x0100_0000, 0x0101_0000))
    stage1 = image.stage1("sv39", space, gpa_tables)
    old_page, new_page = image.data_page(), image.data_page()
    stage1.map(PAGE_VA, 0x2000_0000, flags=READ)
    stage2.map(0x2000_0000, old_page, flags=READ | PTE_U)
    directory.set_context(
        DID, DeviceContext(mode=Mode.NESTED, vmid=9, asid=4, s1_root_ppn=stage1.root_ppn, s2_root_ppn=stage2.root_ppn)
    )
    access = Access(PAGE_VA + 8, did=DID, priv=True)
    outcome = model.translate(access)
    assert outcome.pa == old_page + 8
    assert outcome.gpa_page == 0x2000_0000
    stage2.map(0x2000_0000, new_page, flags=READ | PTE_U)
    submit(model, ring, Command(Opcode.INVAL_GPA, vmid=9, address=0x2000_0000), Command(Opcode.SYNC))
    assert outcome_pas(model, access) == [old_page + 8, new_page + 8]
    model.sync_completed()
    assert outcome_pas(model, access) == [new_page + 8]


def test_nested_fault_on_stage1_table_record(setup):
    model, image, directory = setup
    stage2 = image.stage2("sv39x4")
    space, gpa_tables = image.guest_space(stage2, (0x0100_0000, 0x0101_0000))
    stage1 = image.stage1("sv39", space, gpa_tables)
    stage1.map(PAGE_VA, 0x2000_0000, flags=READ)
    leaf_table_gpa = stage1.pte_address(PAGE_VA, 0) & ~0xFFF
    stage2.set_entry(leaf_table_gpa, 0, 0)
    directory.set_context(
        DID,
        DeviceContext(mode=Mode.NESTED, vmid=9, asid=4, s1_root_ppn=stage1.root_ppn, s2_root_ppn=stage2.root_ppn),
    )
    outcome = model.translate(Access(PAGE_VA, did=DID, priv=True))
    assert outcome.cause == Cause.GUEST_PAGE_FAULT
    assert outcome.record.s1_table
    assert outcome.record.gpa == leaf_table_gpa == 0x0100_2000



@pytest.mark.parametrize("s2_format, gpa", [("sv39x4", (1 << 50) | 0x3000), ("sv48x4", (1 << 50) | 0x3000), ("sv48x4", (1 << 56) - 0x1000)])
def test_guest_page_fault_keeps_the_whole_gpa(setup, s2_format, gpa):
    model, image, directory = setup
    stage2 = image.stage2(s2_format)
    space, gpa_tables = image.guest_space(stage2, (0x0100_0000, 0x0101_0000))
    stage1 = image.stage1("sv39", space, gpa_tables)
    stage1.map(PAGE_VA, gpa, flags=READ)
    directory.set_context(
        DID,
        DeviceContext(
            mode=Mode.NESTED, s2_sv48=s2_format == "sv48x4", vmid=9, asid=4, s1_root_ppn=stage1.root_ppn, s2_root_ppn=stage2.root_ppn
        ),
    )
    outcome = model.translate(Access(PAGE_VA + 0x18, did=DID, priv=True))
    assert outcome.cause == Cause.GUEST_PAGE_FAULT
    assert not outcome.record.s1_table
    assert outcome.record.gpa == gpa
    assert outcome.record.encode()[2] == gpa

def test_pin_limit_per_set(setup):
    model, image, _ = setup
    ring, _ = enable_queues(model, image)
    table = stage1_device(setup)
    for index in range(3):
        table.map(0x1000_0000 + index * MIB2, image.data_page(), flags=READ | PTE_U)
    table.map(0x1000_1000, image.data_page(), flags=READ | PTE_U)
    results = []
    for address in (0x1000_0000, 0x1020_0000, 0x1040_0000, 0x1000_1000, 0x7000_0000):
        submit(model, ring, Command(Opcode.PIN, did=DID, address=address))
        results.append(model.read_register(Reg.CQ_STATUS)[0] >> 8 & 3)
    assert results == [PinStatus.OK, PinStatus.OK, PinStatus.LIMIT, PinStatus.OK, PinStatus.FAULT]
    submit(model, ring, Command(Opcode.INVAL_ALL))
    submit(model, ring, Command(Opcode.PIN, did=DID, address=0x1040_0000))
    assert model.pin_status == PinStatus.OK


def test_fault_queue_overflow(setup):
    model, image, _ = setup
    enable_queues(model, image, fq_log2=1)
    stage1_device(setup)
    outcome = model.translate(Access(PAGE_VA, did=DID, priv=True))
    first = model.record_fault(outcome)
    assert first is not None
    assert model.read_register(Reg.FQ_TAIL) == (1, False)
    assert model.record_fault(outcome) is None
    assert model.read_register(Reg.FQ_STATUS) == (1, False)
    assert model.irq_status == Irq.FAULT | Irq.FQ_OVF
    model.write_register(Reg.FQ_HEAD, 1)
    assert model.record_fault(outcome) is not None
    assert model.read_register(Reg.FQ_TAIL) == (0, False)


def test_stalled_record_and_resume(setup):
    model, image, _ = setup
    enable_queues(model, image)
    stage1_device(setup, stall=True)
    outcome = model.translate(Access(PAGE_VA, did=DID, priv=True))
    record = model.record_fault(outcome, stall_tag=0x13)
    assert record.stalled and record.stall_tag == 0x13
    assert model.resume(0x13, True) == ("retry", 0x13)
    assert model.resume(0x13, True) is None
    model.record_fault(outcome, stall_tag=0x14)
    model.write_register(Reg.RESUME, 0x14 << 8)
    assert 0x14 not in model.stalled


def test_register_reset_values_and_access():
    model = IommuModel()
    assert model.read_register(Reg.ID) == (0x4C47_4E01, False)
    assert model.read_register(Reg.CAP) == (0x8_03F4, False)
    assert model.read_register(Reg.VERSION) == (0x101, False)
    assert model.read_register(Reg.CTRL) == (0x10, False)
    assert model.read_register(Reg.PWR_CTRL) == (0x1000, False)
    assert model.write_register(Reg.ID, 0) is True
    assert model.write_register(Reg.VERSION, 0xFFFF_FFFF) is True
    assert model.read_register(Reg.VERSION) == (0x101, False)
    assert model.write_register(Reg.CQ_HEAD, 1) is True
    assert model.read_register(0x018) == (0, True)
    assert model.write_register(0x0FC, 1) is True
    model.write_register(Reg.DDT_BASE_LO, 0xFFFF_FFFF)
    assert model.read_register(Reg.DDT_BASE_LO) == (0xFFFF_E000, False)


def test_hardware_update_is_legal_for_a_write(setup):
    model, image, _ = setup
    table = stage1_device(setup, ade=True)
    page = image.data_page()
    entry = table.map(PAGE_VA, page, flags=READ_WRITE & ~0xC0)
    outcome = model.translate(Access(PAGE_VA, did=DID, write=True, priv=True))
    assert outcome.updates == ((entry, outcome.updates[0][1], outcome.updates[0][1] | 0xC0),)


def test_reachable_pages(setup):
    model, image, _ = setup
    table = stage1_device(setup)
    table.map(PAGE_VA, image.data_page(), flags=READ)
    pages = model.reachable_pages()
    assert {0x10000, 0x10001, 0x10002} <= pages
    assert table.table_pages <= pages
    assert 0x100000 not in pages


def test_stale_faults_are_not_legal(setup):
    model, image, _ = setup
    table = stage1_device(setup)
    page = image.data_page()
    table.map(PAGE_VA, page, flags=READ)
    outcomes = model.legal_outcomes(Access(PAGE_VA, did=DID, priv=True))
    assert [outcome.pa for outcome in outcomes] == [page]


def test_walk_cache_may_pair_an_old_pointer_with_a_current_leaf(setup):
    model, image, _ = setup
    ring, _ = enable_queues(model, image)
    table = stage1_device(setup)
    first, second, third = image.data_page(), image.data_page(), image.data_page()
    table.map(PAGE_VA, first, flags=READ)
    access = Access(PAGE_VA, did=DID, priv=True)
    model.legal_outcomes(access)
    old_leaf = table.pte_address(PAGE_VA, 0)
    new_table = image.tables.take()
    model.write64(table.pte_address(PAGE_VA, 1), (new_table >> 12) << 10 | 1)
    model.write64(new_table + (old_leaf & 0xFFF), (second >> 12) << 10 | 0x43)
    model.write64(old_leaf, (third >> 12) << 10 | 0x43)
    assert outcome_pas(model, access) == [first, second, third]
    submit(model, ring, Command(Opcode.INVAL_VA, vmid=3, address=PAGE_VA + KIB4), Command(Opcode.SYNC))
    model.sync_completed()
    assert outcome_pas(model, access) == [first, second]
    submit(model, ring, Command(Opcode.INVAL_VA, vmid=3, address=PAGE_VA), Command(Opcode.SYNC))
    model.sync_completed()
    assert outcome_pas(model, access) == [second]


def test_reset_forgets_older_tables(setup):
    model, image, directory = setup
    table = stage1_device(setup)
    old_page, new_page = image.data_page(), image.data_page()
    table.map(PAGE_VA, old_page, flags=READ)
    access = Access(PAGE_VA, did=DID, priv=True)
    model.legal_outcomes(access)
    table.map(PAGE_VA, new_page, flags=READ)
    model.reset()
    model.write_register(Reg.DDT_BASE_LO, directory.base)
    model.write_register(Reg.CTRL, 0x12)
    assert outcome_pas(model, access) == [new_page]


def test_fault_msi_after_an_error_response(setup):
    model, _, _ = setup
    model.write_register(Reg.IRQ_ENABLE, Irq.FAULT | Irq.FQ_OVF | Irq.FQ_WERR)
    model.write_register(Reg.FQ_CTRL, 3)
    model.raise_irq(Irq.FAULT)
    assert model.fault_msis == 1

    # software clears the bits while the MSI is in flight, and the MSI fails
    model.write_register(Reg.IRQ_STATUS, 0x1F)
    model.fault_msi_error()
    assert model.fault_msis == 1
    assert model.read_register(Reg.IRQ_STATUS) == (Irq.FQ_WERR, False)
    assert model.read_register(Reg.FQ_STATUS) == (2, False)
    assert not model.irq_line

    # a clear that leaves a bit set keeps the block
    model.raise_irq(Irq.FAULT)
    model.write_register(Reg.IRQ_STATUS, Irq.FAULT)
    model.raise_irq(Irq.FAULT)
    assert model.fault_msis == 1

    # the clear after the error allows the next MSI
    model.write_register(Reg.IRQ_STATUS, 0x1F)
    model.write_register(Reg.FQ_STATUS, 3)
    model.raise_irq(Irq.FAULT)
    assert model.fault_msis == 2
    model.raise_irq(Irq.FQ_OVF)
    assert model.fault_msis == 2


def test_fault_bits_send_no_msi_in_wired_mode(setup):
    model, _, _ = setup
    model.write_register(Reg.IRQ_ENABLE, Irq.FAULT)
    model.write_register(Reg.FQ_CTRL, 1)
    model.raise_irq(Irq.FAULT)
    assert model.fault_msis == 0 and model.irq_line


def test_port_counters_count_every_handshake(setup):
    model, image, _ = setup
    table = stage1_device(setup)
    table.map(PAGE_VA, image.data_page(), flags=READ)
    read = Access(PAGE_VA + 0x10, did=DID, priv=True)
    write = Access(PAGE_VA + 0x20, did=DID, priv=True, write=True)
    unmapped = Access(PAGE_VA + 0x1000, did=DID, priv=True)
    assert not model.port_handshake(2, False, read)
    model.port_counters.used(2, False, read)
    assert model.port_handshake(2, False, read)
    assert not model.port_handshake(2, True, write)
    assert not model.port_handshake(2, False, unmapped)
    assert model.port_handshake(2, False, read)
    assert model.predicted_counter(0x108) == 5
    assert model.predicted_counter(0x118) == 2
    assert model.predicted_counter(0x100) == 0
    model.write_register(0x108, 0x1234)
    assert model.predicted_counter(0x108) == 0
    assert model.predicted_counter(0x118) == 2
    model.port_counters.add(0x118, 0xFFFF_FFFF)
    assert model.predicted_counter(0x118) == 1
