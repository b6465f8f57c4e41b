#!/usr/bin/env python3
"""Draw the RTL lines of the mutant table and pick one fault for each."""
import argparse
import csv
import hashlib
import os
import re
import subprocess
import sys
import tempfile

HEADER = [
    "# Mutant table. Every row is a deliberate one-line bug that dv/mutants/run.py",
    "# applies to a copy of the tree, never to rtl/. A row leaves the table only when",
    "# it does not build or its line is gone, and later draws only add rows.",
    "# A note that starts with 'waived:' waives a survivor and gives the reason.",
]
FIELDS = ["id", "file", "line", "old", "new", "class", "test", "operator", "note"]
SEED = "balsam-fh mutants"
CAP_PER_UNIT = 5

# CANDIDATE LINES
SKIP_START = re.compile(
    r"^(//|/\*|\*|`|logic\b|wire\b|reg\b|bit\b|int\b|integer\b|localparam\b|parameter\b|"
    r"typedef\b|import\b|input\b|output\b|inout\b|genvar\b|module\b|endmodule\b|"
    r"function\b|endfunction\b|always_ff\b|always_comb\b|always_latch\b|initial\b|"
    r"assert\b|assume\b|cover\b|else\s+\$|\$|\)\s*;|\.\w+\s*\(\s*\w+\s*\)\s*,?$)")
BLOCK_ONLY = re.compile(r"^(end|begin|endcase|else|default\s*:)(\s+else)?(\s+begin)?(\s*:\s*\w+)?$")
DECL = re.compile(r"^(?!return\b)[\w:]+(\s*#\(.*\))?(\s*\[[^\]]*\])*\s+[\w,\s]+(\s*\[[^\]]*\])*\s*;$")
CONTROL_NAME = re.compile(
    r"valid|ready|state|phase|cnt|count|ptr|head|tail|full|empty|push|pop|grant|lock|owner|"
    r"take|done|busy|pend|credit|stall|start|wait|timer|timeout|hit|open|fill|bump|free|alloc|"
    r"clear|flush|stale|last|first|match|sel|enable|_en\b|\ben_|_we\b|we_o|req\b|ack|inc\b|inc_|"
    r"left|remain|load|drop|discard|kind|action", re.I)
COMPARE = re.compile(r"==|!=|(?<![<>=!])(<=|>=)|(?<![<>-])[<>](?![<>=])")


def code_of(text):
    return text.split("//")[0].rstrip()


def assignment_span(code):
    """Start and end of the statement's own = or <= at paren depth 0, or None."""
    depth = 0
    for match in re.finditer(r"[()\[\]]|===|!==|==|!=|<=|>=|<<|>>|=", code):
        token = match.group()
        if token in "([":
            depth += 1
        elif token in ")]":
            depth -= 1
        elif depth == 0 and token in ("=", "<="):
            return match.span()
    return None


def outside_brackets(code, pos):
    return code[:pos].count("[") == code[:pos].count("]")


def is_control(code):
    if re.match(r"(end\s+)?(else\s+)?(if|unique|priority|case)\b|\w+\s*:", code) or "?" in code:
        return True
    span = assignment_span(code)
    rhs = code[span[1]:] if span else code
    bare = re.sub(r"\[[^\]]*\]", "", rhs)
    return bool(COMPARE.search(rhs) or CONTROL_NAME.search(code)
                or re.search(r"[-+]\s*1'b1|[-+]\s*1\b|&&|\|\||!(?!=)|^\s*1'b[01]\s*;", bare))


def candidates(root, path):
    """Yield (line number, text, in reset branch) of the lines that may take a fault."""
    with open(os.path.join(root, path), encoding="utf-8") as handle:
        lines = handle.read().splitlines()
    synth_off = 0
    in_header = in_typedef = in_params = False
    depth = 0
    reset_depth = None
    for number, text in enumerate(lines, 1):
        code = code_of(text).strip()
        if code.startswith("`ifndef SYNTHESIS") or (synth_off and code.startswith("`if")):
            synth_off += 1
        elif synth_off and code.startswith("`endif"):
            synth_off -= 1
        if synth_off or not code:
            continue
        if code.startswith("module "):
            in_header = True
        if in_header:
            in_header = not code.startswith(");")
            continue
        if code.startswith("typedef") and "{" in code:
            in_typedef = "}" not in code
        elif in_typedef:
            in_typedef = "}" not in code
            continue
        if code.endswith("#("):
            in_params = True
        elif in_params:
            in_params = not code.startswith(")")
            continue
        opens = len(re.findall(r"\bbegin\b", code))
        closes = len(re.findall(r"\bend\b", code))
        if reset_depth is not None and depth - closes <= reset_depth:
            reset_depth = None
        in_reset = reset_depth is not None
        if "rst_ni" in code and code.startswith("if"):
            reset_depth = depth
        depth += opens - closes
        if (SKIP_START.match(code) or BLOCK_ONLY.match(code) or DECL.match(code)
                or "rst_ni" in code or re.match(r"for\b", code) or re.match(r"(else\s+)?if\s*\(Cfg\.", code)
                or code.endswith(("#(", "(")) or re.match(r"\)\s*\w+\s*\($", code)):
            continue
        yield number, text, in_reset


