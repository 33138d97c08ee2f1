#!/usr/bin/env python3
"""Reset check of a routed unit netlist in Icarus: gate_reset.py <netlist> <top> <build-dir> [--data PORT...]"""

import argparse
import os
import re
import subprocess
import sys
from pathlib import Path

PORT = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?([A-Za-z_][\w$]*)\s*;")
RESET_CYCLES = 8
CHECK_CYCLES = 32

# Flops and RAM words come up as X in the cell and macro models, and inputs are held at zero.
# After reset every output not named with --data must be 0 or 1 on every checked cycle.
BENCH = """`timescale 1ns / 1ps
module gate_reset_tb;
  reg clk_i;
  reg rst_ni;
{inputs}
{outputs}
  integer errors;
  integer cycle;

  {top} dut (
{connections}
  );

  initial clk_i = 1'b0;
  always #1.25 clk_i = ~clk_i;

  initial begin
    errors = 0;
    rst_ni = 1'b0;
    repeat ({reset_cycles}) @(negedge clk_i);
    rst_ni = 1'b1;
    for (cycle = 0; cycle < {check_cycles}; cycle = cycle + 1) begin
      @(negedge clk_i);
{checks}
    end
    $display("gate reset: %0d unknown control outputs", errors);
    $finish;
  end
endmodule
"""


def ports(netlist, top):
    found = []
    inside = False
    with open(netlist) as lines:
        for line in lines:
            if line.startswith("module "):
                inside = line.split()[1].split("(")[0] == top
                continue
            if inside and line.startswith("endmodule"):
                break
            match = PORT.match(line) if inside else None
            if match:
                direction, msb, lsb, name = match.groups()
                width = abs(int(msb) - int(lsb)) + 1 if msb else 1
                found.append((direction, name, width))
    return found


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("top")
    parser.add_argument("build")
    parser.add_argument("--data", nargs="*", default=[], help="outputs allowed to stay unknown")
    args = parser.parse_args()

    found = ports(args.netlist, args.top)
    if not found:
        sys.exit(f"no ports of {args.top} in {args.netlist}")
    inputs = [(name, width) for direction, name, width in found if direction == "input"]
    outputs = [(name, width) for direction, name, width in found if direction == "output"]
    for name in ("clk_i", "rst_ni"):
        if name not in [port for port, _ in inputs]:
            sys.exit(f"{args.top} has no {name}")

    declare = lambda kind, name, width: f"  {kind} [{width - 1}:0] {name};"
    bench = BENCH.format(
        top=args.top,
        inputs="\n".join(
            declare("reg", name, width) + f"\n  initial {name} = {width}'d0;"
            for name, width in inputs
            if name not in ("clk_i", "rst_ni")
        ),
        outputs="\n".join(declare("wire", name, width) for name, width in outputs),
        connections=",\n".join(f"      .{name}({name})" for name, _ in inputs + outputs),
        reset_cycles=RESET_CYCLES,
        check_cycles=CHECK_CYCLES,
        checks="\n".join(
            f"      if (^{name} === 1'bx) begin\n"
            f'        $display("cycle %0d: {name} unknown", cycle);\n'
            f"        errors = errors + 1;\n"
            f"      end"
            for name, _ in outputs
            if name not in args.data
        ),
    )

    build = Path(args.build)
    build.mkdir(parents=True, exist_ok=True)
    (build / "gate_reset_tb.v").write_text(bench)
    cells = Path(os.environ["FLOW_HOME"]) / "platforms" / "asap7" / "verilog" / "stdcell"
    models = sorted(str(path) for path in cells.glob("*RVT*.v")) + [str(cells / "empty.v")]
    models += sorted(str(path) for path in (Path(__file__).parent / "models").glob("*.v"))
    simulation = build / "gate_reset.vvp"
    subprocess.run(
        ["iverilog", "-o", str(simulation), "-s", "gate_reset_tb", str(build / "gate_reset_tb.v"),
         args.netlist, *models],
        check=True,
    )
    result = subprocess.run(["vvp", "-n", str(simulation)], capture_output=True, text=True, check=True)
    (build / "gate_reset.log").write_text(result.stdout)
    print(result.stdout, end="")
    summary = re.search(r"gate reset: (\d+) unknown", result.stdout)
    return 0 if summary and summary.group(1) == "0" else 1


if __name__ == "__main__":
    sys.exit(main())
