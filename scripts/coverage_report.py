#!/usr/bin/env python3
# ============================================================================
# coverage_report.py : per-unit line, branch and cover point figures
# ============================================================================
"""Summarize merged Verilator coverage data per RTL unit and test plan bin."""

import argparse
import fnmatch
import re
import sys
from collections import defaultdict


def read_exclusions(path):
    rules = []
    with open(path, encoding="ascii") as handle:
        for raw in handle:
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            pattern, _, reason = line.partition(" ")
            if not reason.strip():
                sys.exit(f"exclusion without a reason: {line}")
            first, last = 1, 10**9
            match = re.fullmatch(r"(.+):(\d+)-(\d+)", pattern)
            if match:
                pattern, first, last = match.group(1), int(match.group(2)), int(match.group(3))
            rules.append((pattern, first, last))
    return rules


def excluded(rules, path, line):
    return any(fnmatch.fnmatch(path, pattern) and first <= line <= last
               for pattern, first, last in rules)


def span_lines(text):
    for part in text.split(","):
        first, _, last = part.partition("-")
        yield from range(int(first), int(last or first) + 1)


def read_points(path):
    """Yield the fields and count of every point, all instances apart."""
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="utf-8", errors="replace") as handle:
        for raw in handle:
            match = pattern.match(raw.rstrip("\n"))
            if match:
                fields = dict(item.split("\x02", 1)
                              for item in match.group(1).split("\x01") if item)
                yield fields, int(match.group(2))


def read_holes(path):
    """Bins listed in the holes table of the coverage document, with reasons."""
    holes = {}
    pattern = re.compile(r"^``([A-Za-z0-9_.\[\]]+)``\s+(\S.*)$")
    name = None
    with open(path, encoding="utf-8") as handle:
        for raw in handle:
            line = raw.rstrip()
            match = pattern.match(line)
            if match and match.group(1).count(".") == 2:
                name = match.group(1)
                holes[name] = match.group(2)
            elif name and line.startswith(" ") and line.strip():
                holes[name] += " " + line.strip()
            else:
                name = None
    return holes


def bin_name(fields):
    return fields.get("h", "").replace("__vlAnonCG_", "")


def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else "top"


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("dat")
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--missed", help="file for uncovered RTL lines and branches")
    parser.add_argument("--holes", help="document whose table lists the bins left unhit")
    args = parser.parse_args()

    rules = read_exclusions(args.exclude)
    lines = defaultdict(int)
    branches = defaultdict(int)
    covers = defaultdict(int)
    bins = defaultdict(int)
    for fields, count in read_points(args.dat):
        path = fields.get("f", "")
        kind = fields.get("t", "")
        if fields.get("page", "").startswith("v_covergroup"):
            bins[bin_name(fields)] += count
            continue
        if fields.get("page", "").startswith("v_user"):
            covers[(path, int(fields.get("l", 0)), fields.get("n", ""))] += count
            continue
        if not path.startswith("rtl/"):
            continue
        # Every statement line of a block or branch arm is executed with it
        for number in span_lines(fields.get("S", fields.get("l", "0"))):
            if not excluded(rules, path, number):
                lines[(path, number)] += count
        number = int(fields.get("l", 0))
        if kind == "branch" and not excluded(rules, path, number):
            branches[(path, number, fields.get("n", ""), fields.get("o", ""))] += count

    table = defaultdict(lambda: [0, 0, 0, 0])
    missed = []
    for (path, number), count in sorted(lines.items()):
        row = table[unit_of(path)]
        row[0] += count > 0
        row[1] += 1
        if count == 0:
            missed.append(f"{path}:{number} line")
    for (path, number, column, name), count in sorted(branches.items()):
        row = table[unit_of(path)]
        row[2] += count > 0
        row[3] += 1
        if count == 0:
            missed.append(f"{path}:{number}:{column} branch {name}")

    print(f"{'Unit':<8} {'Lines':>15} {'%':>6} {'Branches':>15} {'%':>6}")
    total = [0, 0, 0, 0]
    for unit in sorted(table):
        row = table[unit]
        total = [a + b for a, b in zip(total, row)]
        print(f"{unit:<8} {row[0]:>7}/{row[1]:<7} {percent(row[0], row[1]):>6.1f} "
              f"{row[2]:>7}/{row[3]:<7} {percent(row[2], row[3]):>6.1f}")
    line_figure = percent(total[0], total[1])
    branch_figure = percent(total[2], total[3])
    print(f"{'total':<8} {total[0]:>7}/{total[1]:<7} {line_figure:>6.1f} "
          f"{total[2]:>7}/{total[3]:<7} {branch_figure:>6.1f}")

    unhit = sorted(f"{path}:{number}" for (path, number, _), count in covers.items()
                   if count == 0)
    print(f"cover properties: {len(covers) - len(unhit)} of {len(covers)} hit")
    for name in unhit:
        print(f"  not hit: {name}")

    holes = read_holes(args.holes) if args.holes else {}
    groups = defaultdict(lambda: [0, 0])
    for name, count in bins.items():
        groups[name.split(".")[0]][0] += count > 0
        groups[name.split(".")[0]][1] += 1
    print(f"{'Covergroup':<22} {'Bins hit':>12}")
    for group in sorted(groups):
        print(f"{group:<22} {groups[group][0]:>5} of {groups[group][1]:<5}")
    print(f"test plan bins: {sum(count > 0 for count in bins.values())} of {len(bins)} hit")
    unlisted = []
    for name in sorted(bins):
        if bins[name] > 0:
            print(f"  hit     {bins[name]:>9}  {name}")
        elif name in holes:
            print(f"  listed  {0:>9}  {name}  ({holes[name]})")
        else:
            print(f"  missed  {0:>9}  {name}")
            unlisted.append(name)
    for name in sorted(set(holes) - set(bins)):
        print(f"  listed bin not in the data: {name}")
    for name in sorted(name for name in holes if bins.get(name, 0) > 0):
        print(f"  listed bin hit, its line can go: {name}")

    if args.missed:
        with open(args.missed, "w", encoding="ascii") as handle:
            handle.write("\n".join(missed) + "\n")

    status = 0
    if not lines:
        print("no RTL coverage points")
        status = 1
    if line_figure < args.target or branch_figure < args.target:
        print(f"coverage below the {args.target:.0f}% target")
        status = 1
    if unhit or not covers:
        print("cover properties not hit")
        status = 1
    if unlisted or not bins:
        print(f"{len(unlisted)} test plan bins missed and not listed as holes")
        status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
