import pytest
from images import KIB4, READ_WRITE
from test_model import model_with_directory

from lgn_model import IommuModel
from lgn_model.formats import (
    PTE_V,
    Access,
    Cause,
    Command,
    CommandError,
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
    page_record_reserved_bits,
)
from lgn_model.page_requests import DROP, PRQ_AUTO, PRQ_RECORD, RECORD

DID = 0x21
PAGE_VA = 0x8040_3000


@pytest.fixture
def setup():
    return model_with_directory(0x12)


def device(setup, did=DID, pre=True, **options):
    model, image, directory = setup
    table = image.stage1("sv39")
    directory.set_context(did, DeviceContext(mode=Mode.S1, vmid=3, asid=7, s1_root_ppn=table.root_ppn, pre=pre, **options))
    return table


def page_ring(setup, log2=3, enable=True):
    model, image, _ = setup
    base = image.fault_queue(log2)
    model.write_register(Reg.PQ_BASE_LO, base)
    model.write_register(Reg.PQ_SIZE, log2)
    if enable:
        model.write_register(Reg.PQ_CTRL, 1)
    return base


def command_ring(setup, log2=4):
    model, image, _ = setup
    ring = image.command_queue(log2)
    model.write_register(Reg.CQ_BASE_LO, ring.base)
    model.write_register(Reg.CQ_SIZE, log2)
    model.write_register(Reg.CQ_CTRL, 1)
    return ring


def submit(model, ring, *commands):
    for command in commands:
        ring.push(command)
    model.write_register(Reg.CQ_TAIL, ring.tail)


def request(page=PAGE_VA >> 12, group=5, last=True, **fields):
    return PageRequest(did=fields.pop("did", DID), page=page, group=group, last=last, **fields)


def record_of(model, port, item):
    """Issue and acknowledge the record of the port's oldest request, as the block would."""
    pages = model.page_requests
    slot = (model.registers[Reg.PQ_TAIL] + len(pages.live_records())) % pages.entries
    address = pages.base + 32 * slot
    errors = pages.record_issued(port, address, item.record(port))
    return address, errors


# record format


def test_record_layout():
    item = PageRequest(
        did=0xBEEF, page=0xF_1234_5678_9ABC, pid=0x9_8765, pid_valid=True, read=True, write=True, exec=False, priv=True, group=0x1A5, last=True
    )
    words = item.record(2)
    assert words[0] == 0x1 | 0x2 | 0x8 | 0x10 | 0x20 | 2 << 8 | 0xBEEF << 16 | 0x9_8765 << 32 | 0x1A5 << 52
    assert words[1] == 0xF_1234_5678_9ABC << 12
    assert words[2:] == [0, 0]
    assert page_record_reserved_bits(words) == 0
    assert PageRequest.from_record(words) == (2, item)


def test_record_keeps_the_pid_without_pid_valid():
    item = request(pid=0x1234, pid_valid=False, exec=True, read=False)
    words = item.record(3)
    assert words[0] >> 32 & 0xFFFFF == 0x1234
    assert not words[0] >> 5 & 1
    assert words[0] & 0xF == 0x4
    assert words[0] >> 8 & 3 == 3


def test_reserved_record_bits_are_found():
    words = request().record(0)
    assert page_record_reserved_bits([words[0] | 1 << 6, words[1], 0, 0])
    assert page_record_reserved_bits([words[0], words[1] | 1, 0, 0])
    assert page_record_reserved_bits([words[0], words[1], 0, 1])


# rule 1: recorded


def test_record_moves_the_tail_after_its_acknowledgement(setup):
    model, _, _ = setup
    device(setup)
    base = page_ring(setup)
    model.write_register(Reg.IRQ_ENABLE, Irq.PRQ)
    pages = model.page_requests
    pages.request(1, request())
    address, errors = record_of(model, 1, request())
    assert errors == []
    assert address == base
    assert model.read_register(Reg.PQ_TAIL) == (0, False)
    assert model.read_register(Reg.PQ_STATUS) == (4, False)
    assert pages.record_acknowledged(True) == []
    assert model.read_register(Reg.PQ_TAIL) == (1, False)
    assert model.read_register(Reg.PQ_STATUS) == (0, False)
    assert model.irq_status & Irq.PRQ
    assert model.irq_line
    assert model.predicted_counter(PRQ_RECORD) == 1
    assert model.predicted_counter(PRQ_AUTO) == 0
    assert pages.records == [(base, 1, request())]


