#!/usr/bin/env python3
# Mutant draw

import argparse
import dataclasses
import glob
import os
import re
import shlex
import subprocess
import sys

SEED = "20261220"
TABLE = "dv/mutants/mutants.tsv"
CONTROL_ROWS = 15
DATA_ROWS = 15
UNIT_CAP = 2
NEW_UNIT_ROWS = 2
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "status",
           "reason"]

HEADER = """\
# Mutant table. Every row is a deliberate test bug: dv/mutants/run.py applies it to a copy of
# rtl/ and dv/ under build/mutants/ and never to the sources themselves. Rows were drawn by
# dv/mutants/draw.py with shuf and a fixed random source. A row leaves the table only when it
# does not build or its line is gone, and later draws only add rows.
# old and new are the whole line without its indentation, and line counts from 1.
# status is pending until the tests of the unit pass, then active. A waived row gives its reason,
# and a survivor proved equivalent names its proof.
"""

# Units, their module files and the test that exercises them
UNITS = [
    ("pb_fifo", ["rtl/common/pb_fifo.sv"], "tb_pb_fifo"),
    ("pb_rr_arb", ["rtl/common/pb_rr_arb.sv"], "tb_pb_rr_arb"),
    ("pb_lru", ["rtl/common/pb_lru.sv"], "tb_pb_lru"),
    ("pb_secded", ["rtl/common/pb_secded_enc.sv", "rtl/common/pb_secded_dec.sv"], "tb_pb_secded"),
    ("pb_ram", ["rtl/common/pb_ram_rows.sv", "rtl/common/pb_ram_1p.sv", "rtl/common/pb_ram_1r1w.sv",
                "rtl/common/pb_ram_held.sv"],
     "tb_pb_ram"),
    ("pb_regs", ["rtl/top/pb_regs.sv", "rtl/top/pb_regs_counters.sv", "rtl/top/pb_regs_errlog.sv"],
     "regs_full"),
    ("pb_maint", ["rtl/top/pb_maint.sv"], "maint_full"),
    ("pb_wb_buffer", ["rtl/top/pb_wb_buffer.sv"], "tb_pb_fabric_if"),
    ("pb_fabric_if", ["rtl/top/pb_fabric_if.sv"], "tb_pb_fabric_if"),
    ("pb_core_port", ["rtl/top/pb_core_port.sv", "rtl/top/pb_port_credit.sv",
                      "rtl/top/pb_port_fetch.sv", "rtl/top/pb_port_data.sv",
                      "rtl/top/pb_port_iside_queue.sv", "rtl/top/pb_port_snoop.sv"],
     "tb_pb_core_port"),
    ("pb_xbar", ["rtl/top/pb_xbar.sv", "rtl/top/pb_xbar_lane.sv", "rtl/top/pb_xbar_pick.sv"],
     "tb_pb_xbar"),
    ("pb_bank_arb", ["rtl/bank/pb_bank_arb.sv", "rtl/bank/pb_bank_sources.sv",
                     "rtl/bank/pb_bank_candidates.sv",
                     "rtl/bank/pb_bank_park.sv", "rtl/bank/pb_bank_queue.sv",
                     "rtl/bank/pb_bank_req_queue.sv", "rtl/bank/pb_bank_notice_queue.sv",
                     "rtl/bank/pb_bank_low_order.sv"],
     "rt_bank_mixed_1"),
    ("pb_tag_pipe", ["rtl/bank/pb_tag_pipe.sv", "rtl/bank/pb_tag_ram.sv", "rtl/bank/pb_tag_victim.sv",
                     "rtl/bank/pb_tag_core_op.sv", "rtl/bank/pb_tag_complete.sv",
                     "rtl/bank/pb_tag_decide.sv"],
     "rt_bank_mixed_1"),
    ("pb_data_pipe", ["rtl/bank/pb_data_pipe.sv", "rtl/bank/pb_data_ram.sv"], "rt_bank_mixed_1"),
    ("pb_mshr", ["rtl/bank/pb_mshr.sv", "rtl/bank/pb_mshr_entry.sv"], "rt_bank_mixed_1"),
    ("pb_coh", ["rtl/bank/pb_coh.sv"], "rt_bank_mixed_1"),
    ("pb_bank_lanes", ["rtl/bank/pb_bank_lanes.sv", "rtl/bank/pb_bank_lane.sv"], "rt_bank_mixed_1"),
    ("pb_bank", ["rtl/bank/pb_bank.sv"], "rt_bank_mixed_1"),
    ("pb_l2_top", ["rtl/top/pb_l2_top.sv"], "rt_top_coherence_1"),
    ("pb_svb", ["rtl/stream/pb_svb.sv", "rtl/stream/pb_svb_data.sv"], "rt_stream_1"),
    ("pb_stream_engine", ["rtl/stream/pb_stream_engine.sv", "rtl/stream/pb_stream.sv",
                          "rtl/stream/pb_stream_check.sv", "rtl/stream/pb_stream_lookup.sv",
                          "rtl/stream/pb_stream_recent.sv"],
     "rt_stream_2"),
    ("pb_log_writer", ["rtl/stream/pb_log_writer.sv", "rtl/stream/pb_low_arb.sv"],
     "tc_unloaded_latency_svb"),
]

