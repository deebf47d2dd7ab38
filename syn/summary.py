#!/usr/bin/env python3
# ============================================================================
# summary.py  Slack, cells and area per unit from synthesis
# ============================================================================

import argparse
import math
import re
import sys
from pathlib import Path


class ReportError(Exception):
    pass


def read_text(folder, name):
    path = folder / name
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    return path.read_text()


# ----------------------------------------------------------------------------
# Report readers
# ----------------------------------------------------------------------------
def read_results(folder):
    """results.txt holds lines of a key and a number, such as 'worst slack -12.5'."""
    values = {}
    for line in read_text(folder, "results.txt").splitlines():
        match = re.match(r"^([a-z ]+?)\s+(-?[0-9.]+)$", line.strip())
        if match:
            values[match.group(1)] = float(match.group(2))
    for key in ("cells", "registers", "area", "worst slack", "total negative slack"):
        if key not in values:
            raise ReportError(f"results.txt has no '{key}'")
    return values


def read_clock_estimate(folder):
    """clock_estimate.txt holds 'period P', 'slack S' and 'relaxed yes|no'."""
    values = {}
    for line in read_text(folder, "clock_estimate.txt").splitlines():
        words = line.split()
        if len(words) == 2:
            values[words[0]] = words[1]
    try:
        return float(values["period"]), float(values["slack"]), values["relaxed"]
    except (KeyError, ValueError) as error:
        raise ReportError(f"clock_estimate.txt cannot be read: {error}")


def read_units(folder):
    """units.txt gives 'INSTANCE CELLS AREA' for each top-level instance, and
    the same for the cells of the top module itself under its name."""
    units = {}
    for line in read_text(folder, "units.txt").splitlines():
        words = line.split()
        try:
            units[words[0]] = (int(words[1]), float(words[2]))
        except (IndexError, ValueError):
            raise ReportError(f"units.txt: cannot read '{line}'")
    if not units:
        raise ReportError("units.txt lists no unit")
    return units


ENDPOINT = re.compile(r"^Endpoint (\S+), slack (\S+), from (\S+)$")


def read_endpoints(folder):
    """endpoints.txt has one line per endpoint, worst first:
    'Endpoint END, slack SLACK, from START'."""
    endpoints = []
    for line in read_text(folder, "endpoints.txt").splitlines():
        match = ENDPOINT.match(line)
        if not match:
            raise ReportError(f"endpoints.txt: cannot read '{line}'")
        endpoints.append((match.group(1), float(match.group(2)), match.group(3)))
    if not endpoints:
        raise ReportError("endpoints.txt lists no endpoint")
    return endpoints


def read_paths(folder):
    """paths.txt holds full paths, each opened by 'Endpoint END, slack SLACK'
    and 'Startpoint START, ...', with one line per cell arc
    ('INSTANCE/IN -> OUT (CELL) NET'). The logic depth counts the arcs but
    the one that launches from the start point."""
    depths = {}
    end = start = None
    arcs = []
    text = read_text(folder, "paths.txt")

    def close():
        if end is None:
            return
        launch = 1 if arcs and arcs[0] == start else 0
        depths[end] = len(arcs) - launch

    for line in text.splitlines():
        header = re.match(r"^Endpoint (\S+), slack \S+$", line)
        if header:
            close()
            end, start, arcs = header.group(1), None, []
            continue
        begin = re.match(r"^Startpoint (\S+),", line)
        if begin:
            start = begin.group(1)
            continue
        arc = re.search(r"\s(\S+) -> \S+ \(", line)
        if arc:
            arcs.append(arc.group(1))
    close()
    return depths


# ----------------------------------------------------------------------------
# Grouping
# ----------------------------------------------------------------------------
def unit_of(end, start, top):
    """The top-level instance that holds the end point, or the start point
    for a path to an output port. A pin name has one slash more than the
    name of its cell."""
    for name in (end, start):
        parts = name.split("/")
        if len(parts) > 2:
            return parts[0]
        if len(parts) == 2:
            return top
    return top


def family_of(start, end):
    return re.sub(r"\[[0-9]+\]", "[*]", f"{start} {end}")


def readable(name):
    """Drops the register cell suffix and pin, as in q[3]$_DFF_P_/CLK."""
    return re.sub(r"\$_[A-Z0-9_]+_/[A-Za-z_]+$", "", name)


