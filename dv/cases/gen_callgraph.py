#!/usr/bin/env python3
# Call-graph fetch trace generator

import argparse
import random
import sys

L1I_SETS = 512
CALL_DEPTH_MAX = 4


def parse_arguments():
    parser = argparse.ArgumentParser(
        description="Write a fetch-line trace of a program made of functions with calls and hammocks.")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--functions", type=int, default=24, help="functions in the call graph")
    parser.add_argument("--lines-max", type=int, default=10, help="longest function body in lines")
    parser.add_argument("--roots", type=int, default=6, help="calls made by one pass of the main loop")
    parser.add_argument("--accesses", type=int, default=3000, help="line fetches in the trace")
    parser.add_argument("--base", type=lambda text: int(text, 0), default=0x100000,
                        help="line address of the first function")
    parser.add_argument("--output", required=True)
    workload = parser.add_argument_group("server workload", "a packed code image with transactions and traps")
    workload.add_argument("--workload", action="store_true",
                          help="write a server-like trace instead of the main loop over roots")
    workload.add_argument("--core", type=int, default=0, help="core whose transaction mix is drawn")
    workload.add_argument("--transactions", type=int, default=12, help="transaction types")
    workload.add_argument("--call-rate", type=float, default=0.15,
                          help="chance that a line holds a call")
    workload.add_argument("--trap-rate", type=float, default=0.002,
                          help="chance of a trap at each line fetch")
    workload.add_argument("--detour-rate", type=float, default=0.03,
                          help="chance that a call site takes its other callee")
    return parser.parse_args()


class CallGraph:
    def __init__(self, rng, functions, lines_max, base):
        # Place the functions one L1-I way apart, so that they miss against each other
        self.rng = rng
        self.base = [base + f * L1I_SETS + rng.randint(0, 3) for f in range(functions)]
        self.length = [rng.randint(2, lines_max) for _ in range(functions)]
        self.callee = []
        self.hammock = []
        for f in range(functions):
            calls = []
            skips = []
            for line in range(self.length[f]):
                # Calls go to later functions only, so the graph has no cycle
                if f + 1 < functions and rng.randint(0, 3) == 0:
                    calls.append(rng.randint(f + 1, functions - 1))
                else:
                    calls.append(-1)
                skips.append(line + 2 < self.length[f] and rng.randint(0, 3) == 0)
            self.callee.append(calls)
            self.hammock.append(skips)

    def walk(self, f, depth, trace, limit):
        # Take each hammock branch at random, so that the path varies a little per call
        line = 0
        while line < self.length[f] and len(trace) < limit:
            trace.append(self.base[f] + line)
            if self.callee[f][line] >= 0 and depth < CALL_DEPTH_MAX:
                self.walk(self.callee[f][line], depth + 1, trace, limit)
            if self.hammock[f][line] and self.rng.randint(0, 1):
                line += 1
            line += 1

    def program(self, roots, accesses):
        # A main loop calls the same roots in the same order, so the miss streams recur
        order = [self.rng.randint(0, len(self.base) - 1) for _ in range(roots)]
        trace = []
        while len(trace) < accesses:
            for root in order:
                self.walk(root, 0, trace, accesses)
        return trace, order


