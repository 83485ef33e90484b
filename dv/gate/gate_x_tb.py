#!/usr/bin/env python3
"""Writes the reset-from-X testbench of one synthesized module.

Every input other than clk and rst_n is tied to zero, the netlist starts
from X, rst_n is held low and released, and the named outputs must be known
(no X or Z bit) in every clock from R0 on, the first edge that samples rst_n
high (numbered as in the interface chapter's Reset section).
"""

import argparse
import re
import sys

PORT = re.compile(r"^\s*(input|output)\s+(?:wire\s+)?(\[(\d+):(\d+)\]\s*)?([A-Za-z_][A-Za-z0-9_$]*)\s*;")


def read_ports(netlist, module):
    ports = []
    inside = False
    with open(netlist) as handle:
        for line in handle:
            if not inside:
                if re.match(rf"^\s*module\s+{re.escape(module)}\s*\(", line):
                    inside = True
                continue
            if re.match(r"^\s*endmodule", line):
                break
            match = PORT.match(line)
            if match:
                direction, _, msb, lsb, name = match.groups()
                width = abs(int(msb) - int(lsb)) + 1 if msb is not None else 1
                ports.append((direction, name, width))
    if not inside:
        sys.exit(f"gate_x_tb: no module {module} in {netlist}")
    return ports


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--module", required=True)
    parser.add_argument("--check", required=True, help="outputs that must be known, comma separated")
    parser.add_argument("--reset-clocks", type=int, default=8)
    parser.add_argument("--run-clocks", type=int, default=200)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    ports = read_ports(args.netlist, args.module)
    directions = {name: direction for direction, name, _ in ports}
    checked = args.check.split(",")
    for name in ["clk", "rst_n"] + checked:
        if name not in directions:
            sys.exit(f"gate_x_tb: {args.module} has no port {name}")
    for name in checked:
        if directions[name] != "output":
            sys.exit(f"gate_x_tb: {name} is not an output of {args.module}")

    lines = [
        f"// Reset from X of {args.module}, written by dv/gate/gate_x_tb.py",
        "`timescale 1ns / 1ps",
        "",
        "module tb_gate_x;",
        "",
        "  reg clk = 1'b0;",
        "  always #0.833 clk = ~clk;",
        "",
        "  reg rst_n = 1'b1;",
        "",
    ]
    for direction, name, width in ports:
        if direction == "output":
            lines.append(f"  wire [{width - 1}:0] {name};")
    lines += ["", f"  {args.module} u_dut ("]
    connections = []
    for direction, name, width in ports:
        if name in ("clk", "rst_n"):
            connections.append(f"      .{name}({name})")
        elif direction == "input":
            connections.append(f"      .{name}({width}'d0)")
        else:
            connections.append(f"      .{name}({name})")
    lines.append(",\n".join(connections))
    lines += [
        "  );",
        "",
        "  integer edge_count = 0;",
        "  integer checked = 0;",
        "  integer unknown = 0;",
        "",
        "  always @(negedge clk) begin",
        f"    if (edge_count > {args.reset_clocks}) begin",
    ]
    for name in checked:
        lines += [
            f"      if (^{name} === 1'bx) begin",
            "        if (unknown < 20)",
            f"          $display(\"unknown {name} at edge %0d (rst_n %b): %b\", edge_count, rst_n, {name});",
            "        unknown = unknown + 1;",
            "      end",
        ]
    lines += [
        "      checked = checked + 1;",
        "    end",
        "  end",
        "",
        "  initial begin",
        "    #0.1 rst_n = 1'b0;",
        f"    repeat ({args.reset_clocks}) begin",
        "      @(posedge clk);",
        "      edge_count = edge_count + 1;",
        "    end",
        "    rst_n <= 1'b1;",
        f"    repeat ({args.run_clocks}) begin",
        "      @(posedge clk);",
        "      edge_count = edge_count + 1;",
        "    end",
        "    @(negedge clk);",
        "    if (checked == 0) $display(\"FAIL gate_x: no clock checked\");",
        "    else if (unknown != 0)",
        f"      $display(\"FAIL gate_x: %0d unknown outputs of {args.module} in %0d clocks\", unknown, checked);",
        "    else",
        f"      $display(\"PASS gate_x: {', '.join(checked)} of {args.module} known in all %0d clocks from R0\",",
        "               checked);",
        "    $finish;",
        "  end",
        "",
        "endmodule",
        "",
    ]
    with open(args.out, "w") as handle:
        handle.write("\n".join(lines))


if __name__ == "__main__":
    main()
