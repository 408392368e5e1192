#!/usr/bin/env python3
"""Prints one verdict line from a gatesyn run record and returns the step's exit code."""

import argparse
import json
import re
import sys
from collections import Counter

WARNING = re.compile(r"^Warning: \[([A-Z]+-\d+)\] (.*)$")
HIDDEN = re.compile(r"^Note: \[([A-Z]+-\d+)\] (\d+) more like these$")


class Waiver:
    def __init__(self, number, kind, place, reason):
        self.number = number
        self.kind = kind
        self.place = place
        self.reason = reason
        self.pattern = re.compile(".*".join(re.escape(part) for part in place.split("*")))
        self.matches = 0

    def covers(self, kind, text):
        return self.kind == kind and self.pattern.fullmatch(text) is not None


def read_waivers(path):
    waivers = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.lstrip().startswith("#"):
                continue
            parts = [part.strip() for part in line.split(" | ")]
            if len(parts) != 3 or not all(parts):
                raise ValueError(f"{path}:{number}: want 'kind | place | reason'")
            waivers.append(Waiver(number, *parts))
    return waivers


def review_findings(step, record, log_path, latch_path, waivers_path):
    """Matches every warning and latch of an elaboration run to a waiver; returns the problems."""
    problems = []
    try:
        waivers = read_waivers(waivers_path)
        with open(log_path, encoding="utf-8") as handle:
            log = handle.read().splitlines()
        with open(latch_path, encoding="utf-8") as handle:
            latches = [line.strip() for line in handle if line.strip()]
    except (OSError, ValueError) as error:
        return [f"cannot read the findings: {error}"], True

    # the log shows at most 20 warnings of one code, the record counts them all
    shown = Counter()
    hidden = Counter()
    findings = []
    for line in log:
        match = WARNING.match(line)
        if match:
            shown[match.group(1)] += 1
            findings.append((match.group(1), match.group(2)))
            continue
        match = HIDDEN.match(line)
        if match:
            hidden[match.group(1)] += int(match.group(2))
    counted = Counter(record.get("counts", {}).get("warnings_by_code") or {})
    logged = shown + hidden
    if counted != logged:
        return [f"the log holds {dict(logged)} warnings, the run record {dict(counted)}"], True
    for code, number in sorted(hidden.items()):
        problems.append(f"{number} warnings {code} are not shown in the log, so no waiver can be checked")

    findings += [("latch", latch) for latch in latches]
    for kind, text in findings:
        waiver = next((waiver for waiver in waivers if waiver.covers(kind, text)), None)
        if waiver is None:
            problems.append(f"{kind} {text}: not waived")
        else:
            waiver.matches += 1
    for waiver in waivers:
        if waiver.matches == 0:
            problems.append(f"waiver line {waiver.number} ({waiver.kind} | {waiver.place}) matches nothing")
        else:
            print(f"{step}: waived {waiver.matches} x {waiver.kind} {waiver.place} ({waiver.reason})")
    return problems, False


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("step")
    parser.add_argument("record")
    parser.add_argument("status", type=int)
    parser.add_argument("results", nargs="?", help="synthesis results with the worst slack")
    parser.add_argument("--log", help="elaboration log, whose warnings must all be waived")
    parser.add_argument("--latches", help="latch list of the elaboration run")
    parser.add_argument("--waivers", help="waiver list of warnings and latches")
    args = parser.parse_args()
    step, status = args.step, args.status

    try:
        with open(args.record, encoding="utf-8") as handle:
            record = json.load(handle)
    except (OSError, ValueError) as error:
        print(f"{step}: not_checked (no run record: {error})")
        return status or 1

    end = record.get("end", "not_checked")
    if record.get("exit_code") != status:
        end = "not_checked"
    detail = record.get("claim", "")
    reasons = record.get("reasons") or []
    if end != "pass" and reasons:
        detail = "; ".join(
            f"{reason.get('code', '')} {reason.get('detail', '')}".strip() for reason in reasons[:3]
        )

    if end == "pass" and (args.log or args.latches or args.waivers):
        if not (args.log and args.latches and args.waivers):
            end, detail = "not_checked", "the log, the latch list and the waivers are needed together"
        else:
            problems, unread = review_findings(step, record, args.log, args.latches, args.waivers)
            for problem in problems:
                print(f"{step}: {problem}")
            if unread:
                end, detail = "not_checked", problems[0]
            elif problems:
                end = "fail"
                detail = f"{len(problems)} finding{'s' if len(problems) > 1 else ''} without a waiver or waivers without a finding"
            else:
                detail += ", every warning and latch waived with its reason"

    slack_note = ""
    if end == "pass" and args.results:
        with open(args.results, encoding="utf-8") as handle:
            match = re.search(r"^worst slack\s+(\S+)", handle.read(), re.MULTILINE)
        if match is None or match.group(1) == "none":
            end, detail = "fail", "no timed path in the results"
        else:
            slack = float(match.group(1))
            slack_note = f", worst setup slack {slack:.1f} ps at the slow corner"
            if slack < 0:
                end = "fail"

    print(f"{step}: {end} ({detail}{slack_note})")
    if end != "pass":
        return status or 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
