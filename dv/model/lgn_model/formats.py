from dataclasses import dataclass
from enum import IntEnum

PAGE_SHIFT = 12
PAGE_SIZE = 1 << PAGE_SHIFT
PA_BITS = 48
PPN_BITS = 36
PA_MASK = (1 << PA_BITS) - 1
MASK64 = (1 << 64) - 1


def bits(value, high, low):
    return (value >> low) & ((1 << (high - low + 1)) - 1)


def field_mask(high, low):
    return ((1 << (high - low + 1)) - 1) << low


class DirMode(IntEnum):
    OFF = 0
    BARE = 1
    TWO_LEVEL = 2


class Mode(IntEnum):
    FAULT_ALL = 0
    BYPASS = 1
    S1 = 2
    S2 = 3
    NESTED = 4


class Kind(IntEnum):
    S1 = 1
    S2 = 2
    NESTED = 3


class Cause(IntEnum):
    DDT_INVALID = 0x01
    CTX_INVALID = 0x02
    CTX_MISCONFIG = 0x03
    PT_INVALID = 0x04
    DIR_ACCESS = 0x05
    FAULT_ALL = 0x06
    S1_PAGE_FAULT = 0x10
    GUEST_PAGE_FAULT = 0x11
    ACCESS_FAULT = 0x12


class Opcode(IntEnum):
    INVAL_VA = 0x01
    INVAL_GPA = 0x02
    INVAL_ASID = 0x03
    INVAL_VMID = 0x04
    INVAL_CTX = 0x05
    INVAL_ALL = 0x06
    PIN = 0x07
    RESUME = 0x08
    SYNC = 0x09
    PRGR = 0x0A


class CommandError(IntEnum):
    NONE = 0
    ILLEGAL = 1
    FETCH = 2
    MSI = 3


class PinStatus(IntEnum):
    OK = 0
    LIMIT = 1
    FAULT = 2


# pte bits
PTE_V = 1 << 0
PTE_R = 1 << 1
PTE_W = 1 << 2
PTE_X = 1 << 3
PTE_U = 1 << 4
PTE_G = 1 << 5
PTE_A = 1 << 6
PTE_D = 1 << 7
PTE_RESERVED = field_mask(63, 54)
PTE_PPN_SHIFT = 10
PTE_PPN_MASK = (1 << 44) - 1


def pte_ppn(pte):
    return (pte >> PTE_PPN_SHIFT) & PTE_PPN_MASK


def make_pte(ppn, flags):
    return ((ppn & PTE_PPN_MASK) << PTE_PPN_SHIFT) | flags


# directory and context
DDT_L1_ENTRIES = 1024
DDT_L1_RESERVED = field_mask(9, 1) | field_mask(63, 46)
CONTEXT_BYTES = 64


def make_ddt_entry(leaf_ppn, valid=True):
    return ((leaf_ppn & ((1 << PPN_BITS) - 1)) << 10) | int(valid)


