#!/usr/bin/env python3
"""Build and run the Verilator tests named in a test list.

Each distinct combination of top module, sources and parameters is built
once. A test passes when its output contains "TEST PASSED" and it exits with
code 0. The line format is described at the top of dv/tests.list.

Builds and runs share one pool of job slots (-j) and a memory budget. Each
test starts as soon as its own build is done. The longest work starts first,
estimated from the times of an earlier run in the same build folder, or else
from how many tests share the top module.

Every test starts from random initial state. Each build randomizes the initial
value of every four-state variable and every explicit X, and each test runs
with a seed of its own, taken from its name unless the list gives
+verilator+seed+N. The seed is printed with the result.
"""

import argparse
import concurrent.futures
import fnmatch
import hashlib
import json
import math
import os
import re
import shutil
import subprocess
import sys
import threading
import time
import zlib

# Memory that one job may take, in GB
BUILD_GB_PER_JOB = 1.0
VERILATE_GB = 0.6
RUN_GB = 0.3


# Bytes of generated C++ in one compilation unit, for optimized and for
# unoptimized code
UNIT_BYTES = {"fast": 3_000_000, "slow": 5_000_000}

# Fewest units of one kind that share a precompiled header
PCH_UNITS = 3

# Folder of coverage data, or None for builds without coverage
COVERAGE = None


def call(command, log, timeout=None):
    """Run a command into an open log.

    Return the exit code (None on a timeout), the CPU seconds and the peak
    memory in MB of the largest process. Both cover the command and every
    process it waited for, so a make counts its compilers.
    """
    process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT)
    expired = threading.Event()

    def stop():
        expired.set()
        process.kill()
    timer = threading.Timer(timeout, stop) if timeout else None
    if timer:
        timer.start()
    _, status, usage = os.wait4(process.pid, 0)
    if timer:
        timer.cancel()
    process.returncode = os.waitstatus_to_exitcode(status)
    cpu = usage.ru_utime + usage.ru_stime
    return (None if expired.is_set() else process.returncode), cpu, usage.ru_maxrss / 1024


def init_seed(name):
    """Seed of a test's initial state, fixed by its name and never zero."""
    return zlib.crc32(name.encode()) % 0x7FFF_FFFF + 1


class Test:
    def __init__(self, name, top, sources, params, plusargs, xfail, line):
        self.name = name
        self.top = top
        self.sources = sources
        self.params = params
        self.plusargs = plusargs
        self.xfail = xfail
        self.line = line

        # Randomize the initial state from a seed of the test's own
        self.seed = init_seed(name)
        given = [arg for arg in plusargs if arg.startswith("+verilator+seed+")]
        if given:
            self.seed = int(given[-1].rsplit("+", 1)[1])
        else:
            self.plusargs = self.plusargs + [f"+verilator+seed+{self.seed}"]
        if not any(arg.startswith("+verilator+rand+reset+") for arg in plusargs):
            self.plusargs = ["+verilator+rand+reset+2"] + self.plusargs

    def build_key(self):
        text = " ".join([self.top] + self.sources + self.params + (["coverage"] if COVERAGE else []))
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


def verilate(test, obj_dir, log_path):
    """Convert one build to C++; return (success, CPU seconds)."""
    command = ["verilator", "--cc", "--exe", "--main", "--timing", "--assert", "-Wno-fatal",
               "--x-initial", "unique", "--x-assign", "unique",
               "--output-split", "20000", "--output-split-cfuncs", "2000",
               "--top-module", test.top, "-Mdir", obj_dir, "-o", "sim"]
    if COVERAGE:
        command += ["--coverage-line", "--coverage-user"]
    for source in test.sources:
        command += ["-f", source] if source.endswith(".f") else [source]
    command += test.params
    with open(log_path, "w") as log:
        log.write(" ".join(command) + "\n")
        log.flush()
        code, cpu, _ = call(command, log)
    return code == 0, cpu


