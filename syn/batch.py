#!/usr/bin/env python3
"""Run several syntheses or layouts at once under a job count and a memory budget."""
import argparse
import os
import signal
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
SCRIPTS = {"synth": "syn/synth.sh", "pnr": "syn/pnr.sh"}
# What the tables read, removed before any run starts so that a run that is
# refused or never reached cannot be judged by an earlier result
RESULTS = {"synth": "timing.rpt", "pnr": "pnr_status.txt"}
POLL_SECONDS = 5


class Run:
    def __init__(self, name, steps):
        self.name = name
        self.build, self.top = name.split("/")
        self.steps = steps
        self.process = None
        self.log = None
        self.start = None
        self.failed = False

    @property
    def step(self):
        return self.steps[0]


def memory_table(entries, fields):
    """NAME:GB entries, or NAME:GB:GB where a run has two steps."""
    table = {}
    for entry in entries:
        parts = entry.split(":")
        if len(parts) != fields + 1 or not all(part.isdigit() and int(part) > 0 for part in parts[1:]):
            raise SystemExit(f"FAIL batch: memory entry '{entry}' is not NAME{':GB' * fields}")
        table[parts[0]] = [int(part) for part in parts[1:]]
    return table


def descendants(pid):
    """Every live process below pid, read from /proc."""
    children = {}
    for entry in os.listdir("/proc"):
        if not entry.isdigit():
            continue
        try:
            with open(f"/proc/{entry}/stat", encoding="utf-8") as handle:
                parent = int(handle.read().rsplit(")", 1)[1].split()[1])
        except (OSError, IndexError, ValueError):
            continue
        children.setdefault(parent, []).append(int(entry))
    found = []
    pending = [pid]
    while pending:
        below = children.get(pending.pop(), [])
        found += below
        pending += below
    return found


def tail(path, count=20):
    try:
        with open(path, encoding="utf-8", errors="replace") as handle:
            return handle.read().splitlines()[-count:]
    except OSError as error:
        return [f"(no log: {error.strerror})"]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("kind", choices=sorted(SCRIPTS))
    parser.add_argument("work", help="work folder, the runs go in WORK/BUILD/TOP")
    parser.add_argument("runs", nargs="+", metavar="BUILD/TOP")
    parser.add_argument("--jobs", type=int, default=2, help="steps running at once")
    parser.add_argument("--budget-gb", type=int, required=True, help="memory of all running steps")
    parser.add_argument("--memory-gb", type=int, nargs="+", required=True, metavar="GB",
                        help="memory of a layout, or of a synthesis and of its timing step")
    parser.add_argument("--memory", nargs="*", default=[], metavar="NAME:GB",
                        help="own memory of a run, by BUILD/TOP or by TOP")
    args = parser.parse_args()
    fields = 2 if args.kind == "synth" else 1
    if len(args.memory_gb) != fields or min(args.memory_gb) < 1 or args.jobs < 1 or args.budget_gb < 1:
        raise SystemExit(f"FAIL batch: {args.kind} takes {fields} positive memory figures, "
                         "and jobs and budget must be positive")

    # A synthesis and its timing are two steps, so that each holds only its own
    # share of the budget. Every limit also goes to the script, which stops the
    # timing step or the layout when it passes what was reserved for it.
    table = memory_table(args.memory, fields)
    timing = os.environ.get("SYN_TIMING", "1") != "0"
    runs = []
    for name in args.runs:
        if name.count("/") != 1 or not all(name.split("/")):
            raise SystemExit(f"FAIL batch: run '{name}' is not BUILD/TOP")
        if name in [run.name for run in runs]:
            raise SystemExit(f"FAIL batch: run '{name}' is given twice")
        memory = table.get(name, table.get(name.split("/")[1], args.memory_gb))
        if args.kind == "pnr":
            steps = [("layout", memory[0], {"PNR_MEMORY_GB": str(memory[0]),
                                            "STA_MEMORY_GB": str(memory[0])})]
        else:
            steps = [("synthesis", memory[0], {"SYN_TIMING": "0"})]
            if timing:
                steps.append(("timing", memory[1], {"SYN_REUSE": "1", "STA_MEMORY_GB": str(memory[1])}))
        runs.append(Run(name, steps))

    env = dict(os.environ)
    env.setdefault("NUM_CORES", str(max(1, (os.cpu_count() or 1) // args.jobs)))
    work = os.path.abspath(args.work)
    script = os.path.join(ROOT, SCRIPTS[args.kind])
    running = []
    started = time.time()

    # The scripts start the flow's tools in sessions of their own, which an
    # interrupt of make does not reach, so we end every process below each run.
    def stop(signum, _frame):
        for run in running:
            for pid in [run.process.pid] + descendants(run.process.pid):
                try:
                    os.kill(pid, signal.SIGTERM)
                except ProcessLookupError:
                    pass
        for run in running:
            run.process.wait()
        raise SystemExit(f"FAIL batch: stopped by signal {signum}")

    signal.signal(signal.SIGTERM, stop)
    signal.signal(signal.SIGINT, stop)

    for run in runs:
        result = os.path.join(work, run.build, run.top, RESULTS[args.kind])
        if os.path.exists(result):
            os.remove(result)

    # A step that can never fit the budget fails its run at once
    for run in runs:
        for label, memory_gb, _ in run.steps:
            if memory_gb > args.budget_gb and not run.failed:
                print(f"FAIL {args.kind} {run.name}: its {label} needs {memory_gb} GB, over the "
                      f"budget of {args.budget_gb} GB", flush=True)
                run.failed = True

    while True:
        # Start the first waiting steps that fit, in the order of the runs
        for run in runs:
            if run.failed or run.process is not None or not run.steps:
                continue
            label, memory_gb, extra = run.step
            reserved = sum(other.step[1] for other in running)
            if len(running) >= args.jobs or reserved + memory_gb > args.budget_gb:
                continue
            run_dir = os.path.join(work, run.build, run.top)
            os.makedirs(run_dir, exist_ok=True)
            first = run.log is None
            run.log = os.path.join(run_dir, "run.log")
            with open(run.log, "w" if first else "a", encoding="utf-8") as log:
                run.process = subprocess.Popen([script, work, run.build, run.top], cwd=ROOT,
                                               env=dict(env, **extra), stdout=log,
                                               stderr=subprocess.STDOUT)
            run.start = time.time()
            running.append(run)
            print(f"start {args.kind} {run.name} {label}: {memory_gb} GB, "
                  f"{reserved + memory_gb} of {args.budget_gb} GB reserved, log {run.log}", flush=True)
        if not running:
            break

        time.sleep(POLL_SECONDS)
        for run in list(running):
            result = run.process.poll()
            if result is None:
                continue
            running.remove(run)
            run.process = None
            label = run.steps.pop(0)[0]
            elapsed = round(time.time() - run.start)
            if result == 0:
                print(f"PASS {args.kind} {run.name} {label} in {elapsed} s", flush=True)
                continue
            run.failed = True
            for line in tail(run.log):
                print(f"  {run.name}: {line}")
            print(f"FAIL {args.kind} {run.name} {label}: exit {result} after {elapsed} s", flush=True)

    failed = [run.name for run in runs if run.failed]
    print(f"{args.kind}: {len(runs) - len(failed)} of {len(runs)} runs passed in "
          f"{round(time.time() - started)} s")
    if failed:
        print(f"FAIL {args.kind}: {' '.join(failed)}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
