#!/usr/bin/env python3
"""Draws the mutation lines of the unit RTL once and writes the mutant table."""

import argparse
import hashlib
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
HERE = Path(__file__).resolve().parent

SEED_TEXT = b"lignite-iommu mutants"
SEED_BYTES = 1 << 14
TOTAL_PER_CLASS = 15

# unit and the suite of its own that must catch its mutants
UNITS = {
    "tbu": "tbu_unit",
    "xreq_arb": "xreq_arb_unit",
    "ctx_cache": "ctx_cache_unit",
    "main_tlb": "main_tlb_unit",
    "walk_cache": "ptw_unit",
    "ptw": "ptw_unit",
    "mem_if": "mem_if_unit",
    "cmdq": "cmdq_unit",
    "fltq": "fltq_unit",
    "regs": "regs_unit",
    "pwr_ctrl": "top_power",
    "prq": "prq_unit",
}

HEADER = """\
# Deliberate test bugs. Each row is a one-line fault that the mutation run applies to a copy
# of rtl/ in its build folder, never to the product. Rows are only ever added, and a row is
# removed only if it does not build or its line is gone.
"""
COLUMNS = ("id", "unit", "file", "line", "class", "operator", "old", "new", "suite")

DECLARATION = re.compile(
    r"^(logic|wire|reg|bit|byte|int|integer|shortint|longint|real|string|var|localparam|"
    r"parameter|typedef|genvar|import|export|struct|enum|union|automatic|input|output|inout)\b"
)
KEYWORD = re.compile(
    r"^(if|else|end|begin|case|casez|casex|unique|priority|return|assign|default|for|foreach|while)\b"
)
TYPED_DECLARATION = re.compile(
    r"^[A-Za-z_]\w*(::\w+)?\s+(\[[^\]]*\]\s*)*[A-Za-z_]\w*\s*(\[[^\]]*\]\s*)*[;,=]"
)
INSTANCE = re.compile(r"^[A-Za-z_]\w*\s*(#\s*\(|[A-Za-z_]\w*\s*\()")
BLOCK_ONLY = re.compile(
    r"^((end|begin|else|endcase|endfunction|endtask|endmodule|endpackage|endgenerate|generate|"
    r"always_ff|always_comb|always_latch|always|initial|final)\b[^;=(]*|\)?\s*;?)$"
)
CONDITION = re.compile(r"^(end\s+)?(else\s+)?((unique|priority)\s+)?(if|case|casez|casex)\s*\(")
STATEMENT = re.compile(r"^(assign\b|return\b)")

CONTROL_WORDS = {
    "valid", "vld", "ready", "rdy", "state", "count", "counter", "counters", "cnt", "credit",
    "credits", "ptr", "pointer", "head", "tail", "wptr", "rptr", "en", "enable", "enables",
    "flag", "flags", "busy", "full", "empty", "pending", "stall", "idle", "grant",
    "done", "start", "fire", "take", "give", "phase",
}


# text helpers

def code_part(line):
    """The code of a line, with a trailing // comment removed."""
    return line.split("//", 1)[0].rstrip()


def depth_profile(code):
    """Bracket depth before each character of the line, starting from zero."""
    depths, depth = [], 0
    for char in code:
        if char in ")]}":
            depth -= 1
        depths.append(depth)
        if char in "([{":
            depth += 1
    return depths, depth


def assignment_at(code, continuation=False):
    """Index and kind ('nba' or 'blocking') of the first assignment at depth 0, or None."""
    if continuation or code.lstrip().startswith(("for ", "for(")):
        return None
    depths, _ = depth_profile(code)
    for index, char in enumerate(code):
        if depths[index] != 0:
            continue
        before = code[index - 1] if index else ""
        after = code[index + 1] if index + 1 < len(code) else ""
        if char == "<" and after == "=" and before not in "<":
            if code.lstrip().startswith("assign"):
                return None
            return index, "nba"
        if char == "=" and before not in "=!<>" and after not in "=>":
            return index, "blocking"
    return None


def identifiers(code):
    return re.findall(r"[A-Za-z_]\w*", code)


