#!/usr/bin/env python3
"""Runs the suites of a test manifest on the simulator and sums up their results."""

import argparse
import configparser
import concurrent.futures
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
import xml.etree.ElementTree as ElementTree
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent

KINDS = ("cocotb", "svtb", "pytest")
REQUIRED = {
    "cocotb": ("toplevel", "filelist", "module"),
    "svtb": ("toplevel", "filelist"),
    "pytest": ("tests",),
}
OPTIONAL = ("pythonpath", "seed", "known_issue", "timeout", "plusargs", "random_init", "parameters")
DEFAULT_TIMEOUT = 600

# poppy options
POPPY = os.environ.get("POPPY", "poppy")
POPPY_TIMESCALE = "1ns/1ps"

# a line of an svtb log that holds this word fails the suite
FAIL_WORD = re.compile(r"\bFAIL")

# a measured target, shown with the results of its suite
TARGET_LINE = re.compile(r"^target \S.*: measured .+, limit .+, (pass|fail)$")

print_lock = threading.Lock()


class SuiteError(Exception):
    pass


class Suite:
    def __init__(self, name, section):
        self.name = name
        keys = dict(section)
        self.kind = keys.pop("kind", None)
        if self.kind not in KINDS:
            raise SuiteError(f"kind must be one of {', '.join(KINDS)}, not {self.kind!r}")
        for key in REQUIRED[self.kind]:
            if not keys.get(key):
                raise SuiteError(f"missing key {key!r}")
        allowed = set(REQUIRED[self.kind]) | set(OPTIONAL)
        unknown = sorted(set(keys) - allowed)
        if unknown:
            raise SuiteError(f"unknown key {', '.join(unknown)}")
        self.toplevel = keys.get("toplevel", "")
        self.filelist = keys.get("filelist", "")
        self.module = keys.get("module", "")
        self.tests = keys.get("tests", "").split()
        self.pythonpath = [p for p in re.split(r"[:\s]+", keys.get("pythonpath", "")) if p]
        self.plusargs = keys.get("plusargs", "").split()
        self.random_init = keys.get("random_init", "").split()
        self.parameters = keys.get("parameters", "").split()
        for parameter in self.parameters:
            if not re.fullmatch(r"[A-Za-z_]\w*=\S+", parameter):
                raise SuiteError(f"parameters must be NAME=VALUE words, not {parameter!r}")
        try:
            self.seed = int(keys.get("seed", "1"), 0)
            self.timeout = int(keys.get("timeout", str(DEFAULT_TIMEOUT)), 0)
        except ValueError as error:
            raise SuiteError(f"seed and timeout must be integers ({error})") from None
        known = keys.get("known_issue", "no").lower()
        if known not in ("yes", "no"):
            raise SuiteError(f"known_issue must be yes or no, not {known!r}")
        self.known_issue = known == "yes"


class Outcome:
    def __init__(self, suite):
        self.suite = suite
        self.tests = []  # (name, state, note), state is pass, fail or skip
        self.targets = []
        self.error = None
        self.seconds = 0.0


def read_manifest(path):
    parser = configparser.ConfigParser(
        inline_comment_prefixes=(";", "#"), interpolation=None, default_section="defaults-unused"
    )
    with open(path, encoding="utf-8") as handle:
        parser.read_file(handle)
    suites, errors = [], []
    for name in parser.sections():
        try:
            suites.append(Suite(name, parser[name]))
        except SuiteError as error:
            errors.append((name, str(error)))
    return suites, errors


# file lists

def flatten_filelist(path, out, seen=None):
    """Writes the list with nested lists expanded and every path made absolute."""
    seen = seen or set()
    path = Path(path)
    if not path.is_absolute():
        path = ROOT / path
    if path in seen:
        raise SuiteError(f"file list {path} includes itself")
    if not path.is_file():
        raise SuiteError(f"file list {path.relative_to(ROOT) if path.is_relative_to(ROOT) else path} is missing")
    seen = seen | {path}

    def resolve(word, base):
        word = os.path.expandvars(word)
        return str(Path(word) if Path(word).is_absolute() else (base / word).resolve())

    words = []
    for line in path.read_text(encoding="utf-8").splitlines():
        line = re.sub(r"//.*|#.*", "", line).strip()
        if line:
            words.extend(shlex.split(line))
    index = 0
    while index < len(words):
        word = words[index]
        if word in ("-f", "-F"):
            nested = words[index + 1]
            base = ROOT if word == "-f" else path.parent
            flatten_filelist(resolve(nested, base), out, seen)
            index += 2
            continue
        if word.startswith("+incdir+"):
            dirs = [resolve(d, ROOT) for d in word[len("+incdir+"):].split("+") if d]
            out.append("+incdir+" + "+".join(dirs))
        elif word in ("-I", "-y", "-v"):
            out.append(f"{word} {resolve(words[index + 1], ROOT)}")
            index += 1
        elif word.startswith("-I") and len(word) > 2:
            out.append("+incdir+" + resolve(word[2:], ROOT))
        elif word.startswith(("+", "-")):
            out.append(word)
        else:
            out.append(resolve(word, ROOT))
        index += 1
    return out


