#!/usr/bin/env python3
"""Line and branch coverage of rtl/ from merged lcov data, less the listed exclusions."""

import argparse
import csv
import sys
from collections import defaultdict
from pathlib import Path


def fail(message):
    print(f"coverage: {message}")
    sys.exit(1)


def read_exclusions(path):
    exclusions = defaultdict(list)
    with open(path, newline="") as handle:
        for row in csv.DictReader(handle, delimiter="\t"):
            if not row.get("reason", "").strip():
                fail(f"{path}: exclusion without a reason: {row}")
            try:
                first, _, last = row["lines"].partition("-")
                exclusions[row["file"]].append((int(first), int(last or first)))
            except (KeyError, ValueError):
                fail(f"{path}: unparsable row: {row}")
    return exclusions


def read_lcov(path):
    """Return {file: (hits by line, branch points)} for the files under rtl/."""
    records = {}
    name = None
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            key, _, value = text.strip().partition(":")
            try:
                if key == "SF":
                    name = value if value.startswith("rtl/") else None
                    if name:
                        records.setdefault(name, ({}, []))
                elif name and key == "DA":
                    line, count = value.split(",")[:2]
                    hits = records[name][0]
                    hits[int(line)] = max(hits.get(int(line), 0), int(count))
                elif name and key == "BRDA":
                    # Points of one line can share a name, so each is kept on its own
                    line, _, _, count = value.split(",")
                    records[name][1].append((int(line), 0 if count == "-" else int(count)))
                elif key not in ("TN", "SF", "DA", "BRDA", "BRF", "BRH", "LF", "LH", "FN", "FNDA", "FNF", "FNH",
                                 "end_of_record", ""):
                    fail(f"{path}:{number}: unparsable line: {text.strip()}")
            except ValueError:
                fail(f"{path}:{number}: unparsable line: {text.strip()}")
    return records


def percent(hit, total):
    return f"{100.0 * hit / total:5.1f} %" if total else "    - "


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("info", help="merged lcov data")
    parser.add_argument("--exclusions", required=True, help="file, lines and reason, tab separated")
    parser.add_argument("--cover", help="lcov data of the cover points only")
    parser.add_argument("--target", type=float, default=90.0)
    args = parser.parse_args()

    if not Path(args.info).is_file():
        fail(f"no merged data at {args.info}")
    records = read_lcov(args.info)
    if not records:
        fail(f"{args.info} holds no rtl/ file")
    exclusions = read_exclusions(args.exclusions)
    for name in exclusions:
        if name not in records:
            fail(f"excluded file {name} has no coverage data")

    # PER UNIT
    totals = defaultdict(lambda: [0, 0, 0, 0, 0])
    for name, (lines, branches) in sorted(records.items()):
        parts = name.split("/")
        unit = parts[1] if len(parts) > 2 else Path(name).stem.removeprefix("svr_")
        excluded = lambda line: any(first <= line <= last for first, last in exclusions.get(name, []))
        kept_lines = [count for line, count in lines.items() if not excluded(line)]
        kept_branches = [count for line, count in branches if not excluded(line)]
        total = totals[unit]
        total[0] += sum(count > 0 for count in kept_lines)
        total[1] += len(kept_lines)
        total[2] += sum(count > 0 for count in kept_branches)
        total[3] += len(kept_branches)
        total[4] += len(lines) - len(kept_lines)

    print(f"{'unit':8} {'lines':>16} {'':7} {'branches':>16} {'':7} {'excluded lines':>14}")
    overall = [0, 0, 0, 0, 0]
    for unit, total in sorted(totals.items()):
        overall = [a + b for a, b in zip(overall, total)]
        print(f"{unit:8} {total[0]:7} of {total[1]:5} {percent(total[0], total[1])} "
              f"{total[2]:7} of {total[3]:5} {percent(total[2], total[3])} {total[4]:14}")
    print(f"{'total':8} {overall[0]:7} of {overall[1]:5} {percent(overall[0], overall[1])} "
          f"{overall[2]:7} of {overall[3]:5} {percent(overall[2], overall[3])} {overall[4]:14}")

    # COVER POINTS
    if args.cover:
        hits = []
        with open(args.cover) as handle:
            hits = [int(text.split(",")[1]) for text in handle if text.startswith("DA:")]
        print(f"cover points: {sum(count > 0 for count in hits)} of {len(hits)} hit"
              if hits else "cover points: none collected, because no bench has a cover property or covergroup")

    # TARGET
    line_rate = 100.0 * overall[0] / overall[1] if overall[1] else 0.0
    branch_rate = 100.0 * overall[2] / overall[3] if overall[3] else 0.0
    if min(line_rate, branch_rate) < args.target:
        print(f"coverage target of {args.target:.0f} % MISSED: lines {line_rate:.1f} %, branches {branch_rate:.1f} %")
    else:
        print(f"coverage target of {args.target:.0f} % met: lines {line_rate:.1f} %, branches {branch_rate:.1f} %")


if __name__ == "__main__":
    main()
