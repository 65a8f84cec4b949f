#!/usr/bin/env python3
# Regression runner

import argparse
import concurrent.futures
import dataclasses
import glob
import heapq
import itertools
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time

DEFAULT_LISTS = "dv/**/tests.txt"
KNOWN_ISSUE = "known-issue"
FAIL_PATTERNS = [r"^\s*FAIL\b", r"%Error", r"%Fatal", r"Assertion failed"]

# Result line of one run, which the mutant runner reads as well
RESULT_LINE = re.compile(r"^\[(\d+)/(\d+)\] (PASS|FAIL) (\S+) in (\S+) "
                         r"\(([\d.]+) s, ([\d.]+) s CPU\)(?:: (.*))?$")

# Verilator's C++ output: statements per file and per function. Every file loads the model's
# precompiled header, about 1.4 s of compiler time for the full top, so the files are kept
# large and few, and the functions short.
OUTPUT_SPLIT = 30000
OUTPUT_SPLIT_CFUNCS = 1000

# Compiler optimization of the model code and of Verilator's runtime library. -O1 takes about
# 30 % less compiler time than -O2 on the model, for a small loss of simulation speed.
OPTIMIZE_MODEL = "-O1"
OPTIMIZE_RUNTIME = "-O2"

# Compiler cache for the runtime library, which every model compiles again with the same flags.
# The makefile gives the cache to the runtime library's objects alone.
CCACHE = "ccache"
CCACHE_MAKEFILE = os.path.abspath("dv/runtime_cache.mk")

# Niceness of the simulation runs. The Verilator builds keep the CPU they need while runs
# fill the rest, because the full top's build and then its runs set the length of the
# regression.
RUN_NICENESS = 10

# Line, branch and cover point coverage of rtl/ in every model, so that each Verilator run of
# make test also serves make coverage. Toggle coverage is left off.
COVERAGE_DIR = "dv/coverage"
COVERAGE_CONFIG = os.path.join(COVERAGE_DIR, "coverage.vlt")
COVERAGE_OPTIONS = ["--coverage-line", "--coverage-user"]


@dataclasses.dataclass
class Test:
    name: str
    top: str
    filelist: str
    seed: int
    known_issue: bool
    origin: str


@dataclasses.dataclass
class Outcome:
    test: str
    simulator: str
    passed: bool
    reason: str
    seconds: float
    cpu: float


def format_result(done, total, outcome):
    verdict = "PASS" if outcome.passed else "FAIL"
    line = f"[{done}/{total}] {verdict} {outcome.test} in {outcome.simulator} " \
           f"({outcome.seconds:.1f} s, {outcome.cpu:.1f} s CPU)"
    return line if outcome.passed else f"{line}: {outcome.reason}"


def parse_result(line):
    # Read a line of format_result back, or give None for any other line
    match = RESULT_LINE.match(line.strip())
    if not match:
        return None
    return Outcome(match.group(4), match.group(5), match.group(3) == "PASS", match.group(8) or "",
                   float(match.group(6)), float(match.group(7)))


def parse_arguments():
    parser = argparse.ArgumentParser(description="Build and run the listed testbenches.")
    parser.add_argument("tests", nargs="*", help="run only these tests")
    parser.add_argument("--list", action="append", dest="lists", metavar="FILE",
                        help=f"test list to read (default: {DEFAULT_LISTS})")
    parser.add_argument("--jobs", type=int, default=4, help="runs in parallel")
    parser.add_argument("--timeout", type=float, default=600.0,
                        help="wall-clock limit in seconds for one test in one simulator")
    parser.add_argument("--build-timeout", type=float, default=1200.0,
                        help="wall-clock limit in seconds for one Verilator model build")
    parser.add_argument("--build-dir", default="build/test")
    parser.add_argument("--verilator", default="verilator", help="Verilator command")
    parser.add_argument("--verilator-jobs", type=int, default=2,
                        help="threads and compile jobs of one Verilator build")
    parser.add_argument("--builds", type=int, default=2,
                        help="Verilator model builds at a time")
    parser.add_argument("--no-verilator", action="store_true",
                        help="run only the simulators given with --simulator")
    parser.add_argument("--simulator", action="append", default=[], metavar="LABEL=COMMAND",
                        help="another simulator; COMMAND may use {name} {top} {filelist} {seed} "
                             "{build}, and {dut} for each design module that the top instantiates")
    parser.add_argument("--fail-pattern", action="append", default=[], metavar="REGEX",
                        help="a log line matching this fails the run")
    parser.add_argument("--coverage", metavar="DIR",
                        help="run the tests of the instrumented models in Verilator only, leaving "
                             "out known issues, with their runs and coverage files in DIR")
    parser.add_argument("--reuse", metavar="DIR",
                        help="with --coverage, take the coverage file of a passing run in DIR "
                             "(the folder of make test) that is newer than its model, and run "
                             "only the other tests")
    return parser.parse_args()


