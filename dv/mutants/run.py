#!/usr/bin/env python3
# Mutant runner

import argparse
import concurrent.futures
import dataclasses
import glob
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
import run_tests  # noqa: E402

TABLE = "dv/mutants/mutants.tsv"
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "status",
           "reason"]
WAIVER_LIMIT = 2
LIST_NAME = "mutant_tests.txt"
PROOF_DIR = "dv/mutants/proofs"
QUICK_VERILATOR = "dv/mutants/verilator_quick.sh"

# Verdicts of one mutant
KILLED = "killed"
SURVIVED = "survived"
NO_VERDICT = "no verdict"
LINE_GONE = "line gone"
WAIVED = "waived"
EQUIVALENT = "equivalent"
PASSING = (KILLED, WAIVED, EQUIVALENT)

# Reasons from the test runner that end a run without a verdict
NO_VERDICT_REASONS = [r"^build ", r"^simulation timed out", r"^file list ", r"^runner error",
                      r"^command not found", r"^cannot execute"]
BARE_EXIT = r"^simulation exit code \d+, last line "
KILL_REASONS = [r"^simulation exit code", r"^log line", r"^no line 'PASS"]

# Time the test runner has to end its own runs when it is told to stop
STOP_GRACE = 10.0


@dataclasses.dataclass
class Result:
    row: dict
    verdict: str
    detail: str
    seconds: float


def parse_arguments():
    parser = argparse.ArgumentParser(
        description="Apply each mutant of the table to a copy of rtl/ and dv/ and run its test.")
    parser.add_argument("ids", nargs="*", help="run only these rows, whatever their status")
    parser.add_argument("--table", default=TABLE)
    parser.add_argument("--jobs", type=int, default=4, help="mutants in parallel")
    parser.add_argument("--build-threads", type=int, default=2,
                        help="Verilator build threads per mutant")
    parser.add_argument("--timeout", type=float, default=300.0,
                        help="limit of processor seconds for one mutant's run, which the test "
                             "runner enforces, and of wall-clock seconds for a proof")
    parser.add_argument("--build-dir", default="build/mutants")
    parser.add_argument("--verilator", default="verilator", help="Verilator command")
    parser.add_argument("--optimize", action="store_true",
                        help="compile the mutant models with the test runner's optimization")
    parser.add_argument("--simulator", action="append", default=[], metavar="LABEL=COMMAND",
                        help="run the tests in this simulator instead of Verilator, as the test "
                             "runner's option of that name")
    parser.add_argument("--fail-pattern", action="append", default=[], metavar="REGEX",
                        help="a log line matching this fails the run, as in the test runner")
    parser.add_argument("--eqy", default="eqy", help="equivalence checker for the proofs")
    parser.add_argument("--proofs", default=PROOF_DIR, help="folder of the proofs, <id>.eqy")
    return parser.parse_args()


def read_table(path):
    rows = []
    errors = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("#") or not line.strip():
                continue
            fields = line.rstrip("\n").split("\t")
            if fields[0] == "id":
                if fields != COLUMNS:
                    errors.append(f"{path}:{number}: columns are not {' '.join(COLUMNS)}")
                continue
            if len(fields) != len(COLUMNS):
                errors.append(f"{path}:{number}: {len(fields)} fields, not {len(COLUMNS)}")
                continue
            row = dict(zip(COLUMNS, fields))
            if not row["line"].isdigit():
                errors.append(f"{path}:{number}: line '{row['line']}' is not a number")
                continue
            if row["status"] not in ("pending", "active", "waived"):
                errors.append(f"{path}:{number}: unknown status '{row['status']}'")
                continue
            if row["status"] == "waived" and row["reason"] in ("", "-"):
                errors.append(f"{path}:{number}: {row['id']} is waived without a reason")
            rows.append(row)
    ids = [row["id"] for row in rows]
    for name in sorted({name for name in ids if ids.count(name) > 1}):
        errors.append(f"{path}: id {name} is used more than once")
    waived = [row["id"] for row in rows if row["status"] == "waived"]
    if len(waived) > WAIVER_LIMIT:
        errors.append(f"{path}: {len(waived)} rows are waived ({' '.join(waived)}), "
                      f"at most {WAIVER_LIMIT} may be")
    return rows, errors