def test_records_take_consecutive_slots(setup):
    model, _, _ = setup
    device(setup)
    base = page_ring(setup)
    pages = model.page_requests
    for port in (2, 0, 3):
        pages.request(port, request(group=port))
    addresses = []
    for port in (0, 3, 2):
        address, errors = record_of(model, port, request(group=port))
        assert errors == []
        addresses.append(address)
    assert addresses == [base, base + 32, base + 64]
    for _ in range(3):
        assert pages.record_acknowledged(True) == []
    assert model.registers[Reg.PQ_TAIL] == 3


def test_record_for_another_request_is_an_error(setup):
    model, _, _ = setup
    device(setup)
    page_ring(setup)
    model.page_requests.request(0, request(group=1))
    _, errors = record_of(model, 0, request(group=2))
    assert errors


def test_record_of_a_disabled_context_is_an_error(setup):
    model, _, _ = setup
    device(setup, pre=False)
    page_ring(setup)
    model.page_requests.request(0, request())
    _, errors = record_of(model, 0, request())
    assert errors


# rule 2: ring full


def test_full_ring_answers_last_and_drops_the_rest(setup):
    model, _, _ = setup
    device(setup)
    page_ring(setup, log2=1)
    model.write_register(Reg.IRQ_ENABLE, Irq.PQ_OVF)
    pages = model.page_requests
    pages.request(0, request(group=1))
    assert record_of(model, 0, request(group=1))[1] == []
    assert pages.record_acknowledged(True) == []
    pages.request(0, request(group=2, last=False))
    pages.request(0, request(group=2, last=True))
    seen = request(group=2).response(ResponseCode.SUCCESS)
    assert pages.response_seen(0, seen) == []
    assert [decision.kind for _, _, decision in pages.taken] == [RECORD, DROP, "answer"]
    assert model.read_register(Reg.PQ_STATUS) == (1, False)
    assert model.irq_status & Irq.PQ_OVF
    assert model.predicted_counter(PRQ_AUTO) == 1
    model.write_register(Reg.PQ_STATUS, 1)
    assert model.read_register(Reg.PQ_STATUS) == (0, False)


def test_software_head_frees_a_slot(setup):
    model, _, _ = setup
    device(setup)
    page_ring(setup, log2=1)
    pages = model.page_requests
    pages.request(0, request(group=1))
    record_of(model, 0, request(group=1))
    pages.record_acknowledged(True)
    assert pages.free() == 0
    model.write_register(Reg.PQ_HEAD, 1)
    assert pages.free() == 1
    pages.request(0, request(group=2))
    address, errors = record_of(model, 0, request(group=2))
    assert errors == []
    assert address == pages.base + 32


def test_records_in_flight_count_against_free_slots(setup):
    model, _, _ = setup
    device(setup)
    page_ring(setup, log2=1)
    pages = model.page_requests
    pages.request(0, request(group=1))
    record_of(model, 0, request(group=1))
    pages.request(1, request(group=2))
    assert pages.response_seen(1, request(group=2).response(ResponseCode.SUCCESS)) == []
    assert pages.overflow


# rule 3: disabled or stopped ring


@pytest.mark.parametrize("last", [True, False])
def test_disabled_ring(setup, last):
    model, _, _ = setup
    device(setup)
    page_ring(setup, enable=False)
    pages = model.page_requests
    pages.request(0, request(last=last))
    if last:
        assert pages.response_seen(0, request().response(ResponseCode.FAILURE)) == []
    else:
        assert pages.settle() == []
    assert model.read_register(Reg.PQ_STATUS) == (0, False)


