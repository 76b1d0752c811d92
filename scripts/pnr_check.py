#!/usr/bin/env python3
"""Routing, DRC, antennas and slack of a finished layout run."""

import glob
import os
import re
import sys

CORNERS = ("slow", "fast")
CLOCKS = ("link_clk", "user_clk", "link_io_clk", "user_io_clk")
CHECKS = ("setup", "hold")
LINK_CLOCKS = ("link_clk", "link_io_clk")
USER_CLOCKS = ("user_clk", "user_io_clk")
CROSSINGS = tuple([(a, b) for a in LINK_CLOCKS for b in USER_CLOCKS] +
                  [(a, b) for a in USER_CLOCKS for b in LINK_CLOCKS])

# Crossings that the build must contain: the counts and arrays in both
# directions, and the broadcast receive outputs from link-clock entries
NEEDED_CROSSINGS = (("link_clk", "user_clk"), ("user_clk", "link_clk"), ("link_clk", "user_io_clk"))

SLACK_LINE = re.compile(r"^slack (\S+) (\S+) (setup|hold) (-?\d+(?:\.\d+)?|none)$")
CROSSING_LINE = re.compile(r"^crossing (\S+) (\S+) (\S+) (?:(-?\d+(?:\.\d+)?) (\S+)|none)$")
NETS_LINE = re.compile(r"^nets (signal|unrouted) (\d+)$")
VIOLATIONS_LINE = re.compile(r"\[INFO DRT-0199\]\s+Number of violations = (\d+)\.")
AREA_LINE = re.compile(r"^Design area (\d+(?:\.\d+)?) um\^2 (\d+(?:\.\d+)?)% utilization\.$")
ANTENNA_NETS_LINE = re.compile(r"\[INFO ANT-0002\] Found (\d+) net violations\.")
ANTENNA_PINS_LINE = re.compile(r"\[INFO ANT-0001\] Found (\d+) pin violations\.")
ANTENNA_NET = re.compile(r"^Net (\S+)$")
ELAPSED_LINE = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\.")


def fail(message):
    print(f"pnr: FAILED: {message}")
    sys.exit(1)


def read_lines(path):
    if not os.path.isfile(path):
        fail(f"missing report {path}")
    with open(path) as report:
        return report.read().splitlines()


def layout_figures(path):
    """Slack per corner, clock and check, crossing slack, and the net counts."""
    slack = {}
    crossings = {}
    nets = {}
    for line in read_lines(path):
        match = SLACK_LINE.match(line)
        if match:
            corner, clock, check, value = match.groups()
            slack[(corner, clock, check)] = value
            continue
        match = CROSSING_LINE.match(line)
        if match:
            corner, source, destination, value, endpoint = match.groups()
            crossings[(corner, source, destination)] = (value, endpoint)
            continue
        match = NETS_LINE.match(line)
        if match:
            nets[match.group(1)] = int(match.group(2))
            continue
        fail(f"unparsed line in {path}: {line!r}")
    return slack, crossings, nets


def route_violations(drc_path, route_log):
    """Markers in the router's DRC report, checked against its last iteration."""
    markers = 0
    for line in read_lines(drc_path):
        if line.startswith("violation type:"):
            markers += 1
        elif line.strip() and not re.match(r"^\s+(srcs|bbox|comment|congestion information)", line):
            fail(f"unparsed line in {drc_path}: {line!r}")
    counts = [int(m.group(1)) for line in read_lines(route_log) for m in [VIOLATIONS_LINE.search(line)] if m]
    if not counts:
        fail(f"no violation count in {route_log}")
    if counts[-1] != markers:
        fail(f"{route_log} ends at {counts[-1]} violations, {drc_path} lists {markers}")
    return markers


def antenna_violations(report_path, route_log):
    """Nets and pins in violation at the flow's last antenna check, after repair."""
    nets = [int(m.group(1)) for line in read_lines(route_log) for m in [ANTENNA_NETS_LINE.search(line)] if m]
    pins = [int(m.group(1)) for line in read_lines(route_log) for m in [ANTENNA_PINS_LINE.search(line)] if m]
    if not nets or not pins:
        fail(f"no antenna check in {route_log}")

    # The report lists each violating net with its pins, layers and ratios below it
    listed = 0
    for line in read_lines(report_path):
        if ANTENNA_NET.match(line):
            listed += 1
        elif line.strip() and not line.startswith(" "):
            fail(f"unparsed line in {report_path}: {line!r}")
    if listed != nets[-1]:
        fail(f"{route_log} ends at {nets[-1]} antenna nets, {report_path} lists {listed}")
    return nets[-1], pins[-1]