def test_lines():
    # Map each listed test to its line in dv/*/tests.txt
    lines = {}
    for path in sorted(glob.glob("dv/**/tests.txt", recursive=True)):
        with open(path, encoding="utf-8") as handle:
            for line in handle:
                words = line.split("#", 1)[0].split()
                if words:
                    lines[words[0]] = words
    return lines


def copy_tree(name, build_dir):
    # Copy rtl/ and dv/ into a folder of the build directory
    work = os.path.abspath(os.path.join(build_dir, name))
    if os.path.commonpath([work, os.getcwd()]) != os.getcwd() or work == os.getcwd():
        raise ValueError(f"work folder {work} is outside the repository")
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    for folder in ("rtl", "dv"):
        shutil.copytree(folder, os.path.join(work, folder),
                        ignore=shutil.ignore_patterns("__pycache__"))
    return work


def apply(row, work):
    # Change the copy only, and only when the line still holds the old text
    path = os.path.join(work, row["file"])
    if not os.path.isfile(path):
        return f"{row['file']} is gone"
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        found = lines[index].strip() if index < len(lines) else "past the end of the file"
        moved = [str(number) for number, line in enumerate(lines, 1) if line.strip() == row["old"]]
        hint = f", and the old text is on line {' '.join(moved)}" if moved else ""
        return f"{row['file']}:{row['line']} holds '{found}'{hint}"
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))
    return None


def judge(output, test):
    # Turn the test runner's result line into a verdict
    for line in output.splitlines():
        outcome = run_tests.parse_result(line)
        if not outcome or outcome.test != test:
            continue
        if outcome.passed:
            return SURVIVED, f"the test passed in {outcome.simulator}"
        reason = outcome.reason
        if any(re.search(pattern, reason) for pattern in NO_VERDICT_REASONS):
            return NO_VERDICT, reason

        # The second simulator builds and runs in one command, so an exit without a failure
        # line may be a build error of the mutant and is not a kill
        if re.search(BARE_EXIT, reason):
            return NO_VERDICT, f"error exit without a failure line: {reason}"
        if any(re.search(pattern, reason) for pattern in KILL_REASONS):
            return KILLED, reason
        return NO_VERDICT, f"unrecognized failure: {reason}"
    tail = [line for line in output.splitlines() if line.strip()][-1:]
    return NO_VERDICT, f"no result line for {test}" + (f", last line '{tail[0]}'" if tail else "")


