from dataclasses import dataclass

from .formats import (
    CONTEXT_BYTES,
    DDT_L1_RESERVED,
    MASK64,
    PAGE_SHIFT,
    PAGE_SIZE,
    PROCESS_ENTRY_BYTES,
    PTE_D,
    PTE_R,
    PTE_RESERVED,
    PTE_V,
    PTE_W,
    PTE_X,
    CQ_STATUS_PRGR_FULL,
    REGISTERS,
    Access,
    Cause,
    Command,
    CommandError,
    DeviceContext,
    DirMode,
    FaultRecord,
    Irq,
    Kind,
    Mode,
    Opcode,
    PinStatus,
    ProcessEntry,
    Reg,
    bits,
    pte_ppn,
)
from .counters import PortCounters
from .memory import BusError, VersionedMemory
from .page_requests import PRQ_AUTO, PRQ_RECORD, PageRequestUnit
from .walk import (
    GIB,
    SV39,
    SV39X4,
    SV48,
    SV48X4,
    WalkFault,
    translate_nested,
    translate_stage1,
    translate_stage2,
)

PERF_FIRST = 0x100
PERF_LAST = 0x140
HELD_PAGES = 32
HELD_CONTEXTS = 4
REGISTER_OFFSETS = {int(reg) for reg in Reg}
WALKER_CAUSES = {Cause.S1_PAGE_FAULT, Cause.GUEST_PAGE_FAULT, Cause.ACCESS_FAULT}
PAGE_REQUEST_CAUSES = {Cause.S1_PAGE_FAULT, Cause.GUEST_PAGE_FAULT}


@dataclass(frozen=True)
class Context:
    did: int
    pid: int
    mode: int
    pide: bool
    stall: bool
    suppress: bool
    ade: bool
    sum: bool
    vmid: int
    asid: int
    s1_format: object
    s2_format: object
    s1_root: int
    s2_root: int
    pre: bool = False

    @property
    def kind(self):
        return {Mode.S1: Kind.S1, Mode.S2: Kind.S2, Mode.NESTED: Kind.NESTED}.get(self.mode)


@dataclass(frozen=True)
class ContextFault:
    cause: int
    pide: bool = False
    suppress: bool = False


@dataclass(frozen=True)
class Outcome:
    """One legal answer to an access: a physical address or a fault."""

    pa: int = None
    size: int = 0
    s1_size: int = 0
    kind: int = None
    vmid: int = 0
    asid: int = 0
    global_: bool = False
    gpa_page: int = None
    cause: int = None
    record: FaultRecord = None
    stallable: bool = False
    reads: tuple = ()
    updates: tuple = ()
    atomics: tuple = ()
    events: tuple = ()
    restarts: tuple = ()
    epoch: int = 0
    hint: bool = False
    dirty: bool = False

    @property
    def fault(self):
        return self.cause is not None

    @property
    def reads_since_restart(self):
        return len(self.reads) - (self.restarts[-1] if self.restarts else 0)

    def signature(self):
        if self.fault:
            return ("fault", self.cause, self.record, self.stallable, self.hint)
        return ("ok", self.pa)

    def __str__(self):
        if self.fault:
            return f"fault {Cause(self.cause).name}"
        return f"pa {self.pa:#x}"


@dataclass
class Invalidation:
    command: Command
    epoch: int
    order: int


@dataclass
class SyncState:
    index: int
    command: Command
    order: int
    completed: bool = False


@dataclass
class Pin:
    kind: int
    vmid: int
    asid: int
    global_: bool
    va: int
    size: int
    s1_size: int
    gpa: int
    clean: bool = False
    dirty: bool = True


@dataclass
class Held:
    """A main-TLB entry that an access used, and whether it may lack D or may have it."""

    certain: bool
    outcome: Outcome
    clean: bool
    dirty: bool


def formats_of(context):
    return (SV48 if context.s1_sv48 else SV39), (SV48X4 if context.s2_sv48 else SV39X4)


