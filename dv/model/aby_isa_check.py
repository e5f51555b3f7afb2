#!/usr/bin/env python3
"""Runs a single-thread kernel on the reference model and on qemu-riscv32 and compares the
registers before every instruction."""
import argparse
import re
import subprocess
import sys

REGISTER = re.compile(r"\b([xf]\d+)/\w+\s+([0-9a-f]+)")
FCSR = re.compile(r"\bfcsr\s+([0-9a-f]+)")


def symbols(nm, elf):
    table = {}
    for line in subprocess.run([nm, elf], check=True, capture_output=True, text=True).stdout.split("\n"):
        parts = line.split()
        if len(parts) == 3:
            table[parts[2]] = int(parts[0], 16)
    return table


def qemu_states(qemu, elf, log, start, end):
    # chaining is switched off, or a loop's later passes would not be logged
    run = subprocess.run([qemu, "-one-insn-per-tb", "-d", "nochain,cpu,fpu", "-D", log, elf],
                         capture_output=True, text=True, timeout=120)
    if run.returncode != 0:
        raise SystemExit(f"FAIL isa: qemu exited with {run.returncode}: {run.stderr.strip()}")
    states = []
    tracing = False
    with open(log) as f:
        text = f.read()
    for block in text.split(" pc ")[1:]:
        pc = int(block.split()[0], 16)
        if pc == start:
            tracing = True
        if not tracing:
            continue
        fields = {"pc": pc}
        for name, value in REGISTER.findall(block):
            if name == "x0":
                continue
            fields[name] = int(value, 16) & 0xFFFFFFFF
        match = FCSR.search(block)
        if not match or len(fields) != 64:
            raise SystemExit(f"FAIL isa: qemu state at pc {pc:08x} does not parse")
        fields["fcsr"] = int(match.group(1), 16)
        states.append(fields)
        if pc == end:
            break
    return states


def model_states(tool, cfg, elf, start, end):
    run = subprocess.run([tool, cfg, elf, hex(start), hex(end)], capture_output=True, text=True,
                         timeout=120)
    if run.returncode != 0:
        raise SystemExit(run.stdout.strip().split("\n")[-1] or f"FAIL isa: {tool} failed")
    states = []
    for line in run.stdout.split("\n"):
        if not line:
            continue
        fields = dict(item.split("=") for item in line.split())
        states.append({k: int(v, 16) for k, v in fields.items()})
    return states


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--tool", required=True, help="the model's trace program")
    parser.add_argument("--cfg", required=True)
    parser.add_argument("--elf", required=True)
    parser.add_argument("--log", required=True, help="qemu log file to write")
    parser.add_argument("--qemu", default="qemu-riscv32")
    parser.add_argument("--nm", default="riscv64-unknown-elf-nm")
    args = parser.parse_args()

    table = symbols(args.nm, args.elf)
    if "trace_start" not in table or "kernel_end" not in table:
        raise SystemExit(f"FAIL isa {args.elf}: trace_start or kernel_end missing")
    start, end = table["trace_start"], table["kernel_end"]
    expect = model_states(args.tool, args.cfg, args.elf, start, end)
    seen = qemu_states(args.qemu, args.elf, args.log, start, end)

    for step, (model, qemu) in enumerate(zip(expect, seen)):
        differ = [k for k in model if model[k] != qemu.get(k)]
        if differ:
            before = f" after the instruction at {expect[step - 1]['pc']:08x}" if step else ""
            shown = ", ".join(f"{k} model {model[k]:08x} qemu {qemu.get(k, 0):08x}" for k in differ[:6])
            print(f"FAIL isa {args.elf}: step {step}{before}: {shown}")
            return 1
    if len(expect) != len(seen) or not expect or expect[-1]["pc"] != end:
        print(f"FAIL isa {args.elf}: model ran {len(expect)} instructions, qemu {len(seen)}")
        return 1
    print(f"PASS isa {args.elf}: {len(expect)} instructions agree")
    return 0


if __name__ == "__main__":
    sys.exit(main())
