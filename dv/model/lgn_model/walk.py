from dataclasses import dataclass, field

from .formats import (
    PAGE_SHIFT,
    PPN_BITS,
    PTE_A,
    PTE_D,
    PTE_G,
    PTE_R,
    PTE_RESERVED,
    PTE_U,
    PTE_V,
    PTE_W,
    PTE_X,
    Cause,
    pte_ppn,
)
from .memory import BusError

GIB = 1 << 30
WALK_READ_LIMIT = 24


@dataclass(frozen=True)
class Format:
    name: str
    levels: int
    top_bits: int
    address_bits: int
    guest: bool

    def index(self, address, level):
        width = self.top_bits if level == self.levels - 1 else 9
        return (address >> (PAGE_SHIFT + 9 * level)) & ((1 << width) - 1)

    def address_ok(self, address):
        if self.guest:
            return address >> self.address_bits == 0
        top = address >> (self.address_bits - 1)
        return top == 0 or top == (1 << (64 - self.address_bits + 1)) - 1


SV39 = Format("Sv39", 3, 9, 39, False)
SV48 = Format("Sv48", 4, 9, 48, False)
SV39X4 = Format("Sv39x4", 3, 11, 41, True)
SV48X4 = Format("Sv48x4", 4, 11, 50, True)


def level_size(level):
    return 1 << (PAGE_SHIFT + 9 * level)


class WalkFault(Exception):
    def __init__(self, cause, gpa=0, s1_table=False):
        super().__init__(f"{Cause(cause).name} gpa={gpa:#x} s1_table={s1_table}")
        self.cause = cause
        self.gpa = gpa
        self.s1_table = s1_table
        self.walk = None


class CompareFailed(Exception):
    def __init__(self, step):
        super().__init__(f"AtomicCompare failed, walk restarts at read {step}")
        self.step = step


@dataclass
class Leaf:
    address: int
    size: int
    pte: int
    global_: bool
    pte_address: int
    step: int = 0
    gpa: int = 0