def is_control_text(code):
    for name in identifiers(code):
        for word in re.split(r"_", name.lower()):
            if word in CONTROL_WORDS:
                return True
    return False


# candidate lines

class Candidate:
    def __init__(self, unit, path, number, text, control, continuation):
        self.unit = unit
        self.path = path
        self.number = number
        self.text = text
        self.control = control
        self.continuation = continuation

    @property
    def kind(self):
        return "control" if self.control else "datapath"

    def key(self):
        return f"{self.unit}\t{self.path}\t{self.number}"


def scan_file(unit, path):
    """Yields the logic lines of one RTL file."""
    lines = (ROOT / path).read_text(encoding="utf-8").splitlines()
    skipping = None  # open declaration, header or instance: (depth, closing text)
    statement = None  # open logic statement: (depth, is_condition, control)
    for number, raw in enumerate(lines, start=1):
        code = code_part(raw)
        stripped = code.strip()
        if not stripped:
            continue
        _, change = depth_profile(stripped)

        # declarations, headers and instances up to their end
        if skipping is not None:
            depth, closing = skipping
            depth += change
            skipping = None if depth <= 0 and stripped.endswith(closing) else (depth, closing)
            continue

        # continuation of a logic statement
        if statement is not None:
            depth, condition, control = statement
            depth += change
            control = control or is_control_text(stripped)
            if re.search(r"\w", stripped):
                yield Candidate(unit, path, number, raw, control, True)
            if depth <= 0 and (condition or stripped.endswith(";")):
                statement = None
            else:
                statement = (depth, condition, control)
            continue

        header = re.match(r"^(module|interface|function|task)\b", stripped)
        if header:
            closing = ");" if header.group(1) in ("module", "interface") and "(" not in stripped else ";"
            if not (stripped.endswith(";") and change <= 0):
                skipping = (change, closing)
            continue
        if re.match(r"^(package|endpackage)\b", stripped):
            continue
        typed = not KEYWORD.match(stripped) and (
            TYPED_DECLARATION.match(stripped) or INSTANCE.match(stripped)
        )
        if DECLARATION.match(stripped) or typed or stripped.startswith("."):
            if not (stripped.endswith(";") and change <= 0):
                skipping = (change, ";")
            continue
        if stripped.startswith(("for ", "for(")) or BLOCK_ONLY.match(stripped):
            continue

        condition = bool(CONDITION.match(stripped))
        found = assignment_at(stripped)
        if not (condition or found or STATEMENT.match(stripped)):
            continue
        control = condition or is_control_text(stripped)
        yield Candidate(unit, path, number, raw, control, False)
        if condition:
            opened = stripped.find("(")
            _, total = depth_profile(stripped[opened:])
            if total > 0:
                statement = (total, True, True)
        elif not stripped.endswith(";"):
            statement = (change, False, control)


def unit_files(unit):
    listing = ROOT / "rtl" / unit / f"{unit}.f"
    files = []
    for line in listing.read_text(encoding="utf-8").splitlines():
        line = re.sub(r"//.*|#.*", "", line).strip()
        if line and not line.startswith(("+", "-")):
            files.append(line)
    return files


def candidates():
    found = []
    for unit in UNITS:
        for path in unit_files(unit):
            found.extend(scan_file(unit, path))
    return found