def design_area(log_path):
    """Area and utilization as the final stage reports them."""
    for line in reversed(read_lines(log_path)):
        match = AREA_LINE.match(line)
        if match:
            return float(match.group(1)), float(match.group(2))
    fail(f"no design area in {log_path}")


def run_time(log_dir):
    """Wall time of the stage logs, the last figure of each, in minutes."""
    total = 0.0
    logs = sorted(glob.glob(os.path.join(log_dir, "*.log")))
    if not logs:
        fail(f"no stage logs in {log_dir}")
    for path in logs:
        matches = [m for m in map(ELAPSED_LINE.match, read_lines(path)) if m]
        if matches:
            hours, minutes, seconds = matches[-1].groups()
            total += int(hours or 0) * 60 + int(minutes) + float(seconds) / 60
    return total


def main():
    if len(sys.argv) != 2:
        fail("usage: pnr_check.py <work folder>")
    work = sys.argv[1]
    reports = os.path.join(work, "reports", "ihp-sg13g2", "ldg", "base")
    logs = os.path.join(work, "logs", "ihp-sg13g2", "ldg", "base")
    errors = []

    # Read the flow's own figures
    print(f"pnr: reading reports under {reports}")
    slack, crossings, nets = layout_figures(os.path.join(reports, "6_ldg_layout.rpt"))
    violations = route_violations(os.path.join(reports, "5_route_drc.rpt"),
                                  os.path.join(logs, "5_2_route.log"))
    antenna_nets, antenna_pins = antenna_violations(os.path.join(reports, "drt_antennas.log"),
                                                    os.path.join(logs, "5_2_route.log"))
    area, utilization = design_area(os.path.join(logs, "6_report.log"))
    minutes = run_time(logs)

    # Check slack at every corner and clock
    for corner in CORNERS:
        for clock in CLOCKS:
            for check in CHECKS:
                value = slack.get((corner, clock, check))
                if value is None:
                    fail(f"no {check} slack for {clock} at the {corner} corner")
                print(f"pnr: {corner:4} {clock:8} {check:5} worst slack {value} ns")
                if value == "none":
                    errors.append(f"no {check} path for {clock} at the {corner} corner")
                elif float(value) < 0:
                    errors.append(f"{check} slack {value} ns for {clock} at the {corner} corner")
    extra = sorted(set(slack) - {(c, k, x) for c in CORNERS for k in CLOCKS for x in CHECKS})
    if extra:
        errors.append(f"unexpected slack entries {extra}")

    # Check the bounded clock crossings at every corner
    for corner in CORNERS:
        for source, destination in CROSSINGS:
            entry = crossings.get((corner, source, destination))
            if entry is None:
                fail(f"no crossing slack from {source} to {destination} at the {corner} corner")
            value, endpoint = entry
            if value is None:
                print(f"pnr: {corner:4} {source:11} to {destination:11} crossing: no paths")
                if (source, destination) in NEEDED_CROSSINGS:
                    errors.append(f"no crossing path from {source} to {destination} at the {corner} corner")
                continue
            print(f"pnr: {corner:4} {source:11} to {destination:11} crossing worst slack {value} ns at {endpoint}")
            if float(value) < 0:
                errors.append(f"crossing slack {value} ns from {source} to {destination} at the {corner} corner")
    extra = sorted(set(crossings) - {(c, s, d) for c in CORNERS for s, d in CROSSINGS})
    if extra:
        errors.append(f"unexpected crossing entries {extra}")

    # Check routing
    for name in ("signal", "unrouted"):
        if name not in nets:
            fail(f"no {name} net count in the layout report")
    print(f"pnr: {nets['signal']} signal nets, {nets['unrouted']} unrouted")
    print(f"pnr: {violations} router DRC violations")
    if nets["signal"] == 0:
        errors.append("the layout has no signal nets")
    if nets["unrouted"]:
        errors.append(f"{nets['unrouted']} nets unrouted")
    if violations:
        errors.append(f"{violations} router DRC violations")

    print(f"pnr: {antenna_nets} antenna violations on nets, {antenna_pins} on pins")
    if antenna_nets or antenna_pins:
        errors.append(f"{antenna_nets} nets and {antenna_pins} pins with antenna violations")

    print(f"pnr: design area {area:.0f} um^2, {utilization:.1f}% utilization")
    print(f"pnr: flow run time {minutes:.0f} min")
    for error in errors:
        print(f"pnr: FAILED: {error}")
    if errors:
        sys.exit(1)
    print("pnr: PASSED")


if __name__ == "__main__":
    main()
