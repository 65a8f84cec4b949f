#!/usr/bin/env python3
# Formal proof runner

import argparse
import concurrent.futures
import glob
import os
import re
import signal
import subprocess
import sys
import threading
import time

KNOWN_ISSUE = re.compile(r"^#\s*known-issue:\s*(.+)$", re.MULTILINE)
PRINT_LOCK = threading.Lock()


def parse_arguments():
    parser = argparse.ArgumentParser(description="Run every SymbiYosys proof in dv/formal.")
    parser.add_argument("proofs", nargs="*", help="run only these proofs (file names without .sby)")
    parser.add_argument("--build-dir", default="build/formal")
    parser.add_argument("--jobs", type=int, default=2, help="proofs at a time")
    parser.add_argument("--timeout", type=float, default=600.0,
                        help="wall-clock limit in seconds for one proof")
    parser.add_argument("--sby", default="sby", help="SymbiYosys command")
    return parser.parse_args()


def read_setup(path):
    # Mode, depth and engine of one proof, and its known-issue note if it has one
    with open(path, encoding="utf-8") as handle:
        text = handle.read()
    section = None
    options = {}
    engines = []
    for line in text.splitlines():
        stripped = line.strip()
        if not stripped or stripped.startswith("#"):
            continue
        if stripped.startswith("[") and stripped.endswith("]"):
            section = stripped[1:-1]
            continue
        if section == "options":
            words = stripped.split()
            options[words[0]] = words[1] if len(words) > 1 else ""
        elif section == "engines":
            engines.append(stripped)
    known = KNOWN_ISSUE.search(text)
    return options, engines, known.group(1).strip() if known else None


def describe(options, engines):
    mode = options.get("mode", "?")
    engine = ", ".join(engines) if engines else "no engine"
    if mode == "prove":
        return f"{engine}, unbounded"
    if mode == "bmc":
        return f"{engine}, bounded to depth {options.get('depth', '20')}"
    return f"{engine}, mode {mode}"


def run_proof(path, arguments):
    name = os.path.splitext(os.path.basename(path))[0]
    options, engines, known = read_setup(path)
    # Print whole lines, as the proofs start from several threads
    with PRINT_LOCK:
        print(f"formal: {name} started ({describe(options, engines)})", flush=True)
    work = os.path.join(arguments.build_dir, name)
    log_path = os.path.join(arguments.build_dir, f"{name}.log")
    start = time.monotonic()
    status = "ERROR"
    try:
        # Run each proof in a process group of its own, so that a time-out also ends its
        # solvers. The group stays in the runner's session, as the test runner's do.
        with open(log_path, "w", encoding="utf-8") as log:
            process = subprocess.Popen([arguments.sby, "-f", "-d", work, path], stdout=log,
                                       stderr=subprocess.STDOUT, process_group=0)
            try:
                process.wait(timeout=arguments.timeout)
            except subprocess.TimeoutExpired:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
                raise
            result = process
        with open(log_path, encoding="utf-8", errors="replace") as log:
            done = re.findall(r"DONE \((\w+), rc=(\d+)\)", log.read())
        if done:
            status = done[-1][0]
        elif result.returncode != 0:
            status = f"ERROR (sby exit {result.returncode})"
    except subprocess.TimeoutExpired:
        status = f"TIMEOUT after {arguments.timeout:.0f} s"
    except OSError as error:
        status = f"ERROR ({error})"
    seconds = time.monotonic() - start
    return name, status, describe(options, engines), known, seconds, log_path


def main():
    arguments = parse_arguments()
    root = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
    os.chdir(root)
    os.makedirs(arguments.build_dir, exist_ok=True)

    # Find the proofs, and fail when there are none to run
    paths = sorted(glob.glob("dv/formal/*.sby"))
    if arguments.proofs:
        wanted = set(arguments.proofs)
        paths = [path for path in paths if os.path.splitext(os.path.basename(path))[0] in wanted]
        missing = wanted - {os.path.splitext(os.path.basename(path))[0] for path in paths}
        if missing:
            print(f"formal: no proof named {' '.join(sorted(missing))}")
            return 1
    if not paths:
        print("formal: no .sby file in dv/formal, so nothing was proved")
        return 1

    # Run the proofs and print one line each as it ends
    print(f"formal: {len(paths)} proofs, {arguments.jobs} at a time", flush=True)
    passed = failed = known_failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        futures = [pool.submit(run_proof, path, arguments) for path in paths]
        for future in concurrent.futures.as_completed(futures):
            name, status, setup, known, seconds, log_path = future.result()
            if status == "PASS" and known is None:
                passed += 1
                verdict = "PASS"
            elif known is not None and status != "PASS":
                known_failed += 1
                verdict = f"KNOWN ISSUE ({status}: {known})"
            elif known is not None:
                failed += 1
                verdict = f"FAIL (passes but is listed as a known issue: {known})"
            else:
                failed += 1
                verdict = f"FAIL ({status}, see {log_path})"
            with PRINT_LOCK:
                print(f"formal: {name}: {verdict} [{setup}, {seconds:.0f} s]", flush=True)

    print(f"{passed} passed, {failed} failed, {known_failed} known issues")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