@dataclass
class DeviceContext:
    valid: bool = True
    mode: int = Mode.BYPASS
    s1_sv48: bool = False
    s2_sv48: bool = False
    ade: bool = False
    stall: bool = False
    suppress: bool = False
    pide: bool = False
    sum: bool = False
    pt_size: int = 0
    vmid: int = 0
    asid: int = 0
    s1_root_ppn: int = 0
    s2_root_ppn: int = 0
    pt_ppn: int = 0
    pre: bool = False
    reserved_words: tuple = (0, 0, 0, 0, 0, 0, 0, 0)

    def encode(self):
        dw0 = (
            int(self.valid)
            | (self.mode & 7) << 1
            | int(self.s1_sv48) << 4
            | int(self.s2_sv48) << 5
            | int(self.ade) << 6
            | int(self.stall) << 7
            | int(self.suppress) << 8
            | int(self.pide) << 9
            | int(self.sum) << 10
            | (self.pt_size & 0x1F) << 11
            | (self.vmid & 0xFFFF) << 16
            | (self.asid & 0xFFFF) << 32
            | int(self.pre) << 48
        )
        words = [dw0, self.s1_root_ppn, self.s2_root_ppn, self.pt_ppn, 0, 0, 0, 0]
        return [w | r for w, r in zip(words, self.reserved_words)]

    @classmethod
    def decode(cls, words):
        dw0 = words[0]
        context = cls(
            valid=bool(dw0 & 1),
            mode=bits(dw0, 3, 1),
            s1_sv48=bool(bits(dw0, 4, 4)),
            s2_sv48=bool(bits(dw0, 5, 5)),
            ade=bool(bits(dw0, 6, 6)),
            stall=bool(bits(dw0, 7, 7)),
            suppress=bool(bits(dw0, 8, 8)),
            pide=bool(bits(dw0, 9, 9)),
            sum=bool(bits(dw0, 10, 10)),
            pt_size=bits(dw0, 15, 11),
            vmid=bits(dw0, 31, 16),
            asid=bits(dw0, 47, 32),
            s1_root_ppn=bits(words[1], 35, 0),
            s2_root_ppn=bits(words[2], 35, 0),
            pt_ppn=bits(words[3], 35, 0),
            pre=bool(bits(dw0, 48, 48)),
        )
        context.reserved_words = (
            dw0 & field_mask(63, 49),
            words[1] & field_mask(63, 36),
            words[2] & field_mask(63, 36),
            words[3] & field_mask(63, 36),
            words[4],
            words[5],
            words[6],
            words[7],
        )
        return context

    def has_reserved_bits(self):
        return any(self.reserved_words)


@dataclass
class ProcessEntry:
    valid: bool = True
    asid: int = 0
    s1_root_ppn: int = 0
    reserved_words: tuple = (0, 0)

    def encode(self):
        dw0 = int(self.valid) | (self.asid & 0xFFFF) << 16
        return [dw0 | self.reserved_words[0], (self.s1_root_ppn & ((1 << 36) - 1)) | self.reserved_words[1]]

    @classmethod
    def decode(cls, words):
        entry = cls(
            valid=bool(words[0] & 1),
            asid=bits(words[0], 31, 16),
            s1_root_ppn=bits(words[1], 35, 0),
        )
        entry.reserved_words = (
            words[0] & (field_mask(15, 1) | field_mask(63, 32)),
            words[1] & field_mask(63, 36),
        )
        return entry


PROCESS_ENTRY_BYTES = 16


# commands
COMMAND_BYTES = 16

COMMAND_FIELDS = {
    Opcode.INVAL_VA: (field_mask(8, 0) | field_mask(47, 16), field_mask(63, 12)),
    Opcode.INVAL_GPA: (field_mask(7, 0) | field_mask(31, 16), field_mask(63, 12)),
    Opcode.INVAL_ASID: (field_mask(7, 0) | field_mask(47, 16), 0),
    Opcode.INVAL_VMID: (field_mask(7, 0) | field_mask(31, 16), 0),
    Opcode.INVAL_CTX: (field_mask(8, 0) | field_mask(51, 16), 0),
    Opcode.INVAL_ALL: (field_mask(7, 0), 0),
    Opcode.PIN: (field_mask(9, 0) | field_mask(51, 16), field_mask(63, 12)),
    Opcode.RESUME: (field_mask(8, 0) | field_mask(21, 16), 0),
    Opcode.SYNC: (field_mask(9, 0) | field_mask(63, 32), field_mask(47, 2)),
    Opcode.PRGR: (field_mask(10, 0) | field_mask(60, 12), 0),
}
PRGR_CODES = (0, 1, 15)


