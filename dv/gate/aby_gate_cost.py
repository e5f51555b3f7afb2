#!/usr/bin/env python3
"""Time and memory of the gate-level builds on any netlist, and the block build against one model."""

import argparse
import os
import re
import shlex
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
CYCLES = 3000


def timed(label, command, log, cwd=None):
    """Run a command under GNU time and print its wall-clock time and peak memory."""
    record = log + ".time"
    with open(log, "w") as out:
        status = subprocess.run(["/usr/bin/time", "-f", "%e %M", "-o", record] + command,
                                stdout=out, stderr=subprocess.STDOUT, cwd=cwd).returncode
    seconds, peak = open(record).read().split()[-2:]
    print(f"{label}: {float(seconds):.0f} s, {int(peak) / 1048576:.2f} GB peak"
          + ("" if status == 0 else f", FAILED (see {log})"))
    return status == 0


def testbench(netlist, top, path):
    """Random inputs every cycle, reset low for the first five, all outputs printed."""
    text = open(netlist).read()
    match = re.search(r"^module %s\s*\((.*?)\);(.*?)^endmodule" % re.escape(top), text, re.S | re.M)
    if not match:
        sys.exit(f"aby_gate_cost: no module {top} in {netlist}")
    ports = [port.strip() for port in match.group(1).replace("\n", " ").split(",") if port.strip()]
    widths = {}
    for declaration in re.finditer(r"^\s*(input|output)\s*(\[(\d+):0\])?\s*(\S+)\s*;",
                                   match.group(2), re.M):
        widths[declaration.group(4)] = (declaration.group(1),
                                        int(declaration.group(3) or 0) + 1)
    lines = ["module tb_aby_gate_cost;", "  logic clk = 0;", "  always #1 clk = ~clk;"]
    connections, drives, outputs = [], [], []
    for index, port in enumerate(ports):
        direction, width = widths[port]
        if port == "clk":
            connections.append("clk")
            continue
        lines.append(f"  logic [{width - 1}:0] port{index};")
        connections.append(f"port{index}")
        if direction == "output":
            outputs.append(f"port{index}")
        elif port == "rst_n":
            drives.append(f"port{index} = cycle < 5 ? 0 : 1;")
        else:
            drives.append(f"port{index} = 0; repeat ({(width + 31) // 32}) "
                          f"port{index} = (port{index} << 32) | {width}'($urandom);")
    lines.append(f"  {top} u_dut ({', '.join(connections)});")
    lines += ["  initial begin", f"    for (int cycle = 0; cycle < {CYCLES}; cycle++) begin",
              "      @(negedge clk);"]
    lines += [f"      {drive}" for drive in drives]
    lines += ["      @(posedge clk);",
              "      $display(\"%0d %h\", cycle, {" + ", ".join(outputs) + "});",
              "    end", "    $finish;", "  end", "endmodule"]
    open(path, "w").write("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--liberty-dir", required=True)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--block-cells", type=int, required=True)
    parser.add_argument("--verilator-flags", required=True)
    parser.add_argument("--compare", action="store_true",
                        help="also build one model and compare it with the block build")
    parser.add_argument("work")
    args = parser.parse_args()
    os.makedirs(args.work, exist_ok=True)
    work = os.path.abspath(args.work)
    expand = [sys.executable, os.path.join(HERE, "aby_gate_expand.py"), "--liberty-dir",
              args.liberty_dir, "--cells", os.path.join(HERE, "aby_gate_cells.v")]
    fakeram = os.path.join(HERE, "fakeram7_256x32.v")
    flags = shlex.split(args.verilator_flags)
    ok = True

    # Icarus
    udp = os.path.join(work, "udp.v")
    udp_cells = os.path.join(work, "udp_cells.v")
    ok &= timed("rewrite as UDPs", expand + ["--primitives", udp_cells, args.netlist, udp],
                os.path.join(work, "udp.log"))
    ok &= timed("Icarus compile", ["iverilog", "-g2012", "-o", os.path.join(work, "sim"), "-s",
                                   args.top, os.path.join(HERE, "aby_gate_primitives.v"),
                                   udp_cells, udp, fakeram], os.path.join(work, "icarus.log"))
    ok &= timed("vvp load", ["vvp", "-n", os.path.join(work, "sim")], os.path.join(work, "vvp.log"))

    # Verilator, with blocks and, to compare, as one model
    builds = [("blocks", args.block_cells)] + ([("one model", 0)] if args.compare else [])
    logs = []
    for label, block_cells in builds:
        name = "blocks" if block_cells else "flat"
        netlist = os.path.join(work, f"{name}.v")
        ok &= timed(f"rewrite as assignments ({label})",
                    expand + ["--block-cells", str(block_cells), args.netlist, netlist],
                    os.path.join(work, f"{name}_expand.log"))
        bench = os.path.join(work, f"tb_{name}.sv")
        testbench(netlist, args.top, bench)
        hierarchy = ["--hierarchical"] if block_cells else []
        flat_flags = [flag for flag in flags if flag != "--hierarchical"]
        built = timed(f"Verilator build ({label})",
                      ["verilator"] + flat_flags + hierarchy +
                      [netlist, fakeram, bench, "--top-module", "tb_aby_gate_cost", "-Mdir",
                       os.path.join(work, f"{name}_obj")], os.path.join(work, f"{name}_build.log"))
        ok &= built
        if built:
            log = os.path.join(work, f"{name}_sim.log")
            ok &= timed(f"Verilator run, {CYCLES} cycles ({label})",
                        [os.path.join(work, f"{name}_obj", "Vtb_aby_gate_cost"),
                         "+verilator+rand+reset+0"], log)
            logs.append([line for line in open(log) if not line.startswith("-")])
    if args.compare and len(logs) == 2:
        distinct = len({line.split()[-1] for line in logs[0]})
        if logs[0] == logs[1] and len(logs[0]) == CYCLES:
            print(f"PASS gate-cost: block build and one model agree over {CYCLES} cycles "
                  f"({distinct} distinct output values)")
        else:
            print("FAIL gate-cost: block build and one model differ")
            ok = False
    sys.exit(0 if ok else 1)


if __name__ == "__main__":
    main()
