#!/usr/bin/env python3
# Coverage report

import argparse
import collections
import dataclasses
import glob
import os
import re
import subprocess
import sys

RTL_DIR = "rtl/"
COVER_GLOB = "dv/coverage/*_cover.sv"

# Points that are arms of a decision, whichever type Verilator files them under
BRANCH_ARMS = {"if", "elsif", "else", "case", "cond_then", "cond_else"}

POINT_LINE = re.compile(r"^C '(.*)' (\d+)\s*$")
COVER_DECLARATION = re.compile(r"^\s*(\w+)\s*:\s*cover\s+property\b", re.MULTILINE)
MODULE_DECLARATION = re.compile(r"^\s*module\s+(\w+)", re.MULTILINE)


@dataclasses.dataclass
class Exclusion:
    kind: str
    target: str
    first: int
    last: int
    reason: str
    origin: str
    used: bool = False


def parse_arguments():
    parser = argparse.ArgumentParser(description="Merge Verilator coverage and check it against the goal.")
    parser.add_argument("--runs", required=True,
                        help="file listing '<test> <coverage file>' for every run of the coverage set")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--out", required=True, help="folder for the merged data and annotated sources")
    parser.add_argument("--goal", type=float, default=90.0, help="line and branch goal in percent")
    parser.add_argument("--lowest", type=int, default=8, help="files to name at the bottom of the table")
    parser.add_argument("--verilator-coverage", default="verilator_coverage")
    return parser.parse_args()


def read_exclusions(path, problems):
    exclusions = []
    if not os.path.isfile(path):
        problems.append(f"exclusion file {path} is missing")
        return exclusions
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            origin = f"{path}:{number}"
            text = line.split("#", 1)[0].strip()
            if not text:
                continue
            words = text.split(None, 3)

            # Take lines FILE FIRST[-LAST] REASON, or cover NAME REASON
            if words[0] == "lines" and len(words) == 4:
                match = re.fullmatch(r"(\d+)(?:-(\d+))?", words[2])
                if not match:
                    problems.append(f"{origin}: line range '{words[2]}' is not FIRST or FIRST-LAST")
                    continue
                first = int(match.group(1))
                last = int(match.group(2) or first)
                exclusions.append(Exclusion("lines", words[1], first, last, words[3], origin))
            elif words[0] == "cover" and len(words) >= 3:
                reason = text.split(None, 2)[2]
                exclusions.append(Exclusion("cover", words[1], 0, 0, reason, origin))
            else:
                problems.append(f"{origin}: cannot parse '{text}' (every line needs a reason)")
    return exclusions


def synthesis_off_lines(path):
    # Lines inside `ifndef SYNTHESIS, which hold the assertions and their helpers
    lines = set()
    stack = []
    try:
        with open(path, encoding="utf-8", errors="replace") as handle:
            for number, text in enumerate(handle, 1):
                word = text.strip().split()
                directive = word[0] if word else ""
                if directive in ("`ifndef", "`ifdef"):
                    stack.append(directive == "`ifndef" and len(word) > 1 and word[1] == "SYNTHESIS")
                elif directive == "`else" and stack:
                    stack[-1] = False
                elif directive == "`endif" and stack:
                    stack.pop()
                if any(stack):
                    lines.add(number)
    except OSError:
        pass
    return lines


def parse_keys(text):
    fields = {}
    for part in text.split("\x01")[1:]:
        key, _, value = part.partition("\x02")
        fields[key] = value
    return fields


def read_points(runs, problems):
    points = collections.Counter()
    details = {}
    for test, path in runs:
        if not os.path.isfile(path):
            problems.append(f"{test}: coverage file {path} is missing")
            continue
        with open(path, encoding="utf-8", errors="replace") as handle:
            for number, line in enumerate(handle, 1):
                if line.startswith("#") or not line.strip():
                    continue
                match = POINT_LINE.match(line)
                if not match:
                    problems.append(f"{path}:{number}: cannot parse coverage line")
                    continue
                fields = parse_keys(match.group(1))

                # Merge the instances and parameter sets of one source point, and name a
                # cover point by its bind module
                kind = fields.get("t", "")
                module = ""
                if kind == "user":
                    module = fields.get("page", "").split("/", 1)[-1].split("__", 1)[0]
                key = (fields.get("f", ""), int(fields.get("l", "0")), fields.get("n", ""),
                       kind, fields.get("o", ""), module)
                points[key] += int(match.group(2))
                details.setdefault(key, match.group(1))
    return points, details