def test_stopped_ring_answers_failure(setup):
    model, _, _ = setup
    device(setup)
    page_ring(setup)
    pages = model.page_requests
    pages.write_error = True
    pages.request(0, request())
    assert pages.response_seen(0, request().response(ResponseCode.SUCCESS))
    model.page_requests.reset()
    pages = model.page_requests
    pages.write_error = True
    pages.request(0, request())
    assert pages.response_seen(0, request().response(ResponseCode.FAILURE)) == []


# rule 4: no record for the context


def context_cases(setup):
    model, image, directory = setup
    table = image.stage1("sv39")
    directory.set_context(0x40, DeviceContext(mode=Mode.S1, s1_root_ppn=table.root_ppn, pre=False))
    directory.set_context(0x41, DeviceContext(mode=Mode.FAULT_ALL, pre=True))
    directory.set_context(0x42, DeviceContext(valid=False, mode=Mode.S1, s1_root_ppn=table.root_ppn, pre=True))
    directory.set_l1(0x80, make_ddt_entry(0, valid=False))
    return [0x40, 0x41, 0x42, 0x80]


def test_context_faults_answer_invalid(setup):
    model, _, _ = setup
    pages = model.page_requests
    page_ring(setup)
    for did in context_cases(setup):
        pages.request(0, request(did=did))
        assert pages.response_seen(0, request(did=did).response(ResponseCode.INVALID)) == []
        pages.request(0, request(did=did, last=False))
        assert pages.settle() == []
    assert model.predicted_counter(PRQ_AUTO) == 4


@pytest.mark.parametrize("dir_mode", [0, 1])
def test_directory_off_or_bare_answers_invalid(setup, dir_mode):
    model, _, _ = setup
    device(setup)
    page_ring(setup)
    model.write_register(Reg.CTRL, 0x10 | dir_mode)
    model.page_requests.request(0, request())
    assert model.page_requests.response_seen(0, request().response(ResponseCode.INVALID)) == []


def test_bypass_context_with_pre_records(setup):
    model, _, directory = setup
    directory.set_context(0x50, DeviceContext(mode=Mode.BYPASS, pre=True))
    page_ring(setup)
    model.page_requests.request(0, request(did=0x50))
    assert record_of(model, 0, request(did=0x50))[1] == []


def test_pide_context_resolves_the_pid(setup):
    model, image, directory = setup
    table = image.stage1("sv39")
    directory.set_context(0x60, DeviceContext(mode=Mode.S1, pide=True, pt_size=2, pt_ppn=image.process_table(2).ppn, s1_root_ppn=table.root_ppn, pre=True))
    page_ring(setup)
    pages = model.page_requests
    pages.request(0, request(did=0x60, pid=9, pid_valid=True))
    assert pages.response_seen(0, request(did=0x60, pid=9, pid_valid=True).response(ResponseCode.INVALID)) == []


def test_older_context_stays_legal_until_invalidated(setup):
    model, _, directory = setup
    device(setup)
    ring = command_ring(setup)
    page_ring(setup)
    pages = model.page_requests
    model.translate(Access(PAGE_VA, did=DID))
    device(setup, pre=False)
    pages.request(0, request())
    assert record_of(model, 0, request())[1] == []
    pages.record_acknowledged(True)
    submit(model, ring, Command(Opcode.INVAL_CTX, did=DID), Command(Opcode.SYNC))
    model.sync_completed()
    pages.request(0, request())
    assert record_of(model, 0, request())[1]


# rule 5: record write error


