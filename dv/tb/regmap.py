#!/usr/bin/env python3
"""Turn the register description into NAME OFFSET lines for the testbench.

    regmap.py REGISTERS.yaml OUT

A register of a group with instances is named INSTANCE.REGISTER (for example
CAPTURE.RING_HEAD), one of a counted group REGISTER[n] (PORT_CTRL[3]), and
any other by its own name. A description with no register is an error, so a
missing register map never passes silently.
"""

import sys

import yaml


def main():
    if len(sys.argv) != 3:
        print(__doc__.strip())
        return 2
    source, out = sys.argv[1], sys.argv[2]
    with open(source) as handle:
        description = yaml.safe_load(handle)
    names = []
    for group in description.get("groups", []):
        count = group.get("count", 1)
        stride = group.get("stride", 0)
        instances = group.get("instances")
        for index in range(count):
            for register in group["registers"]:
                address = group["base"] + index * stride + register["offset"]
                if instances:
                    name = "%s.%s" % (instances[index], register["name"])
                elif "count" in group:
                    name = "%s[%d]" % (register["name"], index)
                else:
                    name = register["name"]
                names.append((name, address))
    if not names:
        print("%s: no registers found" % source)
        return 1
    with open(out, "w") as target:
        for name, address in names:
            target.write("%s %x\n" % (name, address))
    print("%s: %d registers" % (out, len(names)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
