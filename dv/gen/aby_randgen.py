#!/usr/bin/env python3
"""Fixed-seed random kernels for Aboyne-SM: a .S program and its case file."""
import argparse
import random

# Register roles
ARG, GSLOT, SSLOT, ADDR, LANE, NEIGHBOUR = "x1", "x2", "x3", "x4", "x14", "x15"
XDATA = [f"x{i}" for i in range(5, 14)]
FDATA = [f"f{i}" for i in range(8)]

SLOT_BYTES = 64
OUT_BYTES = 128
INPUT_WORDS = 256
ATOMIC_WORDS = 16

INT_R = ["add", "sub", "sll", "slt", "sltu", "xor", "srl", "sra", "or", "and",
         "mul", "mulh", "mulhsu", "mulhu", "div", "divu", "rem", "remu"]
INT_I = ["addi", "slti", "sltiu", "xori", "ori", "andi"]
SHIFT_I = ["slli", "srli", "srai"]
FP_RM = ["fadd.s", "fsub.s", "fmul.s", "fdiv.s"]
FP_FMA = ["fmadd.s", "fmsub.s", "fnmsub.s", "fnmadd.s"]
FP_PLAIN = ["fmin.s", "fmax.s", "fsgnj.s", "fsgnjn.s", "fsgnjx.s"]
FP_CMP = ["feq.s", "flt.s", "fle.s"]
ROUNDING = ["rne", "rtz", "rdn", "rup", "rmm", "dyn"]
AMO_SHARED_OK = ["amoadd.w", "amoxor.w", "amoand.w", "amoor.w", "amomin.w", "amomax.w",
                 "amominu.w", "amomaxu.w"]
BRANCHES = ["beq", "bne", "blt", "bge", "bltu", "bgeu"]


