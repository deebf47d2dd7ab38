#!/usr/bin/env python3
# ============================================================================
# report.py  RTL line, branch and cover point report
# ============================================================================

import argparse
import fnmatch
import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]

# Files are grouped by name, and a file matching no prefix is the top
UNIT_PREFIXES = (
    ("hce_tap_", "tap_ctrl"),
    ("hce_delay_", "delay_mem"),
    ("hce_farrow_", "farrow_bank"),
    ("hce_comb", "combiner"),
    ("hce_regs", "regs"),
    ("hce_seq", "seq"),
    ("hce_noise", "noise"),
    ("hce_ram_", "common"),
    ("hce_csa", "common"),
    ("hce_sync", "common"),
    ("hce_reset_sync", "common"),
)

KINDS = ("block", "case", "if", "elsif", "else", "cond_then", "cond_else")


class ReportError(Exception):
    pass


# ============================================================================
# Coverage data
# ============================================================================
def parse_key(key):
    fields = {}
    for item in key.split("\x01"):
        if not item:
            continue
        name, separator, value = item.partition("\x02")
        if not separator:
            raise ReportError(f"bad key field {item!r}")
        fields[name] = value
    return fields


def parse_lines(text):
    lines = set()
    for part in text.split(","):
        if not part:
            continue
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def read_points(path):
    """Points of one coverage data file, each with its count."""
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    points = []
    text = path.read_text(encoding="utf-8", errors="replace")
    for number, line in enumerate(text.splitlines(), 1):
        if not line or line.startswith("#"):
            continue
        match = pattern.match(line)
        if not match:
            raise ReportError(f"{path}:{number}: not a coverage record")
        fields = parse_key(match.group(1))
        for name in ("f", "l", "t", "o"):
            if name not in fields:
                raise ReportError(f"{path}:{number}: record without field {name}")
        points.append({
            "file": fields["f"],
            "line": int(fields["l"]),
            "column": int(fields.get("n", "0")),
            "type": fields["t"],
            "kind": fields["o"],
            "lines": parse_lines(fields.get("S", "")) or {int(fields["l"])},
            "scope": fields.get("h", ""),
            "count": int(match.group(2)),
        })
    if not points:
        raise ReportError(f"{path}: no coverage records")
    return points


def relative(name):
    path = pathlib.Path(name)
    if path.is_absolute():
        try:
            return path.resolve().relative_to(ROOT).as_posix()
        except ValueError:
            return path.as_posix()
    return path.as_posix()


def merge_scopes(points):
    """One point per source position, hit when any instance or build hit it.

    Each testbench files its points under its own hierarchy, so the same
    RTL statement appears once per build and is merged here.
    """
    merged = {}
    for point in points:
        key = (relative(point["file"]), point["line"], point["column"], point["type"],
               point["kind"])
        if key in merged:
            merged[key]["count"] += point["count"]
            merged[key]["lines"] |= point["lines"]
        else:
            merged[key] = dict(point, file=key[0], lines=set(point["lines"]))
    return list(merged.values())


# ============================================================================
# Exclusions
# ============================================================================
def read_exclusions(path):
    entries = []
    for number, raw in enumerate(path.read_text(encoding="utf-8").splitlines(), 1):
        text = raw.strip()
        if not text or text.startswith("#"):
            continue
        parts = text.split(None, 2)
        if len(parts) < 3 or len(parts[2].split()) < 3:
            raise ReportError(f"{path}:{number}: needs a file, a selector and a written reason")
        name, selector, reason = parts
        kind = None
        if "@" in selector:
            selector, kind = selector.rsplit("@", 1)
            if kind not in KINDS:
                raise ReportError(f"{path}:{number}: unknown point kind {kind}")
        entry = {"where": f"{path.name}:{number}", "file": name, "kind": kind,
                 "reason": reason, "used": 0}
        if selector == "unelaborated":
            entry["unelaborated"] = True
        elif selector.startswith("match:"):
            entry["regex"] = re.compile(selector[len("match:"):])
        else:
            range_match = re.fullmatch(r"(\d+)(?:-(\d+))?", selector)
            if not range_match:
                raise ReportError(f"{path}:{number}: selector {selector!r} is not a line range, "
                                  "match:REGEX or unelaborated")
            low = int(range_match.group(1))
            high = int(range_match.group(2) or low)
            entry["lines"] = set(range(low, high + 1))
        entries.append(entry)
    return entries


def selected_lines(entry, name, sources):
    if entry.get("unelaborated") or not fnmatch.fnmatch(name, entry["file"]):
        return set()
    if "lines" in entry:
        return entry["lines"]
    return {number for number, text in enumerate(sources[name], 1)
            if entry["regex"].search(text)}