def format_slack(value):
    return "none" if value is None else f"{value:.1f}"


# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------
def summarize(folder, top, flat):
    results = read_results(folder)
    period, estimate_slack, relaxed = read_clock_estimate(folder)
    units = read_units(folder)
    endpoints = read_endpoints(folder)
    depths = read_paths(folder)

    unit_worst = {}
    unit_failing = {}
    families = {}
    for end, slack, start in endpoints:
        unit = unit_of(end, start, top)
        if not flat and unit == top and "/" in end and "." in end.split("/")[0]:
            raise ReportError(f"{end} lies in a unit that was flattened into the top; "
                              "keep its module as a unit")
        if unit not in unit_worst:
            unit_worst[unit] = (slack, end)
        if slack < 0:
            unit_failing[unit] = unit_failing.get(unit, 0) + 1
            key = family_of(start, end)
            if key not in families:
                families[key] = {"unit": unit, "slack": slack, "start": start,
                                 "end": end, "count": 0}
            families[key]["count"] += 1

    failing = sum(unit_failing.values())
    worst_report = endpoints[0][1]
    if not math.isclose(worst_report, results["worst slack"], abs_tol=0.01):
        raise ReportError("worst endpoint and results.txt disagree on the worst slack")

    # Unit rows
    total_cells = sum(cells for cells, area in units.values())
    total_area = sum(area for cells, area in units.values())
    if total_cells != int(results["cells"]) or \
            not math.isclose(total_area, results["area"], rel_tol=1e-5):
        raise ReportError("unit counts do not add up to the design's")
    for unit in unit_worst:
        if unit not in units:
            raise ReportError(f"endpoints.txt names {unit}, which units.txt lacks")

    # Representative paths
    for unit, (slack, end) in unit_worst.items():
        if end not in depths:
            raise ReportError(f"paths.txt has no path to {end}")
    listed = [family for family in families.values() if family["end"] in depths]
    if failing and not listed:
        raise ReportError("paths.txt has no path of a failing family")

    lines = []
    lines.append(f"Synthesis of {top}, slow corner, clock period {period:g} ps")
    lines.append("")
    lines.append(f"{'Worst setup slack, timing report':38}{worst_report:12.1f} ps")
    lines.append(f"{'Worst setup slack, layout estimate':38}{estimate_slack:12.1f} ps")
    lines.append(f"{'Total negative slack':38}{results['total negative slack']:12.1f} ps")
    lines.append(f"{'Failing endpoints':38}{failing:12d}")
    lines.append(f"{'Clock relaxed by synthesis':38}{relaxed:>12}")
    lines.append(f"{'Cells':38}{int(results['cells']):12d}")
    lines.append(f"{'Registers':38}{int(results['registers']):12d}")
    lines.append(f"{'Area':38}{results['area']:12.1f} um2")
    lines.append("")
    lines.append("Units")
    lines.append(f"{'Instance':20}{'Cells':>10}{'Area um2':>12}{'Worst ps':>11}{'Failing':>10}")
    for unit in sorted(units, key=lambda name: (name == top, name)):
        cells, area = units[unit]
        worst = unit_worst.get(unit, (None, None))[0]
        label = f"{top} (own)" if unit == top else unit
        lines.append(f"{label:20}{cells:10d}{area:12.1f}"
                     f"{format_slack(worst):>11}{unit_failing.get(unit, 0):10d}")
    lines.append("")

    lines.append("Failing path families, worst first")
    if not families:
        lines.append("none")
    for family in sorted(families.values(), key=lambda item: item["slack"]):
        depth = depths.get(family["end"])
        lines.append("")
        lines.append(f"  unit {family['unit']}, slack {family['slack']:.1f} ps, "
                     f"logic depth {depth if depth is not None else 'not reported'}, "
                     f"{family['count']} endpoints")
        lines.append(f"    from {readable(family['start'])}")
        lines.append(f"    to   {readable(family['end'])}")
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--flat", action="store_true",
                        help="no unit was kept, so every endpoint belongs to the top")
    parser.add_argument("folder", type=Path)
    arguments = parser.parse_args()
    try:
        text = summarize(arguments.folder, arguments.top, arguments.flat)
    except ReportError as error:
        print(f"summary: {error}", file=sys.stderr)
        return 1
    (arguments.folder / "summary.txt").write_text(text)
    sys.stdout.write(text.split("\nFailing path families")[0] + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