# FAULT OPERATORS
def op_equality(code, reset):
    match = re.search(r"==|!=", code)
    if match:
        return code[:match.start()] + ("!=" if match.group() == "==" else "==") + code[match.end():]
    return None


def op_relation(code, reset):
    span = assignment_span(code)
    start = span[1] if span else 0
    match = COMPARE.search(code, start)
    while match and match.group() in ("==", "!="):
        match = COMPARE.search(code, match.end())
    if not match:
        return None
    swap = {"<": "<=", ">": ">=", "<=": "<", ">=": ">"}[match.group()]
    return code[:match.start()] + swap + code[match.end():]


def op_logic(code, reset):
    match = re.search(r"&&|\|\|", code)
    if match:
        return code[:match.start()] + ("||" if match.group() == "&&" else "&&") + code[match.end():]
    return None


def op_arith(code, reset):
    for match in re.finditer(r"(?<=\s)[+-](?=\s)", code):
        if outside_brackets(code, match.start()):
            return code[:match.start()] + ("-" if match.group() == "+" else "+") + code[match.end():]
    return None


def literal_plus_one(token):
    if token in ("'0", "'1"):
        return "'1" if token == "'0" else "'0"
    match = re.fullmatch(r"(\d+)'([bdh])([0-9a-fA-F_]+)", token)
    if not match:
        return str(int(token) + 1)
    width, base = int(match.group(1)), match.group(2)
    radix = {"b": 2, "d": 10, "h": 16}[base]
    value = (int(match.group(3).replace("_", ""), radix) + 1) % (1 << width)
    digits = {"b": format(value, "b"), "d": str(value), "h": format(value, "X")}[base]
    if base != "d":
        digits = digits.zfill(len(match.group(3).replace("_", "")))
    return f"{width}'{base}{digits}"


def op_constant(code, reset):
    span = assignment_span(code)
    start = span[1] if span else 0
    pattern = r"\d+'[bdh][0-9a-fA-F_]+|'[01]\b|(?<![\w'$.])\d+(?![\w'.])"
    for match in re.finditer(pattern, code[start:]):
        pos = start + match.start()
        if outside_brackets(code, pos):
            return code[:pos] + literal_plus_one(match.group()) + code[start + match.end():]
    return None


def op_ternary(code, reset):
    match = re.fullmatch(r"(.*\?\s*)([^?:]+?)(\s*:\s*)([^?:]+?)(\s*;)", code)
    if match and match.group(2).count("(") == match.group(2).count(")"):
        return match.group(1) + match.group(4) + match.group(3) + match.group(2) + match.group(5)
    return None


def op_invert(code, reset):
    match = re.match(r"(?:end\s+)?(?:else\s+)?if\s*\(", code)
    if match:
        depth, start = 0, match.end() - 1
        for pos in range(start, len(code)):
            depth += {"(": 1, ")": -1}.get(code[pos], 0)
            if depth == 0:
                return f"{code[:start]}(!{code[start:pos + 1]}){code[pos + 1:]}"
        return None
    match = re.search(r"!(?=[\w(])", code)
    if match:
        return code[:match.start()] + code[match.end():]
    return None


def op_index(code, reset):
    match = re.search(r"\[(\d+)\]", code)
    if match:
        return code[:match.start()] + f"[{int(match.group(1)) ^ 1}]" + code[match.end():]
    return None


def op_reset(code, reset):
    match = re.fullmatch(r"(.*<=\s*)(\d+'[bdh][0-9a-fA-F_]+|'[01])(\s*;)", code)
    if reset and match:
        value = "'0" if match.group(2) == "'1" else "'1"
        return match.group(1) + value + match.group(3)
    return None


def op_drop(code, reset):
    label, statement = re.match(r"((?:[\w']+\s*,\s*)*[\w']+\s*:\s+)?(.*)", code).groups()
    span = assignment_span(statement)
    if span and statement[span[0]:span[1]] == "<=" and statement.endswith(";") \
            and not statement.startswith(("if", "else")):
        lhs = statement[:span[0]].rstrip()
        if statement[span[1]:].strip() != lhs + ";":
            return f"{label or ''}{lhs} <= {lhs};"
    return None