def added_lines(revision, path):
    """Line numbers of path that git shows as added since revision."""
    result = subprocess.run(
        ["git", "-C", str(ROOT), "diff", "--unified=0", revision, "--", path],
        capture_output=True, text=True, check=True,
    )
    added = set()
    for line in result.stdout.splitlines():
        match = re.match(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", line)
        if match:
            start = int(match.group(1))
            count = 1 if match.group(2) is None else int(match.group(2))
            added.update(range(start, start + count))
    return added


# fault operators, tried in a fixed order that rotates by one each row

def match_close(code, opened):
    depth = 0
    for index in range(opened, len(code)):
        if code[index] in "([{":
            depth += 1
        elif code[index] in ")]}":
            depth -= 1
            if depth == 0:
                return index
    return None


def op_invert_condition(code, candidate):
    found = re.search(r"\bif\s*\(", code)
    if not found:
        return None
    opened = found.end() - 1
    closed = match_close(code, opened)
    if closed is None:
        return None
    inner = code[opened + 1:closed]
    return code[:opened + 1] + "!(" + inner + ")" + code[closed:]


def op_swap_logical(code, candidate):
    found = re.search(r"&&|\|\|", code)
    if not found:
        return None
    other = "||" if found.group() == "&&" else "&&"
    return code[:found.start()] + other + code[found.end():]


def op_swap_equality(code, candidate):
    found = re.search(r"(?<![=!<>])==(?!=)|!=(?!=)", code)
    if not found:
        return None
    other = "!=" if found.group() == "==" else "=="
    return code[:found.start()] + other + code[found.end():]


def op_swap_relational(code, candidate):
    assignment = assignment_at(code, candidate.continuation)
    skip = assignment[0] if assignment and assignment[1] == "nba" else None
    for found in re.finditer(r"<=|>=|<|>", code):
        start, text = found.start(), found.group()
        before = code[start - 1] if start else ""
        after = code[found.end()] if found.end() < len(code) else ""
        if start == skip:
            continue
        if before in "<>-=|" or after in "<>":
            continue
        if text in ("<", ">") and after == "=":
            continue
        other = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[text]
        return code[:start] + other + code[found.end():]
    return None


def op_plus_one(code, candidate):
    found = re.search(r"\+(\s*)(1'b1|1)(?![\w'.])", code)
    if not found:
        return None
    return code[:found.start()] + "-" + code[found.start() + 1:]


def op_flip_bit(code, candidate):
    found = re.search(r"1'b[01]", code)
    if not found:
        return None
    other = "1'b0" if found.group() == "1'b1" else "1'b1"
    return code[:found.start()] + other + code[found.end():]


def operand_start(code, end):
    """Start of the primary that ends just before index end, or None."""
    index = end
    while index > 0 and code[index - 1] == " ":
        index -= 1
    while index > 0 and code[index - 1] in ")]}":
        depth = 0
        position = index - 1
        while position >= 0:
            if code[position] in ")]}":
                depth += 1
            elif code[position] in "([{":
                depth -= 1
                if depth == 0:
                    break
            position -= 1
        if position < 0:
            return None
        index = position
        while index > 0 and (code[index - 1].isalnum() or code[index - 1] in "_.'"):
            index -= 1
    while index > 0 and (code[index - 1].isalnum() or code[index - 1] in "_.:'"):
        index -= 1
        while index > 0 and code[index - 1] in ")]}":
            inner = operand_start(code, index)
            if inner is None:
                return None
            index = inner
    while index > 0 and code[index - 1] in "~!":
        index -= 1
    return index if index < end else None


def op_drop_operand(code, candidate):
    for found in re.finditer(r"(?<![|&])[|&](?![|&=>-])", code):
        start = found.start()
        before = code[:start].rstrip()
        if not before or before[-1] in "([{,=?:!~^|&<>+-*/%":
            continue  # unary reduction
        begin = operand_start(code, start)
        if begin is None:
            continue

        # the operand must stand alone, so nothing that binds tighter may precede it
        leading = code[:begin].rstrip()
        alone = not leading or leading[-1] in "([{,=?:" or leading.endswith(("&&", "||"))
        under_or = found.group() == "&" and leading.endswith("|")
        if alone or under_or:
            return code[:begin] + code[found.end():].lstrip()
    return None


def op_hold(code, candidate):
    assignment = assignment_at(code, candidate.continuation)
    if not assignment or assignment[1] != "nba" or not code.rstrip().endswith(";"):
        return None
    position = assignment[0]
    left = re.search(r"([A-Za-z_][\w.]*(\[[^\]]*\])*(\.[A-Za-z_]\w*(\[[^\]]*\])*)*)\s*$", code[:position])
    if not left:
        return None
    target = left.group(1)
    semicolon = code.rstrip().rfind(";")
    right = code[position + 2:semicolon].strip()
    if right == target:
        return None
    return code[:position + 2] + " " + target + code[semicolon:]


OPERATORS = (
    ("invert_condition", op_invert_condition),
    ("swap_logical", op_swap_logical),
    ("swap_equality", op_swap_equality),
    ("swap_relational", op_swap_relational),
    ("plus_to_minus", op_plus_one),
    ("flip_bit", op_flip_bit),
    ("drop_operand", op_drop_operand),
    ("hold", op_hold),
)


def mutate(candidate, row):
    """First operator that applies, in the order rotated by the row number."""
    code = code_part(candidate.text)
    comment = candidate.text[len(code):]
    shift = row % len(OPERATORS)
    for name, operator in OPERATORS[shift:] + OPERATORS[:shift]:
        changed = operator(code, candidate)
        if changed is not None and changed != code:
            return name, changed + comment
    return None


# apportionment

def apportion(counts, seats):
    """Largest remainder shares of seats over counts."""
    total = sum(counts.values())
    exact = {unit: seats * count / total for unit, count in counts.items()}
    shares = {unit: int(value) for unit, value in exact.items()}
    order = sorted(counts, key=lambda unit: (-(exact[unit] - shares[unit]), unit))
    for unit in order[: seats - sum(shares.values())]:
        shares[unit] += 1
    return shares


def quotas(pool):
    counts = {kind: {unit: 0 for unit in UNITS} for kind in ("control", "datapath")}
    for candidate in pool:
        counts[candidate.kind][candidate.unit] += 1
    shares = {kind: apportion(counts[kind], TOTAL_PER_CLASS) for kind in counts}

    # every unit gets a row, taken from the unit with the most seats in that class
    for unit in UNITS:
        if shares["control"][unit] + shares["datapath"][unit]:
            continue
        kind = max(("control", "datapath"), key=lambda name: (counts[name][unit], name))
        donor = max(UNITS, key=lambda name: (shares[kind][name], name))
        shares[kind][donor] -= 1
        shares[kind][unit] += 1
    return counts, shares


# seed and draw

def ensure_seed(path):
    if path.exists():
        return
    blocks = []
    counter = 0
    while sum(len(block) for block in blocks) < SEED_BYTES:
        blocks.append(hashlib.sha256(SEED_TEXT + counter.to_bytes(4, "big")).digest())
        counter += 1
    path.write_bytes(b"".join(blocks)[:SEED_BYTES])


def shuffled(pool, seed, work):
    listing = work / "candidates.txt"
    listing.write_text("".join(candidate.key() + "\n" for candidate in pool), encoding="utf-8")
    result = subprocess.run(
        ["shuf", f"--random-source={seed}", str(listing)],
        capture_output=True, text=True, check=True,
    )
    by_key = {candidate.key(): candidate for candidate in pool}
    return [by_key[key] for key in result.stdout.splitlines()]


def make_row(number, candidate, operator, new):
    return {
        "id": f"m{number:02d}",
        "unit": candidate.unit,
        "file": candidate.path,
        "line": candidate.number,
        "class": candidate.kind,
        "operator": operator,
        "old": candidate.text.strip(),
        "new": new.strip(),
        "suite": UNITS[candidate.unit],
    }


def draw(order, left, first):
    """Walks the shuffled lines and fills the seats left per class and unit."""
    rows, skips = [], []
    for candidate in order:
        if not any(value > 0 for kind in left for value in left[kind].values()):
            break
        if left[candidate.kind].get(candidate.unit, 0) <= 0:
            continue
        number = first + len(rows)
        mutation = mutate(candidate, number - 1)
        if mutation is None:
            skips.append(candidate)
            continue
        left[candidate.kind][candidate.unit] -= 1
        rows.append(make_row(number, candidate, *mutation))
    return rows, skips


def write_rows(path, rows, append):
    with open(path, "a" if append else "w", encoding="utf-8") as handle:
        if not append:
            handle.write(HEADER)
            handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(str(row[column]) for column in COLUMNS) + "\n")


