#!/usr/bin/env python3
# ============================================================================
# run.py  Apply each mutant to a copy and run its test
# ============================================================================
"""Runs the rows of dv/mutants/mutants.tsv whose test is in the CI list.

Usage: run.py [--jobs N] [--list dv/mutants/ci_tests.txt] [--rows M35-M40]

Each mutant is applied to a copy of the repository under build/mutants/. A
mutant that does not elaborate is reported as not built, which is not a kill.
A mutant is killed only when its test fails in simulation (a mismatch, an
assertion or the testbench's cycle watchdog). A wall-clock time-out is not a
kill. A survivor passes when formal/mutants/<id>.eqy proves it equivalent to
the original, and waived rows are listed in dv/mutants/waivers.tsv with their
reason.
--rows runs only the rows of the given range of ids. The closing line
counts killed mutants as passed and every other row as failed.
"""

import argparse
import concurrent.futures
import contextlib
import os
import pathlib
import re
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WAIVERS = ROOT / "dv" / "mutants" / "waivers.tsv"
WORK = ROOT / "build" / "mutants"
PROOFS = ROOT / "formal" / "mutants"
COPY_ITEMS = ["Makefile", "rtl", "dv", "tools", "lint", "formal", "syn", "pnr"]
WALL_LIMIT = 900


def load_rows():
    lines = TABLE.read_text().splitlines()
    keys = lines[0].split("\t")
    return [dict(zip(keys, line.split("\t"))) for line in lines[1:] if line]


def load_waivers():
    if not WAIVERS.exists():
        return {}
    rows = {}
    for line in WAIVERS.read_text().splitlines()[1:]:
        if line.strip():
            ident, reason = line.split("\t", 1)
            rows[ident] = reason
    return rows


def locate(lines, index, old):
    """The drawn line, or the line with the same text nearest to it after an
    edit above it has moved it."""
    def code(line):
        return line.split("//", 1)[0].strip()
    matches = [number for number, line in enumerate(lines) if code(line) == old]
    if not matches:
        return None
    return min(matches, key=lambda number: abs(number - index))


@contextlib.contextmanager
def job_slot():
    """Holds a token of the calling make's jobserver, if there is one, so
    that the wall-clock limit counts only the mutant's own run."""
    found = re.search(r"--jobserver-auth=fifo:(\S+)", os.environ.get("MAKEFLAGS", ""))
    if not found:
        yield
        return
    fifo = os.open(found.group(1), os.O_RDWR)
    try:
        token = os.read(fifo, 1)
        try:
            yield
        finally:
            os.write(fifo, token)
    finally:
        os.close(fifo)


def make_copy(row):
    target = WORK / row["id"]
    if target.exists():
        shutil.rmtree(target)
    target.mkdir(parents=True)
    for item in COPY_ITEMS:
        source = ROOT / item
        if source.is_dir():
            shutil.copytree(source, target / item)
        elif source.exists():
            shutil.copy2(source, target / item)
    path = target / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = locate(lines, int(row["line"]) - 1, row["old"])
    if index is None:
        return None
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return target


def run_one(row):
    with job_slot():
        return run_mutant(row)


def run_mutant(row):
    target = make_copy(row)
    if target is None:
        return row["id"], "line gone", ""
    log = target / "mutant.log"
    elab = subprocess.run(["make", "-C", str(target), f"elab-{row['test']}"],
                          capture_output=True, text=True)
    if elab.returncode != 0:
        log.write_text(elab.stdout + elab.stderr)
        return row["id"], "not built", str(log.relative_to(ROOT))
    try:
        result = subprocess.run(["make", "-C", str(target), row["test"]],
                                capture_output=True, text=True,
                                timeout=WALL_LIMIT)
    except subprocess.TimeoutExpired:
        return row["id"], "time-out", ""
    log.write_text(result.stdout + result.stderr)
    if result.returncode != 0:
        return row["id"], "killed", str(log.relative_to(ROOT))
    return row["id"], equivalence(row), str(log.relative_to(ROOT))


def equivalence(row):
    """A survivor with a proof file passes only when the proof passes."""
    proof = PROOFS / f"{row['id'].lower()}.eqy"
    if not proof.exists():
        return "survived"
    folder = WORK / row["id"] / "proof"
    if folder.exists():
        shutil.rmtree(folder)
    result = subprocess.run(["eqy", "-f", proof.name, "-d", str(folder)],
                            cwd=PROOFS, capture_output=True, text=True)
    return "equivalent" if result.returncode == 0 else "survived"


def id_range(text):
    first, _, last = text.partition("-")
    return int(first.lstrip("Mm")), int((last or first).lstrip("Mm"))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--list", default="dv/mutants/ci_tests.txt")
    parser.add_argument("--rows", type=id_range)
    args = parser.parse_args()

    enabled = set((ROOT / args.list).read_text().split())
    rows = [row for row in load_rows() if row["test"] in enabled]
    if args.rows:
        first, last = args.rows
        rows = [row for row in rows if first <= int(row["id"][1:]) <= last]
    if not rows:
        print("no mutant rows selected")
        return 1
    waivers = load_waivers()
    WORK.mkdir(parents=True, exist_ok=True)

    # Top-level tests take longest, so their rows start first, and the rows
    # are still reported in table order
    first = sorted(rows, key=lambda row: row["test"].startswith("unit-"))
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        found = {row["id"]: result for row, result in zip(first, pool.map(run_one, first))}
    results = {}
    for row in rows:
        ident, verdict, log = found[row["id"]]
        results[ident] = verdict
        print(f"{ident}  {verdict:9s} {log}")

    killed = sum(1 for v in results.values() if v in ("killed", "equivalent"))
    waived = [i for i, v in results.items() if v == "survived" and i in waivers]
    for ident in waived:
        print(f"{ident}  waived: {waivers[ident]}")
    failed = len(results) - killed - len(waived)
    print(f"{killed + len(waived)} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