@dataclass
class Command:
    opcode: int
    vmid: int = 0
    asid: int = 0
    asid_valid: bool = False
    address: int = 0
    did: int = 0
    pid: int = 0
    pid_valid: bool = False
    write: bool = False
    retry: bool = False
    stall_tag: int = 0
    msi: bool = False
    irq: bool = False
    msi_data: int = 0
    msi_address: int = 0
    port: int = 0
    group: int = 0
    code: int = 0
    extra_bits: tuple = (0, 0)

    def encode(self):
        op = self.opcode
        dw0 = op & 0xFF
        dw1 = 0
        if op == Opcode.INVAL_VA:
            dw0 |= int(self.asid_valid) << 8 | (self.vmid & 0xFFFF) << 16 | (self.asid & 0xFFFF) << 32
            dw1 = self.address & field_mask(63, 12)
        elif op == Opcode.INVAL_GPA:
            dw0 |= (self.vmid & 0xFFFF) << 16
            dw1 = self.address & field_mask(63, 12)
        elif op == Opcode.INVAL_ASID:
            dw0 |= (self.vmid & 0xFFFF) << 16 | (self.asid & 0xFFFF) << 32
        elif op == Opcode.INVAL_VMID:
            dw0 |= (self.vmid & 0xFFFF) << 16
        elif op == Opcode.INVAL_CTX:
            dw0 |= int(self.pid_valid) << 8 | (self.did & 0xFFFF) << 16 | (self.pid & 0xFFFFF) << 32
        elif op == Opcode.PIN:
            dw0 |= int(self.write) << 8 | int(self.pid_valid) << 9
            dw0 |= (self.did & 0xFFFF) << 16 | (self.pid & 0xFFFFF) << 32
            dw1 = self.address & field_mask(63, 12)
        elif op == Opcode.RESUME:
            dw0 |= int(self.retry) << 8 | (self.stall_tag & 0x3F) << 16
        elif op == Opcode.SYNC:
            dw0 |= int(self.msi) << 8 | int(self.irq) << 9 | (self.msi_data & MASK64 >> 32) << 32
            dw1 = self.msi_address & field_mask(47, 2)
        elif op == Opcode.PRGR:
            dw0 |= (self.port & 3) << 8 | int(self.pid_valid) << 10 | (self.code & 0xF) << 12
            dw0 |= (self.did & 0xFFFF) << 16 | (self.pid & 0xFFFFF) << 32 | (self.group & 0x1FF) << 52
        return [dw0 | self.extra_bits[0], dw1 | self.extra_bits[1]]

    @classmethod
    def decode(cls, words):
        dw0, dw1 = words
        op = dw0 & 0xFF
        command = cls(opcode=op)
        command.vmid = bits(dw0, 31, 16)
        command.did = bits(dw0, 31, 16)
        command.asid = bits(dw0, 47, 32)
        command.pid = bits(dw0, 51, 32)
        command.asid_valid = bool(bits(dw0, 8, 8))
        pid_valid_bit = {Opcode.PIN: 9, Opcode.PRGR: 10}.get(op, 8)
        command.pid_valid = bool(bits(dw0, pid_valid_bit, pid_valid_bit))
        command.write = bool(bits(dw0, 8, 8))
        command.retry = bool(bits(dw0, 8, 8))
        command.msi = bool(bits(dw0, 8, 8))
        command.irq = bool(bits(dw0, 9, 9))
        command.stall_tag = bits(dw0, 21, 16)
        command.msi_data = bits(dw0, 63, 32)
        command.address = dw1 & field_mask(63, 12)
        command.msi_address = dw1 & field_mask(47, 2)
        command.port = bits(dw0, 9, 8)
        command.code = bits(dw0, 15, 12)
        command.group = bits(dw0, 60, 52)
        command.extra_bits = (dw0, dw1)
        return command

    def is_legal(self):
        if self.opcode not in COMMAND_FIELDS:
            return False
        mask0, mask1 = COMMAND_FIELDS[Opcode(self.opcode)]
        dw0, dw1 = self.extra_bits
        if self.opcode == Opcode.PRGR and bits(dw0, 15, 12) not in PRGR_CODES:
            return False
        return not (dw0 & ~mask0 & MASK64) and not (dw1 & ~mask1 & MASK64)


