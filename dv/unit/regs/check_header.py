#!/usr/bin/env python3
"""Compare the C register header with the register table of regmap.py.

Every offset, field shift and mask, reset value, encoding, command field,
fault-record and page-request record field, response code and cause code
must match, every macro of the header
must be one that is compared, and the header must compile as C.  The
SystemVerilog table included by the register testbench must be the one
that regmap.py writes.  Prints PASS, or one FAIL line per difference.
"""

import os
import re
import shutil
import subprocess
import sys
import tempfile

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.normpath(os.path.join(HERE, "..", "..", ".."))
sys.dont_write_bytecode = True
sys.path.insert(0, HERE)

import regmap  # noqa: E402

HEADER = os.path.join(ROOT, "sw", "include", "lgn_iommu_regs.h")
SV_TABLE = os.path.join(HERE, "lgn_regmap.svh")
GUARD = "LGN_IOMMU_REGS_H"

DEFINE = re.compile(r"^\s*#\s*define\s+(\w+)(?:\s+(.*?))?\s*(?:/\*.*\*/)?\s*$")
NUMBER = re.compile(r"^\(?\s*(0[xX][0-9a-fA-F]+|\d+)[uUlL]*\s*\)?$")


def parse_header(path):
    macros = {}
    failures = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            match = DEFINE.match(line)
            if not match:
                continue
            name, value = match.group(1), match.group(2)
            if name in macros:
                failures.append("FAIL %s defined twice (line %d)" % (name, number))
            if not value:
                macros[name] = None
                continue
            literal = NUMBER.match(value.strip())
            if not literal:
                failures.append("FAIL %s has a value that is not a number: %s" % (name, value))
                continue
            macros[name] = int(literal.group(1), 0)
    return macros, failures


def expected_macros():
    expect = {}

    for reg in regmap.REGISTERS:
        expect["LGN_REG_" + reg.name] = reg.offset
        if reg.name.startswith("PERF_"):
            continue
        expect["LGN_%s_RESET" % reg.name] = reg.reset
        for fld in reg.fields:
            expect["LGN_%s_%s_SHIFT" % (reg.name, fld.name)] = fld.lsb
            expect["LGN_%s_%s_MASK" % (reg.name, fld.name)] = fld.mask

    perf = [reg for reg in regmap.REGISTERS if reg.name.startswith("PERF_")]
    counts = {(fld.lsb, fld.mask) for reg in perf for fld in reg.fields}
    resets = {reg.reset for reg in perf}
    assert len(counts) == 1 and len(resets) == 1
    (shift, mask), = counts
    expect["LGN_PERF_COUNT_SHIFT"] = shift
    expect["LGN_PERF_COUNT_MASK"] = mask
    expect["LGN_PERF_RESET"] = resets.pop()

    expect["LGN_ID_VALUE"] = next(r.reset for r in regmap.REGISTERS if r.name == "ID")
    for prefix, table in (("LGN_DIR_MODE_", regmap.DIR_MODES), ("LGN_PF_DIST_", regmap.PF_DISTS),
                          ("LGN_CQ_ERR_", regmap.CQ_ERR_CODES),
                          ("LGN_PIN_STATUS_", regmap.PIN_STATUSES),
                          ("LGN_QMODE_", regmap.QMODES)):
        for key, value in table.items():
            expect[prefix + key] = value
    expect["LGN_QUEUE_SIZE_MAX"] = regmap.QUEUE_SIZE_MAX
    for name, lsb, width in regmap.STALL_TAG_FIELDS:
        expect["LGN_STALL_TAG_%s_SHIFT" % name] = lsb
        expect["LGN_STALL_TAG_%s_MASK" % name] = ((1 << width) - 1) << lsb

    expect["LGN_CMD_BYTES"] = regmap.COMMAND_BYTES
    name, dw, lsb, width = regmap.COMMAND_OPCODE
    expect["LGN_CMD_OPCODE_DW"] = dw
    expect["LGN_CMD_OPCODE_SHIFT"] = lsb
    expect["LGN_CMD_OPCODE_MASK"] = ((1 << width) - 1) << lsb
    for command, (opcode, fields) in regmap.COMMANDS.items():
        expect["LGN_CMD_OP_" + command] = opcode
        for name, dw, lsb, width in fields:
            base = "LGN_CMD_%s_%s" % (command, name)
            expect[base + "_DW"] = dw
            expect[base + "_SHIFT"] = lsb
            expect[base + "_MASK"] = ((1 << width) - 1) << lsb

    expect["LGN_FREC_BYTES"] = regmap.FAULT_RECORD_BYTES
    for name, dw, lsb, width in regmap.FAULT_RECORD:
        base = "LGN_FREC_" + name
        expect[base + "_DW"] = dw
        expect[base + "_SHIFT"] = lsb
        expect[base + "_MASK"] = ((1 << width) - 1) << lsb
    for name, code in regmap.CAUSES.items():
        expect["LGN_CAUSE_" + name] = code

    for name, code in regmap.PRG_CODES.items():
        expect["LGN_PRG_" + name] = code
    expect["LGN_PREC_BYTES"] = regmap.PAGE_REQUEST_RECORD_BYTES
    for prefix, table in (("LGN_PREC_", regmap.PAGE_REQUEST_RECORD),
                          ("LGN_DC_", regmap.DEVICE_CONTEXT)):
        for name, dw, lsb, width in table:
            expect[prefix + name + "_DW"] = dw
            expect[prefix + name + "_SHIFT"] = lsb
            expect[prefix + name + "_MASK"] = ((1 << width) - 1) << lsb
    return expect


def compile_header():
    compiler = shutil.which("cc") or shutil.which("gcc")
    if compiler is None:
        return ["FAIL no C compiler to check that the header compiles"]
    with tempfile.TemporaryDirectory() as work:
        source = os.path.join(work, "use.c")
        with open(source, "w") as handle:
            handle.write('#include "lgn_iommu_regs.h"\n#include "lgn_iommu_regs.h"\n'
                         "unsigned long long lgn_check = LGN_CMD_SYNC_MSI_ADDR_MASK;\n")
        result = subprocess.run(
            [compiler, "-std=c99", "-Wall", "-Wextra", "-Werror", "-fsyntax-only",
             "-I", os.path.dirname(HEADER), source],
            capture_output=True, text=True)
        if result.returncode != 0:
            return ["FAIL header does not compile: " + result.stderr.strip().replace("\n", " ")]
    return []


def main():
    failures = []
    macros, parse_failures = parse_header(HEADER)
    failures += parse_failures
    expect = expected_macros()

    for name, value in sorted(expect.items()):
        if name not in macros:
            failures.append("FAIL %s missing from the header" % name)
        elif macros[name] != value:
            failures.append("FAIL %s is 0x%X, the register map gives 0x%X"
                            % (name, macros[name], value))
    for name in sorted(macros):
        if name != GUARD and name not in expect:
            failures.append("FAIL %s is in the header but not in the register map" % name)

    failures += compile_header()

    with open(SV_TABLE) as handle:
        if handle.read() != regmap.sv_table():
            failures.append("FAIL lgn_regmap.svh differs from regmap.py --sv")

    for line in failures:
        print(line)
    if failures:
        return 1
    print("PASS (%d macros compared)" % len(expect))
    return 0


def test_header_matches_register_map():
    assert main() == 0


if __name__ == "__main__":
    sys.exit(main())
