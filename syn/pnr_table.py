#!/usr/bin/env python3
"""Table of one layout's results from the flow's reports and metrics."""
import glob
import json
import os
import sys


def load_metrics(log_dir):
    """Every metric of every stage, later stages last."""
    metrics = {}
    for path in sorted(glob.glob(os.path.join(log_dir, "*.json"))):
        try:
            with open(path, encoding="utf-8") as handle:
                data = json.load(handle)
        except (OSError, ValueError) as error:
            raise SystemExit(f"FAIL pnr table: {path} does not read ({error})")
        if isinstance(data, dict):
            metrics.update(data)
    return metrics


def load_corners(report_dir):
    path = os.path.join(report_dir, "6_corners.rpt")
    if not os.path.exists(path):
        raise SystemExit(f"FAIL pnr table: no corner report {path}")
    corners = {}
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            fields = line.split()
            if len(fields) != 3:
                raise SystemExit(f"FAIL pnr table: unparsed line in {path}: {line.strip()}")
            corners[(fields[0], fields[1])] = float(fields[2])
    return corners


def load_power(report_dir):
    """Total power of each corner from the finish report's report_power section.

    The flow's metrics hold finish__power__total once for each corner under
    the same key, so the JSON keeps only the last corner and names none.
    """
    path = os.path.join(report_dir, "6_finish.rpt")
    if not os.path.exists(path):
        raise SystemExit(f"FAIL pnr table: no finish report {path}")
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().splitlines()
    try:
        start = lines.index("finish report_power")
    except ValueError:
        raise SystemExit(f"FAIL pnr table: no report_power section in {path}") from None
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
                raise SystemExit(f"FAIL pnr table: unparsed power line in {path}: {line}") from None
            corner = None
    return power


def load_status(path):
    """Stages done, run time, peak memory and the line of a stop, if any."""
    if not os.path.exists(path):
        raise SystemExit(f"FAIL pnr table: no status file {path}")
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
            raise SystemExit(f"FAIL pnr table: unparsed line in {path}: {line}")
        peak_gb = max(peak_gb, float(fields[-4]))
        elapsed = int(fields[-2])
        if fields[0] == "DONE":
            done.append(fields[1].rstrip(":"))
        else:
            stop = line
    return done, elapsed, peak_gb, stop


# Metrics prefix of each stage that reports the design's timing and size
STAGE_METRICS = {
    "floorplan": "floorplan",
    "place": "detailedplace",
    "cts": "cts",
    "grt": "globalroute",
}


def print_rows(rows):
    width = max(len(name) for name, _ in rows)
    print(f"| {'result':<{width}} | figure |")
    print(f"|{'-' * (width + 2)}|--------|")
    for name, value in rows:
        print(f"| {name:<{width}} | {value} |")


def reached_rows(metrics, done, elapsed, peak_gb, stop):
    """Figures of a run that ended before its finish stage, after its last timed stage.

    They come from the flow's metrics, because the corner report is written
    only by the finish stage.
    """
    timed = [stage for stage in done if stage in STAGE_METRICS]
    if not timed:
        raise SystemExit("FAIL pnr table: the run reached no stage with metrics")
    stage = timed[-1]
    prefix = STAGE_METRICS[stage]

    def metric(name):
        key = f"{prefix}__{name}"
        if key not in metrics:
            raise SystemExit(f"FAIL pnr table: the flow reported no {key}")
        return metrics[key]

    return [
        ("last stage done", stage),
        ("stopped", stop if stop else "no stop recorded"),
        ("area (um^2)", f"{metric('design__instance__area'):.1f}"),
        ("utilization", f"{100 * metric('design__instance__utilization'):.1f}%"),
        ("standard cells", f"{metric('design__instance__count__stdcell')}"),
        ("setup WNS (ps)", f"{metric('timing__setup__ws'):.1f}"),
        ("setup TNS (ps)", f"{metric('timing__setup__tns'):.1f}"),
        ("hold WNS (ps)", f"{metric('timing__hold__ws'):.1f}"),
        ("run time (s)", f"{elapsed:,}"),
        ("peak memory (GB)", f"{peak_gb:.1f}"),
    ]


def main():
    if len(sys.argv) not in (3, 4):
        print("usage: pnr_table.py REPORT_DIR LOG_DIR [STATUS_FILE]", file=sys.stderr)
        return 2
    report_dir, log_dir = sys.argv[1:3]
    metrics = load_metrics(log_dir)
    status = load_status(sys.argv[3]) if len(sys.argv) == 4 else None

    # A run that ended early gets its figures so far, and still fails
    if status is not None and "finish" not in status[0]:
        print_rows(reached_rows(metrics, *status))
        print("FAIL pnr table: the run did not reach the end of its finish stage", file=sys.stderr)
        return 1

    corners = load_corners(report_dir)

    def metric(name):
        if name not in metrics:
            raise SystemExit(f"FAIL pnr table: the flow reported no {name}")
        return metrics[name]

    def corner(name, scene):
        if (name, scene) not in corners:
            raise SystemExit(f"FAIL pnr table: no {name} at {scene} in 6_corners.rpt")
        return corners[(name, scene)]

    rows = [
        ("area (um^2)", f"{metric('finish__design__instance__area'):.1f}"),
        ("utilization", f"{100 * metric('finish__design__instance__utilization'):.1f}%"),
        ("standard cells", f"{metric('finish__design__instance__count__stdcell')}"),
        ("macros", f"{metric('finish__design__instance__count__macros')}"),
        ("setup WNS at WC (ps)", f"{corner('setup_wns', 'WC'):.1f}"),
        ("setup TNS at WC (ps)", f"{corner('setup_tns', 'WC'):.1f}"),
        ("hold WNS at BC (ps)", f"{corner('hold_wns', 'BC'):.1f}"),
        ("hold TNS at BC (ps)", f"{corner('hold_tns', 'BC'):.1f}"),
        ("DRC violations after routing", f"{metric('detailedroute__route__drc_errors')}"),
    ]
    power = load_power(report_dir)
    for scene in ("WC", "BC"):
        if scene not in power:
            raise SystemExit(f"FAIL pnr table: no total power at {scene} in 6_finish.rpt")
        rows.append((f"power at {scene} (mW)", f"{1000 * power[scene]:.2f}"))
    if status is not None:
        _, elapsed, peak_gb, _ = status
        rows.append(("run time (s)", f"{elapsed:,}"))
        rows.append(("peak memory (GB)", f"{peak_gb:.1f}"))
    print_rows(rows)
    return 0


if __name__ == "__main__":
    sys.exit(main())
