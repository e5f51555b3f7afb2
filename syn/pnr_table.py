#!/usr/bin/env python3
"""Results and sign-off of one layout, or of several in one table, from the flow's reports and metrics."""
import glob
import json
import math
import os
import pathlib
import subprocess
import sys

UNROUTED_TCL = os.path.join(os.path.dirname(os.path.abspath(__file__)), "pnr_unrouted.tcl")


class Missing(Exception):
    """A figure that the run should have left and did not."""


class Unreadable(Exception):
    """A run whose status or metrics cannot be read at all."""


def load_metrics(log_dir):
    """Every metric of every stage, later stages last."""
    metrics = {}
    for path in sorted(glob.glob(os.path.join(log_dir, "*.json"))):
        try:
            with open(path, encoding="utf-8") as handle:
                data = json.load(handle)
        except (OSError, ValueError) as error:
            raise Unreadable(f"{path} does not read ({error})") from None
        if isinstance(data, dict):
            metrics.update(data)
    return metrics


def load_corners(report_dir):
    path = os.path.join(report_dir, "6_corners.rpt")
    if not os.path.exists(path):
        raise Missing(f"no corner report {path}")
    corners = {}
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            fields = line.split()
            if len(fields) != 3:
                raise Missing(f"unparsed line in {path}: {line.strip()}")
            corners[(fields[0], fields[1])] = float(fields[2])
    return corners


def load_power(report_dir):
    """Total power of each corner from the finish report's report_power section.

    The flow's metrics hold finish__power__total once for each corner under
    the same key, so the JSON keeps only the last corner and names none.
    """
    path = os.path.join(report_dir, "6_finish.rpt")
    if not os.path.exists(path):
        raise Missing(f"no finish report {path}")
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().splitlines()
    try:
        start = lines.index("finish report_power")
    except ValueError:
        raise Missing(f"no report_power section in {path}") from None
    power = {}
    corner = None
    for line in lines[start + 1:]:
        if line.startswith("=" * 10):
            break
        fields = line.split()
        if line.startswith("Corner:") and len(fields) == 2:
            corner = fields[1]
        elif fields and fields[0] == "Total" and corner is not None:
            try:
                power[corner] = float(fields[4])
            except (IndexError, ValueError):
                raise Missing(f"unparsed power line in {path}: {line}") from None
            corner = None
    return power


def load_status(path):
    """Stages done, run time, peak memory and the line of a stop, if any."""
    if not os.path.exists(path):
        raise Unreadable(f"no status file {path}")
    with open(path, encoding="utf-8") as handle:
        lines = [line.strip() for line in handle if line.strip()]
    peak_gb = 0.0
    elapsed = None
    done = []
    stop = None
    for line in lines[1:]:
        fields = line.replace(",", "").split()
        if (len(fields) < 7 or fields[0] not in ("DONE", "STOP", "FAIL")
                or fields[-5] != "peak" or fields[-3] != "GB" or fields[-1] != "s"):
            raise Unreadable(f"unparsed line in {path}: {line}")
        peak_gb = max(peak_gb, float(fields[-4]))
        elapsed = int(fields[-2])
        if fields[0] == "DONE":
            done.append(fields[1].rstrip(":"))
        else:
            stop = line
    return done, elapsed, peak_gb, stop


def count_unrouted(report_dir):
    """Unrouted nets of the final database, which sits beside the reports."""
    parts = pathlib.Path(os.path.abspath(report_dir)).parts
    if "reports" not in parts:
        raise Missing(f"no results folder beside {report_dir}")
    index = len(parts) - 1 - parts[::-1].index("reports")
    database = pathlib.Path(*parts[:index], "results", *parts[index + 1:], "6_final.odb")
    if not database.exists():
        raise Missing(f"no routed database {database}")

    openroad = os.environ.get("OPENROAD_EXE", "openroad")
    try:
        result = subprocess.run(
            [openroad, "-exit", "-no_init", "-no_splash", UNROUTED_TCL],
            env=dict(os.environ, ABY_ROUTED_DB=str(database)),
            capture_output=True, text=True, timeout=1800, check=False)
    except (OSError, subprocess.TimeoutExpired) as error:
        raise Missing(f"{openroad} did not count the unrouted nets ({error})") from None
    counts = [line.split() for line in result.stdout.splitlines() if line.startswith("unrouted_nets ")]
    if result.returncode != 0 or len(counts) != 1 or len(counts[0]) != 2 or not counts[0][1].isdigit():
        tail = " | ".join((result.stdout + result.stderr).strip().splitlines()[-3:])
        raise Missing(f"no count of unrouted nets from {database} (exit {result.returncode}: {tail})")
    return int(counts[0][1])