class Generator:
    def __init__(self, rng, warps_per_cta):
        self.rng = rng
        self.lines = []
        self.label_count = 0
        self.depth = 0
        # registers that may hold dead lanes; they are written before any read
        self.dead = set()
        self.warps_per_cta = warps_per_cta
        self.in_loop = False
        self.regions = []

    def emit(self, text):
        self.lines.append("  " + text)

    def label(self, name):
        self.lines.append(f"{name}:")

    def new_label(self):
        self.label_count += 1
        return f"L{self.label_count}"

    def readable(self, reg):
        return reg not in self.dead or any(reg in region for region in self.regions)

    def live(self, pool):
        choices = [r for r in pool if self.readable(r)]
        return self.rng.choice(choices) if choices else None

    # A write inside a divergent region revives only that region's lanes
    def written(self, reg):
        if self.depth == 0:
            self.dead.discard(reg)
        else:
            self.regions[-1].add(reg)

    def enter(self):
        self.depth += 1
        self.regions.append(set())

    def leave(self):
        self.depth -= 1
        self.regions.pop()

    def dest(self, pool):
        reg = self.rng.choice(pool)
        self.written(reg)
        return reg

    # Straight-line work
    def int_op(self):
        r = self.rng
        a, b = self.live(XDATA), self.live(XDATA + [LANE])
        if a is None or b is None:
            return
        kind = r.random()
        if kind < 0.5:
            self.emit(f"{r.choice(INT_R)} {self.dest(XDATA)}, {a}, {b}")
        elif kind < 0.8:
            self.emit(f"{r.choice(INT_I)} {self.dest(XDATA)}, {a}, {r.randint(-2048, 2047)}")
        elif kind < 0.9:
            self.emit(f"{r.choice(SHIFT_I)} {self.dest(XDATA)}, {a}, {r.randint(0, 31)}")
        else:
            self.emit(f"lui {self.dest(XDATA)}, {r.randint(0, 0xFFFFF)}")

    def fp_op(self):
        r = self.rng
        a, b, c = self.live(FDATA), self.live(FDATA), self.live(FDATA)
        if None in (a, b, c):
            return
        kind = r.random()
        if kind < 0.3:
            self.emit(f"{r.choice(FP_RM)} {self.dest(FDATA)}, {a}, {b}, {r.choice(ROUNDING)}")
        elif kind < 0.5:
            self.emit(f"{r.choice(FP_FMA)} {self.dest(FDATA)}, {a}, {b}, {c}, {r.choice(ROUNDING)}")
        elif kind < 0.6:
            self.emit(f"{r.choice(FP_PLAIN)} {self.dest(FDATA)}, {a}, {b}")
        elif kind < 0.65:
            self.emit(f"fsqrt.s {self.dest(FDATA)}, {a}, {r.choice(ROUNDING)}")
        elif kind < 0.72:
            self.emit(f"{r.choice(FP_CMP)} {self.dest(XDATA)}, {a}, {b}")
        elif kind < 0.78:
            op = r.choice(["fcvt.w.s", "fcvt.wu.s"])
            self.emit(f"{op} {self.dest(XDATA)}, {a}, {r.choice(ROUNDING)}")
        elif kind < 0.84:
            x = self.live(XDATA)
            if x:
                op = r.choice(["fcvt.s.w", "fcvt.s.wu"])
                self.emit(f"{op} {self.dest(FDATA)}, {x}, {r.choice(ROUNDING)}")
        elif kind < 0.88:
            self.emit(f"fclass.s {self.dest(XDATA)}, {a}")
        elif kind < 0.92:
            self.emit(f"fmv.x.w {self.dest(XDATA)}, {a}")
        elif kind < 0.96:
            sfu = r.choice(["frcp", "frsqrt", "flog2", "fexp2"])
            self.emit(f"{sfu} {self.dest(FDATA)}, {a}")
        else:
            x = self.live(XDATA)
            if x:
                self.emit(f"fmv.w.x {self.dest(FDATA)}, {x}")

    def csr_op(self):
        r = self.rng
        x = self.live(XDATA)
        kind = r.random()
        if kind < 0.4 and x:
            self.emit(f"csrrw {self.dest(XDATA)}, frm, {x}")
        elif kind < 0.6:
            self.emit(f"csrrsi {self.dest(XDATA)}, fflags, 0")
        elif kind < 0.75:
            self.emit(f"csrrci {self.dest(XDATA)}, fcsr, {r.randint(0, 31)}")
        elif kind < 0.9:
            self.emit(f"csrrwi {self.dest(XDATA)}, frm, {r.randint(0, 7)}")
        elif x:
            self.emit(f"csrrs {self.dest(XDATA)}, fcsr, {x}")

    def memory_op(self):
        r = self.rng
        base = r.choice([GSLOT, SSLOT])
        kind = r.random()
        if kind < 0.35:
            width, op = r.choice([(4, "lw"), (2, "lh"), (2, "lhu"), (1, "lb"), (1, "lbu")])
            offset = r.randrange(0, SLOT_BYTES, width)
            self.emit(f"{op} {self.dest(XDATA)}, {offset}({base})")
        elif kind < 0.65:
            x = self.live(XDATA)
            if x:
                width, op = r.choice([(4, "sw"), (2, "sh"), (1, "sb")])
                offset = r.randrange(0, SLOT_BYTES, width)
                self.emit(f"{op} {x}, {offset}({base})")
        elif kind < 0.75:
            offset = r.randrange(0, SLOT_BYTES, 4)
            self.emit(f"flw {self.dest(FDATA)}, {offset}({base})")
        elif kind < 0.85:
            f = self.live(FDATA)
            if f:
                self.emit(f"fsw {f}, {r.randrange(0, SLOT_BYTES, 4)}({base})")
        elif kind < 0.93:
            # commutative atomics on words that every warp updates
            x = self.live(XDATA)
            if x:
                word = r.randrange(ATOMIC_WORDS)
                self.emit(f"lw {ADDR}, 12({ARG})")
                self.emit(f"addi {ADDR}, {ADDR}, {4 * word}")
                self.emit(f"{r.choice(AMO_SHARED_OK)} {self.dest(XDATA)}, {x}, ({ADDR})")
        else:
            # swap and compare-and-swap only on the thread's own words
            x = self.live(XDATA)
            y = self.live(XDATA)
            if x and y:
                self.emit(f"addi {ADDR}, {base}, {r.randrange(0, SLOT_BYTES, 4)}")
                if r.random() < 0.5:
                    self.emit(f"amoswap.w {self.dest(XDATA)}, {x}, ({ADDR})")
                else:
                    self.emit(f"amocas {y}, {x}, {ADDR}")
                    self.written(y)

    def dead_hint(self):
        r = self.rng
        regs = r.sample(XDATA, 2) + [r.choice(FDATA)]
        self.emit(f"dead {regs[0]}, {regs[1]}, {regs[2]}, 4")
        self.dead.update(regs)
        for region in self.regions:
            region.difference_update(regs)

    def straight(self, count):
        for _ in range(count):
            pick = self.rng.random()
            if pick < 0.35:
                self.int_op()
            elif pick < 0.65:
                self.fp_op()
            elif pick < 0.88:
                self.memory_op()
            elif pick < 0.94:
                self.csr_op()
            elif not self.in_loop:
                # a hint in a loop body would precede the next iteration's reads
                self.dead_hint()

    # Control flow
    def lane_condition(self):
        r = self.rng
        a = r.choice([LANE] + [x for x in XDATA if self.readable(x)])
        b = r.choice([x for x in XDATA if self.readable(x)] + ["x0"])
        return r.choice(BRANCHES), a, b

    def if_else(self, level):
        end, other = self.new_label(), self.new_label()
        branch, a, b = self.lane_condition()
        self.emit(f"ssy {end}")
        self.emit(f"{branch} {a}, {b}, {other}")
        self.enter()
        self.body(level + 1, self.rng.randint(2, 6))
        self.emit(f"j {end}")
        self.leave()
        self.enter()
        self.label(other)
        self.body(level + 1, self.rng.randint(2, 6))
        self.leave()
        self.label(end)
        self.emit("sync")

    def loop(self, level):
        end, top = self.new_label(), self.new_label()
        counter, trips = "x12", "x13"
        self.emit(f"andi {trips}, {LANE}, {self.rng.choice([3, 7])}")
        self.emit(f"addi {trips}, {trips}, 1")
        self.emit(f"li {counter}, 0")
        self.written(counter)
        self.written(trips)
        self.emit(f"ssy {end}")
        self.label(top)
        self.enter()
        saved = list(XDATA)
        XDATA.remove(counter)
        XDATA.remove(trips)
        self.in_loop = True
        self.body(level + 1, self.rng.randint(2, 5))
        self.in_loop = False
        XDATA[:] = saved
        self.leave()
        self.emit(f"addi {counter}, {counter}, 1")
        self.emit(f"blt {counter}, {trips}, {top}")
        self.label(end)
        self.emit("sync")

    def predicated(self, level):
        end = self.new_label()
        x = self.live(XDATA) or LANE
        self.emit(f"ssy {end}")
        self.emit(f"andi {ADDR}, {x}, {self.rng.choice([1, 2, 5, 0])}")
        self.emit(f"pred {ADDR}")
        self.enter()
        self.body(level + 1, self.rng.randint(2, 5))
        self.leave()
        self.label(end)
        self.emit("sync")

    def indirect(self, level):
        join, first, second = self.new_label(), self.new_label(), self.new_label()
        self.emit(f"ssy {join}")
        self.emit(f"la x12, {first}")
        self.emit(f"la x13, {second}")
        self.emit(f"andi {ADDR}, {LANE}, {self.rng.choice([1, 4, 16])}")
        self.emit(f"sltu {ADDR}, x0, {ADDR}")
        self.emit(f"sub {ADDR}, x0, {ADDR}")
        self.emit(f"xor x13, x13, x12")
        self.emit(f"and x13, x13, {ADDR}")
        self.emit(f"xor x12, x12, x13")
        self.written("x12")
        self.written("x13")
        self.emit("jalr x0, 0(x12)")
        self.enter()
        self.label(first)
        self.straight(self.rng.randint(2, 5))
        self.emit(f"j {join}")
        self.leave()
        self.enter()
        self.label(second)
        self.straight(self.rng.randint(2, 5))
        self.emit(f"j {join}")
        self.leave()
        self.label(join)
        self.emit("sync")

    def exchange(self):
        # a word written by each warp is read by the next warp after a barrier
        x = self.live(XDATA)
        if not x:
            return
        offset = self.rng.randrange(0, SLOT_BYTES, 4)
        self.emit("bar")
        self.emit(f"sw {x}, {offset}({SSLOT})")
        self.emit("bar")
        self.emit(f"lw {self.dest(XDATA)}, {offset}({NEIGHBOUR})")
        self.emit("bar")

    def body(self, level, count):
        for _ in range(count):
            pick = self.rng.random()
            if level < 3 and pick < 0.12:
                self.if_else(level)
            elif level < 3 and pick < 0.18 and not self.in_loop:
                self.loop(level)
            elif level < 3 and pick < 0.22:
                self.predicated(level)
            elif level < 2 and pick < 0.25 and not self.in_loop:
                self.indirect(level)
            elif level == 0 and pick < 0.28:
                self.exchange()
            else:
                self.straight(self.rng.randint(1, 4))