def source_files(lines):
    return [line for line in lines if not line.startswith(("+", "-"))]


# running

def run_command(command, cwd, env, log_path, timeout):
    """Runs one command into a log; returns its exit code, or None after a time-out."""
    with open(log_path, "a", encoding="utf-8") as log:
        log.write("$ " + " ".join(shlex.quote(str(word)) for word in command) + "\n")
        log.flush()
        process = subprocess.Popen(
            [str(word) for word in command],
            cwd=cwd,
            env=env,
            stdout=log,
            stderr=subprocess.STDOUT,
            stdin=subprocess.DEVNULL,
            start_new_session=True,
        )
        try:
            return process.wait(timeout=max(timeout, 1))
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None


def first_error(log, code):
    for line in log.read_text(encoding="utf-8", errors="replace").splitlines():
        if re.match(r"\s*(%?Error|ERROR)\b", line):
            return f"exit code {code}: {line.strip()[:140]}"
    return f"exit code {code}"


def read_results(path, outcome):
    if not path.is_file():
        raise SuiteError(f"no results file {path.name}")
    try:
        tree = ElementTree.parse(path)
    except ElementTree.ParseError as error:
        raise SuiteError(f"results file {path.name} is unreadable ({error})") from None
    for case in tree.iter("testcase"):
        name = case.get("name", "?")
        classname = case.get("classname", "")
        if classname and outcome.suite.kind == "pytest":
            name = f"{classname.split('.')[-1]}.{name}"
        failed = case.find("failure") if case.find("failure") is not None else case.find("error")
        if failed is not None:
            note = (failed.get("message") or failed.get("type") or "").splitlines()
            outcome.tests.append((name, "fail", note[0] if note else ""))
        elif case.find("skipped") is not None:
            outcome.tests.append((name, "skip", ""))
        else:
            outcome.tests.append((name, "pass", ""))
    if not outcome.tests:
        raise SuiteError(f"results file {path.name} holds no test")


