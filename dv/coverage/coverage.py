#!/usr/bin/env python3
"""Line and branch coverage of rtl/ by Verilator over every simulation suite of the test manifest."""

import argparse
import concurrent.futures
import fnmatch
import os
import re
import shlex
import subprocess
import sys
import time
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "tools"))
import run_tests  # noqa: E402  manifest, file lists and cocotb set-up are shared with the test runner

VERILATOR = os.environ.get("VERILATOR", "verilator")
VERILATOR_COVERAGE = os.environ.get("VERILATOR_COVERAGE", "verilator_coverage")
TIMESCALE = "1ns/1ps"
# the largest builds take a few minutes, and the limit stays far above that for a loaded machine
BUILD_TIMEOUT = 3600
SIM_KINDS = ("svtb", "cocotb")

# coverage is counted on these files, minus the exclusions
DESIGN_GLOB = "rtl/*"


class RunnerOptions(argparse.Namespace):
    """Options of the test runner; any option not given here is off."""

    def __getattr__(self, name):
        if name.startswith("__"):
            raise AttributeError(name)
        return None


def log_line(text):
    with run_tests.print_lock:
        print(text, flush=True)


# builds

class Build:
    def __init__(self, kind, toplevel, filelist, random_init, parameters):
        self.kind = kind
        self.toplevel = toplevel
        self.filelist = filelist
        self.random_init = random_init
        self.parameters = parameters
        self.name = "_".join([kind, toplevel] + [word.replace("=", "") for word in parameters])
        self.folder = None
        self.binary = None
        self.error = None
        self.seconds = 0.0


def build_key(suite):
    # a suite at other sizes needs a build of its own, because Verilator fixes parameters at build time
    return (suite.kind, suite.toplevel, suite.filelist, tuple(suite.parameters))


def verilate(build, runner, jobs):
    try:
        verilate_checked(build, runner, jobs)
    except (run_tests.SuiteError, OSError) as error:
        build.error = str(error)
        log_line(f"BUILD FAILED {build.name} ({build.error})")


def verilate_checked(build, runner, jobs):
    folder = build.folder
    folder.mkdir(parents=True, exist_ok=True)
    lines = run_tests.flatten_filelist(build.filelist, [])
    files = folder / "files.f"
    files.write_text("\n".join(lines) + "\n", encoding="utf-8")
    obj = folder / "obj"
    command = [
        VERILATOR, "--build", "--build-jobs", str(jobs), "-Mdir", obj,
        "--top-module", build.toplevel, "-o", build.toplevel,
        "--assert", "--timing", "-Wno-fatal", "--timescale", TIMESCALE,
        "--x-assign", "unique", "--x-initial", "unique",
        "--coverage-line", "--coverage-user",
    ]
    if build.kind == "svtb":
        # testbench models are built unoptimized, because Verilator inlines every task call of a
        # testbench into a few initial-block coroutines, and the compiler needs over 20 minutes for
        # the largest at -Os against about a minute at -O0 (their suites run up to ten times slower)
        command += ["--binary", "-MAKEFLAGS", "OPT_FAST=-O0"]
    else:
        # the top-level model keeps -Os, because its suites ran three times slower at -O0 to save
        # half a minute of compiling
        config = runner.cocotb_config()
        command += [
            "--cc", "--exe", "--vpi", "--public-flat-rw", "--prefix", "Vtop",
            "-LDFLAGS", f"-Wl,-rpath,{config['libs']} -L{config['libs']} -lcocotbvpi_verilator",
        ]
    command += [f"-G{parameter}" for parameter in build.parameters]
    command += shlex.split(os.environ.get("VERILATOR_FLAGS", ""))
    command += ["-f", files]
    if build.kind == "cocotb":
        command.append(Path(runner.cocotb_config()["share"]) / "lib" / "verilator" / "verilator.cpp")
    log = folder / "build.log"
    log.write_text("", encoding="utf-8")
    started = time.monotonic()
    code = run_tests.run_command(command, folder, dict(os.environ), log, BUILD_TIMEOUT)
    build.seconds = time.monotonic() - started
    if code is None:
        build.error = "time-out in verilation"
    elif code != 0 or not (obj / build.toplevel).is_file():
        build.error = run_tests.first_error(log, code)
    else:
        build.binary = obj / build.toplevel
    state = "built" if build.error is None else f"BUILD FAILED ({build.error})"
    log_line(f"{state:<8} {build.name} in {build.seconds:.0f} s")


# runs