def read_lists(paths):
    tests = []
    errors = []
    for path in paths:
        with open(path, encoding="utf-8") as handle:
            for number, line in enumerate(handle, 1):
                origin = f"{path}:{number}"
                words = line.split("#", 1)[0].split()
                if not words:
                    continue

                # Check the fields of one line
                if len(words) not in (4, 5) or (len(words) == 5 and words[4] != KNOWN_ISSUE):
                    errors.append((origin, f"cannot parse '{line.strip()}'"))
                    continue
                try:
                    seed = int(words[3], 0)
                except ValueError:
                    errors.append((origin, f"seed '{words[3]}' is not a number"))
                    continue
                tests.append(Test(words[0], words[1], words[2], seed, len(words) == 5, origin))

    # Name each test once, because its folder and its verdict go by its name
    first = {}
    for test in tests:
        if test.name in first:
            errors.append((test.origin, f"test {test.name} is already listed at {first[test.name]}"))
        else:
            first[test.name] = test.origin
    return tests, errors


def list_files(path, seen=None):
    # Source files of a file list, with the lists it includes
    seen = set() if seen is None else seen
    if path in seen:
        return []
    seen.add(path)
    files = []
    with open(path, encoding="utf-8") as handle:
        lines = [line.split("//", 1)[0].split() for line in handle]
    words = [word for line in lines for word in line]
    index = 0
    while index < len(words):
        word = words[index]
        if word in ("-f", "-F") and index + 1 < len(words):
            files += list_files(words[index + 1], seen)
            index += 2
            continue
        if not word.startswith(("+", "-")):
            files.append(word)
        index += 1
    return files


def write_runs(directory, tests):
    os.makedirs(directory, exist_ok=True)
    with open(os.path.join(directory, "runs.txt"), "w", encoding="utf-8") as handle:
        for test in tests:
            handle.write(f"{test.name} {os.path.join(directory, test.name, 'coverage.dat')}\n")


def cover_files(test):
    # Bind files of the cover points whose module the bench compiles
    defined = set()
    for path in list_files(test.filelist):
        if path.startswith("rtl/"):
            with open(path, encoding="utf-8", errors="replace") as handle:
                defined |= set(re.findall(r"^\s*module\s+(\w+)", handle.read(), re.MULTILINE))
    files = []
    for path in sorted(glob.glob(os.path.join(COVERAGE_DIR, "*_cover.sv"))):
        if os.path.basename(path)[:-len("_cover.sv")] in defined:
            files.append(path)
    return files


def design_modules(test):
    # Modules of the design that the bench top instantiates, found in the sources
    design = set()
    top_text = None
    for path in list_files(test.filelist):
        with open(path, encoding="utf-8", errors="replace") as handle:
            text = handle.read()
        for match in re.finditer(r"^\s*module\s+(\w+)", text, re.MULTILINE):
            if path.startswith("rtl/"):
                design.add(match.group(1))
            if match.group(1) == test.top:
                end = text.find("endmodule", match.end())
                top_text = text[match.end():end if end >= 0 else len(text)]
    if top_text is None:
        return []
    used = re.findall(r"^\s*(\w+)\s*(?:#\s*\(|\w+\s*\()", top_text, re.MULTILINE)
    return sorted(set(used) & design)


def read_log(path):
    with open(path, encoding="utf-8", errors="replace") as handle:
        return handle.read().splitlines()[1:]


