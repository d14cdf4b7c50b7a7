#!/usr/bin/env python3
# =============================================================================
# coverage_report.py : merged line and branch coverage of the RTL
# =============================================================================
"""Line and branch coverage of the RTL from Verilator's coverage files.

A point counts once per source position, whatever the instances, generate
iterations and builds it appears in, and is hit when any of them hit it. A line
is hit when a point whose span holds it was hit, as in verilator_coverage
--write-info. Branches are both arms of every if, else if and conditional
operator (an if without an else still has its else arm) and every case item
written.

Each exclusion is FILE LINES KIND REASON, with LINES a line, a range (120-134),
@NAME for the body of function or task NAME, or * for the whole file, and KIND
line, branch or all. An entry without a reason, or one that matches nothing in
a file that the data covers, is an error.

Cover points are the cover properties of the checkers in dv/cover (or the
folder of --cover-dir) and of the RTL, each counted once whatever the
instances and tests it appears in. A checker's point that appears in no data
file, because no run compiled it, is an error. Every point must be hit, but
for those listed in dv/cover/unhit.txt (or the file of --unhit) with a
reason, which are printed as misses. A listed point that is hit, or that is
not in the data, is an error.

The run fails when lines or branches in total fall below --min (90 unless
given). With --report-only a figure below it is printed as a miss and the exit
status is 0. Missing data and errors in the data or the exclusions still fail."""

import argparse
import fnmatch
import os
import re
import subprocess
import sys
import tempfile
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
HEADER = "# SystemC::Coverage-3"
RECORD = re.compile(r"^C '(?P<key>[^']*)' (?P<count>\d+)$")
KINDS = ("line", "branch", "all")


class ReportError(Exception):
    pass


# -----------------------------------------------------------------------------
# Coverage data
# -----------------------------------------------------------------------------

