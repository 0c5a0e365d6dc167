#!/usr/bin/env python3
import argparse
import json
import pathlib
import re
import sys

CORNERS = ("WC", "BC")
SIDES = ("setup", "hold")
WORST_PATHS = 5


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text()


def read(path):
    return read_text(path).splitlines()


def only_folder(pattern_root, pattern):
    matches = sorted(pattern_root.glob(pattern))
    if len(matches) != 1:
        raise ReportError(f"expected one folder {pattern} under {pattern_root}, found {len(matches)}")
    return matches[0]


# SIGN-OFF REPORT
SIGNOFF_PATTERNS = {
    "cells": re.compile(r"cells: (\d+)$"),
    "macros": re.compile(r"macros: (\d+)$"),
    "area": re.compile(r"area: ([\d.]+) um2$"),
    "core": re.compile(r"core: ([\d.]+) um2$"),
    "utilization": re.compile(r"utilization: ([\d.]+) %$"),
    "nets": re.compile(r"nets: (\d+)$"),
    "unrouted": re.compile(r"unrouted nets: (\d+)$"),
}
SLACK_LINE = re.compile(r"slack (\w+) (setup|hold): (-?[\d.]+) ps$")
PORT_LINE = re.compile(r"port: (input|output) (\S+)$")
OPEN_NET_LINE = re.compile(r"  \S+$")


def parse_signoff(path):
    figures = {}
    slacks = {}
    ports = {}
    for line in read(path):
        for name, pattern in SIGNOFF_PATTERNS.items():
            match = pattern.match(line)
            if match:
                figures[name] = float(match.group(1))
                break
        else:
            match = SLACK_LINE.match(line)
            if match:
                slacks[(match.group(1), match.group(2))] = float(match.group(3))
                continue
            match = PORT_LINE.match(line)
            if match:
                ports[match.group(2)] = match.group(1)
                continue
            if OPEN_NET_LINE.match(line):
                continue
            raise ReportError(f"{path}: unparsed line: {line}")
    for name in SIGNOFF_PATTERNS:
        if name not in figures:
            raise ReportError(f"{path}: no {name} line")
    for corner in CORNERS:
        for side in SIDES:
            if (corner, side) not in slacks:
                raise ReportError(f"{path}: no {corner} {side} slack")
    if not ports:
        raise ReportError(f"{path}: no ports")
    return figures, slacks, ports


# ROUTER DRC REPORT
DRC_LINES = (
    re.compile(r"violation type: "),
    re.compile(r"\s+srcs:"),
    re.compile(r"\s+bbox = "),
    re.compile(r"\s*$"),
)


def count_drc(path, metrics_path):
    metrics = json.loads(read_text(metrics_path))
    if "detailedroute__route__drc_errors" not in metrics:
        raise ReportError(f"{metrics_path}: no detailedroute__route__drc_errors")
    count = 0
    for line in read(path):
        if not any(pattern.match(line) for pattern in DRC_LINES):
            raise ReportError(f"{path}: unparsed line: {line}")
        if line.startswith("violation type: "):
            count += 1
    return max(count, int(metrics["detailedroute__route__drc_errors"]))


# PORT DELAYS
SDC_DELAY = re.compile(
    r"set_(input|output)_delay -?[\d.]+ -clock \[get_clocks \{clk_ports\}\] -(min|max) -add_delay "
    r"\[get_ports \{([^}]+)\}\]$"
)
SDC_CLOCK = re.compile(r"create_clock -name clk -period ([\d.]+) \[get_ports \{(\S+)\}\]$")
SDC_VIRTUAL_CLOCK = re.compile(r"create_clock -name clk_ports -period ([\d.]+)\s*$")
SDC_LATENCY = re.compile(r"set_clock_latency -source( -(early|late|min|max))? -?[\d.]+ \[get_clocks \{clk_ports\}\]$")
SDC_FALSE_PATH = re.compile(r"set_false_path -from \[get_ports \{rst_ni\}\]$")
SDC_OTHER = re.compile(r"(#.*|current_design \S+|set_propagated_clock \[get_clocks \{clk\}\]|\s*)$")


def sdc_commands(path):
    commands = []
    pending = ""
    for line in read(path):
        if line.endswith("\\"):
            pending += line[:-1].strip() + " "
            continue
        commands.append(pending + line.strip() if pending else line)
        pending = ""
    return commands


def check_port_delays(path, ports, period):
    delays = {}
    clock_ports = set()
    false_paths = 0
    for line in sdc_commands(path):
        match = SDC_DELAY.match(line)
        if match:
            for port in match.group(3).split():
                delays.setdefault(port, set()).add((match.group(1), match.group(2)))
            continue
        match = SDC_CLOCK.match(line) or SDC_VIRTUAL_CLOCK.match(line)
        if match:
            if abs(float(match.group(1)) - period) > 1e-6:
                raise ReportError(f"{path}: clock period {match.group(1)}, expected {period}")
            clock_ports.update(match.groups()[1:])
            continue
        if SDC_LATENCY.match(line):
            continue
        if SDC_FALSE_PATH.match(line):
            false_paths += 1
            continue
        if SDC_OTHER.match(line):
            continue
        raise ReportError(f"{path}: unparsed line: {line}")
    if not clock_ports:
        raise ReportError(f"{path}: no clock")
    if false_paths != 1:
        raise ReportError(f"{path}: {false_paths} false paths, expected the one from rst_ni")
    missing = []
    for port, direction in ports.items():
        if port in clock_ports:
            continue
        if delays.get(port, set()) != {(direction, "min"), (direction, "max")}:
            missing.append(port)
    return missing