def test_write_error_stops_the_ring(setup):
    model, _, _ = setup
    device(setup)
    page_ring(setup)
    model.write_register(Reg.IRQ_ENABLE, Irq.PQ_WERR)
    pages = model.page_requests
    pages.request(0, request(group=1))
    pages.request(1, request(group=2, last=False))
    pages.request(2, request(group=3))
    record_of(model, 0, request(group=1))
    record_of(model, 1, request(group=2, last=False))
    assert pages.record_acknowledged(False) == []
    assert model.read_register(Reg.PQ_STATUS)[0] & 2
    assert model.irq_status & Irq.PQ_WERR
    assert model.registers[Reg.PQ_TAIL] == 0
    assert pages.response_seen(0, request(group=1).response(ResponseCode.FAILURE)) == []
    assert pages.record_acknowledged(True) == []
    assert model.registers[Reg.PQ_TAIL] == 0
    assert pages.response_seen(2, request(group=3).response(ResponseCode.FAILURE)) == []
    assert pages.missing_responses() == []
    assert model.predicted_counter(PRQ_RECORD) == 0
    model.write_register(Reg.PQ_STATUS, 2)
    pages.request(0, request(group=4))
    assert record_of(model, 0, request(group=4))[1] == []


def test_write_issued_as_the_ring_stops_is_taken(setup):
    model, _, _ = setup
    device(setup)
    page_ring(setup)
    pages = model.page_requests
    pages.request(0, request(group=1))
    pages.request(1, request(group=2))
    record_of(model, 0, request(group=1))
    pages.record_acknowledged(False)
    assert record_of(model, 1, request(group=2))[1] == []
    pages.record_acknowledged(True)
    assert model.registers[Reg.PQ_TAIL] == 0
    assert pages.response_seen(1, request(group=2).response(ResponseCode.FAILURE)) == []


# rule 6: software disables the ring


def test_disable_with_a_record_in_flight(setup):
    model, _, _ = setup
    device(setup)
    page_ring(setup)
    pages = model.page_requests
    pages.request(0, request(group=1))
    record_of(model, 0, request(group=1))
    assert model.read_register(Reg.PQ_STATUS) == (4, False)
    model.write_register(Reg.PQ_CTRL, 0)
    assert model.write_register(Reg.PQ_SIZE, 2) is False
    assert model.registers[Reg.PQ_SIZE] == 3
    assert pages.record_acknowledged(True) == []
    assert model.registers[Reg.PQ_TAIL] == 0
    assert model.read_register(Reg.PQ_STATUS) == (0, False)
    assert pages.response_seen(0, request(group=1).response(ResponseCode.FAILURE)) == []
    model.write_register(Reg.PQ_SIZE, 2)
    assert model.registers[Reg.PQ_SIZE] == 2


def test_error_on_a_disabled_ring_sets_werr(setup):
    model, _, _ = setup
    device(setup)
    page_ring(setup)
    model.write_register(Reg.IRQ_ENABLE, Irq.PQ_WERR)
    pages = model.page_requests
    pages.request(0, request(group=1))
    record_of(model, 0, request(group=1))
    model.write_register(Reg.PQ_CTRL, 0)
    assert not model.irq_status & Irq.PQ_WERR
    assert pages.record_acknowledged(False) == []
    assert model.registers[Reg.PQ_TAIL] == 0
    assert model.read_register(Reg.PQ_STATUS) == (2, False)
    assert model.irq_status & Irq.PQ_WERR
    assert model.irq_line
    assert pages.response_seen(0, request(group=1).response(ResponseCode.FAILURE)) == []
    assert pages.missing_responses() == []
    assert model.predicted_counter(PRQ_AUTO) == 1


def test_enable_clears_the_tail(setup):
    model, _, _ = setup
    device(setup)
    page_ring(setup)
    pages = model.page_requests
    pages.request(0, request())
    record_of(model, 0, request())
    pages.record_acknowledged(True)
    assert model.registers[Reg.PQ_TAIL] == 1
    model.write_register(Reg.PQ_CTRL, 0)
    assert model.registers[Reg.PQ_TAIL] == 1
    model.write_register(Reg.PQ_CTRL, 1)
    assert model.registers[Reg.PQ_TAIL] == 0


# PRGR


