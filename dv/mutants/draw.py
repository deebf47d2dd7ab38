#!/usr/bin/env python3
# ============================================================================
# draw.py  Draw one-line RTL faults into the mutant table
# ============================================================================
"""Draws mutant lines with shuf and appends them to dv/mutants/mutants.tsv.

Usage: draw.py --count N --seed S [--kind control|data] [UNIT=TEST ...]
               [--lines FILE:RANGES=TEST ...]

UNIT is the file stem of an RTL unit (hce_regs covers rtl/hce_regs*.v) and
TEST the make target that must kill its mutants. --lines restricts the draw to
line ranges of one file, for example rtl/hce_tap_window.v:56-64,89-105=TEST.
Half of the lines are drawn from control logic and half from datapath logic,
and a half that runs short is made up from the other. --kind draws from one
class only, to restore the control share after rows have left. Rows already
in the table are kept, and their lines are never drawn again. New ids
continue from the highest id in the table.
"""

import argparse
import hashlib
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
HEADER = "id\tfile\tline\tclass\toperator\told\tnew\ttest\n"

# ----------------------------------------------------------------------------
# Fault operators, tried in this order on a drawn line
# ----------------------------------------------------------------------------
OPERATORS = [
    ("eq_to_ne", r"==", "!="),
    ("ne_to_eq", r"!=", "=="),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("ge_to_gt", r">=", ">"),
    ("gt_to_ge", r"(?<![->])>(?![>=])", ">="),
    ("lt_to_le", r"(?<![<])<(?![<=])", "<="),
    ("plus_to_minus", r"(?<![+])\+(?![+:])", "-"),
    ("minus_to_plus", r"(?<![-])-(?![-:>])", "+"),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("drop_not", r"!(?!=)", ""),
    ("drop_invert", r"~(?![&|^])", ""),
    ("bitand_to_bitor", r"(?<![&])&(?![&])", "|"),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case|valid|ready|en|enable|state|sel|apply|commit|ack|req|"
    r"pending|busy|late|clear|load|mask|we|wr_en|rd_en|flag|count)\w*", re.I)
SKIP = re.compile(r"^\s*(//|input|output|inout|wire|reg|localparam|parameter|"
                  r"module|endmodule|`|\*|/\*|integer|genvar|end\b|else\s*$|for\b)")
# A net declared with its assignment is logic, unless it only sinks unused bits
# for lint
NET_ASSIGN = re.compile(r"^\s*wire\b(?!.*\bunused_)[^=;]*?(?<![=!<>])=(?!=)")
LINT_SINK = re.compile(r"^\s*wire\b[^=;]*\bunused_\w*\s*=")
# Generate blocks and replication counts are left alone
SKIP_ANYWHERE = re.compile(r"begin\s*:|\{\s*\(?[\w\s*+-]+\)?\s*\{")


def code_part(line):
    return line.split("//", 1)[0]


def masked(text):
    """Blanks bit selects and replication counts, whose arithmetic only
    moves a slice and rarely elaborates once changed."""
    out = []
    depth = 0
    for char in text:
        if char == "[":
            depth += 1
        if depth:
            out.append("\0")
        else:
            out.append(char)
        if char == "]" and depth:
            depth -= 1
    return "".join(out)


def find(pattern, text):
    return re.search(pattern, masked(text))


def substitute(pattern, new, text):
    match = find(pattern, text)
    return text[:match.start()] + new + text[match.end():]


def split_target(code):
    """The left part kept intact and the right part searched for operators.
    Nonblocking assignments use <=, so the search starts after it, and after
    the = of a net declaration."""
    declared = NET_ASSIGN.match(code)
    if declared:
        return code[:declared.end()], code[declared.end():]
    if "<=" in code:
        head, tail = code.split("<=", 1)
        return head + "<=", tail
    return "", code


def candidates(path, lines=None):
    rows = []
    in_sink = False
    for number, line in enumerate(path.read_text().splitlines(), 1):
        code = code_part(line)

        # A lint sink that runs over several lines drives nothing
        if in_sink or LINT_SINK.match(code):
            in_sink = ";" not in code
            continue

        if lines is not None and number not in lines:
            continue
        if not code.strip() or SKIP_ANYWHERE.search(code):
            continue
        if SKIP.match(code) and not NET_ASSIGN.match(code):
            continue
        target = split_target(code)[1]
        for name, pattern, new in OPERATORS:
            if find(pattern, target):
                kind = "control" if CONTROL_WORDS.search(code) else "data"
                rows.append((number, kind, name, pattern, new))
                break
    return rows


