from collections import deque
from dataclasses import dataclass

from .formats import (
    CQ_STATUS_PRGR_FULL,
    PAGE_RECORD_BYTES,
    Irq,
    PageResponse,
    Reg,
    ResponseCode,
)

PORTS = 4
RESPONSE_DEPTH = 2
PRQ_RECORD = 0x13C
PRQ_AUTO = 0x140
MASK32 = 0xFFFF_FFFF
PAGE_QUEUE_BITS = Irq.PRQ | Irq.PQ_OVF | Irq.PQ_WERR

RECORD = "record"
ANSWER = "answer"
DROP = "drop"
BUFFERED = "buffered"
STOP_REASONS = ("ring disabled", "ring stopped by an error")


@dataclass(frozen=True)
class Decision:
    """What the block does with one page request when its outcome is taken."""

    kind: str
    code: int = None
    overflow: bool = False
    reason: str = ""


@dataclass
class RecordWrite:
    port: int
    request: object
    slot: int
    address: int
    cancelled: bool = False
    answered: bool = False


@dataclass
class Due:
    response: PageResponse
    source: str
    certain: bool = True


class PageRequestUnit:
    """Page requests, their records and responses, driven by what the testbench sees.

    A request is taken when its effect is seen: a record write on the walker
    port, an answer on the response channel, or settle() for requests that
    leave no trace. Record writes are acknowledged in the order of their B
    responses.
    """

    def __init__(self, model):
        self.model = model
        self.reset()

    def reset(self):
        self.waiting = [deque() for _ in range(PORTS)]
        self.due = [deque() for _ in range(PORTS)]
        self.in_flight = deque()
        self.overflow = False
        self.write_error = False
        self.prgr_full = False
        self.stopping = False
        self.stopped = set()
        self.counters = {PRQ_RECORD: 0, PRQ_AUTO: 0}
        self.taken = []
        self.records = []
        self.msis = 0
        self.msi_or = False
        self.msi_blocked = False

    # ring state

    @property
    def registers(self):
        return self.model.registers

    @property
    def enabled(self):
        return bool(self.registers[Reg.PQ_CTRL] & 1)

    @property
    def entries(self):
        return 1 << min(self.registers[Reg.PQ_SIZE], 12)

    @property
    def base(self):
        return self.model.queue_base(Reg.PQ_BASE_LO, Reg.PQ_BASE_HI)

    @property
    def busy(self):
        return bool(self.in_flight)

    def live_records(self):
        return [write for write in self.in_flight if not write.cancelled]

    def free(self):
        used = (self.registers[Reg.PQ_TAIL] - self.registers[Reg.PQ_HEAD]) % self.entries
        return self.entries - 1 - used - len(self.live_records())

    def count(self, offset):
        self.counters[offset] = (self.counters[offset] + 1) & MASK32

    # what a request may become

    def recordable(self, request):
        """Whether the context stage may let the request through, for every context the block may hold."""
        model = self.model
        if model.dir_mode != 2:
            return {False}
        pid = request.pid if request.pid_valid else 0
        return {bool(getattr(context, "pre", False)) for context in model.legal_contexts(request.did, pid)}

    def decide(self, request, recordable):
        if not recordable:
            return Decision(ANSWER, ResponseCode.INVALID, reason="context") if request.last else Decision(DROP, reason="context")
        if not self.enabled or self.write_error:
            reason = "ring disabled" if not self.enabled else "ring stopped by an error"
            return Decision(ANSWER, ResponseCode.FAILURE, reason=reason) if request.last else Decision(DROP, reason=reason)
        if self.free() <= 0:
            if request.last:
                return Decision(ANSWER, ResponseCode.SUCCESS, overflow=True, reason="ring full")
            return Decision(DROP, overflow=True, reason="ring full")
        return Decision(RECORD)

    def options(self, request):
        return {self.decide(request, recordable) for recordable in sorted(self.recordable(request))}

    # testbench events

    def request(self, port, request):
        """A page request was accepted on the port's channel."""
        self.waiting[port].append(request)

    def take(self, port, seen=None):
        """Take the outcome of the port's oldest waiting request; seen picks among legal choices.

        seen is RECORD, a PageResponse, BUFFERED for an answer not yet taken
        by the device, or None for a request that left no trace. Returns
        (request, decision, error text or None).
        """
        request = self.waiting[port].popleft()
        options = self.options(request)
        choice = self.choose(request, options, seen)
        error = None
        if choice is None:
            choice = sorted(options, key=lambda option: option.kind)[0]
            error = f"port {port}: page request {request} should be {self.describe(options)}, but the block gave {self.describe_seen(seen)}"
        self.apply(port, request, choice)
        return request, choice, error

    @staticmethod
    def choose(request, options, seen):
        for option in sorted(options, key=lambda option: (option.kind, option.code or 0)):
            if seen == RECORD and option.kind == RECORD:
                return option
            if isinstance(seen, PageResponse) and option.kind == ANSWER and request.response(option.code).matches(seen):
                return option
            if seen == BUFFERED and option.kind in (ANSWER, DROP):
                return option
            if seen is None and option.kind == DROP:
                return option
        return None

    def apply(self, port, request, decision):
        self.taken.append((port, request, decision))
        if decision.overflow:
            self.overflow = True
            self.model.raise_irq(Irq.PQ_OVF)
        if decision.kind == ANSWER:
            self.answer(port, request.response(decision.code))
        elif decision.kind == RECORD:
            slot = (self.registers[Reg.PQ_TAIL] + len(self.live_records())) % self.entries
            self.in_flight.append(RecordWrite(port, request, slot, self.base + PAGE_RECORD_BYTES * slot))

    def answer(self, port, response):
        self.due[port].append(Due(response, "auto"))
        self.count(PRQ_AUTO)

    def record_issued(self, port, address, words):
        """A record write was seen on the walker port; return error texts."""
        errors = []
        while self.waiting[port]:
            request = self.waiting[port][0]
            options = self.options(request)
            same = request.record(port) == list(words)
            other = any(option.kind in (ANSWER, DROP) for option in options)
            if any(option.kind == RECORD for option in options) and (same or not other):
                _, _, error = self.take(port, RECORD)
                if error:
                    errors.append(error)
                self.check_record(self.in_flight[-1], words, errors, check_slot=True, address=address)
                return errors
            stopped = any(option.reason in STOP_REASONS for option in options)
            if same and self.stopping and stopped:
                # issued before the stop reached the unit: it completes without moving the tail and is then answered
                self.waiting[port].popleft()
                slot = (address - self.base) // PAGE_RECORD_BYTES
                self.in_flight.append(RecordWrite(port, request, slot, address, cancelled=True))
                self.taken.append((port, request, Decision(RECORD, reason="issued before the stop")))
                return errors
            if not other:
                break
            _, _, error = self.take(port, BUFFERED)
            if error:
                errors.append(error)
        words_text = [hex(word) for word in words]
        errors.append(f"page-request record {words_text} at {address:#x} for port {port} matches no page request waiting there")
        return errors

    def check_record(self, write, words, errors, check_slot, address=None):
        expected = write.request.record(write.port)
        if list(words) != expected:
            errors.append(
                f"page-request record of port {write.port}: {[hex(word) for word in words]}, expected {[hex(word) for word in expected]}"
            )
        if check_slot and address != write.address:
            errors.append(f"page-request record of port {write.port} written at {address:#x}, expected slot {write.slot} at {write.address:#x}")

    def record_acknowledged(self, okay):
        """The B response of the oldest record write; return error texts."""
        if not self.in_flight:
            return ["B response for a page-request record that was never written"]
        write = self.in_flight.popleft()
        if not okay:
            self.stop_on_error()
            self.finish_cancelled(write)
            return []
        if write.cancelled or not self.enabled or self.write_error:
            self.finish_cancelled(write)
            return []
        self.registers[Reg.PQ_TAIL] = (self.registers[Reg.PQ_TAIL] + 1) % self.entries
        self.records.append((write.address, write.port, write.request))
        self.count(PRQ_RECORD)
        self.model.raise_irq(Irq.PRQ)
        return []

    def finish_cancelled(self, write):
        if write.answered:
            return
        write.answered = True
        if write.request.last:
            self.answer(write.port, write.request.response(ResponseCode.FAILURE))

    def stop_on_error(self):
        self.write_error = True
        self.stopping = True
        self.model.raise_irq(Irq.PQ_WERR)
        for other in self.in_flight:
            other.cancelled = True
            self.finish_cancelled(other)

    def disabled(self):
        """Software cleared PQ_CTRL.EN; issued writes complete and are then answered."""
        self.stopping = True
        for write in self.in_flight:
            write.cancelled = True

    def response_seen(self, port, seen):
        """A page response was taken from the port's channel; return error texts."""
        due = self.due[port]
        for entry in self.candidates(port):
            if entry.response.matches(seen):
                self.settle_uncertain(port, entry)
                due.remove(entry)
                return []
        errors = []
        while self.waiting[port]:
            request = self.waiting[port][0]
            options = self.options(request)
            if self.choose(request, options, seen) is not None:
                self.take(port, seen)
                due.pop()
                return errors
            if not any(option.kind == DROP for option in options):
                break
            _, _, error = self.take(port, None)
            if error:
                errors.append(error)
        expected = ", ".join(str(entry.response) for entry in due) or "nothing"
        waiting = ", ".join(str(request) for request in self.waiting[port]) or "none"
        errors.append(f"port {port}: page response {seen} not expected (due: {expected}; requests waiting: {waiting})")
        return errors

    def candidates(self, port):
        """Responses that may come next: the oldest automatic answer, and PRGR responses up to the first certain one."""
        entries = []
        automatic = next((entry for entry in self.due[port] if entry.source == "auto"), None)
        if automatic is not None:
            entries.append(automatic)
        for entry in self.due[port]:
            if entry.source == "prgr":
                entries.append(entry)
                if entry.certain:
                    break
        return entries

    def settle_uncertain(self, port, entry):
        """An uncertain PRGR ahead of the one now seen found its buffer full."""
        for earlier in list(self.due[port]):
            if earlier is entry:
                return
            if earlier.source == "prgr" and not earlier.certain:
                self.due[port].remove(earlier)
                self.buffer_full()

    def settle(self):
        """Take every waiting request as one that left no trace; return error texts."""
        errors = []
        for port in range(PORTS):
            while self.waiting[port]:
                _, _, error = self.take(port, None)
                if error:
                    errors.append(error)
        self.stopping = bool(self.in_flight) and self.stopping
        return errors

    def missing_responses(self):
        return [(port, entry.response) for port in range(PORTS) for entry in self.due[port] if entry.certain]

    # PRGR

    def prgr(self, command):
        """Execute a PRGR; return 'accepted', 'full' or 'either'."""
        port = command.port
        response = PageResponse.from_command(command)
        held = len(self.due[port])
        reservations = len(self.waiting[port]) + sum(1 for write in self.live_records() if write.port == port)
        if held + reservations < RESPONSE_DEPTH:
            self.due[port].append(Due(response, "prgr"))
            return "accepted"
        if port in self.stopped and held >= RESPONSE_DEPTH:
            self.buffer_full()
            return "full"
        self.due[port].append(Due(response, "prgr", certain=False))
        return "either"

    def buffer_full(self):
        self.prgr_full = True
        self.model.raise_irq(Irq.PRGR_FULL)

    def stop_taking(self, port, stopped=True):
        """The test's device on this port takes no response until told otherwise."""
        if stopped:
            self.stopped.add(port)
        else:
            self.stopped.discard(port)

    # Q-channel

    def quiesce_reasons(self):
        """Deny reasons of the page-request channels: the certain ones, and whether a deny is possible without one."""
        certain = []
        possible = False
        for port in range(PORTS):
            kinds = [{option.kind for option in self.options(request)} for request in self.waiting[port]]
            traced = sum(1 for options in kinds if DROP not in options)
            answered = any(options == {ANSWER} for options in kinds)
            due = sum(1 for entry in self.due[port] if entry.certain)
            records = sum(1 for write in self.live_records() if write.port == port)
            if port in self.stopped and (due or answered):
                certain.append(f"page response waiting on port {port}")

            # the port's reserved and full response entries are at most two, so one more is in its request buffer
            if traced + records + due > RESPONSE_DEPTH:
                certain.append(f"page request waiting in the buffer of port {port}")
            if self.waiting[port] or self.due[port]:
                possible = True
        return certain, possible

    def unfinished(self):
        """Requests and record writes that a finished drain cannot have left."""
        left = [f"record write of port {write.port} unacknowledged" for write in self.in_flight]
        for port in range(PORTS):
            for request in self.waiting[port]:
                if all(option.kind != DROP for option in self.options(request)):
                    left.append(f"page request {request} of port {port} neither recorded nor answered")
        return left

    # registers

    def status(self):
        return int(self.overflow) | int(self.write_error) << 1 | int(self.busy) << 2

    def write_status(self, value):
        if value & 1:
            self.overflow = False
        if value & 2:
            self.write_error = False

    def cq_status_bits(self):
        return CQ_STATUS_PRGR_FULL if self.prgr_full else 0

    # interrupt as MSI

    def queue_bits(self):
        return self.model.irq_status & self.registers[Reg.IRQ_ENABLE] & PAGE_QUEUE_BITS

    def track_msi(self, own_error=False):
        """Count the MSI that a rise of the enabled page-queue bits sends."""
        level = bool(self.queue_bits())
        rise = level and not self.msi_or
        self.msi_or = level
        if rise and self.registers[Reg.PQ_CTRL] & 2 and not self.msi_blocked and not own_error:
            self.msis += 1

    def msi_error(self):
        self.write_error = True
        self.stopping = True
        self.msi_blocked = True
        self.model.irq_status |= Irq.PQ_WERR
        for other in self.in_flight:
            other.cancelled = True
            self.finish_cancelled(other)
        self.track_msi(own_error=True)

    def msi_address(self):
        return self.model.queue_base(Reg.PQ_MSI_ADDR_LO, Reg.PQ_MSI_ADDR_HI) | (self.registers[Reg.PQ_MSI_ADDR_LO] & 0xFFC)

    # text

    @staticmethod
    def describe(options):
        return " or ".join(PageRequestUnit.describe_one(option) for option in sorted(options, key=lambda option: option.kind))

    @staticmethod
    def describe_one(option):
        if option.kind == ANSWER:
            return f"answered with code {option.code} ({option.reason})"
        if option.kind == DROP:
            return f"dropped ({option.reason})"
        return "recorded"

    @staticmethod
    def describe_seen(seen):
        if seen == RECORD:
            return "a record"
        if seen == BUFFERED:
            return "a record of a later request"
        if seen is None:
            return "no record and no answer"
        return f"the answer {seen}"