class Runner:
    def __init__(self, args):
        self.simulator = args.sim
        self.build = Path(args.build).resolve()
        self.timeout_override = args.timeout
        self.compile_only = args.compile_only
        self.python = sys.executable
        self._cocotb = None

    def cocotb_config(self):
        if self._cocotb is None:
            def ask(*words):
                result = subprocess.run(
                    [self.python, "-m", "cocotb_tools.config", *words],
                    capture_output=True,
                    text=True,
                    check=False,
                )
                if result.returncode != 0:
                    raise SuiteError(f"cocotb is not installed for {self.python}")
                return result.stdout.strip()

            self._cocotb = {
                "python": ask("--python-bin"),
                "libpython": ask("--libpython"),
                "entry": ask("--pygpi-entry-point"),
                "vpi_icarus": ask("--lib-name-path", "vpi", "icarus"),
                "libs": ask("--lib-dir"),
                "share": ask("--share"),
            }
        return self._cocotb

    def environment(self, suite, folder):
        env = dict(os.environ)
        paths = [str(ROOT / entry) for entry in suite.pythonpath]
        if env.get("PYTHONPATH"):
            paths.append(env["PYTHONPATH"])
        env["PYTHONPATH"] = os.pathsep.join(paths)
        env["TEST_SEED"] = str(suite.seed)
        env["PYTHONDONTWRITEBYTECODE"] = "1"
        return env

    def run(self, suite):
        outcome = Outcome(suite)
        folder = self.build / suite.name
        started = time.monotonic()
        try:
            if folder.exists():
                shutil.rmtree(folder)
            folder.mkdir(parents=True)
            timeout = self.timeout_override or suite.timeout
            deadline = started + timeout
            if self.compile_only:
                self.compile_sources(suite, folder, outcome, deadline)
            elif suite.kind == "svtb":
                self.run_svtb(suite, folder, outcome, deadline)
            elif suite.kind == "pytest":
                self.run_pytest(suite, folder, outcome, deadline)
            elif self.simulator == "verilator":
                self.run_cocotb_verilator(suite, folder, outcome, deadline)
            else:
                self.run_cocotb_poppy(suite, folder, outcome, deadline)
        except SuiteError as error:
            outcome.error = str(error)
        except Exception as error:  # a runner fault must still fail the suite
            outcome.error = f"runner fault: {error!r}"
        outcome.seconds = time.monotonic() - started
        outcome.targets = target_lines(folder / "sim.log")
        report(outcome, self.build)
        return outcome

    def checked_run(self, command, folder, env, log, deadline, what):
        left = deadline - time.monotonic()
        if left <= 0:
            raise SuiteError("time-out")
        code = run_command(command, folder, env, log, left)
        if code is None:
            raise SuiteError(f"time-out in {what}")
        return code

    def filelist(self, suite, folder):
        lines = flatten_filelist(suite.filelist, [])
        target = folder / "files.f"
        target.write_text("\n".join(lines) + "\n", encoding="utf-8")
        return target, lines

    def poppy_parameters(self, suite):
        words = []
        for parameter in suite.parameters:
            words += ["-G", parameter]
        return words

    def poppy_random_init(self, suite):
        words = []
        for module in suite.random_init:
            words += [f"--two-state=random:{suite.seed}", "--two-state-module", module]
        return words

    def compile_sources(self, suite, folder, outcome, deadline):
        if suite.kind == "pytest":
            outcome.tests.append((suite.name, "skip", ""))
            return
        files, _ = self.filelist(suite, folder)
        log = folder / "sim.log"
        if self.simulator == "verilator":
            verilator = os.environ.get("VERILATOR", "verilator")
            command = [verilator, "--lint-only", "--timing", "-Wno-fatal", "--top-module", suite.toplevel, "-f", files]
            command += [f"-G{parameter}" for parameter in suite.parameters]
        else:
            command = [POPPY, "sim", "-f", files, "--top", suite.toplevel, "--lint-only"]
            command += self.poppy_parameters(suite)
        code = self.checked_run(command, folder, self.environment(suite, folder), log, deadline, "compile")
        if code != 0:
            outcome.tests.append((suite.name, "fail", first_error(log, code)))
        else:
            outcome.tests.append((suite.name, "pass", ""))

    def run_svtb(self, suite, folder, outcome, deadline):
        files, _ = self.filelist(suite, folder)
        log = folder / "sim.log"
        command = [POPPY, "sim", "-f", files, "--top", suite.toplevel, "--seed", str(suite.seed)]
        command += self.poppy_parameters(suite) + self.poppy_random_init(suite) + suite.plusargs
        code = self.checked_run(command, folder, self.environment(suite, folder), log, deadline, "simulation")
        failures = [
            line.strip()
            for line in log.read_text(encoding="utf-8", errors="replace").splitlines()[1:]
            if FAIL_WORD.search(line)
        ]
        if code != 0:
            outcome.tests.append((suite.name, "fail", first_error(log, code)))
        elif failures:
            outcome.tests.append((suite.name, "fail", failures[0][:120]))
        else:
            outcome.tests.append((suite.name, "pass", ""))

    def cocotb_environment(self, suite, folder):
        config = self.cocotb_config()
        env = self.environment(suite, folder)
        env.update(
            {
                "COCOTB_TEST_MODULES": suite.module,
                "COCOTB_TOPLEVEL": suite.toplevel,
                "COCOTB_RANDOM_SEED": str(suite.seed),
                "COCOTB_RESULTS_FILE": str(folder / "results.xml"),
                "COCOTB_ANSI_OUTPUT": "0",
                "PYGPI_PYTHON_BIN": config["python"],
                "GPI_USERS": f"{config['libpython']};{config['entry']}",
            }
        )
        return env

    def finish_cocotb(self, folder, outcome, code):
        read_results(folder / "results.xml", outcome)
        if code != 0:
            # a failed assertion or $error shows only in the exit code, after the tests have passed
            outcome.tests.append(("simulator", "fail", first_error(folder / "sim.log", code)))

    def run_cocotb_poppy(self, suite, folder, outcome, deadline):
        files, _ = self.filelist(suite, folder)
        config = self.cocotb_config()
        command = [
            POPPY, "sim", "-f", files, "--top", suite.toplevel, "--seed", str(suite.seed),
            "--timescale", POPPY_TIMESCALE, "-vpi", config["vpi_icarus"],
        ]
        command += self.poppy_parameters(suite) + self.poppy_random_init(suite) + suite.plusargs
        env = self.cocotb_environment(suite, folder)
        code = self.checked_run(command, folder, env, folder / "sim.log", deadline, "simulation")
        self.finish_cocotb(folder, outcome, code)

    def run_cocotb_verilator(self, suite, folder, outcome, deadline):
        files, _ = self.filelist(suite, folder)
        config = self.cocotb_config()
        build = folder / "obj"
        log = folder / "sim.log"
        verilator = os.environ.get("VERILATOR", "verilator")
        command = [
            verilator, "-cc", "--exe", "-Mdir", build, "--top-module", suite.toplevel,
            "--vpi", "--public-flat-rw", "--prefix", "Vtop", "-o", suite.toplevel,
            "-LDFLAGS", f"-Wl,-rpath,{config['libs']} -L{config['libs']} -lcocotbvpi_verilator",
            "--assert", "--timing", "-Wno-fatal", "--timescale", POPPY_TIMESCALE,
            "--x-assign", "unique", "--x-initial", "unique",
        ]
        command += [f"-G{parameter}" for parameter in suite.parameters]
        command += shlex.split(os.environ.get("VERILATOR_FLAGS", ""))
        command += ["-f", files, Path(config["share"]) / "lib" / "verilator" / "verilator.cpp"]
        env = self.cocotb_environment(suite, folder)
        if self.checked_run(command, folder, env, log, deadline, "verilation") != 0:
            raise SuiteError("verilation failed")
        jobs = str(max(1, min(4, os.cpu_count() or 1)))
        if self.checked_run(["make", "-j", jobs, "-C", build, "-f", "Vtop.mk"], folder, env, log, deadline, "compile") != 0:
            raise SuiteError("C++ compile failed")
        run = [build / suite.toplevel, f"+verilator+seed+{suite.seed}"]
        if suite.random_init:
            run.append("+verilator+rand+reset+2")
        code = self.checked_run(run + suite.plusargs, folder, env, log, deadline, "simulation")
        self.finish_cocotb(folder, outcome, code)

    def run_pytest(self, suite, folder, outcome, deadline):
        env = self.environment(suite, folder)
        results = folder / "results.xml"
        command = [
            self.python, "-m", "pytest", "-q", "-p", "no:cacheprovider",
            f"--junitxml={results}", "--rootdir", ROOT,
        ]
        command += [ROOT / test for test in suite.tests]
        code = self.checked_run(command, folder, env, folder / "sim.log", deadline, "pytest")
        read_results(results, outcome)
        if code not in (0, 1):
            raise SuiteError(f"pytest exit code {code}")


