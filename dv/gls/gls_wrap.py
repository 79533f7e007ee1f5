#!/usr/bin/env python3
"""Wrap a synthesized unit netlist in the ports of its RTL module.

Usage: gls_wrap.py RTL_FILE MODULE NETLIST OUT_NETLIST OUT_WRAPPER
"""
import re
import sys

PORT_LINE = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(\\\S+\s|\w+)\s*;")
PARAMETER = re.compile(r"parameter\s+(?:int\s+unsigned\s+|int\s+|logic\s+)?(\w+)\s*=\s*([^,)\n]+)")
CLOCK = re.compile(r"(^|_)clk$")
RESET = re.compile(r"(^|_)rst_n$")
CONTROL = re.compile(r"(state|status|_free)$")
BEAT_MARKER = re.compile(r"^(\w+)\.(first|last)$")

# Outputs reach the testbench this long after the netlist drives them. The
# cell models switch a register in zero time, where an RTL register switches
# in the nonblocking region, so without it a testbench that samples an output
# at a clock edge could see the value after the edge.
OUTPUT_DELAY = "10ps"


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


def bare_name(name):
    return name.lstrip("\\")


def wire_name(name):
    return "gls_" + re.sub(r"[^A-Za-z0-9_]", "_", bare_name(name))


def parameter_checks(module, header):
    """Stop the run on a parameter other than the default the netlist was built with."""
    parameters = PARAMETER.findall(header)
    lines = []
    if parameters:
        lines.append("  initial begin")
        for name, default in parameters:
            default = default.strip()
            lines.append("    if (%s != %s) $fatal(1, \"%s: netlist built with %s = %s\");" %
                         (name, default, module, name, default))
        lines.append("  end")
        lines.append("")
    return lines, len(parameters)


def connections(module, ports):
    """Connect each netlist port to its interface member or port."""
    # Synthesis makes one port per modport member (port.member) and one vector
    # of each array or struct, left element high, as a streaming
    # concatenation packs it. Clocks and resets connect straight, so every
    # register sees its clock edge in the same time step.
    lines = ["  localparam realtime GLS_OUTPUT_DELAY = %s;" % OUTPUT_DELAY, ""]
    pins = []
    for direction, width, name in ports:
        bare = bare_name(name)
        if direction == "input" and width == 1 and bare == name:
            pins.append("      .%s (%s)" % (name, bare))
            continue
        wire = wire_name(name)
        lines.append("  wire [%d:0] %s;" % (width - 1, wire))
        if direction == "input":
            lines.append("  assign %s = {>>{%s}};" % (wire, bare))
        else:
            lines.append("  assign #(GLS_OUTPUT_DELAY) {>>{%s}} = %s;" % (bare, wire))
        pins.append("      .%s (%s)" % (name, wire))
    lines.append("")
    lines.append("  %s_netlist netlist (" % module)
    lines.append(",\n".join(pins))
    lines.append("  );")
    lines.append("")
    return lines


def control_checks(module, ports):
    """Fail on an unknown control output at any clock edge once every reset is high."""
    clocks = [n for d, w, n in ports if d == "input" and w == 1 and CLOCK.search(n)]
    resets = [n for d, w, n in ports if d == "input" and w == 1 and RESET.search(n)]
    control = [n for d, w, n in ports
               if d == "output" and (w == 1 or CONTROL.search(bare_name(n)))]
    outputs = set(bare_name(n) for d, w, n in ports if d == "output")
    if not clocks or not resets or not control:
        sys.exit("gls_wrap: %s has %d clocks, %d resets and %d control outputs" %
                 (module, len(clocks), len(resets), len(control)))

    lines = []
    lines.append("  // Check the control outputs once every reset is released")
    lines.append("  longint unsigned gls_edges_checked = 0;")
    lines.append("  bit [%d:0] gls_reported = '0;" % (len(control) - 1))
    lines.append("  wire gls_released = %s;" % " && ".join(resets))
    lines.append("  always @(%s) begin" % " or ".join("posedge " + c for c in clocks))
    lines.append("    if (gls_released) begin")
    lines.append("      gls_edges_checked <= gls_edges_checked + 1;")
    for index, name in enumerate(control):
        condition = "$isunknown(%s)" % wire_name(name)
        # Beat markers of a record port count only while its valid is high
        marker = BEAT_MARKER.match(bare_name(name))
        if marker and marker.group(1) + ".valid" in outputs:
            condition = "gls_%s_valid === 1'b1 && %s" % (marker.group(1), condition)
        lines.append("      if (%s && !gls_reported[%d]) begin" % (condition, index))
        lines.append("        gls_reported[%d] <= 1'b1;" % index)
        lines.append("        $error(\"gls: %s.%s unknown after reset\");" % (module, bare_name(name)))
        lines.append("      end")
    lines.append("    end")
    lines.append("  end")
    lines.append("")

    # Count the control outputs unknown just after time zero, which shows
    # that the registers started unknown
    lines.append("  int unsigned gls_unknown_at_start = 0;")
    lines.append("  initial begin")
    lines.append("    #(GLS_OUTPUT_DELAY);")
    for name in control:
        lines.append("    gls_unknown_at_start += 32'($isunknown(%s));" % wire_name(name))
    lines.append("  end")
    lines.append("")
    lines.append("  final begin")
    lines.append("    $display(\"gls: %s, %d control outputs checked at %%0d clock edges after reset, "
                 "%%0d unknown at the start\"," % (module, len(control)))
    lines.append("             gls_edges_checked, gls_unknown_at_start);")
    lines.append("    if (gls_edges_checked == 0) $error(\"gls: %s left reset at no clock edge\");" %
                 module)
    lines.append("  end")
    lines.append("")
    return lines


def main():
    if len(sys.argv) != 6:
        sys.exit(__doc__)
    rtl_file, module, netlist, out_netlist, out_wrapper = sys.argv[1:]
    header = rtl_header(rtl_file, module)
    text, ports = netlist_ports(netlist, module)
    open(out_netlist, "w").write(text)

    # Keep the RTL module's name, parameters and ports, so a testbench
    # instantiates the wrapper unchanged
    body = ["// Netlist wrapper written by dv/gls/gls_wrap.py from %s" % rtl_file, "",
            "`timescale 1ns / 1ps", "", header, ""]
    checks, parameter_count = parameter_checks(module, header)
    body += checks
    body += connections(module, ports)
    body += control_checks(module, ports)
    body.append("endmodule")
    open(out_wrapper, "w").write("\n".join(body) + "\n")
    print("gls_wrap: %s, %d ports, %d parameters" % (module, len(ports), parameter_count))


if __name__ == "__main__":
    main()