def read_classes(obj_dir, top):
    """The generated C++ files of one build by kind, as listed in its make rules."""
    lists = {"fast": [], "slow": [], "global": []}
    kind = None
    with open(os.path.join(obj_dir, f"V{top}_classes.mk")) as handle:
        for text in handle:
            match = re.match(r"VM_(CLASSES|SUPPORT|GLOBAL)_(FAST|SLOW) \+= \\", text)
            if match:
                kind = "global" if match.group(1) == "GLOBAL" else match.group(2).lower()
            elif kind and text.startswith("  ") and text.strip() != "\\":
                lists[kind].append(text.split()[0])
            else:
                kind = None
    return lists


def is_test_process(path):
    """True for a file that holds only initial processes and no scheduled logic."""
    with open(path, errors="replace") as handle:
        text = handle.read()
    return (re.search(r"^VlCoroutine .*_eval_initial__", text, re.MULTILINE) is not None
            and re.search(r"^void .*___(nba|act|ico)_", text, re.MULTILINE) is None)


def plan_units(test, obj_dir):
    """Join the generated files of one build into larger compilation units.

    Return the make arguments that compile the units, the number of units and
    the objects of the Verilator runtime.
    """
    prefix = f"V{test.top}"
    files = read_classes(obj_dir, test.top)
    runtime = [name + ".o" for name in files.pop("global")]

    # Compile test processes like the slow code, as they mostly wait on events
    moved = [name for name in files["fast"] if is_test_process(os.path.join(obj_dir, name + ".cpp"))]
    files["fast"] = [name for name in files["fast"] if name not in moved]
    files["slow"] += moved

    # Cut each kind into runs of files in the order Verilator wrote them, so
    # that a small change to the design moves few files to another unit
    units = {}
    for kind, names in files.items():
        units[kind] = []
        size = 0
        for name in names:
            length = os.path.getsize(os.path.join(obj_dir, name + ".cpp"))
            if not units[kind] or size + length > UNIT_BYTES[kind]:
                units[kind].append([])
                size = 0
            units[kind][-1].append(name)
            size += length

    rules = ["# Compilation units of this build, written by scripts/run_tests.py", ""]
    arguments = ["VM_DEFAULT_RULES=0", "VM_PARALLEL_BUILDS=1",
                 "VM_SUPPORT_FAST=", "VM_SUPPORT_SLOW="]
    for kind, groups in units.items():
        names = []
        for index, group in enumerate(groups):
            name = f"{prefix}__unit_{kind}_{index}"
            names.append(name)
            with open(os.path.join(obj_dir, name + ".cpp"), "w") as handle:
                handle.write("// Written by scripts/run_tests.py\n")
                handle.writelines(f'#include "{member}.cpp"\n' for member in group)
        arguments.append(f"VM_CLASSES_{kind.upper()}={' '.join(names)}")
        if not names:
            continue
        # A precompiled header costs about as much as three units spend reading the headers
        header = len(names) >= PCH_UNITS
        flags = "$(OPT_FAST)" if kind == "fast" else "$(OPT_SLOW)"
        rules.append(f"$(addsuffix .o, {' '.join(names)}): %.o: %.cpp"
                     + (f" $(VK_PCH_H).{kind}.gch" if header else ""))
        rules.append(f"\t$(OBJCACHE) $(CXX) {flags} $(CXXFLAGS) $(CPPFLAGS)"
                     + (f" $(VK_PCH_I_{kind.upper()})" if header else "") + " -c $<")
        rules.append("")
    rules += [
        "%.o: %.cpp",
        "\t$(OBJCACHE) $(CXX) $(OPT_FAST) $(CXXFLAGS) $(CPPFLAGS) -c -o $@ $<",
        "",
        "$(VK_GLOBAL_OBJS): %.o: %.cpp",
        "\t$(OBJCACHE) $(CXX) $(OPT_GLOBAL) $(CXXFLAGS) $(CPPFLAGS) -c -o $@ $<",
        "",
        "%.fast.gch: %",
        "\t$(OBJCACHE) $(CXX) $(OPT_FAST) $(CXXFLAGS) $(CPPFLAGS) $(CFG_CXXFLAGS_PCH) $< -o $@",
        "",
        "%.slow.gch: %",
        "\t$(OBJCACHE) $(CXX) $(OPT_SLOW) $(CXXFLAGS) $(CPPFLAGS) $(CFG_CXXFLAGS_PCH) $< -o $@",
    ]
    with open(os.path.join(obj_dir, f"{prefix}__units.mk"), "w") as handle:
        handle.write("\n".join(rules) + "\n")
    arguments += ["-f", f"{prefix}__units.mk"]
    return arguments, sum(len(groups) for groups in units.values()), runtime


