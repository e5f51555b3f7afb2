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
    """Run time and peak memory of a run that reached the end of its finish stage."""
    if not os.path.exists(path):
        raise SystemExit(f"FAIL pnr table: no status file {path}")
    with open(path, encoding="utf-8") as handle:
        lines = [line.strip() for line in handle if line.strip()]
    peak_gb = 0.0
    elapsed = None
    finished = False
    for line in lines[1:]:
        fields = line.replace(",", "").split()
        if fields[0] != "DONE" or fields[2] != "peak" or fields[4] != "GB" or fields[6] != "s":
            raise SystemExit(f"FAIL pnr table: the run did not finish ({line})")
        peak_gb = max(peak_gb, float(fields[3]))
        elapsed = int(fields[5])
        finished = fields[1] == "finish:"
    if not finished:
        raise SystemExit(f"FAIL pnr table: no finish stage in {path}")
    return elapsed, peak_gb


def main():
    if len(sys.argv) not in (3, 4):
        print("usage: pnr_table.py REPORT_DIR LOG_DIR [STATUS_FILE]", file=sys.stderr)
        return 2
    report_dir, log_dir = sys.argv[1:3]
    metrics = load_metrics(log_dir)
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
    if len(sys.argv) == 4:
        elapsed, peak_gb = load_status(sys.argv[3])
        rows.append(("run time (s)", f"{elapsed:,}"))
        rows.append(("peak memory (GB)", f"{peak_gb:.1f}"))

    width = max(len(name) for name, _ in rows)
    print(f"| {'result':<{width}} | figure |")
    print(f"|{'-' * (width + 2)}|--------|")
    for name, value in rows:
        print(f"| {name:<{width}} | {value} |")
    return 0


if __name__ == "__main__":
    sys.exit(main())