def test_prgr_response(setup):
    model, _, _ = setup
    ring = command_ring(setup)
    pages = model.page_requests
    command = Command(Opcode.PRGR, port=2, did=0x77, pid=0x55, pid_valid=True, group=0x101, code=ResponseCode.SUCCESS)
    dw0, dw1 = command.encode()
    assert dw0 == 0x0A | 2 << 8 | 1 << 10 | 0 << 12 | 0x77 << 16 | 0x55 << 32 | 0x101 << 52
    assert dw1 == 0
    assert Command.decode([dw0, dw1]).is_legal()
    submit(model, ring, command)
    assert pages.missing_responses() == [(2, PageResponse(0x77, 0x55, True, 0x101, 0))]
    assert pages.response_seen(2, PageResponse(0x77, 0x55, True, 0x101, 0)) == []
    assert model.predicted_counter(PRQ_AUTO) == 0


# each field alone at its widest value, against DW0[9:8] PORT, [10] PID_VALID, [15:12] CODE, [31:16] DID, [51:32] PID, [60:52] GROUP
@pytest.mark.parametrize(
    "fields, dw0",
    [
        ({"port": 3}, 0x0000_0000_0000_030A),
        ({"pid_valid": True}, 0x0000_0000_0000_040A),
        ({"code": 15}, 0x0000_0000_0000_F00A),
        ({"did": 0xFFFF}, 0x0000_0000_FFFF_000A),
        ({"pid": 0xFFFFF}, 0x000F_FFFF_0000_000A),
        ({"group": 0x1FF}, 0x1FF0_0000_0000_000A),
        ({"port": 3, "pid_valid": True, "code": 15, "did": 0xFFFF, "pid": 0xFFFFF, "group": 0x1FF}, 0x1FFF_FFFF_FFFF_F70A),
    ],
)
def test_prgr_field_positions(fields, dw0):
    command = Command(Opcode.PRGR, **fields)
    assert command.encode() == [dw0, 0]
    decoded = Command.decode([dw0, 0])
    assert decoded.is_legal()
    for name, value in fields.items():
        assert getattr(decoded, name) == value


def test_prgr_without_pid_valid_answers_pid_zero(setup):
    model, _, _ = setup
    ring = command_ring(setup)
    submit(model, ring, Command(Opcode.PRGR, port=1, did=0x77, pid=0x55, group=3, code=ResponseCode.INVALID))
    assert model.page_requests.missing_responses() == [(1, PageResponse(0x77, 0, False, 3, 1))]


@pytest.mark.parametrize("code", [2, 7, 14])
def test_prgr_with_another_code_is_illegal(setup, code):
    model, _, _ = setup
    ring = command_ring(setup)
    words = Command(Opcode.PRGR, port=0, did=1, code=0).encode()
    words[0] |= code << 12
    submit(model, ring, words)
    assert model.cq_error == CommandError.ILLEGAL


def test_prgr_reserved_bits(setup):
    for bit in (11, 61):
        words = Command(Opcode.PRGR).encode()
        assert not Command.decode([words[0] | 1 << bit, 0]).is_legal()
    assert not Command.decode([Command(Opcode.PRGR).encode()[0], 1]).is_legal()


def test_prgr_to_a_full_buffer(setup):
    model, _, _ = setup
    ring = command_ring(setup)
    model.write_register(Reg.IRQ_ENABLE, Irq.PRGR_FULL)
    pages = model.page_requests
    pages.stop_taking(3)
    for group in range(3):
        submit(model, ring, Command(Opcode.PRGR, port=3, did=9, group=group, code=0))
    assert [response.group for _, response in pages.missing_responses()] == [0, 1]
    assert model.read_register(Reg.CQ_STATUS)[0] & 1 << 10
    assert model.irq_status & Irq.PRGR_FULL
    assert model.irq_line
    model.write_register(Reg.CQ_STATUS, 1 << 10)
    assert not model.read_register(Reg.CQ_STATUS)[0] & 1 << 10