def first_failure(path, patterns):
    for line in read_log(path):
        if any(pattern.search(line) for pattern in patterns):
            return f"log line '{line.strip()}'"
    return None


def last_line(path):
    lines = [line.strip() for line in read_log(path) if line.strip()]
    return f"last line '{lines[-1]}'" if lines else None


def check_log(path, test, patterns):
    failure = first_failure(path, patterns)
    if failure:
        return failure
    lines = read_log(path)
    accepted = {f"PASS {test.name}", f"PASS {test.top}"}
    if not any(line.strip() in accepted for line in lines):
        return f"no line 'PASS {test.name}'"
    return None


class Runner:
    def __init__(self, arguments, patterns):
        self.arguments = arguments
        self.patterns = patterns
        self.processes = set()
        self.lock = threading.Lock()
        self.cpu = threading.local()
        self.stopping = False

    def call(self, command, log_path, deadline, limit=None, nice=False):
        # Run one command in its own process group so a time-out can end all of it. The group
        # stays in the runner's session, because a kernel that groups the scheduling of each
        # session would give every build and run an equal share of the CPU whatever its jobs
        # and niceness.
        limit = self.arguments.timeout if limit is None else limit
        remaining = deadline - time.monotonic()
        if remaining <= 0:
            return "timeout"
        if nice and shutil.which(command[0]) and shutil.which("nice"):
            command = ["nice", "-n", str(RUN_NICENESS)] + command
        with open(log_path, "w", encoding="utf-8") as log:
            log.write("$ " + shlex.join(command) + "\n")
            log.flush()

            # Start nothing once the runner is stopping, so that no run outlives it
            with self.lock:
                if self.stopping:
                    return "runner error: stopped before the start"
                try:
                    process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT,
                                               stdin=subprocess.DEVNULL, process_group=0)
                except FileNotFoundError:
                    log.write(f"command not found: {command[0]}\n")
                    return f"command not found: {command[0]}"
                except PermissionError:
                    return f"cannot execute {command[0]}"
                self.processes.add(process)
            try:
                return self.wait(process, remaining)
            except subprocess.TimeoutExpired:
                os.killpg(process.pid, signal.SIGKILL)
                self.wait(process, None)
                log.write(f"\nkilled after {limit:.0f} s\n")
                return "timeout"
            finally:
                with self.lock:
                    self.processes.discard(process)

    def wait(self, process, remaining):
        # Reap the process with its resource use, which holds the CPU time of every child it
        # waited for, such as the compiler jobs of a build
        end = None if remaining is None else time.monotonic() + remaining
        while True:
            pid, status, usage = os.wait4(process.pid, 0 if end is None else os.WNOHANG)
            if pid:
                process.returncode = os.waitstatus_to_exitcode(status)
                used = usage.ru_utime + usage.ru_stime
                self.cpu.seconds = getattr(self.cpu, "seconds", 0.0) + used
                return process.returncode
            if time.monotonic() >= end:
                raise subprocess.TimeoutExpired(process.args, remaining)
            time.sleep(0.2)

    def take_cpu(self):
        seconds = getattr(self.cpu, "seconds", 0.0)
        self.cpu.seconds = 0.0
        return seconds

    def stop_all(self):
        with self.lock:
            self.stopping = True
            for process in self.processes:
                try:
                    os.killpg(process.pid, signal.SIGKILL)
                except ProcessLookupError:
                    pass

    def result(self, status, log_path, what, limit=None):
        limit = self.arguments.timeout if limit is None else limit
        if status == "timeout":
            return f"{what} timed out after {limit:.0f} s, see {log_path}"
        if isinstance(status, str):
            return status
        if status != 0:
            line = first_failure(log_path, self.patterns) or last_line(log_path)
            detail = f", {line}" if line else ""
            return f"{what} exit code {status}{detail}, see {log_path}"
        return None

    def model_dir(self, test):
        stem = re.sub(r"[^A-Za-z0-9_.]+", "_", test.filelist)
        return os.path.join(self.arguments.build_dir, "verilator", f"{test.top}.{stem}")

    def build(self, test):
        # Build the model that every test of this top and file list runs. Verilator would
        # otherwise join the C++ into one file per job, and a few huge files compile slowly
        # and one at a time, so keep the files apart and the functions short.
        start = time.monotonic()
        self.take_cpu()
        model_dir = self.model_dir(test)
        build_log = model_dir + ".log"
        jobs = str(self.arguments.verilator_jobs)
        command = [
            self.arguments.verilator, "--binary", "--timing", "--assert",
            "-j", jobs,
            "--output-groups", "0", "--output-split", str(OUTPUT_SPLIT),
            "--output-split-cfuncs", str(OUTPUT_SPLIT_CFUNCS),
            "--timescale", "1ns/1ps",
            "--x-assign", "unique", "--x-initial", "unique",
            "--skip-identical",
            "-MAKEFLAGS", f"OPT_FAST={OPTIMIZE_MODEL}", "-MAKEFLAGS", f"OPT_GLOBAL={OPTIMIZE_RUNTIME}",
            "--top-module", test.top, "-f", test.filelist,
            "-Mdir", model_dir, "-o", "sim",
        ]
        try:
            if not os.path.isfile(test.filelist):
                return f"file list {test.filelist} not found ({test.origin})", 0.0

            # Take the runtime library from the cache when it is installed
            if shutil.which(CCACHE):
                command += ["-MAKEFLAGS", "-f", "-MAKEFLAGS", CCACHE_MAKEFILE]

            # Instrument the RTL, and bind the cover points of the units the bench holds
            command += COVERAGE_OPTIONS + [COVERAGE_CONFIG] + cover_files(test)
            os.makedirs(model_dir, exist_ok=True)

            # Reuse the model when sources and options are unchanged
            limit = self.arguments.build_timeout
            status = self.call(command, build_log, time.monotonic() + limit, limit)
            failure = self.result(status, build_log, "build", limit)

            # Drop a model whose build failed, so that no half-built objects are reused
            if failure:
                shutil.rmtree(model_dir, ignore_errors=True)
        except (OSError, KeyError, ValueError) as error:
            failure = f"build runner error: {error!r}"
        return failure, time.monotonic() - start, self.take_cpu()

    def run_verilator(self, test, directory, deadline):
        # Run from a random initial state drawn from the seed
        run = [
            os.path.join(self.model_dir(test), "sim"),
            f"+verilator+seed+{test.seed}", "+verilator+rand+reset+2",
            f"+pb_ram_seed={test.seed}", f"+pb_test={test.name}",
        ]
        run_log = os.path.join(directory, "verilator.log")

        # Write the coverage into the run's folder, never leaving an older file
        data = os.path.join(directory, "coverage.dat")
        if os.path.exists(data):
            os.remove(data)
        run.append(f"+verilator+coverage+file+{data}")
        failure = self.result(self.call(run, run_log, deadline, nice=True), run_log, "simulation")
        return failure or self.check(run_log, test)

    def run_template(self, test, directory, template, label, deadline):
        work = os.path.join(directory, label)
        os.makedirs(work, exist_ok=True)
        fields = {"name": test.name, "top": test.top, "filelist": test.filelist,
                  "seed": test.seed, "build": work}

        # Give a word that names {dut} once for each design module of the bench
        command = []
        for word in shlex.split(template):
            if "{dut}" not in word:
                command.append(word.format(**fields))
                continue
            modules = design_modules(test)
            if not modules:
                return f"no design module found in {test.top} of {test.filelist}"
            command += [word.format(dut=module, **fields) for module in modules]
        log_path = os.path.join(directory, f"{label}.log")
        failure = self.result(self.call(command, log_path, deadline, nice=True), log_path,
                              "simulation")
        return failure or self.check(log_path, test)

    def check(self, log_path, test):
        reason = check_log(log_path, test, self.patterns)
        return f"{reason}, see {log_path}" if reason else None

    def run(self, test, label, template, build_failure=None):
        start = time.monotonic()
        self.take_cpu()
        deadline = start + self.arguments.timeout
        directory = os.path.join(self.arguments.coverage or self.arguments.build_dir, test.name)
        try:
            os.makedirs(directory, exist_ok=True)
            if build_failure:
                failure = build_failure
            elif not os.path.isfile(test.filelist):
                failure = f"file list {test.filelist} not found ({test.origin})"
            elif template is None:
                failure = self.run_verilator(test, directory, deadline)
            else:
                failure = self.run_template(test, directory, template, label, deadline)
        except (OSError, KeyError, ValueError) as error:
            failure = f"runner error: {error!r}"
        return Outcome(test.name, label, failure is None, failure or "", time.monotonic() - start,
                       self.take_cpu())