# fault records
FAULT_RECORD_BYTES = 32


@dataclass(frozen=True)
class FaultRecord:
    cause: int
    write: bool = False
    exec: bool = False
    priv: bool = False
    s1_table: bool = False
    stalled: bool = False
    pide: bool = False
    stall_tag: int = 0
    did: int = 0
    pid: int = 0
    iova: int = 0
    gpa: int = 0

    def encode(self):
        dw0 = (
            (self.cause & 0xFF)
            | int(self.write) << 8
            | int(self.exec) << 9
            | int(self.priv) << 10
            | int(self.s1_table) << 11
            | int(self.stalled) << 12
            | int(self.pide) << 13
            | (self.stall_tag & 0x3F) << 16
            | (self.did & 0xFFFF) << 24
            | (self.pid & 0xFFFFF) << 40
        )
        return [dw0, self.iova & ~0xFFF & MASK64, self.gpa & ~0xFFF & MASK64, 0]

    @classmethod
    def decode(cls, words):
        dw0 = words[0]
        return cls(
            cause=bits(dw0, 7, 0),
            write=bool(bits(dw0, 8, 8)),
            exec=bool(bits(dw0, 9, 9)),
            priv=bool(bits(dw0, 10, 10)),
            s1_table=bool(bits(dw0, 11, 11)),
            stalled=bool(bits(dw0, 12, 12)),
            pide=bool(bits(dw0, 13, 13)),
            stall_tag=bits(dw0, 21, 16),
            did=bits(dw0, 39, 24),
            pid=bits(dw0, 59, 40),
            iova=words[1],
            gpa=words[2],
        )

    def reserved_bits(self, words):
        return (words[0] & (field_mask(23, 22) | field_mask(15, 14) | field_mask(63, 60))) | (words[1] & 0xFFF) | (
            words[2] & 0xFFF
        ) | words[3]

    def without_stall(self):
        return FaultRecord(
            cause=self.cause,
            write=self.write,
            exec=self.exec,
            priv=self.priv,
            s1_table=self.s1_table,
            pide=self.pide,
            did=self.did,
            pid=self.pid,
            iova=self.iova,
            gpa=self.gpa,
        )


# registers
class Reg(IntEnum):
    ID = 0x000
    CAP = 0x004
    CTRL = 0x008
    VERSION = 0x00C
    DDT_BASE_LO = 0x010
    DDT_BASE_HI = 0x014
    CQ_BASE_LO = 0x020
    CQ_BASE_HI = 0x024
    CQ_SIZE = 0x028
    CQ_HEAD = 0x02C
    CQ_TAIL = 0x030
    CQ_CTRL = 0x034
    CQ_STATUS = 0x038
    FQ_BASE_LO = 0x040
    FQ_BASE_HI = 0x044
    FQ_SIZE = 0x048
    FQ_HEAD = 0x04C
    FQ_TAIL = 0x050
    FQ_CTRL = 0x054
    FQ_STATUS = 0x058
    IRQ_STATUS = 0x060
    IRQ_ENABLE = 0x064
    FQ_MSI_ADDR_LO = 0x068
    FQ_MSI_ADDR_HI = 0x06C
    FQ_MSI_DATA = 0x070
    PWR_CTRL = 0x080
    PWR_STATUS = 0x084
    RESUME = 0x088
    PQ_BASE_LO = 0x090
    PQ_BASE_HI = 0x094
    PQ_SIZE = 0x098
    PQ_HEAD = 0x09C
    PQ_TAIL = 0x0A0
    PQ_CTRL = 0x0A4
    PQ_STATUS = 0x0A8
    PQ_MSI_ADDR_LO = 0x0AC
    PQ_MSI_ADDR_HI = 0x0B0
    PQ_MSI_DATA = 0x0B4