def test_prgr_counts_the_reservation(setup):
    model, _, _ = setup
    device(setup)
    page_ring(setup)
    ring = command_ring(setup)
    pages = model.page_requests
    submit(model, ring, Command(Opcode.PRGR, port=0, did=9, group=1, code=0))
    pages.request(0, request())
    submit(model, ring, Command(Opcode.PRGR, port=0, did=9, group=2, code=0))
    assert pages.prgr(Command(Opcode.PRGR, port=1, did=9, group=3, code=0)) == "accepted"
    assert [entry.certain for entry in pages.due[0]] == [True, False]


def test_prgr_and_automatic_answers_may_interleave(setup):
    model, _, _ = setup
    device(setup, did=0x70, pre=False)
    page_ring(setup)
    ring = command_ring(setup)
    pages = model.page_requests
    submit(model, ring, Command(Opcode.PRGR, port=0, did=9, group=1, code=0))
    pages.request(0, request(did=0x70))
    assert pages.response_seen(0, request(did=0x70).response(ResponseCode.INVALID)) == []
    assert pages.response_seen(0, PageResponse(9, 0, False, 1, 0)) == []


# hint on a page fault


def test_page_fault_with_pre_is_a_hint(setup):
    model, _, _ = setup
    device(setup, stall=True)
    outcome = model.translate(Access(PAGE_VA, did=DID))
    assert outcome.cause == Cause.S1_PAGE_FAULT
    assert outcome.hint
    assert outcome.record is None
    assert not outcome.stallable


def test_page_fault_without_pre_is_no_hint(setup):
    model, _, _ = setup
    device(setup, pre=False)
    outcome = model.translate(Access(PAGE_VA, did=DID))
    assert not outcome.hint
    assert outcome.record is not None


def test_guest_page_fault_with_pre_is_a_hint(setup):
    model, image, directory = setup
    stage2 = image.stage2("sv39x4")
    space, tables = image.guest_space(stage2, (0x0100_0000, 0x0101_0000))
    stage1 = image.stage1("sv39", space, tables)
    stage1.map(PAGE_VA, 0x0300_0000, KIB4, READ_WRITE)
    directory.set_context(
        DID, DeviceContext(mode=Mode.NESTED, vmid=4, asid=2, s1_root_ppn=stage1.root_ppn, s2_root_ppn=stage2.root_ppn, pre=True)
    )
    outcome = model.translate(Access(PAGE_VA, did=DID, write=True, priv=True))
    assert outcome.cause == Cause.GUEST_PAGE_FAULT
    assert outcome.hint
    assert outcome.record is None


def test_access_and_context_faults_keep_their_records(setup):
    model, image, directory = setup
    table = device(setup)
    error_page = image.tables.take()
    model.memory.error_pages.add(error_page >> 12)
    table.set_entry(PAGE_VA, 1, make_pte(error_page >> 12, PTE_V))
    outcome = model.translate(Access(PAGE_VA, did=DID))
    assert outcome.cause == Cause.ACCESS_FAULT
    assert not outcome.hint and outcome.record is not None
    directory.set_context(DID + 1, DeviceContext(mode=Mode.FAULT_ALL, pre=True))
    outcome = model.translate(Access(PAGE_VA, did=DID + 1))
    assert outcome.cause == Cause.FAULT_ALL
    assert not outcome.hint and outcome.record is not None


def test_mapped_page_translates_with_pre(setup):
    model, image, _ = setup
    table = device(setup)
    page = image.data_page()
    table.map(PAGE_VA, page, KIB4, READ_WRITE)
    outcome = model.translate(Access(PAGE_VA + 0x10, did=DID, priv=True))
    assert outcome.pa == page + 0x10


# registers


