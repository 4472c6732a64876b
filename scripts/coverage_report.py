#!/usr/bin/env python3
# ============================================================================
# coverage_report.py : per-unit line, branch and cover point figures
# ============================================================================
"""Summarize verilator_coverage output per RTL unit against the target."""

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


def read_info(path):
    lines = defaultdict(int)
    branches = defaultdict(int)
    source = None
    with open(path, encoding="utf-8", errors="replace") as handle:
        for raw in handle:
            raw = raw.strip()
            if raw.startswith("SF:"):
                source = raw[3:]
            elif raw.startswith("DA:"):
                number, count = raw[3:].split(",")[:2]
                lines[(source, int(number))] += int(count)
            elif raw.startswith("BRDA:"):
                number, block, name, count = raw[5:].split(",")
                hits = 0 if count == "-" else int(count)
                branches[(source, int(number), block, name)] += hits
    return lines, branches


def read_covers(path):
    covers = defaultdict(int)
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="utf-8", errors="replace") as handle:
        for raw in handle:
            match = pattern.match(raw.rstrip("\n"))
            if not match:
                continue
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
            if not fields.get("page", "").startswith("v_user"):
                continue
            name = f"{fields.get('f', '?')}:{fields.get('l', '?')}"
            covers[name] += int(match.group(2))
    return covers


def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else "top"


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("info")
    parser.add_argument("dat")
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--missed", help="file for uncovered RTL lines and branches")
    args = parser.parse_args()

    rules = read_exclusions(args.exclude)
    lines, branches = read_info(args.info)
    table = defaultdict(lambda: [0, 0, 0, 0])
    missed = []
    for (path, number), count in sorted(lines.items()):
        if not path.startswith("rtl/") or excluded(rules, path, number):
            continue
        row = table[unit_of(path)]
        row[0] += count > 0
        row[1] += 1
        if count == 0:
            missed.append(f"{path}:{number} line")
    for (path, number, block, name), count in sorted(branches.items()):
        if not path.startswith("rtl/") or excluded(rules, path, number):
            continue
        row = table[unit_of(path)]
        row[2] += count > 0
        row[3] += 1
        if count == 0:
            missed.append(f"{path}:{number} branch {block} {name}")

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

    covers = read_covers(args.dat)
    unhit = sorted(name for name, count in covers.items() if count == 0)
    print(f"cover properties: {len(covers) - len(unhit)} of {len(covers)} hit")
    for name in unhit:
        print(f"  not hit: {name}")

    if args.missed:
        with open(args.missed, "w", encoding="ascii") as handle:
            handle.write("\n".join(missed) + "\n")

    status = 0
    if line_figure < args.target or branch_figure < args.target:
        print(f"coverage below the {args.target:.0f}% target")
        status = 1
    if unhit or not covers:
        print("cover properties not hit")
        status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