# Metrics prefix of each stage that reports the design's timing and size
STAGE_METRICS = {
    "floorplan": "floorplan",
    "place": "detailedplace",
    "cts": "cts",
    "grt": "globalroute",
}


def print_table(header, rows):
    widths = [max(len(str(row[column])) for row in [header] + rows) for column in range(len(header))]
    print("| " + " | ".join(f"{cell:<{width}}" for cell, width in zip(header, widths)) + " |")
    print("|" + "|".join("-" * (width + 2) for width in widths) + "|")
    for row in rows:
        print("| " + " | ".join(f"{str(cell):<{width}}" for cell, width in zip(row, widths)) + " |")


def is_negative(value):
    # A slack that the report rounded to -0.0 was still negative
    return math.copysign(1.0, value) < 0


# Sign-off criteria, each with its limit
CRITERIA = (
    ("setup WNS at WC", "0 ps or more", lambda value: not is_negative(value), "{:.1f} ps"),
    ("hold WNS at BC", "0 ps or more", lambda value: not is_negative(value), "{:.1f} ps"),
    ("DRC violations after detailed routing", "0", lambda value: value == 0, "{}"),
    ("unrouted nets", "0", lambda value: value == 0, "{}"),
)


def judge(values):
    """Sign-off rows and failures for the criteria's figures, None where one is missing."""
    signoff = []
    failures = []
    for (name, limit, meets, form), value in zip(CRITERIA, values):
        if value is None:
            signoff.append((name, limit, "none", "missed"))
            failures.append(("sign-off", f"{name} has no figure"))
        elif meets(value):
            signoff.append((name, limit, form.format(value), "met"))
        else:
            signoff.append((name, limit, form.format(value), "missed"))
            failures.append(("sign-off", f"{name} is {form.format(value)}, against {limit}"))
    return signoff, failures


def assess(report_dir, log_dir, status_path):
    """Result rows, sign-off rows and failures of one run, each failure as (kind, text)."""
    metrics = load_metrics(log_dir)
    status = load_status(status_path) if status_path is not None else None
    done = status[0] if status is not None else None
    finished = done is None or "finish" in done
    routed = done is None or "route" in done

    failures = []
    rows = []

    def add(name, read, form="{}"):
        try:
            value = read()
        except Missing as error:
            failures.append(("table", str(error)))
            rows.append((name, "missing"))
            return None
        rows.append((name, form.format(value)))
        return value

    def metric(name):
        if name not in metrics:
            raise Missing(f"the flow reported no {name}")
        return metrics[name]

    def count(name):
        value = metric(name)
        if not isinstance(value, int) or isinstance(value, bool) or value < 0:
            raise Missing(f"{name} is not a count ({value!r})")
        return value

    def corner(name, scene):
        corners = load_corners(report_dir)
        if (name, scene) not in corners:
            raise Missing(f"no {name} at {scene} in 6_corners.rpt")
        return corners[(name, scene)]

    def power(scene):
        totals = load_power(report_dir)
        if scene not in totals:
            raise Missing(f"no total power at {scene} in 6_finish.rpt")
        return 1000 * totals[scene]

    # Figures of a finished run, or those of the last timed stage before a stop.
    # The corner report and the final database exist only after the finish stage.
    if finished:
        add("area (um^2)", lambda: metric("finish__design__instance__area"), "{:.1f}")
        add("utilization", lambda: 100 * metric("finish__design__instance__utilization"), "{:.1f}%")
        add("standard cells", lambda: metric("finish__design__instance__count__stdcell"))
        add("macros", lambda: metric("finish__design__instance__count__macros"))
        setup = add("setup WNS at WC (ps)", lambda: corner("setup_wns", "WC"), "{:.1f}")
        add("setup TNS at WC (ps)", lambda: corner("setup_tns", "WC"), "{:.1f}")
        hold = add("hold WNS at BC (ps)", lambda: corner("hold_wns", "BC"), "{:.1f}")
        add("hold TNS at BC (ps)", lambda: corner("hold_tns", "BC"), "{:.1f}")
        drc = add("DRC violations after routing", lambda: count("detailedroute__route__drc_errors"))
        unrouted = add("unrouted nets", lambda: count_unrouted(report_dir))
        for scene in ("WC", "BC"):
            add(f"power at {scene} (mW)", lambda scene=scene: power(scene), "{:.2f}")
    else:
        timed = [stage for stage in done if stage in STAGE_METRICS]
        if not timed:
            raise Unreadable("the run reached no stage with metrics")
        prefix = STAGE_METRICS[timed[-1]]
        rows.append(("last stage done", done[-1]))
        rows.append(("stopped", status[3] if status[3] else "no stop recorded"))
        add(f"area after {timed[-1]} (um^2)", lambda: metric(f"{prefix}__design__instance__area"), "{:.1f}")
        add("utilization", lambda: 100 * metric(f"{prefix}__design__instance__utilization"), "{:.1f}%")
        add("standard cells", lambda: metric(f"{prefix}__design__instance__count__stdcell"))
        add(f"setup WNS after {timed[-1]} (ps)", lambda: metric(f"{prefix}__timing__setup__ws"), "{:.1f}")
        add(f"setup TNS after {timed[-1]} (ps)", lambda: metric(f"{prefix}__timing__setup__tns"), "{:.1f}")
        add(f"hold WNS after {timed[-1]} (ps)", lambda: metric(f"{prefix}__timing__hold__ws"), "{:.1f}")
        failures.append(("table", "the run did not reach the end of its finish stage"))
        setup = hold = unrouted = drc = None
        if routed:
            drc = add("DRC violations after routing", lambda: count("detailedroute__route__drc_errors"))
    if status is not None:
        _, elapsed, peak_gb, _ = status
        rows.append(("run time (s)", f"{elapsed:,}"))
        rows.append(("peak memory (GB)", f"{peak_gb:.1f}"))

    # Sign-off: a criterion without its figure is missed
    signoff, judged = judge((setup, hold, drc, unrouted))
    failures += judged
    return rows, signoff, list(dict.fromkeys(failures))


