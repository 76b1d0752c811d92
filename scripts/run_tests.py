#!/usr/bin/env python3
"""Build and run the Verilator tests named in a test list.

Each distinct combination of top module, sources and parameters is built
once. A test passes when its output contains "TEST PASSED" and it exits with
code 0. The line format is described at the top of dv/tests.list.
"""

import argparse
import concurrent.futures
import fnmatch
import hashlib
import os
import re
import shutil
import subprocess
import sys
import time


class Test:
    def __init__(self, name, top, sources, params, plusargs, xfail, line):
        self.name = name
        self.top = top
        self.sources = sources
        self.params = params
        self.plusargs = plusargs
        self.xfail = xfail
        self.line = line

    def build_key(self):
        text = " ".join([self.top] + self.sources + self.params)
        return self.top + "_" + hashlib.sha1(text.encode()).hexdigest()[:10]


def parse_list(path):
    tests = []
    names = set()
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.split("#", 1)[0].strip()
            if not line:
                continue
            tokens = line.split()
            where = f"{path}:{number}"
            if len(tokens) < 3:
                sys.exit(f"{where}: need a name, a top module and at least one source")
            name, top = tokens[0], tokens[1]
            sources, params, plusargs, xfail = [], [], [], False
            for token in tokens[2:]:
                if token == "xfail":
                    xfail = True
                elif token.startswith("-G"):
                    params.append(token)
                elif token.startswith("+"):
                    plusargs.append(token)
                elif token.endswith((".f", ".sv", ".v", ".vlt")):
                    sources.append(token)
                else:
                    sys.exit(f"{where}: can't parse '{token}'")
            if name in names:
                sys.exit(f"{where}: test {name} listed twice")
            names.add(name)
            tests.append(Test(name, top, sources, params, plusargs, xfail, number))
    return tests


def build(test, build_dir, log_dir, jobs):
    """Compile one build; return (ok, binary, log path)."""
    key = test.build_key()
    obj_dir = os.path.join(build_dir, key)
    log_path = os.path.join(log_dir, f"build_{key}.log")
    command = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal",
               "-j", str(jobs), "--output-split", "20000", "--output-split-cfuncs", "2000",
               "--top-module", test.top, "-Mdir", obj_dir, "-o", "sim"]
    make_flags = []
    if shutil.which("ccache"):
        make_flags.append("OBJCACHE=ccache")
    extra_rules = os.path.join("dv", "tb", f"{test.top}.mk")
    if os.path.exists(extra_rules):
        make_flags += ["-f", os.path.abspath(extra_rules)]
    for flag in make_flags:
        command += ["-MAKEFLAGS", flag]
    for source in test.sources:
        command += ["-f", source] if source.endswith(".f") else [source]
    command += test.params
    start = time.time()
    with open(log_path, "w") as log:
        log.write(" ".join(command) + "\n")
        log.flush()
        result = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT)
    ok = result.returncode == 0
    print(f"{'built' if ok else 'BUILD FAILED'}  {key}  ({time.time() - start:.0f} s)"
          + ("" if ok else f"  see {log_path}"), flush=True)
    return ok, os.path.join(obj_dir, "sim"), log_path


def run(test, binary, log_dir, timeout):
    """Run one test; return (passed, reason)."""
    log_path = os.path.join(log_dir, f"{test.name}.log")
    start = time.time()
    with open(log_path, "w") as log:
        log.write(" ".join([binary] + test.plusargs) + "\n")
        log.flush()
        try:
            result = subprocess.run([binary] + test.plusargs, stdout=subprocess.PIPE,
                                    stderr=subprocess.STDOUT, timeout=timeout)
            output = result.stdout.decode(errors="replace")
            code = result.returncode
        except subprocess.TimeoutExpired as expired:
            output = (expired.stdout or b"").decode(errors="replace")
            code = None
        log.write(output)
    elapsed = time.time() - start
    if code is None:
        return False, f"wall-clock timeout after {timeout} s", elapsed, log_path
    failure = re.search(r"^TEST FAILED.*$", output, re.MULTILINE)
    if failure:
        return False, failure.group(0), elapsed, log_path
    if code != 0:
        return False, f"exit code {code}", elapsed, log_path
    if not re.search(r"^TEST PASSED\s*$", output, re.MULTILINE):
        return False, "no TEST PASSED line", elapsed, log_path
    return True, "", elapsed, log_path


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("test_list")
    parser.add_argument("-k", dest="patterns", action="append", default=[],
                        help="run only tests whose name matches this glob (repeatable)")
    parser.add_argument("-j", dest="jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--build-dir", default=os.environ.get("BUILD", "build"))
    parser.add_argument("--timeout", type=int, default=900,
                        help="wall-clock limit of one test run in seconds")
    args = parser.parse_args()

    tests = parse_list(args.test_list)
    if args.patterns:
        tests = [t for t in tests if any(fnmatch.fnmatch(t.name, p) for p in args.patterns)]
    if not tests:
        print("0 passed, 0 failed")
        print("no test selected", file=sys.stderr)
        return 1

    # Share compiled objects between builds; a mutant rebuilds only the file it changes
    os.environ.setdefault("CCACHE_DIR", os.path.abspath(os.path.join(args.build_dir, "ccache")))
    os.environ.setdefault("CCACHE_SLOPPINESS", "pch_defines,time_macros,include_file_mtime,include_file_ctime")

    build_dir = os.path.join(args.build_dir, "tests")
    log_dir = os.path.join(build_dir, "logs")
    os.makedirs(log_dir, exist_ok=True)

    # Build each distinct combination once
    builds = {}
    for test in tests:
        builds.setdefault(test.build_key(), test)
    # Start the largest builds first; each compiles its C++ in parallel too
    print(f"building {len(builds)} configurations for {len(tests)} tests on {args.jobs} jobs",
          flush=True)
    start = time.time()
    order = sorted(builds.items(), key=lambda item: item[1].top != "ldg_tb_top")
    per_build = max(1, min(args.jobs, 4))
    with concurrent.futures.ThreadPoolExecutor(max(1, args.jobs // per_build * 2)) as pool:
        futures = {key: pool.submit(build, test, build_dir, log_dir, per_build)
                   for key, test in order}
        built = {key: future.result() for key, future in futures.items()}
    print(f"builds done in {time.time() - start:.0f} s", flush=True)
    start = time.time()

    # Run the tests and report each as it ends
    passed = failed = xfailed = 0

    def report(test, result, reason, elapsed, log_path):
        nonlocal passed, failed, xfailed
        if result and test.xfail:
            passed += 1
            print(f"XPASS  {test.name}  ({elapsed:.1f} s)  listed as a known issue", flush=True)
        elif result:
            passed += 1
            print(f"PASS   {test.name}  ({elapsed:.1f} s)", flush=True)
        elif test.xfail:
            xfailed += 1
            print(f"XFAIL  {test.name}  {reason}  [{log_path}]", flush=True)
        else:
            failed += 1
            print(f"FAIL   {test.name}  {reason}  [{log_path}]", flush=True)

    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        futures = {}
        for test in tests:
            ok, binary, build_log = built[test.build_key()]
            if ok:
                futures[pool.submit(run, test, binary, log_dir, args.timeout)] = test
            else:
                report(test, False, "build failed", 0.0, build_log)
        for future in concurrent.futures.as_completed(futures):
            report(futures[future], *future.result())

    print(f"runs done in {time.time() - start:.0f} s", flush=True)
    summary = f"{passed} passed, {failed} failed"
    if any(t.xfail for t in tests):
        summary += f", {xfailed} xfail"
    print(summary)
    return 1 if failed or passed + xfailed == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
