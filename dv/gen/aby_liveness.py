#!/usr/bin/env python3
"""Liveness pass over a kernel: lists last uses that no DEAD hint covers, and hints on live registers.

A register that dies at an instruction, or on one side of a branch while the other side still
reads it, needs a DEAD hint on every path from there before its RFC entry can be evicted. A path is covered by a DEAD of the register or by a write of it within WINDOW
instructions (the entry is then overwritten in place). EXIT does not cover a path, because an
exiting warp may still have dirty entries written back. The CFG is that of one lane:
a divergent branch goes to both sides and SYNC falls through.
"""
import argparse
import re
import subprocess
import sys

WINDOW = 16
OBJDUMP = "riscv64-unknown-elf-objdump"
LINE = re.compile(r"^\s*([0-9a-f]+):\s+([0-9a-f]{4,8})\s+(\S+)\s*(.*)$")
REGISTER = re.compile(r"\b([xf]\d+)\b")


class Inst:
    def __init__(self, pc, word, text):
        self.pc, self.word, self.text = pc, word, text
        self.uses, self.defs, self.dead = set(), set(), set()
        self.succ = []
        self.exit = False


def decode_custom(inst):
    word = inst.word
    opcode, funct3 = word & 0x7F, (word >> 12) & 7
    rd, rs1, rs2 = (word >> 7) & 31, (word >> 15) & 31, (word >> 20) & 31
    if opcode == 0x2B:
        inst.text = "sfu"
        inst.defs = {f"f{rd}"}
        inst.uses = {f"f{rs1}"}
        return "next"
    name = ["ssy", "sync", "pred", "bar", "exit", "getid", "dead", "?"][funct3]
    inst.text = name
    if name == "pred":
        inst.uses = {f"x{rs1}"} - {"x0"}
    elif name == "getid":
        inst.defs = {f"x{rd}"} - {"x0"}
    elif name == "dead":
        fp = word >> 25
        for bit, number in enumerate((rd, rs1, rs2)):
            if fp >> bit & 1:
                inst.dead.add(f"f{number}")
            elif number:
                inst.dead.add(f"x{number}")
    elif name == "exit":
        inst.exit = True
        return None
    return "next"


def decode(inst, mnemonic, operands):
    if mnemonic == ".insn":
        return decode_custom(inst)
    registers = REGISTER.findall(operands)
    target = re.search(r"\b([0-9a-f]+) <", operands)
    if mnemonic.startswith("b"):
        inst.uses = set(registers[:2])
        return int(target.group(1), 16)
    if mnemonic == "jal":
        inst.defs = set(registers[:1])
        return ("jump", int(target.group(1), 16))
    if mnemonic in ("sw", "sh", "sb", "fsw"):
        inst.uses = set(registers)
    elif mnemonic.startswith(("fence", "ecall", "ebreak")):
        pass
    elif registers:
        inst.defs = {registers[0]}
        inst.uses = set(registers[1:])
    return "next"


def load(elf):
    text = subprocess.run([OBJDUMP, "-d", "-M", "no-aliases,numeric", elf], capture_output=True,
                          text=True, check=True).stdout
    program = []
    for line in text.splitlines():
        match = LINE.match(line)
        if not match:
            continue
        pc, word, mnemonic, operands = match.groups()
        inst = Inst(int(pc, 16), int(word, 16), f"{mnemonic} {operands}".strip())
        inst.flow = decode(inst, mnemonic, operands.split("#")[0])
        program.append(inst)
    index = {inst.pc: i for i, inst in enumerate(program)}
    for i, inst in enumerate(program):
        inst.uses.discard("x0")
        inst.defs.discard("x0")
        if inst.flow == "next":
            inst.succ = [i + 1] if i + 1 < len(program) else []
        elif isinstance(inst.flow, tuple):
            inst.succ = [index[inst.flow[1]]]
        elif isinstance(inst.flow, int):
            inst.succ = [index[inst.flow]] + ([i + 1] if i + 1 < len(program) else [])
    return program


def liveness(program):
    live_in = [set() for _ in program]
    live_out = [set() for _ in program]
    changed = True
    while changed:
        changed = False
        for i in reversed(range(len(program))):
            out = set().union(*(live_in[s] for s in program[i].succ)) if program[i].succ else set()
            new_in = (out - program[i].defs) | program[i].uses
            if out != live_out[i] or new_in != live_in[i]:
                live_out[i], live_in[i] = out, new_in
                changed = True
    return live_in, live_out


def covered(program, start, register):
    """True when every path from the instructions in start meets a DEAD, an early write or EXIT."""
    seen = set()
    work = [(s, 0) for s in start]
    while work:
        i, steps = work.pop()
        if (i, steps) in seen:
            continue
        seen.add((i, steps))
        inst = program[i]
        if register in inst.dead:
            continue
        if register in inst.defs:
            if steps < WINDOW:
                continue
            return False
        if not inst.succ:
            return False
        if steps >= 4 * WINDOW:
            return False
        work += [(s, steps + 1) for s in inst.succ]
    return True


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("elf", nargs="+")
    args = parser.parse_args()
    problems = 0
    for elf in args.elf:
        program = load(elf)
        live_in, live_out = liveness(program)
        for i, inst in enumerate(program):
            for register in sorted(inst.dead & live_out[i]):
                print(f"{elf}: 0x{inst.pc:08x} {inst.text}: {register} is still live")
                problems += 1
            for register in sorted(inst.uses - live_out[i]):
                if not covered(program, inst.succ, register):
                    print(f"{elf}: 0x{inst.pc:08x} {inst.text}: last use of {register} has no DEAD hint")
                    problems += 1

            # registers that one side of a branch still reads and the other never does
            if len(inst.succ) < 2:
                continue
            for side in inst.succ:
                for register in sorted(live_out[i] - live_in[side]):
                    if not covered(program, [side], register):
                        print(f"{elf}: 0x{inst.pc:08x} {inst.text}: {register} dies on the way to "
                              f"0x{program[side].pc:08x} and has no DEAD hint there")
                        problems += 1
    print(f"liveness: {len(args.elf)} programs, {problems} problems")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
