#!/usr/bin/env python3
# ============================================================================
# coverage_report.py : RTL line, branch and cover point figures
# ============================================================================
"""Reads the coverage data that Verilator's simulators wrote and that
verilator_coverage merged, applies the exclusions and prints line and branch
coverage of rtl/ per unit and in total, then the cover points of the test
plan.

A source line counts when a line or branch point spans it, and is covered
when one of those points was hit in any test. A branch is one arm of an if,
else-if chain, case or conditional operator, whichever point type Verilator
gives it. Points of one source location are summed over every instance and
testbench.

Exits 1 when a data file is missing or cannot be parsed, an exclusion is
malformed or stale, a figure is below the goal, or a cover point of the test
plan was not seen or has no instrument."""

import argparse
import pathlib
import re
import sys

RECORD = re.compile(r"^C '(.*)' (\d+)$")
SPAN = re.compile(r"^\d+(-\d+)?$")
BRANCH_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
PLAN_ROW = re.compile(r"^(CP-[A-Z]+-\d+)\s+``([A-Za-z0-9_.]+)``")


class DataError(Exception):
    pass


# ----------------------------------------------------------------------------
# Data files
# ----------------------------------------------------------------------------
def parse_keys(text, where):
    fields = {}
    for part in text.split("\x01")[1:]:
        key, sep, value = part.partition("\x02")
        if not sep:
            raise DataError(f"{where}: field without value")
        fields[key] = value
    for key in ("f", "l", "t"):
        if key not in fields:
            raise DataError(f"{where}: no '{key}' field")
    return fields


def read_data(path):
    points = []
    try:
        lines = pathlib.Path(path).read_text(errors="strict").splitlines()
    except (OSError, UnicodeDecodeError) as err:
        raise DataError(f"{path}: {err}") from None
    if not lines or not lines[0].startswith("# SystemC::Coverage-3"):
        raise DataError(f"{path}: not a Verilator coverage file")
    for number, line in enumerate(lines[1:], start=2):
        if not line or line.startswith("#"):
            continue
        match = RECORD.match(line)
        if not match:
            raise DataError(f"{path}:{number}: unparsed line")
        fields = parse_keys(match.group(1), f"{path}:{number}")
        points.append((fields, int(match.group(2))))
    if not points:
        raise DataError(f"{path}: no coverage points")
    return points


def line_span(fields):
    lines = set()
    for item in fields.get("S", fields["l"]).split(","):
        if not SPAN.match(item):
            raise DataError(f"{fields['f']}:{fields['l']}: bad line span '{item}'")
        first, _, last = item.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_summary(path):
    passed = set()
    try:
        text = pathlib.Path(path).read_text()
    except OSError as err:
        raise DataError(f"{path}: {err}") from None
    for line in text.splitlines():
        if line.startswith("PASSED "):
            passed.add(line.split()[1])
    return passed


# ----------------------------------------------------------------------------
# Exclusions
# ----------------------------------------------------------------------------
def read_exclusions(path, root):
    rules = []
    for number, line in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        parts = line.split(None, 2)
        if len(parts) < 3 or len(parts[2]) < 20:
            raise DataError(f"{path}:{number}: an exclusion needs file, lines and a reason")
        name, span, reason = parts
        if not (root / name).is_file():
            raise DataError(f"{path}:{number}: {name} does not exist")
        if span == "*":
            lines = None
        elif SPAN.match(span):
            first, _, last = span.partition("-")
            lines = set(range(int(first), int(last or first) + 1))
        else:
            raise DataError(f"{path}:{number}: bad line range '{span}'")
        rules.append({"file": name, "lines": lines, "reason": reason, "where": number, "used": 0})
    return rules


def excluded(rules, name, lines):
    for rule in rules:
        if rule["file"] == name and (rule["lines"] is None or lines & rule["lines"]):
            rule["used"] += 1
            return True
    return False


# ----------------------------------------------------------------------------
# Figures
# ----------------------------------------------------------------------------
def unit_of(name):
    parts = name.split("/")
    return parts[1] if len(parts) > 2 else "rtl"


def collect(points, rules):
    line_hits = {}
    branches = {}
    for fields, count in points:
        name = fields["f"]
        if not name.startswith("rtl/") or fields["t"] not in ("line", "branch"):
            continue
        lines = line_span(fields)
        if excluded(rules, name, lines):
            continue
        for line in lines:
            key = (name, line)
            line_hits[key] = max(line_hits.get(key, 0), count)
        if fields.get("o") in BRANCH_KINDS:
            key = (name, int(fields["l"]), fields.get("n", ""), fields.get("o", ""))
            branches[key] = branches.get(key, 0) + count
    return line_hits, branches


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def table(line_hits, branches, goal):
    units = {}
    for (name, _), count in line_hits.items():
        entry = units.setdefault(unit_of(name), [0, 0, 0, 0])
        entry[0] += 1
        entry[1] += count > 0
    for (name, *_), count in branches.items():
        entry = units.setdefault(unit_of(name), [0, 0, 0, 0])
        entry[2] += 1
        entry[3] += count > 0

    print(f"{'Unit':<8} {'Lines':>13} {'%':>7}   {'Branches':>13} {'%':>7}")
    print("-" * 55)
    total = [0, 0, 0, 0]
    for unit in sorted(units):
        lines, lines_hit, brs, brs_hit = units[unit]
        total = [a + b for a, b in zip(total, units[unit])]
        low = " <" if percent(lines_hit, lines) < goal or percent(brs_hit, brs) < goal else ""
        print(f"{unit:<8} {lines_hit:>6}/{lines:<6} {percent(lines_hit, lines):>6.1f}%   "
              f"{brs_hit:>6}/{brs:<6} {percent(brs_hit, brs):>6.1f}%{low}")
    print("-" * 55)
    print(f"{'total':<8} {total[1]:>6}/{total[0]:<6} {percent(total[1], total[0]):>6.1f}%   "
          f"{total[3]:>6}/{total[2]:<6} {percent(total[3], total[2]):>6.1f}%")
    return percent(total[1], total[0]), percent(total[3], total[2]), total