@dataclass
class Walk:
    """One walk of one stage or of both. Keeps every read and AtomicCompare in order.

    A failed AtomicCompare restarts the walk at the read of the PTE that
    changed. The reads before that point are replayed from the trace of the
    attempt, with the walk's own successful updates applied, so they are
    neither issued nor counted again.
    """

    memory: object
    epoch: int = None
    ade: bool = False
    cached_epoch: int = None
    interference: dict = field(default_factory=dict)
    reuse: bool = False
    reads: list = field(default_factory=list)
    updates: list = field(default_factory=list)
    atomics: list = field(default_factory=list)
    events: list = field(default_factory=list)
    restarts: list = field(default_factory=list)
    pending: list = field(default_factory=list)
    overlay: dict = field(default_factory=dict)
    trace: list = field(default_factory=list)
    replay: list = field(default_factory=list)
    known: dict = field(default_factory=dict)
    pointers: dict = field(default_factory=dict)
    attempt_pointers: dict = field(default_factory=dict)
    interfered: set = field(default_factory=set)

    @property
    def reads_since_restart(self):
        return len(self.reads) - (self.restarts[-1] if self.restarts else 0)

    @property
    def failed_compares(self):
        return sum(1 for _, compare, _, original in self.atomics if original is not None and original != compare)

    def current(self, address):
        if address in self.overlay:
            if address >> PAGE_SHIFT in self.memory.error_pages:
                raise BusError(address)
            return self.overlay[address]
        if self.cached_epoch is not None:
            # a walk-cache entry holds only a valid pointer, so older leaves are never reused
            older = self.memory.read64(address, self.cached_epoch)
            if older & PTE_V and not older & (PTE_R | PTE_W | PTE_X | PTE_RESERVED):
                return older
        return self.memory.read64(address, self.epoch)

    def read(self, address):
        step = len(self.trace)
        if step < len(self.replay):
            replayed, value = self.replay[step]
            assert replayed == address, f"replayed read {replayed:#x} differs from {address:#x}"
        else:
            self.reads.append(address)
            self.events.append(("read", address))
            value = self.current(address)
            if address in self.interference and address not in self.interfered:
                self.interfered.add(address)
                self.overlay[address] = self.interference[address]
        self.trace.append((address, value))
        self.known[address] = value
        return value

    def update(self, address, wanted, step):
        """One AtomicCompare that sets wanted on the walk's own copy of the PTE."""
        compare = self.known[address]
        swap = compare | wanted
        if swap == compare:
            return
        self.events.append(("compare", address))
        if address >> PAGE_SHIFT in self.memory.atomic_error_pages:
            self.atomics.append((address, compare, swap, None))
            raise WalkFault(Cause.ACCESS_FAULT)
        original = self.current(address)
        self.atomics.append((address, compare, swap, original))
        if original != compare:
            raise CompareFailed(step)
        self.overlay[address] = swap
        self.updates.append((address, compare, swap))
        self.known[address] = swap
        if self.trace[step][0] == address:
            self.trace[step] = (address, swap)

    def commit(self):
        """Make the deferred A/D updates in walk order, once every check has passed."""
        pending, self.pending = self.pending, []
        for address, wanted, step in pending:
            self.update(address, wanted, step)

    def run(self, body):
        while True:
            self.trace = []
            self.pending = []
            self.attempt_pointers = {}
            try:
                return body()
            except CompareFailed as failed:
                self.replay = self.trace[: failed.step]
                self.restarts.append(len(self.reads))
            except WalkFault as fault:
                fault.walk = self
                raise

    def stage(self, fmt, root_ppn, address, access, guest, sum_=False, table_address=None, early=False):
        """Walk one stage; access is 'r', 'w' or 'x'; guest selects stage-2 rules.

        An early walk makes its leaf's A/D update at once instead of after
        the last check of the walk.
        """
        cause = Cause.GUEST_PAGE_FAULT if guest else Cause.S1_PAGE_FAULT
        fault_gpa = address if guest else 0
        system_ppn = table_address is None
        if not fmt.address_ok(address):
            raise WalkFault(cause, gpa=fault_gpa)
        table = root_ppn << PAGE_SHIFT
        global_ = False
        top = fmt.levels - 1
        if self.reuse and guest:
            # the walk cache may hold the deepest stage-2 pointer that this walk has read already,
            # and a replayed part of the walk repeats its own attempt
            pointers = self.pointers if len(self.trace) >= len(self.replay) else self.attempt_pointers
            for level in range(1, fmt.levels):
                pointer = pointers.get((root_ppn, level, address >> (PAGE_SHIFT + 9 * level)))
                if pointer is not None:
                    table = pte_ppn(pointer) << PAGE_SHIFT
                    top = level - 1
                    break
        for level in range(top, -1, -1):
            entry_address = table + 8 * fmt.index(address, level)
            physical = table_address(entry_address) if table_address else entry_address
            try:
                pte = self.read(physical)
            except BusError:
                raise WalkFault(Cause.ACCESS_FAULT) from None
            step = len(self.trace) - 1
            leaf = bool(pte & (PTE_R | PTE_X))
            if not pte & PTE_V or (pte & PTE_W and not pte & PTE_R) or pte & PTE_RESERVED:
                raise WalkFault(cause, gpa=fault_gpa)
            if not leaf and (level == 0 or pte & (PTE_A | PTE_D | PTE_U)):
                raise WalkFault(cause, gpa=fault_gpa)
            if system_ppn and pte_ppn(pte) >> PPN_BITS:
                raise WalkFault(cause, gpa=fault_gpa)
            global_ = global_ or bool(pte & PTE_G)
            if leaf:
                size = level_size(level)
                if pte_ppn(pte) & ((size >> PAGE_SHIFT) - 1):
                    raise WalkFault(cause, gpa=fault_gpa)
                self.check(pte, access, guest, sum_, cause, fault_gpa)
                wanted = PTE_A | (PTE_D if access == "w" else 0)
                if pte & wanted != wanted:
                    if not self.ade:
                        raise WalkFault(cause, gpa=fault_gpa)
                    if early:
                        self.update(physical, wanted, step)
                    else:
                        if table_address:
                            table_address.leaf_written()
                        self.pending.append((physical, wanted, step))
                output = ((pte_ppn(pte) << PAGE_SHIFT) & ~(size - 1)) | (address & (size - 1))
                return Leaf(output, size, pte, global_ and not guest, physical, step, address)
            if guest:
                key = (root_ppn, level, address >> (PAGE_SHIFT + 9 * level))
                self.pointers[key] = self.attempt_pointers[key] = pte
            table = pte_ppn(pte) << PAGE_SHIFT
        raise AssertionError("unreachable")

    @staticmethod
    def check(pte, access, guest, sum_, cause, fault_gpa):
        if access == "x":
            allowed = pte & PTE_X
        elif access == "w":
            allowed = pte & PTE_W
        else:
            allowed = pte & PTE_R
        if guest:
            allowed = allowed and pte & PTE_U
        elif access.priv:
            allowed = allowed and (not pte & PTE_U or (sum_ and access != "x"))
        else:
            allowed = allowed and pte & PTE_U
        if not allowed:
            raise WalkFault(cause, gpa=fault_gpa)


