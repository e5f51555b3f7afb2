#!/usr/bin/env python3
"""Collect the sectioned timing reports of syn/sta.tcl into one table."""
import argparse
import datetime
import math
import os
import re
import sys

CELL_LIMIT = 40000
SUMMARY_KEYS = ("build", "top", "cells", "flops", "macros", "worst_setup_slack",
                "worst_hold_slack")
# A report of STA_REPAIR=0 says "buffering ports", one of the stock steps "buffering repaired"
# or nothing, and one of OpenSTA alone "buffering none"
OPTIONAL_KEYS = ("buffering",)
SECTIONS = ("summary", "paths", "end")
BOUNDARY_TOPS = ("aby_sm", "aby_lsu_l1d")
CROSSINGS = os.path.join(os.path.dirname(os.path.abspath(__file__)), "crossings.txt")


def read_crossings(path):
    """Boundaries that each joining top must report, keyed by top."""
    try:
        with open(path, encoding="utf-8") as handle:
            lines = handle.read().splitlines()
    except OSError as error:
        raise ReportError(f"{path}: cannot be read ({error.strerror})") from error
    every = []
    for line in lines:
        units = re.findall(r"\bu_[a-z0-9_]+", line)
        if line.strip().startswith("#") or not units:
            continue
        every.append("->".join(units))
    pair = [name for name in every if set(name.split("->")) <= {"u_lsu", "u_l1d"}]
    return {"aby_sm": every, "aby_lsu_l1d": pair}


class ReportError(Exception):
    pass


