#!/usr/bin/env python3
"""Line and branch coverage of rtl/ and the count of every cover point, from merged Verilator coverage data."""

import argparse
import csv
import re
import sys
from collections import defaultdict
from pathlib import Path

POINT = re.compile(r"^C '(.*)' (\d+)$")

# Points of these kinds open a statement block, and every other kind is an arm of a branch
BLOCKS = ("block", "")


def fail(message):
    print(f"coverage: {message}")
    sys.exit(1)


def read_exclusions(path):
    exclusions = defaultdict(list)
    with open(path, newline="") as handle:
        for row in csv.DictReader(handle, delimiter="\t"):
            if not (row.get("reason") or "").strip():
                fail(f"{path}: exclusion without a reason: {row}")
            try:
                first, _, last = row["lines"].partition("-")
                exclusions[row["file"]].append((int(first), int(last or first)))
            except (KeyError, ValueError):
                fail(f"{path}: unparsable row: {row}")
    return exclusions


def read_unreached(path):
    unreached = {}
    with open(path, newline="") as handle:
        for row in csv.DictReader(handle, delimiter="\t"):
            if not (row.get("reason") or "").strip() or not (row.get("point") or "").strip():
                fail(f"{path}: row without a point or a reason: {row}")
            unreached[row["point"]] = row["reason"]
    return unreached


def read_points(path):
    """Return the hits of every point, summed over the instances of its source line, and of every cover point."""
    points = defaultdict(int)
    covers = defaultdict(int)
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            if text.startswith("#") or not text.strip():
                continue
            match = POINT.match(text.rstrip("\n"))
            if not match:
                fail(f"{path}:{number}: unparsable line")
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
            if not {"f", "l", "t"} <= fields.keys():
                fail(f"{path}:{number}: point without file, line or type")
            key = (fields["t"], fields["f"], int(fields["l"]), fields.get("n", ""), fields.get("o", ""),
                   fields.get("S", fields["l"]))
            points[key] += int(match.group(2))
            if fields["t"] in ("user", "covergroup"):
                covers[fields.get("h") or fields.get("o") or f"{fields['f']}:{fields['l']}"] += int(match.group(2))
    return points, covers


def percent(hit, total):
    return f"{100.0 * hit / total:5.1f} %" if total else "    - "


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("data", help="merged coverage data (verilator_coverage --write)")
    parser.add_argument("--exclusions", required=True, help="file, lines and reason, tab separated")
    parser.add_argument("--unreached", help="cover points that the counted runs do not hit, with the reason, tab separated")
    parser.add_argument("--target", type=float, default=90.0)
    args = parser.parse_args()

    if not Path(args.data).is_file():
        fail(f"no merged data at {args.data}")
    points, covers = read_points(args.data)
    exclusions = read_exclusions(args.exclusions)

    # LINES AND BRANCHES
    # Every bench compiles from the repository root, so RTL files are named rtl/...
    lines = defaultdict(int)
    branches = {}
    excluded = set()
    for (kind, name, line, column, label, statements), count in points.items():
        if kind not in ("line", "branch") or not name.startswith("rtl/"):
            continue
        listed = lambda number: any(first <= number <= last for first, last in exclusions.get(name, []))
        if label not in BLOCKS and not listed(line):
            branches[(name, line, column, label)] = count

        # A point counts for the lines of the statements it opens, as in lcov output
        for span in statements.split(","):
            first, _, last = span.partition("-")
            for number in range(int(first), int(last or first) + 1):
                if listed(number):
                    excluded.add((name, number))
                else:
                    lines[(name, number)] = max(lines[(name, number)], count)
    if not lines:
        fail(f"{args.data} holds no rtl/ point")
    for name in exclusions:
        if not any(key[0] == name for key in list(lines) + list(excluded)):
            fail(f"excluded file {name} has no coverage data")

    # PER UNIT
    totals = defaultdict(lambda: [0, 0, 0, 0, 0])
    unit_of = lambda name: name.split("/")[1] if name.count("/") > 1 else Path(name).stem.removeprefix("svr_")
    for (name, _), count in lines.items():
        totals[unit_of(name)][0] += count > 0
        totals[unit_of(name)][1] += 1
    for (name, *_), count in branches.items():
        totals[unit_of(name)][2] += count > 0
        totals[unit_of(name)][3] += 1
    for name, _ in excluded:
        totals[unit_of(name)][4] += 1

    print(f"{'unit':8} {'lines':>24} {'branches':>24} {'excluded lines':>15}")
    overall = [0, 0, 0, 0, 0]
    for unit, total in sorted(totals.items()) + [("total", None)]:
        if total is None:
            total = overall
        else:
            overall = [a + b for a, b in zip(overall, total)]
        print(f"{unit:8} {total[0]:7} of {total[1]:5} {percent(total[0], total[1])} "
              f"{total[2]:7} of {total[3]:5} {percent(total[2], total[3])} {total[4]:15}")

    # COVER POINTS
    # Covergroup bins and cover properties, each summed over the runs that were instrumented
    print(f"{'cover point':60} {'hits':>10}")
    for name, count in sorted(covers.items()):
        print(f"{name:60} {count:10}")
    unreached = read_unreached(args.unreached) if args.unreached else {}
    for name in unreached:
        if name not in covers:
            fail(f"{args.unreached}: {name} is not a cover point of the data")
        if covers[name] > 0:
            fail(f"{args.unreached}: {name} is hit {covers[name]} times, so its row must go")
    missed = sorted(name for name, count in covers.items() if count == 0 and name not in unreached)
    print(f"cover points: {len(covers) - len(missed) - len(unreached)} of {len(covers)} hit, "
          f"{len(unreached)} listed as not reached by the counted runs")
    for name, reason in sorted(unreached.items()):
        print(f"  not reached: {name}: {reason}")

    # TARGET
    line_rate = 100.0 * overall[0] / overall[1]
    branch_rate = 100.0 * overall[2] / overall[3] if overall[3] else 0.0
    verdict = "met" if min(line_rate, branch_rate) >= args.target else "MISSED"
    print(f"coverage target of {args.target:.0f} % {verdict}: lines {line_rate:.1f} %, branches {branch_rate:.1f} %")
    if not covers:
        fail("no cover point in the data, so the test plan's cover points were not collected")
    if missed:
        fail(f"{len(missed)} cover points never hit: {', '.join(missed)}")
    if verdict != "met":
        fail(f"lines or branches below the target of {args.target:.0f} %")


if __name__ == "__main__":
    main()