def target_lines(log):
    if not log.is_file():
        return []
    lines = log.read_text(encoding="utf-8", errors="replace").splitlines()
    return [line.strip() for line in lines if TARGET_LINE.match(line.strip())]


def report(outcome, build):
    suite = outcome.suite
    lines = []
    for name, state, note in outcome.tests:
        if state == "fail" and suite.known_issue:
            word = "KNOWN"
        else:
            word = state.upper()
        line = f"{word:<6}{suite.name}.{name}"
        if note and state == "fail":
            line += f"  ({note})"
        lines.append(line)
    lines.extend(outcome.targets)
    if outcome.error:
        log = build / suite.name / "sim.log"
        where = os.path.relpath(log, ROOT) if log.exists() else os.path.relpath(log.parent, ROOT)
        lines.append(f"ERROR {suite.name}  ({outcome.error}; see {where})")
    with print_lock:
        print("\n".join(lines), flush=True)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--manifest", default="dv/tests/suites.ini")
    parser.add_argument("--suite", action="append", default=[], help="run only this suite (repeatable)")
    parser.add_argument("--sim", default="poppy", choices=("poppy", "verilator"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--build", default=str(ROOT / "build" / "test"))
    parser.add_argument("--timeout", type=int, default=0, help="seconds a suite, over the manifest")
    parser.add_argument("--list", action="store_true", help="list the suites and stop")
    parser.add_argument("--compile-only", action="store_true", help="compile the sources of each suite, run nothing")
    args = parser.parse_args()

    manifest = Path(args.manifest)
    if not manifest.is_absolute():
        manifest = ROOT / manifest
    if not manifest.is_file():
        print(f"test manifest {args.manifest} is missing", file=sys.stderr)
        return 2
    suites, errors = read_manifest(manifest)

    names = [suite.name for suite in suites] + [name for name, _ in errors]
    for wanted in args.suite:
        if wanted not in names:
            print(f"no suite named {wanted!r} in {args.manifest}", file=sys.stderr)
            return 2
    if args.suite:
        suites = [suite for suite in suites if suite.name in args.suite]
        errors = [error for error in errors if error[0] in args.suite]
    if args.list:
        for suite in suites:
            print(f"{suite.name}  {suite.kind}")
        return 0

    for name, message in errors:
        print(f"ERROR {name}  (manifest: {message})", flush=True)
    if not suites and not errors:
        print("no suites to run", file=sys.stderr)
        return 2

    runner = Runner(args)
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        outcomes = list(pool.map(runner.run, suites))

    passed = failed = known = 0
    broken = len(errors)
    for outcome in outcomes:
        for _, state, _ in outcome.tests:
            if state == "pass":
                passed += 1
            elif state == "fail" and outcome.suite.known_issue:
                known += 1
            elif state == "fail":
                failed += 1
        if outcome.error:
            broken += 1
    summary = f"{passed} passed, {failed + broken} failed"
    if known:
        summary += f", {known} known"
    print(summary)
    return 1 if failed or broken else 0


if __name__ == "__main__":
    sys.exit(main())
