#!/usr/bin/env python3
"""Synthesis summary: reads each run's log and reports into summary.txt."""

import re
import sys
from pathlib import Path

FLOW_040 = re.compile(
    r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); "
    r"the clock of (\d+) ps is (met with|missed by) (\d+) ps"
)
RESULT = re.compile(
    r"^top=(\S+) slack=(\S+) cells=(\d+) registers=(\d+) macros=(\d+)$"
)
PATH = re.compile(
    r"^Path from (\S+) to (\S+): starts at (-?[\d.]+), arrives at (-?[\d.]+), "
    r"is needed at (-?[\d.]+), slack (-?[\d.]+)"
    r"( \(and (-?[\d.]+) of what the aim leaves\))?$"
)
MODULE = re.compile(r"^Module (\S+): period ([\d.]+),")
AIM_LEFT = re.compile(r"of which the aim leaves ([\d.]+) unused")
LATEST = re.compile(r"\[FLOW-046\] the latest path runs from (\S+) to (\S+?)[;,]")
ENDPOINT = re.compile(r"^Endpoint (\S+), slack (-?[\d.]+)(, from (\S+))?$")
CLOCK = re.compile(r"^clock=(\S+) period=([\d.]+) file=(\S+)$")


class Failure(Exception):
    pass


def kind_of(start, end):
    start_kind = "reg" if "/" in start else "port"
    end_kind = "reg" if "/" in end else "port"
    return f"{start_kind}-{end_kind}"


def parse_clocks(text):
    clocks = {}
    for item in text.split(","):
        clock, _, period = item.partition("=")
        if not clock or not period:
            raise Failure(f"cannot read expected clock {item!r}")
        clocks[clock] = float(period)
    return clocks


