#!/usr/bin/env python3
# ============================================================================
# report.py  Results table of the unit layouts
# ============================================================================

import argparse
import pathlib
import re
import sys

SIGNOFF_LINES = [
    ("slack", re.compile(r"slack (\w+) (setup|hold) worst (-?[\d.]+) total (-?[\d.]+)$")),
    ("reset", re.compile(r"reset (\w+) (recovery|removal) worst (-?[\d.]+)$")),
    ("untimed", re.compile(r"reset (\w+) (recovery|removal) untimed$")),
    ("no_reset", re.compile(r"reset none$")),
    ("nets", re.compile(r"nets (\d+) routed (\d+)$")),
    ("cells", re.compile(r"cells (\d+) macros (\d+)$")),
]
CORNERS = ("WC", "BC")
DRC_COUNT = re.compile(r"\[INFO DRT-0199\]\s+Number of violations = (\d+)\.")
EQ_RESULT = re.compile(r"equivalence exit (\d+)$")
RESET_EXCEPTION = re.compile(r"set_false_path.*rst_n")
DEF_UNITS = re.compile(r"^UNITS DISTANCE MICRONS (\d+) ;", re.M)
DIE_AREA = re.compile(r"^DIEAREA \( (-?\d+) (-?\d+) \) \( (-?\d+) (-?\d+) \) ;", re.M)


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    return path.read_text()


def parse_signoff(path):
    result = {"slack": {}, "reset": {}, "untimed": [], "no_reset": False}
    for line in read(path).splitlines():
        for kind, pattern in SIGNOFF_LINES:
            match = pattern.match(line)
            if match:
                break
        else:
            raise ReportError(f"{path}: cannot read '{line}'")
        if kind == "slack":
            result["slack"][(match[1], match[2])] = float(match[3])
        elif kind == "reset":
            result["reset"][(match[1], match[2])] = float(match[3])
        elif kind == "untimed":
            result["untimed"].append(f"{match[1]} {match[2]}")
        elif kind == "no_reset":
            result["no_reset"] = True
        elif kind == "nets":
            result["nets"], result["routed"] = int(match[1]), int(match[2])
        else:
            result["cells"], result["macros"] = int(match[1]), int(match[2])
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if (corner, check) not in result["slack"]:
                raise ReportError(f"{path}: no {check} slack at {corner}")
    for key in ("nets", "cells"):
        if key not in result:
            raise ReportError(f"{path}: no {key} line")
    return result


def die_size(path):
    text = read(path)
    units = DEF_UNITS.search(text)
    area = DIE_AREA.search(text)
    if not units or not area:
        raise ReportError(f"{path}: no die area")
    scale = int(units[1])
    width = (int(area[3]) - int(area[1])) / scale
    height = (int(area[4]) - int(area[2])) / scale
    return f"{width:.0f} x {height:.0f}"


def unit_row(unit_dir):
    unit = unit_dir.name
    flow = unit_dir / "flow"
    reports = flow / "reports" / "asap7" / unit / "base"
    results = flow / "results" / "asap7" / unit / "base"
    logs = flow / "logs" / "asap7" / unit / "base"
    signoff = parse_signoff(reports / "6_signoff.rpt")
    failures = []

    # Router DRC from the last iteration and its marker file
    counts = DRC_COUNT.findall(read(logs / "5_2_route.log"))
    if not counts:
        raise ReportError(f"{logs / '5_2_route.log'}: no violation count")
    drc = int(counts[-1])
    markers = read(reports / "5_route_drc.rpt").count("violation type")
    if drc or markers:
        failures.append("DRC")

    if signoff["routed"] != signoff["nets"]:
        failures.append("unrouted nets")

    for (corner, check), slack in signoff["slack"].items():
        if slack < 0:
            failures.append(f"{check} at {corner}")

    # The reset exception must be gone from the SDC of every step after
    # placement, and a unit with a reset input must show recovery and removal
    has_reset = re.search(r"^\s*input\s+rst_n\s*;", read(results / "6_final.v"), re.M)
    # The exception must be read in the placement SDC and gone after it
    for sdc in ("3_place.sdc", "4_cts.sdc", "5_1_grt.sdc", "6_1_fill.sdc", "6_final.sdc"):
        text = read(results / sdc).replace("\\\n", " ")
        found = bool(RESET_EXCEPTION.search(text))
        if sdc == "3_place.sdc":
            if has_reset and not found:
                raise ReportError(f"{results / sdc}: no reset exception before the tree")
        elif found:
            failures.append(f"reset exception in {sdc}")
    if has_reset:
        if signoff["no_reset"] or signoff["untimed"]:
            failures.append("reset untimed")
        for key, slack in signoff["reset"].items():
            if slack < 0:
                failures.append(f"{key[1]} at {key[0]}")
        reset_text = ", ".join(
            f"{signoff['reset'][(corner, check)]:.0f}"
            for corner in CORNERS for check in ("recovery", "removal")
            if (corner, check) in signoff["reset"]) or "untimed"
    else:
        if not signoff["no_reset"]:
            raise ReportError(f"{unit}: reset lines without a reset input")
        reset_text = "no reset"

    match = EQ_RESULT.match(read(unit_dir / "eq" / "result.txt").strip())
    if not match:
        raise ReportError(f"{unit_dir / 'eq' / 'result.txt'}: cannot read it")
    equal = int(match[1])
    if equal != 0:
        failures.append("equivalence")

    slack = signoff["slack"]
    row = [
        unit,
        die_size(results / "6_final.def"),
        f"{signoff['cells']:,}",
        str(signoff["macros"]),
        f"{slack[('WC', 'setup')]:.0f}",
        f"{slack[('WC', 'hold')]:.0f}",
        f"{slack[('BC', 'setup')]:.0f}",
        f"{slack[('BC', 'hold')]:.0f}",
        reset_text,
        str(drc),
        f"{signoff['routed']:,} of {signoff['nets']:,}",
        "equal" if equal == 0 else f"exit {equal}",
        "pass" if not failures else "fail: " + ", ".join(failures),
    ]
    return row, failures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("units", nargs="+", type=pathlib.Path)
    args = parser.parse_args()

    header = ["Unit", "Die um", "Cells", "Macros", "WC setup ps", "WC hold ps", "BC setup ps",
              "BC hold ps", "Reset recovery, removal ps (WC, BC)", "DRC", "Routed nets",
              "Equivalence", "Result"]
    rows = []
    status = 0
    for unit_dir in args.units:
        try:
            row, failures = unit_row(unit_dir)
        except ReportError as error:
            row = [unit_dir.name] + [""] * (len(header) - 2) + [f"fail: {error}"]
            failures = [str(error)]
        rows.append(row)
        if failures:
            status = 1

    lines = ["| " + " | ".join(header) + " |", "|" + "---|" * len(header)]
    lines += ["| " + " | ".join(row) + " |" for row in rows]
    print("\n".join(lines))
    return status


if __name__ == "__main__":
    sys.exit(main())