# Tests of the module files that have their own bench, where it is not the test of their unit
FILE_TESTS = {
    "rtl/bank/pb_bank_park.sv": "tb_pb_bank_arb",
    "rtl/bank/pb_bank_queue.sv": "tb_pb_bank_arb",
    "rtl/bank/pb_tag_pipe.sv": "tb_pb_tag_pipe",
    "rtl/bank/pb_tag_ram.sv": "tb_pb_tag_pipe",
    "rtl/bank/pb_tag_victim.sv": "tb_pb_tag_pipe",
    "rtl/bank/pb_tag_core_op.sv": "tb_pb_tag_pipe",
    "rtl/bank/pb_tag_complete.sv": "tb_pb_tag_pipe",
    "rtl/bank/pb_tag_decide.sv": "tb_pb_tag_pipe",
    "rtl/bank/pb_data_ram.sv": "tb_pb_data_pipe",
    "rtl/bank/pb_mshr_entry.sv": "tb_pb_mshr",
    "rtl/stream/pb_svb_data.sv": "rt_stream_1",
}

# Faults in the order they are listed
OPERATORS = [
    ("==", "'==' to '!='"),
    ("!=", "'!=' to '=='"),
    ("<", "'<' to '<='"),
    ("<=", "'<=' to '<'"),
    (">", "'>' to '>='"),
    (">=", "'>=' to '>'"),
    ("&&", "'&&' to '||'"),
    ("||", "'||' to '&&'"),
    ("&", "binary '&' to '|'"),
    ("|", "binary '|' to '&'"),
    ("+", "binary '+' to '-'"),
    ("-", "binary '-' to '+'"),
    ("!", "drop '!'"),
    ("~", "drop '~'"),
    ("const", "constant 0 and 1 swapped"),
    ("?:", "arms of '?:' swapped"),
    ("_r", "'_r' read as '_nxt'"),
    ("_nxt", "'_nxt' read as '_r'"),
]
SWAP = {"==": "!=", "!=": "==", "<": "<=", "<=": "<", ">": ">=", ">=": ">", "&&": "||",
        "||": "&&", "&": "|", "|": "&", "+": "-", "-": "+"}
CONSTANTS = {"1'b0": "1'b1", "1'b1": "1'b0", "'0": "'1", "'1": "'0"}

# Words of a signal name that make its logic control
CONTROL_WORDS = {
    "state", "valid", "vld", "ready", "rdy", "en", "enable", "we", "grant", "gnt", "req",
    "request", "push", "pop", "full", "empty", "count", "ptr", "credit", "credits", "owed",
    "busy", "stall", "pending", "send", "start", "done", "fire", "ack", "accept", "take",
    "hold", "retry", "wait", "stop", "go", "sel", "select", "active", "idle", "kill", "flush",
    "clear", "load", "advance", "head", "tail", "hit", "match", "any", "last", "first",
    "allow", "block", "blocked", "free", "alloc", "release", "issue", "stage", "phase",
}

