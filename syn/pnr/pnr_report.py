#!/usr/bin/env python3
"""Layout summary"""

import re
import sys
from pathlib import Path

CLOCK_LINE = re.compile(
    r"^clock (\S+) (setup|hold) (WC|BC) wns (\S+) tns (\S+) failing (\d+)$")
COUNT_LINE = re.compile(r"^(drc|antenna|macros|instances) (\d+)$")
FIGURE_LINE = re.compile(r"^(core_area|utilization) ([0-9.]+)$")
POWER_LINE = re.compile(r"^Total\s+(\S+)\s+(\S+)\s+(\S+)\s+(\S+)\s+(\S+)")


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


def read_signoff(path):
    if not path.is_file():
        raise ReportError(f"missing report {path.name}")
    figures = {"clocks": []}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip():
            continue
        match = CLOCK_LINE.match(line)
        if match:
            name, check, corner, wns, tns, failing = match.groups()
            if wns == "none":
                wns_value = None
            else:
                wns_value = float(wns)
            figures["clocks"].append((name, check, corner, wns_value, float(tns), int(failing)))
            continue
        match = COUNT_LINE.match(line)
        if match:
            figures[match.group(1)] = int(match.group(2))
            continue
        match = FIGURE_LINE.match(line)
        if match:
            figures[match.group(1)] = float(match.group(2))
            continue
        raise ReportError(f"{path.name} line {number} cannot be read: {line}")
    for section in ("drc", "antenna", "core_area", "utilization", "macros", "instances"):
        if section not in figures:
            raise ReportError(f"{path.name} has no {section} section")
    if not figures["clocks"]:
        raise ReportError(f"{path.name} has no clock section")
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


def summarize(build, block):
    block_dir = build / block
    status, seconds = read_exit(block_dir)
    reports = block_dir / "reports" / "asap7" / block / "base"
    if status != 0:
        raise ReportError(f"flow exit {status} after {seconds} s")
    figures = read_signoff(reports / "signoff.rpt")
    figures["power"] = read_power(reports / "signoff_power.rpt")
    figures["seconds"] = seconds
    return figures


def main():
    if len(sys.argv) < 3:
        print("usage: pnr_report.py BUILD BLOCK...", file=sys.stderr)
        return 2
    build = Path(sys.argv[1])
    failed = []
    for block in sys.argv[2:]:
        print(f"layout {block}")
        try:
            figures = summarize(build, block)
        except (ReportError, OSError, ValueError) as error:
            print(f"  FAIL: {error}")
            failed.append(block)
            continue

        # Print and judge every clock
        misses = []
        for name, check, corner, wns, tns, failing in figures["clocks"]:
            if wns is None:
                print(f"  {name:10} {check:5} {corner}: no constrained path")
                continue
            print(f"  {name:10} {check:5} {corner}: wns {wns:9.1f} ps  tns {tns:11.1f} ps  "
                  f"{failing} failing endpoints")
            if wns < 0:
                misses.append(f"{name} {check} at {corner} by {-wns:.1f} ps")
        for key in ("drc", "antenna"):
            if figures[key] > 0:
                misses.append(f"{figures[key]} {key} faults")
        print(f"  drc {figures['drc']}  antenna {figures['antenna']}  "
              f"core {figures['core_area']:.1f} um2  utilization {figures['utilization']:.1f} %  "
              f"macros {figures['macros']}  power {figures['power'] * 1000:.3f} mW  "
              f"({figures['seconds']} s)")
        if misses:
            print("  MISS: " + ", ".join(misses))
            failed.append(block)
        else:
            print("  PASS")
    if failed:
        print(f"layout: {len(failed)} of {len(sys.argv) - 2} blocks fail: {' '.join(failed)}")
        return 1
    print(f"layout: all {len(sys.argv) - 2} blocks pass")
    return 0


if __name__ == "__main__":
    sys.exit(main())
