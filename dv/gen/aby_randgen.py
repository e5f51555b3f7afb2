#!/usr/bin/env python3
"""Random kernels for Aboyne-SM from a seed: a .S program and its case file."""
import argparse
import random

# Register roles
ARG, GSLOT, SSLOT, ADDR, LANE, NEIGHBOUR = "x1", "x2", "x3", "x4", "x14", "x15"
XDATA = [f"x{i}" for i in range(5, 14)]
FDATA = [f"f{i}" for i in range(8)]
LOOP_COUNTER, LOOP_TRIPS = "x12", "x13"

SLOT_BYTES = 64
OUT_BYTES = 192
INPUT_WORDS = 256
ATOMIC_WORDS = 16
SHARED_ATOMIC_OUT = 132

INPUT_BASE = 0x10100000
FINPUT_BASE = 0x10100400
ATOMIC_BASE = 0x10180000
SLOTS_BASE = 0x10200000
OUT_BASE = 0x10300000
ARGS_BASE = 0x10080000

INT_R = ["add", "sub", "sll", "slt", "sltu", "xor", "srl", "sra", "or", "and",
         "mul", "mulh", "mulhsu", "mulhu", "div", "divu", "rem", "remu"]
INT_I = ["addi", "slti", "sltiu", "xori", "ori", "andi"]
SHIFT_I = ["slli", "srli", "srai"]
FP_RM = ["fadd.s", "fsub.s", "fmul.s", "fdiv.s"]
FP_FMA = ["fmadd.s", "fmsub.s", "fnmsub.s", "fnmadd.s"]
FP_PLAIN = ["fmin.s", "fmax.s", "fsgnj.s", "fsgnjn.s", "fsgnjx.s"]
FP_CMP = ["feq.s", "flt.s", "fle.s"]
ROUNDING = ["rne", "rtz", "rdn", "rup", "rmm", "dyn"]
AMO_COMMUTATIVE = ["amoadd.w", "amoxor.w", "amoand.w", "amoor.w", "amomin.w", "amomax.w",
                   "amominu.w", "amomaxu.w"]
BRANCHES = ["beq", "bne", "blt", "bge", "bltu", "bgeu"]
SFU = ["frcp", "frsqrt", "flog2", "fexp2"]

# Statement kinds and their default weights. A weight of 0 switches the kind off.
STATEMENTS = {
    "int": 30,
    "fp": 25,
    "memory": 20,
    "fcsr": 6,
    "dead": 5,
    "divergence": 10,
    "loop": 5,
    "pred": 4,
    "indirect": 3,
    "barrier": 3,
    "shared_atomic": 4,
    "global_atomic": 4,
}
# Per-program features, as the percentage of seeds that carry one
PROGRAM_FEATURES = {
    "fault": 40,
    "bus_error": 12,
    "early_exit": 50,
    "debug_halt": 25,
    "partial": 0,
}
FAULT_KINDS = ["misaligned", "global_window", "shared_window", "illegal"]
ILLEGAL_FORMS = [
    "ecall",
    "csrr {x}, mcycle",
    "add {x}, x20, x0",
    ".insn r 0x53, 5, 0, f1, f2, f3",
    ".insn i 0x0b, 7, x0, x0, 0",
]


# Two stack entries per nesting level, so eight levels fill the 16-entry stack
MAX_DEPTH = 8
# Shared slots of a CTA must fit the small build's 16 KB
MAX_WARPS = 7
# SSY and branch offsets reach 4 KB, and the assembler turns a longer SSY into a jump over an
# inverted one, which decodes as an illegal SYNC. A region stops nesting at this many lines.
REGION_LINES = 500