def apply_exclusions(points, entries, sources):
    """Marks excluded branch points and removes excluded lines from line points."""
    for point in points:
        point["excluded"] = False
        point["kept"] = set(point["lines"])
        for entry in entries:
            if entry["kind"] and entry["kind"] != point["kind"]:
                continue
            chosen = selected_lines(entry, point["file"], sources)
            if not chosen:
                continue
            if point["type"] == "branch" and point["line"] in chosen:
                point["excluded"] = True
                entry["used"] += 1
            elif point["type"] == "line" and point["kept"] & chosen:
                point["kept"] -= chosen
                entry["used"] += 1


# ============================================================================
# Figures
# ============================================================================
# Lines: a source line counts once if one of Verilator's line points names
# it (the statements of a block, a case item or an elsif arm), and it is
# covered when every line point naming it was reached.
# Branches: Verilator's branch points, one for each arm of an if, the else
# arm included even where none is written, and one for each arm of ?:.
# Case items and elsif arms are line points in Verilator and count as lines.
def file_figures(points):
    line_hits = {}
    for point in points:
        if point["type"] != "line":
            continue
        for number in point["kept"]:
            line_hits.setdefault(number, []).append(point["count"])
    lines_total = len(line_hits)
    lines_missed = sorted(number for number, counts in line_hits.items() if min(counts) == 0)
    branches = [point for point in points if point["type"] == "branch" and not point["excluded"]]
    branches_missed = sorted((point for point in branches if point["count"] == 0),
                             key=lambda point: (point["line"], point["column"]))
    return {
        "lines": lines_total,
        "lines_hit": lines_total - len(lines_missed),
        "lines_missed": lines_missed,
        "branches": len(branches),
        "branches_hit": len(branches) - len(branches_missed),
        "branches_missed": branches_missed,
    }


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def unit_of(name):
    stem = pathlib.Path(name).name
    for prefix, unit in UNIT_PREFIXES:
        if stem.startswith(prefix):
            return unit
    return "top"


# ============================================================================
# Report
# ============================================================================
def table_row(name, figures):
    return (f"{name:<30} {figures['lines_hit']:>6} / {figures['lines']:<6} "
            f"{percent(figures['lines_hit'], figures['lines']):6.1f} %   "
            f"{figures['branches_hit']:>6} / {figures['branches']:<6} "
            f"{percent(figures['branches_hit'], figures['branches']):6.1f} %")


def add_figures(total, figures):
    for name in ("lines", "lines_hit", "branches", "branches_hit"):
        total[name] = total.get(name, 0) + figures[name]
    return total


def list_sources(lists):
    """The rtl/*.v sources named by the file lists, which set the scope."""
    names = set()
    for path in lists:
        for line in path.read_text(encoding="utf-8").splitlines():
            word = line.split("//", 1)[0].strip()
            if word.startswith("rtl/") and word.endswith(".v") and word.count("/") == 1:
                names.add(word)
    return sorted(names)


def read_built(paths):
    """RTL files that Verilator read, from the dependency files of its builds."""
    built = set()
    for path in paths:
        for word in path.read_text(encoding="utf-8").split():
            if word.endswith(".v"):
                built.add(relative(word))
    if not built:
        raise ReportError("the dependency files name no Verilog source")
    return built


def cover_runs(directory, cover_file):
    """Names of the runs that hit each cover point, from the data of each run."""
    runs = {}
    for path in sorted(directory.glob("*.dat")):
        for point in read_points(path):
            if point["type"] == "user" and relative(point["file"]) == cover_file \
               and point["count"] > 0:
                runs.setdefault(point["kind"], []).append(path.stem)
    return runs


