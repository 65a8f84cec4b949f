#!/usr/bin/env python3
"""Layout sign-off summary"""

import argparse
import re
import sys
from pathlib import Path

SLACK_LINE = re.compile(
    r"(?P<corner>\S+) (?P<check>setup|hold) worst (?P<worst>-?[\d.]+) total (?P<total>-?[\d.]+)$")
AREA_LINES = {
    "cells": re.compile(r"cells (?P<cells>\d+) area (?P<cell_area>[\d.]+)$"),
    "macros": re.compile(r"macros (?P<macros>\d+) placed (?P<macros_placed>\d+) area (?P<macro_area>[\d.]+)$"),
    "core": re.compile(r"core area (?P<core_area>[\d.]+) utilization (?P<utilization>[\d.]+)$"),
}
ROUTING_LINE = re.compile(r"nets (?P<nets>\d+) unrouted (?P<unrouted>\d+)$")
LATENCY_LINE = re.compile(r"(?P<corner>\S+) latency early (?P<early>-?[\d.]+) late (?P<late>-?[\d.]+)$")
SECTIONS = ("slack", "area", "routing")
OPTIONAL_SECTIONS = ("clock",)


class ReportError(Exception):
    pass


def read_signoff(path, corners):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    figures = {}
    slack = {}
    section = None
    seen = set()
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line:
            continue
        where = f"{path.name}:{number}"
        if line.startswith("# "):
            section = line[2:]
            if section not in SECTIONS + OPTIONAL_SECTIONS:
                raise ReportError(f"{where}: unknown section '{section}'")
            seen.add(section)
            continue
        if section == "slack":
            match = SLACK_LINE.match(line)
            if match:
                slack[(match["corner"], match["check"])] = (float(match["worst"]), float(match["total"]))
                continue
        elif section == "area":
            match = next((m for m in (p.match(line) for p in AREA_LINES.values()) if m), None)
            if match:
                figures.update({key: float(value) for key, value in match.groupdict().items()})
                continue
        elif section == "routing":
            match = ROUTING_LINE.match(line)
            if match:
                figures.update({key: int(value) for key, value in match.groupdict().items()})
                continue
        elif section == "clock":
            match = LATENCY_LINE.match(line)
            if match:
                figures.setdefault("latency", {})[match["corner"]] = (float(match["early"]), float(match["late"]))
                continue
        raise ReportError(f"{where}: line not understood: {line}")

    # Check that every section and figure is there
    for name in SECTIONS:
        if name not in seen:
            raise ReportError(f"{path.name}: section '{name}' is missing")
    for corner in corners:
        for check in ("setup", "hold"):
            if (corner, check) not in slack:
                raise ReportError(f"{path.name}: no {check} slack for corner {corner}")
    for key in ("cells", "cell_area", "macros", "macros_placed", "macro_area", "core_area",
                "utilization", "nets", "unrouted"):
        if key not in figures:
            raise ReportError(f"{path.name}: figure '{key}' is missing")
    return slack, figures


def count_drc(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    violations = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip():
            continue
        if line.startswith("violation type:"):
            violations += 1
        elif not line[0].isspace():
            raise ReportError(f"{path.name}:{number}: line not understood: {line}")
    return violations


def judge(slack, figures, drc):
    """Every sign-off figure that misses its target"""
    failures = []
    for (corner, check), (worst, total) in sorted(slack.items()):
        if worst < 0 or total < 0:
            failures.append(f"{check} slack at {corner} is {worst:.1f} ps (total {total:.1f} ps)")
    if figures["unrouted"]:
        failures.append(f"{figures['unrouted']} nets are not routed")
    if drc:
        failures.append(f"{drc} router DRC violations")
    if figures["macros_placed"] != figures["macros"]:
        failures.append(f"{figures['macros_placed']:.0f} of {figures['macros']:.0f} macros placed")
    return failures


def print_unit(unit, slack, figures, drc, corners):
    print(f"{unit}")
    print(f"  {'corner':<8}{'setup WNS':>12}{'setup TNS':>12}{'hold WNS':>12}{'hold TNS':>12}   (ps)")
    for corner in corners:
        setup = slack[(corner, "setup")]
        hold = slack[(corner, "hold")]
        print(f"  {corner:<8}{setup[0]:>12.1f}{setup[1]:>12.1f}{hold[0]:>12.1f}{hold[1]:>12.1f}")
    print(f"  standard cells     {figures['cells']:.0f}, {figures['cell_area']:.1f} um2")
    print(f"  macros             {figures['macros']:.0f}, {figures['macros_placed']:.0f} placed, "
          f"{figures['macro_area']:.1f} um2")
    print(f"  core               {figures['core_area']:.1f} um2, utilization {figures['utilization']:.2f} %")
    print(f"  signal nets        {figures['nets']}, {figures['unrouted']} unrouted")
    print(f"  router DRC         {drc} violations")
    for corner, (early, late) in sorted(figures.get("latency", {}).items()):
        print(f"  clock tree {corner:<8}{early:.1f} to {late:.1f} ps")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("units", nargs="+", metavar="UNIT=FOLDER", help="unit and report folder of its layout")
    parser.add_argument("--corners", nargs="+", required=True, help="corners that must be reported")
    args = parser.parse_args()

    # Read and judge each unit
    failed = []
    for entry in args.units:
        unit, separator, folder = entry.partition("=")
        if not separator or not unit or not folder:
            print(f"pnr report: '{entry}' is not UNIT=FOLDER")
            return 2
        reports = Path(folder)
        try:
            slack, figures = read_signoff(reports / "6_signoff.rpt", args.corners)
            drc = count_drc(reports / "5_route_drc.rpt")
        except ReportError as error:
            print(f"{unit}\n  pnr report: FAILED, {error}")
            failed.append(unit)
            continue
        print_unit(unit, slack, figures, drc, args.corners)
        failures = judge(slack, figures, drc)
        for failure in failures:
            print(f"  pnr report: FAILED, {failure}")
        if failures:
            failed.append(unit)

    # Sum up
    if failed:
        print(f"pnr report: {len(failed)} of {len(args.units)} units FAILED: {' '.join(failed)}")
        return 1
    print(f"pnr report: every sign-off figure met in {len(args.units)} of {len(args.units)} units")
    return 0


if __name__ == "__main__":
    sys.exit(main())
