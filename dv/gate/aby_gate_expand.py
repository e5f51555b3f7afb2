#!/usr/bin/env python3
"""Rewrite a synthesized ASAP7 netlist with every standard cell replaced by its logic."""

import argparse
import gzip
import re
import sys

LIBERTY_GROUPS = (
    "AO_RVT_TT_nldm_211120",
    "OA_RVT_TT_nldm_211120",
    "SIMPLE_RVT_TT_nldm_211120",
    "INVBUF_RVT_TT_nldm_220122",
)

IDENTIFIER = re.compile(r"[A-Za-z_][A-Za-z0-9_]*")
ESCAPED = re.compile(r"\\(\S+)\s")
INSTANCE = re.compile(r"^\s+([A-Za-z_][A-Za-z0-9_]*)\s+(\\\S+ |[A-Za-z_$][A-Za-z0-9_$]*)\s*\($")
CONNECTION = re.compile(r"^\s*\.([A-Za-z_][A-Za-z0-9_]*)\((.*)\),?$")


def read_liberty(path):
    """Output functions of every combinational cell, as Verilog expressions."""
    functions = {}
    cell = None
    pin = None
    direction = None
    with gzip.open(path, "rt") as lib:
        for line in lib:
            line = line.strip()
            match = re.match(r"cell\s*\(\s*\"?([^\")]+)\"?\s*\)", line)
            if match:
                cell = match.group(1)
                pin = None
                continue
            match = re.match(r"pin\s*\(\s*\"?([^\")]+)\"?\s*\)", line)
            if match:
                pin = match.group(1)
                direction = None
                continue
            match = re.match(r"direction\s*:\s*(\w+)", line)
            if match:
                direction = match.group(1)
                continue
            match = re.match(r"function\s*:\s*\"([^\"]*)\"", line)
            if match and cell and pin and direction == "output":
                text = match.group(1).replace("!", "~").replace("*", "&").replace("+", "|")
                functions.setdefault(cell, {})[pin] = text
    return functions


def read_cell_models(path):
    """Ports and body text of each module in the sequential cell model file."""
    models = {}
    text = open(path).read()
    text = re.sub(r"//[^\n]*", "", text)
    for match in re.finditer(r"module\s+(\w+)\s*\((.*?)\);(.*?)endmodule", text, re.S):
        name, ports, body = match.groups()
        inputs, reg_outputs, wire_outputs = [], [], []
        for port in ports.split(","):
            words = port.split()
            if not words:
                continue
            if words[0] == "input":
                inputs.append(words[-1])
            elif words[0] == "output" and "reg" in words:
                reg_outputs.append(words[-1])
            else:
                wire_outputs.append(words[-1])
        internal = re.findall(r"^\s*reg\s+(\w+)\s*;", body, re.M)
        body = re.sub(r"^\s*reg\s+\w+\s*;\s*$", "", body, flags=re.M)
        statements = [s.strip() for s in body.split("\n") if s.strip()]
        models[name] = (inputs, reg_outputs, wire_outputs, internal, statements)
    return models


def plain_name(match):
    """Escaped identifier as a plain one. Every character but a letter or digit becomes
    _ and its hex code, so distinct names stay distinct."""
    text = re.sub(r"[^A-Za-z0-9]", lambda c: f"_{ord(c.group(0)):02x}", match.group(1))
    return f"esc_{text}{match.group(0)[-1]}"


def substitute(text, names):
    return IDENTIFIER.sub(lambda m: names.get(m.group(0), m.group(0)), text)


def implicants(inputs, function):
    """Prime implicants of a function and of its complement, as UDP table rows."""
    count = len(inputs)
    evaluate = eval("lambda " + ", ".join(inputs) + ": " + function)
    values = {}
    for minterm in range(1 << count):
        bits = [(minterm >> (count - 1 - i)) & 1 for i in range(count)]
        values[minterm] = evaluate(*bits) & 1
    rows = []
    for output in (1, 0):
        cubes = {tuple(str((m >> (count - 1 - i)) & 1) for i in range(count))
                 for m, v in values.items() if v == output}
        primes = set()
        while cubes:
            merged = set()
            used = set()
            cube_list = sorted(cubes)
            for a in range(len(cube_list)):
                for b in range(a + 1, len(cube_list)):
                    left, right = cube_list[a], cube_list[b]
                    diff = [i for i in range(count) if left[i] != right[i]]
                    if len(diff) == 1 and "?" not in (left[diff[0]], right[diff[0]]):
                        cube = list(left)
                        cube[diff[0]] = "?"
                        merged.add(tuple(cube))
                        used.update((left, right))
            primes.update(cubes - used)
            cubes = merged
        rows += [(cube, output) for cube in sorted(primes)]
    return rows