def uncovered(line_hits, branches, path):
    """Writes the uncovered lines and branches, one per line, for the case files."""
    with open(path, "w") as out:
        for (name, line), count in sorted(line_hits.items()):
            if count == 0:
                out.write(f"line    {name}:{line}\n")
        for (name, line, column, kind), count in sorted(branches.items()):
            if count == 0:
                out.write(f"branch  {name}:{line}:{column} {kind}\n")


# ----------------------------------------------------------------------------
# Cover points
# ----------------------------------------------------------------------------
def plan_points(path):
    rows = []
    for line in pathlib.Path(path).read_text().splitlines():
        match = PLAN_ROW.match(line)
        if match:
            rows.append(match.groups())
    if not rows:
        raise DataError(f"{path}: no cover points found")
    for column in (0, 1):
        names = [row[column] for row in rows]
        twice = sorted({name for name in names if names.count(name) > 1})
        if twice:
            raise DataError(f"{path}: listed twice: {', '.join(twice)}")
    return rows


def cover_counts(points):
    counts = {}
    for fields, count in points:
        if fields["t"] == "user":
            # Verilator names a copy of a module with other parameter values
            # with a suffix such as __C18
            module = re.sub(r"__[A-Z][0-9]+$", "", fields.get("page", "").rpartition("/")[2])
            label = f"{module}.{fields.get('o', '')}"
        elif fields["t"] == "covergroup":
            label = fields.get("h", "")
        else:
            continue
        counts[label] = counts.get(label, 0) + count
    return counts


def report_points(rows, counts):
    missing = 0
    print(f"{'Cover point':<12} {'Instrument':<46} {'Count':>10}")
    print("-" * 70)
    for ident, label in rows:
        if label in counts:
            status = f"{counts[label]:>10}"
            if counts[label] == 0:
                status += "  not seen"
                missing += 1
        else:
            status = f"{'-':>10}  no instrument"
            missing += 1
        print(f"{ident:<12} {label:<46} {status}")
    return missing


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--merged", required=True, help="merged data file")
    parser.add_argument("--data", required=True, help="folder of per-test data files")
    parser.add_argument("--summary", required=True, help="outcome of every test")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--plan", required=True, help="test plan with the cover points")
    parser.add_argument("--uncovered", help="file to list uncovered lines and branches in")
    parser.add_argument("--goal", type=float, default=90.0)
    parser.add_argument("tests", nargs="+", help="tests that must have written data")
    args = parser.parse_args()
    root = pathlib.Path.cwd()

    failures = []
    counted = []
    try:
        passed = read_summary(args.summary)
        for test in args.tests:
            if test not in passed:
                print(f"not counted: {test} did not pass")
                continue
            path = pathlib.Path(args.data) / f"{test}.dat"
            if not path.is_file():
                failures.append(f"no coverage data from {test}")
                continue
            read_data(path)
            counted.append(test)
        points = read_data(args.merged)
        rules = read_exclusions(args.exclusions, root)
        rows = plan_points(args.plan)
    except DataError as err:
        print(f"FAIL {err}")
        return 1

    print(f"{len(counted)} of {len(args.tests)} tests counted")
    print()
    line_hits, branches = collect(points, rules)
    if not line_hits or not branches:
        print("FAIL no RTL lines or branches in the coverage data")
        return 1
    line_pct, branch_pct, _ = table(line_hits, branches, args.goal)
    if args.uncovered:
        uncovered(line_hits, branches, args.uncovered)

    print()
    print("Exclusions" if rules else "Exclusions: none")
    for rule in rules:
        span = "all" if rule["lines"] is None else f"{min(rule['lines'])}-{max(rule['lines'])}"
        print(f"  {rule['file']} {span}: {rule['reason']}")
        if not rule["used"]:
            failures.append(f"exclusion on line {rule['where']} matches no coverage point")

    print()
    if report_points(rows, cover_counts(points)):
        failures.append("cover points of the test plan not seen or without instrument")

    if line_pct < args.goal:
        failures.append(f"line coverage {line_pct:.1f}% below {args.goal:.0f}%")
    if branch_pct < args.goal:
        failures.append(f"branch coverage {branch_pct:.1f}% below {args.goal:.0f}%")
    print()
    for failure in failures:
        print(f"FAIL {failure}")
    if not failures:
        print("PASS coverage")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
