#!/usr/bin/env python3
"""Runs the measurement cases and prints the table of targets 1 to 3."""
import argparse
import concurrent.futures
import pathlib
import re
import subprocess
import sys
import time

CASE_DIR = pathlib.Path("dv/tests/cases/measure")
KNOWN = pathlib.Path("dv/tests/known_failures.txt")
RV_CC = ["riscv64-unknown-elf-gcc", "-march=rv32imaf_zicsr", "-mabi=ilp32f", "-nostdlib",
         "-Idv/tests/cases", "-T", "dv/tests/cases/kernel.ld"]
L2_OPTS = ["+l2_fixed=200", "+l2_stall=0"]

READ_FALL = 35.0
WRITE_FALL = 45.0
CYCLE_SLACK = 5.0
FMA_ISSUE = 85.0

# Target 3 cases with the register count of a 4 x 4 tile, so fewer resident warps than the build
# holds. They run only at the default active limit and stay out of targets 1 and 2.
TARGET3_ONLY = {"msgemm4x4", "msgemm4x4_small"}

MEASURE_LINE = re.compile(
    r"^measure: (\S+) (\S+) limit (\d+) bypass (\d+) mrf_reads (\d+) mrf_writes (\d+) "
    r"cycles (\d+) issue_used (\d+) issue_idle (\d+) fma (\d+)$")


PROBE_LINE = re.compile(
    r"^probe: (issue slot \d+|fp slot|control|barrier|mrf writes|mrf reads|collectors|offers)\s*(.*)$")

# Idle reasons of an issue slot, as the probe names them, grouped for the tables
BUSY = ("fp_busy", "lsu_busy", "div_busy", "collect")
SLOT_COLUMNS = (("control", ("control",)), ("check", ("check",)), ("empty", ("empty",)),
                ("short", ("short",)), ("long", ("long",)), ("barrier", ("barrier",)),
                ("busy", BUSY), ("promote", ("promotion",)),
                ("other", ("not_picked", "other_class", "no_warp")))
FP_COLUMNS = (("no FP ready", ("not_picked", "short", "long", "control", "check", "other_class",
                               "promotion", "barrier", "no_warp", "other_issued")),
              ("operands", ("collect",)), ("FP busy", ("fp_busy",)),
              ("LSU busy", ("lsu_busy",)), ("div busy", ("div_busy",)), ("fetch", ("empty",)))
FP_DETAIL = (("short", ("short",)), ("long", ("long",)), ("control", ("control", "check")),
             ("other class", ("other_class", "other_issued")), ("not picked", ("not_picked",)),
             ("pending", ("promotion", "barrier", "no_warp")))
WRITE_CAUSES = ("load", "launch", "evict", "flush", "partial", "accum", "uncached", "spill")
READ_CLASSES = ("never_cached", "evicted", "flushed", "partial", "unknown")


def parse_probes(text):
    """name=value pairs of every probe line, keyed by the line's kind"""
    probes = {}
    for line in text.splitlines():
        match = PROBE_LINE.match(line)
        if match:
            pairs = dict(word.split("=", 1) for word in match.group(2).split() if "=" in word)
            probes[match.group(1)] = {k: float(v) for k, v in pairs.items()}
    return probes


def build_parameter(build, name):
    text = pathlib.Path(f"rtl/cfg/{build}/aby_cfg_pkg.sv").read_text()
    return int(re.search(rf"\b{name}\s*=\s*(\d+)", text).group(1))


def case_builds(cfg):
    for line in cfg.read_text().splitlines():
        words = line.split()
        if words and words[0] == "builds":
            return words[1:]
    return None


def known_failures():
    known = {}
    if KNOWN.exists():
        for line in KNOWN.read_text().splitlines():
            words = line.split(None, 2)
            if len(words) >= 2 and words[0].startswith("measure/"):
                known[(words[0][len("measure/"):], words[1])] = words[2] if len(words) > 2 else ""
    return known


def initial_seed(seed, build, name):
    """The seed dv/tests/rand_seed gives, as every other run takes it"""
    script = pathlib.Path(__file__).resolve().parents[1] / "dv" / "tests" / "rand_seed"
    return int(subprocess.run([str(script), str(seed), build, name], capture_output=True, text=True,
                              check=True).stdout)


