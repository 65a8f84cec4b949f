#!/usr/bin/env python3
# Miss classes of a fetch-line trace

import argparse
import sys

L1I_SETS = 512
L1I_WAYS = 2
NEXT_LINES = 2

NON_REPETITIVE = "non-repetitive"
NEW = "new"
HEAD = "head"
OPPORTUNITY = "opportunity"
CLASSES = (NON_REPETITIVE, NEW, HEAD, OPPORTUNITY)

# Worked by hand. In the miss sequence
#
#   a b c d e f a b c d g a b c d
#
# a b c d occurs three times and becomes one rule, so the grammar is
# S -> A e f A g A with A -> a b c d. The first A is new, e and f occur once
# with their neighbours and are non-repetitive, each later A is a head a
# followed by opportunities b c d, and g is non-repetitive. The second
# sequence shows a rule whose first use holds an older rule: x y repeats
# before x y z does, so the first x y z starts with a head.
#
#   x y q x y z r x y z
#
# S -> B q C r C with B -> x y and C -> B z.
SELF_CHECK = [
    ("a b c d e f a b c d g a b c d",
     "N N N N X X H O O O X H O O O"),
    ("x y q x y z r x y z",
     "N N X H O N X H O O"),
]
LETTERS = {"X": NON_REPETITIVE, "N": NEW, "H": HEAD, "O": OPPORTUNITY}


class Symbol:
    __slots__ = ("value", "rule", "prev", "next", "guard")

    def __init__(self, value=None, rule=None, guard=False):
        self.value = value
        self.rule = rule
        self.prev = None
        self.next = None
        self.guard = guard

    def key(self):
        return ("r", self.rule.number) if self.rule is not None else ("t", self.value)


class Rule:
    __slots__ = ("guard", "uses", "number")

    def __init__(self, number):
        self.number = number
        self.uses = 0
        self.guard = Symbol(guard=True)
        self.guard.rule = self
        self.guard.prev = self.guard
        self.guard.next = self.guard

    def first(self):
        return self.guard.next

    def last(self):
        return self.guard.prev


class Grammar:
    """Hierarchical grammar of a sequence, built online with digram uniqueness and rule utility."""

    def __init__(self):
        self.digrams = {}
        self.rules = 0
        self.start = self.new_rule()

    def new_rule(self):
        rule = Rule(self.rules)
        self.rules += 1
        return rule

    # Linked-list steps of the algorithm
    def digram_key(self, symbol):
        return (symbol.key(), symbol.next.key())

    def forget_digram(self, symbol):
        if symbol.guard or symbol.next.guard:
            return
        key = self.digram_key(symbol)
        if self.digrams.get(key) is symbol:
            del self.digrams[key]

    def join(self, left, right):
        if left.next is not None:
            self.forget_digram(left)

            # Keep the second of three equal symbols indexed, as the overlap rule skipped it
            if (right.prev is not None and right.next is not None and not right.guard
                    and not right.prev.guard and not right.next.guard
                    and right.key() == right.prev.key() == right.next.key()):
                self.digrams[self.digram_key(right)] = right
            if (left.prev is not None and left.next is not None and not left.guard
                    and not left.prev.guard and not left.next.guard
                    and left.key() == left.next.key() == left.prev.key()):
                self.digrams[self.digram_key(left.prev)] = left.prev
        left.next = right
        right.prev = left

    def insert_after(self, symbol, new):
        self.join(new, symbol.next)
        self.join(symbol, new)

    def remove(self, symbol):
        self.join(symbol.prev, symbol.next)
        if not symbol.guard:
            self.forget_digram(symbol)
            if symbol.rule is not None:
                symbol.rule.uses -= 1

    def make(self, symbol):
        if symbol.rule is not None:
            symbol.rule.uses += 1
            return Symbol(rule=symbol.rule)
        return Symbol(value=symbol.value)

    # Check the digram that starts at a symbol; return True when it was replaced or overlaps
    def check(self, symbol):
        if symbol.guard or symbol.next.guard:
            return False
        key = self.digram_key(symbol)
        found = self.digrams.get(key)
        if found is None:
            self.digrams[key] = symbol
            return False
        if found.next is not symbol and found is not symbol:
            self.match(symbol, found)
        return True

    def substitute(self, symbol, rule):
        before = symbol.prev
        self.remove(before.next)
        self.remove(before.next)
        rule.uses += 1
        self.insert_after(before, Symbol(rule=rule))
        if not self.check(before):
            self.check(before.next)

    def match(self, symbol, found):
        if found.prev.guard and found.next.next.guard:
            # The earlier digram is a whole rule already
            rule = found.prev.rule
            self.substitute(symbol, rule)
        else:
            rule = self.new_rule()
            self.insert_after(rule.last(), self.make(symbol))
            self.insert_after(rule.last(), self.make(symbol.next))
            self.substitute(found, rule)
            self.substitute(symbol, rule)
            self.digrams[self.digram_key(rule.first())] = rule.first()

        # A rule used once is put back in its only place
        first = rule.first()
        if first.rule is not None and first.rule.uses == 1:
            self.expand(first)

    def expand(self, symbol):
        left = symbol.prev
        right = symbol.next
        first = symbol.rule.first()
        last = symbol.rule.last()
        key = self.digram_key(symbol) if not symbol.next.guard else None
        if key is not None and self.digrams.get(key) is symbol:
            del self.digrams[key]
        self.join(left, right)
        self.join(left, first)
        self.join(last, right)
        if not last.next.guard:
            self.digrams[self.digram_key(last)] = last

    def append(self, value):
        self.insert_after(self.start.last(), Symbol(value=value))
        self.check(self.start.last().prev)

    # Rule bodies in order
    def body(self, rule):
        symbols = []
        symbol = rule.first()
        while not symbol.guard:
            symbols.append(symbol)
            symbol = symbol.next
        return symbols

    def length(self, rule, cache):
        if rule.number not in cache:
            cache[rule.number] = sum(1 if s.rule is None else self.length(s.rule, cache)
                                     for s in self.body(rule))
        return cache[rule.number]


