#!/usr/bin/env python3
# =============================================================================
# unit_tb.py : reset testbench for one unit netlist
# =============================================================================
"""Writes an Icarus testbench that starts a unit netlist from X, resets it
with every input held at 0 and checks that every control output bit is known
in every cycle from the second reset cycle on. Control outputs are those of
one bit and the per-port or per-bank vectors of valids, readies, credits,
grants and the like."""

import re
import sys

RESET_CYCLES = 8
RUN_CYCLES = 300

CONTROL = re.compile(r"valid|ready|credit|gnt|grant|pop|kick")
PORT = re.compile(r"^\s*(input|output)\s*(?:\[(\d+):(\d+)\])?\s*(\S+)\s*;")


def ports_of(netlist, module):
    ports = []
    header = None
    with open(netlist) as handle:
        for line in handle:
            if header is None:
                if re.match(rf"^module\s+{re.escape(module)}\s*\(", line):
                    header = line
                continue
            if not header.rstrip().endswith(");"):
                header += line
                continue
            if line.startswith("endmodule"):
                break
            match = PORT.match(line)
            if match:
                direction, high, low, name = match.groups()
                width = abs(int(high) - int(low)) + 1 if high is not None else 1
                ports.append((direction, width, name))

    # A port whose declaration is not parsed would be left open and unchecked.
    if header is None:
        sys.exit(f"unit_tb: no module {module} in {netlist}")
    listed = re.sub(r"\s+", "", header.split("(", 1)[1].rsplit(")", 1)[0]).split(",")
    parsed = [name for _, _, name in ports]
    if sorted(listed) != sorted(parsed):
        missing = sorted(set(listed) ^ set(parsed))
        sys.exit(f"unit_tb: ports of {module} not parsed as declared: {' '.join(missing)}")
    return ports


def main():
    netlist, module, output = sys.argv[1:4]
    ports = ports_of(netlist, module)
    names = [name for _, _, name in ports]
    if "clk_i" not in names or "rst_ni" not in names:
        sys.exit(f"unit_tb: no clk_i and rst_ni in module {module} of {netlist}")
    inputs = [(w, n) for d, w, n in ports if d == "input" and n not in ("clk_i", "rst_ni")]
    checked = []
    for direction, width, name in ports:
        if direction == "output" and width == 1:
            checked.append(name)
        elif direction == "output" and width <= 16 and CONTROL.search(name):
            checked += [f"{name}[{i}]" for i in range(width)]
    if not checked:
        sys.exit(f"unit_tb: module {module} has no control output")

    lines = [
        "`timescale 1ns / 1ps",
        "",
        "module hwd_gls_unit_tb;",
        "",
        "  logic clk_i;",
        "  logic rst_ni;",
        "  logic checking;",
        "  int   cycle;",
        "  int   unknown;",
        "",
    ]
    lines += [f"  logic [{w - 1}:0] {n};" for w, n in inputs]
    lines += [f"  wire  [{w - 1}:0] {n};" for d, w, n in ports if d == "output"]
    lines += ["", f"  {module} u_dut ("]
    lines += [f"    .{n} ({n})," for n in names]
    lines[-1] = lines[-1].rstrip(",")
    lines += ["  );", ""]

    lines += ["  task automatic check_outputs();", "    unknown = 0;"]
    for name in checked:
        lines += [
            f"    if ({name} !== 1'b0 && {name} !== 1'b1) begin",
            "      unknown++;",
            "      if (checking) begin",
            f'        $display("GLS FAIL: {module} output {name} is %b (cycle %0d)", {name}, cycle);',
            "        $finish;",
            "      end",
            "    end",
        ]
    lines += ["  endtask", ""]

    lines += [
        "  always @(negedge clk_i) begin",
        "    check_outputs();",
        "  end",
        "",
        "  initial begin",
        "    clk_i    = 1'b0;",
        "    rst_ni   = 1'b1;",
        "    checking = 1'b0;",
        "    cycle    = 0;",
    ]
    lines += [f"    {n} = '0;" for _, n in inputs]
    lines += [
        "    #1;",
        "    check_outputs();",
        f'    $display("GLS: {module}: %0d of {len(checked)} control output bits unknown before reset", unknown);',
        "    rst_ni = 1'b0;",
        "    repeat (2) begin",
        "      #5 clk_i = 1'b1;",
        "      #5 clk_i = 1'b0;",
        "      cycle++;",
        "    end",
        "    checking = 1'b1;",
        f"    repeat ({RESET_CYCLES - 2 + RUN_CYCLES}) begin",
        "      #5 clk_i = 1'b1;",
        f"      if (cycle == {RESET_CYCLES}) rst_ni = #1 1'b1;",
        "      #5 clk_i = 1'b0;",
        "      cycle++;",
        "    end",
        f'    $display("GLS PASS: {module}: {len(checked)} control output bits known in reset and '
        f'{RUN_CYCLES} cycles after it");',
        "    $finish;",
        "  end",
        "",
        "endmodule",
    ]
    with open(output, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print(f"unit_tb: {module}: {len(inputs)} inputs at 0, {len(checked)} control output bits checked")


if __name__ == "__main__":
    main()
