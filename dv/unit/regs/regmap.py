"""Register map, command and fault-record formats of Lignite-IOMMU.

Written from the interface specification (sections "Register map",
"Performance counters", "Commands", "Fault records", "Cause codes" and
"Page requests").
check_header.py compares the C header against these tables, and the
register testbench includes the SystemVerilog form written by
``python3 dv/unit/regs/regmap.py --sv``.
"""

import sys
from dataclasses import dataclass, field


@dataclass(frozen=True)
class Field:
    name: str
    lsb: int
    width: int

    @property
    def mask(self):
        return ((1 << self.width) - 1) << self.lsb


@dataclass(frozen=True)
class Register:
    name: str
    offset: int
    access: str  # RO, RW, W1C, RO/W1C, WO, RC
    reset: int
    fields: tuple = field(default_factory=tuple)

    @property
    def mask(self):
        value = 0
        for f in self.fields:
            value |= f.mask
        return value


def _r(name, offset, access, reset, *fields):
    return Register(name, offset, access, reset, tuple(Field(*f) for f in fields))


PERF_EVENTS = (
    ["XLATE_P%d" % p for p in range(4)]
    + ["UTLB_HIT_P%d" % p for p in range(4)]
    + ["TLB_LOOKUP", "TLB_HIT", "TLB_SRAM_READ", "WALK_START", "WALK_READ",
       "FAULT_RECORD", "IDLE_GATED", "PRQ_RECORD", "PRQ_AUTO"]
)

IRQ_FIELDS = (
    ("SYNC", 0, 1), ("CQ_ERR", 1, 1), ("FAULT", 2, 1), ("FQ_OVF", 3, 1), ("FQ_WERR", 4, 1),
    ("PRQ", 5, 1), ("PQ_OVF", 6, 1), ("PQ_WERR", 7, 1), ("PRGR_FULL", 8, 1),
)

REGISTERS = (
    _r("ID", 0x000, "RO", 0x4C474E01, ("VALUE", 0, 32)),
    _r("CAP", 0x004, "RO", 0x000803F4,
       ("PORTS", 0, 4), ("SV39", 4, 1), ("SV48", 5, 1), ("SV39X4", 6, 1),
       ("SV48X4", 7, 1), ("ADE", 8, 1), ("PRI", 9, 1), ("WALK_SLOTS", 16, 4)),
    _r("CTRL", 0x008, "RW", 0x00000010, ("DIR_MODE", 0, 2), ("PF_DIST", 4, 2)),
    _r("VERSION", 0x00C, "RO", 0x00000101, ("MINOR", 0, 8), ("MAJOR", 8, 8)),
    _r("DDT_BASE_LO", 0x010, "RW", 0, ("ADDR", 13, 19)),
    _r("DDT_BASE_HI", 0x014, "RW", 0, ("ADDR", 0, 16)),
    _r("CQ_BASE_LO", 0x020, "RW", 0, ("ADDR", 12, 20)),
    _r("CQ_BASE_HI", 0x024, "RW", 0, ("ADDR", 0, 16)),
    _r("CQ_SIZE", 0x028, "RW", 0, ("LOG2", 0, 4)),
    _r("CQ_HEAD", 0x02C, "RO", 0, ("INDEX", 0, 12)),
    _r("CQ_TAIL", 0x030, "RW", 0, ("INDEX", 0, 12)),
    _r("CQ_CTRL", 0x034, "RW", 0, ("EN", 0, 1)),
    _r("CQ_STATUS", 0x038, "RO/W1C", 0,
       ("BUSY", 0, 1), ("ERR", 1, 1), ("ERR_CODE", 4, 4), ("PIN_STATUS", 8, 2),
       ("PRGR_FULL", 10, 1)),
    _r("FQ_BASE_LO", 0x040, "RW", 0, ("ADDR", 12, 20)),
    _r("FQ_BASE_HI", 0x044, "RW", 0, ("ADDR", 0, 16)),
    _r("FQ_SIZE", 0x048, "RW", 0, ("LOG2", 0, 4)),
    _r("FQ_HEAD", 0x04C, "RW", 0, ("INDEX", 0, 12)),
    _r("FQ_TAIL", 0x050, "RO", 0, ("INDEX", 0, 12)),
    _r("FQ_CTRL", 0x054, "RW", 0, ("EN", 0, 1), ("MSI", 1, 1)),
    _r("FQ_STATUS", 0x058, "W1C", 0, ("OVF", 0, 1), ("WERR", 1, 1)),
    _r("IRQ_STATUS", 0x060, "W1C", 0, *IRQ_FIELDS),
    _r("IRQ_ENABLE", 0x064, "RW", 0, *IRQ_FIELDS),
    _r("FQ_MSI_ADDR_LO", 0x068, "RW", 0, ("ADDR", 2, 30)),
    _r("FQ_MSI_ADDR_HI", 0x06C, "RW", 0, ("ADDR", 0, 16)),
    _r("FQ_MSI_DATA", 0x070, "RW", 0, ("DATA", 0, 32)),
    _r("PWR_CTRL", 0x080, "RW", 0x00001000, ("QMODE", 0, 1), ("IDLE_HYST", 8, 8)),
    _r("PWR_STATUS", 0x084, "RO", 0, ("QUIESCED", 0, 1)),
    _r("RESUME", 0x088, "WO", 0, ("RETRY", 0, 1), ("STALL_TAG", 8, 6)),
    _r("PQ_BASE_LO", 0x090, "RW", 0, ("ADDR", 12, 20)),
    _r("PQ_BASE_HI", 0x094, "RW", 0, ("ADDR", 0, 16)),
    _r("PQ_SIZE", 0x098, "RW", 0, ("LOG2", 0, 4)),
    _r("PQ_HEAD", 0x09C, "RW", 0, ("INDEX", 0, 12)),
    _r("PQ_TAIL", 0x0A0, "RO", 0, ("INDEX", 0, 12)),
    _r("PQ_CTRL", 0x0A4, "RW", 0, ("EN", 0, 1), ("MSI", 1, 1)),
    _r("PQ_STATUS", 0x0A8, "RO/W1C", 0, ("OVF", 0, 1), ("WERR", 1, 1), ("BUSY", 2, 1)),
    _r("PQ_MSI_ADDR_LO", 0x0AC, "RW", 0, ("ADDR", 2, 30)),
    _r("PQ_MSI_ADDR_HI", 0x0B0, "RW", 0, ("ADDR", 0, 16)),
    _r("PQ_MSI_DATA", 0x0B4, "RW", 0, ("DATA", 0, 32)),
) + tuple(
    _r("PERF_" + name, 0x100 + 4 * i, "RC", 0, ("COUNT", 0, 32))
    for i, name in enumerate(PERF_EVENTS)
)

