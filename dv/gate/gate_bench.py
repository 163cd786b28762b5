#!/usr/bin/env python3
# =============================================================================
# gate_bench.py : reset testbench for a routed unit netlist
# =============================================================================
"""Print an Icarus testbench for the netlist of a unit.

The bench holds reset for four cycles with idle inputs, then runs idle and
then random inputs, and checks in the last reset cycle and every cycle after
it that the unit's control outputs (listed in control_outputs.txt) are
known. Idle inputs are zero, except ready inputs, which are one.
"""

import re
import sys

PORT = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):0\]\s+)?(\w+)\s*;")


def netlist_ports(path, unit):
    text = open(path).read()
    start = re.search(rf"^module\s+{unit}\s*\(", text, re.M)
    if not start:
        sys.exit(f"module {unit} not in {path}")
    ports = []
    for line in text[start.end():].splitlines():
        if re.match(r"^\s*(wire|reg|assign|[A-Z])", line) or line.strip().startswith(")"):
            if ports:
                break
        match = PORT.match(line)
        if match:
            direction, msb, name = match.groups()
            ports.append((direction, name, int(msb) + 1 if msb else 1))
    return ports


def controls(path, unit):
    for line in open(path):
        fields = line.split()
        if fields and fields[0] == unit:
            return fields[1:]
    sys.exit(f"no control outputs listed for {unit}")


def main():
    netlist, table, unit = sys.argv[1:4]
    ports = [p for p in netlist_ports(netlist, unit) if p[1] not in ("i_clk", "i_rst_n")]
    names = {name: (direction, width) for direction, name, width in ports}
    checked = controls(table, unit)
    for name in checked:
        if names.get(name, ("input",))[0] != "output":
            sys.exit(f"{name} is not an output of {unit}")
    inputs = [(name, width) for direction, name, width in ports if direction == "input"]

    out = []
    out.append("`timescale 1ns / 10ps")
    out.append("")
    out.append(f"module {unit}_gate_tb;")
    out.append("")
    out.append("  localparam int IDLE   = 50;")
    out.append("  localparam int CYCLES = 600;")
    out.append("")
    out.append("  logic clk = 1'b0;")
    out.append("  logic rst_n;")
    for direction, name, width in ports:
        out.append(f"  logic [{width - 1}:0] {name};")
    out.append("  int errors = 0;")
    out.append("  int seed = 29;")
    out.append("")
    out.append("  always #1.25 clk = !clk;")
    out.append("")
    connections = ["      .i_clk(clk)", "      .i_rst_n(rst_n)"]
    connections += [f"      .{name}({name})" for _, name, _ in ports]
    out.append(f"  {unit} u_dut (")
    out.append(",\n".join(connections))
    out.append("  );")
    out.append("")
    out.append("  task automatic fail(input string what);")
    out.append("    errors++;")
    out.append('    if (errors <= 10) $display("ERROR at %0t: %s", $time, what);')
    out.append("  endtask")
    out.append("")
    out.append("  // Control outputs, sampled before the clock edge")
    out.append("  task automatic check_outputs();")
    for name in checked:
        out.append(f"    if ((^{name}) === 1'bx) fail($sformatf(\"{name} unknown: %b\", {name}));")
    out.append("  endtask")
    out.append("")
    out.append("  task automatic drive_idle();")
    for name, width in inputs:
        value = "'1" if re.search(r"ready", name) else "'0"
        out.append(f"    {name} = {value};")
    out.append("  endtask")
    out.append("")
    out.append("  task automatic drive_random();")
    for name, width in inputs:
        for word in range(0, width, 32):
            bits = min(32, width - word)
            out.append(f"    {name}[{word + bits - 1}:{word}] = {bits}'($urandom);")
    out.append("  endtask")
    out.append("")
    out.append("  initial begin")
    out.append("    void'($urandom(seed));")
    out.append("")
    out.append("    // Reset from unknown state, inputs idle")
    out.append("    rst_n = 1'b0;")
    out.append("    drive_idle();")
    out.append("    repeat (4) @(posedge clk);")
    out.append("    @(negedge clk);")
    out.append("    check_outputs();")
    out.append("    rst_n = 1'b1;")
    out.append("")
    out.append("    for (int cycle = 0; cycle < IDLE + CYCLES; cycle++) begin")
    out.append("      @(negedge clk);")
    out.append("      if (cycle >= IDLE) drive_random();")
    out.append("      #0.5;")
    out.append("      check_outputs();")
    out.append("    end")
    out.append("")
    out.append(f'    $display("{unit} gate level: %0d cycles idle, %0d random, %0d errors",')
    out.append("             IDLE, CYCLES, errors);")
    out.append('    if (errors == 0) $display("PASS");')
    out.append('    else $display("FAIL");')
    out.append("    $finish;")
    out.append("  end")
    out.append("")
    out.append("endmodule")
    print("\n".join(out))


if __name__ == "__main__":
    main()