def compile_model(test, obj_dir, log_path, jobs, arguments, targets=("sim",)):
    """Compile the C++ of one build; return (success, CPU seconds)."""
    command = ["make", "-C", obj_dir, "-f", f"V{test.top}.mk", "-j", str(jobs)] + arguments
    if shutil.which("ccache"):
        command.append("OBJCACHE=ccache")
    command += targets
    with open(log_path, "a") as log:
        log.write(" ".join(command) + "\n")
        log.flush()
        code, cpu, peak = call(command, log)
        log.write(f"{cpu:.0f} CPU s, largest process {peak:.0f} MB\n")
    return code == 0, cpu


def prune(obj_dir):
    """Delete everything of a linked build but its program, to bound the disk a full run takes."""
    for entry in os.listdir(obj_dir):
        path = os.path.join(obj_dir, entry)
        if entry == "sim":
            continue
        if os.path.isdir(path):
            shutil.rmtree(path, ignore_errors=True)
        else:
            os.remove(path)


def run(test, binary, log_dir, timeout):
    """Run one test; return (passed, reason, seconds, log path, CPU seconds)."""
    log_path = os.path.join(log_dir, f"{test.name}.log")
    command = [binary] + test.plusargs
    if COVERAGE:
        command.append(f"+verilator+coverage+file+{os.path.join(COVERAGE, test.name + '.dat')}")
    start = time.time()
    with open(log_path, "w") as log:
        log.write(" ".join(command) + "\n")
        log.flush()
        code, cpu, _ = call(command, log, timeout)
    elapsed = time.time() - start
    with open(log_path, errors="replace") as log:
        output = log.read()
    if code is None:
        return False, f"wall-clock timeout after {timeout} s", elapsed, log_path, cpu
    failure = re.search(r"^TEST FAILED.*$", output, re.MULTILINE)
    if failure:
        return False, failure.group(0), elapsed, log_path, cpu
    if code != 0:
        return False, f"exit code {code}", elapsed, log_path, cpu
    if not re.search(r"^TEST PASSED\s*$", output, re.MULTILINE):
        return False, "no TEST PASSED line", elapsed, log_path, cpu
    return True, "", elapsed, log_path, cpu


def memory_budget():
    """Memory in GB that the jobs may use, leaving 1 GB to the rest of the machine."""
    try:
        with open("/proc/meminfo") as handle:
            for text in handle:
                if text.startswith("MemAvailable:"):
                    return max(1.0, int(text.split()[1]) / 2**20 - 1.0)
    except OSError:
        pass
    return float("inf")