def read_unit(folder, name, sdc, expected):
    unit = {"name": name, "sdc": sdc, "notes": []}
    exit_file = folder / "exit.txt"
    log_file = folder / "synth.log"
    if not exit_file.is_file() or not log_file.is_file():
        raise Failure("no run found (exit.txt or synth.log missing)")
    exit_text = exit_file.read_text().split()
    if len(exit_text) != 2 or exit_text[0] != "exit":
        raise Failure(f"unreadable exit.txt: {' '.join(exit_text)}")
    if exit_text[1] != "0":
        errors = [line for line in log_file.read_text().splitlines()
                  if line.startswith(("ERROR", "synth.tcl:"))]
        detail = errors[0] if errors else "no error line in the log"
        raise Failure(f"synthesis exited {exit_text[1]}: {detail}")

    # Layout estimate of the whole unit
    log = log_file.read_text()
    errors = [line for line in log.splitlines() if line.startswith("ERROR")]
    if errors:
        raise Failure(f"error in the log: {errors[0]}")
    notes = [line for line in log.splitlines() if "[FLOW-040]" in line]
    if len(notes) != 1:
        raise Failure(f"expected one FLOW-040 line in the log, found {len(notes)}")
    matches = FLOW_040.findall(notes[0])
    if len(matches) != 1:
        raise Failure(f"unparsed FLOW-040 line: {notes[0]}")
    cells, registers, area, period, verb, amount = matches[0]
    unit["cells"] = int(cells)
    unit["registers"] = int(registers)
    unit["area"] = float(area)
    unit["period"] = int(period)
    unit["slack"] = int(amount) if verb == "met with" else -int(amount)
    latest = LATEST.findall(log)
    if len(latest) != 1:
        raise Failure(f"expected one FLOW-046 line in the log, found {len(latest)}")
    unit["latest"] = latest[0]
    unit["out_of_reach"] = "[FLOW-042]" in log
    if unit["out_of_reach"]:
        unit["notes"].append("clock out of reach: other paths may miss by as much, "
                             "and the estimate's paths are timed at the period built for")

    # Ideal-clock figures of the script
    result_file = folder / "result.txt"
    if not result_file.is_file():
        raise Failure("result.txt missing")
    lines = result_file.read_text().splitlines()
    found = RESULT.match(lines[0]) if len(lines) == 1 else None
    if not found or found.group(1) != name:
        raise Failure(f"unparsed result.txt: {lines!r}")
    unit["ideal_slack"] = float(found.group(2))
    unit["macros"] = int(found.group(5))

    # Latest path of each kind
    estimate_file = folder / "estimate.txt"
    if not estimate_file.is_file():
        raise Failure("estimate.txt missing")
    paths = []
    module = None
    for line in estimate_file.read_text().splitlines():
        if line.startswith("Module "):
            found = MODULE.match(line)
            if not found:
                raise Failure(f"unparsed estimate line: {line}")
            module = found.group(1)
            left = AIM_LEFT.search(line)
            if module == name and left and float(left.group(1)) > 0:
                unit["notes"].append(f"the estimate's paths are timed at the share of the period "
                                     f"that synthesis aims at, {float(left.group(1)):.1f} ps "
                                     f"short of the period")
        elif line.startswith("Path from"):
            found = PATH.match(line)
            if not found or module is None:
                raise Failure(f"unparsed estimate line: {line}")
            start, end = found.group(1), found.group(2)
            # Modules built apart are inside the unit, whatever their ports
            kind = kind_of(start, end) if module == name else f"in {module}"
            paths.append((float(found.group(6)), kind, start, end))
    if not paths:
        raise Failure("estimate.txt holds no path")
    paths.sort()
    unit["paths"] = paths
    worst_internal = [p for p in paths if p[1] == "reg-reg" or p[1].startswith("in ")]
    unit["internal_slack"] = worst_internal[0][0] if worst_internal else None

    # Ideal-clock endpoints, for the count of failing ends
    endpoint_file = folder / "endpoints.txt"
    if not endpoint_file.is_file():
        raise Failure("endpoints.txt missing")
    failing = 0
    for line in endpoint_file.read_text().splitlines():
        if not line.startswith("Endpoint"):
            continue
        found = ENDPOINT.match(line)
        if not found:
            raise Failure(f"unparsed endpoint line: {line}")
        if float(found.group(2)) < 0:
            failing += 1
    unit["ideal_failing_ends"] = failing

    # Ideal-clock worst path into each clock
    clock_file = folder / "clocks.txt"
    if not clock_file.is_file():
        raise Failure("clocks.txt missing")
    clocks = []
    for line in clock_file.read_text().splitlines():
        found = CLOCK.match(line)
        if not found:
            raise Failure(f"unparsed clocks.txt line: {line}")
        report = folder / found.group(3)
        if not report.is_file():
            raise Failure(f"{found.group(3)} missing")
        ends = [ENDPOINT.match(text) for text in report.read_text().splitlines()
                if text.startswith("Endpoint")]
        if len(ends) != 1 or ends[0] is None:
            raise Failure(f"expected one endpoint line in {found.group(3)}")
        clocks.append((found.group(1), float(found.group(2)), float(ends[0].group(2)),
                       ends[0].group(4) or "?", ends[0].group(1)))
    if not clocks:
        raise Failure("clocks.txt names no clock")
    unit["clocks"] = clocks

    # Clocks against the periods of the requirements
    found = {clock: period for clock, period, _, _, _ in clocks}
    if len(found) != len(clocks):
        raise Failure("clocks.txt names a clock twice")
    if set(found) != set(expected):
        raise Failure(f"clocks {sorted(found)} differ from the required {sorted(expected)}")
    for clock, period in found.items():
        if abs(period - expected[clock]) > 0.05:
            raise Failure(f"clock {clock} has a period of {period:.1f} ps, "
                          f"not {expected[clock]:.1f} ps")
    if all(abs(unit["period"] - period) > 0.5 for period in expected.values()):
        raise Failure(f"the estimate times a clock of {unit['period']} ps, "
                      f"which is no required period")

    if unit["slack"] >= 0 and not unit["out_of_reach"]:
        unit["verdict"] = "met"
    elif unit["out_of_reach"]:
        unit["verdict"] = "MISSED, out of reach"
    elif unit["internal_slack"] is not None and unit["internal_slack"] < 0:
        unit["verdict"] = "MISSED"
    else:
        unit["verdict"] = "MISSED at ports"
    return unit