# read-only parts of the mixed registers (everything else of them is W1C)
READ_ONLY_FIELDS = {"CQ_STATUS": ("BUSY", "ERR_CODE", "PIN_STATUS"), "PQ_STATUS": ("BUSY",)}

# encodings
DIR_MODES = {"OFF": 0, "BARE": 1, "TWO_LEVEL": 2}
PF_DISTS = {"OFF": 0, "ONE": 1, "TWO": 2}
CQ_ERR_CODES = {"NONE": 0, "ILLEGAL": 1, "FETCH": 2, "MSI": 3}
PIN_STATUSES = {"OK": 0, "LIMIT": 1, "FAULT": 2}
QMODES = {"RETAIN": 0, "INVALIDATE": 1}
QUEUE_SIZE_MAX = 12

# stall tag of RESUME and fault records: (name, lsb, width)
STALL_TAG_FIELDS = (("PORT", 4, 2), ("SLOT", 0, 4))

# commands: name -> (opcode, fields as (name, doubleword, lsb, width))
COMMAND_BYTES = 16
COMMANDS = {
    "INVAL_VA": (0x01, (("ASID_VALID", 0, 8, 1), ("VMID", 0, 16, 16),
                        ("ASID", 0, 32, 16), ("PAGE", 1, 12, 52))),
    "INVAL_GPA": (0x02, (("VMID", 0, 16, 16), ("PAGE", 1, 12, 52))),
    "INVAL_ASID": (0x03, (("VMID", 0, 16, 16), ("ASID", 0, 32, 16))),
    "INVAL_VMID": (0x04, (("VMID", 0, 16, 16),)),
    "INVAL_CTX": (0x05, (("PID_VALID", 0, 8, 1), ("DID", 0, 16, 16),
                         ("PID", 0, 32, 20))),
    "INVAL_ALL": (0x06, ()),
    "PIN": (0x07, (("WRITE", 0, 8, 1), ("PID_VALID", 0, 9, 1), ("DID", 0, 16, 16),
                   ("PID", 0, 32, 20), ("PAGE", 1, 12, 52))),
    "RESUME": (0x08, (("RETRY", 0, 8, 1), ("STALL_TAG", 0, 16, 6))),
    "SYNC": (0x09, (("MSI", 0, 8, 1), ("IRQ", 0, 9, 1), ("MSI_DATA", 0, 32, 32),
                    ("MSI_ADDR", 1, 2, 46))),
    "PRGR": (0x0A, (("PORT", 0, 8, 2), ("PID_VALID", 0, 10, 1), ("CODE", 0, 12, 4),
                    ("DID", 0, 16, 16), ("PID", 0, 32, 20), ("GROUP", 0, 52, 9))),
}
COMMAND_OPCODE = ("OPCODE", 0, 0, 8)