TOKEN = re.compile(r"""
    (?P<space>\s+)
  | (?P<string>"(?:\\.|[^"\\])*")
  | (?P<number>\d+\s*'[sS]?[bBoOdDhH]\s*[0-9a-fA-FxXzZ_?]+|'[01xXzZ](?![\w'])|\d[\d_]*(?:\.\d+)?)
  | (?P<ident>[A-Za-z_$][\w$]*)
  | (?P<op><<<|>>>|===|!==|==|!=|<=|>=|&&|\|\||<<|>>|->|::|\+:|-:|\*\*|~&|~\||~\^|\^~|\+\+|--
        |\+=|-=|[-+*/%<>=!~&|^?:;,.()\[\]{}'@\#])
""", re.X)

OPERAND_END = {")", "]", "}"}
DECLARATION = re.compile(r"^\s*(logic|wire|reg|bit|int|integer|localparam|parameter|typedef|genvar"
                         r"|input|output|inout|automatic|static|var|byte|shortint|longint)\b")
SKIP_WORDS = {"assert", "assume", "cover", "property", "sequence", "$error", "$fatal",
              "$display", "$warning", "$info", "$finish", "for", "while", "return"}


@dataclasses.dataclass
class Token:
    kind: str
    text: str
    start: int
    end: int
    paren: int = 0
    bracket: int = 0
    brace: int = 0


@dataclasses.dataclass
class Candidate:
    unit: str
    path: str
    line: int
    kind: str
    old: str
    faults: list


def say(text):
    print(f"draw: {text}", flush=True)


def tokenize(text):
    tokens = []
    position = 0
    paren = bracket = brace = 0
    while position < len(text):
        match = TOKEN.match(text, position)
        if not match:
            return None
        position = match.end()
        kind = match.lastgroup
        if kind == "space":
            continue
        token = Token(kind, match.group(), match.start(), match.end())
        word = token.text
        if word in (")", "]", "}"):
            paren -= word == ")"
            bracket -= word == "]"
            brace -= word == "}"
        token.paren, token.bracket, token.brace = paren, bracket, brace
        if word in ("(", "[", "{"):
            paren += word == "("
            bracket += word == "["
            brace += word == "{"
        tokens.append(token)
    if paren or bracket or brace:
        return None
    return tokens


def strip_comment(text):
    # Cut a line comment outside strings
    quoted = False
    for index, character in enumerate(text):
        if character == '"' and (index == 0 or text[index - 1] != "\\"):
            quoted = not quoted
        if not quoted and text.startswith("//", index):
            return text[:index]
    return text


def cast_groups(tokens):
    # Mark the tokens of a parenthesized width in front of a cast
    inside = set()
    stack = []
    for index, token in enumerate(tokens):
        if token.text == "(":
            stack.append(index)
        elif token.text == ")" and stack:
            opened = stack.pop()
            if index + 1 < len(tokens) and tokens[index + 1].text == "'":
                inside.update(range(opened, index + 1))
    return inside


def binary(tokens, index):
    if index == 0:
        return False
    before = tokens[index - 1]
    return before.kind in ("ident", "number") or before.text in OPERAND_END


def ternary_arms(tokens, question, stop):
    # Find the ':' of this '?' and the end of the false arm at the same depth
    depth = (tokens[question].paren, tokens[question].bracket, tokens[question].brace)
    nested = 0
    colon = None
    for index in range(question + 1, stop):
        token = tokens[index]
        level = (token.paren, token.bracket, token.brace)
        if level != depth:
            if colon is not None and (token.paren < depth[0] or token.bracket < depth[1]
                                      or token.brace < depth[2]):
                return colon, index
            continue
        if token.text == "?":
            nested += 1
        elif token.text == ":" and colon is None:
            if nested:
                nested -= 1
            else:
                colon = index
        elif colon is not None and token.text in (",", ";"):
            return colon, index
    if colon is None:
        return None
    return colon, stop


