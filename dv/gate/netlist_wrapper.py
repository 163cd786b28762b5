#!/usr/bin/env python3
# =============================================================================
# netlist_wrapper.py : RTL-port shell around a unit netlist
# =============================================================================
"""Print a module with a unit's RTL header that drives its netlist.

The netlist module is named <unit>_netlist. Synthesis turns every unpacked
array port into one vector with element 0 in the top bits, so array ports are
packed and unpacked in that order. Other ports connect as they are.
"""

import re
import sys

PORT = re.compile(r"^\s*(input|output)\s+(.*?)\b(\w+)\s*((?:\[[^\]]+\]\s*)*),?\s*(//.*)?$")


def header(text, unit):
    start = re.search(rf"^module\s+{unit}\b", text, re.M)
    if not start:
        sys.exit(f"module {unit} not found")
    end = re.search(r"^\s*\);\s*$", text[start.start():], re.M)
    if not end:
        sys.exit(f"port list of {unit} not closed")
    return text[start.start():start.start() + end.end()]


def ports(head):
    found = []
    for line in head.splitlines():
        match = PORT.match(line)
        if match:
            direction, _, name, dims, _ = match.groups()
            dims = re.findall(r"\[[^\]]+\]", dims)
            if len(dims) > 1:
                sys.exit(f"port {name}: only one unpacked dimension is handled")
            found.append((direction, name, bool(dims)))
    if not found:
        sys.exit("no ports found")
    return found


def main():
    rtl, unit, build = sys.argv[1:4]
    head = header(open(rtl).read(), unit)
    lines = [f"// {unit} from its netlist, small build only", head, ""]
    lines.append(f"  if (BUILD != {build}) begin : g_build_check")
    lines.append(f'    $error("netlist of {unit} is of the {build} build");')
    lines.append("  end")
    connections = []
    for direction, name, array in ports(head):
        if not array:
            connections.append(f"      .{name}({name})")
            continue
        flat = f"{name}_flat"
        lines.append("")
        lines.append(f"  logic [$bits({name})-1:0] {flat};")
        lines.append(f"  for (genvar index = 0; index < $size({name}); index++) begin : g_{name}")
        slice = f"{flat}[($size({name})-1-index)*$bits({name}[0])+:$bits({name}[0])]"
        if direction == "input":
            lines.append(f"    assign {slice} = {name}[index];")
        else:
            lines.append(f"    assign {name}[index] = {slice};")
        lines.append("  end")
        connections.append(f"      .{name}({flat})")
    lines.append("")
    lines.append(f"  {unit}_netlist u_netlist (")
    lines.append(",\n".join(connections))
    lines.append("  );")
    lines.append("")
    lines.append("endmodule")
    print("\n".join(lines))


if __name__ == "__main__":
    main()