# fault record: (name, doubleword, lsb, width)
FAULT_RECORD_BYTES = 32
FAULT_RECORD = (
    ("CAUSE", 0, 0, 8),
    ("WRITE", 0, 8, 1),
    ("EXEC", 0, 9, 1),
    ("PRIV", 0, 10, 1),
    ("S1_TABLE", 0, 11, 1),
    ("STALLED", 0, 12, 1),
    ("PIDE", 0, 13, 1),
    ("STALL_TAG", 0, 16, 6),
    ("DID", 0, 24, 16),
    ("PID", 0, 40, 20),
    ("IOVA", 1, 0, 64),
    ("GPA", 2, 0, 64),
)

# page responses, of PRGR and of the automatic answers
PRG_CODES = {"SUCCESS": 0, "INVALID": 1, "FAILURE": 15}

# page-request record: (name, doubleword, lsb, width)
PAGE_REQUEST_RECORD_BYTES = 32
PAGE_REQUEST_RECORD = (
    ("READ", 0, 0, 1),
    ("WRITE", 0, 1, 1),
    ("EXEC", 0, 2, 1),
    ("PRIV", 0, 3, 1),
    ("LAST", 0, 4, 1),
    ("PID_VALID", 0, 5, 1),
    ("PORT", 0, 8, 2),
    ("DID", 0, 16, 16),
    ("PID", 0, 32, 20),
    ("GROUP", 0, 52, 9),
    ("PAGE", 1, 12, 52),
)

# device-context fields that the header names: (name, doubleword, lsb, width)
DEVICE_CONTEXT = (
    ("PRE", 0, 48, 1),
)

CAUSES = {
    "DDT_INVALID": 0x01,
    "CTX_INVALID": 0x02,
    "CTX_MISCONFIG": 0x03,
    "PT_INVALID": 0x04,
    "DIR_ACCESS": 0x05,
    "FAULT_ALL": 0x06,
    "S1_PAGE_FAULT": 0x10,
    "GUEST_PAGE_FAULT": 0x11,
    "ACCESS_FAULT": 0x12,
}

ACCESS_CODES = {"RO": 0, "RW": 1, "W1C": 2, "RO/W1C": 3, "WO": 4, "RC": 5}


def sv_table():
    """The register table as a SystemVerilog include for the testbench."""
    lines = [
        "// written by regmap.py --sv; check_header.py keeps it in step",
        "localparam int unsigned REGMAP_COUNT = %d;" % len(REGISTERS),
        "localparam int unsigned ACC_RO = 0;",
        "localparam int unsigned ACC_RW = 1;",
        "localparam int unsigned ACC_W1C = 2;",
        "localparam int unsigned ACC_RO_W1C = 3;",
        "localparam int unsigned ACC_WO = 4;",
        "localparam int unsigned ACC_RC = 5;",
        "typedef struct {",
        "  string name;",
        "  int unsigned offset;",
        "  int unsigned access;",
        "  logic [31:0] reset;",
        "  logic [31:0] mask;",
        "} regmap_entry_t;",
        "regmap_entry_t regmap[REGMAP_COUNT] = '{",
    ]
    rows = []
    for reg in REGISTERS:
        rows.append("    '{name: \"%s\", offset: 'h%03X, access: %d, reset: 32'h%08X, "
                    "mask: 32'h%08X}" % (reg.name, reg.offset, ACCESS_CODES[reg.access],
                                         reg.reset, reg.mask))
    lines.append(",\n".join(rows))
    lines.append("};")
    return "\n".join(lines) + "\n"


if __name__ == "__main__":
    if sys.argv[1:] == ["--sv"]:
        sys.stdout.write(sv_table())
    else:
        sys.stderr.write("usage: regmap.py --sv\n")
        sys.exit(2)
