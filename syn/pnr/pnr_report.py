#!/usr/bin/env python3
"""Layout summary"""

import re
import sys
from pathlib import Path

PERIOD_LINE = re.compile(r"^period (\S+) (-?[0-9.]+)$")
CLOCK_LINE = re.compile(
    r"^clock (\S+) (setup|hold) (WC|BC) wns (\S+) tns (\S+) failing (\d+)$")
COUNT_LINE = re.compile(
    r"^(drc|antenna|macros|instances|unclocked_registers|unconstrained_endpoints) (\d+)$")
FIGURE_LINE = re.compile(r"^(core_area|utilization) ([0-9.]+)$")
PORT_LINE = re.compile(r"^port_delays ports (\d+) no_min (\d+) no_max (\d+)$")
ROUTING_LINE = re.compile(r"^routing nets (\d+) unrouted (\d+)$")
PARASITICS_LINE = re.compile(r"^parasitics (extracted|estimated)$")
POWER_LINE = re.compile(r"^Total\s+(\S+)\s+(\S+)\s+(\S+)\s+(\S+)\s+(\S+)")

SECTIONS = ("drc", "antenna", "core_area", "utilization", "macros", "instances",
            "unclocked_registers", "unconstrained_endpoints", "port_delays", "routing",
            "parasitics")
CHECKS = (("setup", "WC"), ("hold", "WC"), ("setup", "BC"), ("hold", "BC"))


class ReportError(Exception):
    pass


def read_exit(block_dir):
    path = block_dir / "exit.txt"
    if not path.is_file():
        raise ReportError(f"missing {path.name}")
    words = path.read_text().split()
    if len(words) != 4 or words[0] != "exit" or words[2] != "seconds":
        raise ReportError(f"cannot read {path.name}: {' '.join(words)}")
    return int(words[1]), int(words[3])


def put_once(figures, key, value, path, number):
    if key in figures:
        raise ReportError(f"{path.name} line {number} repeats {key}")
    figures[key] = value


def read_signoff(path):
    if not path.is_file():
        raise ReportError(f"missing report {path.name}")
    figures = {"clocks": {}, "periods": {}}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip():
            continue
        match = PERIOD_LINE.match(line)
        if match:
            put_once(figures["periods"], match.group(1), float(match.group(2)), path, number)
            continue
        match = CLOCK_LINE.match(line)
        if match:
            name, check, corner, wns, tns, failing = match.groups()
            wns_value = None if wns == "none" else float(wns)
            put_once(figures["clocks"], (name, check, corner),
                     (wns_value, float(tns), int(failing)), path, number)
            continue
        match = COUNT_LINE.match(line)
        if match:
            put_once(figures, match.group(1), int(match.group(2)), path, number)
            continue
        match = FIGURE_LINE.match(line)
        if match:
            put_once(figures, match.group(1), float(match.group(2)), path, number)
            continue
        match = PORT_LINE.match(line)
        if match:
            put_once(figures, "port_delays", tuple(int(x) for x in match.groups()), path, number)
            continue
        match = ROUTING_LINE.match(line)
        if match:
            put_once(figures, "routing", tuple(int(x) for x in match.groups()), path, number)
            continue
        match = PARASITICS_LINE.match(line)
        if match:
            put_once(figures, "parasitics", match.group(1), path, number)
            continue
        raise ReportError(f"{path.name} line {number} cannot be read: {line}")
    for section in SECTIONS:
        if section not in figures:
            raise ReportError(f"{path.name} has no {section} section")
    if not figures["periods"]:
        raise ReportError(f"{path.name} has no clock period")
    for name in figures["periods"]:
        for check, corner in CHECKS:
            if (name, check, corner) not in figures["clocks"]:
                raise ReportError(f"{path.name} has no {check} figure of {name} at {corner}")
    for name, check, corner in figures["clocks"]:
        if name not in figures["periods"]:
            raise ReportError(f"{path.name} times clock {name}, which has no period line")
    return figures


def read_power(path):
    if not path.is_file():
        raise ReportError(f"missing report {path.name}")
    for line in path.read_text().splitlines():
        match = POWER_LINE.match(line.strip())
        if match:
            try:
                return float(match.group(4))
            except ValueError:
                raise ReportError(f"{path.name} total line cannot be read: {line}")
    raise ReportError(f"{path.name} has no Total line")


