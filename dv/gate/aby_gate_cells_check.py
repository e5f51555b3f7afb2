#!/usr/bin/env python3
"""Check the gate-level cell rewrites against Yosys's reading of the Liberty files and each other."""

import argparse
import importlib.util
import itertools
import os
import random
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
spec = importlib.util.spec_from_file_location("expand", os.path.join(HERE, "aby_gate_expand.py"))
expand = importlib.util.module_from_spec(spec)
spec.loader.exec_module(expand)

SEQUENTIAL_STEPS = 4000


def write_cells(path, functions, models):
    """One instance of every cell, each input on its own port."""
    ports, declarations, instances = [], [], []
    for index, cell in enumerate(sorted(functions) + sorted(models)):
        if cell in functions:
            inputs = sorted({pin for text in functions[cell].values()
                             for pin in expand.IDENTIFIER.findall(text)})
            outputs = sorted(functions[cell])
        else:
            inputs, reg_outputs, wire_outputs, _, _ = models[cell]
            outputs = reg_outputs + wire_outputs
        connections = []
        for pin in inputs:
            ports.append(f"i{index}_{pin}")
            declarations.append(f"  input i{index}_{pin};")
            connections.append(f"    .{pin}(i{index}_{pin})")
        for pin in outputs:
            ports.append(f"o{index}_{pin}")
            declarations.append(f"  output o{index}_{pin};\n  wire o{index}_{pin};")
            connections.append(f"    .{pin}(o{index}_{pin})")
        instances.append(f"  {cell} u{index} (\n" + ",\n".join(connections) + "\n  );")
    with open(path, "w") as out:
        out.write(f"module cells ({', '.join(ports)});\n")
        out.write("\n".join(declarations + instances))
        out.write("\nendmodule\n")
    return ports


def rename(path, name):
    text = open(path).read().replace("module cells (", f"module {name} (", 1)
    open(path, "w").write(text)


def expand_cells(args, source, target, primitives=None):
    command = [sys.executable, os.path.join(HERE, "aby_gate_expand.py"), "--liberty-dir",
               args.liberty_dir, "--cells", args.cells]
    if primitives:
        command += ["--primitives", primitives]
    subprocess.run(command + [source, target], check=True, stdout=subprocess.DEVNULL)


def prove_functions(args, work, functions):
    """Yosys proves the assignments equal to its own reading of the Liberty files."""
    combinational = os.path.join(work, "combinational.v")
    write_cells(combinational, functions, {})
    expanded = os.path.join(work, "combinational_assign.v")
    expand_cells(args, combinational, expanded)
    rename(expanded, "cells_assign")
    script = [f"read_liberty -ignore_miss_func {args.liberty_dir}/asap7sc7p5t_{group}.lib.gz"
              for group in expand.LIBERTY_GROUPS]
    script += [f"read_verilog {combinational}", f"read_verilog {expanded}", "hierarchy -check",
               "proc", "flatten", "miter -equiv -flatten -make_assert cells cells_assign miter",
               "sat -verify -prove-asserts miter"]
    open(os.path.join(work, "prove.ys"), "w").write("\n".join(script) + "\n")
    result = subprocess.run(["yosys", "-q", "-l", os.path.join(work, "prove.log"), "-s",
                             os.path.join(work, "prove.ys")],
                            stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL)
    return result.returncode == 0


def ternary(inputs, function, vector):
    """Output over every completion of the unknown inputs: 0, 1, or x where they disagree."""
    evaluate = eval("lambda " + ", ".join(inputs) + ": " + function)
    unknown = [i for i, value in enumerate(vector) if value == "x"]
    results = set()
    for fill in itertools.product((0, 1), repeat=len(unknown)):
        values = [0 if value == "x" else int(value) for value in vector]
        for position, bit in zip(unknown, fill):
            values[position] = bit
        results.add(evaluate(*values) & 1)
    return str(results.pop()) if len(results) == 1 else "x"