def write_skips(path, skips, append):
    with open(path, "a" if append else "w", encoding="utf-8") as handle:
        if not append:
            handle.write("# drawn lines that no operator applies to, in draw order\n")
            handle.write("unit\tfile\tline\tclass\ttext\n")
        for candidate in skips:
            handle.write(f"{candidate.unit}\t{candidate.path}\t{candidate.number}\t{candidate.kind}\t"
                         f"{candidate.text.strip()}\n")


def read_rows(path):
    rows = []
    for line in path.read_text(encoding="utf-8").splitlines():
        fields = line.split("\t")
        if line.startswith("#") or fields[0] == COLUMNS[0] or len(fields) != len(COLUMNS):
            continue
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default=str(HERE / "mutants.tsv"))
    parser.add_argument("--skips", default=str(HERE / "skips.tsv"))
    parser.add_argument("--seed", default=str(HERE / "seed.bin"))
    parser.add_argument("--work", default=str(ROOT / "build" / "mutants" / "draw"))
    parser.add_argument("--list", action="store_true", help="print the candidate lines and stop")
    parser.add_argument("--add", action="append", default=[], metavar="UNIT:CLASS",
                        help="add one row of this unit and class to the table (repeatable)")
    parser.add_argument("--new-since", metavar="REVISION",
                        help="with --add, draw only lines added or changed since this git revision")
    args = parser.parse_args()

    pool = candidates()
    if args.new_since:
        if not args.add:
            print("--new-since applies to --add only", file=sys.stderr)
            return 1
        fresh = {}
        for candidate in pool:
            if candidate.path not in fresh:
                fresh[candidate.path] = added_lines(args.new_since, candidate.path)
        pool = [candidate for candidate in pool if candidate.number in fresh[candidate.path]]
    if args.list:
        for candidate in pool:
            print(f"{candidate.kind:<9}{candidate.path}:{candidate.number}  {candidate.text.strip()}")
        return 0
    for candidate in pool:
        if "\t" in candidate.text:
            print(f"{candidate.path}:{candidate.number} holds a tab", file=sys.stderr)
            return 1

    table = Path(args.table)
    seed = Path(args.seed)
    work = Path(args.work)
    work.mkdir(parents=True, exist_ok=True)

    # later draws add rows and never touch the ones there
    if args.add:
        if not table.exists() or not seed.exists():
            print("--add needs the table and the seed of the first draw", file=sys.stderr)
            return 1
        existing = read_rows(table)
        taken = {(row["file"], row["old"]) for row in existing}
        left = {"control": {}, "datapath": {}}
        for request in args.add:
            unit, _, kind = request.partition(":")
            if unit not in UNITS or kind not in left:
                print(f"--add {request}: expected UNIT:control or UNIT:datapath", file=sys.stderr)
                return 1
            left[kind][unit] = left[kind].get(unit, 0) + 1
        pool = [candidate for candidate in pool if (candidate.path, candidate.text.strip()) not in taken]
        first = 1 + max((int(row["id"][1:]) for row in existing), default=0)
        rows, skips = draw(shuffled(pool, seed, work), left, first)
        write_rows(table, rows, append=True)
        write_skips(Path(args.skips), skips, append=True)
        for row in rows:
            print(f"{row['id']} {row['unit']} {row['class']} {row['file']}:{row['line']} {row['operator']}")
        missing = sum(value for kind in left for value in left[kind].values())
        if missing:
            print(f"{missing} requested rows found no line", file=sys.stderr)
            return 1
        return 0

    if table.exists():
        print(f"{table.relative_to(ROOT)} exists: the lines are drawn once, later draws use --add",
              file=sys.stderr)
        return 1
    ensure_seed(seed)
    counts, shares = quotas(pool)
    left = {kind: dict(shares[kind]) for kind in shares}
    rows, skips = draw(shuffled(pool, seed, work), left, 1)
    write_rows(table, rows, append=False)
    write_skips(Path(args.skips), skips, append=False)

    for unit in UNITS:
        print(f"{unit:<11} control {shares['control'][unit]:>2} of {counts['control'][unit]:>4}  "
              f"datapath {shares['datapath'][unit]:>2} of {counts['datapath'][unit]:>4}")
    print(f"{len(rows)} rows, {len(skips)} drawn lines skipped")
    return 0


if __name__ == "__main__":
    sys.exit(main())