def test_page_queue_registers():
    model = IommuModel()
    for reg in (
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
    ):
        assert model.read_register(reg) == (0, False)
    writes = {
        Reg.PQ_BASE_LO: (0xFFFF_FFFF, 0xFFFF_F000),
        Reg.PQ_BASE_HI: (0xFFFF_FFFF, 0xFFFF),
        Reg.PQ_SIZE: (0xC, 0xC),
        Reg.PQ_HEAD: (0xFFFF_FFFF, 0xFFF),
        Reg.PQ_MSI_ADDR_LO: (0xFFFF_FFFF, 0xFFFF_FFFC),
        Reg.PQ_MSI_ADDR_HI: (0xFFFF_FFFF, 0xFFFF),
        Reg.PQ_MSI_DATA: (0xFFFF_FFFF, 0xFFFF_FFFF),
        Reg.PQ_CTRL: (0xFFFF_FFFF, 0x3),
    }
    for reg, (value, expected) in writes.items():
        assert model.write_register(reg, value) is False
        assert model.read_register(reg) == (expected, False)
    assert model.write_register(Reg.PQ_SIZE, 0xD) is False
    assert model.read_register(Reg.PQ_SIZE) == (0xC, False)
    assert model.write_register(Reg.PQ_TAIL, 1) is True
    assert model.write_register(Reg.PQ_STATUS, 0xFFFF_FFFF) is False
    assert model.read_register(Reg.PQ_STATUS) == (0, False)
    assert model.write_register(Reg.IRQ_ENABLE, 0xFFFF_FFFF) is False
    assert model.read_register(Reg.IRQ_ENABLE) == (0x1FF, False)


def test_base_and_size_locked_while_enabled():
    model = IommuModel()
    model.write_register(Reg.PQ_CTRL, 1)
    model.write_register(Reg.PQ_BASE_LO, 0x5000)
    model.write_register(Reg.PQ_BASE_HI, 1)
    model.write_register(Reg.PQ_SIZE, 4)
    assert [model.registers[reg] for reg in (Reg.PQ_BASE_LO, Reg.PQ_BASE_HI, Reg.PQ_SIZE)] == [0, 0, 0]


def test_cap_version_and_counters():
    model = IommuModel()
    assert model.read_register(Reg.CAP)[0] & 1 << 9
    assert model.read_register(Reg.VERSION) == (0x101, False)
    assert model.read_register(PRQ_RECORD) == (None, False)
    assert model.read_register(PRQ_AUTO) == (None, False)
    assert model.read_register(0x144) == (0, True)
    model.page_requests.counters[PRQ_AUTO] = 5
    assert model.write_register(PRQ_AUTO, 0) is False
    assert model.predicted_counter(PRQ_AUTO) == 0


def test_page_queue_msi(setup):
    model, _, _ = setup
    device(setup)
    page_ring(setup)
    model.write_register(Reg.PQ_CTRL, 3)
    model.write_register(Reg.IRQ_ENABLE, Irq.PRQ | Irq.PQ_OVF)
    pages = model.page_requests
    pages.request(0, request(group=1))
    record_of(model, 0, request(group=1))
    pages.record_acknowledged(True)
    assert pages.msis == 1
    assert not model.irq_line
    pages.request(0, request(group=2))
    record_of(model, 0, request(group=2))
    pages.record_acknowledged(True)
    assert pages.msis == 1
    model.write_register(Reg.IRQ_STATUS, Irq.PRQ)
    pages.request(0, request(group=3))
    record_of(model, 0, request(group=3))
    pages.record_acknowledged(True)
    assert pages.msis == 2


def test_page_queue_msi_error(setup):
    model, _, _ = setup
    page_ring(setup)
    model.write_register(Reg.PQ_CTRL, 3)
    model.write_register(Reg.IRQ_ENABLE, Irq.PQ_WERR | Irq.PRQ)
    model.page_requests.msi_error()
    assert model.read_register(Reg.PQ_STATUS)[0] & 2
    assert model.irq_status & Irq.PQ_WERR
    assert model.page_requests.msis == 0


def test_reset_empties_the_unit(setup):
    model, _, _ = setup
    device(setup)
    page_ring(setup)
    model.page_requests.request(0, request())
    model.reset()
    assert model.page_requests.waiting[0] == type(model.page_requests.waiting[0])()
    assert model.read_register(Reg.PQ_CTRL) == (0, False)