def faults_in(tokens, first, stop, sequential, names):
    # Collect every fault that applies between tokens first and stop
    found = []
    widths = cast_groups(tokens)
    for index in range(first, stop):
        token = tokens[index]
        word = token.text
        in_select = token.bracket > 0
        in_concat = token.brace > 0
        in_width = index in widths
        if token.kind == "ident":
            if word.endswith("_r") and sequential and f"{word[:-2]}_nxt" in names:
                found.append(("_r", index))
            elif word.endswith("_nxt") and f"{word[:-4]}_r" in names:
                found.append(("_nxt", index))
            continue
        if in_select or in_width:
            continue
        if token.kind == "number":
            if word in CONSTANTS:
                found.append(("const", index))
            continue
        if word in ("==", "!=", "<", "<=", ">", ">=", "&&", "||"):
            found.append((word, index))
        elif word in ("&", "|") and binary(tokens, index):
            found.append((word, index))
        elif word in ("+", "-") and binary(tokens, index) and not in_concat:
            found.append((word, index))
        elif word in ("!", "~"):
            found.append((word, index))
        elif word == "?" and ternary_arms(tokens, index, stop):
            found.append(("?:", index))
    return found


def apply_fault(code, tokens, operator, index, stop):
    token = tokens[index]
    if operator in SWAP:
        return code[:token.start] + SWAP[operator] + code[token.end:]
    if operator in ("!", "~"):
        return code[:token.start] + code[token.end:].lstrip()
    if operator == "const":
        return code[:token.start] + CONSTANTS[token.text] + code[token.end:]
    if operator == "_r":
        return code[:token.start] + token.text[:-2] + "_nxt" + code[token.end:]
    if operator == "_nxt":
        return code[:token.start] + token.text[:-4] + "_r" + code[token.end:]
    if operator == "?:":
        colon, end = ternary_arms(tokens, index, stop)
        true_arm = code[token.end:tokens[colon].start].strip()
        false_end = tokens[end].start if end < len(tokens) else len(code)
        false_arm = code[tokens[colon].end:false_end].strip()
        tail = code[false_end:]
        return (code[:token.end] + " " + false_arm + " : " + true_arm
                + ("" if tail.startswith((")", "]", "}", ",", ";")) else " ") + tail)
    raise ValueError(operator)


def lvalue_end(tokens, start):
    # Return the index of the assignment operator after a plain lvalue, or None
    index = start
    if index >= len(tokens) or tokens[index].kind != "ident":
        return None
    index += 1
    while index < len(tokens):
        token = tokens[index]
        if token.text == "." and index + 1 < len(tokens) and tokens[index + 1].kind == "ident":
            index += 2
        elif token.text == "[":
            level = token.bracket
            index += 1
            while index < len(tokens) and not (tokens[index].text == "]"
                                                and tokens[index].bracket == level):
                index += 1
            index += 1
        else:
            break
    if index < len(tokens) and tokens[index].text in ("=", "<="):
        return index
    return None


def lvalue_words(tokens, start, stop):
    words = []
    for token in tokens[start:stop]:
        if token.kind == "ident" and token.bracket == 0:
            words.extend(part.lower() for part in token.text.split("_") if part)
    return words


def statement(tokens, in_case):
    # Return (kind, first, stop, lvalue words) for a line that holds one whole statement
    if not tokens:
        return None
    words = [token.text for token in tokens]
    start = 0
    if words[0] == "end" and len(words) > 1 and words[1] == "else":
        start = 2
    elif words[0] == "else":
        start = 1
    if start and start < len(words) and words[start] == "if":
        pass
    elif start:
        return None

    # Conditions of if and case
    if words[start] in ("if", "case", "unique", "priority"):
        if words[start] in ("unique", "priority"):
            start += 1
        if start + 1 >= len(words) or words[start] not in ("if", "case") or words[start + 1] != "(":
            return None
        close = next((index for index in range(start + 2, len(tokens))
                      if tokens[index].text == ")" and tokens[index].paren == 0), None)
        if close is None:
            return None
        rest = words[close + 1:]
        if words[start] == "case" and rest:
            return None
        if words[start] == "if" and rest not in ([], ["begin"]):
            return None
        return "control", start + 2, close, []

    # Drop a case label in front of a statement
    if in_case:
        for index, token in enumerate(tokens):
            if token.paren or token.bracket or token.brace:
                continue
            if token.text in ("?", "=", "<="):
                break
            if token.text == ":":
                start = index + 1
                break

    # Assignments, one on the line
    if words[start] == "assign":
        start += 1
    operator = lvalue_end(tokens, start)
    if operator is None or words[-1] != ";":
        return None
    if sum(1 for token in tokens if token.text == ";") != 1:
        return None
    return "assign", operator + 1, len(tokens) - 1, lvalue_words(tokens, start, operator)