def classify(sequence):
    """Class every miss of a sequence as the opportunity study does with its grammar."""
    grammar = Grammar()
    for value in sequence:
        grammar.append(value)
    classes = []
    seen = set()
    lengths = {}

    def repeat(rule):
        count = grammar.length(rule, lengths)
        classes.append(HEAD)
        classes.extend([OPPORTUNITY] * (count - 1))

    def first_use(rule):
        seen.add(rule.number)
        for symbol in grammar.body(rule):
            if symbol.rule is None:
                classes.append(NEW)
            elif symbol.rule.number in seen:
                repeat(symbol.rule)
            else:
                first_use(symbol.rule)

    # The start rule's own terminals never repeat with a neighbour
    for symbol in grammar.body(grammar.start):
        if symbol.rule is None:
            classes.append(NON_REPETITIVE)
        elif symbol.rule.number in seen:
            repeat(symbol.rule)
        else:
            first_use(symbol.rule)
    if len(classes) != len(sequence):
        raise RuntimeError(f"grammar covers {len(classes)} of {len(sequence)} misses")
    return classes


def expand_trace(path):
    # A line holds a hexadecimal line address and an optional count of following lines
    trace = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            words = line.split("#", 1)[0].split()
            if not words:
                continue
            if len(words) > 2:
                raise ValueError(f"{path}:{number}: cannot parse '{line.strip()}'")
            addr = int(words[0], 16)
            count = int(words[1]) if len(words) == 2 else 1
            trace.extend(range(addr, addr + count))
    return trace


def l1i_misses(trace):
    """Misses of a 64 KiB two-way L1-I with a next-line prefetcher two lines ahead."""
    sets = {}
    misses = []

    def touch(addr, prefetch):
        # A fetch makes its line most recently used, and a next-line fetch only fills a line
        ways = sets.setdefault(addr % L1I_SETS, [])
        if addr in ways:
            if not prefetch:
                ways.remove(addr)
                ways.append(addr)
            return True
        if len(ways) >= L1I_WAYS:
            ways.pop(0)
        ways.append(addr)
        return False

    for addr in trace:
        if not touch(addr, False):
            misses.append(addr)
        for step in range(1, NEXT_LINES + 1):
            touch(addr + step, True)
    return misses


def count(classes):
    return {name: classes.count(name) for name in CLASSES}


def self_check():
    for text, expected in SELF_CHECK:
        got = classify(text.split())
        want = [LETTERS[letter] for letter in expected.split()]
        if got != want:
            print(f"FAIL self-check on '{text}': got {got}, expected {want}")
            return False
        print(f"self-check '{text}': {expected}")
    return True


def main():
    parser = argparse.ArgumentParser(description="Class the L1-I misses of fetch-line traces.")
    parser.add_argument("traces", nargs="*", help="trace files")
    parser.add_argument("--misses", action="store_true",
                        help="the files hold miss sequences already, one line address a line")
    parser.add_argument("--self-check", action="store_true", help="check the worked sequences")
    arguments = parser.parse_args()
    sys.setrecursionlimit(100000)
    status = 0
    if arguments.self_check or not arguments.traces:
        status |= 0 if self_check() else 1
    for path in arguments.traces:
        trace = expand_trace(path)
        misses = trace if arguments.misses else l1i_misses(trace)
        counts = count(classify(misses))
        total = max(1, len(misses))
        figures = ", ".join(f"{name} {counts[name]} ({100.0 * counts[name] / total:.1f}%)"
                            for name in CLASSES)
        if arguments.misses:
            print(f"{path}: {len(misses)} misses of {len(set(misses))} lines: {figures}")
        else:
            print(f"{path}: {len(trace)} fetches of {len(set(trace))} lines, {len(misses)} misses: {figures}")
    return status


if __name__ == "__main__":
    sys.exit(main())