class Runner:
    def __init__(self, arguments, tests):
        self.arguments = arguments
        self.tests = tests
        self.lock = threading.Lock()
        self.processes = set()
        self.stopping = False

    def run(self, row):
        start = time.monotonic()
        try:
            verdict, detail = self.mutate_and_test(row)
        except (OSError, ValueError, subprocess.SubprocessError) as error:
            verdict, detail = NO_VERDICT, f"runner error: {error!r}"
        return Result(row, verdict, detail, time.monotonic() - start)

    def usable(self, test):
        words = self.tests.get(test)
        if words is None:
            return f"test {test} is not listed in a tests.txt under dv/"
        if run_tests.KNOWN_ISSUE in words[4:]:
            return f"test {test} is a known issue, so it cannot judge a mutant"
        return None

    def baseline(self, test):
        # Run the test on an unchanged copy, so that a kill means the mutant failed it
        start = time.monotonic()
        try:
            problem = self.usable(test)
            if problem:
                return test, False, problem, time.monotonic() - start
            work = copy_tree(os.path.join("baseline", test), self.arguments.build_dir)
            verdict, detail = self.run_test(work, test, f"Test {test} on unchanged sources")
        except (OSError, ValueError, subprocess.SubprocessError) as error:
            verdict, detail = NO_VERDICT, f"runner error: {error!r}"
        return test, verdict == SURVIVED, detail, time.monotonic() - start

    def mutate_and_test(self, row):
        problem = self.usable(row["test"])
        if problem:
            return NO_VERDICT, problem
        if not row["file"].startswith("rtl/"):
            return NO_VERDICT, f"{row['file']} is not under rtl/"
        work = copy_tree(row["id"], self.arguments.build_dir)
        gone = apply(row, work)
        if gone:
            return LINE_GONE, gone
        verdict, detail = self.run_test(work, row["test"],
                                        f"Mutant {row['id']}, a deliberate test bug in this copy only")
        proof = os.path.join(self.arguments.proofs, f"{row['id']}.eqy")
        if verdict == SURVIVED and os.path.isfile(proof):
            return self.prove(work, proof)
        return verdict, detail

    def prove(self, work, proof):
        # Prove the survivor equal to the unchanged RTL, gold against gate
        folder = os.path.join(work, "proof")
        shutil.rmtree(folder, ignore_errors=True)
        os.makedirs(folder)
        shutil.copytree("rtl", os.path.join(folder, "gold", "rtl"))
        shutil.copytree(os.path.join(work, "rtl"), os.path.join(folder, "gate", "rtl"))
        shutil.copy(proof, folder)
        command = [self.arguments.eqy, "-j", str(self.arguments.build_threads), "-f",
                   os.path.basename(proof), "-d", "run"]
        status, output = self.call(command, folder, self.arguments.timeout)
        log_path = os.path.join(folder, "proof.log")
        with open(log_path, "w", encoding="utf-8") as log:
            log.write(output)
        log_path = os.path.relpath(log_path)
        if status == 0 and re.search(r"DONE \(PASS, rc=0\)", output):
            return EQUIVALENT, f"the test passed, and {proof} proves the mutant equivalent"
        return SURVIVED, f"the test passed, and {proof} did not pass (exit {status}), see {log_path}"

    def call(self, command, folder, timeout):
        # Run one command in its own process group, ended at the time-out. The group stays in
        # the runner's session, as the test runner's do, because a kernel that groups the
        # scheduling of each session would give every mutant an equal share of the CPU. Nothing
        # starts once the runner is stopping, so that no run outlives it.
        with self.lock:
            if self.stopping:
                return "not run", "the mutant runner was interrupted\n"
            try:
                process = subprocess.Popen(command, cwd=folder, stdout=subprocess.PIPE,
                                           stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                           text=True, process_group=0)
            except OSError as error:
                return "not run", f"cannot run {command[0]}: {error}\n"
            self.processes.add(process)
        try:
            output, _ = process.communicate(timeout=timeout)
        except subprocess.TimeoutExpired:
            output = self.stop(process)
            output += f"\nkilled after {timeout:.0f} s\n"
            return "timeout", output
        finally:
            with self.lock:
                self.processes.discard(process)
        return process.returncode, output

    def run_test(self, work, test, title):
        # Run one test alone from a list file in the copy
        with open(os.path.join(work, LIST_NAME), "w", encoding="utf-8") as handle:
            handle.write(f"# {title}\n")
            handle.write(" ".join(self.tests[test][:4]) + "\n")
        verilator = self.arguments.verilator
        if not self.arguments.optimize:
            verilator = os.path.abspath(QUICK_VERILATOR)
        command = [sys.executable, "dv/run_tests.py", "--list", LIST_NAME, "--jobs", "1",
                   "--timeout", str(self.arguments.timeout), "--build-dir", "build",
                   "--verilator", verilator,
                   "--verilator-jobs", str(self.arguments.build_threads), test]

        # Run in the given simulator alone, which builds in seconds where Verilator takes minutes
        if self.arguments.simulator:
            command.append("--no-verilator")
            for entry in self.arguments.simulator:
                command += ["--simulator", entry]
            for pattern in self.arguments.fail_pattern:
                command += ["--fail-pattern", pattern]
        _, output = self.call(command, work,
                              (run_tests.WALL_FACTOR + 1) * self.arguments.timeout + 60)
        with open(os.path.join(work, "run.log"), "w", encoding="utf-8") as log:
            log.write(output)
        verdict, detail = judge(output, test)
        folder = os.path.relpath(work)
        return verdict, detail.replace(" see build/", f" see {folder}/build/")

    def stop(self, process):
        # Terminate the group first, because the test runner then ends the simulator and build
        # groups of its own, which a kill of its group would leave running
        signal_group(process, signal.SIGTERM)
        try:
            output, _ = process.communicate(timeout=STOP_GRACE)
        except subprocess.TimeoutExpired:
            signal_group(process, signal.SIGKILL)
            output, _ = process.communicate()
        return output or ""

    def stop_all(self):
        with self.lock:
            self.stopping = True
            processes = list(self.processes)
        for process in processes:
            signal_group(process, signal.SIGTERM)
        end = time.monotonic() + STOP_GRACE
        while time.monotonic() < end and any(process.poll() is None for process in processes):
            time.sleep(0.2)
        for process in processes:
            if process.poll() is None:
                signal_group(process, signal.SIGKILL)


def signal_group(process, number):
    try:
        os.killpg(process.pid, number)
    except ProcessLookupError:
        pass


