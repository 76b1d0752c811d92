#!/usr/bin/env python3
"""Mutation run over the RTL: draw faulty lines once, then apply each to a copy.

  mutants.py draw UNIT COUNT   add COUNT rows for UNIT's files to dv/mutants.tsv
  mutants.py run [UNIT ...]    apply every enabled row to a copy and run its test

The table lists deliberate test bugs. The product is never changed. A row
enabled as "survives" is a known issue: it runs like the others, and its
survival is reported as known and does not fail the run.
"""

import concurrent.futures
import hashlib
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants.tsv")
BUILD = os.path.join(ROOT, "build", "mutants")
COLUMNS = ["id", "unit", "kind", "file", "line", "old", "new", "test", "enabled"]

# Fixed operator list, tried in this order from a position picked by the draw
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (">=", ">"),
    ("<=", "<"),
    (" < ", " <= "),
    (" > ", " >= "),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("!", ""),
    ("~", ""),
    (" & ", " | "),
    (" | ", " & "),
    (" ^ ", " & "),
]

CONTROL = re.compile(r"\b(if|case|else)\b|state|_r\s*<=\s*[A-Z_]+;|&&|\|\||==|!=")
SKIP = re.compile(r"^\s*(//|assert|assume|cover|\$|localparam|parameter|import|input|output|logic\s|typedef|module|endmodule|function|endfunction|`)")


def read_table():
    rows = []
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            for text in handle:
                if text.startswith("#") or not text.strip():
                    continue
                rows.append(dict(zip(COLUMNS, text.rstrip("\n").split("\t"))))
    return rows