class Workload:
    """A packed code image run as a server: transactions over a call graph, traps between them."""

    TRAP_HANDLERS = 12
    TRAP_BASE_OFFSET = 0x40000

    def __init__(self, rng, functions, lines_max, base, transactions, call_rate):
        # Pack the functions one after another, each starting on a new line
        self.rng = rng
        self.length = [rng.randint(2, lines_max) for _ in range(functions)]
        self.base = []
        addr = base
        for f in range(functions):
            self.base.append(addr)
            addr += self.length[f] + rng.randint(0, 1)

        # Each call site has a usual callee and another one, each hammock a bias
        self.callee = []
        self.other = []
        self.bias = []
        for f in range(functions):
            calls = []
            others = []
            biases = []
            for line in range(self.length[f]):
                later = f + 1 < functions and rng.random() < call_rate
                calls.append(rng.randint(f + 1, min(functions - 1, f + 60)) if later else -1)
                others.append(rng.randint(f + 1, functions - 1) if later else -1)
                skip = line + 2 < self.length[f] and rng.randint(0, 3) == 0
                biases.append(rng.choice([0.01, 0.02, 0.98, 0.99, 0.1, 0.9]) if skip else None)
            self.callee.append(calls)
            self.other.append(others)
            self.bias.append(biases)

        # A transaction is a chain of phases, each a call tree of the image
        self.phases = [[rng.randrange(functions) for _ in range(rng.randint(6, 12))]
                       for _ in range(transactions)]

        # Trap handlers sit in their own region, as kernel code does
        self.trap_base = [base + self.TRAP_BASE_OFFSET + h * 16 for h in range(self.TRAP_HANDLERS)]
        self.trap_length = [rng.randint(4, 12) for _ in range(self.TRAP_HANDLERS)]

    def trap(self, trace):
        handler = self.rng.randrange(self.TRAP_HANDLERS)
        trace.extend(self.trap_base[handler] + line for line in range(self.trap_length[handler]))

    def walk(self, f, depth, trace, detour_rate, trap_rate):
        line = 0
        while line < self.length[f]:
            trace.append(self.base[f] + line)
            if self.rng.random() < trap_rate:
                self.trap(trace)
            if self.callee[f][line] >= 0 and depth < CALL_DEPTH_MAX + 1:
                target = self.callee[f][line]
                if self.rng.random() < detour_rate:
                    target = self.other[f][line]
                self.walk(target, depth + 1, trace, detour_rate, trap_rate)
                trace.append(self.base[f] + line)
            if self.bias[f][line] is not None and self.rng.random() < self.bias[f][line]:
                line += 1
            line += 1

    def program(self, core_rng, accesses, detour_rate, trap_rate):
        # Each core has its own mix of transactions, and runs a few of them in fixed sessions
        kinds = range(len(self.phases))
        weights = [core_rng.random() ** 2 for _ in kinds]
        sessions = [[core_rng.choices(kinds, weights)[0] for _ in range(4)] for _ in range(3)]
        trace = []
        while len(trace) < accesses:
            if core_rng.random() < 0.7:
                chosen = core_rng.choice(sessions)
            else:
                chosen = [core_rng.choices(kinds, weights)[0]]
            for transaction in chosen:
                for phase in self.phases[transaction]:
                    self.walk(phase, 0, trace, detour_rate, trap_rate)
        return trace[:accesses], sessions


def write_lines(handle, trace):
    # One record per run of consecutive lines: first line address and the run length
    records = []
    for addr in trace:
        if records and addr == records[-1][0] + records[-1][1]:
            records[-1][1] += 1
        else:
            records.append([addr, 1])
    for addr, count in records:
        handle.write(f"{addr:x} {count}\n" if count > 1 else f"{addr:x}\n")


def main():
    arguments = parse_arguments()
    rng = random.Random(arguments.seed)
    command = " ".join(["dv/cases/gen_callgraph.py"] + sys.argv[1:])
    if arguments.workload:
        graph = Workload(rng, arguments.functions, arguments.lines_max, arguments.base,
                         arguments.transactions, arguments.call_rate)
        core_rng = random.Random(arguments.seed * 1000 + arguments.core)
        trace, sessions = graph.program(core_rng, arguments.accesses, arguments.detour_rate,
                                        arguments.trap_rate)
        with open(arguments.output, "w", encoding="utf-8") as handle:
            handle.write(f"# Generated by {command}\n")
            handle.write(f"# {arguments.functions} functions, core {arguments.core} sessions {sessions}, "
                         "each record a line address and the count of consecutive lines\n")
            write_lines(handle, trace)
        print(f"wrote {len(trace)} line fetches over {len(set(trace))} lines to {arguments.output}")
        return

    graph = CallGraph(rng, arguments.functions, arguments.lines_max, arguments.base)
    trace, order = graph.program(arguments.roots, arguments.accesses)

    # Write the trace with the command that made it
    with open(arguments.output, "w", encoding="utf-8") as handle:
        handle.write(f"# Generated by {command}\n")
        handle.write(f"# {arguments.functions} functions, main loop calls {order}\n")
        for addr in trace:
            handle.write(f"{addr:010x}\n")
    print(f"wrote {len(trace)} line fetches over {len(set(trace))} lines to {arguments.output}")


if __name__ == "__main__":
    main()