ID_VALUE = 0x4C474E01
CAP_PRI = 1 << 9
CAP_VALUE = 4 | 1 << 4 | 1 << 5 | 1 << 6 | 1 << 7 | 1 << 8 | CAP_PRI | 8 << 16
VERSION_MAJOR = 1
VERSION_MINOR = 1
VERSION_VALUE = VERSION_MAJOR << 8 | VERSION_MINOR


@dataclass(frozen=True)
class RegisterSpec:
    offset: int
    access: str
    writable_mask: int
    reset: int


# access: RO, RW, W1C, WO, RW1C (mixed RO and W1C fields)
REGISTERS = {
    Reg.ID: RegisterSpec(0x000, "RO", 0, ID_VALUE),
    Reg.CAP: RegisterSpec(0x004, "RO", 0, CAP_VALUE),
    Reg.CTRL: RegisterSpec(0x008, "RW", 0x33, 0x10),
    Reg.VERSION: RegisterSpec(0x00C, "RO", 0, VERSION_VALUE),
    Reg.DDT_BASE_LO: RegisterSpec(0x010, "RW", field_mask(31, 13), 0),
    Reg.DDT_BASE_HI: RegisterSpec(0x014, "RW", 0xFFFF, 0),
    Reg.CQ_BASE_LO: RegisterSpec(0x020, "RW", field_mask(31, 12), 0),
    Reg.CQ_BASE_HI: RegisterSpec(0x024, "RW", 0xFFFF, 0),
    Reg.CQ_SIZE: RegisterSpec(0x028, "RW", 0xF, 0),
    Reg.CQ_HEAD: RegisterSpec(0x02C, "RO", 0, 0),
    Reg.CQ_TAIL: RegisterSpec(0x030, "RW", 0xFFF, 0),
    Reg.CQ_CTRL: RegisterSpec(0x034, "RW", 0x1, 0),
    Reg.CQ_STATUS: RegisterSpec(0x038, "RW1C", 0x2 | 1 << 10, 0),
    Reg.FQ_BASE_LO: RegisterSpec(0x040, "RW", field_mask(31, 12), 0),
    Reg.FQ_BASE_HI: RegisterSpec(0x044, "RW", 0xFFFF, 0),
    Reg.FQ_SIZE: RegisterSpec(0x048, "RW", 0xF, 0),
    Reg.FQ_HEAD: RegisterSpec(0x04C, "RW", 0xFFF, 0),
    Reg.FQ_TAIL: RegisterSpec(0x050, "RO", 0, 0),
    Reg.FQ_CTRL: RegisterSpec(0x054, "RW", 0x3, 0),
    Reg.FQ_STATUS: RegisterSpec(0x058, "W1C", 0x3, 0),
    Reg.IRQ_STATUS: RegisterSpec(0x060, "W1C", 0x1FF, 0),
    Reg.IRQ_ENABLE: RegisterSpec(0x064, "RW", 0x1FF, 0),
    Reg.FQ_MSI_ADDR_LO: RegisterSpec(0x068, "RW", field_mask(31, 2), 0),
    Reg.FQ_MSI_ADDR_HI: RegisterSpec(0x06C, "RW", 0xFFFF, 0),
    Reg.FQ_MSI_DATA: RegisterSpec(0x070, "RW", MASK64 >> 32, 0),
    Reg.PWR_CTRL: RegisterSpec(0x080, "RW", 0xFF01, 16 << 8),
    Reg.PWR_STATUS: RegisterSpec(0x084, "RO", 0, 0),
    Reg.RESUME: RegisterSpec(0x088, "WO", field_mask(13, 8) | 1, 0),
    Reg.PQ_BASE_LO: RegisterSpec(0x090, "RW", field_mask(31, 12), 0),
    Reg.PQ_BASE_HI: RegisterSpec(0x094, "RW", 0xFFFF, 0),
    Reg.PQ_SIZE: RegisterSpec(0x098, "RW", 0xF, 0),
    Reg.PQ_HEAD: RegisterSpec(0x09C, "RW", 0xFFF, 0),
    Reg.PQ_TAIL: RegisterSpec(0x0A0, "RO", 0, 0),
    Reg.PQ_CTRL: RegisterSpec(0x0A4, "RW", 0x3, 0),
    Reg.PQ_STATUS: RegisterSpec(0x0A8, "RW1C", 0x3, 0),
    Reg.PQ_MSI_ADDR_LO: RegisterSpec(0x0AC, "RW", field_mask(31, 2), 0),
    Reg.PQ_MSI_ADDR_HI: RegisterSpec(0x0B0, "RW", 0xFFFF, 0),
    Reg.PQ_MSI_DATA: RegisterSpec(0x0B4, "RW", MASK64 >> 32, 0),
}