def run(top, case, variant, plusargs, seed, rand_seed, timeout, rerun):
    log = top.parent / "measure" / f"{case}.{variant}.log"
    if not rand_seed:
        rand_seed = initial_seed(seed, top.parent.name, f"{case}.{variant}")
    command = ["./obj/Vtb_aby_sm", f"+case=../measure/{case}.cfg", f"+elf=../measure/{case}.elf",
               f"+name={case}", f"+seed={seed}", "+verilator+rand+reset+2",
               f"+verilator+seed+{rand_seed}"] + L2_OPTS + plusargs
    start = time.time()
    status = 0
    if not rerun and not log.exists():
        return case, variant, False, None, log, 0, {}, rand_seed
    if rerun:
        with open(log, "w") as out:
            out.write(f"random initial state, seed {rand_seed}\n")
            out.flush()
            try:
                status = subprocess.run(command, cwd=top, stdout=out, stderr=subprocess.STDOUT,
                                        timeout=timeout).returncode
            except subprocess.TimeoutExpired:
                out.write(f"FAIL: wall-clock limit of {timeout} s reached\n")
                status = -1
    text = log.read_text()
    figures = None
    for line in text.splitlines():
        match = MEASURE_LINE.match(line)
        if match:
            figures = [int(v) for v in match.groups()[2:]]
    passed = status == 0 and any(line.startswith("PASS") for line in text.splitlines())
    return case, variant, passed, figures, log, int(time.time() - start), parse_probes(text), rand_seed


def fall(bypassed, cached):
    return 100.0 * (bypassed - cached) / bypassed if bypassed else None


def share(values, names, total):
    return 100.0 * sum(values.get(n, 0.0) for n in names) / total if total else 0.0