def run_suite(suite, build, runner, folder):
    """Runs one suite on its build; returns (outcome, coverage file or None)."""
    outcome = run_tests.Outcome(suite)
    started = time.monotonic()
    folder.mkdir(parents=True, exist_ok=True)
    data = folder / "coverage.dat"
    data.unlink(missing_ok=True)
    log = folder / "sim.log"
    log.write_text("", encoding="utf-8")
    try:
        if build.error:
            raise run_tests.SuiteError(f"build {build.name} failed")
        command = [build.binary, f"+verilator+seed+{suite.seed}", f"+verilator+coverage+file+{data}"]
        if suite.random_init:
            command.append("+verilator+rand+reset+2")
        command += suite.plusargs
        if suite.kind == "svtb":
            env = runner.environment(suite, folder)
        else:
            (folder / "results.xml").unlink(missing_ok=True)
            env = runner.cocotb_environment(suite, folder)
        code = run_tests.run_command(command, folder, env, log, suite.timeout)
        if code is None:
            raise run_tests.SuiteError("time-out in simulation")
        if suite.kind == "svtb":
            text = log.read_text(encoding="utf-8", errors="replace").splitlines()[1:]
            failures = [line.strip() for line in text if run_tests.FAIL_WORD.search(line)]
            if code != 0:
                outcome.tests.append((suite.name, "fail", run_tests.first_error(log, code)))
            elif failures:
                outcome.tests.append((suite.name, "fail", failures[0][:120]))
            else:
                outcome.tests.append((suite.name, "pass", ""))
        else:
            runner.finish_cocotb(folder, outcome, code)
    except run_tests.SuiteError as error:
        outcome.error = str(error)
    except Exception as error:  # a fault of this script must still fail the suite
        outcome.error = f"runner fault: {error!r}"
    outcome.seconds = time.monotonic() - started
    run_tests.report(outcome, folder.parent)
    return outcome, (data if data.is_file() else None)


# coverage data

def read_points(path):
    """Yields (keys, count) for every point of a Verilator coverage file."""
    pattern = re.compile(r"C '(.*)' (\d+)$")
    with open(path, encoding="utf-8", errors="replace") as handle:
        for line in handle:
            match = pattern.match(line.rstrip("\n"))
            if not match:
                continue
            fields = match.group(1).split("\x01")[1:]
            keys = dict(field.split("\x02", 1) for field in fields if "\x02" in field)
            yield keys, int(match.group(2))


def line_numbers(text):
    numbers = set()
    for part in text.split(","):
        if "-" in part:
            first, last = part.split("-", 1)
            numbers.update(range(int(first), int(last) + 1))
        elif part:
            numbers.add(int(part))
    return numbers


class Exclusion:
    def __init__(self, number, glob, pattern, reason):
        self.number = number
        self.glob = glob
        self.whole_file = pattern == "*"
        self.pattern = None if self.whole_file else re.compile(pattern)
        self.text = pattern
        self.reason = reason
        self.points = 0
        self.hit = []


