#!/usr/bin/env python3
"""Merge the coverage data of a test run and check it against the goals.

Every test of `make test` writes a Verilator coverage file. This script merges
them, counts the lines and branches of each RTL file, prints the files below
the goal, and fails when the design as a whole is below it or when there is
no data to read. It then reads the bins of the test plan's covergroups and
fails when one of them was never hit, unless it is listed below with the
reason it is not covered.
"""

import argparse
import collections
import glob
import os
import re
import subprocess
import sys

# Files left out of the count, each with its reason
EXCLUDED = {
    "rtl/sram_models/": "behavioural models of the SRAM macros, replaced by the macros in synthesis",
}


# Covergroups of the test plan
COVER_SOURCE = "dv/tb/ldg_tb_cover.sv"

# Bins of the test plan that no test reaches, each with its reason
NOT_COVERED = {}


def user_points(merged):
    """Return {covergroup.coverpoint.bin: hits} of the cover module from merged data."""
    points = {}
    with open(merged, encoding="utf-8", errors="replace") as handle:
        for raw in handle:
            match = re.match(r"C '(.*)' (\d+)$", raw.strip())
            if not match:
                continue
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
            if fields.get("t") != "covergroup" or not fields.get("f", "").endswith(COVER_SOURCE):
                continue
            name = fields.get("h")
            if not name:
                sys.exit(f"coverage: can't read the name of the cover point in: {raw.strip()}")
            points[name] = points.get(name, 0) + int(match.group(2))
    return points


def check_user_points(data):
    """Report every bin of the test plan's covergroups; return True when all are hit or waived."""
    merged = os.path.join(os.path.dirname(data[0]), "merged.points")
    subprocess.run(["verilator_coverage", "--write", merged] + data, check=True,
                   stdout=subprocess.DEVNULL)
    points = user_points(merged)
    if not points:
        print(f"coverage: no covergroup data from {COVER_SOURCE}; build with --coverage-user")
        return False
    missed = []
    for name in sorted(points):
        hits = points[name]
        if hits:
            note = ", its waiver can go" if name in NOT_COVERED else ""
            print(f"coverage:   hit    {name} ({hits}){note}")
        elif name in NOT_COVERED:
            print(f"coverage:   waived {name}: {NOT_COVERED[name]}")
        else:
            print(f"coverage:   MISSED {name}")
            missed.append(name)
    for name in sorted(set(NOT_COVERED) - set(points)):
        print(f"coverage: waiver for {name} names no bin in the data")
        missed.append(name)
    hit = sum(1 for count in points.values() if count)
    print(f"coverage: test plan cover points {hit} of {len(points)} hit, "
          f"{len(missed)} missed, {sum(1 for n in NOT_COVERED if n in points and not points[n])} waived")
    return not missed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("data_dir", help="folder holding the .dat files of the test run")
    parser.add_argument("--goal", type=float, default=90.0, help="percent of lines and of branches")
    args = parser.parse_args()

    data = sorted(glob.glob(os.path.join(args.data_dir, "*.dat")))
    if not data:
        sys.exit(f"coverage: no coverage data in {args.data_dir}; run make test first")
    info = os.path.join(args.data_dir, "merged.info")
    print(f"coverage: merging {len(data)} data files", flush=True)
    subprocess.run(["verilator_coverage", "--write-info", info] + data, check=True,
                   stdout=subprocess.DEVNULL)

    # Collect the lines and branches of each RTL file. A point counts once
    # for its module, covered when any instance in any build reached it.
    line_hits = collections.defaultdict(dict)
    branch_hits = collections.defaultdict(dict)
    current = None
    with open(info) as handle:
        for raw in handle:
            if raw.startswith("SF:"):
                path = os.path.relpath(raw[3:].strip())
                keep = path.startswith("rtl/") and not any(path.startswith(p) for p in EXCLUDED)
                current = path if keep else None
            elif current and raw.startswith("DA:"):
                number, count = raw[3:].strip().split(",")[:2]
                seen = line_hits[current]
                seen[number] = seen.get(number, False) or int(count) > 0
            elif current and raw.startswith("BRDA:"):
                number, block, branch, count = raw[5:].strip().split(",")
                seen = branch_hits[current]
                key = (number, block, branch)
                seen[key] = seen.get(key, False) or count not in ("0", "-")
    lines = {path: [sum(seen.values()), len(seen)] for path, seen in line_hits.items()}
    branches = {path: [sum(seen.values()), len(seen)] for path, seen in branch_hits.items()}
    # Every design file with procedural code must have been reached by some
    # test; files of only assignments and instances carry no line points
    with open("rtl/ldg.f") as handle:
        design = [name.strip() for name in handle if name.strip().endswith(".sv")]
    procedural = []
    for name in design:
        with open(name) as source:
            if re.search(r"^\s*always", source.read(), re.M):
                procedural.append(name)
    missing = [name for name in procedural if name not in lines]
    if missing:
        sys.exit(f"coverage: no data for {', '.join(missing)}")

    # Report each file below the goal, then the totals
    for prefix, reason in EXCLUDED.items():
        print(f"coverage: excluded {prefix}: {reason}")
    failed = False
    for name, table in (("lines", lines), ("branches", branches)):
        covered = sum(hit for hit, _ in table.values())
        total = sum(count for _, count in table.values())
        for path in sorted(table):
            hit, count = table[path]
            if count and 100.0 * hit / count < args.goal:
                print(f"coverage:   {path}: {hit} of {count} {name} ({100.0 * hit / count:.1f}%)")
        percent = 100.0 * covered / total if total else 0.0
        verdict = "meets" if percent >= args.goal else "MISSES"
        print(f"coverage: {name} {covered} of {total} ({percent:.1f}%), {verdict} the {args.goal:.0f}% goal")
        failed |= percent < args.goal

    # Cover points of the test plan
    print("coverage: test plan cover points", flush=True)
    failed |= not check_user_points(data)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