def write_testbench(path, functions, models, ports):
    """Both rewrites side by side. A combinational cell takes every input vector with at most
    two unknown inputs, and the UDP must give exactly the output over the vector's completions,
    while the assignment may be unknown where that output is known. The sequential cells take
    random stimulus from unknown state, with data and clock changed at different times, and
    must agree exactly."""
    inputs = [port for port in ports if port.startswith("i")]
    outputs = [port for port in ports if port.startswith("o")]
    lines = ["`timescale 1ns / 1ps", "module tb;"]
    lines += [f"  reg {port};" for port in inputs]
    lines += [f"  wire {port}_assign, {port}_udp;" for port in outputs]
    for name in ("cells_assign", "cells_udp"):
        suffix = name[5:]
        connections = [f".{port}({port})" for port in inputs]
        connections += [f".{port}({port}{suffix})" for port in outputs]
        lines.append(f"  {name} u{suffix} ({', '.join(connections)});")
    lines += ["  integer errors = 0;", "", "  task fail(input [8*64-1:0] label);", "    begin",
              "      errors = errors + 1;", "      if (errors < 20) $display(\"%0s\", label);",
              "    end", "  endtask", "", "  initial begin"]

    for index, cell in enumerate(sorted(functions)):
        pins = [port for port in inputs if port.startswith(f"i{index}_")]
        names = [pin.split("_", 1)[1] for pin in pins]
        for vector in itertools.product("01x", repeat=len(pins)):
            if vector.count("x") > 2:
                continue
            assigns = " ".join(f"{pin} = 1'b{value};" for pin, value in zip(pins, vector))
            lines.append(f"    {assigns} #1;")
            for output, function in sorted(functions[cell].items()):
                port = f"o{index}_{output}"
                expected = ternary(names, function, vector)
                label = f"{cell} {output} {''.join(vector)}"
                lines.append(f"    if ({port}_udp !== 1'b{expected}) fail(\"{label} UDP\");")
                lines.append(f"    if ({port}_assign !== 1'bx && {port}_assign !== 1'b{expected}) "
                             f"fail(\"{label} assign\");")

    sequential = [port for port in inputs if int(port[1:].split("_")[0]) >= len(functions)]
    sequential_outputs = [port for port in outputs if int(port[1:].split("_")[0]) >= len(functions)]
    clocks = [pin for pin in sequential if pin.endswith("_CLK")]
    data = [pin for pin in sequential if not pin.endswith("_CLK")]
    compare = " ".join(f"if ({port}_udp !== {port}_assign) fail(\"step %0d {port}\");"
                       for port in sequential_outputs)
    rng = random.Random(1)
    lines.append("    " + " ".join(f"{pin} = 1'b0;" for pin in clocks) + " #1;")
    for step in range(SEQUENTIAL_STEPS):
        values = ["x" if rng.random() < 0.05 else str(rng.randint(0, 1)) for _ in data]
        lines.append("    " + " ".join(f"{pin} = 1'b{value};" for pin, value in zip(data, values))
                     + " #1;")
        lines.append("    " + compare.replace("%0d", str(step)))
        lines.append("    " + " ".join(f"{pin} = 1'b{rng.randint(0, 1)};" for pin in clocks)
                     + " #1;")
        lines.append("    " + compare.replace("%0d", str(step)))
    lines += ["    if (errors == 0) $display(\"PASS\");",
              "    else $display(\"FAIL %0d\", errors);", "    $finish;", "  end", "endmodule"]
    open(path, "w").write("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--liberty-dir", required=True)
    parser.add_argument("--cells", required=True)
    parser.add_argument("--primitives", required=True)
    parser.add_argument("work")
    args = parser.parse_args()
    os.makedirs(args.work, exist_ok=True)

    functions = {}
    for group in expand.LIBERTY_GROUPS:
        functions.update(expand.read_liberty(f"{args.liberty_dir}/asap7sc7p5t_{group}.lib.gz"))
    models = expand.read_cell_models(args.cells)

    failed = []
    if not prove_functions(args, args.work, functions):
        failed.append("assignments differ from the Liberty functions (prove.log)")

    source = os.path.join(args.work, "cells.v")
    ports = write_cells(source, functions, models)
    assign = os.path.join(args.work, "cells_assign.v")
    udp = os.path.join(args.work, "cells_udp.v")
    udp_cells = os.path.join(args.work, "cells_udp_cells.v")
    expand_cells(args, source, assign)
    expand_cells(args, source, udp, udp_cells)
    rename(assign, "cells_assign")
    rename(udp, "cells_udp")
    testbench = os.path.join(args.work, "tb.v")
    write_testbench(testbench, functions, models, ports)
    simulator = os.path.join(args.work, "sim")
    subprocess.run(["iverilog", "-g2012", "-o", simulator, "-s", "tb", args.primitives, udp_cells,
                    assign, udp, testbench], check=True)
    log = subprocess.run(["vvp", "-n", simulator], capture_output=True, text=True).stdout
    open(os.path.join(args.work, "sim.log"), "w").write(log)
    if "PASS" not in log.splitlines():
        failed.append("UDPs differ from the assignments (sim.log)")

    cells = len(functions) + len(models)
    if failed:
        print(f"FAIL gate-cells: {'; '.join(failed)}")
        sys.exit(1)
    print(f"PASS gate-cells: {len(functions)} combinational cells proved against the Liberty "
          f"functions, {cells} cells agree as UDPs")


if __name__ == "__main__":
    main()