def span_lines(text):
    # Source lines of a point's statements, given as ranges such as 12-14,17
    numbers = set()
    for part in filter(None, text.split(",")):
        first, _, last = part.partition("-")
        if first.isdigit() and (not last or last.isdigit()):
            numbers.update(range(int(first), int(last or first) + 1))
    return numbers


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def shown(hit, total):
    return f"{hit:6}/{total:<5} {percent(hit, total):5.1f}%" if total else f"{'-':>6} {'':5} {'':6}"


def main():
    arguments = parse_arguments()
    problems = []
    os.makedirs(arguments.out, exist_ok=True)

    # Read the runs and their data
    runs = []
    if not os.path.isfile(arguments.runs):
        problems.append(f"run list {arguments.runs} is missing")
    else:
        with open(arguments.runs, encoding="utf-8") as handle:
            for line in handle:
                words = line.split()
                if len(words) == 2:
                    runs.append((words[0], words[1]))
                elif words:
                    problems.append(f"{arguments.runs}: cannot parse '{line.strip()}'")
    print(f"coverage: merging {len(runs)} runs", flush=True)
    exclusions = read_exclusions(arguments.exclusions, problems)
    points, details = read_points(runs, problems)

    # Sort the points of the RTL into branch arms and the source lines they run, dropping
    # assertion code and exclusions. A line counts as run when any point that holds it ran.
    off_lines = {}
    line_runs = collections.defaultdict(dict)
    branch_table = collections.defaultdict(lambda: [0, 0])
    kept = []
    dropped = 0
    for key, count in points.items():
        path, line, _, kind, name, _ = key
        if not path.startswith(RTL_DIR) or kind not in ("line", "branch"):
            continue
        if path not in off_lines:
            off_lines[path] = synthesis_off_lines(path)
        if line in off_lines[path]:
            dropped += 1
            continue
        excluded = False
        for exclusion in exclusions:
            if exclusion.kind == "lines" and exclusion.target == path and exclusion.first <= line <= exclusion.last:
                exclusion.used = True
                excluded = True
        if excluded:
            continue
        kept.append(key)
        for number in span_lines(parse_keys(details[key]).get("S", "")):
            if number not in off_lines[path]:
                line_runs[path][number] = line_runs[path].get(number, False) or count > 0
        if kind == "branch" or name in BRANCH_ARMS:
            branch_table[path][0] += count > 0
            branch_table[path][1] += 1
    print(f"coverage: {dropped} points inside `ifndef SYNTHESIS blocks left out", flush=True)
    line_table = {path: [sum(runs.values()), len(runs)] for path, runs in line_runs.items()}
    line_table = collections.defaultdict(lambda: [0, 0], line_table)

    # Check that every section has data
    if not line_table:
        problems.append("no line coverage points of rtl/ in the data")
    if not branch_table:
        problems.append("no branch coverage points of rtl/ in the data")

    # Print the table of every RTL file, lowest line coverage last
    files = sorted(set(line_table) | set(branch_table))
    rows = []
    for path in files:
        line_hit, line_total = line_table[path]
        branch_hit, branch_total = branch_table[path]
        rows.append((path, line_hit, line_total, branch_hit, branch_total))
    rows.sort(key=lambda row: (-percent(row[1], row[2]), row[0]))
    print(f"\n{'file':44} {'line':>18} {'branch':>18}")
    for path, line_hit, line_total, branch_hit, branch_total in rows:
        print(f"{path:44} {shown(line_hit, line_total)} {shown(branch_hit, branch_total)}")
    line_hit = sum(row[1] for row in rows)
    line_total = sum(row[2] for row in rows)
    branch_hit = sum(row[3] for row in rows)
    branch_total = sum(row[4] for row in rows)
    line_percent = percent(line_hit, line_total)
    branch_percent = percent(branch_hit, branch_total)
    print(f"{'total':44} {line_hit:6}/{line_total:<5} {line_percent:5.1f}% "
          f"{branch_hit:6}/{branch_total:<5} {branch_percent:5.1f}%")

    # Name the files furthest from the goal, leaving out a kind of point that a file lacks
    def worst(row):
        return min(percent(row[1], row[2]) if row[2] else 100.0, percent(row[3], row[4]) if row[4] else 100.0)

    lowest = sorted(rows, key=worst)
    print(f"\ncoverage: lowest files against the {arguments.goal:.0f} % goal")
    for path, hit, total, bhit, btotal in lowest[:arguments.lowest]:
        line_text = f"{percent(hit, total):.1f} %" if total else "no points"
        branch_text = f"{percent(bhit, btotal):.1f} %" if btotal else "no points"
        print(f"  {path}: line {line_text}, branch {branch_text}")

    # Count each cover point over every bench that binds it
    declared = {}
    for path in sorted(glob.glob(COVER_GLOB)):
        with open(path, encoding="utf-8") as handle:
            text = handle.read()
        module = MODULE_DECLARATION.search(text)
        for match in COVER_DECLARATION.finditer(text):
            declared[f"{module.group(1) if module else '?'}.{match.group(1)}"] = path
    counts = collections.Counter()
    for key, count in points.items():
        if key[3] == "user":
            counts[f"{key[5]}.{key[4]}"] += count
    if not declared:
        problems.append(f"no cover point declared in {COVER_GLOB}")
    if declared and not counts:
        problems.append("no cover point in the data")
    print(f"\n{'cover point':64} {'count':>10}")
    missed = []
    waived = []
    for name in sorted(declared):
        waiver = next((exclusion for exclusion in exclusions
                       if exclusion.kind == "cover" and exclusion.target == name), None)
        count = str(counts[name]) if name in counts else "not built"
        if waiver:
            waiver.used = True
        if counts.get(name, 0) == 0:
            (waived if waiver else missed).append(name)
            count += " (known gap)" if waiver else " MISSED"
        print(f"{name:64} {count:>10}")
    hit_points = sum(1 for name in declared if counts.get(name, 0) > 0)
    print(f"coverage: {hit_points} of {len(declared)} cover points hit, {len(waived)} known gaps, "
          f"{len(missed)} missed")

    for exclusion in exclusions:
        if not exclusion.used:
            print(f"coverage: note: exclusion at {exclusion.origin} matched nothing")

    # Write the kept points and annotate the RTL with them
    merged = os.path.join(arguments.out, "rtl.dat")
    with open(merged, "w", encoding="utf-8") as handle:
        handle.write("# SystemC::Coverage-3\n")
        for key in sorted(kept):
            handle.write(f"C '{details[key]}' {points[key]}\n")
    annotated = os.path.join(arguments.out, "annotated")
    result = subprocess.run([arguments.verilator_coverage, "--annotate", annotated, "--annotate-min", "1", merged],
                            capture_output=True, text=True, check=False)
    if result.returncode != 0:
        problems.append(f"{arguments.verilator_coverage} --annotate exited {result.returncode}: "
                        f"{result.stderr.strip()[:200]}")
    else:
        print(f"coverage: annotated RTL in {annotated} (lines marked %000000 were never run)")

    # Judge
    failed = list(problems)
    if line_percent < arguments.goal:
        failed.append(f"line coverage {line_percent:.1f} % is under the {arguments.goal:.0f} % goal")
    if branch_percent < arguments.goal:
        failed.append(f"branch coverage {branch_percent:.1f} % is under the {arguments.goal:.0f} % goal")
    for name in missed:
        where = "was never hit" if name in counts else "is bound in no instrumented bench"
        failed.append(f"cover point {name} {where}")
    summary = (f"line {line_percent:.1f} %, branch {branch_percent:.1f} %, "
               f"cover points {hit_points}/{len(declared)}")
    with open(os.path.join(arguments.out, "summary.txt"), "w", encoding="utf-8") as handle:
        handle.write(f"line_percent {line_percent:.2f}\nbranch_percent {branch_percent:.2f}\n"
                     f"cover_hit {hit_points}\ncover_declared {len(declared)}\n")
    if failed:
        print()
        for reason in failed:
            print(f"coverage FAILED: {reason}")
        print(f"coverage: FAIL ({summary})", flush=True)
        return 1
    print(f"coverage: pass ({summary})", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