def main():
    arguments = parse_arguments()
    if not os.path.isfile(arguments.table):
        print(f"mutant table {arguments.table} not found", flush=True)
        return 1
    rows, errors = read_table(arguments.table)
    for error in errors:
        print(error, flush=True)

    # Pick the active rows, or the rows named on the command line
    by_id = {row["id"]: row for row in rows}
    unknown = [name for name in arguments.ids if name not in by_id]
    for name in unknown:
        errors.append(f"no row {name} in {arguments.table}")
        print(errors[-1], flush=True)
    if arguments.ids:
        chosen = [by_id[name] for name in arguments.ids if name in by_id]
    else:
        chosen = [row for row in rows if row["status"] in ("active", "waived")]
    waived = [row for row in chosen if row["status"] == "waived"]
    runs = [row for row in chosen if row["status"] != "waived"]
    pending = sum(1 for row in rows if row["status"] == "pending")
    if not chosen and not errors:
        print(f"no active rows in {arguments.table}", flush=True)
        return 1
    print(f"running {len(runs)} mutants, {arguments.jobs} at a time, {len(waived)} waived, "
          f"{pending} pending rows not run", flush=True)
    for row in waived:
        print(f"waived {row['id']} {row['unit']}: {row['reason']}", flush=True)

    # Run each test once unchanged, then the mutants
    os.environ["PB_MUTANT_VERILATOR"] = arguments.verilator
    tests = test_lines()
    runner = Runner(arguments, tests)

    # Stop on a termination signal as on an interrupt, ending every test runner first
    def terminate(number, frame):
        raise KeyboardInterrupt

    signal.signal(signal.SIGTERM, terminate)
    names = sorted({row["test"] for row in runs})

    # Start the longest tests first, by their CPU time in make test, so that the last to end
    # are short ones
    label = arguments.simulator[0].partition("=")[0] if arguments.simulator else "verilator"
    times = run_tests.read_times(run_tests.TIMES_FILE)

    def expected(test):
        return times.get(("run", test, label), 0.0)

    names.sort(key=lambda name: -expected(name))
    runs.sort(key=lambda row: -expected(row["test"]))
    results = [Result(row, WAIVED, row["reason"], 0.0) for row in waived]
    baselines = {}
    total = len(names) + len(runs)
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, arguments.jobs)) as pool:
        futures = [pool.submit(runner.baseline, name) for name in names]
        futures += [pool.submit(runner.run, row) for row in runs]
        try:
            for done, future in enumerate(concurrent.futures.as_completed(futures), 1):
                outcome = future.result()
                if isinstance(outcome, Result):
                    results.append(outcome)
                    row = outcome.row
                    print(f"[{done}/{total}] {row['id']} {row['unit']} {row['file']}:{row['line']} "
                          f"{outcome.verdict} ({outcome.seconds:.1f} s): {outcome.detail}",
                          flush=True)
                else:
                    name, passed, detail, seconds = outcome
                    baselines[name] = (passed, detail)
                    verdict = "passes" if passed else f"FAILS: {detail}"
                    print(f"[{done}/{total}] {name} unchanged {verdict} ({seconds:.1f} s)",
                          flush=True)
        except KeyboardInterrupt:
            runner.stop_all()
            for future in futures:
                future.cancel()
            print("interrupted", flush=True)
            return 130

    # A kill counts only where the test passes without the mutant
    for result in results:
        passed, detail = baselines.get(result.row["test"], (True, ""))
        if result.verdict == KILLED and not passed:
            result.verdict = NO_VERDICT
            result.detail = f"{result.row['test']} fails without the mutant too: {detail}"

    # Sum up, with killed, proved and waived rows as passes
    order = {row["id"]: index for index, row in enumerate(rows)}
    results.sort(key=lambda result: order[result.row["id"]])
    passed = sum(1 for result in results if result.verdict in PASSING)
    failed = [result for result in results if result.verdict not in PASSING]
    for result in failed:
        row = result.row
        print(f"failed: {row['id']} {row['unit']} {row['file']}:{row['line']} "
              f"'{row['old']}' -> '{row['new']}' ({row['test']}): {result.verdict}, "
              f"{result.detail}", flush=True)
    for error in errors:
        print(f"failed: {error}", flush=True)
    print(f"{passed} passed, {len(failed) + len(errors)} failed", flush=True)
    return 1 if failed or errors else 0


if __name__ == "__main__":
    sys.exit(main())