def write_table(rows):
    notes = []
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            notes = [t for t in handle if t.startswith(("# Waived", "# Survived", "# Moved", "#   "))]
    with open(TABLE, "w") as handle:
        handle.write("# Deliberate test bugs: one-line RTL faults applied to a copy, never to the product.\n")
        handle.write("# Written by scripts/mutants.py draw; enabled=yes and survives rows run in CI.\n")
        handle.writelines(notes)
        handle.write("#" + "\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(row[c] for c in COLUMNS) + "\n")


def in_assertion_block(lines, index):
    # Lines after the first concurrent assertion are checks, not logic
    for text in lines[:index]:
        if re.search(r"\bassert\s+property\b|^\s*// Assertions", text):
            return True
    return False


def candidates(files):
    found = []
    for path in files:
        with open(os.path.join(ROOT, path)) as handle:
            lines = handle.read().split("\n")
        for number, text in enumerate(lines, 1):
            if SKIP.search(text) or in_assertion_block(lines, number - 1):
                continue
            if mutate(text, 0) is not None:
                found.append(f"{path}\t{number}")
    return found


def mutate(text, start):
    code, _, comment = text.partition("//")
    for offset in range(len(OPERATORS)):
        old, new = OPERATORS[(start + offset) % len(OPERATORS)]
        if old == "!" and ("!=" in code or "!" not in code):
            continue
        # A nonblocking assignment is not a comparison
        if old == "<=" and re.match(r"^\s*[^()=<>!]+<=", code):
            continue
        if old in code:
            mutated = code.replace(old, new, 1)
            return mutated + ("//" + comment if comment else "")
    return None


def draw(unit, count, files, test):
    rows = read_table()
    taken = {(r["file"], r["line"]) for r in rows}
    pool = [c for c in candidates(files) if tuple(c.split("\t")) not in taken]
    print(f"drawing {count} lines for {unit} from {len(pool)} candidates")
    # A fixed byte stream keeps the draw repeatable
    source = os.path.join(ROOT, "build", "mutants_random")
    os.makedirs(os.path.dirname(source), exist_ok=True)
    with open(source, "wb") as handle:
        handle.write(hashlib.sha256(unit.encode()).digest() * 4096)
    shuffled = subprocess.run(
        ["shuf", f"--random-source={source}"], input="\n".join(pool), capture_output=True,
        text=True, check=True).stdout.split("\n")
    control = [c for c in shuffled if c and is_control(c)]
    data = [c for c in shuffled if c and not is_control(c)]
    picks = control[: (count + 1) // 2] + data[: count // 2]
    picks += [c for c in shuffled if c and c not in picks][: count - len(picks)]
    next_id = max([int(r["id"]) for r in rows] + [0]) + 1
    for pick in picks:
        path, number = pick.split("\t")
        with open(os.path.join(ROOT, path)) as handle:
            text = handle.read().split("\n")[int(number) - 1]
        mutated = mutate(text, next_id)
        if mutated is None:
            continue
        rows.append({"id": str(next_id), "unit": unit, "kind": "control" if is_control(pick) else "data",
                     "file": path, "line": number, "old": text.strip(), "new": mutated.strip(),
                     "test": test, "enabled": "no"})
        print(f"  {next_id}: {path}:{number}")
        next_id += 1
    write_table(rows)


def is_control(pick):
    path, number = pick.split("\t")
    with open(os.path.join(ROOT, path)) as handle:
        text = handle.read().split("\n")[int(number) - 1]
    return bool(CONTROL.search(text.split("//")[0]))


def apply(row, where):
    path = os.path.join(where, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # Follow a line that other edits have moved, if it is still unique
        matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        if not matches:
            return False
        index = min(matches, key=lambda i: abs(i - index))
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return True


def run_one(row):
    where = os.path.join(BUILD, row["id"])
    shutil.rmtree(where, ignore_errors=True)
    for folder in ["rtl", "dv", "scripts"]:
        shutil.copytree(os.path.join(ROOT, folder), os.path.join(where, folder))
    if not apply(row, where):
        return "line gone"
    # Build as make test does, so that the mutant reuses its compiled objects
    environment = dict(os.environ, CCACHE_DIR=os.path.join(ROOT, "build", "ccache"))
    result = subprocess.run(
        [sys.executable, "scripts/run_tests.py", "dv/tests.list", "-k", row["test"],
         "--build-dir", "build/mut", "-j", "2", "--coverage-dir", "build/mut/coverage"],
        cwd=where, capture_output=True, text=True, env=environment)
    log = result.stdout + result.stderr
    with open(os.path.join(where, "run.log"), "w") as handle:
        handle.write(log)
    if "BUILD FAILED" in log:
        return "no build"
    if re.search(r"^0 passed, 0 failed", log, re.M):
        return "no test ran"
    return "killed" if result.returncode != 0 else "survived"


def run(units):
    rows = [r for r in read_table()
            if r["enabled"] in ("yes", "survives") and (not units or r["unit"] in units)]
    os.makedirs(BUILD, exist_ok=True)
    print(f"running {len(rows)} mutants", flush=True)
    killed = 0
    failed = 0
    known = 0
    jobs = max(1, (os.cpu_count() or 2) // 2)
    with concurrent.futures.ThreadPoolExecutor(jobs) as pool:
        futures = {pool.submit(run_one, row): row for row in rows}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            outcome = future.result()
            # Report a listed survivor as known, and its kill as unexpected
            if row["enabled"] == "survives" and outcome in ("survived", "killed"):
                outcome = "survived (known issue)" if outcome == "survived" else "killed (listed as surviving)"
            print(f"mutant {row['id']} ({row['unit']}, {row['file']}:{row['line']}) "
                  f"against {row['test']}: {outcome}", flush=True)
            if outcome.startswith("killed"):
                killed += 1
            elif outcome == "survived (known issue)":
                known += 1
            else:
                failed += 1
    print(f"{killed} passed, {failed} failed, {known} known survivors")
    return 1 if failed or not rows else 0


def main():
    if len(sys.argv) >= 2 and sys.argv[1] == "run":
        sys.exit(run(sys.argv[2:]))
    if len(sys.argv) >= 6 and sys.argv[1] == "draw":
        draw(sys.argv[2], int(sys.argv[3]), sys.argv[5:], sys.argv[4])
        return
    print(__doc__.replace("draw UNIT COUNT", "draw UNIT COUNT TEST FILE..."))
    sys.exit(2)


if __name__ == "__main__":
    main()
