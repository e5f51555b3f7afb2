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


def run(top, case, variant, plusargs, seed, timeout, rerun):
    log = top.parent / "measure" / f"{case}.{variant}.log"
    command = ["./obj/Vtb_aby_sm", f"+case=../measure/{case}.cfg", f"+elf=../measure/{case}.elf",
               f"+name={case}", f"+seed={seed}"] + L2_OPTS + plusargs
    start = time.time()
    status = 0
    if not rerun and not log.exists():
        return case, variant, False, None, log, 0
    if rerun:
        with open(log, "w") as out:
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
    return case, variant, passed, figures, log, int(time.time() - start)


def fall(bypassed, cached):
    return 100.0 * (bypassed - cached) / bypassed if bypassed else None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", default="build")
    parser.add_argument("--builds", default="large small")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--seed", type=int, default=1)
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
                                                    args.timeout, not args.table_only)))
        for build, job in jobs:
            case, variant, passed, figures, log, took = job.result()
            reason = known.get((case, build))
            if passed and figures:
                results[(case, build, variant)] = figures
                print(f"{'XPASS' if reason is not None else 'PASS'} measure {case} {variant} ({build}) [{took} s]")
            elif reason is not None:
                print(f"XFAIL measure {case} {variant} ({build}): {reason} [{took} s]")
            else:
                why = "no measure line" if passed else "failed"
                errors.append(f"FAIL measure {case} {variant} ({build}): {why}, see {log}")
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
    for line in misses:
        print(line)
    for line in errors:
        print(line)
    print(f"measurement: {len(results)} runs passed, {len(errors)} failed, {len(misses)} targets missed")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
