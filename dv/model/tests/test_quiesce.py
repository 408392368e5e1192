import pytest
from images import KIB4, READ_WRITE
from test_model import enable_queues, model_with_directory, stage1_device, submit

from lgn_model.formats import PTE_U, Access, Cause, Command, FaultRecord, Opcode, PinStatus, Reg

DID = 5
PAGE = 0x0380_0000


@pytest.fixture
def warm():
    model, image, directory = model_with_directory(0x02)
    ring, _ = enable_queues(model, image)
    table = stage1_device((model, image, directory))
    pages = [image.data_page() for _ in range(4)]
    for index, page in enumerate(pages):
        table.map(PAGE + index * KIB4, page, KIB4, READ_WRITE | PTE_U)
    return model, image, ring, table


def access(index, offset=0x10):
    return Access(PAGE + index * KIB4 + offset, did=DID)


def test_cold_block_walks_in_full(warm):
    model, _, _, _ = warm
    assert model.expected_reads(access(0)) == ((3, 3), (2, 2))


def test_used_pages_are_held_and_others_use_the_walk_cache(warm):
    model, _, _, _ = warm
    model.access_seen(access(0))
    model.translation_used(access(0))
    assert model.expected_reads(access(0, 0x20)) == ((0, 0), (0, 0))
    assert model.expected_reads(access(1)) == ((1, 3), (0, 0))


def test_idle_block_accepts(warm):
    model, _, _, _ = warm
    assert model.quiesce_outcomes() == ({"accept"}, [])
    assert model.quiesce_accepted() == []
    assert model.read_register(Reg.PWR_STATUS) == (1, False)
    model.quiesce_released()
    assert model.read_register(Reg.PWR_STATUS) == (0, False)


def test_deny_reasons(warm):
    model, _, ring, _ = warm
    assert model.quiesce_outcomes(address_valid=True) == ({"deny"}, ["address valid during the drain"])
    assert model.quiesce_outcomes(unretired=2) == ({"deny"}, ["commands left in the ring"])
    assert model.quiesce_outcomes(unretired=1) == ({"accept", "deny"}, [])
    assert model.quiesce_outcomes(unretired=1, head_fetched=True) == ({"accept"}, [])
    assert model.quiesce_outcomes(unretired=1, head_fetched=False) == ({"deny"}, ["commands left in the ring"])
    model.stall_seen(FaultRecord(Cause.S1_PAGE_FAULT, stalled=True, stall_tag=0x21))
    assert model.quiesce_outcomes()[0] == {"deny"}
    model.write_register(Reg.RESUME, 0x21 << 8 | 1)
    assert model.quiesce_outcomes()[0] == {"accept"}
    ring.push([Command(Opcode.INVAL_ALL).encode()[0] | 1 << 40, 0])
    model.write_register(Reg.CQ_TAIL, ring.tail)
    assert model.quiesce_outcomes() == ({"deny"}, ["commands left in the ring"])


def test_disabled_ring_does_not_deny(warm):
    model, _, _, _ = warm
    model.write_register(Reg.CQ_CTRL, 0)
    assert model.quiesce_outcomes(unretired=3) == ({"accept"}, [])


def test_accept_with_an_open_sync_is_reported(warm):
    model, _, ring, _ = warm
    submit(model, ring, Command(Opcode.SYNC, msi=True, msi_address=0x0F00_0000))
    assert model.quiesce_accepted() == ["1 SYNC still open"]


def test_retain_mode_keeps_every_entry(warm):
    model, _, ring, _ = warm
    submit(model, ring, Command(Opcode.PIN, did=DID, address=PAGE + 3 * KIB4))
    assert model.pin_status == PinStatus.OK
    for index in (0, 1):
        model.access_seen(access(index))
        model.translation_used(access(index))
    model.quiesce_accepted()
    model.quiesce_released()
    for index in (0, 1, 3):
        assert model.expected_reads(access(index, 0x30)) == ((0, 0), (0, 0))
    assert model.expected_reads(access(2)) == ((1, 3), (0, 0))