def single(report_dir, log_dir, status_path):
    try:
        rows, signoff, failures = assess(report_dir, log_dir, status_path)
    except Unreadable as error:
        raise SystemExit(f"FAIL pnr table: {error}") from None
    print_table(("result", "figure"), rows)
    print()
    print_table(("criterion", "limit", "figure", "sign-off"), signoff)
    if failures:
        print()
        for kind, text in failures:
            print(f"FAIL pnr {kind}: {text}")
        return 1
    print()
    print("PASS pnr sign-off: every criterion met")
    return 0


def combined(work, runs):
    """Each run's figures, then one sign-off table of every run in WORK/BUILD/TOP."""
    signoff = []
    failures = []
    for name in runs:
        build, _, top = name.partition("/")
        run_dir = os.path.join(work, build, top)
        label = f"{top} ({build})"
        print(label)
        print()
        try:
            rows, unit_signoff, unit_failures = assess(
                os.path.join(run_dir, "reports", "asap7", f"{build}_{top}", "base"),
                os.path.join(run_dir, "logs", "asap7", f"{build}_{top}", "base"),
                os.path.join(run_dir, "pnr_status.txt"))
        except Unreadable as error:
            print(f"no figures: {error}")
            unit_signoff, judged = judge([None] * len(CRITERIA))
            unit_failures = [("table", str(error))] + judged
        else:
            print_table(("result", "figure"), rows)
        print()
        signoff += [(top, build) + row for row in unit_signoff]
        failures += [(kind, f"{label}: {text}") for kind, text in unit_failures]

    print_table(("unit", "configuration", "criterion", "limit", "figure", "sign-off"), signoff)
    print()
    if failures:
        for kind, text in failures:
            print(f"FAIL pnr {kind}: {text}")
        return 1
    print(f"PASS pnr sign-off: every criterion met by all {len(runs)} layouts")
    return 0


def main():
    if len(sys.argv) >= 4 and sys.argv[1] == "--runs":
        if not all(name.count("/") == 1 and all(name.split("/")) for name in sys.argv[3:]):
            print("FAIL pnr table: a run is not named BUILD/TOP", file=sys.stderr)
            return 2
        return combined(sys.argv[2], sys.argv[3:])
    if len(sys.argv) not in (3, 4):
        print("usage: pnr_table.py REPORT_DIR LOG_DIR [STATUS_FILE]\n"
              "       pnr_table.py --runs WORK_DIR BUILD/TOP...", file=sys.stderr)
        return 2
    return single(sys.argv[1], sys.argv[2], sys.argv[3] if len(sys.argv) == 4 else None)


if __name__ == "__main__":
    sys.exit(main())