class AccessType(str):
    """'r', 'w' or 'x' with the privilege of the access attached."""

    def __new__(cls, kind, priv=False):
        value = super().__new__(cls, kind)
        value.priv = priv
        return value


def access_type(access):
    kind = "x" if access.exec else ("w" if access.write else "r")
    return AccessType(kind, access.priv)


def translate_stage1(
    memory, fmt, root_ppn, address, access, sum_=False, ade=False, epoch=None, cached_epoch=None, interference=None
):
    walk = Walk(memory, epoch, ade, cached_epoch, dict(interference or {}))

    def body():
        leaf = walk.stage(fmt, root_ppn, address, access_type(access), guest=False, sum_=sum_)
        walk.commit()
        return leaf

    return walk, walk.run(body)


def translate_stage2(memory, fmt, root_ppn, gpa, access, ade=False, epoch=None, cached_epoch=None, interference=None):
    walk = Walk(memory, epoch, ade, cached_epoch, dict(interference or {}))

    def body():
        leaf = walk.stage(fmt, root_ppn, gpa, access_type(access), guest=True)
        walk.commit()
        return leaf

    return walk, walk.run(body)


class TablePages:
    """Stage-2 translation of the stage-1 table pages of one nested walk.

    Keeps the stage-2 leaf of the last table page, which the stage-1 leaf's
    own update needs with W=1 and gets D on.
    """

    def __init__(self, walk, fmt, root_ppn):
        self.walk = walk
        self.fmt = fmt
        self.root_ppn = root_ppn
        self.kept = None

    def __call__(self, gpa):
        try:
            self.kept = self.walk.stage(self.fmt, self.root_ppn, gpa, AccessType("r"), guest=True, early=True)
        except WalkFault as fault:
            if fault.cause == Cause.GUEST_PAGE_FAULT:
                raise WalkFault(Cause.GUEST_PAGE_FAULT, gpa=gpa, s1_table=True) from None
            raise
        return self.kept.address

    def leaf_written(self):
        kept = self.kept
        if not kept.pte & PTE_W:
            raise WalkFault(Cause.GUEST_PAGE_FAULT, gpa=kept.gpa, s1_table=True)
        self.walk.pending.append((kept.pte_address, PTE_A | PTE_D, kept.step))


def translate_nested(
    memory,
    s1_fmt,
    s1_root,
    s2_fmt,
    s2_root,
    address,
    access,
    sum_=False,
    ade=False,
    epoch=None,
    cached_epoch=None,
    interference=None,
    reuse=False,
):
    walk = Walk(memory, epoch, ade, cached_epoch, dict(interference or {}), reuse)

    def body():
        table_pages = TablePages(walk, s2_fmt, s2_root)
        s1_leaf = walk.stage(s1_fmt, s1_root, address, access_type(access), guest=False, sum_=sum_, table_address=table_pages)
        s2_leaf = walk.stage(s2_fmt, s2_root, s1_leaf.address, access_type(access), guest=True)
        walk.commit()
        return s1_leaf, s2_leaf

    s1_leaf, s2_leaf = walk.run(body)
    return walk, s1_leaf, s2_leaf