def main():
    arguments = parse_arguments()
    patterns = [re.compile(text) for text in FAIL_PATTERNS + arguments.fail_pattern]

    # Collect the simulators, only Verilator for coverage
    if arguments.coverage and (arguments.no_verilator or arguments.simulator):
        print("--coverage runs Verilator alone, without --no-verilator or --simulator", flush=True)
        return 2
    simulators = [] if arguments.no_verilator else [("verilator", None)]
    for entry in arguments.simulator:
        label, separator, template = entry.partition("=")
        if not separator or not label or not template.strip():
            print(f"--simulator '{entry}' is not LABEL=COMMAND", flush=True)
            return 2
        simulators.append((label, template))
    if not simulators:
        print("no simulator to run: --no-verilator needs a --simulator", flush=True)
        return 2

    # Read the test lists
    lists = arguments.lists or sorted(glob.glob(DEFAULT_LISTS, recursive=True))
    missing = [path for path in lists if not os.path.isfile(path)]
    if missing:
        print(f"test list not found: {' '.join(missing)}", flush=True)
        return 1
    tests, errors = read_lists(lists)
    names = [test.name for test in tests]
    for test in tests:
        if names.count(test.name) > 1:
            errors.append((test.origin, f"test name {test.name} is listed more than once"))
    tests = [test for test in tests if names.count(test.name) == 1]
    if arguments.tests:
        unknown = sorted(set(arguments.tests) - set(names))
        for name in unknown:
            errors.append(("command line", f"no test named {name}"))
        tests = [test for test in tests if test.name in arguments.tests]
    if arguments.coverage:
        left_out = [test.name for test in tests if test.known_issue]
        tests = [test for test in tests if not test.known_issue]
        print(f"coverage: {len(tests)} tests, {len(left_out)} known issues left out", flush=True)

    # Take the coverage of passing runs that make test has just made with the same models
    reused = []
    if arguments.coverage and arguments.reuse:
        probe = Runner(arguments, patterns)
        to_run = []
        for test in tests:
            source = os.path.join(arguments.reuse, test.name)
            data = os.path.join(source, "coverage.dat")
            model = os.path.join(probe.model_dir(test), "sim")
            fresh = (os.path.isfile(data) and os.path.isfile(model)
                     and os.path.getmtime(data) >= os.path.getmtime(model)
                     and probe.check(os.path.join(source, "verilator.log"), test) is None)
            if fresh:
                target = os.path.join(arguments.coverage, test.name)
                os.makedirs(target, exist_ok=True)
                shutil.copy2(data, os.path.join(target, "coverage.dat"))
                reused.append(test)
            else:
                to_run.append(test)
        print(f"coverage: {len(reused)} runs of {arguments.reuse} reused, {len(to_run)} to run",
              flush=True)
        tests = to_run
        if not tests and not errors:
            write_runs(arguments.coverage, reused)
            return 0
    if not tests and not errors:
        print(f"no tests listed in {' '.join(lists) or DEFAULT_LISTS}", flush=True)
        return 1

    # Order the tests by the size of their bench, largest first, because those builds take
    # longest
    sizes = {}
    for test in tests:
        if test.filelist not in sizes:
            try:
                sizes[test.filelist] = len(list_files(test.filelist))
            except OSError:
                sizes[test.filelist] = 0
    order = sorted(tests, key=lambda test: -sizes[test.filelist])
    models = {}
    for test in order:
        models.setdefault((test.top, test.filelist), []).append(test)

    # Keep the compiler cache with the builds, so that a clean build folder starts it empty
    os.environ.setdefault("CCACHE_DIR", os.path.abspath(os.path.join(arguments.build_dir, "ccache")))

    runner = Runner(arguments, patterns)

    # End every build and run on a termination signal too, since their groups would outlive
    # the runner
    def terminate(number, frame):
        runner.stop_all()
        raise KeyboardInterrupt

    signal.signal(signal.SIGTERM, terminate)
    print(f"running {len(tests)} tests in {len(simulators)} simulators, "
          f"{arguments.jobs} at a time", flush=True)
    results = {test.name: [] for test in tests}
    build_cpu = 0.0
    run_cpu = {}
    done = 0
    total = len(tests) * len(simulators)
    pool = concurrent.futures.ThreadPoolExecutor(max_workers=max(1, arguments.jobs))
    builder = concurrent.futures.ThreadPoolExecutor(max_workers=max(1, arguments.builds))
    # Queue the runs that may start, Verilator runs of a built model ahead of the other
    # simulators, whose runs could start from the first minute, and then the largest benches
    ready = []
    started = set()
    arrival = itertools.count()

    def queue(test, label, template, failure=None):
        key = (0 if template is None else 1, -sizes[test.filelist], next(arrival))
        heapq.heappush(ready, (key, label, template, failure, test))

    def start_runs():
        while ready and len(started) < max(1, arguments.jobs):
            _, label, template, failure, test = heapq.heappop(ready)
            future = pool.submit(runner.run, test, label, template, failure)
            started.add(future)
            running.add(future)

    running = set()
    try:
        # Queue the other simulators at once, and build one Verilator model for each top and
        # file list. The Verilator runs of a model are queued when it is built, so that no
        # run holds a slot while it waits.
        builds = {}
        for test in order:
            for label, template in simulators:
                if template is not None:
                    queue(test, label, template)
        start_runs()
        if any(template is None for _, template in simulators):
            for (top, filelist), model_tests in models.items():
                builds[builder.submit(runner.build, model_tests[0])] = model_tests
                print(f"building the Verilator model of {top} from {filelist} "
                      f"for {len(model_tests)} tests", flush=True)
        running |= set(builds)

        while running:
            finished, running = concurrent.futures.wait(
                running, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in finished:
                if future in builds:
                    failure, seconds, cpu = future.result()
                    model_tests = builds.pop(future)
                    build_cpu += cpu
                    verdict = f"FAILED: {failure}" if failure else "built"
                    print(f"[build] {model_tests[0].top} from {model_tests[0].filelist} "
                          f"{verdict} ({seconds:.1f} s, {cpu:.1f} s CPU)", flush=True)
                    for test in model_tests:
                        queue(test, "verilator", None, failure)
                    start_runs()
                    continue
                started.discard(future)
                start_runs()
                outcome = future.result()
                results[outcome.test].append(outcome)
                run_cpu[outcome.simulator] = run_cpu.get(outcome.simulator, 0.0) + outcome.cpu
                done += 1
                print(format_result(done, total, outcome), flush=True)
    except KeyboardInterrupt:
        runner.stop_all()
        pool.shutdown(wait=False, cancel_futures=True)
        builder.shutdown(wait=False, cancel_futures=True)
        print("interrupted", flush=True)
        return 130
    pool.shutdown()
    builder.shutdown()

    # Sum up, with known issues ahead of the count
    passed = 0
    failed = []
    known = []
    for test in tests:
        outcomes = results[test.name]
        reasons = [f"{outcome.simulator}: {outcome.reason}" for outcome in outcomes
                   if not outcome.passed]
        if test.known_issue:
            known.append((test.name, "; ".join(reasons) or "passes in every simulator"))
        elif reasons:
            failed.append((test.name, "; ".join(reasons)))
        else:
            passed += 1
    failed += errors

    # List the coverage file of every run for the report, which fails on a missing one
    if arguments.coverage:
        write_runs(arguments.coverage, reused + tests)
    for name, reason in known:
        print(f"known issue (not counted): {name}: {reason}")
    for name, reason in failed:
        print(f"failed: {name}: {reason}")
    cpu = ", ".join([f"Verilator builds {build_cpu:.0f} s"] +
                    [f"{label} runs {seconds:.0f} s" for label, seconds in sorted(run_cpu.items())])
    print(f"CPU time: {cpu}")
    print(f"{passed} passed, {len(failed)} failed", flush=True)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