def test_invalidate_mode_clears_pins_and_every_cache(warm):
    model, image, ring, table = warm
    model.write_register(Reg.PWR_CTRL, 1)
    submit(model, ring, Command(Opcode.PIN, did=DID, address=PAGE + 3 * KIB4))
    for index in (0, 1):
        model.access_seen(access(index))
        model.translation_used(access(index))
    old = model.translate(access(0)).pa
    table.map(PAGE, image.data_page(), KIB4, READ_WRITE | PTE_U)
    assert old in [outcome.pa for outcome in model.legal_outcomes(access(0))]

    model.quiesce_accepted()
    assert model.pins == []
    assert [outcome.pa for outcome in model.legal_outcomes(access(0))] == [model.translate(access(0)).pa]
    model.quiesce_released()
    for index in (0, 1, 3):
        assert model.expected_reads(access(index, 0x30)) == ((3, 3), (2, 2))


def test_pin_survives_a_retain_quiesce_but_not_its_invalidation(warm):
    model, _, ring, _ = warm
    submit(model, ring, Command(Opcode.PIN, did=DID, address=PAGE + 3 * KIB4))
    model.quiesce_accepted()
    model.quiesce_released()
    assert model.pinned(access(3), model.translate(access(3)))
    submit(model, ring, Command(Opcode.INVAL_VA, vmid=3, address=PAGE + 3 * KIB4), Command(Opcode.SYNC))
    assert model.pins == []
    assert model.expected_reads(access(3)) == ((1, 3), (0, 0))


def test_commands_posted_while_stopped_run_after_the_exit(warm):
    model, _, ring, _ = warm
    model.quiesce_accepted()
    ring.push(Command(Opcode.SYNC, msi=True, msi_address=0x0F00_0040))
    model.write_register(Reg.CQ_TAIL, ring.tail)
    assert model.expected_msi == []
    assert model.qactive_when_idle()
    assert model.read_register(Reg.CQ_HEAD) == (0, False)
    events = model.quiesce_released()
    assert [event[0] for event in events] == ["sync"]
    assert len(model.expected_msi) == 1
    assert not model.qactive_when_idle()
    assert model.qactive_when_idle(psel=True) and model.qactive_when_idle(address_valid=True)


def test_a_halted_ring_with_commands_left_still_wakes_the_block(warm):
    model, _, ring, _ = warm
    ring.push([0x0000_0000_0000_0106, 0])
    model.write_register(Reg.CQ_TAIL, ring.tail)
    assert model.cq_error
    assert model.read_register(Reg.CQ_HEAD)[0] != ring.tail
    assert model.qactive_when_idle()


def test_reset_leaves_the_stopped_state(warm):
    model, _, _, _ = warm
    model.quiesce_accepted()
    model.reset()
    assert model.read_register(Reg.PWR_STATUS) == (0, False)


def test_walk_made_stale_by_an_unsettled_invalidation_may_not_fill(warm):
    model, _, ring, _ = warm
    stamp = model.access_seen(access(0))
    submit(model, ring, Command(Opcode.INVAL_VA, vmid=3, address=PAGE), Command(Opcode.SYNC))
    model.translation_used(access(0), stamp=stamp)
    assert model.expected_reads(access(0, 0x20)) == ((0, 3), (0, 0))
    model.sync_completed()
    stamp = model.access_seen(access(0, 0x40))
    model.translation_used(access(0, 0x40), stamp=stamp)
    assert model.expected_reads(access(0, 0x50)) == ((0, 0), (0, 0))


def test_context_invalidation_leaves_pages_but_reads_the_directory(warm):
    model, _, ring, _ = warm
    model.translation_used(access(0), stamp=model.access_seen(access(0)))
    submit(model, ring, Command(Opcode.PIN, did=DID, address=PAGE + 3 * KIB4))
    submit(model, ring, Command(Opcode.INVAL_CTX, did=DID), Command(Opcode.SYNC))
    model.sync_completed()
    assert model.expected_reads(access(0, 0x20)) == ((0, 3), (2, 2))
    assert model.expected_reads(access(3, 0x20)) == ((0, 0), (2, 2))
    model.translation_used(access(0, 0x20), stamp=model.access_seen(access(0, 0x20)))
    assert model.expected_reads(access(0, 0x30)) == ((0, 0), (0, 0))


def test_walker_reads_are_not_predicted_with_prefetch(warm):
    model, _, _, _ = warm
    model.write_register(Reg.CTRL, 0x12)
    with pytest.raises(ValueError):
        model.expected_reads(access(0))