def generate(seed, name, out_dir):
    rng = random.Random(seed)
    warps_per_cta = rng.choice([1, 2, 3, 4])
    # a partial warp only in one-warp CTAs, where the barrier exchange reads the warp's own slots
    threads = 32 * warps_per_cta - (rng.choice([0, 0, 0, 7]) if warps_per_cta == 1 else 0)
    ctas = rng.randint(2, 4)
    total_warps = ctas * warps_per_cta
    gen = Generator(rng, warps_per_cta)

    # Prologue: identities, the thread's slots and data registers
    gen.emit(f"getid {ARG}, ID_ARG")
    gen.emit(f"getid {LANE}, ID_LANE")
    gen.emit(f"getid {ADDR}, ID_TID_X")
    gen.emit(f"getid x5, ID_CTA_X")
    gen.emit(f"getid x6, ID_NTID_X")
    gen.emit("mul x5, x5, x6")
    gen.emit(f"add x5, x5, {ADDR}")
    gen.emit(f"slli {GSLOT}, x5, 6")
    gen.emit(f"lw x6, 4({ARG})")
    gen.emit(f"add {GSLOT}, {GSLOT}, x6")
    gen.emit(f"slli {SSLOT}, {ADDR}, 6")
    gen.emit(f"li x6, {32 * SLOT_BYTES}")
    gen.emit(f"add {NEIGHBOUR}, {SSLOT}, x6")
    gen.emit(f"li x6, {32 * SLOT_BYTES * warps_per_cta}")
    gen.emit(f"bltu {NEIGHBOUR}, x6, 1f")
    gen.emit(f"sub {NEIGHBOUR}, {NEIGHBOUR}, x6")
    gen.label("1")
    for word in range(SLOT_BYTES // 4):
        gen.emit(f"sw x5, {4 * word}({SSLOT})")
    gen.emit(f"lw x6, 0({ARG})")
    gen.emit(f"andi x7, x5, {INPUT_WORDS - 32}")
    gen.emit("slli x7, x7, 2")
    gen.emit("add x6, x6, x7")
    for i, reg in enumerate(XDATA[2:]):
        gen.emit(f"lw {reg}, {4 * i}(x6)")
    for i, reg in enumerate(FDATA):
        gen.emit(f"flw {reg}, {64 + 4 * i}(x6)")
    gen.emit("lw x5, 96(x6)")
    gen.emit("lw x6, 100(x6)")
    gen.emit("bar")

    gen.body(0, rng.randint(18, 28))

    # Some lanes leave early
    if rng.random() < 0.5:
        keep = gen.new_label()
        gen.emit(f"ssy {keep}")
        gen.emit(f"li {ADDR}, {rng.randint(1, 31)}")
        gen.emit(f"blt {LANE}, {ADDR}, {keep}")
        gen.emit("exit")
        gen.label(keep)
        gen.emit("sync")

    # Epilogue: every live register goes to the thread's output slot
    gen.emit(f"lw {ADDR}, 8({ARG})")
    gen.emit(f"sub x12, {GSLOT}, x0")
    gen.emit(f"lw x13, 4({ARG})")
    gen.dead.discard("x12")
    gen.dead.discard("x13")
    gen.emit("sub x12, x12, x13")
    gen.emit("add x12, x12, x12")
    gen.emit(f"add {ADDR}, {ADDR}, x12")
    for i, reg in enumerate(XDATA[:7]):
        if reg not in gen.dead:
            gen.emit(f"sw {reg}, {4 * i}({ADDR})")
    for i, reg in enumerate(FDATA):
        if reg not in gen.dead:
            gen.emit(f"fsw {reg}, {32 + 4 * i}({ADDR})")
    gen.emit("csrr x12, fcsr")
    gen.emit(f"sw x12, 64({ADDR})")
    for word in range(SLOT_BYTES // 4):
        gen.emit(f"lw x12, {4 * word}({SSLOT})")
        gen.emit(f"sw x12, {68 + 4 * word}({ADDR})" if 68 + 4 * word < OUT_BYTES else "nop")
    gen.emit("exit")

    program = ["/* Random program, seed %d */" % seed, '#include "simt.inc"',
               "  .section .text.start", "  .globl _start", "_start:"] + gen.lines
    with open(f"{out_dir}/{name}.S", "w") as f:
        f.write("\n".join(program) + "\n")

    # Case: input data, per-thread slots, output slots and atomic words
    threads_total = ctas * warps_per_cta * 32
    smem = 32 * SLOT_BYTES * warps_per_cta
    cfg = [f"# Random program, seed {seed}",
           f"name {name}",
           f"seed {seed}",
           f"fill input 0x10100000 {INPUT_WORDS} int -100000 100000",
           f"fill finput 0x10100400 {INPUT_WORDS} float -64 64",
           f"fill slots 0x10200000 {threads_total * SLOT_BYTES // 4} int -5000 5000",
           f"fill out 0x10300000 {threads_total * OUT_BYTES // 4} zero",
           f"fill atomic 0x10180000 {ATOMIC_WORDS} int -100 100",
           "args 0x10080000 input slots out atomic",
           f"launch grid {ctas} 1 1 cta {threads} 1 1 regs 16 8 smem {smem} arg 0x10080000",
           "check none"]
    with open(f"{out_dir}/{name}.cfg", "w") as f:
        f.write("\n".join(cfg) + "\n")
    return total_warps


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--name", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    generate(args.seed, args.name, args.out)


if __name__ == "__main__":
    main()