def scan(path, unit):
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().splitlines()
    names = set(re.findall(r"[A-Za-z_]\w*", "\n".join(lines)))
    candidates = []
    skip_depth = 0
    block = None
    depth = 0
    case_depth = 0
    for number, raw in enumerate(lines, 1):
        code = strip_comment(raw).rstrip()
        text = code.strip()

        # Leave out simulation-only code
        if skip_depth:
            if re.match(r"`(ifdef|ifndef)\b", text):
                skip_depth += 1
            elif text.startswith("`endif"):
                skip_depth -= 1
            continue
        if text.startswith("`ifndef SYNTHESIS"):
            skip_depth = 1
            continue
        if not text or text.startswith("`"):
            continue

        # Track procedural blocks
        opening = block is None
        if block is None:
            if re.match(r"(always_ff|always_comb|always_latch|always)\b", text):
                block = "ff" if text.startswith("always_ff") else "comb"
                depth = 0
            elif re.match(r"(function|task)\b", text):
                block = "function"
        words = re.findall(r"\b(begin|end|case|endcase|endfunction|endtask)\b", text)
        if block in ("ff", "comb"):
            depth += words.count("begin") - words.count("end")
        case_depth += sum(1 for word in words if word == "case") - words.count("endcase")
        if block == "function":
            if "endfunction" in words or "endtask" in words:
                block = None
            continue
        current = block
        if block in ("ff", "comb") and depth <= 0 and not opening:
            block = None
        if opening and current is not None:
            continue

        # Keep whole statements with a fault to apply
        if "\t" in raw or DECLARATION.match(text):
            continue
        tokens = tokenize(text)
        if tokens is None or any(token.text in SKIP_WORDS for token in tokens):
            continue
        if current is None and not text.startswith("assign"):
            continue
        found = statement(tokens, case_depth > 0)
        if found is None:
            continue
        kind, first, stop, lvalue = found
        if lvalue and lvalue[0] == "unused":
            continue
        faults = faults_in(tokens, first, stop, current == "ff", names)
        operators = {operator for operator, _ in faults}
        if not faults or (kind != "control" and not operators - {"const", "_r", "_nxt"}):
            continue

        # Class the line
        has_condition = kind == "control" or "?:" in operators
        control = has_condition or any(word in CONTROL_WORDS or word.endswith(("valid", "ready"))
                                       for word in lvalue)
        candidate = Candidate(unit, path, number, "control" if control else "data", text,
                              [(operator, index, tokens, stop) for operator, index in faults])
        candidates.append(candidate)
    return candidates


def shuffled(keys, label):
    # Shuffle with shuf and the fixed random source
    command = f"shuf --random-source=<(yes {SEED})"
    say(f"{label}: {len(keys)} lines through bash -c {shlex.quote(command)}")
    result = subprocess.run(["bash", "-c", command], input="".join(f"{key}\n" for key in keys),
                            capture_output=True, text=True, check=True)
    return result.stdout.split()


def draw_numbers(count):
    # Draw one number per row to pick its fault
    command = f"shuf --random-source=<(yes {SEED}) -r -n {count} -i 0-9999"
    say(f"fault picks: bash -c {shlex.quote(command)}")
    result = subprocess.run(["bash", "-c", command], capture_output=True, text=True, check=True)
    return [int(word) for word in result.stdout.split()]


def pick_fault(candidate, number):
    # Take the drawn operator among those that apply, at its first place on the line
    order = [name for name, _ in OPERATORS]
    present = sorted({operator for operator, _, _, _ in candidate.faults}, key=order.index)
    operator = present[number % len(present)]
    _, index, tokens, stop = next(fault for fault in candidate.faults if fault[0] == operator)
    new = apply_fault(candidate.old, tokens, operator, index, stop)
    return operator, new


def read_table(path):
    rows = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("#") or not line.strip():
                continue
            fields = line.rstrip("\n").split("\t")
            if fields[0] == "id":
                continue
            if len(fields) != len(COLUMNS):
                raise SystemExit(f"draw: {path}:{number} has {len(fields)} fields, "
                                 f"not {len(COLUMNS)}")
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def write_table(path, rows):
    with open(path, "w", encoding="utf-8") as handle:
        handle.write(HEADER)
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(str(row[column]) for column in COLUMNS) + "\n")