# WORST PATHS
def worst_paths(path):
    paths = []
    lines = read(path)
    for index, line in enumerate(lines):
        if line.startswith("Startpoint: "):
            paths.append({"start": line.split()[1]})
        elif line.startswith("Endpoint: "):
            if not paths:
                raise ReportError(f"{path}: endpoint before a startpoint")
            paths[-1]["end"] = line.split()[1]
        elif re.search(r"slack \((MET|VIOLATED)\)$", line):
            if not paths or "end" not in paths[-1]:
                raise ReportError(f"{path}: slack before an endpoint, line {index + 1}")
            paths[-1]["slack"] = float(line.split()[0])
    if not paths or any("slack" not in entry for entry in paths):
        raise ReportError(f"{path}: no complete path")
    return paths


# RUN TIME
ELAPSED = re.compile(
    r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB\."
)


def run_time(log_dir):
    seconds = 0.0
    peak_kb = 0
    steps = 0
    for log in sorted(log_dir.glob("*.log")):
        for line in log.read_text(errors="replace").splitlines():
            match = ELAPSED.search(line)
            if match:
                hours = int(match.group(1) or 0)
                seconds += hours * 3600 + int(match.group(2)) * 60 + float(match.group(3))
                peak_kb = max(peak_kb, int(match.group(4)))
                steps += 1
    if steps == 0:
        raise ReportError(f"{log_dir}: no step times")
    return seconds, peak_kb


def main():
    parser = argparse.ArgumentParser(description="Sign-off figures of one layout.")
    parser.add_argument("work", type=pathlib.Path, help="layout folder, such as build/pnr/small")
    parser.add_argument("--period", type=float, default=2352.0, help="clock period in ps")
    args = parser.parse_args()

    failures = []
    try:
        reports = only_folder(args.work / "reports", "*/*/base")
        results = args.work / "results" / reports.relative_to(args.work / "reports")
        logs = args.work / "logs" / reports.relative_to(args.work / "reports")

        figures, slacks, ports = parse_signoff(reports / "signoff.rpt")
        drc = count_drc(reports / "5_route_drc.rpt", logs / "5_2_route.json")
        missing_delays = check_port_delays(results / "6_final.sdc", ports, args.period)
        seconds, peak_kb = run_time(logs)
        paths = {
            (corner, side): worst_paths(reports / f"paths_{corner}_{side}.rpt")
            for corner in CORNERS
            for side in SIDES
        }
    except ReportError as error:
        print(f"FAIL {error}", file=sys.stderr)
        return 1

    # FIGURES
    rows = [
        ("cells", f"{figures['cells']:,.0f}"),
        ("macros", f"{figures['macros']:.0f}"),
        ("area", f"{figures['area']:,.1f} um2 in a core of {figures['core']:,.1f} um2"),
        ("utilization", f"{figures['utilization']:.1f} %"),
    ]
    for corner in CORNERS:
        for side in SIDES:
            rows.append((f"{corner} {side} slack", f"{slacks[(corner, side)]:.1f} ps"))
    routed = figures["nets"] - figures["unrouted"]
    rows += [
        ("routed nets", f"{routed:,.0f} of {figures['nets']:,.0f}"),
        ("router DRC violations", f"{drc}"),
        ("ports without min and max delay", f"{len(missing_delays)}"),
        ("run time", f"{seconds / 60:.1f} min"),
        ("peak memory", f"{peak_kb / 1024 / 1024:.2f} GiB"),
    ]
    width = max(len(name) for name, _ in rows)
    print(f"layout {args.work}")
    for name, value in rows:
        print(f"  {name:<{width}}  {value}")

    # CHECKS
    if figures["unrouted"] > 0:
        failures.append(f"{figures['unrouted']:.0f} nets are not routed")
    if drc > 0:
        failures.append(f"{drc} router DRC violations")
    if missing_delays:
        failures.append(f"{len(missing_delays)} ports lack a min or max delay: {' '.join(missing_delays[:10])}")
    for (corner, side), slack in slacks.items():
        if slack < 0:
            failures.append(f"{corner} {side} slack {slack:.1f} ps")
            print(f"  worst {corner} {side} paths:")
            for entry in sorted(paths[(corner, side)], key=lambda entry: entry["slack"])[:WORST_PATHS]:
                print(f"    {entry['slack']:9.1f} ps  {entry['start']} -> {entry['end']}")

    for failure in failures:
        print(f"FAIL {failure}", file=sys.stderr)
    if failures:
        return 1
    print("PASS every net routed, no router DRC violation, no negative slack, every port timed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
