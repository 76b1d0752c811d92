#!/usr/bin/env python3
"""Cell counts and timing of a synthesized build before placement."""

import os
import re
import subprocess
import sys

# Slack that leaves room for placement, wires and the clock tree
SLACK_AIM = 0.25
TOP_PATHS = 10
CLOCKS = ("link_clk", "user_clk")

SUMMARY_ROW = re.compile(r"^(\S+) \((\S+)\)\s+(\S+) \((\S+)\)\s+(-?\d+\.\d+)$")
SLACK_LINE = re.compile(r"^\s*(-?\d+\.\d+)\s+slack \((MET|VIOLATED)\)$")
PERIOD_LINE = re.compile(r"^timing period (\S+) (\d+(?:\.\d+)?)$")
HIERARCHY_ROW = re.compile(r"^\s*(\d+)\s+\S+( +)(\S+)$")


def fail(message):
    print(f"timing: FAILED: {message}")
    sys.exit(1)


def flow_variables(work, params, names):
    """Ask the flow's makefile for the values it would use."""
    command = ["make", "-s", "-f", os.path.join(os.environ["FLOW_HOME"], "Makefile"),
               "DESIGN_CONFIG=syn/config.mk", f"WORK_HOME={work}", f"SYNTH_PARAMS={params}"]
    command += [f"print-{name}" for name in names]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        fail(f"flow variables not available: {result.stderr.strip()}")
    values = {}
    for line in result.stdout.splitlines():
        name, _, value = line.partition(": ")
        if name in names:
            values[name] = value.strip()
    for name in names:
        if not values.get(name):
            fail(f"flow variable {name} is empty")
    return values


def unit_cells(stat_path):
    """Cells of the top and of each unit under it, submodules included."""
    if not os.path.isfile(stat_path):
        fail(f"missing report {stat_path}")
    with open(stat_path) as stat:
        lines = stat.read().splitlines()
    if "=== design hierarchy ===" not in lines:
        fail(f"no design hierarchy in {stat_path}")
    units = []
    for line in lines[lines.index("=== design hierarchy ===") + 1:]:
        match = HIERARCHY_ROW.match(line)
        if not match:
            continue
        # The top and its units share the first indent
        depth = (len(match.group(2)) - 1) // 2 + (1 if units else 0)
        if depth <= 2:
            module, _, instance = match.group(3).partition("$")
            units.append((depth, int(match.group(1)), module, instance or module))
    if not units or units[0][0] != 0:
        fail(f"design hierarchy in {stat_path} not understood")
    return units


def parse_timing(lines):
    """Split the OpenSTA output into periods, top paths and worst paths per clock."""
    groups = {}
    periods = {}
    clock = None
    section = None
    for number, raw in enumerate(lines, 1):
        line = raw.rstrip()
        match = PERIOD_LINE.match(line)
        if match:
            periods[match.group(1)] = float(match.group(2))
            continue
        if line.startswith("timing group "):
            name = line.split()[2]
            if name == "end":
                if clock is None or groups[clock]["slack"] is None:
                    fail(f"line {number}: group ended without its worst path")
                clock = None
                section = None
            else:
                clock = name
                groups[clock] = {"paths": [], "worst": [], "slack": None}
                section = "summary"
            continue
        if clock is None:
            if line:
                fail(f"line {number}: unparsed line outside a report: {line}")
            continue
        group = groups[clock]
        if section == "summary":
            if not line or line.startswith("Startpoint ") or set(line) == {"-"}:
                continue
            match = SUMMARY_ROW.match(line)
            if match:
                group["paths"].append((match.group(1), match.group(3), float(match.group(5))))
                continue
            if line.startswith("Startpoint: "):
                section = "path"
            else:
                fail(f"line {number}: unparsed line in the {clock} summary: {line}")
        if section == "path":
            group["worst"].append(line)
            match = SLACK_LINE.match(line)
            if match:
                group["slack"] = float(match.group(1))
                section = "done"
            continue
        if section == "done" and line:
            fail(f"line {number}: unparsed line after the {clock} worst path: {line}")
    return periods, groups


def main():
    if len(sys.argv) not in (2, 3):
        fail("usage: timing.py WORK_HOME [SYNTH_PARAMS]")
    work = os.path.abspath(sys.argv[1])
    params = sys.argv[2] if len(sys.argv) == 3 else ""
    build = params or "default build"
    values = flow_variables(work, params, ["RESULTS_DIR", "REPORTS_DIR", "SLOW_LIB_FILES",
                                           "SDC_FILE", "DESIGN_NAME"])

    # Cells per unit
    units = unit_cells(os.path.join(values["REPORTS_DIR"], "synth_stat.txt"))
    print(f"timing: cells per unit with its submodules, {build}")
    for depth, cells, module, instance in units:
        name = module if depth == 0 else f"{instance.split('.', 1)[-1]} ({module})"
        print(f"  {cells:9d}  {'  ' * depth}{name}")

    # Time the netlist
    netlist = os.path.join(values["RESULTS_DIR"], "1_2_yosys.v")
    for path in [netlist, values["SDC_FILE"]] + values["SLOW_LIB_FILES"].split():
        if not os.path.isfile(path):
            fail(f"missing input {path}")
    environment = dict(os.environ, TIMING_LIBS=values["SLOW_LIB_FILES"], TIMING_NETLIST=netlist,
                       TIMING_SDC=values["SDC_FILE"], TIMING_TOP=values["DESIGN_NAME"],
                       TIMING_PATHS=str(TOP_PATHS))
    print(f"timing: OpenSTA on {netlist}")
    result = subprocess.run(["sta", "-no_init", "-no_splash", "-exit", "syn/timing.tcl"],
                            capture_output=True, text=True, env=environment)
    output = result.stdout + result.stderr
    with open(os.path.join(work, "timing.log"), "w") as log:
        log.write(output)
    if result.returncode != 0:
        fail(f"sta exited with {result.returncode}, see {work}/timing.log")
    periods, groups = parse_timing(output.splitlines())

    # Summary
    for clock in CLOCKS:
        if clock not in groups or clock not in periods or not groups[clock]["paths"]:
            fail(f"no timing report for {clock}")
        period = periods[clock]
        slack = groups[clock]["slack"]
        aim = "meets" if slack >= SLACK_AIM * period else "misses"
        print(f"timing: {clock} period {period:.3f} ns, worst slack {slack:.3f} ns "
              f"({100 * slack / period:.1f}% of the period, {aim} the {100 * SLACK_AIM:.0f}% aim)")
        for start, end, path_slack in groups[clock]["paths"]:
            print(f"  {path_slack:8.3f}  {start} -> {end}")
        print(f"timing: worst {clock} path")
        for line in groups[clock]["worst"]:
            print(f"  {line}")


if __name__ == "__main__":
    main()
