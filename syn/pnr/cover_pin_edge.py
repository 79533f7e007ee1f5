#!/usr/bin/env python3
"""Macro abstract with its pin edge obstructed"""

# The obstruction of the pin layer in fakeregfile_128x64 starts 0.1 um in
# from the pin edge, while its power stripes start at 0.048 um. The router
# then ends pin wires past the 0.024 um pins, too near the stripes. This
# writes a copy of the abstract whose obstruction on the pin layer starts
# at the pin edge, as it does in the fakeram7 macros, which route clean.
# The copy obstructs more than the original, so a layout that is clean
# against it is clean against the original too.

import re
import sys
from pathlib import Path


def main():
    if len(sys.argv) != 4:
        print("usage: cover_pin_edge.py SOURCE.lef LAYER TARGET.lef", file=sys.stderr)
        return 2
    source, layer, target = Path(sys.argv[1]), sys.argv[2], Path(sys.argv[3])
    text = source.read_text()

    # Find the obstruction section and its rectangles on the pin layer
    start = text.find("\n  OBS")
    end = text.find("\n  END", start + 1)
    if start < 0 or end < 0:
        print(f"cover_pin_edge: {source.name} has no OBS section", file=sys.stderr)
        return 1
    section = text[start:end]
    pattern = re.compile(
        r"(LAYER " + re.escape(layer) + r" ;\s*RECT )([0-9.]+)( [0-9.]+ [0-9.]+ [0-9.]+ ;)")
    changed, count = pattern.subn(r"\g<1>0.000\g<3>", section)
    if count == 0:
        print(f"cover_pin_edge: {source.name} has no {layer} obstruction", file=sys.stderr)
        return 1

    # Leave an unchanged copy alone, because the flow reruns every stage
    # that is older than the abstract it reads
    covered = text[:start] + changed + text[end:]
    target.parent.mkdir(parents=True, exist_ok=True)
    if not target.is_file() or target.read_text() != covered:
        target.write_text(covered)
    print(f"cover_pin_edge: {target.name}: {count} {layer} obstruction(s) moved to the pin edge")
    return 0


if __name__ == "__main__":
    sys.exit(main())