def sequential_primitive(cell):
    """UDP of aby_gate_primitives.v for a sequential cell, its pin order and output pin."""
    if re.match(r"DFF[HL]QN?x\d+_", cell):
        edge = "rise" if cell[3] == "H" else "fall"
        if cell.startswith(("DFFHQN", "DFFLQN")):
            return f"aby_gate_dff_{edge}_inverted", ["CLK", "D"], "QN"
        return f"aby_gate_dff_{edge}", ["CLK", "D"], "Q"
    if re.match(r"D[HL]Lx\d+_", cell):
        return ("aby_gate_latch_high" if cell[1] == "H" else "aby_gate_latch_low"), ["CLK", "D"], "Q"
    return None


class Expander:
    def __init__(self, functions, models, out, primitives=None, block_cells=0):
        self.primitives = primitives
        self.block_cells = block_cells
        # Verilator writes the ports of a hierarchical block into a wrapper without
        # their escapes, so a netlist with blocks gets plain names throughout
        self.plain_names = block_cells > 0
        self.module_cells = 0
        self.blocks = 0
        self.defined = set()
        self.functions = functions
        self.models = models
        self.out = out
        self.state_count = 0
        self.expanded = 0
        self.sequential = 0

    def fresh(self):
        self.state_count += 1
        return f"aby_gate_s{self.state_count}"

    def primitive(self, cell, name, pins):
        for output, function in self.functions[cell].items():
            target = pins.get(output, "")
            if not target:
                continue
            inputs = sorted(set(IDENTIFIER.findall(function)))
            udp = f"{cell}_{output}"
            if udp not in self.defined:
                self.defined.add(udp)
                if inputs:
                    rows = "".join(f"    {' '.join(cube)} : {value};\n"
                                   for cube, value in implicants(inputs, function))
                    self.primitives.write(f"primitive {udp} ({output}, {', '.join(inputs)});\n"
                                          f"  output {output};\n  input {', '.join(inputs)};\n"
                                          f"  table\n{rows}  endtable\nendprimitive\n\n")
            if not inputs:
                self.out.write(f"  assign {target} = 1'b{function};\n")
                continue
            for pin in inputs:
                if not pins.get(pin):
                    sys.exit(f"aby_gate_expand: input {pin} of {name.strip()} ({cell}) is not connected")
            connections = ", ".join([target] + [pins[pin] for pin in inputs])
            self.out.write(f"  {udp} {name.rstrip()}_{output} ({connections});\n")
        self.expanded += 1

    def combinational(self, cell, name, pins):
        if self.primitives:
            self.primitive(cell, name, pins)
            return
        for output, function in self.functions[cell].items():
            target = pins.get(output, "")
            if not target:
                continue
            names = {}
            for pin in IDENTIFIER.findall(function):
                if not pins.get(pin):
                    sys.exit(f"aby_gate_expand: input {pin} of {name.strip()} ({cell}) is not connected")
                names[pin] = f"({pins[pin]})"
            self.out.write(f"  assign {target} = {substitute(function, names)};\n")
        self.expanded += 1

    def sequential_cell(self, cell, name, pins):
        if self.primitives and (sequential_primitive(cell) or cell.startswith("ICGx")):
            self.sequential_udp(cell, name, pins)
            return
        inputs, reg_outputs, wire_outputs, internal, statements = self.models[cell]
        names = {}
        for pin in inputs:
            if not pins.get(pin):
                sys.exit(f"aby_gate_expand: input {pin} of {name.strip()} ({cell}) is not connected")
            names[pin] = f"({pins[pin]})"
        for reg in reg_outputs + internal:
            names[reg] = self.fresh()
            self.out.write(f"  reg {names[reg]};\n")
        for pin in wire_outputs:
            if pins.get(pin):
                names[pin] = pins[pin]
            else:
                names[pin] = self.fresh()
                self.out.write(f"  wire {names[pin]};\n")
        for statement in statements:
            self.out.write(f"  {substitute(statement, names)}\n")
        for pin in reg_outputs:
            if pins.get(pin):
                self.out.write(f"  assign {pins[pin]} = {names[pin]};\n")
        self.sequential += 1

    def sequential_udp(self, cell, name, pins):
        instance = name.rstrip()
        for pin in ("CLK", "D", "ENA", "SE"):
            if pin in self.models[cell][0] and not pins.get(pin):
                sys.exit(f"aby_gate_expand: input {pin} of {instance} ({cell}) is not connected")
        if cell.startswith("ICGx"):
            enable = self.fresh()
            self.out.write(f"  wire {enable};\n")
            self.out.write(f"  aby_gate_icg_enable {instance}_enable ({enable}, {pins['CLK']}, "
                           f"{pins['ENA']}, {pins['SE']});\n")
            if pins.get("GCLK"):
                self.out.write(f"  and {instance}_gate ({pins['GCLK']}, {pins['CLK']}, {enable});\n")
        else:
            udp, order, output = sequential_primitive(cell)
            target = pins.get(output) or self.fresh()
            if not pins.get(output):
                self.out.write(f"  wire {target};\n")
            connections = ", ".join([target] + [pins[pin] for pin in order])
            self.out.write(f"  {udp} {instance} ({connections});\n")
        self.sequential += 1

    def run(self, netlist):
        pending = None
        top_next = False
        in_top = False
        for line in netlist:
            if self.plain_names and "\\" in line:
                line = ESCAPED.sub(plain_name, line)
            stripped = line.strip()
            if stripped.startswith("(*") and stripped.endswith("*)"):
                if re.match(r"\(\*\s*top\s*=\s*1\s*\*\)", stripped):
                    top_next = True
                continue
            if pending:
                cell, name, pins = pending
                if stripped == ");":
                    self.module_cells += 1
                    if cell in self.models:
                        self.sequential_cell(cell, name, pins)
                    else:
                        self.combinational(cell, name, pins)
                    pending = None
                    continue
                match = CONNECTION.match(line.rstrip("\n"))
                if not match:
                    sys.exit(f"aby_gate_expand: cannot read connection of {name.strip()}: {stripped}")
                pins[match.group(1)] = match.group(2)
                continue
            match = INSTANCE.match(line.rstrip("\n"))
            if match and (match.group(1) in self.functions or match.group(1) in self.models):
                pending = (match.group(1), match.group(2), {})
                continue
            if match and match.group(1).endswith("_ASAP7_75t_R"):
                sys.exit(f"aby_gate_expand: no model for {match.group(1)}")
            if stripped.startswith("module "):
                in_top = top_next
                top_next = False
                self.module_cells = 0
            if (stripped == "endmodule" and self.block_cells and not in_top
                    and self.module_cells >= self.block_cells):
                self.out.write("  /*verilator hier_block*/\n")
                self.blocks += 1
            self.out.write(line)
        if pending:
            sys.exit("aby_gate_expand: netlist ends inside an instance")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--liberty-dir", required=True)
    parser.add_argument("--cells", required=True)
    parser.add_argument("--primitives")
    parser.add_argument("--block-cells", type=int, default=0)
    parser.add_argument("netlist")
    parser.add_argument("output")
    args = parser.parse_args()

    functions = {}
    for group in LIBERTY_GROUPS:
        functions.update(read_liberty(f"{args.liberty_dir}/asap7sc7p5t_{group}.lib.gz"))
    models = read_cell_models(args.cells)

    primitives = open(args.primitives, "w") if args.primitives else None
    with open(args.netlist) as netlist, open(args.output, "w", buffering=1 << 20) as out:
        expander = Expander(functions, models, out, primitives, args.block_cells)
        expander.run(netlist)
    if primitives:
        primitives.close()
    print(f"aby_gate_expand: {expander.expanded} combinational and {expander.sequential} "
          f"sequential cells expanded, {expander.blocks} modules marked as hierarchical blocks")


if __name__ == "__main__":
    main()
