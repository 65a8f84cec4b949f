#!/usr/bin/env python3
"""One module of a hierarchical netlist with the modules below it, some of them left as boxes"""

import argparse
import re
import sys
from pathlib import Path

IDENTIFIER = r"(?:\\\S+|[A-Za-z_][\w$]*)"
MODULE_LINE = re.compile(rf"^\s*module\s+(?P<name>{IDENTIFIER})")
INSTANCE_LINE = re.compile(rf"^(?P<indent>\s*)(?P<master>{IDENTIFIER})(?P<rest>\s+(?:#\s*\(.*?\)\s*)?{IDENTIFIER}\s*\()")


def plain(name):
    return name[1:] if name.startswith("\\") else name


def read_modules(path):
    """Text lines of each module, in the order of the file"""
    modules = {}
    current = None
    with open(path) as netlist:
        for line in netlist:
            if current is None:
                match = MODULE_LINE.match(line)
                if match:
                    current = plain(match["name"])
                    if current in modules:
                        raise ValueError(f"module {current} is defined twice")
                    modules[current] = [line]
                continue
            modules[current].append(line)
            if line.lstrip().startswith("endmodule"):
                current = None
    return modules


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", type=Path)
    parser.add_argument("output", type=Path, nargs="?", help="netlist to write, or none to list the top's blocks")
    parser.add_argument("--top", required=True, help="module to write with the modules below it")
    parser.add_argument("--box", action="append", default=[], metavar="MODULE=BOX",
                        help="leave MODULE out and name its instances BOX, a module the reader gets elsewhere")
    args = parser.parse_args()

    boxes = {}
    for item in args.box:
        module, _, box = item.partition("=")
        boxes[module] = box or module
    modules = read_modules(args.netlist)
    if args.top not in modules:
        print(f"split_netlist: module {args.top} is not in {args.netlist}")
        return 1
    missing = sorted(set(boxes) - set(modules))
    if missing:
        print(f"split_netlist: {', '.join(missing)} not in {args.netlist}")
        return 1

    # List the instances of the top that are modules of the netlist
    if args.output is None:
        for line in modules[args.top]:
            match = INSTANCE_LINE.match(line)
            if match and plain(match["master"]) in modules:
                name = re.match(rf"\s*({IDENTIFIER})", match["rest"])[1]
                print(plain(name), plain(match["master"]))
        return 0

    # Walk down from the top, renaming the boxed instances
    written = []
    boxed = 0
    pending = [args.top]
    seen = {args.top}
    while pending:
        name = pending.pop()
        lines = []
        for line in modules[name]:
            match = INSTANCE_LINE.match(line)
            if match:
                master = plain(match["master"])
                if master in boxes:
                    line = match["indent"] + boxes[master] + match["rest"] + line[match.end():]
                    boxed += 1
                elif master in modules and master not in seen:
                    seen.add(master)
                    pending.append(master)
            lines.append(line)
        written.append(lines)
    with open(args.output, "w") as output:
        for lines in reversed(written):
            output.writelines(lines)
    print(f"split_netlist: {args.top} with {len(written)} modules in {args.output}, {boxed} instances boxed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