def print_probe_tables(builds, cases, results, probes):
    """Tables of the testbench probes: FP slot, issue slots, MRF traffic, control latency"""
    errors = []
    rows = [(case, build, variant) for build in builds for case in cases
            for variant in ("base", "all", "bypass") if (case, build, variant) in probes]
    missing = [key for key in rows if not probes[key]]
    for case, build, variant in missing:
        errors.append(f"FAIL measure {case} {variant} ({build}): no probe lines in the log")

    print()
    print("FP issue slot, cycles without an FP issue by reason, % of cycles (default active pool)")
    print(f"{'kernel':<16}{'build':<7}{'cycles':>10}{'FP issue':>10}"
          + "".join(f"{name:>13}" for name, _ in FP_COLUMNS)
          + "  | no FP ready:" + "".join(f"{name:>12}" for name, _ in FP_DETAIL))
    for case, build, variant in rows:
        found = probes[(case, build, variant)]
        if variant != "base" or "fp slot" not in found:
            continue
        fp = found["fp slot"]
        cycles = results[(case, build, variant)][4]
        print(f"{case:<16}{build:<7}{cycles:>10}{100.0 * fp['used'] / cycles:>9.1f}%"
              + "".join(f"{share(fp, names, cycles):>12.1f}%" for _, names in FP_COLUMNS)
              + "  |            " + "".join(f"{share(fp, names, cycles):>11.1f}%" for _, names in FP_DETAIL))

    print()
    print("Issue slots, idle slots by the state of the warp nearest to issue, % of slot cycles")
    print(f"{'kernel':<16}{'build':<7}{'active':>7}{'slot':>5}{'used':>8}"
          + "".join(f"{name:>9}" for name, _ in SLOT_COLUMNS))
    for case, build, variant in rows:
        if variant == "bypass":
            continue
        found = probes[(case, build, variant)]
        limit = results[(case, build, variant)][0]
        for key in sorted(k for k in found if k.startswith("issue slot")):
            slot = found[key]
            total = slot["used"] + sum(v for k, v in slot.items() if k != "used")
            print(f"{case:<16}{build:<7}{limit:>7}{key.split()[-1]:>5}{100.0 * slot['used'] / total:>7.1f}%"
                  + "".join(f"{share(slot, names, total):>8.1f}%" for _, names in SLOT_COLUMNS))

    print()
    print("MRF writes by cause and reads by the cause of the thread's last MRF write, warp registers")
    print(f"{'kernel':<16}{'build':<7}{'mode':<8}"
          + "".join(f"{name:>10}" for name in WRITE_CAUSES) + f"{'writes':>10}  |"
          + "".join(f"{name:>13}" for name in READ_CLASSES) + f"{'reads':>10}")
    for case, build, variant in rows:
        if variant == "all":
            continue
        found = probes[(case, build, variant)]
        if "mrf writes" not in found or "mrf reads" not in found:
            continue
        writes = found["mrf writes"]
        reads = found["mrf reads"]
        figures = results[(case, build, variant)]
        mode = "bypass" if variant == "bypass" else "default"
        print(f"{case:<16}{build:<7}{mode:<8}"
              + "".join(f"{writes.get(n, 0):>10.0f}" for n in WRITE_CAUSES) + f"{writes['total']:>10.0f}  |"
              + "".join(f"{reads.get(n, 0):>13.1f}" for n in READ_CLASSES) + f"{reads['total']:>10.0f}")
        if build == "large" and (round(writes["total"]) != figures[3] or round(reads["total"]) != figures[2]):
            errors.append(f"FAIL measure {case} {variant} ({build}): probe sums {writes['total']:.0f} writes "
                          f"and {reads['total']:.0f} reads, counters {figures[3]} and {figures[2]}")

    print()
    print("Control latency, cycles from a control instruction's issue to its warp's next issue "
          "(BAR and EXIT left out), default active pool")
    edges = None
    for case, build, variant in rows:
        found = probes[(case, build, variant)]
        if variant != "base" or "control" not in found:
            continue
        control = found["control"]
        bins = [k for k in control if k.startswith(("le", "gt"))]
        if edges is None:
            edges = bins
            print(f"{'kernel':<16}{'build':<7}{'count':>9}{'mean':>7}{'max':>6}"
                  + "".join(f"{('<=' + b[2:]) if b.startswith('le') else ('>' + b[2:]):>7}" for b in edges))
        count = control["count"]
        mean = control["sum"] / count if count else 0.0
        print(f"{case:<16}{build:<7}{count:>9.0f}{mean:>7.1f}{control['max']:>6.0f}"
              + "".join(f"{100.0 * control.get(b, 0) / count if count else 0:>6.1f}%" for b in edges))

    print()
    print("Collectors, default active pool: allocations a cycle, held cycles per allocation by phase, "
          "R2 offers refused (lane cycles)")
    phases = ("read", "lost_read", "lost_write", "queued", "fill", "order", "unit", "dispatch")
    print(f"{'kernel':<16}{'build':<7}{'alloc/cyc':>10}{'held':>7}" + "".join(f"{p:>11}" for p in phases)
          + f"{'refused':>10}{'releasing':>10}{'rule 6':>8}")
    for case, build, variant in rows:
        found = probes[(case, build, variant)]
        if variant != "base" or "collectors" not in found or "offers" not in found:
            continue
        coll = found["collectors"]
        offers = found["offers"]
        cycles = results[(case, build, variant)][4]
        allocs = coll["allocations"]
        held = sum(coll.get(p, 0) for p in phases)
        per = (lambda v: v / allocs) if allocs else (lambda v: 0.0)
        print(f"{case:<16}{build:<7}{allocs / cycles:>10.2f}{per(held):>7.2f}"
              + "".join(f"{per(coll.get(p, 0)):>11.2f}" for p in phases)
              + f"{offers['refused']:>10.0f}{offers['refused_releasing']:>10.0f}{offers['ordered']:>8.0f}")
    return errors


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", default="build")
    parser.add_argument("--builds", default="large small")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--rand-seed", type=int, default=0,
                        help="seed of the random initial state of every run, by default one per run")
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--cases", default="")
    parser.add_argument("--table-only", action="store_true",
                        help="print the table from the logs of an earlier run")
    args = parser.parse_args()

    known = known_failures()
    cases = sorted(p.stem for p in CASE_DIR.glob("*.cfg"))
    if args.cases:
        cases = [c for c in cases if c in args.cases.split()]
    errors = []
    results = {}
    probes = {}
    jobs = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for build in args.builds.split():
            top = pathlib.Path(args.dir) / build / "top"
            (top.parent / "measure").mkdir(parents=True, exist_ok=True)
            warps = build_parameter(build, "WARPS")
            for case in cases:
                cfg = CASE_DIR / f"{case}.cfg"
                only = case_builds(cfg)
                if only and build not in only:
                    continue
                elf = top.parent / "measure" / f"{case}.elf"
                if not args.table_only:
                    (top.parent / "measure" / cfg.name).write_text(cfg.read_text())
                    if subprocess.run(RV_CC + ["-o", str(elf), str(CASE_DIR / f"{case}.S")]).returncode:
                        errors.append(f"FAIL measure {case} ({build}): does not assemble")
                        continue
                    if subprocess.run([sys.executable, "dv/gen/aby_liveness.py", str(elf)]).returncode:
                        errors.append(f"FAIL measure {case} ({build}): DEAD hints missing or wrong")
                variants = (("base", []), ("bypass", ["+rfc_bypass=1"]),
                            ("all", [f"+active_limit={warps}"]))
                if case in TARGET3_ONLY:
                    variants = variants[:1]
                for variant, plusargs in variants:
                    jobs.append((build, pool.submit(run, top, case, variant, plusargs, args.seed,
                                                    args.rand_seed, args.timeout, not args.table_only)))
        for build, job in jobs:
            case, variant, passed, figures, log, took, found, rand_seed = job.result()
            reason = known.get((case, build))
            if passed and figures:
                results[(case, build, variant)] = figures
                probes[(case, build, variant)] = found
                print(f"{'XPASS' if reason is not None else 'PASS'} measure {case} {variant} ({build}) "
                      f"seed {rand_seed} [{took} s]")
            elif reason is not None:
                print(f"XFAIL measure {case} {variant} ({build}) seed {rand_seed}: {reason} [{took} s]")
            else:
                why = "no measure line" if passed else "failed"
                errors.append(f"FAIL measure {case} {variant} ({build}) seed {rand_seed}: {why}, see {log}")
                print(errors[-1])

    # One row per kernel and build, then the suite total of each build
    header = (f"{'kernel':<16}{'build':<7}{'MRF reads':>11}{'bypassed':>11}{'fall':>8}"
              f"{'MRF writes':>12}{'bypassed':>11}{'fall':>8}{'cycles':>10}{'all active':>12}"
              f"{'diff':>8}{'FMA issue':>11}")
    print()
    print(header)
    misses = []
    for build in args.builds.split():
        total = [0, 0, 0, 0]
        complete = True
        limits = None
        for case in cases:
            base = results.get((case, build, "base"))
            bypass = results.get((case, build, "bypass"))
            everyone = results.get((case, build, "all"))
            ran = any((case, build, v) in results for v in ("base", "bypass", "all"))
            if not ran and (case, build) not in known:
                continue
            row = f"{case:<16}{build:<7}"
            if case in TARGET3_ONLY:
                row += f"{'':>11}{'':>11}{'':>8}{'':>12}{'':>11}{'':>8}"
                row += f"{(base[4] if base else 'failed'):>10}{'':>12}{'':>8}"
            elif base and bypass:
                reads = fall(bypass[2], base[2])
                writes = fall(bypass[3], base[3])
                row += (f"{base[2]:>11}{bypass[2]:>11}{reads:>7.1f}%"
                        f"{base[3]:>12}{bypass[3]:>11}{writes:>7.1f}%")
                for i, value in enumerate((base[2], bypass[2], base[3], bypass[3])):
                    total[i] += value
                if reads < READ_FALL:
                    misses.append(f"MISS target 1 {case} ({build}): MRF reads fall {reads:.1f}%, below {READ_FALL:.0f}%")
                if writes < WRITE_FALL:
                    misses.append(f"MISS target 1 {case} ({build}): MRF writes fall {writes:.1f}%, below {WRITE_FALL:.0f}%")
            else:
                complete = False
                row += f"{'failed':>11}{'':>11}{'':>8}{'':>12}{'':>11}{'':>8}"
            if base and everyone:
                slower = 100.0 * (base[4] - everyone[4]) / everyone[4]
                row += f"{base[4]:>10}{everyone[4]:>12}{slower:>7.1f}%"
                if slower > CYCLE_SLACK:
                    misses.append(f"MISS target 2 {case} ({build}): {base[4]} cycles at {base[0]} active, "
                                  f"{slower:.1f}% over {everyone[4]} at {everyone[0]}")
            elif case not in TARGET3_ONLY:
                row += f"{(base[4] if base else ''):>10}{'failed':>12}{'':>8}"
            if case.startswith("msgemm") and base:
                fma = 100.0 * base[7] / base[4]
                row += f"{fma:>10.1f}%"
                if fma < FMA_ISSUE:
                    misses.append(f"MISS target 3 {case} ({build}): FMA issued in {fma:.1f}% of cycles, "
                                  f"below {FMA_ISSUE:.0f}%")
            print(row)
        if total[1] and total[3]:
            reads = fall(total[1], total[0])
            writes = fall(total[3], total[2])
            note = "" if complete else "  (kernels with both runs only)"
            print(f"{'suite':<16}{build:<7}{total[0]:>11}{total[1]:>11}{reads:>7.1f}%"
                  f"{total[2]:>12}{total[3]:>11}{writes:>7.1f}%{note}")
            if reads < READ_FALL:
                misses.append(f"MISS target 1 suite ({build}): MRF reads fall {reads:.1f}%, below {READ_FALL:.0f}%")
            if writes < WRITE_FALL:
                misses.append(f"MISS target 1 suite ({build}): MRF writes fall {writes:.1f}%, below {WRITE_FALL:.0f}%")
    print()
    print("FMA issue is the SM's FMA-issue counter over its cycle counter, at a fixed 200-cycle L2 "
          "with no backpressure.")
    errors += print_probe_tables(args.builds.split(), cases, results, probes)
    for line in misses:
        print(line)
    for line in errors:
        print(line)
    print(f"measurement: {len(results)} runs passed, {len(errors)} failed, {len(misses)} targets missed")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