def build_report(points, sources, built, entries, cover_file, minimum, runs):
    rtl_files = sorted(sources)
    by_file = {name: [] for name in rtl_files}
    for point in points:
        if point["file"] in by_file and point["type"] in ("line", "branch"):
            by_file[point["file"]].append(point)
    # A file without procedural code has no line or branch point to miss.
    # Procedural code of a built file without points sits in generate
    # branches that no build elaborated, which an exclusion must name.
    procedural = re.compile(r"^\s*(always\w*|initial)\b")
    has_code = {name: any(procedural.match(text) for text in sources[name]) for name in rtl_files}
    not_built = [name for name in rtl_files if name not in built and has_code[name]]
    unelaborated = []
    for name in rtl_files:
        if name in built and has_code[name] and not by_file[name]:
            entry = next((entry for entry in entries if entry.get("unelaborated")
                          and fnmatch.fnmatch(name, entry["file"])), None)
            if entry:
                entry["used"] += 1
            else:
                unelaborated.append(name)

    out = []
    missed = []
    header = f"{'':<30} {'lines':^23}   {'branches':^23}"
    out.append("RTL line and branch coverage")
    out.append("")
    out.append(header)
    units = {}
    total = {}
    for name in rtl_files:
        if name in not_built:
            out.append(f"{name:<30} not built in any coverage run")
            continue
        if name not in built:
            out.append(f"{name:<30} not built, no procedural code")
            continue
        if not by_file[name] and has_code[name]:
            state = "MISSED" if name in unelaborated else "excluded"
            out.append(f"{name:<30} procedural code not elaborated, {state}")
            continue
        if not by_file[name]:
            out.append(f"{name:<30} no procedural code")
            continue
        figures = file_figures(by_file[name])
        out.append(table_row(name, figures))
        add_figures(units.setdefault(unit_of(name), {}), figures)
        add_figures(total, figures)
        source = sources[name]
        for number in figures["lines_missed"]:
            missed.append(f"{name}:{number}: line    {source[number - 1].strip()}")
        for point in figures["branches_missed"]:
            missed.append(f"{name}:{point['line']}: {point['kind']:<9}"
                          f"{source[point['line'] - 1].strip()}")

    out.append("")
    out.append(header)
    for unit in sorted(units):
        out.append(table_row(unit, units[unit]))
    out.append(table_row("all RTL", total))

    # Cover points of the test plan
    cover = {}
    for point in points:
        if point["type"] == "user" and point["file"] == cover_file:
            cover[point["kind"]] = cover.get(point["kind"], 0) + point["count"]
    out.append("")
    out.append("Test plan cover points")
    out.append("")
    for name in sorted(cover):
        out.append(f"{name:<30} {cover[name]:>10}   {'hit' if cover[name] else 'MISSED':<8}"
                   f"{' '.join(runs.get(name, []))}")

    failures = []
    if not total:
        failures.append("no RTL coverage points were found")
    else:
        line_rate = percent(total["lines_hit"], total["lines"])
        branch_rate = percent(total["branches_hit"], total["branches"])
        if line_rate < minimum:
            failures.append(f"line coverage {line_rate:.1f} % is below {minimum} %")
        if branch_rate < minimum:
            failures.append(f"branch coverage {branch_rate:.1f} % is below {minimum} %")
    if not_built:
        failures.append("RTL files built in no coverage run: " + ", ".join(not_built))
    if unelaborated:
        failures.append("procedural code elaborated in no coverage run: "
                        + ", ".join(unelaborated))
    unused = [entry["where"] for entry in entries if entry["used"] == 0]
    if unused:
        failures.append("exclusions that match nothing: " + ", ".join(unused))
    if not cover:
        failures.append(f"no cover points of {cover_file} in the data")
    missed_cover = [name for name, count in cover.items() if count == 0]
    if missed_cover:
        failures.append("cover points not hit: " + ", ".join(sorted(missed_cover)))
    return out, missed, failures


def main():
    parser = argparse.ArgumentParser(description="RTL coverage report from merged Verilator data")
    parser.add_argument("data", type=pathlib.Path, help="merged coverage data")
    parser.add_argument("--exclusions", type=pathlib.Path,
                        default=ROOT / "dv" / "coverage" / "exclusions.txt")
    parser.add_argument("--cover-file", default="dv/checkers/hce_cover.sv")
    parser.add_argument("--out", type=pathlib.Path, default=ROOT / "build" / "coverage")
    parser.add_argument("--sources", type=pathlib.Path, nargs="+", required=True,
                        help="dependency files (*__ver.d) of the Verilator builds")
    parser.add_argument("--runs", type=pathlib.Path,
                        help="folder of the data of each run, to name the runs per cover point")
    parser.add_argument("--minimum", type=float, default=90.0)
    parser.add_argument("--lists", type=pathlib.Path, nargs="+", required=True,
                        help="file lists whose rtl/*.v sources the report covers")
    args = parser.parse_args()

    try:
        sources = {name: (ROOT / name).read_text(encoding="utf-8").splitlines()
                   for name in list_sources(args.lists)}
        if not sources:
            raise ReportError("the file lists name no rtl/*.v source")
        entries = read_exclusions(args.exclusions)
        points = merge_scopes(read_points(args.data))
        rtl_points = [point for point in points if point["file"] in sources]
        apply_exclusions(rtl_points, entries, sources)
        for point in points:
            point.setdefault("excluded", False)
            point.setdefault("kept", set(point["lines"]))
        built = read_built(args.sources)
        runs = cover_runs(args.runs, args.cover_file) if args.runs else {}
        report, missed, failures = build_report(points, sources, built, entries,
                                                args.cover_file, args.minimum, runs)
    except (OSError, ValueError, ReportError) as error:
        print(f"coverage report: {error}", file=sys.stderr)
        return 2

    report.append("")
    report.append("Exclusions")
    report.append("")
    for entry in entries:
        scope = "file" if entry.get("unelaborated") else f"{entry['used']} points"
        report.append(f"{entry['file']:<30} {scope:<10} {entry['reason']}")

    args.out.mkdir(parents=True, exist_ok=True)
    (args.out / "report.txt").write_text("\n".join(report) + "\n", encoding="utf-8")
    (args.out / "uncovered.txt").write_text("".join(line + "\n" for line in missed),
                                            encoding="utf-8")
    print("\n".join(report))
    for failure in failures:
        print(f"COVERAGE FAILED: {failure}")
    if not failures:
        print("COVERAGE PASSED")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