def main():
    if len(sys.argv) < 3:
        print("usage: synth_summary.py BUILD_DIR NAME:SDC:CLOCKS ...", file=sys.stderr)
        print("  CLOCKS is name=period[,name=period...] in ps", file=sys.stderr)
        return 2
    build = Path(sys.argv[1])
    units = []
    broken = 0
    for entry in sys.argv[2:]:
        name, _, rest = entry.partition(":")
        sdc, _, clock_text = rest.partition(":")
        print(f"summary: reading {name}")
        try:
            units.append(read_unit(build / name, name, sdc, parse_clocks(clock_text)))
        except Failure as failure:
            broken += 1
            units.append({"name": name, "sdc": sdc, "error": str(failure)})

    out = []
    out.append("Synthesis summary, ASAP7 slow corner (WC), RVT cells and macros")
    out.append("slack: estimate of the layout (wires, clock tree, port buffers), ps")
    out.append("ideal: ideal clocks, wires by fan-out, before repair, ps")
    out.append("")
    header = (f"{'unit':<17}{'period':>7}{'slack':>8}{'reg-reg':>9}{'ideal':>9}"
              f"{'cells':>9}{'regs':>8}{'macros':>7}{'area um2':>10}  verdict")
    out.append(header)
    out.append("-" * len(header))
    for unit in units:
        if "error" in unit:
            out.append(f"{unit['name']:<17}  FAILED TO RUN: {unit['error']}")
            continue
        internal = unit["internal_slack"]
        internal_text = f"{internal:.0f}" if internal is not None else "none"
        out.append(
            f"{unit['name']:<17}{unit['period']:>7}{unit['slack']:>8}{internal_text:>9}"
            f"{unit['ideal_slack']:>9.0f}{unit['cells']:>9}{unit['registers']:>8}"
            f"{unit['macros']:>7}{unit['area']:>10.1f}  {unit['verdict']}")
    out.append("")
    out.append("Latest paths of each kind by the layout estimate (slack ps, kind, start, end)")
    for unit in units:
        if "error" in unit:
            continue
        out.append(f"{unit['name']} ({unit['sdc']})")
        for note in unit["notes"]:
            out.append(f"  note: {note}")
        out.append(f"  latest path of the whole: {unit['latest'][0]} -> {unit['latest'][1]}")
        out.append(f"  ideal-clock endpoints below zero among the worst 200: "
                   f"{unit['ideal_failing_ends']}")
        for clock, period, slack, start, end in unit["clocks"]:
            out.append(f"  ideal-clock worst into {clock} ({period:.0f} ps): {slack:.1f}  "
                       f"{start} -> {end}")
        seen = set()
        for slack, kind, start, end in unit["paths"]:
            if kind in seen and slack >= 0:
                continue
            seen.add(kind)
            out.append(f"  {slack:>9.1f}  {kind:<9} {start} -> {end}")
    missed = [u["name"] for u in units if "error" not in u and u["verdict"] != "met"]
    out.append("")
    out.append(f"{len(units) - broken - len(missed)} met, {len(missed)} missed, "
               f"{broken} failed to run")

    summary = build / "summary.txt"
    summary.write_text("\n".join(out) + "\n")
    print("\n".join(out))
    print(f"summary: written to {summary}")
    if broken:
        print(f"summary: {broken} runs failed or could not be read", file=sys.stderr)
        return 1
    if missed:
        print(f"summary: {len(missed)} units miss their clock: {' '.join(missed)}",
              file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