def listed_tests():
    names = set()
    for path in glob.glob("dv/**/tests.txt", recursive=True):
        with open(path, encoding="utf-8") as handle:
            for line in handle:
                words = line.split("#", 1)[0].split()
                if words:
                    names.add(words[0])
    return names


def check_units():
    # Every module file must belong to a unit, and every unit test must be listed
    assigned = {path for _, paths, _ in UNITS for path in paths}
    loose = []
    for path in sorted(glob.glob("rtl/**/*.sv", recursive=True)):
        with open(path, encoding="utf-8") as handle:
            if re.search(r"^\s*module\b", handle.read(), re.M) and path not in assigned:
                loose.append(path)
    tests = listed_tests()
    unlisted = sorted({test for _, _, test in UNITS if test not in tests})
    for path in loose:
        say(f"{path} holds a module but belongs to no unit, add it to UNITS")
    for test in unlisted:
        say(f"test {test} is not listed in a tests.txt under dv/")
    return not loose and not unlisted


def candidates_of(units):
    found = []
    for unit, paths, _ in units:
        present = [path for path in paths if os.path.isfile(path)]
        if not present:
            say(f"{unit}: no source yet, skipped")
            continue
        count = len(found)
        for path in present:
            found.extend(scan(path, unit))
        control = sum(1 for candidate in found[count:] if candidate.kind == "control")
        say(f"{unit}: {len(found) - count} candidate lines ({control} control)")
    return found


def module_units(rows):
    # Make a unit of every module file that has no row yet, named after the file
    taken = {row["file"] for row in rows}
    units = []
    for _, paths, test in UNITS:
        for path in paths:
            if path in taken or not os.path.isfile(path):
                continue
            with open(path, encoding="utf-8") as handle:
                if not re.search(r"^\s*module\b", handle.read(), re.M):
                    continue
            name = os.path.splitext(os.path.basename(path))[0]
            units.append((name, [path], FILE_TESTS.get(path, test)))
    return units


def select(candidates, control_rows, data_rows, cap):
    # Walk the shuffled lines, one per unit first, then up to the cap per unit
    by_key = {f"{candidate.path}:{candidate.line}": candidate for candidate in candidates}
    control = shuffled([key for key, item in by_key.items() if item.kind == "control"], "control")
    data = shuffled([key for key, item in by_key.items() if item.kind == "data"], "data")
    order = []
    for index in range(max(len(control), len(data))):
        order.extend(key for key in (control[index:index + 1] + data[index:index + 1]))
    room = {"control": control_rows, "data": data_rows}
    per_unit = {}
    chosen = []
    for limit in (1, cap):
        for key in order:
            candidate = by_key[key]
            if candidate in chosen or room[candidate.kind] == 0:
                continue
            if per_unit.get(candidate.unit, 0) >= limit:
                continue
            chosen.append(candidate)
            room[candidate.kind] -= 1
            per_unit[candidate.unit] = per_unit.get(candidate.unit, 0) + 1
    if any(room.values()):
        say(f"only {len(chosen)} lines could be drawn, short by {room}")
    return chosen


def select_pairs(candidates, per_unit_rows):
    # Walk the shuffled lines, one control and one data line per unit first, then any kind
    by_key = {f"{candidate.path}:{candidate.line}": candidate for candidate in candidates}
    control = shuffled([key for key, item in by_key.items() if item.kind == "control"], "control")
    data = shuffled([key for key, item in by_key.items() if item.kind == "data"], "data")
    order = []
    for index in range(max(len(control), len(data))):
        order.extend(key for key in (control[index:index + 1] + data[index:index + 1]))
    chosen = []
    kinds = {}
    for by_kind in (True, False):
        for key in order:
            candidate = by_key[key]
            drawn = kinds.setdefault(candidate.unit, [])
            if candidate in chosen or len(drawn) >= per_unit_rows:
                continue
            if by_kind and candidate.kind in drawn:
                continue
            chosen.append(candidate)
            drawn.append(candidate.kind)
    short = sorted(unit for unit, drawn in kinds.items() if len(drawn) < per_unit_rows)
    if short:
        say(f"fewer than {per_unit_rows} candidate lines in {' '.join(short)}")
    return chosen