def shuffled(items, seed):
    """Shuffles with shuf, its random bytes a SHA-256 stream of the seed.
    The repeated ASCII digits of the seed leave most bits of every byte
    fixed, which kept the shuffle close to the pool's own order, so the
    units listed first took nearly every row."""
    source = b"".join(hashlib.sha256(f"{seed}:{block}".encode()).digest()
                      for block in range(2048))
    source_file = ROOT / "build" / "mutants" / "shuf.seed"
    source_file.parent.mkdir(parents=True, exist_ok=True)
    source_file.write_bytes(source)
    text = "\n".join(items) + "\n"
    out = subprocess.run(["shuf", f"--random-source={source_file}"],
                         input=text, text=True, check=True,
                         capture_output=True).stdout
    return [line for line in out.splitlines() if line]


def line_ranges(text):
    """FILE:FIRST-LAST,...=TEST as the file, its line numbers and the test."""
    place, _, test = text.rpartition("=")
    relative, _, ranges = place.partition(":")
    if not (test and relative and ranges):
        raise argparse.ArgumentTypeError(f"expected FILE:FIRST-LAST=TEST, got {text}")
    lines = set()
    for item in ranges.split(","):
        first, _, last = item.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return relative, lines, test


def given_ids(existing):
    """Ids of the rows in the table and of every row its history has held,
    so that the id of a row that left is not given again."""
    ids = {int(row.split("\t")[0][1:]) for row in existing}
    history = subprocess.run(
        ["git", "log", "-p", "--format=", "--", str(TABLE.relative_to(ROOT))],
        cwd=ROOT, check=True, capture_output=True, text=True).stdout
    ids.update(int(found) for found in re.findall(r"^[+-]M(\d+)\t", history, re.M))
    return ids


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--lines", type=line_ranges, action="append", default=[])
    parser.add_argument("--kind", choices=["control", "data"])
    parser.add_argument("units", nargs="*")
    args = parser.parse_args()
    if not args.units and not args.lines:
        parser.error("give UNIT=TEST or --lines")

    sources = []
    for item in args.units:
        unit, test = item.split("=", 1)
        for path in sorted((ROOT / "rtl").glob(f"{unit}*.v")):
            sources.append((path, None, test))
    for relative, lines, test in args.lines:
        sources.append((ROOT / relative, lines, test))

    existing = []
    if TABLE.exists():
        existing = TABLE.read_text().splitlines()[1:]
    taken = {(row.split("\t")[1], row.split("\t")[2]) for row in existing}

    pool = {"control": [], "data": []}
    for path, lines, test in sources:
        relative = str(path.relative_to(ROOT))
        for number, kind, name, pattern, new in candidates(path, lines):
            if (relative, str(number)) in taken:
                continue
            if args.kind and kind != args.kind:
                continue
            pool[kind].append(f"{relative}:{number}:{name}:{test}")

    control = shuffled(pool["control"], args.seed) if pool["control"] else []
    data = shuffled(pool["data"], args.seed) if pool["data"] else []
    take_control = min(len(control), max(args.count // 2, args.count - len(data)))
    take_data = min(len(data), args.count - take_control)
    picked = control[:take_control] + data[:take_data]

    # Removed rows leave gaps, and their ids are never given again
    next_id = max(given_ids(existing), default=0) + 1
    rows = []
    for item in picked:
        relative, number, name, test = item.split(":")
        pattern, new = next((p, n) for o, p, n in OPERATORS if o == name)
        line = (ROOT / relative).read_text().splitlines()[int(number) - 1]
        code = code_part(line)
        head, tail = split_target(code)
        mutated = head + substitute(pattern, new, tail)
        kind = "control" if CONTROL_WORDS.search(code) else "data"
        rows.append(f"M{next_id:02d}\t{relative}\t{number}\t{kind}\t{name}\t"
                    f"{code.strip()}\t{mutated.strip()}\t{test}\n")
        next_id += 1

    if not TABLE.exists():
        TABLE.write_text(HEADER)
    with TABLE.open("a") as table:
        table.writelines(rows)
    print(f"added {len(rows)} rows to {TABLE.relative_to(ROOT)}")
    return 0 if len(rows) == args.count else 1


if __name__ == "__main__":
    sys.exit(main())
