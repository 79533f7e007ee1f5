#!/usr/bin/env python3
"""Wrap a synthesized unit netlist in the ports of its RTL module.

Usage: gls_wrap.py RTL_FILE MODULE NETLIST OUT_NETLIST OUT_WRAPPER

Synthesis flattens every interface port into one port per modport member
(port.member) and every array or struct into one vector with the left
element in the high bits. The wrapper keeps the RTL module's name, parameters
and ports, so a testbench instantiates it unchanged, and connects each
netlist port through a streaming concatenation, which packs in that order.
One-bit inputs of the module itself (clocks and resets) connect straight, so
every register of the netlist sees its clock edge in the same time step.
Outputs reach the testbench 10 ps after they switch. The cell models switch a
register in zero time, where an RTL register switches in the nonblocking
region, and without the delay a testbench that samples an output at a clock
edge could see the value after the edge.
The netlist module itself is renamed MODULE_netlist. A parameter set to
other than its default stops the simulation, because the netlist was built
at the defaults.
"""
import re
import sys

PORT_LINE = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(\\\S+\s|\w+)\s*;")
CONTROL = re.compile(r"(state|status|_free)$")
QUALIFIED = re.compile(r"^(\w+)\.(first|last)$")
PARAMETER = re.compile(r"parameter\s+(?:int\s+unsigned\s+|int\s+|logic\s+)?(\w+)\s*=\s*([^,)\n]+)")


def rtl_header(path, module):
    """Return the RTL module's text from 'module NAME' to the end of its port list."""
    text = open(path).read()
    start = re.search(r"^module\s+%s\b" % re.escape(module), text, re.M)
    if not start:
        sys.exit("gls_wrap: module %s not found in %s" % (module, path))
    end = text.find(");", start.start())
    if end < 0:
        sys.exit("gls_wrap: no end of the port list of %s" % module)
    return text[start.start():end + 2]


def netlist_ports(path, module):
    """Rename the netlist module and list its ports as (direction, width, name)."""
    lines = open(path).read().split("\n")
    ports = []
    inside = False
    renamed = 0
    for index, line in enumerate(lines):
        if re.match(r"^module\s+%s\s*\(" % re.escape(module), line):
            lines[index] = line.replace("module %s" % module, "module %s_netlist" % module, 1)
            renamed += 1
            inside = True
            continue
        if inside:
            if line.startswith("endmodule"):
                inside = False
                continue
            match = PORT_LINE.match(line)
            if match:
                direction, high, low, name = match.groups()
                width = int(high) - int(low) + 1 if high is not None else 1
                ports.append((direction, width, name.strip()))
    if renamed != 1:
        sys.exit("gls_wrap: module %s found %d times in %s" % (module, renamed, path))
    if not ports:
        sys.exit("gls_wrap: no ports read from %s" % path)
    return "\n".join(lines), ports


