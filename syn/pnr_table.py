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


def main():
    if len(sys.argv) != 3:
        print("usage: pnr_table.py REPORT_DIR LOG_DIR", file=sys.stderr)
        return 2
    report_dir, log_dir = sys.argv[1:]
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
    power = sorted(key for key in metrics if key.startswith("finish__power__total"))
    if not power:
        raise SystemExit("FAIL pnr table: the flow reported no finish__power__total")
    for key in power:
        label = key.replace("finish__power__total", "power").replace("__corner:", " at ")
        rows.append((f"{label} (W)", f"{metrics[key]:.4g}"))

    width = max(len(name) for name, _ in rows)
    print(f"| {'result':<{width}} | figure |")
    print(f"|{'-' * (width + 2)}|--------|")
    for name, value in rows:
        print(f"| {name:<{width}} | {value} |")
    return 0


if __name__ == "__main__":
    sys.exit(main())