def read_report(path, wanted, expected_crossings):
    try:
        with open(path, encoding="utf-8") as handle:
            lines = handle.read().splitlines()
        stamp = datetime.datetime.fromtimestamp(os.path.getmtime(path), datetime.timezone.utc)
    except OSError as error:
        raise ReportError(f"{path}: cannot be read ({error.strerror})") from error

    sections = {}
    current = None
    for number, line in enumerate(lines, 1):
        if line.startswith("=== "):
            current = line[4:].strip()
            if current in sections:
                raise ReportError(f"{path}:{number}: section '{current}' appears twice")
            sections[current] = []
        elif current is None:
            raise ReportError(f"{path}:{number}: text before the first section")
        elif line.strip():
            sections[current].append((number, line))
    for name in SECTIONS:
        if name not in sections:
            raise ReportError(f"{path}: section '{name}' is missing")
    if sections["end"]:
        number, line = sections["end"][0]
        raise ReportError(f"{path}:{number}: text after the end of the report")

    summary = {"report": path, "written": stamp.strftime("%Y-%m-%d %H:%M")}
    for number, line in sections["summary"]:
        fields = line.split()
        if len(fields) != 2 or fields[0] not in SUMMARY_KEYS + OPTIONAL_KEYS:
            raise ReportError(f"{path}:{number}: unexpected summary line '{line}'")
        summary[fields[0]] = fields[1]
    for key in SUMMARY_KEYS:
        if key not in summary:
            raise ReportError(f"{path}: summary has no '{key}'")
    try:
        for key in ("cells", "flops", "macros"):
            summary[key] = int(summary[key])
        for key in ("worst_setup_slack", "worst_hold_slack"):
            summary[key] = float(summary[key])
    except ValueError as error:
        raise ReportError(f"{path}: summary value does not parse ({error})") from error

    paths = []
    for number, line in sections["paths"]:
        fields = line.split()
        if len(fields) != 4:
            raise ReportError(f"{path}:{number}: unexpected path line '{line}'")
        try:
            slack = float(fields[0])
            depth = int(fields[1])
        except ValueError as error:
            raise ReportError(f"{path}:{number}: slack or depth does not parse") from error
        paths.append((slack, depth, fields[2], fields[3]))
    if len(paths) < wanted:
        raise ReportError(f"{path}: section 'paths' lists {len(paths)} paths, "
                          f"fewer than {wanted}")
    worst = min(slack for slack, _, _, _ in paths)
    if abs(worst - summary["worst_setup_slack"]) > 0.05:
        raise ReportError(f"{path}: worst listed path ({worst:.1f}) is not the worst setup "
                          f"slack ({summary['worst_setup_slack']:.1f})")

    # Unit-to-unit paths, written for the tops that join units
    crossings = []
    for number, line in sections.get("boundaries", []):
        fields = line.split()
        if len(fields) != 5:
            raise ReportError(f"{path}:{number}: unexpected boundary line '{line}'")
        if fields[0] == "none":
            crossings.append((None, summary["build"], fields[2], 0, "-", "-"))
            continue
        try:
            crossings.append((float(fields[0]), summary["build"], fields[2], int(fields[1]),
                              fields[3], fields[4]))
        except ValueError as error:
            raise ReportError(f"{path}:{number}: slack or depth does not parse") from error
    if summary["top"] in BOUNDARY_TOPS:
        if "boundaries" not in sections:
            raise ReportError(f"{path}: {summary['top']} has no section 'boundaries'")
        reported = [crossing for _, _, crossing, _, _, _ in crossings]
        expected = expected_crossings[summary["top"]]
        for name in expected:
            if reported.count(name) != 1:
                raise ReportError(f"{path}: boundary {name} is reported "
                                  f"{reported.count(name)} times")
        for name in reported:
            if name not in expected:
                raise ReportError(f"{path}: boundary {name} is not in {CROSSINGS}")
        untimed = [name for slack, _, name, _, _, _ in crossings if slack is None]
        if untimed:
            raise ReportError(f"{path}: {len(untimed)} boundaries have no timed path "
                              f"({', '.join(untimed)})")
    return summary, sorted(paths), crossings


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("reports", nargs="*", help="reports written by syn/sta.tcl")
    parser.add_argument("--expect", nargs="*", default=[], metavar="BUILD/TOP",
                        help="tops that should have a report; those without one are listed")
    parser.add_argument("--worst", type=int, default=10, help="paths listed for each unit")
    args = parser.parse_args()

    # Every report that reads goes into the table, and any that does not fails the run
    summaries = []
    errors = []
    try:
        expected_crossings = read_crossings(CROSSINGS)
    except ReportError as error:
        print(f"FAIL timing table: {error}", file=sys.stderr)
        return 1
    for path in args.reports:
        try:
            summary, paths, crossings = read_report(path, args.worst, expected_crossings)
        except ReportError as error:
            errors.append(str(error))
            continue
        summary["paths"] = paths
        summary["crossings"] = crossings
        summaries.append(summary)
    if not args.reports:
        errors.append("no timing report was given")

    timed = {f"{s['build']}/{s['top']}" for s in summaries}
    untimed = [name for name in args.expect if name not in timed]

    print("| build | unit | cells | flops | macros | worst setup slack (ps) "
          "| worst hold slack (ps) | report written (UTC) |")
    print("|---|---|---:|---:|---:|---:|---:|---|")
    for summary in summaries:
        unit = summary["top"]
        if summary["cells"] > CELL_LIMIT:
            unit += " (over 40,000 cells)"
        if summary.get("buffering") == "ports":
            unit += " (ABC's buffers kept, ports buffered, no repair)"
        elif summary.get("buffering") == "none":
            unit += " (OpenSTA alone, nothing buffered)"
        print(f"| {summary['build']} | {unit} | {summary['cells']:,} | {summary['flops']:,} "
              f"| {summary['macros']} | {summary['worst_setup_slack']:.1f} "
              f"| {summary['worst_hold_slack']:.1f} | {summary['written']} |")
    for name in untimed:
        build, top = name.split("/", 1)
        print(f"| {build} | {top} | no readable report | | | | | |")

    # Setup is signed off here. Hold is not, because synthesis times the slow
    # corner on an ideal clock, and make pnr checks it at the fast corner.
    failing = [s for s in summaries if math.copysign(1.0, s["worst_setup_slack"]) < 0]
    print()
    print(f"{len(failing)} of {len(summaries)} timed units have negative setup slack. Hold is shown "
          "for the slow corner on an ideal clock and is signed off in layout at the fast corner.")
    if untimed:
        print(f"{len(untimed)} expected units have no readable report in this build folder.")
    for summary in failing:
        errors.append(f"{summary['build']}/{summary['top']}: worst setup slack is "
                      f"{summary['worst_setup_slack']:.1f} ps")
    for name in untimed:
        errors.append(f"{name}: no readable timing report")

    for summary in summaries:
        print()
        print(f"{summary['top']} ({summary['build']}), worst {args.worst} paths")
        print()
        print("| slack (ps) | logic depth | startpoint | endpoint |")
        print("|---:|---:|---|---|")
        for slack, depth, start, end in summary["paths"][:args.worst]:
            print(f"| {slack:.1f} | {depth} | {start} | {end} |")

        if summary["crossings"]:
            print()
            print(f"{summary['top']} ({summary['build']}), worst path across each unit boundary")
            print()
            print("| slack (ps) | units crossed | logic depth | startpoint | endpoint |")
            print("|---:|---|---:|---|---|")
            for slack, _, crossing, depth, start, end in summary["crossings"]:
                figure = "no path" if slack is None else f"{slack:.1f}"
                print(f"| {figure} | {crossing} | {depth} | {start} | {end} |")

    if errors:
        print()
        print("Failed:")
        for error in errors:
            print(f"- {error}")
            print(f"FAIL timing table: {error}", file=sys.stderr)
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