class Job:
    def __init__(self, kind, name, slots, memory, estimate, work):
        self.kind = kind
        self.name = name
        self.slots = slots
        self.memory = memory
        self.estimate = estimate
        self.work = work


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("test_list")
    parser.add_argument("-k", dest="patterns", action="append", default=[],
                        help="run only tests whose name matches this glob (repeatable)")
    parser.add_argument("-j", dest="jobs", type=int, default=os.cpu_count() or 1,
                        help="job slots shared by compiles and test runs")
    parser.add_argument("--build-jobs", type=int, default=4,
                        help="most compile jobs of one build")
    parser.add_argument("--build-dir", default=os.environ.get("BUILD", "build"))
    parser.add_argument("--timeout", type=int, default=900,
                        help="wall-clock limit of one test run in seconds")
    parser.add_argument("--keep-objects", action="store_true",
                        help="keep the C++ and object files of each build after linking")
    parser.add_argument("--coverage-dir",
                        help="build with line and branch coverage and write each test's data here")
    args = parser.parse_args()

    # Keep coverage builds apart from the others
    global COVERAGE
    if args.coverage_dir:
        COVERAGE = os.path.abspath(args.coverage_dir)
        os.makedirs(COVERAGE, exist_ok=True)

    all_tests = parse_list(args.test_list)
    tests = all_tests
    if args.patterns:
        tests = [t for t in tests if any(fnmatch.fnmatch(t.name, p) for p in args.patterns)]
    if not tests:
        print("0 passed, 0 failed")
        print("no test selected", file=sys.stderr)
        return 1

    # Share compiled objects between builds; a mutant rebuilds only the files it changes
    os.environ.setdefault("CCACHE_DIR", os.path.abspath(os.path.join(args.build_dir, "ccache")))
    os.environ.setdefault("CCACHE_SLOPPINESS", "pch_defines,time_macros,include_file_mtime,include_file_ctime")

    build_dir = os.path.join(args.build_dir, "tests")
    log_dir = os.path.join(build_dir, "logs")
    os.makedirs(log_dir, exist_ok=True)

    # Estimate each build and run from an earlier run, or else from the tests per top module
    times_path = os.path.join(build_dir, "times.json")
    try:
        with open(times_path) as handle:
            times = json.load(handle)
    except (OSError, ValueError):
        times = {}
    tests_per_top = {}
    for test in all_tests:
        tests_per_top[test.top] = tests_per_top.get(test.top, 0) + 1

    def guess(test):
        size = 1
        for param in test.params:
            value = param.split("=", 1)[-1]
            size *= max(1, int(value)) if value.isdigit() else 1
        return tests_per_top[test.top] * 10 + math.log2(size)

    builds = {}
    for test in tests:
        builds.setdefault(test.build_key(), []).append(test)
    slots = max(1, args.jobs)
    per_build = max(1, min(slots, args.build_jobs))
    budget = memory_budget()
    print(f"building {len(builds)} configurations for {len(tests)} tests on {slots} job slots, "
          f"{budget:.1f} GB", flush=True)

    passed = failed = xfailed = 0
    built = {}
    measured = {}
    cpu_spent = {"convert": 0.0, "compile": 0.0, "run": 0.0}
    conversion_cpu = {}
    units = {}
    cached = shutil.which("ccache") is not None
    runtime_lock = threading.Lock()
    runtime_claimed = []
    runtime_ready = threading.Event()

    def report(test, result, reason, elapsed, log_path, cpu=0.0):
        nonlocal passed, failed, xfailed
        cpu_spent["run"] += cpu
        seed = f"init seed {test.seed}"
        if result and test.xfail:
            passed += 1
            print(f"XPASS  {test.name}  ({elapsed:.1f} s, {seed})  listed as a known issue",
                  flush=True)
        elif result:
            passed += 1
            print(f"PASS   {test.name}  ({elapsed:.1f} s, {seed})", flush=True)
        elif test.xfail:
            xfailed += 1
            print(f"XFAIL  {test.name}  {reason}  ({seed})  [{log_path}]", flush=True)
        else:
            failed += 1
            print(f"FAIL   {test.name}  {reason}  ({seed})  [{log_path}]", flush=True)

    def run_estimate(test):
        return times.get("run " + test.name, guess(test) / 10)

    def build_estimate(key):
        runs = [run_estimate(t) for t in builds[key]]
        return times.get("build " + key, guess(builds[key][0])) + max(max(runs), sum(runs) / slots)

    def make_verilate(key):
        test = builds[key][0]
        obj_dir = os.path.join(build_dir, key)
        log_path = os.path.join(log_dir, f"build_{key}.log")

        def work():
            start = time.time()
            ok, cpu = verilate(test, obj_dir, log_path)
            if ok:
                units[key] = plan_units(test, obj_dir)
            return ok, time.time() - start, obj_dir, log_path, cpu
        return Job("verilate", key, 1, VERILATE_GB, build_estimate(key), work)

    def make_compile(key, spent, obj_dir, log_path):
        test = builds[key][0]
        arguments, count, runtime = units[key]
        jobs = max(1, min(per_build, count))

        def work():
            start = time.time()
            cpu = 0.0
            # Let the first build fill the compiler cache with the Verilator
            # runtime while the others wait, rather than all compiling it at once
            if cached:
                with runtime_lock:
                    first = not runtime_claimed
                    runtime_claimed.append(key)
                if first:
                    try:
                        cpu = compile_model(test, obj_dir, log_path, len(runtime), arguments,
                                            runtime)[1]
                    finally:
                        runtime_ready.set()
                else:
                    runtime_ready.wait()
            ok, more = compile_model(test, obj_dir, log_path, jobs, arguments)
            cpu += more
            if ok and not args.keep_objects:
                prune(obj_dir)
            return ok, spent + time.time() - start, obj_dir, log_path, cpu
        return Job("compile", key, jobs, jobs * BUILD_GB_PER_JOB, build_estimate(key), work)

    def make_run(test):
        binary = built[test.build_key()]

        def work():
            return run(test, binary, log_dir, args.timeout)
        return Job("run", test, 1, RUN_GB, run_estimate(test), work)

    # Start the longest ready jobs while a slot is free. A build may take a few
    # slots more than are left, which keeps every core busy.
    start_all = time.time()
    ready = [make_verilate(key) for key in builds]
    running = {}
    used_slots = 0
    used_memory = 0.0
    with concurrent.futures.ThreadPoolExecutor(slots + len(builds)) as pool:
        while ready or running:
            ready.sort(key=lambda job: -job.estimate)
            for job in list(ready):
                fits = used_slots < slots and used_memory + job.memory <= budget
                if fits or not running:
                    ready.remove(job)
                    running[pool.submit(job.work)] = job
                    used_slots += job.slots
                    used_memory += job.memory
            done, _ = concurrent.futures.wait(running, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                job = running.pop(future)
                used_slots -= job.slots
                used_memory -= job.memory
                if job.kind == "run":
                    result = future.result()
                    measured["run " + job.name.name] = round(result[2], 1)
                    report(job.name, *result)
                    continue
                ok, elapsed, obj_dir, log_path, cpu = future.result()
                if job.kind == "verilate":
                    cpu_spent["convert"] += cpu
                    conversion_cpu[job.name] = cpu
                    if ok:
                        ready.append(make_compile(job.name, elapsed, obj_dir, log_path))
                        continue
                else:
                    cpu_spent["compile"] += cpu
                    cpu += conversion_cpu[job.name]
                print(f"{'built' if ok else 'BUILD FAILED'}  {job.name}  ({elapsed:.0f} s, "
                      f"{cpu:.0f} CPU s)" + ("" if ok else f"  see {log_path}"), flush=True)
                if ok:
                    measured["build " + job.name] = round(elapsed)
                    built[job.name] = os.path.join(obj_dir, "sim")
                    ready += [make_run(test) for test in builds[job.name]]
                else:
                    # A known issue covers a test's result, never a broken build
                    for test in builds[job.name]:
                        test.xfail = False
                        report(test, False, "build failed", 0.0, log_path)

    # Keep the longest build time, as a build that was up to date takes no time
    for name, seconds in measured.items():
        times[name] = max(seconds, times.get(name, 0)) if name.startswith("build ") else seconds
    with open(times_path, "w") as handle:
        json.dump(times, handle, indent=1, sort_keys=True)

    print(f"builds and runs done in {time.time() - start_all:.0f} s", flush=True)
    print(f"CPU time: conversion {cpu_spent['convert']:.0f} s, compilation "
          f"{cpu_spent['compile']:.0f} s, test runs {cpu_spent['run']:.0f} s, total "
          f"{sum(cpu_spent.values()):.0f} s", flush=True)
    summary = f"{passed} passed, {failed} failed"
    if any(t.xfail for t in tests):
        summary += f", {xfailed} xfail"
    print(summary)
    return 1 if failed or passed + xfailed == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