OPERATORS = [
    ("equality", op_equality),
    ("relation", op_relation),
    ("logic", op_logic),
    ("arith", op_arith),
    ("constant", op_constant),
    ("ternary", op_ternary),
    ("invert", op_invert),
    ("index", op_index),
    ("reset", op_reset),
    ("drop", op_drop),
]


def mutate(text, reset, row):
    """First operator that applies, in the fixed order rotated by the row id."""
    code = code_of(text).strip()
    for step in range(len(OPERATORS)):
        name, operator = OPERATORS[(row + step) % len(OPERATORS)]
        new = operator(code, reset)
        if new and new != code:
            return code, new, name
    return None


# UNITS AND TESTS
def unit_of_files(root):
    owner = {"rtl/bfh_core.sv": "core"}
    unit_dir = os.path.join(root, "dv/unit")
    for unit in sorted(os.listdir(unit_dir)):
        listing = os.path.join(unit_dir, unit, "files.f")
        if os.path.exists(listing):
            with open(listing, encoding="utf-8") as handle:
                for entry in handle.read().split():
                    if entry.startswith("rtl/units/"):
                        owner.setdefault(entry, unit)
    return owner


def core_test(code):
    for pattern, test in (("retx|reply", "top-retx"), ("key", "top-keys"),
                          ("gap|reorder|full", "top-loss_peer"), ("pass|verdict", "top-auth")):
        if re.search(pattern, code, re.I):
            return test
    return "top-basic"


def random_source(path, label):
    with open(path, "wb") as handle:
        for block in range(8192):
            handle.write(hashlib.sha256(f"{label}/{block}".encode()).digest())


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", default=".", help="tree to draw from")
    parser.add_argument("--table", default="dv/mutants/table.csv")
    parser.add_argument("--control", type=int, default=15)
    parser.add_argument("--data", type=int, default=15)
    args = parser.parse_args()

    rows = []
    if os.path.exists(args.table):
        with open(args.table, encoding="utf-8") as handle:
            rows = list(csv.DictReader(line for line in handle if not line.startswith("#")))
    taken = {(row["file"], row["old"]) for row in rows}

    owner = unit_of_files(args.root)
    pool = []
    for path in sorted(owner):
        if path.endswith("bfh_aes_sbox.sv") or not os.path.exists(os.path.join(args.root, path)):
            continue
        for number, text, reset in candidates(args.root, path):
            code = code_of(text).strip()
            if (path, code) not in taken and mutate(text, reset, 0):
                kind = "control" if is_control(code) else "data"
                pool.append(f"{path}:{number}:{kind}:{owner[path]}:{int(reset)}")

    # DRAW
    # Later draws take a new random source, so they add rows and change none.
    with tempfile.TemporaryDirectory() as scratch:
        source = os.path.join(scratch, "random")
        # Dropped rows would bring a row count back to an earlier value, so the
        # next free id joins the label once ids and count part.
        first_id = max((int(row["id"]) for row in rows), default=0) + 1
        label = f"{SEED}/{len(rows)}"
        if first_id != len(rows) + 1:
            label += f"/{first_id}"
        random_source(source, label)
        shuffled = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(pool) + "\n",
                                  capture_output=True, text=True, check=True).stdout.split()

    quota = {"control": args.control, "data": args.data}
    per_unit = {}
    for row in rows:
        unit = owner.get(row["file"], "core")
        per_unit[unit] = per_unit.get(unit, 0) + 1
    picks = []
    for first_pass in (True, False):
        for entry in shuffled:
            path, number, kind, unit, reset = entry.split(":")
            count = per_unit.get(unit, 0)
            if entry in picks or quota[kind] == 0 or count >= CAP_PER_UNIT or (first_pass and count):
                continue
            picks.append(entry)
            quota[kind] -= 1
            per_unit[unit] = count + 1

    # TABLE
    next_id = max((int(row["id"]) for row in rows), default=0) + 1
    for entry in picks:
        path, number, kind, unit, reset = entry.split(":")
        with open(os.path.join(args.root, path), encoding="utf-8") as handle:
            text = handle.read().splitlines()[int(number) - 1]
        old, new, operator = mutate(text, reset == "1", next_id)
        test = core_test(old) if unit == "core" else f"unit-{unit}"
        rows.append(dict(id=next_id, file=path, line=number, old=old, new=new, **{"class": kind},
                         test=test, operator=operator, note=""))
        next_id += 1

    with open(args.table, "w", encoding="utf-8", newline="") as handle:
        handle.write("\n".join(HEADER) + "\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)
    print(f"{len(pool)} candidate lines, {len(picks)} drawn, {len(rows)} rows in {args.table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
