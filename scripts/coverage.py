#!/usr/bin/env python3
"""Merge the coverage data of a test run and check the RTL against its goal.

Every test of `make test` writes a Verilator coverage file. This script merges
them, counts the lines and branches of each RTL file, prints the files below
the goal, and fails when the design as a whole is below it or when there is
no data to read.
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
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