class Irq(IntEnum):
    SYNC = 1 << 0
    CQ_ERR = 1 << 1
    FAULT = 1 << 2
    FQ_OVF = 1 << 3
    FQ_WERR = 1 << 4
    PRQ = 1 << 5
    PQ_OVF = 1 << 6
    PQ_WERR = 1 << 7
    PRGR_FULL = 1 << 8


CQ_STATUS_PRGR_FULL = 1 << 10
PQ_STATUS_OVF = 1 << 0
PQ_STATUS_WERR = 1 << 1
PQ_STATUS_BUSY = 1 << 2


# page requests
PAGE_RECORD_BYTES = 32


class ResponseCode(IntEnum):
    SUCCESS = 0
    INVALID = 1
    FAILURE = 15


@dataclass(frozen=True)
class PageRequest:
    did: int
    page: int
    pid: int = 0
    pid_valid: bool = False
    read: bool = True
    write: bool = False
    exec: bool = False
    priv: bool = False
    group: int = 0
    last: bool = True

    def record(self, port):
        dw0 = (
            int(self.read)
            | int(self.write) << 1
            | int(self.exec) << 2
            | int(self.priv) << 3
            | int(self.last) << 4
            | int(self.pid_valid) << 5
            | (port & 3) << 8
            | (self.did & 0xFFFF) << 16
            | (self.pid & 0xFFFFF) << 32
            | (self.group & 0x1FF) << 52
        )
        return [dw0, (self.page & ((1 << 52) - 1)) << 12, 0, 0]

    def response(self, code):
        # an answer without a valid process ID carries process ID 0
        pid = self.pid if self.pid_valid else 0
        return PageResponse(self.did, pid, self.pid_valid, self.group, int(code))

    @classmethod
    def from_record(cls, words):
        dw0 = words[0]
        request = cls(
            did=bits(dw0, 31, 16),
            page=words[1] >> 12,
            pid=bits(dw0, 51, 32),
            pid_valid=bool(bits(dw0, 5, 5)),
            read=bool(bits(dw0, 0, 0)),
            write=bool(bits(dw0, 1, 1)),
            exec=bool(bits(dw0, 2, 2)),
            priv=bool(bits(dw0, 3, 3)),
            group=bits(dw0, 60, 52),
            last=bool(bits(dw0, 4, 4)),
        )
        return bits(dw0, 9, 8), request


def page_record_reserved_bits(words):
    return (words[0] & (field_mask(7, 6) | field_mask(15, 10) | field_mask(63, 61))) | (words[1] & 0xFFF) | words[2] | words[3]


@dataclass(frozen=True)
class PageResponse:
    did: int
    pid: int
    pid_valid: bool
    group: int
    code: int

    @classmethod
    def from_command(cls, command):
        pid = command.pid if command.pid_valid else 0
        return cls(command.did, pid, command.pid_valid, command.group, command.code)

    def matches(self, seen):
        return self == seen


@dataclass
class Access:
    address: int
    did: int = 0
    pid: int = 0
    write: bool = False
    exec: bool = False
    priv: bool = False
    port: int = 0
    axi_id: int = 0