def parse_span(text):
    lines = set()
    for part in filter(None, text.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_points(path):
    """Points of one coverage file, checked line by line."""
    try:
        text = Path(path).read_text()
    except OSError as err:
        raise ReportError(f"{path}: cannot read: {err.strerror}")
    rows = text.splitlines()
    if not rows or rows[0].strip() != HEADER:
        raise ReportError(f"{path}: not a Verilator coverage file")

    points = []
    for number, row in enumerate(rows[1:], 2):
        if not row.strip() or row.startswith("#"):
            continue
        match = RECORD.match(row)
        if not match:
            raise ReportError(f"{path}:{number}: cannot parse record")
        fields = {}
        for item in match["key"].split("\x01")[1:]:
            name, sep, value = item.partition("\x02")
            if not sep:
                raise ReportError(f"{path}:{number}: malformed key")
            fields[name] = value
        if not {"f", "l", "t"} <= fields.keys() or not fields["l"].isdigit():
            raise ReportError(f"{path}:{number}: record lacks file, line or type")
        try:
            span = parse_span(fields.get("S", fields["l"]))
        except ValueError:
            raise ReportError(f"{path}:{number}: bad line span '{fields.get('S')}'")
        points.append(dict(file=normalize(fields["f"]), line=int(fields["l"]),
                           column=fields.get("n", "0"), type=fields["t"],
                           comment=fields.get("o", ""), span=span,
                           page=fields.get("page", ""), hier=fields.get("h", ""),
                           count=int(match["count"])))
    if not points:
        raise ReportError(f"{path}: holds no coverage point")
    return points


def normalize(name):
    path = Path(name)
    if path.is_absolute():
        try:
            return str(path.resolve().relative_to(ROOT))
        except ValueError:
            return str(path)
    return os.path.normpath(name)


def merge(paths, merged_path):
    for path in paths:
        read_points(path)
    command = ["verilator_coverage", "--write", str(merged_path), *map(str, paths)]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0 or not Path(merged_path).is_file():
        raise ReportError("verilator_coverage could not merge the data:\n"
                          + result.stdout + result.stderr)
    return read_points(merged_path)


# -----------------------------------------------------------------------------
# Exclusions
# -----------------------------------------------------------------------------

def read_exclusions(path):
    entries = []
    if not Path(path).is_file():
        raise ReportError(f"{path}: exclusion file not found")
    for number, row in enumerate(Path(path).read_text().splitlines(), 1):
        row = row.split("#", 1)[0].strip()
        if not row:
            continue
        words = row.split(None, 3)
        where = f"{path}:{number}"
        if len(words) < 4:
            raise ReportError(f"{where}: needs FILE LINES KIND and a reason")
        pattern, lines, kind, reason = words
        if kind not in KINDS:
            raise ReportError(f"{where}: kind must be one of {', '.join(KINDS)}")
        if lines == "*":
            span = None
        elif lines.startswith("@") and re.fullmatch(r"@\w+", lines):
            span = lines[1:]
        else:
            try:
                span = parse_span(lines)
            except ValueError:
                raise ReportError(f"{where}: bad lines '{lines}'")
        entries.append(dict(where=where, pattern=pattern, span=span, kind=kind,
                            reason=reason, used=False))
    return entries


def routine_span(file, name, cache={}):
    """Lines of function or task NAME in FILE, empty when it is not there."""
    if (file, name) not in cache:
        span = set()
        try:
            rows = (ROOT / file).read_text().splitlines()
        except OSError:
            rows = []
        start = re.compile(rf"^\s*(function|task)\b.*\b{name}\s*[(;]")
        for number, row in enumerate(rows, 1):
            if not span and start.search(row):
                span.add(number)
            elif span:
                span.add(number)
                if re.match(r"^\s*end(function|task)\b", row):
                    break
        cache[file, name] = span
    return cache[file, name]


def excluded(entries, file, line, kind):
    hit = False
    for entry in entries:
        if entry["kind"] not in (kind, "all") or not fnmatch.fnmatch(file, entry["pattern"]):
            continue
        span = entry["span"]
        if isinstance(span, str):
            span = routine_span(file, span)
        if span is None or line in span:
            entry["used"] = True
            hit = True
    return hit


# -----------------------------------------------------------------------------
# Cover points
# -----------------------------------------------------------------------------

BOUND = re.compile(r"\.u_\w*cover\.(?P<name>.+)$")


def cover_name(point):
    """Checker module and point, the same in every test and build."""
    module = point["page"].rpartition("/")[2] or Path(point["file"]).stem
    # A copy of a module with other parameters carries their codes after a
    # double underscore, and codes of several parameters are joined by one
    module = re.sub(r"__\w+$", "", module)
    hier = point["hier"]
    for code, text in (("__BRA__", "["), ("__KET__", "]"), ("__DOT__", ".")):
        hier = hier.replace(code, text)
    bound = BOUND.search(hier)
    return f"{module}.{bound['name'] if bound else point['comment']}"


def cover_points(points, prefixes):
    """Highest count of every cover property of the checkers and the RTL."""
    counts = {}
    for point in points:
        if point["type"] != "user" or not point["file"].startswith(prefixes):
            continue
        name = cover_name(point)
        counts[name] = max(counts.get(name, 0), point["count"])
    return counts


def read_unhit(path):
    """Cover points known to be unhit, NAME and a reason on each line."""
    known = {}
    if not Path(path).is_file():
        raise ReportError(f"{path}: list of unhit cover points not found")
    for number, row in enumerate(Path(path).read_text().splitlines(), 1):
        row = row.split("#", 1)[0].strip()
        if not row:
            continue
        words = row.split(None, 1)
        if len(words) < 2:
            raise ReportError(f"{path}:{number}: needs a cover point and a reason")
        known[words[0]] = (f"{path}:{number}", words[1])
    return known


def declared_covers(folder):
    """(module, label) of every cover property written in the checkers."""
    declared = set()
    for path in sorted(Path(folder).glob("*.sv")):
        module = None
        for row in path.read_text().splitlines():
            match = re.match(r"^\s*module\s+(\w+)", row)
            if match:
                module = match[1]
            match = re.match(r"^\s*(c_\w+)\s*:", row)
            if match and module:
                declared.add((module, match[1]))
    return declared


def report_covers(counts, known):
    """Prints the cover points; returns the names of unknown misses and list errors."""
    hit = sum(1 for count in counts.values() if count)
    print(f"cover points: {hit} of {len(counts)} hit")
    problems = []
    for name in sorted(counts):
        if counts[name]:
            if name in known:
                problems.append(f"{known[name][0]}: {name} is hit, so it leaves the list")
            continue
        if name in known:
            print(f"missed cover {name} (listed: {known[name][1]})")
        else:
            print(f"missed cover {name}")
            problems.append(f"cover point {name} not hit")
    for name, (where, _) in sorted(known.items()):
        if name not in counts:
            problems.append(f"{where}: {name} is no cover point of the data")
    return problems


# -----------------------------------------------------------------------------
# Figures
# -----------------------------------------------------------------------------

def is_branch(point):
    # Verilator files case items with the line points
    return point["type"] == "branch" or point["comment"] == "case"


def collect(points, prefix):
    """Highest count of every RTL line and branch."""
    lines = defaultdict(int)
    branches = defaultdict(int)
    for point in points:
        if not point["file"].startswith(prefix):
            continue
        for line in point["span"]:
            key = (point["file"], line)
            lines[key] = max(lines[key], point["count"])
        if is_branch(point):
            key = (point["file"], point["line"], point["column"], point["comment"])
            branches[key] = max(branches[key], point["count"])
    return lines, branches


def tally(points, prefix, entries):
    """Per file: [lines hit, lines, branches hit, branches, excluded items]."""
    lines, branches = collect(points, prefix)

    figures = defaultdict(lambda: [0, 0, 0, 0, 0])
    for (file, line), count in lines.items():
        if excluded(entries, file, line, "line"):
            figures[file][4] += 1
            continue
        figures[file][0] += count > 0
        figures[file][1] += 1
    for (file, line, _, _), count in branches.items():
        if excluded(entries, file, line, "branch"):
            figures[file][4] += 1
            continue
        figures[file][2] += count > 0
        figures[file][3] += 1
    return figures


def missed_items(points, prefix, entries):
    lines, branches = collect(points, prefix)
    quiet = [dict(entry) for entry in entries]
    for (file, line), count in lines.items():
        if not count and not excluded(quiet, file, line, "line"):
            yield file, line, "line"
    for (file, line, _, comment), count in branches.items():
        if not count and not excluded(quiet, file, line, "branch"):
            yield file, line, f"branch {comment}"


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def row_text(name, row, width, target):
    lines = f"{row[0]}/{row[1]}"
    branches = f"{row[2]}/{row[3]}"
    low = min(percent(row[0], row[1]), percent(row[2], row[3])) < target
    return (f"{name:{width}s}  {lines:>13s} {percent(row[0], row[1]):6.1f}"
            f"  {branches:>13s} {percent(row[2], row[3]):6.1f}  {row[4]:8d}"
            f"  {'below' if low else ''}").rstrip()


def run_times(folders):
    """Compile and run seconds of each test, from the times.txt it left."""
    times = {}
    for folder in folders:
        path = folder / "times.txt"
        try:
            rows = dict(row.split()[:2] for row in path.read_text().splitlines() if row.strip())
            times[folder.name] = (float(rows["compile"]), float(rows["run"]))
        except (OSError, KeyError, ValueError):
            raise ReportError(f"{path}: no compile and run times")
    return times


def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n\n")[0])
    parser.add_argument("data", nargs="*", help="coverage files")
    parser.add_argument("--testlist", help="expect BUILD/NAME/coverage.dat for every test selected")
    parser.add_argument("--build", help="build folder of the test run")
    parser.add_argument("--tier", default="ci")
    parser.add_argument("--exclusions", default=str(ROOT / "dv" / "coverage_exclusions.txt"))
    parser.add_argument("--rtl", default="rtl/", help="path prefixes of the RTL files, comma-separated")
    parser.add_argument("--min", type=float, default=90.0,
                        help="fail below this percentage of lines or branches in total")
    parser.add_argument("--report-only", action="store_true",
                        help="print a figure below --min as a miss without failing")
    parser.add_argument("--merged", help="keep the merged coverage file here")
    parser.add_argument("--missed", action="store_true", help="list every line and branch not hit")
    parser.add_argument("--covers", default="dv/cover/,rtl/",
                        help="path prefixes of the files whose cover properties count")
    parser.add_argument("--unhit", default=str(ROOT / "dv" / "cover" / "unhit.txt"),
                        help="cover points known to be unhit, each with its reason")
    parser.add_argument("--cover-dir", default=str(ROOT / "dv" / "cover"),
                        help="folder of the cover checkers whose points must all be in the data")
    options = parser.parse_args()

    paths = [Path(p) for p in options.data]
    folders = []
    if options.testlist:
        if not options.build:
            parser.error("--testlist needs --build")
        sys.path.insert(0, str(ROOT / "scripts"))
        from run_tests import TIERS, parse
        for test in parse(options.testlist):
            if test["tier"] not in TIERS[options.tier]:
                continue
            path = Path(options.build) / test["name"] / "coverage.dat"

            # A known failure may end before it writes its data
            if test["expect"] == "known" and not path.is_file():
                print(f"coverage: no data from known failure {test['name']}")
                continue
            paths.append(path)
            folders.append(path.parent)
    if not paths:
        parser.error("no coverage data given")

    try:
        entries = read_exclusions(options.exclusions)
        with tempfile.TemporaryDirectory() as scratch:
            merged = Path(options.merged or Path(scratch) / "merged.dat")
            points = merge(paths, merged)
        figures = tally(points, tuple(options.rtl.split(",")), entries)
        covers = cover_points(points, tuple(options.covers.split(",")))
        declared = declared_covers(options.cover_dir)
        known = read_unhit(options.unhit)
        times = run_times(folders)
    except ReportError as err:
        print(f"coverage: {err}")
        return 1
    if not figures:
        print(f"coverage: no point lies in a file under {options.rtl}")
        return 1

    covered = {point["file"] for point in points}
    stale = [e for e in entries if not e["used"]
             and any(fnmatch.fnmatch(file, e["pattern"]) for file in covered)]
    for entry in stale:
        print(f"coverage: {entry['where']}: exclusion matches no line or branch")

    width = max(len(file) for file in figures)
    print(f"{'file':{width}s}  {'lines':>13s} {'%':>6s}  {'branches':>13s} {'%':>6s}  {'excluded':>8s}")
    total = [0, 0, 0, 0, 0]
    for file in sorted(figures):
        total = [a + b for a, b in zip(total, figures[file])]
        print(row_text(file, figures[file], width, options.min))
    print(row_text("total", total, width, options.min))
    print(f"{len(paths)} data files, {len(entries)} exclusions")
    if times:
        slowest = max(times, key=lambda name: sum(times[name]))
        print(f"{sum(map(sum, times.values())):.0f} s over {len(times)} tests with their model "
              f"builds, longest {slowest} at {sum(times[slowest]):.0f} s")

    if options.missed:
        for file, line, what in sorted(missed_items(points, tuple(options.rtl.split(",")), entries)):
            print(f"missed {file}:{line} {what}")

    ok = not stale
    if min(percent(total[0], total[1]), percent(total[2], total[3])) < options.min:
        if options.report_only:
            print(f"coverage: MISSED {options.min:g}% of lines or branches (report only)")
        else:
            print(f"coverage: below {options.min:g}% of lines or branches")
            ok = False

    # A listed cover point is reported as a miss with its reason, as a known
    # failing test is, and the list must name exactly the misses
    if not covers:
        print("coverage: no cover point in the data")
        ok = False
    problems = report_covers(covers, known)

    # A point of a checker that no run compiled would otherwise vanish
    for module, label in sorted(declared):
        if not any(name.startswith(module + ".") and name.endswith("." + label) or
                   name == f"{module}.{label}" for name in covers):
            problems.append(f"cover point {module}.{label} is in no data file")
    for problem in problems:
        print(f"coverage: {problem}")
    if problems:
        if options.report_only:
            print("coverage: MISSED cover points (report only)")
        else:
            ok = False
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