def test_uncertain_prgr_refused_when_a_later_one_is_seen(setup):
    model, _, _ = setup
    ring = command_ring(setup)
    pages = model.page_requests
    for group in range(3):
        submit(model, ring, Command(Opcode.PRGR, port=1, did=9, group=group, code=0))
    assert [entry.certain for entry in pages.due[1]] == [True, True, False]
    assert pages.response_seen(1, PageResponse(9, 0, False, 0, 0)) == []
    submit(model, ring, Command(Opcode.PRGR, port=1, did=9, group=3, code=0))
    assert pages.response_seen(1, PageResponse(9, 0, False, 1, 0)) == []
    assert pages.response_seen(1, PageResponse(9, 0, False, 3, 0)) == []
    assert pages.prgr_full
    assert model.irq_status & Irq.PRGR_FULL
    assert pages.missing_responses() == []


def test_automatic_answer_without_pid_valid_carries_pid_zero(setup):
    model, _, _ = setup
    device(setup, pre=False)
    page_ring(setup)
    pages = model.page_requests
    pages.request(0, request(pid=0x1234, pid_valid=False))
    assert pages.response_seen(0, PageResponse(DID, 0x1234, False, 5, ResponseCode.INVALID))
    pages.reset()
    pages.request(0, request(pid=0x1234, pid_valid=False))
    assert pages.response_seen(0, PageResponse(DID, 0, False, 5, ResponseCode.INVALID)) == []


# Q-channel


def test_quiesce_idle_page_channels_accept(setup):
    model, _, _ = setup
    device(setup)
    page_ring(setup)
    assert model.quiesce_outcomes() == ({"accept"}, [])
    assert model.quiesce_outcomes(page_request_valid=True) == ({"deny"}, ["page request presented during the drain"])


def test_quiesce_denied_by_a_response_waiting(setup):
    model, _, _ = setup
    device(setup, pre=False)
    page_ring(setup)
    pages = model.page_requests
    pages.stop_taking(2)
    pages.request(2, request(group=1))
    assert model.quiesce_outcomes() == ({"deny"}, ["page response waiting on port 2"])
    pages.stop_taking(2, False)
    assert model.quiesce_outcomes() == ({"accept", "deny"}, [])


def test_quiesce_denied_by_a_request_in_its_buffer(setup):
    model, _, _ = setup
    device(setup)
    page_ring(setup)
    pages = model.page_requests
    for group in range(2):
        pages.request(1, request(group=group))
    assert model.quiesce_outcomes() == ({"accept", "deny"}, [])
    pages.request(1, request(group=2))
    assert model.quiesce_outcomes() == ({"deny"}, ["page request waiting in the buffer of port 1"])
    record_of(model, 1, request(group=0))
    assert model.quiesce_outcomes()[0] == {"deny"}
    pages.record_acknowledged(True)
    assert model.quiesce_outcomes() == ({"accept", "deny"}, [])


def test_quiesce_with_dropped_requests_is_not_certain(setup):
    model, _, _ = setup
    device(setup)
    page_ring(setup)
    pages = model.page_requests
    for group in range(3):
        pages.request(0, request(group=group, last=False, did=0x99))
    assert model.quiesce_outcomes() == ({"accept", "deny"}, [])
    assert pages.settle() == []
    assert model.quiesce_outcomes() == ({"accept"}, [])


def test_quiesce_accept_with_a_request_unfinished(setup):
    model, _, _ = setup
    device(setup)
    page_ring(setup)
    pages = model.page_requests
    pages.request(3, request(group=1))
    assert model.quiesce_accepted() == [f"page request {request(group=1)} of port 3 neither recorded nor answered"]
    model.quiesce_released()
    record_of(model, 3, request(group=1))
    assert model.quiesce_accepted() == ["record write of port 3 unacknowledged"]


def test_quiesce_denied_by_a_full_buffer_seen(setup):
    model, _, _ = setup
    assert model.quiesce_outcomes(buffers_full=[2]) == ({"deny"}, ["page request waiting in the buffer of port 2"])