class IommuModel:
    def __init__(self, memory=None, fault_queue_keeps_one_free=True):
        self.memory = memory or VersionedMemory()
        self.fault_queue_keeps_one_free = fault_queue_keeps_one_free
        self.reset()

    # registers and state

    def reset(self):
        self.registers = {reg: spec.reset for reg, spec in REGISTERS.items()}
        self.cq_error = 0
        self.pin_status = 0
        self.fq_overflow = False
        self.fq_write_error = False
        self.irq_status = 0
        self.fault_or = False
        self.fault_msi_blocked = False
        self.fault_msis = 0
        self.port_counters = PortCounters()
        self.order = 0
        self.invalidations = []
        self.syncs = []
        self.pins = []
        self.stalled = {}
        self.expected_msi = []
        self.records = []
        self.sealed_epoch = None
        self.floor_epoch = self.seal()
        self.quiesced = False
        self.held_pages = {}
        self.held_contexts = {}
        self.walked_vmids = {}
        self.page_requests = PageRequestUnit(self)

    @property
    def dir_mode(self):
        return self.registers[Reg.CTRL] & 3

    @property
    def ddt_base(self):
        return (self.registers[Reg.DDT_BASE_HI] << 32 | self.registers[Reg.DDT_BASE_LO]) & ~0x1FFF

    def queue_base(self, low, high):
        return (self.registers[high] << 32 | self.registers[low]) & ~0xFFF

    @property
    def cq_entries(self):
        return 1 << min(self.registers[Reg.CQ_SIZE], 12)

    @property
    def fq_entries(self):
        return 1 << min(self.registers[Reg.FQ_SIZE], 12)

    def read_register(self, offset):
        """Return (value, slverr) as the register port must answer; counters read as None."""
        if PERF_FIRST <= offset <= PERF_LAST and offset % 4 == 0:
            return None, False
        try:
            reg = Reg(offset)
        except ValueError:
            return 0, True
        if reg == Reg.RESUME:
            return 0, False
        if reg == Reg.CQ_STATUS:
            value = int(self.cq_error != 0) << 1 | self.cq_error << 4 | self.pin_status << 8
            return value | self.page_requests.cq_status_bits(), False
        if reg == Reg.PQ_STATUS:
            return self.page_requests.status(), False
        if reg == Reg.FQ_STATUS:
            return int(self.fq_overflow) | int(self.fq_write_error) << 1, False
        if reg == Reg.IRQ_STATUS:
            return self.irq_status, False
        if reg == Reg.PWR_STATUS:
            return int(self.quiesced), False
        return self.registers[reg], False

    def write_register(self, offset, value, strobe=0xF):
        """Apply a register write; return slverr."""
        mapped = offset in REGISTER_OFFSETS or (PERF_FIRST <= offset <= PERF_LAST and offset % 4 == 0)
        if not mapped or strobe != 0xF:
            return True
        if offset >= PERF_FIRST:
            self.port_counters.clear(offset)
            if offset in self.page_requests.counters:
                self.page_requests.counters[offset] = 0
            return False
        reg = Reg(offset)
        spec = REGISTERS[reg]
        if spec.access == "RO":
            return True
        if reg in (Reg.CQ_SIZE, Reg.FQ_SIZE, Reg.PQ_SIZE) and value & 0xF > 12:
            return False
        pages = self.page_requests
        if reg in (Reg.PQ_BASE_LO, Reg.PQ_BASE_HI, Reg.PQ_SIZE) and (pages.enabled or pages.busy):
            return False
        if reg in (Reg.CQ_BASE_LO, Reg.CQ_BASE_HI, Reg.CQ_SIZE) and self.registers[Reg.CQ_CTRL] & 1:
            return False
        if reg in (Reg.FQ_BASE_LO, Reg.FQ_BASE_HI, Reg.FQ_SIZE) and self.registers[Reg.FQ_CTRL] & 1:
            return False
        if reg == Reg.CQ_CTRL and value & 1 and not self.registers[reg] & 1:
            self.registers[Reg.CQ_HEAD] = 0
        if reg == Reg.FQ_CTRL and value & 1 and not self.registers[reg] & 1:
            self.registers[Reg.FQ_TAIL] = 0
        if reg == Reg.PQ_CTRL and value & 1 and not self.registers[reg] & 1:
            self.registers[Reg.PQ_TAIL] = 0
        if reg == Reg.PQ_CTRL and not value & 1 and self.registers[reg] & 1:
            pages.disabled()
        if reg == Reg.CTRL:
            current = self.registers[reg]
            dir_mode = value & 3 if value & 3 != 3 else current & 3
            distance = value >> 4 & 3 if value >> 4 & 3 != 3 else current >> 4 & 3
            self.registers[reg] = dir_mode | distance << 4
            return False
        if reg == Reg.CQ_STATUS:
            if value & CQ_STATUS_PRGR_FULL:
                pages.prgr_full = False
            if value & 2 and self.cq_error:
                self.cq_error = 0
                self.process_commands()
            return False
        if reg == Reg.PQ_STATUS:
            pages.write_status(value)
            return False
        if reg == Reg.FQ_STATUS:
            if value & 1:
                self.fq_overflow = False
            if value & 2:
                self.fq_write_error = False
            return False
        if reg == Reg.IRQ_STATUS:
            self.irq_status &= ~value
            if self.fault_msi_blocked and not self.fault_bits():
                self.fault_msi_blocked = False
            if pages.msi_blocked and not pages.queue_bits():
                pages.msi_blocked = False
            self.track_fault_msi()
            pages.track_msi()
            return False
        if reg == Reg.RESUME:
            self.resume(bits(value, 13, 8), bool(value & 1))
            return False
        self.registers[reg] = value & spec.writable_mask
        if reg in (Reg.CQ_TAIL, Reg.CQ_CTRL):
            self.process_commands()
        if reg in (Reg.IRQ_ENABLE, Reg.FQ_CTRL):
            self.track_fault_msi()
        if reg in (Reg.IRQ_ENABLE, Reg.PQ_CTRL):
            pages.track_msi()
        return False

    def raise_irq(self, bit):
        self.irq_status |= bit
        self.track_fault_msi()
        self.page_requests.track_msi()

    # per-port counters

    def port_handshake(self, port, write, access):
        """Count an accepted AR or AW of a port; return whether it counts as a micro-TLB hit."""
        allowed = not self.translate(access).fault
        return self.port_counters.handshake(port, write, access, allowed)

    def predicted_counter(self, offset):
        if offset in (PRQ_RECORD, PRQ_AUTO):
            return self.page_requests.counters[offset]
        return self.port_counters.value(offset)

    # fault-queue interrupt as MSI

    def fault_bits(self):
        return self.irq_status & self.registers[Reg.IRQ_ENABLE] & (Irq.FAULT | Irq.FQ_OVF | Irq.FQ_WERR)

    def track_fault_msi(self, own_error=False):
        """Count the fault MSI that a rise of the enabled fault-queue bits sends."""
        level = bool(self.fault_bits())
        rise = level and not self.fault_or
        self.fault_or = level
        if rise and self.registers[Reg.FQ_CTRL] & 2 and not self.fault_msi_blocked and not own_error:
            self.fault_msis += 1

    def fault_msi_error(self):
        """An error response on a fault MSI: WERR is set, and no MSI goes out until software clears the bits."""
        self.fq_write_error = True
        self.fault_msi_blocked = True
        self.irq_status |= Irq.FQ_WERR
        self.track_fault_msi(own_error=True)

    @property
    def irq_line(self):
        wired = self.irq_status & self.registers[Reg.IRQ_ENABLE]
        if self.registers[Reg.FQ_CTRL] & 2:
            wired &= ~(Irq.FAULT | Irq.FQ_OVF | Irq.FQ_WERR)
        if self.registers[Reg.PQ_CTRL] & 2:
            wired &= ~(Irq.PRQ | Irq.PQ_OVF | Irq.PQ_WERR)
        return bool(wired)

    # software stores open a new epoch once the current one has been used

    def write64(self, address, value):
        if self.sealed_epoch == self.memory.epoch:
            self.memory.new_epoch()
        self.memory.write64(address, value)

    def write_words(self, address, words):
        for index, word in enumerate(words):
            self.write64(address + 8 * index, word)

    def hardware_update(self, address, value):
        self.memory.write64(address, value, hardware=True)

    def seal(self):
        self.sealed_epoch = self.memory.epoch
        return self.memory.epoch

    # contexts

    def read_context(self, did, pid, epoch=None):
        """Resolve a device context as the directory walker would at an epoch."""
        memory = self.memory
        try:
            l1 = memory.read64(self.ddt_base + 8 * (did >> 6), epoch)
        except BusError:
            return ContextFault(Cause.DIR_ACCESS)
        if not l1 & 1 or l1 & DDT_L1_RESERVED:
            return ContextFault(Cause.DDT_INVALID)
        leaf = bits(l1, 45, 10) << PAGE_SHIFT
        try:
            words = memory.read_words(leaf + CONTEXT_BYTES * (did & 0x3F), 8, epoch)
        except BusError:
            return ContextFault(Cause.DIR_ACCESS)
        context = DeviceContext.decode(words)
        if not context.valid:
            return ContextFault(Cause.CTX_INVALID)
        stage1 = context.mode in (Mode.S1, Mode.NESTED)
        stage2 = context.mode in (Mode.S2, Mode.NESTED)
        process_table_span = max(PAGE_SIZE, PROCESS_ENTRY_BYTES << min(context.pt_size, 20)) >> PAGE_SHIFT
        if (
            context.mode > Mode.NESTED
            or context.has_reserved_bits()
            or (stage2 and context.s2_root_ppn & 3)
            or (stage1 and context.pide and (context.pt_size > 20 or context.pt_ppn & (process_table_span - 1)))
        ):
            return ContextFault(Cause.CTX_MISCONFIG, context.pide, context.suppress)
        if context.mode == Mode.FAULT_ALL:
            return ContextFault(Cause.FAULT_ALL, context.pide, context.suppress)
        asid = context.asid
        s1_root = context.s1_root_ppn
        if context.pide and stage1:
            if pid >> context.pt_size:
                return ContextFault(Cause.PT_INVALID, context.pide, context.suppress)
            try:
                entry_words = memory.read_words((context.pt_ppn << PAGE_SHIFT) + PROCESS_ENTRY_BYTES * pid, 2, epoch)
            except BusError:
                return ContextFault(Cause.DIR_ACCESS, context.pide, context.suppress)
            entry = ProcessEntry.decode(entry_words)
            if not entry.valid or any(entry.reserved_words):
                return ContextFault(Cause.PT_INVALID, context.pide, context.suppress)
            asid = entry.asid
            s1_root = entry.s1_root_ppn
        s1_format, s2_format = formats_of(context)
        return Context(
            did=did,
            pid=pid,
            mode=context.mode,
            pide=context.pide,
            stall=context.stall,
            suppress=context.suppress,
            ade=context.ade,
            sum=context.sum,
            vmid=context.vmid,
            asid=asid,
            s1_format=s1_format,
            s2_format=s2_format,
            s1_root=s1_root,
            s2_root=context.s2_root_ppn,
            pre=context.pre,
        )

    # one translation at one epoch

    def fault_outcome(self, access, cause, context=None, gpa=0, s1_table=False, reads=(), epoch=0, tags=None, walk=None):
        pide = bool(getattr(context, "pide", False))
        suppress = bool(getattr(context, "suppress", False))
        stall = bool(getattr(context, "stall", False))
        # a page fault of a PRE context goes back to the device as a hint instead of a record
        hint = bool(getattr(context, "pre", False)) and cause in PAGE_REQUEST_CAUSES
        record = None
        if not suppress and not hint:
            record = FaultRecord(
                cause=cause,
                write=access.write,
                exec=access.exec,
                priv=access.priv,
                s1_table=s1_table,
                pide=pide,
                did=access.did,
                pid=access.pid,
                iova=access.address & ~0xFFF & MASK64,
                gpa=(gpa & ~0xFFF) if cause == Cause.GUEST_PAGE_FAULT else 0,
            )
        stallable = cause in WALKER_CAUSES and stall and not suppress and record is not None
        kind, vmid, asid = tags or (None, 0, 0)
        # an A set early on a table page's stage-2 leaf stays set when the walk faults later
        reads = tuple(walk.reads) if walk else tuple(reads)
        updates = tuple(walk.updates) if walk else ()
        atomics = tuple(walk.atomics) if walk else ()
        events = tuple(walk.events) if walk else ()
        return Outcome(
            cause=cause,
            record=record,
            stallable=stallable,
            reads=reads,
            updates=updates,
            atomics=atomics,
            events=events,
            epoch=epoch,
            kind=kind,
            vmid=vmid,
            asid=asid,
            hint=hint,
        )

    def translate_with(self, access, context, epoch, cached_epoch=None, interference=None, reuse=False):
        """Walk with a resolved context against memory at an epoch, with walk-cache entries from cached_epoch."""
        address = access.address
        if isinstance(context, ContextFault):
            return self.fault_outcome(access, context.cause, context, epoch=epoch)
        if context.mode == Mode.BYPASS:
            if address >> 48:
                return self.fault_outcome(access, Cause.ACCESS_FAULT, context, epoch=epoch)
            return Outcome(pa=address, size=PAGE_SIZE, s1_size=PAGE_SIZE, epoch=epoch, dirty=True)
        tags = (context.kind, context.vmid, context.asid if context.kind != Kind.S2 else 0)
        try:
            if context.mode == Mode.S1:
                walk, leaf = translate_stage1(
                    self.memory,
                    context.s1_format,
                    context.s1_root,
                    address,
                    access,
                    context.sum,
                    context.ade,
                    epoch,
                    cached_epoch,
                    interference,
                )
                size = s1_size = leaf.size
                global_ = leaf.global_
                pa = leaf.address
                gpa_page = None
                dirty = bool(leaf.pte & PTE_D)
            elif context.mode == Mode.S2:
                walk, leaf = translate_stage2(
                    self.memory, context.s2_format, context.s2_root, address, access, context.ade, epoch, cached_epoch, interference
                )
                size = s1_size = leaf.size
                global_ = False
                pa = leaf.address
                gpa_page = address & ~(size - 1)
                dirty = bool(leaf.pte & PTE_D)
            else:
                walk, s1_leaf, s2_leaf = translate_nested(
                    self.memory,
                    context.s1_format,
                    context.s1_root,
                    context.s2_format,
                    context.s2_root,
                    address,
                    access,
                    context.sum,
                    context.ade,
                    epoch,
                    cached_epoch,
                    interference,
                    reuse,
                )
                s1_size = s1_leaf.size
                size = min(s1_leaf.size, s2_leaf.size)
                global_ = s1_leaf.global_
                pa = s2_leaf.address
                gpa_page = s1_leaf.address & ~(size - 1)
                dirty = bool(s1_leaf.pte & s2_leaf.pte & PTE_D)
        except WalkFault as fault:
            return self.fault_outcome(
                access, fault.cause, context, fault.gpa, fault.s1_table, epoch=epoch, tags=tags, walk=fault.walk
            )
        return Outcome(
            pa=pa,
            size=size,
            s1_size=s1_size,
            kind=tags[0],
            vmid=tags[1],
            asid=tags[2],
            global_=global_,
            gpa_page=gpa_page,
            reads=tuple(walk.reads),
            updates=tuple(walk.updates),
            atomics=tuple(walk.atomics),
            events=tuple(walk.events),
            restarts=tuple(walk.restarts),
            epoch=epoch,
            dirty=dirty or access.write,
        )

    def translate(self, access, epoch=None, interference=None, reuse=False):
        """The answer a block with empty caches gives at an epoch (default: now).

        interference maps a PTE address to the value that another agent
        stores there just after the walk's first read of it. With reuse, a
        nested walk's stage-2 translations start below the deepest stage-2
        pointer that the walk has read already, as a walk-cache hit may.
        """
        if epoch is None:
            epoch = self.seal()
        if self.dir_mode == DirMode.OFF:
            return Outcome(cause=Cause.DDT_INVALID, record=None, epoch=epoch)
        if self.dir_mode == DirMode.BARE:
            if access.address >> 48:
                return Outcome(cause=Cause.ACCESS_FAULT, record=None, epoch=epoch)
            return Outcome(pa=access.address, size=PAGE_SIZE, s1_size=PAGE_SIZE, epoch=epoch, dirty=True)
        context = self.read_context(access.did, access.pid, epoch)
        return self.translate_with(access, context, epoch, interference=interference, reuse=reuse)

    # legal answers while caches may hold older state

    def legal_contexts(self, did, pid):
        """Every context resolution the context cache may give now: the current one and older valid ones not yet invalidated."""
        now = self.seal()
        done = self.completed_invalidations()
        access = Access(0, did=did, pid=pid)
        covering = [inval for inval in done if self.covers_context(inval.command, access)]
        contexts = [self.read_context(did, pid, now)]
        for epoch in range(self.floor_epoch, now):
            if any(inval.epoch > epoch for inval in covering):
                continue
            context = self.read_context(did, pid, epoch)
            if isinstance(context, Context):
                contexts.append(context)
        return contexts

    def completed_invalidations(self):
        done = [sync.order for sync in self.syncs if sync.completed]
        if not done:
            return []
        last = max(done)
        return [inval for inval in self.invalidations if inval.order < last]

    @staticmethod
    def covers_context(command, access):
        if command.opcode == Opcode.INVAL_ALL:
            return True
        if command.opcode != Opcode.INVAL_CTX:
            return False
        return command.did == access.did and (not command.pid_valid or command.pid == access.pid)

    @staticmethod
    def covers_walk_cache(command, vmid):
        """Does an invalidation clear the walk-cache entries of vmid?"""
        if command.opcode == Opcode.INVAL_ALL:
            return True
        scoped = (Opcode.INVAL_VA, Opcode.INVAL_GPA, Opcode.INVAL_ASID, Opcode.INVAL_VMID)
        return command.opcode in scoped and command.vmid == vmid

    def walk_cache_may_hold(self, vmid, epoch):
        """May the walk cache still hold entries of vmid read at epoch, given completed SYNCs?"""
        return not any(
            inval.epoch > epoch and self.covers_walk_cache(inval.command, vmid) for inval in self.completed_invalidations()
        )

    @staticmethod
    def covers_entry(command, entry, address):
        """Does a TLB or walk-cache invalidation cover an entry that answered address?"""
        op = command.opcode
        if op == Opcode.INVAL_ALL:
            return True
        if entry.kind is None:
            return False
        if op == Opcode.INVAL_VMID:
            return entry.vmid == command.vmid
        if op == Opcode.INVAL_ASID:
            return entry.kind != Kind.S2 and entry.vmid == command.vmid and entry.asid == command.asid and not entry.global_
        if op == Opcode.INVAL_VA:
            if entry.kind == Kind.S2 or entry.vmid != command.vmid:
                return False
            if command.asid_valid and (entry.asid != command.asid or entry.global_):
                return False
            span = entry.s1_size or PAGE_SIZE
            return (address & ~(span - 1)) == (command.address & ~(span - 1))
        if op == Opcode.INVAL_GPA:
            if entry.vmid != command.vmid:
                return False
            if entry.kind == Kind.NESTED:
                return True
            if entry.kind != Kind.S2:
                return False
            span = entry.size or PAGE_SIZE
            return (address & ~(span - 1)) == (command.address & ~(span - 1))
        return False

    def legal_outcomes(self, access):
        """Every answer the block may give now, given completed SYNCs."""
        now = self.seal()
        if self.dir_mode != DirMode.TWO_LEVEL:
            return [self.translate(access, now)]
        done = self.completed_invalidations()
        context_invals = [inval for inval in done if self.covers_context(inval.command, access)]
        entry_invals = [
            inval for inval in done if inval.command.opcode not in (Opcode.INVAL_CTX, Opcode.RESUME, Opcode.PIN)
        ]

        def context_legal(epoch):
            return not any(inval.epoch > epoch for inval in context_invals)

        def entry_legal(outcome, epoch):
            return not any(inval.epoch > epoch and self.covers_entry(inval.command, outcome, access.address) for inval in entry_invals)

        answers = {}

        def add(outcome):
            answers.setdefault(outcome.signature(), outcome)

        for context_epoch in range(self.floor_epoch, now + 1):
            if context_epoch < now and not context_legal(context_epoch):
                continue
            context = self.read_context(access.did, access.pid, context_epoch)
            if context_epoch < now and not isinstance(context, Context):
                continue
            add(self.translate_with(access, context, now))
            if not isinstance(context, Context) or context.kind is None:
                continue
            for epoch in range(self.floor_epoch, now):
                if self.walk_cache_may_hold(context.vmid, epoch):
                    add(self.translate_with(access, context, now, cached_epoch=epoch))
                outcome = self.translate_with(access, context, epoch)
                if not outcome.fault and entry_legal(outcome, epoch):
                    add(outcome)
                older = self.read_context(access.did, access.pid, epoch)
                if isinstance(older, Context) and older.kind == context.kind and older.vmid == context.vmid:
                    outcome = self.translate_with(access, older, epoch)
                    same_space = older.asid == context.asid or outcome.global_
                    if same_space and not outcome.fault and entry_legal(outcome, epoch):
                        add(outcome)
        return list(answers.values())

    # commands

    def process_commands(self):
        """Execute commands from head to tail; return the events in order."""
        events = []
        if not self.registers[Reg.CQ_CTRL] & 1 or self.quiesced:
            return events
        base = self.queue_base(Reg.CQ_BASE_LO, Reg.CQ_BASE_HI)
        mask = self.cq_entries - 1
        while not self.cq_error and self.registers[Reg.CQ_HEAD] != self.registers[Reg.CQ_TAIL] & mask:
            head = self.registers[Reg.CQ_HEAD]
            try:
                words = self.memory.read_words(base + 16 * head, 2)
            except BusError:
                self.command_error(CommandError.FETCH)
                events.append(("error", CommandError.FETCH))
                break
            command = Command.decode(words)
            if not command.is_legal():
                self.command_error(CommandError.ILLEGAL)
                events.append(("error", CommandError.ILLEGAL))
                break
            events.append(self.execute(command))
            self.registers[Reg.CQ_HEAD] = (head + 1) & mask
        return events

    def command_error(self, code):
        self.cq_error = int(code)
        self.raise_irq(Irq.CQ_ERR)

    def execute(self, command):
        self.order += 1
        op = command.opcode
        if op in (
            Opcode.INVAL_VA,
            Opcode.INVAL_GPA,
            Opcode.INVAL_ASID,
            Opcode.INVAL_VMID,
            Opcode.INVAL_CTX,
            Opcode.INVAL_ALL,
        ):
            self.invalidations.append(Invalidation(command, self.seal(), self.order))
            self.pins = [pin for pin in self.pins if not self.covers_entry(command, pin, pin.va)]
            self.forget_covered(command)
            return ("inval", command)
        if op == Opcode.SYNC:
            sync = SyncState(len(self.syncs), command, self.order)
            self.syncs.append(sync)
            if command.msi:
                self.expected_msi.append((command.msi_address, command.msi_data, sync.index))
            return ("sync", sync)
        if op == Opcode.RESUME:
            return ("resume", self.resume(command.stall_tag, command.retry))
        if op == Opcode.PIN:
            self.pin_status = self.pin(command)
            return ("pin", self.pin_status)
        if op == Opcode.PRGR:
            return ("prgr", self.page_requests.prgr(command))
        raise AssertionError(op)

    def sync_completed(self, index=None):
        """Mark the oldest open SYNC complete (the block's MSI or status seen)."""
        for sync in self.syncs:
            if not sync.completed:
                assert index is None or index == sync.index, f"SYNC {index} completed before SYNC {sync.index}"
                sync.completed = True
                if sync.command.irq:
                    self.raise_irq(Irq.SYNC)
                return sync
        raise AssertionError("SYNC completion with no SYNC open")

    def open_syncs(self):
        return [sync for sync in self.syncs if not sync.completed]

    def pin(self, command):
        access = Access(command.address, did=command.did, pid=command.pid if command.pid_valid else 0, write=command.write)
        outcome = self.translate(access)
        if outcome.fault:
            return PinStatus.FAULT
        if outcome.kind is None:
            return PinStatus.OK
        # a write PIN that matches only a clean entry walks, and its fill overwrites that entry
        if access.write:
            clean, dirty = False, True
        else:
            clean, dirty = self.possible_d(access, outcome)
        entry = Pin(
            outcome.kind,
            outcome.vmid,
            outcome.asid,
            outcome.global_,
            command.address & ~(outcome.size - 1),
            outcome.size,
            outcome.s1_size,
            outcome.gpa_page or 0,
            clean,
            dirty,
        )
        self.translation_used(access, outcome, certain=False)
        for pin in self.pins:
            if (pin.kind, pin.vmid, pin.asid, pin.va, pin.size) == (entry.kind, entry.vmid, entry.asid, entry.va, entry.size):
                if access.write:
                    pin.clean, pin.dirty = False, True
                return PinStatus.OK
        if entry.size >= GIB:
            if sum(1 for pin in self.pins if pin.size >= GIB) >= 8:
                return PinStatus.LIMIT
        else:
            shift = 12 if entry.size == PAGE_SIZE else 21
            index = entry.va >> shift & 0x1FF
            same_set = [pin for pin in self.pins if pin.size < GIB and pin.va >> (12 if pin.size == PAGE_SIZE else 21) & 0x1FF == index]
            if len(same_set) >= 2:
                return PinStatus.LIMIT
        self.pins.append(entry)
        return PinStatus.OK

    def pinned(self, access, outcome):
        return self.pin_of(access, outcome) is not None

    def pin_of(self, access, outcome):
        if outcome.fault or outcome.kind is None:
            return None
        for pin in self.pins:
            same_tags = (pin.kind, pin.vmid) == (outcome.kind, outcome.vmid) and (pin.asid == outcome.asid or pin.global_)
            if same_tags and pin.size == outcome.size and pin.va == access.address & ~(pin.size - 1):
                return pin
        return None

    def possible_d(self, access, outcome):
        """Whether the entry that a read of access finds may lack D, and whether it may have D."""
        clean = not outcome.dirty
        held = self.held_pages.get((access.did, access.pid, access.address >> PAGE_SHIFT))
        if held is None:
            return clean, not clean
        if held.certain and len(self.held_pages) <= HELD_PAGES:
            return held.clean, held.dirty
        return held.clean or clean, held.dirty or not clean

    # entries the caches hold, for walker-read counts

    def settled_order(self):
        """Command order up to which every invalidation is known to have taken effect."""
        return max((sync.order for sync in self.syncs if sync.completed), default=0)

    def access_seen(self, access):
        """An upstream access was accepted; return its stamp for translation_used."""
        if self.dir_mode == DirMode.TWO_LEVEL:
            self.held_contexts.setdefault((access.did, access.pid), False)
            context = self.read_context(access.did, access.pid)
            if isinstance(context, Context) and context.kind is not None:
                self.walked_vmids[context.vmid] = self.order
        return self.settled_order()

    def translation_used(self, access, outcome=None, stamp=None, certain=True):
        """A translation of this access was used, so its entry and context are cached.

        An invalidation that covers the entry and was not settled when the
        access was accepted may have made its walk stale, and a stale walk
        fills nothing, so such an entry is only possibly held.
        """
        if outcome is None:
            outcome = self.translate(access)
        if stamp is None:
            stamp = self.settled_order()
        unsettled = [inval.command for inval in self.invalidations if inval.order > stamp]
        if self.dir_mode == DirMode.TWO_LEVEL:
            context_key = (access.did, access.pid)
            context_sure = not any(self.covers_context(command, access) for command in unsettled)
            self.held_contexts[context_key] = context_sure or bool(self.held_contexts.get(context_key))
        if outcome.fault or outcome.kind is None:
            return
        self.walked_vmids[outcome.vmid] = self.order
        certain = certain and not any(self.covers_entry(command, outcome, access.address) for command in unsettled)
        key = (access.did, access.pid, access.address >> PAGE_SHIFT)
        held = self.held_pages.get(key)
        if access.write:
            # the write hit an entry with D, or its fill overwrote the clean entry that it matched
            clean = bool(held and held.clean) and not certain
            dirty = True
        elif held and held.certain:
            clean, dirty = held.clean, held.dirty
        else:
            clean = bool(held and held.clean) or not outcome.dirty
            dirty = bool(held and held.dirty) or outcome.dirty
        self.held_pages[key] = Held(certain or bool(held and held.certain), outcome, clean, dirty)
        pin = self.pin_of(access, outcome)
        if pin is not None and access.write:
            pin.dirty = True
            pin.clean = pin.clean and not certain

    def forget_covered(self, command):
        """Drop the entries that an invalidation removes once its SYNC completes."""
        for key, held in list(self.held_pages.items()):
            if self.covers_entry(command, held.outcome, key[2] << PAGE_SHIFT):
                del self.held_pages[key]
            elif self.covers_context(command, Access(0, did=key[0], pid=key[1])):
                # a reloaded context entry may not probe a size that it has not filled since, so the next lookup may walk
                held.certain = False
        for did, pid in list(self.held_contexts):
            if self.covers_context(command, Access(0, did=did, pid=pid)):
                del self.held_contexts[(did, pid)]

    def clear_caches(self):
        self.pins = []
        self.held_pages = {}
        self.held_contexts = {}
        self.walked_vmids = {}
        self.port_counters.invalidate()
        self.floor_epoch = self.seal()

    def walked_since_clear(self, vmid):
        """Whether a walk of vmid may have filled the walk cache since a settled invalidation last cleared it."""
        if vmid not in self.walked_vmids:
            return False
        last = self.walked_vmids[vmid]
        return not any(
            last < inval.order and self.covers_walk_cache(inval.command, vmid) for inval in self.completed_invalidations()
        )

    def expected_reads(self, access):
        """Page-table and directory reads of an access made alone, as ((low, high), (low, high)).

        An entry used since the last invalidation that covers it is taken as
        held while no more than HELD_PAGES pages and HELD_CONTEXTS contexts
        have been used, although the specification lets any entry but a
        pinned one be evicted at any time.
        """
        if self.registers[Reg.CTRL] >> 4 & 3:
            raise ValueError("walker reads are predicted only with CTRL.PF_DIST = 0, because prefetches walk too")
        outcome = self.translate(access)
        if outcome.fault:
            raise ValueError(f"{access} faults, and a fault reports no walk reads")
        tables = len(outcome.reads)
        directory = 0
        if self.dir_mode == DirMode.TWO_LEVEL:
            context = self.read_context(access.did, access.pid)
            process_entry = isinstance(context, Context) and context.pide and context.mode in (Mode.S1, Mode.NESTED)
            directory = 3 if process_entry else 2
        held_context = self.held_contexts.get((access.did, access.pid))
        if held_context and len(self.held_contexts) <= HELD_CONTEXTS:
            directory_reads = (0, 0)
        elif held_context is None:
            directory_reads = (directory, directory)
        else:
            directory_reads = (0, directory)
        if outcome.kind is None:
            return (0, 0), directory_reads
        walk = (1, tables) if self.walked_since_clear(outcome.vmid) else (tables, tables)
        pin = self.pin_of(access, outcome)
        held = self.held_pages.get((access.did, access.pid, access.address >> PAGE_SHIFT))
        if pin is not None:
            found = pin
        elif held and held.certain and len(self.held_pages) <= HELD_PAGES:
            found = held
        elif held:
            return (0, tables), directory_reads
        else:
            return walk, directory_reads
        # an entry without D does not allow a write, which walks once and makes the entry dirty
        if not access.write or not found.clean:
            table_reads = (0, 0)
        elif not found.dirty:
            table_reads = walk
        else:
            table_reads = (0, tables)
        return table_reads, directory_reads

    # Q-channel

    def quiesce_outcomes(self, address_valid=False, unretired=0, head_fetched=None, page_request_valid=False, page_reasons=None, buffers_full=()):
        """The answers the block may give to a quiesce request, and the reasons for a deny.

        address_valid tells that an upstream ARVALID or AWVALID was high
        while the drain had not ended, unretired counts the commands between
        the block's CQ_HEAD and CQ_TAIL when it saw the request, and
        head_fetched tells whether the command at CQ_HEAD had been read by
        then (None when its read was still in flight). page_request_valid
        tells that a prq_valid input was high during the drain,
        page_reasons is page_requests.quiesce_reasons() taken when the
        request was made (now when None), and buffers_full lists the ports
        whose prq_ready was low with prq_valid low at that time.
        """
        reasons = []
        if self.stalled:
            reasons.append("stalled transaction")
        if address_valid:
            reasons.append("address valid during the drain")
        if page_request_valid:
            reasons.append("page request presented during the drain")
        page_certain, page_possible = self.page_requests.quiesce_reasons() if page_reasons is None else page_reasons
        reasons += page_certain
        for port in buffers_full:
            reason = f"page request waiting in the buffer of port {port}"
            if reason not in reasons:
                reasons.append(reason)
        ring_on = self.registers[Reg.CQ_CTRL] & 1
        if ring_on and self.registers[Reg.CQ_HEAD] != self.registers[Reg.CQ_TAIL] & (self.cq_entries - 1):
            reasons.append("commands left in the ring")
        elif ring_on and not self.cq_error and unretired >= 2:
            reasons.append("commands left in the ring")
        if reasons:
            return {"deny"}, reasons
        # a single unretired command retires in the drain only if the queue had fetched it
        if ring_on and not self.cq_error and unretired == 1:
            if head_fetched is None:
                return {"accept", "deny"}, []
            if not head_fetched:
                return {"deny"}, ["commands left in the ring"]
        if page_possible:
            return {"accept", "deny"}, []
        return {"accept"}, []

    def quiesce_accepted(self):
        """Enter the stopped state; return the rules that the accept broke."""
        broken = []
        if self.open_syncs():
            broken.append(f"{len(self.open_syncs())} SYNC still open")
        if self.stalled:
            broken.append("stalled transactions left")
        broken += self.page_requests.unfinished()
        self.quiesced = True
        if self.registers[Reg.PWR_CTRL] & 1:
            self.clear_caches()
        return broken

    def quiesce_released(self):
        """Leave the stopped state and run the commands posted while stopped."""
        self.quiesced = False
        return self.process_commands()

    def stall_seen(self, record):
        self.stalled[record.stall_tag] = record

    def qactive_when_idle(self, address_valid=False, psel=False):
        """qactive_o once every unit enable is off: the inputs and commands waiting in the enabled ring."""
        waiting = self.registers[Reg.CQ_HEAD] != self.registers[Reg.CQ_TAIL] & (self.cq_entries - 1)
        ring = bool(self.registers[Reg.CQ_CTRL] & 1) and waiting
        return address_valid or psel or ring

    # faults

    def fault_queue_free(self):
        entries = self.fq_entries
        used = (self.registers[Reg.FQ_TAIL] - self.registers[Reg.FQ_HEAD]) % entries
        capacity = entries - 1 if self.fault_queue_keeps_one_free else entries
        return capacity - used

    def record_fault(self, outcome, stall_tag=None):
        """Account one fault the block answered; return the record it must write, or None."""
        if outcome.record is None or not self.registers[Reg.FQ_CTRL] & 1:
            return None
        if self.fault_queue_free() <= 0:
            self.fq_overflow = True
            self.raise_irq(Irq.FQ_OVF)
            return None
        record = outcome.record
        if stall_tag is not None:
            record = FaultRecord(**{**record.__dict__, "stalled": True, "stall_tag": stall_tag})
        tail = self.registers[Reg.FQ_TAIL]
        address = self.queue_base(Reg.FQ_BASE_LO, Reg.FQ_BASE_HI) + 32 * tail
        self.memory.write_words(address, record.encode())
        self.registers[Reg.FQ_TAIL] = (tail + 1) % self.fq_entries
        self.records.append(record)
        self.raise_irq(Irq.FAULT)
        if stall_tag is not None:
            self.stalled[stall_tag] = record
        return record

    def resume(self, tag, retry):
        record = self.stalled.pop(tag, None)
        if record is None:
            return None
        return ("retry" if retry else "terminate", tag)

    # walker reads allowed by the third invariant

    def table_pages(self, context, epoch):
        pages = set()
        s1, s2 = context.s1_format, context.s2_format

        def tree(fmt, root, translate=None):
            found = set()
            pending = [(root << PAGE_SHIFT, fmt.levels - 1, True)]
            while pending:
                table, level, top = pending.pop()
                entries = (1 << fmt.top_bits) if top else 512
                for page in range(table >> PAGE_SHIFT, (table + 8 * entries + PAGE_SIZE - 1) >> PAGE_SHIFT):
                    found.add(page if translate is None else translate(page))
                if level == 0:
                    continue
                for index in range(entries):
                    address = table + 8 * index
                    physical = address if translate is None else self.gpa_to_pa(context, address, epoch)
                    if physical is None:
                        continue
                    try:
                        pte = self.memory.read64(physical, epoch)
                    except BusError:
                        continue
                    if pte & PTE_V and not pte & (PTE_R | PTE_X | PTE_RESERVED) and not (pte & PTE_W):
                        pending.append((pte_ppn(pte) << PAGE_SHIFT, level - 1, False))
            return {page for page in found if page is not None}

        if context.mode in (Mode.S2, Mode.NESTED):
            pages |= tree(s2, context.s2_root)
        if context.mode == Mode.S1:
            pages |= tree(s1, context.s1_root)
        if context.mode == Mode.NESTED:

            def page_translate(gpa_page):
                physical = self.gpa_to_pa(context, gpa_page << PAGE_SHIFT, epoch)
                return None if physical is None else physical >> PAGE_SHIFT

            pages |= tree(s1, context.s1_root, page_translate)
        return pages

    def gpa_to_pa(self, context, gpa, epoch):
        try:
            _, leaf = translate_stage2(self.memory, context.s2_format, context.s2_root, gpa, Access(gpa), True, epoch)
        except WalkFault:
            return None
        return leaf.address

    def reachable_pages(self, pids=(0,)):
        """Pages the walker may read: directory, contexts, process and page tables, command ring.

        Tables of an older epoch stay reachable while the walk cache may
        still hold that epoch's entries of the context's VMID.
        """
        pages = set()
        if self.registers[Reg.CQ_CTRL] & 1:
            base = self.queue_base(Reg.CQ_BASE_LO, Reg.CQ_BASE_HI)
            pages |= set(range(base >> PAGE_SHIFT, (base + 16 * self.cq_entries + PAGE_SIZE - 1) >> PAGE_SHIFT))
        if self.dir_mode != DirMode.TWO_LEVEL:
            return pages
        root = self.ddt_base
        pages |= {root >> PAGE_SHIFT, (root >> PAGE_SHIFT) + 1}
        now = self.memory.epoch
        for epoch in range(now + 1):
            for high in range(1024):
                try:
                    l1 = self.memory.read64(root + 8 * high, epoch)
                except BusError:
                    continue
                if not l1 & 1 or l1 & DDT_L1_RESERVED:
                    continue
                leaf = bits(l1, 45, 10)
                pages.add(leaf)
                for low in range(64):
                    did = high << 6 | low
                    try:
                        words = self.memory.read_words((leaf << PAGE_SHIFT) + 64 * low, 8, epoch)
                    except BusError:
                        continue
                    raw = DeviceContext.decode(words)
                    if not raw.valid:
                        continue
                    if raw.pide:
                        table = raw.pt_ppn << PAGE_SHIFT
                        span = max(PAGE_SIZE, PROCESS_ENTRY_BYTES << raw.pt_size) if raw.pt_size <= 20 else PAGE_SIZE
                        pages |= set(range(table >> PAGE_SHIFT, (table + span) >> PAGE_SHIFT))
                    for pid in pids:
                        context = self.read_context(did, pid, epoch)
                        if isinstance(context, Context) and context.kind is not None:
                            # a context that the context cache still holds walks the current tables once the walk cache is cleared
                            tables = epoch if self.walk_cache_may_hold(context.vmid, epoch) else now
                            pages |= self.table_pages(context, tables)
        return pages