class Generator:
    def __init__(self, rng, weights, warps_per_cta, single_thread, depth=3, trips=8):
        self.rng = rng
        self.weights = weights
        self.warps_per_cta = warps_per_cta
        self.single = single_thread
        self.depth = depth
        self.trip_masks = [trips // 2 - 1, trips - 1]
        self.lines = []
        self.label_count = 0
        self.in_loop = False
        self.xdata = list(XDATA)
        # registers that are dead in at least one of the lanes active here
        self.dead = set()
        self.regions = []

    def emit(self, text):
        self.lines.append("  " + text)

    def label(self, name):
        self.lines.append(f"{name}:")

    def new_label(self):
        self.label_count += 1
        return f"L{self.label_count}"

    # Liveness. A write revives the register in the lanes active at it, and a region
    # of divergent lanes merges back as the union of what each lane group left dead.
    def live(self, pool):
        choices = [r for r in pool if r not in self.dead]
        return self.rng.choice(choices) if choices else None

    def written(self, reg):
        self.dead.discard(reg)

    def dest(self, pool):
        reg = self.rng.choice(pool)
        self.written(reg)
        return reg

    def sides(self, level, bodies):
        start = set(self.dead)
        ends = []
        for body in bodies:
            self.dead = set(start)
            body()
            ends.append(self.dead)
        self.dead = set().union(*ends)

    # Straight-line work
    def int_op(self):
        r = self.rng
        a, b = self.live(self.xdata), self.live(self.xdata + [LANE])
        if a is None or b is None:
            return
        kind = r.random()
        if kind < 0.5:
            self.emit(f"{r.choice(INT_R)} {self.dest(self.xdata)}, {a}, {b}")
        elif kind < 0.8:
            self.emit(f"{r.choice(INT_I)} {self.dest(self.xdata)}, {a}, {r.randint(-2048, 2047)}")
        elif kind < 0.9:
            self.emit(f"{r.choice(SHIFT_I)} {self.dest(self.xdata)}, {a}, {r.randint(0, 31)}")
        else:
            self.emit(f"lui {self.dest(self.xdata)}, {r.randint(0, 0xFFFFF)}")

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
            self.emit(f"{r.choice(FP_CMP)} {self.dest(self.xdata)}, {a}, {b}")
        elif kind < 0.78:
            op = r.choice(["fcvt.w.s", "fcvt.wu.s"])
            self.emit(f"{op} {self.dest(self.xdata)}, {a}, {r.choice(ROUNDING)}")
        elif kind < 0.84:
            x = self.live(self.xdata)
            if x:
                op = r.choice(["fcvt.s.w", "fcvt.s.wu"])
                self.emit(f"{op} {self.dest(FDATA)}, {x}, {r.choice(ROUNDING)}")
        elif kind < 0.88:
            self.emit(f"fclass.s {self.dest(self.xdata)}, {a}")
        elif kind < 0.92:
            self.emit(f"fmv.x.w {self.dest(self.xdata)}, {a}")
        elif kind < 0.96 and not self.single:
            self.emit(f"{r.choice(SFU)} {self.dest(FDATA)}, {a}")
        else:
            x = self.live(self.xdata)
            if x:
                self.emit(f"fmv.w.x {self.dest(FDATA)}, {x}")

    def fcsr_op(self):
        r = self.rng
        x = self.live(self.xdata)
        kind = r.random()
        # frm is WARL here and stores 0 for 5 to 7, which a RISC-V hart does not, so the
        # single-thread programs that qemu also runs write legal modes only
        top_mode = 4 if self.single else 7
        if kind < 0.2 and x:
            if self.single:
                self.emit(f"andi {ADDR}, {x}, 3")
                x = ADDR
            self.emit(f"csrrw {self.dest(self.xdata)}, frm, {x}")
        elif kind < 0.35:
            self.emit(f"csrrwi {self.dest(self.xdata)}, frm, {r.randint(0, top_mode)}")
        elif kind < 0.5:
            self.emit(f"csrrsi {self.dest(self.xdata)}, fflags, 0")
        elif kind < 0.6:
            self.emit(f"csrrwi {self.dest(self.xdata)}, fflags, {r.randint(0, 31)}")
        elif kind < 0.7 and x:
            self.emit(f"csrrw {self.dest(self.xdata)}, fflags, {x}")
        elif kind < 0.8:
            self.emit(f"csrrci {self.dest(self.xdata)}, fcsr, {r.randint(0, 31)}")
        elif kind < 0.9:
            self.emit(f"csrrsi x0, fflags, {r.randint(0, 31)}")
        elif x:
            if self.single:
                self.emit(f"andi {ADDR}, {x}, 31")
                x = ADDR
            self.emit(f"csrrs {self.dest(self.xdata)}, fcsr, {x}")

    def memory_op(self):
        r = self.rng
        base = GSLOT if self.single else r.choice([GSLOT, SSLOT])
        kind = r.random()
        if kind < 0.35:
            width, op = r.choice([(4, "lw"), (2, "lh"), (2, "lhu"), (1, "lb"), (1, "lbu")])
            offset = r.randrange(0, SLOT_BYTES, width)
            self.emit(f"{op} {self.dest(self.xdata)}, {offset}({base})")
        elif kind < 0.65:
            x = self.live(self.xdata)
            if x:
                width, op = r.choice([(4, "sw"), (2, "sh"), (1, "sb")])
                offset = r.randrange(0, SLOT_BYTES, width)
                self.emit(f"{op} {x}, {offset}({base})")
        elif kind < 0.77:
            offset = r.randrange(0, SLOT_BYTES, 4)
            self.emit(f"flw {self.dest(FDATA)}, {offset}({base})")
        elif kind < 0.89:
            f = self.live(FDATA)
            if f:
                self.emit(f"fsw {f}, {r.randrange(0, SLOT_BYTES, 4)}({base})")
        else:
            # swap and compare-and-swap only on the thread's own words
            x, y = self.live(self.xdata), self.live(self.xdata)
            if x and y:
                self.emit(f"addi {ADDR}, {base}, {r.randrange(0, SLOT_BYTES, 4)}")
                if r.random() < 0.5 or self.single:
                    self.emit(f"amoswap.w {self.dest(self.xdata)}, {x}, ({ADDR})")
                else:
                    self.emit(f"amocas {y}, {x}, {ADDR}")
                    self.written(y)

    def add_constant(self, reg, value):
        while value:
            step = max(-2048, min(2047, value))
            self.emit(f"addi {reg}, {reg}, {step}")
            value -= step

    def atomic_address(self, base_reg, base_offset):
        # one word for the whole warp, or words spread over the lanes
        r = self.rng
        if self.single or r.random() < 0.4:
            self.emit(f"mv {ADDR}, {base_reg}")
            self.add_constant(ADDR, base_offset + 4 * r.randrange(ATOMIC_WORDS))
        else:
            self.emit(f"andi {ADDR}, {LANE}, {r.choice([1, 3, 7, 15])}")
            self.emit(f"slli {ADDR}, {ADDR}, 2")
            self.emit(f"add {ADDR}, {ADDR}, {base_reg}")
            self.add_constant(ADDR, base_offset)

    def global_atomic(self):
        x = self.live(self.xdata)
        if not x:
            return
        self.emit(f"lw {ADDR}, 12({ARG})")
        self.atomic_address(ADDR, 0)
        self.emit(f"{self.rng.choice(AMO_COMMUTATIVE)} {self.dest(self.xdata)}, {x}, ({ADDR})")

    def shared_atomic(self):
        # swaps leave a value that depends on the order of warps, so only one-warp CTAs use them
        x = self.live(self.xdata)
        if not x or self.single:
            return
        ops = AMO_COMMUTATIVE + (["amoswap.w"] if self.warps_per_cta == 1 else [])
        self.atomic_address("x0", self.shared_atomic_base())
        self.emit(f"{self.rng.choice(ops)} {self.dest(self.xdata)}, {x}, ({ADDR})")

    def shared_atomic_base(self):
        return 32 * SLOT_BYTES * self.warps_per_cta

    def dead_hint(self):
        if self.single:
            return
        r = self.rng
        regs = r.sample(self.xdata, 2) + [r.choice(FDATA)]
        self.emit(f"dead {regs[0]}, {regs[1]}, {regs[2]}, 4")
        self.dead.update(regs)

    # Control flow
    def lane_condition(self):
        r = self.rng
        live = [x for x in self.xdata if x not in self.dead]
        a = r.choice(live + ([] if self.single else [LANE]) or ["x0"])
        b = r.choice(live + ["x0"])
        return r.choice(BRANCHES), a, b

    def region(self, construct, level):
        self.regions.append(len(self.lines))
        construct(level)
        self.regions.pop()

    def room(self):
        return not self.regions or len(self.lines) - self.regions[0] < REGION_LINES

    def if_else(self, level):
        end, other = self.new_label(), self.new_label()
        branch, a, b = self.lane_condition()
        if not self.single:
            self.emit(f"ssy {end}")
        self.emit(f"{branch} {a}, {b}, {other}")

        def taken_side():
            self.body(level + 1, self.rng.randint(2, 6))
            self.emit(f"j {end}")

        def other_side():
            self.label(other)
            self.body(level + 1, self.rng.randint(2, 6))

        self.sides(level, [taken_side, other_side])
        self.label(end)
        if not self.single:
            self.emit("sync")

    def loop(self, level):
        end, top = self.new_label(), self.new_label()
        source = self.live(self.xdata) if self.rng.random() < 0.4 else None
        source = source or (LANE if not self.single else "x0")
        self.emit(f"andi {LOOP_TRIPS}, {source}, {self.rng.choice(self.trip_masks)}")
        self.emit(f"addi {LOOP_TRIPS}, {LOOP_TRIPS}, 1")
        self.emit(f"li {LOOP_COUNTER}, 0")
        self.written(LOOP_COUNTER)
        self.written(LOOP_TRIPS)
        if not self.single:
            self.emit(f"ssy {end}")
        self.label(top)

        # every lane runs the body at least once and no DEAD sits in it, so the liveness
        # after one pass holds for every later pass
        saved = self.xdata
        self.xdata = [x for x in saved if x not in (LOOP_COUNTER, LOOP_TRIPS)]
        self.in_loop = True
        self.body(level + 1, self.rng.randint(2, 5))
        self.in_loop = False
        self.xdata = saved

        self.emit(f"addi {LOOP_COUNTER}, {LOOP_COUNTER}, 1")
        self.emit(f"blt {LOOP_COUNTER}, {LOOP_TRIPS}, {top}")
        self.label(end)
        if not self.single:
            self.emit("sync")

    def predicated(self, level):
        end = self.new_label()
        x = self.live(self.xdata) or LANE
        self.emit(f"ssy {end}")
        self.emit(f"andi {ADDR}, {x}, {self.rng.choice([1, 2, 5, 0])}")
        self.emit(f"pred {ADDR}")

        # the lanes switched off keep the liveness they had
        self.sides(level, [lambda: self.body(level + 1, self.rng.randint(2, 5)), lambda: None])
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
        self.emit("xor x13, x13, x12")
        self.emit(f"and x13, x13, {ADDR}")
        self.emit("xor x12, x12, x13")
        self.written("x12")
        self.written("x13")
        self.emit("jalr x0, 0(x12)")

        def side(name):
            def run():
                self.label(name)
                self.straight(self.rng.randint(2, 5))
                self.emit(f"j {join}")
            return run

        self.sides(level, [side(first), side(second)])
        self.label(join)
        self.emit("sync")

    def exchange(self):
        # a word written by each warp is read by the next warp after a barrier
        x = self.live(self.xdata)
        if not x:
            return
        offset = self.rng.randrange(0, SLOT_BYTES, 4)
        self.emit("bar")
        self.emit(f"sw {x}, {offset}({SSLOT})")
        self.emit("bar")
        self.emit(f"lw {self.dest(self.xdata)}, {offset}({NEIGHBOUR})")
        self.emit("bar")

    def straight(self, count):
        kinds = {"int": self.int_op, "fp": self.fp_op, "memory": self.memory_op,
                 "fcsr": self.fcsr_op}
        if not self.in_loop:
            # a hint in a loop body would precede the next pass's reads
            kinds["dead"] = self.dead_hint
        for _ in range(count):
            self.pick(kinds)()

    def pick(self, kinds):
        names = [k for k in kinds if self.weights.get(k, 0) > 0]
        if not names:
            return lambda: None
        return kinds[self.rng.choices(names, [self.weights[k] for k in names])[0]]

    def body(self, level, count):
        for _ in range(count):
            kinds = {"int": lambda: self.straight(self.rng.randint(1, 4)),
                     "fp": lambda: self.straight(self.rng.randint(1, 4)),
                     "memory": lambda: self.straight(self.rng.randint(1, 4)),
                     "fcsr": self.fcsr_op,
                     "global_atomic": self.global_atomic}
            if not self.in_loop:
                kinds["dead"] = self.dead_hint
            if not self.single:
                kinds["shared_atomic"] = self.shared_atomic
            nest = level < self.depth and self.room()
            if nest:
                kinds["divergence"] = lambda: self.region(self.if_else, level)
                if not self.single:
                    kinds["pred"] = lambda: self.region(self.predicated, level)
            if nest and not self.in_loop:
                kinds["loop"] = lambda: self.region(self.loop, level)
            if level < 2 and not self.in_loop and not self.single:
                kinds["indirect"] = lambda: self.region(self.indirect, level)
            if level == 0 and not self.single:
                kinds["barrier"] = self.exchange
            self.pick(kinds)()


def parse_weights(items):
    weights = dict(STATEMENTS)
    weights.update(PROGRAM_FEATURES)
    for item in items:
        name, _, value = item.partition("=")
        if name not in weights:
            raise SystemExit(f"unknown feature {name}, known: {', '.join(weights)}")
        weights[name] = int(value) if value else 0
    return weights


def inject_fault(gen, rng, threads, ctas):
    """One lane of one CTA faults at the label fault_site. Returns the case's fault line."""
    kind = rng.choice(FAULT_KINDS)
    cta = rng.randrange(ctas)
    tmp = rng.choice(gen.xdata)
    if kind == "illegal":
        skip = gen.new_label()
        gen.emit(f"getid {ADDR}, ID_CTA_X")
        gen.emit(f"addi {ADDR}, {ADDR}, {-cta}")
        gen.emit(f"bnez {ADDR}, {skip}")
        gen.label("fault_site")
        gen.emit(rng.choice(ILLEGAL_FORMS).format(x=tmp))
        gen.label(skip)
        return "fault illegal 0 fault_site"
    lane = rng.randrange(min(threads, 32))
    gen.written(tmp)
    gen.emit(f"getid {ADDR}, ID_CTA_X")
    gen.emit(f"addi {ADDR}, {ADDR}, {-cta}")
    gen.emit(f"addi {tmp}, {LANE}, {-lane}")
    gen.emit(f"or {ADDR}, {ADDR}, {tmp}")
    gen.emit(f"seqz {ADDR}, {ADDR}")
    if kind == "misaligned":
        gen.emit(f"slli {ADDR}, {ADDR}, {rng.choice([0, 1])}")
        gen.emit(f"add {ADDR}, {ADDR}, {GSLOT}")
        cause = "misaligned"
    elif kind == "global_window":
        gen.emit(f"slli {ADDR}, {ADDR}, 22")
        gen.emit(f"add {ADDR}, {ADDR}, {GSLOT}")
        cause = "window"
    else:
        gen.emit(f"slli {ADDR}, {ADDR}, 15")
        gen.emit(f"add {ADDR}, {ADDR}, {SSLOT}")
        cause = "window"
    gen.label("fault_site")
    access = rng.choice([f"lw {tmp}, 0({ADDR})", f"sw {tmp}, 0({ADDR})", f"flw f0, 0({ADDR})",
                         f"amoadd.w {tmp}, {tmp}, ({ADDR})"])
    gen.emit(access)
    if access.startswith("flw"):
        gen.written("f0")
    return f"fault {cause} {lane} fault_site"


def generate(seed, name, out_dir, weights, options):
    rng = random.Random(seed)
    warps_per_cta = rng.choice(list(range(options.warps[0], options.warps[1] + 1)))
    # A partial last warp of a larger CTA makes the barrier exchange read slots that no thread
    # wrote, which the model takes from the SM as undefined loads
    threads = 32 * warps_per_cta - (rng.choice([0, 0, 0, 7]) if warps_per_cta == 1 else 0)
    if warps_per_cta > 1 and weights["partial"] and rng.randrange(100) < weights["partial"]:
        threads -= rng.randint(1, 31)
    ctas = rng.randint(options.ctas[0], options.ctas[1])
    gen = Generator(rng, weights, warps_per_cta, single_thread=False, depth=options.depth,
                    trips=options.trips)
    shared_atomics = gen.shared_atomic_base()

    # Prologue: identities, the thread's slots and data registers
    gen.emit(f"getid {ARG}, ID_ARG")
    gen.emit(f"getid {LANE}, ID_LANE")
    gen.emit(f"getid {ADDR}, ID_TID_X")
    gen.emit("getid x5, ID_CTA_X")
    gen.emit("getid x6, ID_NTID_X")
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
    gen.emit(f"andi {ADDR}, {LANE}, 15")
    gen.emit(f"slli {ADDR}, {ADDR}, 2")
    gen.emit(f"li x6, {shared_atomics}")
    gen.emit(f"add {ADDR}, {ADDR}, x6")
    gen.emit(f"sw x0, 0({ADDR})")
    gen.emit(f"lw x6, 0({ARG})")
    gen.emit(f"andi x7, x5, {INPUT_WORDS - 32}")
    gen.emit("slli x7, x7, 2")
    gen.emit("add x6, x6, x7")
    for i, reg in enumerate(XDATA[2:]):
        gen.emit(f"lw {reg}, {4 * i}(x6)")
    for i, reg in enumerate(FDATA):
        gen.emit(f"flw {reg}, {FINPUT_BASE - INPUT_BASE + 4 * i}(x6)")
    gen.emit("lw x5, 96(x6)")
    gen.emit("lw x6, 100(x6)")
    gen.emit("bar")

    # Body, with at most one injected fault or bus error
    statements = rng.randint(18, 28)
    fault_line = None
    sim_line = None
    roll = rng.randrange(100)
    if roll < weights["fault"]:
        fault_at = rng.randrange(statements)
    else:
        fault_at = None
        if rng.randrange(100) < weights["bus_error"]:
            if rng.random() < 0.6:
                sim_line = f"sim +l2_rd_err={rng.randint(2, 6)}"
            else:
                sim_line = f"sim +l2_wr_err={rng.randint(1, 4)}"
            if rng.random() < 0.3:
                sim_line += " +l2_decerr"
            fault_line = "fault bus"
    for index in range(statements):
        if index == fault_at:
            fault_line = inject_fault(gen, rng, threads, ctas)
        gen.body(0, 1)

    # Some lanes leave early
    if rng.randrange(100) < weights["early_exit"]:
        keep = gen.new_label()
        gen.emit(f"ssy {keep}")
        gen.emit(f"li {ADDR}, {rng.randint(1, 31)}")
        gen.emit(f"blt {LANE}, {ADDR}, {keep}")
        gen.emit("exit")
        gen.label(keep)
        gen.emit("sync")

    # Epilogue: every live register, the fcsr and the slots go to the thread's output slot
    gen.emit(f"lw {ADDR}, 8({ARG})")
    gen.emit(f"sub x12, {GSLOT}, x0")
    gen.emit(f"lw x13, 4({ARG})")
    gen.written("x12")
    gen.written("x13")
    gen.emit("sub x12, x12, x13")
    gen.emit("slli x13, x12, 1")
    gen.emit("add x12, x12, x13")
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
        gen.emit(f"sw x12, {68 + 4 * word}({ADDR})")
    gen.emit("bar")
    gen.emit(f"andi x12, {LANE}, 15")
    gen.emit("slli x12, x12, 2")
    gen.emit(f"li x13, {shared_atomics}")
    gen.emit("add x12, x12, x13")
    gen.emit("lw x12, 0(x12)")
    gen.emit(f"sw x12, {SHARED_ATOMIC_OUT}({ADDR})")
    gen.emit("exit")

    program = [f"/* Random program, seed {seed} */", '#include "simt.inc"',
               "  .section .text.start", "  .globl _start", "_start:"] + gen.lines
    with open(f"{out_dir}/{name}.S", "w") as f:
        f.write("\n".join(program) + "\n")

    # Case: input data, per-thread slots, output slots and atomic words
    threads_total = ctas * warps_per_cta * 32
    smem = 32 * SLOT_BYTES * warps_per_cta + 4 * ATOMIC_WORDS
    cfg = [f"# Random program, seed {seed}",
           f"name {name}",
           f"seed {seed}",
           f"fill input {INPUT_BASE:#x} {INPUT_WORDS} int -100000 100000",
           f"fill finput {FINPUT_BASE:#x} {INPUT_WORDS} float -64 64",
           f"fill slots {SLOTS_BASE:#x} {threads_total * SLOT_BYTES // 4} int -5000 5000",
           f"fill out {OUT_BASE:#x} {threads_total * OUT_BYTES // 4} zero",
           f"fill atomic {ATOMIC_BASE:#x} {ATOMIC_WORDS} int -100 100",
           f"args {ARGS_BASE:#x} input slots out atomic"]
    if fault_line:
        cfg.append(fault_line)
    if sim_line:
        # the failing burst's data and the killed CTA's later stores are not predictable
        cfg += [sim_line, "memory_check off"]
    if rng.randrange(100) < weights["debug_halt"]:
        halts = f"sim +halts={rng.randint(1, 3)} +halt_at={rng.randint(100, 3000)}"
        halts += f" +halt_every={rng.randint(200, 2000)}"
        if fault_at is not None and rng.random() < 0.5:
            halts += " +halt_on_kill"
        cfg.append(halts)
    # The L1 applies one global atomic at a time and the output stores touch a line per lane,
    # so a program can need several hundred thousand cycles while still making progress
    cfg += ["max_cycles 1000000",
            f"launch grid {ctas} 1 1 cta {threads} 1 1 regs 16 8 smem {smem} arg {ARGS_BASE:#x}",
            "check none"]
    with open(f"{out_dir}/{name}.cfg", "w") as f:
        f.write("\n".join(cfg) + "\n")


def generate_single(seed, name, out_dir, weights):
    """A one-thread program without the SIMT extension, for the model and qemu-riscv32."""
    rng = random.Random(seed)
    gen = Generator(rng, weights, 1, single_thread=True)

    gen.emit("begin_trace")
    gen.emit(f"la {ARG}, arguments")
    gen.emit(f"lw {GSLOT}, 4({ARG})")
    gen.emit(f"lw x6, 0({ARG})")
    for i, reg in enumerate(XDATA[2:]):
        gen.emit(f"lw {reg}, {4 * i}(x6)")
    for i, reg in enumerate(FDATA):
        gen.emit(f"flw {reg}, {4 * (32 + i)}(x6)")
    gen.emit("lw x5, 96(x6)")
    gen.emit("lw x6, 100(x6)")

    gen.body(0, rng.randint(30, 45))

    for i, reg in enumerate(XDATA[:7]):
        if reg not in gen.dead:
            gen.emit(f"sw {reg}, {4 * i}({GSLOT})")
    gen.emit("end_trace")

    data = ["  .data", "  .balign 128", "arguments:", "  .word input, slots, 0, atomic",
            "  .balign 128", "input:"]
    data += [f"  .word {rng.randint(-100000, 100000)}" for _ in range(32)]
    data += [f"  .float {rng.uniform(-64, 64):.6f}" for _ in range(8)]
    data += ["  .balign 128", "slots:"]
    data += [f"  .word {rng.randint(-5000, 5000)}" for _ in range(SLOT_BYTES // 4)]
    data += ["  .balign 128", "atomic:"]
    data += [f"  .word {rng.randint(-100, 100)}" for _ in range(ATOMIC_WORDS)]

    program = [f"/* Single-thread random program, seed {seed} */", '#include "single.inc"',
               "  .section .text.start", "  .globl _start", "_start:"] + gen.lines + data
    with open(f"{out_dir}/{name}.S", "w") as f:
        f.write("\n".join(program) + "\n")


def span(text):
    low, _, high = text.partition("-")
    return int(low), int(high or low)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--name", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--single-thread", action="store_true",
                        help="one thread, no SIMT instructions, ends in an exit system call")
    parser.add_argument("--weight", action="append", default=[], metavar="FEATURE=N",
                        help="weight of a statement kind, or percentage of a program feature; "
                             "0 or an empty value switches it off")
    parser.add_argument("--warps", type=span, default=(1, 4), metavar="LOW-HIGH",
                        help=f"warps per CTA, at most {MAX_WARPS}")
    parser.add_argument("--ctas", type=span, default=(2, 4), metavar="LOW-HIGH",
                        help="CTAs in the grid")
    parser.add_argument("--depth", type=int, default=3,
                        help=f"nesting depth of divergence, loops and PRED, at most {MAX_DEPTH}")
    parser.add_argument("--trips", type=int, default=8, choices=[8, 16, 32, 64],
                        help="largest trip count of a loop in one lane")
    args = parser.parse_args()
    if not 1 <= args.warps[0] <= args.warps[1] <= MAX_WARPS:
        parser.error(f"--warps must lie in 1-{MAX_WARPS}")
    if not 1 <= args.ctas[0] <= args.ctas[1]:
        parser.error("--ctas must be a range of at least one CTA")
    if not 1 <= args.depth <= MAX_DEPTH:
        parser.error(f"--depth must lie in 1-{MAX_DEPTH}")
    weights = parse_weights(args.weight)
    if args.single_thread:
        generate_single(args.seed, args.name, args.out, weights)
    else:
        generate(args.seed, args.name, args.out, weights, args)


if __name__ == "__main__":
    main()