def read_exclusions(path):
    exclusions = []
    for number, line in enumerate(path.read_text(encoding="utf-8").splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        parts = [part.strip() for part in line.split(" | ")]
        if len(parts) != 3 or not all(parts):
            raise SystemExit(f"{path}:{number}: want 'file glob | line pattern | reason'")
        exclusions.append(Exclusion(number, *parts))
    return exclusions


def unit_of(relative):
    parts = Path(relative).parts
    return parts[1] if len(parts) > 2 else "top"


def measure(data, exclusions, sources):
    """Merges instances and returns per-file points: {file: {key: [kind, lines, count, excluded_by]}}."""
    files = defaultdict(dict)
    for keys, count in read_points(data):
        page = keys.get("page", "")
        kind = page.split("/")[0]
        if kind not in ("v_line", "v_branch", "v_user"):
            continue
        path = Path(keys.get("f", ""))
        if not path.is_absolute():
            path = (ROOT / path).resolve()
        if not path.is_relative_to(ROOT):
            continue
        relative = path.relative_to(ROOT).as_posix()
        if not fnmatch.fnmatch(relative, DESIGN_GLOB):
            continue
        line = int(keys.get("l", "0"))
        key = (kind, line, keys.get("n", ""), keys.get("o", ""))
        point = files[relative].get(key)
        if point is None:
            lines = line_numbers(keys.get("S", "")) or {line}
            point = [kind, lines, 0, None, keys.get("o", "")]
            files[relative][key] = point
        point[2] += count

    for relative, points in files.items():
        if relative not in sources:
            sources[relative] = (ROOT / relative).read_text(encoding="utf-8", errors="replace").splitlines()
        text = sources[relative]
        for (kind, line, _, name), point in points.items():
            if kind == "v_user":
                continue
            numbers = [] if name == "block" else [line] + sorted(point[1])
            lines = [text[number - 1] for number in numbers if 0 < number <= len(text)]
            for exclusion in exclusions:
                if not fnmatch.fnmatch(relative, exclusion.glob):
                    continue
                if exclusion.whole_file or any(exclusion.pattern.search(source) for source in lines):
                    point[3] = exclusion
                    exclusion.points += 1
                    if point[2] > 0 and not exclusion.whole_file:
                        exclusion.hit.append(f"{relative}:{line}")
                    break
    return files


def figures(points):
    """Returns (lines hit, lines, branches hit, branches, missed lines, missed branches)."""
    line_state = {}
    branches = branches_hit = 0
    missed_branches = []
    for (kind, line, _, kind_name), point in points.items():
        if kind == "v_user" or point[3] is not None:
            continue
        for number in point[1]:
            line_state[number] = line_state.get(number, False) or point[2] > 0
        if kind == "v_branch":
            branches += 1
            if point[2] > 0:
                branches_hit += 1
            else:
                missed_branches.append((line, kind_name))
    missed_lines = sorted(number for number, hit in line_state.items() if not hit)
    lines_hit = sum(1 for hit in line_state.values() if hit)
    return lines_hit, len(line_state), branches_hit, branches, missed_lines, sorted(missed_branches)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def write_report(files, exclusions, sources, out, target, partial=False):
    units = defaultdict(lambda: [0, 0, 0, 0])
    misses = []
    for relative in sorted(files):
        lines_hit, lines, branches_hit, branches, missed_lines, missed_branches = figures(files[relative])
        unit = units[unit_of(relative)]
        unit[0] += lines_hit
        unit[1] += lines
        unit[2] += branches_hit
        unit[3] += branches
        text = sources[relative]
        for number in missed_lines:
            misses.append(f"line    {relative}:{number}: {text[number - 1].strip() if number <= len(text) else ''}")
        for number, kind_name in missed_branches:
            misses.append(f"branch  {relative}:{number} ({kind_name}): {text[number - 1].strip() if number <= len(text) else ''}")

    total = [sum(unit[index] for unit in units.values()) for index in range(4)]
    rows = [("unit", "lines", "line %", "branches", "branch %")]
    for name in sorted(units):
        hit_lines, lines, hit_branches, branches = units[name]
        rows.append((name, f"{hit_lines}/{lines}", f"{percent(hit_lines, lines):.1f}",
                     f"{hit_branches}/{branches}", f"{percent(hit_branches, branches):.1f}"))
    rows.append(("total", f"{total[0]}/{total[1]}", f"{percent(total[0], total[1]):.1f}",
                 f"{total[2]}/{total[3]}", f"{percent(total[2], total[3]):.1f}"))
    widths = [max(len(row[column]) for row in rows) for column in range(5)]
    table = []
    for index, row in enumerate(rows):
        cells = [row[0].ljust(widths[0])] + [cell.rjust(width) for cell, width in zip(row[1:], widths[1:])]
        table.append("  ".join(cells))
        if index == 0 or index == len(rows) - 2:
            table.append("  ".join("-" * width for width in widths))

    notes = []
    stale = []
    for exclusion in exclusions:
        if exclusion.points == 0:
            stale.append(f"exclusion line {exclusion.number} ({exclusion.glob} | {exclusion.text}) matches no point")
        for where in exclusion.hit:
            notes.append(f"exclusion line {exclusion.number} covers a point that was hit at {where}")

    covers = []
    for relative in sorted(files):
        for (kind, line, _, name), point in sorted(files[relative].items(), key=lambda item: item[0][1]):
            if kind == "v_user":
                covers.append(f"{'hit' if point[2] else 'MISSED':<7}{relative}:{line} {name} ({point[2]})")

    (out / "summary.txt").write_text("\n".join(table) + "\n", encoding="utf-8")
    (out / "missed.txt").write_text("\n".join(misses) + ("\n" if misses else ""), encoding="utf-8")
    (out / "covers.txt").write_text("\n".join(covers) + ("\n" if covers else ""), encoding="utf-8")
    print()
    print("\n".join(table))
    print()
    for note in notes:
        print(f"warning: {note}")
    # a run of some suites leaves other files unmeasured, so only a full run can fail on these
    for entry in stale:
        print(f"{'warning' if partial else 'error'}: {entry}")
    if partial:
        stale = []
    if covers:
        print("cover properties:")
        print("\n".join("  " + line for line in covers))
    else:
        print("cover properties: none in the design or its checkers")
    line_ok = percent(total[0], total[1]) >= target
    branch_ok = percent(total[2], total[3]) >= target
    missed_covers = sum(1 for line in covers if line.startswith("MISSED"))
    return line_ok and branch_ok, missed_covers, stale


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--manifest", default="dv/tests/suites.ini")
    parser.add_argument("--suite", action="append", default=[], help="run only this suite (repeatable)")
    parser.add_argument("--build", default=str(ROOT / "build" / "coverage"))
    parser.add_argument("--exclusions", default=str(ROOT / "dv" / "coverage" / "exclusions.txt"))
    parser.add_argument("--target", type=float, default=90.0, help="percent of lines and of branches")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--report-only", action="store_true", help="measure the merged data of the last run")
    args = parser.parse_args()

    out = Path(args.build).resolve()
    out.mkdir(parents=True, exist_ok=True)
    merged = out / "merged.dat"
    exclusions = read_exclusions(Path(args.exclusions))
    started = time.monotonic()
    problems = []

    if not args.report_only:
        suites, errors = run_tests.read_manifest(ROOT / args.manifest)
        for name, message in errors:
            problems.append(f"{name}: manifest: {message}")
        if args.suite:
            suites = [suite for suite in suites if suite.name in args.suite]
        skipped = [suite.name for suite in suites if suite.kind not in SIM_KINDS]
        suites = [suite for suite in suites if suite.kind in SIM_KINDS]
        if skipped:
            print(f"not simulated, so not measured: {', '.join(skipped)}")

        builds = {}
        for suite in suites:
            key = build_key(suite)
            if key not in builds:
                builds[key] = Build(suite.kind, suite.toplevel, suite.filelist, suite.random_init,
                                    suite.parameters)
                builds[key].folder = out / "build" / builds[key].name
        runner = run_tests.Runner(RunnerOptions(sim="verilator", build=str(out / "run"), timeout=0))

        # top-level builds take half the cores and unit testbenches two each, because compiling is
        # the long pole; the suites of a build start as soon as it is done
        order = sorted(builds.values(), key=lambda build: build.kind != "cocotb")
        large = max(2, args.jobs // 2)
        workers = sum(1 for build in order if build.kind == "cocotb") + max(1, args.jobs // 2)
        runs = concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs))
        pending = []

        def build_and_start(build):
            verilate(build, runner, large if build.kind == "cocotb" else 2)
            for suite in suites:
                if builds[build_key(suite)] is build:
                    pending.append(runs.submit(run_suite, suite, build, runner, out / "run" / suite.name))

        with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
            list(pool.map(build_and_start, order))
        for build in order:
            if build.error:
                problems.append(f"build {build.name}: {build.error}")
        results = [future.result() for future in pending]
        runs.shutdown()

        data_files = []
        for outcome, data in results:
            suite = outcome.suite
            failed = [name for name, state, _ in outcome.tests if state == "fail"]
            if outcome.error:
                problems.append(f"suite {suite.name}: {outcome.error}")
            elif failed and not suite.known_issue:
                print(f"note: suite {suite.name} failed its checks on Verilator ({', '.join(failed)}); its coverage is counted")
            if data is None and suite.known_issue and not outcome.error:
                print(f"note: known-issue suite {suite.name} stopped without coverage data, so it is not counted")
            elif data is None:
                problems.append(f"suite {suite.name}: no coverage data")
            else:
                data_files.append(data)
        if not data_files:
            print("coverage: fail (no coverage data)")
            return 1
        merged.unlink(missing_ok=True)
        command = [VERILATOR_COVERAGE, "--write", merged, *data_files]
        if subprocess.run([str(word) for word in command], check=False).returncode != 0:
            print("coverage: fail (merge failed)")
            return 1
        subprocess.run([VERILATOR_COVERAGE, "--write-info", str(out / "merged.info"), str(merged)], check=False)
        subprocess.run([VERILATOR_COVERAGE, "--annotate", str(out / "annotated"), "--annotate-min", "1",
                        str(merged)], check=False, stdout=subprocess.DEVNULL)

    if not merged.is_file():
        print(f"coverage: fail ({merged} is missing)")
        return 1
    sources = {}
    files = measure(merged, exclusions, sources)
    met, missed_covers, stale = write_report(files, exclusions, sources, out, args.target, bool(args.suite))
    for problem in problems:
        print(f"error: {problem}")
    print(f"results in {os.path.relpath(out, ROOT)}/ (summary.txt, missed.txt, merged.info, annotated/)")
    print(f"time {time.monotonic() - started:.0f} s")
    if problems:
        print("coverage: fail (a build or suite did not run to completion)")
        return 1
    reasons = []
    if not met:
        reasons.append(f"below the {args.target:g}% target")
    if missed_covers:
        reasons.append("a cover property was never hit")
    if stale:
        lines = ", ".join(entry.split(" (")[0].removeprefix("exclusion ") for entry in stale)
        reasons.append(f"exclusion {lines} matches no point" if len(stale) == 1
                       else f"exclusions {lines} match no point")
    if reasons:
        print(f"coverage: fail ({'; '.join(reasons)})")
        return 1
    print("coverage: pass")
    return 0


if __name__ == "__main__":
    sys.exit(main())