def summarize(block_dir, block):
    status, seconds = read_exit(block_dir)
    reports = block_dir / "reports" / "asap7" / block / "base"
    if status != 0:
        raise ReportError(f"flow exit {status} after {seconds} s")
    figures = read_signoff(reports / "signoff.rpt")
    figures["power"] = read_power(reports / "signoff_power.rpt")
    figures["seconds"] = seconds
    return figures


def parse_clocks(text):
    clocks = {}
    for item in text.split(","):
        name, _, period = item.partition("=")
        if not name or not period:
            raise ValueError(f"cannot read expected clock {item!r}")
        clocks[name] = float(period)
    return clocks


def judge(figures, expected):
    misses = []

    # Clocks and their periods against the requirements
    found = figures["periods"]
    for name in sorted(set(expected) - set(found)):
        misses.append(f"clock {name} is not defined")
    for name in sorted(set(found) - set(expected)):
        misses.append(f"clock {name} is not a clock of the requirements")
    for name in sorted(set(found) & set(expected)):
        if abs(found[name] - expected[name]) > 0.05:
            misses.append(f"clock {name} has a period of {found[name]:.1f} ps, "
                          f"not {expected[name]:.1f} ps")

    # Setup and hold of every clock at both corners
    for name in sorted(found):
        for check, corner in CHECKS:
            wns, tns, failing = figures["clocks"][(name, check, corner)]
            if wns is None:
                print(f"  {name:10} {check:5} {corner}: no constrained path")
                misses.append(f"{name} {check} at {corner} has no constrained path")
                continue
            print(f"  {name:10} {check:5} {corner}: wns {wns:9.1f} ps  tns {tns:11.1f} ps  "
                  f"{failing} failing endpoints")
            if wns < 0:
                misses.append(f"{name} {check} at {corner} by {-wns:.1f} ps")
            elif failing > 0:
                misses.append(f"{name} {check} at {corner} on {failing} endpoints")

    # Constraints, routing and rule checks
    ports, no_min, no_max = figures["port_delays"]
    nets, unrouted = figures["routing"]
    if ports == 0:
        misses.append("no data port found")
    if no_min:
        misses.append(f"{no_min} ports without a minimum delay")
    if no_max:
        misses.append(f"{no_max} ports without a maximum delay")
    if figures["unclocked_registers"]:
        misses.append(f"{figures['unclocked_registers']} registers without a clock")
    if figures["unconstrained_endpoints"]:
        misses.append(f"{figures['unconstrained_endpoints']} endpoints without a clock")
    if figures["parasitics"] != "extracted":
        misses.append("timing without extracted parasitics")
    if nets == 0:
        misses.append("no routed net")
    if unrouted:
        misses.append(f"{unrouted} nets not routed")
    for key in ("drc", "antenna"):
        if figures[key] > 0:
            misses.append(f"{figures[key]} {key} faults")
    print(f"  nets {nets}  unrouted {unrouted}  "
          f"ports {ports} without min {no_min} without max {no_max}  "
          f"unclocked registers {figures['unclocked_registers']}  "
          f"unconstrained endpoints {figures['unconstrained_endpoints']}  "
          f"parasitics {figures['parasitics']}")
    print(f"  drc {figures['drc']}  antenna {figures['antenna']}  "
          f"core {figures['core_area']:.1f} um2  utilization {figures['utilization']:.1f} %  "
          f"macros {figures['macros']}  power {figures['power'] * 1000:.3f} mW  "
          f"({figures['seconds']} s)")
    return misses


def main():
    if len(sys.argv) < 2:
        print("usage: pnr_report.py FOLDER:CLOCKS[:LABEL]...", file=sys.stderr)
        print("  CLOCKS is name=period[,name=period...] in ps", file=sys.stderr)
        return 2
    failed = []
    for entry in sys.argv[1:]:
        folder, _, rest = entry.partition(":")
        clocks, _, label = rest.partition(":")
        block_dir = Path(folder)
        block = block_dir.name
        label = label or block
        print(f"layout {label}")
        try:
            expected = parse_clocks(clocks)
            figures = summarize(block_dir, block)
            misses = judge(figures, expected)
        except (ReportError, OSError, ValueError) as error:
            print(f"  FAIL: {error}")
            failed.append(label)
            continue
        if misses:
            print("  MISS: " + ", ".join(misses))
            failed.append(label)
        else:
            print("  PASS")
    total = len(sys.argv) - 1
    if failed:
        print(f"layout: {len(failed)} of {total} blocks fail: {', '.join(failed)}")
        return 1
    print(f"layout: all {total} blocks pass")
    return 0


if __name__ == "__main__":
    sys.exit(main())