def rows_for(chosen, first_id, units):
    tests = {unit: test for unit, _, test in units}
    numbers = draw_numbers(len(chosen))
    rows = []
    order = [unit for unit, _, _ in units]
    chosen = sorted(chosen, key=lambda item: (order.index(item.unit), item.path, item.line))
    for offset, (candidate, number) in enumerate(zip(chosen, numbers)):
        operator, new = pick_fault(candidate, number)
        rows.append({
            "id": f"M{first_id + offset:02d}", "unit": candidate.unit, "file": candidate.path,
            "line": candidate.line, "class": candidate.kind,
            "operator": dict(OPERATORS)[operator], "old": candidate.old, "new": new,
            "test": tests[candidate.unit], "status": "pending", "reason": "-",
        })
    return rows


def parse_arguments():
    parser = argparse.ArgumentParser(description="Draw the mutant table, or add rows for new units.")
    parser.add_argument("--table", default=TABLE)
    parser.add_argument("--list", action="store_true",
                        help="print the candidate lines with their faults and draw nothing")
    parser.add_argument("--activate", nargs="+", metavar="UNIT",
                        help="mark the pending rows of these units active and draw nothing")
    parser.add_argument("--units", nargs="+", metavar="UNIT",
                        help="add rows only for these of the module files without rows, "
                             "named without .sv")
    return parser.parse_args()


def main():
    arguments = parse_arguments()
    if not os.path.isdir("rtl") or not os.path.isdir("dv"):
        say("run from the top of the repository")
        return 1

    # Only the status of pending rows changes on activation
    if arguments.activate:
        rows = read_table(arguments.table)
        known = {unit for unit, _, _ in UNITS} | {row["unit"] for row in rows}
        unknown = sorted(set(arguments.activate) - known)
        if unknown:
            say(f"no unit named {' '.join(unknown)}")
            return 1
        for row in rows:
            if row["unit"] in arguments.activate and row["status"] == "pending":
                row["status"] = "active"
                say(f"{row['id']} ({row['unit']}) is active")
        write_table(arguments.table, rows)
        return 0

    if not check_units():
        return 1

    # Show the candidates without drawing
    if arguments.list:
        for candidate in candidates_of(UNITS):
            operators = sorted({fault[0] for fault in candidate.faults})
            print(f"{candidate.path}:{candidate.line}\t{candidate.kind}\t{' '.join(operators)}"
                  f"\t{candidate.old}")
        return 0

    # Draw the first table, or add rows only for module files without any
    if os.path.exists(arguments.table):
        rows = read_table(arguments.table)
        units = module_units(rows)
        if arguments.units:
            unknown = sorted(set(arguments.units) - {unit for unit, _, _ in units})
            if unknown:
                say(f"{' '.join(unknown)} is not a module file without rows")
                return 1
            units = [unit for unit in units if unit[0] in arguments.units]
        if not units:
            say(f"{arguments.table} has rows for every module file, nothing to add")
            return 0
        say(f"{arguments.table} exists, its {len(rows)} rows stay, adding rows for "
            f"{' '.join(unit for unit, _, _ in units)}")
        candidates = candidates_of(units)
        chosen = select_pairs(candidates, NEW_UNIT_ROWS)
        if not chosen:
            say(f"no candidate lines in those files, {arguments.table} is unchanged")
            return 0
        last = max(int(row["id"][1:]) for row in rows)
        added = rows_for(chosen, last + 1, units)
        write_table(arguments.table, rows + added)
        control = sum(1 for row in added if row["class"] == "control")
        say(f"added {len(added)} rows ({control} control) to {arguments.table}")
        return 0

    candidates = candidates_of(UNITS)
    chosen = select(candidates, CONTROL_ROWS, DATA_ROWS, UNIT_CAP)
    rows = rows_for(chosen, 1, UNITS)
    os.makedirs(os.path.dirname(arguments.table), exist_ok=True)
    write_table(arguments.table, rows)
    say(f"wrote {len(rows)} rows to {arguments.table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