def main():
    if len(sys.argv) != 6:
        sys.exit(__doc__)
    rtl_file, module, netlist, out_netlist, out_wrapper = sys.argv[1:]
    header = rtl_header(rtl_file, module)
    text, ports = netlist_ports(netlist, module)
    open(out_netlist, "w").write(text)

    body = []
    body.append("// Netlist wrapper written by dv/gls/gls_wrap.py from %s" % rtl_file)
    body.append("")
    body.append("`timescale 1ns / 1ps")
    body.append("")
    body.append(header)
    body.append("")

    # Parameters must stay at the values the netlist was built with
    parameters = PARAMETER.findall(header)
    if parameters:
        body.append("  initial begin")
        for name, default in parameters:
            default = default.strip()
            body.append("    if (%s != %s) $fatal(1, \"%s: netlist built with %s = %s\");" %
                        (name, default, module, name, default))
        body.append("  end")
        body.append("")

    body.append("  localparam realtime GLS_OUTPUT_DELAY = 10ps;")
    body.append("")
    connections = []
    for direction, width, name in ports:
        bare = name.lstrip("\\")
        wire = "gls_" + re.sub(r"[^A-Za-z0-9_]", "_", bare)
        expression = bare
        if direction == "input" and width == 1 and bare == name:
            connections.append("      .%s (%s)" % (name, bare))
            continue
        body.append("  wire [%d:0] %s;" % (width - 1, wire))
        if direction == "input":
            body.append("  assign %s = {>>{%s}};" % (wire, expression))
        else:
            body.append("  assign #(GLS_OUTPUT_DELAY) {>>{%s}} = %s;" % (expression, wire))
        connections.append("      .%s (%s)" % (name, wire))
    body.append("")
    body.append("  %s_netlist netlist (" % module)
    body.append(",\n".join(connections))
    body.append("  );")
    body.append("")

    # Check the control outputs once every reset is released
    clocks = [n for d, w, n in ports if d == "input" and w == 1 and re.search(r"(^|_)clk$", n)]
    resets = [n for d, w, n in ports if d == "input" and w == 1 and re.search(r"(^|_)rst_n$", n)]
    control = [(w, n) for d, w, n in ports
               if d == "output" and (w == 1 or CONTROL.search(n.lstrip("\\").strip()))]
    if not clocks or not resets or not control:
        sys.exit("gls_wrap: %s has %d clocks, %d resets and %d control outputs" %
                 (module, len(clocks), len(resets), len(control)))
    body.append("  // Check the control outputs once every reset is released")
    body.append("  longint unsigned gls_edges_checked = 0;")
    body.append("  bit [%d:0] gls_reported = '0;" % (len(control) - 1))
    body.append("  wire gls_released = %s;" % " && ".join(resets))
    body.append("  always @(%s) begin" % " or ".join("posedge " + c for c in clocks))
    body.append("    if (gls_released) begin")
    body.append("      gls_edges_checked <= gls_edges_checked + 1;")
    outputs = set(n.lstrip("\\").strip() for d, w, n in ports if d == "output")
    for index, (width, name) in enumerate(control):
        bare = name.lstrip("\\")
        wire = "gls_" + re.sub(r"[^A-Za-z0-9_]", "_", bare)
        condition = "$isunknown(%s)" % wire
        qualifier = QUALIFIED.match(bare)
        if qualifier and qualifier.group(1) + ".valid" in outputs:
            condition = "gls_%s_valid === 1'b1 && %s" % (qualifier.group(1), condition)
        body.append("      if (%s && !gls_reported[%d]) begin" % (condition, index))
        body.append("        gls_reported[%d] <= 1'b1;" % index)
        body.append("        $error(\"gls: %s.%s unknown after reset\");" % (module, bare))
        body.append("      end")
    body.append("    end")
    body.append("  end")
    body.append("")
    # Count the control outputs unknown just after time zero, which shows that
    # the registers started unknown
    names = ["gls_" + re.sub(r"[^A-Za-z0-9_]", "_", n.lstrip("\\")) for w, n in control]
    body.append("  int unsigned gls_unknown_at_start = 0;")
    body.append("  initial begin")
    body.append("    #(GLS_OUTPUT_DELAY);")
    for name in names:
        body.append("    gls_unknown_at_start += 32'($isunknown(%s));" % name)
    body.append("  end")
    body.append("")
    body.append("  final begin")
    body.append("    $display(\"gls: %s, %d control outputs checked at %%0d clock edges after reset, %%0d unknown at the start\","
                % (module, len(control)))
    body.append("             gls_edges_checked, gls_unknown_at_start);")
    body.append("    if (gls_edges_checked == 0) $error(\"gls: %s left reset at no clock edge\");" % module)
    body.append("  end")
    body.append("")
    body.append("endmodule")
    open(out_wrapper, "w").write("\n".join(body) + "\n")
    print("gls_wrap: %s, %d ports, %d parameters" % (module, len(ports), len(parameters)))


if __name__ == "__main__":
    main()
