#!/usr/bin/env python3
"""Line, branch and cover-point report from a merged Verilator coverage file.

usage: aby_coverage.py MERGED.dat EXCLUSIONS COVER_POINTS
"""
import fnmatch
import re
import sys

GOAL = 90.0


def read_points(path):
    """Yield (fields, count) for every point of a coverage data file."""
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = pattern.match(line)
            if not match:
                sys.exit(f"FAIL coverage: {path}:{number} is not a coverage point")
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            yield fields, int(match.group(2))


def read_exclusions(path):
    """Each line: path glob, optional line range, optional kind (line or branch), then the reason."""
    rules = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            words = line.split()
            glob = words.pop(0)
            first, last = 0, 1 << 30
            kind = None
            if words and re.fullmatch(r"\d+(-\d+)?", words[0]):
                bounds = words.pop(0).split("-")
                first, last = int(bounds[0]), int(bounds[-1])
            if words and words[0] in ("line", "branch"):
                kind = words.pop(0)
            if not words:
                sys.exit(f"FAIL coverage: {path}:{number} has no reason")
            rules.append({"glob": glob, "first": first, "last": last, "kind": kind,
                          "reason": " ".join(words), "points": 0})
    return rules


def read_cover_points(path):
    """Each line: point name, covergroup bin path, then its description."""
    points = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            parts = line.split(None, 2)
            if len(parts) < 3:
                sys.exit(f"FAIL coverage: {path}:{number} needs a name, a bin and a description")
            points.append({"name": parts[0], "bin": parts[1], "text": parts[2], "hits": 0,
                           "found": False})
    return points


def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 and parts[0] == "rtl" else None


def main():
    if len(sys.argv) != 4:
        sys.exit(__doc__)
    data, exclusions_file, cover_file = sys.argv[1:]
    rules = read_exclusions(exclusions_file)
    cover = read_cover_points(cover_file)

    # Points of one source location are merged over instances, builds and tests
    merged = {}
    bins = {}
    for fields, count in read_points(data):
        kind = fields.get("t", "")
        if kind == "covergroup":
            name = fields.get("h", "")
            bins[name] = bins.get(name, 0) + count
            continue
        if kind not in ("line", "branch"):
            continue
        source = fields.get("f", "")
        source = source[source.find("rtl/"):] if "rtl/" in source else source
        if unit_of(source) is None or source.endswith("_checker.sv"):
            continue
        key = (source, int(fields.get("l", 0)), fields.get("n", ""), kind, fields.get("o", ""))
        merged[key] = merged.get(key, 0) + count

    totals = {}
    holes = []
    for (source, line, _, kind, what), count in sorted(merged.items()):
        rule = next((r for r in rules if fnmatch.fnmatch(source, r["glob"])
                     and r["first"] <= line <= r["last"] and r["kind"] in (None, kind)), None)
        if rule is not None:
            rule["points"] += 1
            continue
        unit = unit_of(source)
        entry = totals.setdefault(unit, {"line": [0, 0], "branch": [0, 0]})
        entry[kind][0] += 1
        entry[kind][1] += count > 0
        if count == 0:
            holes.append(f"{source}:{line} {kind} {what}")

    def percent(pair):
        return 100.0 * pair[1] / pair[0] if pair[0] else 100.0

    status = 0
    print(f"{'unit':8} {'line points':>12} {'hit':>7} {'line %':>7} {'branches':>9} {'hit':>7} "
          f"{'branch %':>8}")
    whole = {"line": [0, 0], "branch": [0, 0]}
    for unit in sorted(totals):
        entry = totals[unit]
        for kind in whole:
            whole[kind][0] += entry[kind][0]
            whole[kind][1] += entry[kind][1]
        flag = "" if min(percent(entry["line"]), percent(entry["branch"])) >= GOAL else \
            f"  below {GOAL:.0f}%"
        print(f"{unit:8} {entry['line'][0]:12} {entry['line'][1]:7} {percent(entry['line']):7.1f} "
              f"{entry['branch'][0]:9} {entry['branch'][1]:7} {percent(entry['branch']):8.1f}{flag}")
    print(f"{'total':8} {whole['line'][0]:12} {whole['line'][1]:7} {percent(whole['line']):7.1f} "
          f"{whole['branch'][0]:9} {whole['branch'][1]:7} {percent(whole['branch']):8.1f}")
    if not whole["line"][0]:
        print("FAIL coverage: no RTL line points in the data")
        status = 1
    for kind in whole:
        if percent(whole[kind]) < GOAL:
            print(f"FAIL coverage: total {kind} coverage {percent(whole[kind]):.1f}% is below "
                  f"{GOAL:.0f}%")
            status = 1

    print("\nexclusions")
    for rule in rules:
        span = "" if rule["first"] == 0 else f":{rule['first']}-{rule['last']}"
        kind = f" {rule['kind']}" if rule["kind"] else ""
        print(f"  {rule['glob']}{span}{kind} ({rule['points']} points): {rule['reason']}")
        if rule["points"] == 0:
            print(f"FAIL coverage: exclusion {rule['glob']}{span} removes no point")
            status = 1

    print("\ncover points")
    for point in cover:
        for name, hits in bins.items():
            if fnmatch.fnmatch(name, point["bin"]):
                point["hits"] += hits
                point["found"] = True
        if not point["found"]:
            state = "MISSING"
            status = 1
        elif point["hits"] == 0:
            state = "not hit"
            status = 1
        else:
            state = f"hit {point['hits']}"
        print(f"  {point['name']:24} {state:12} {point['text']}")

    with open(data + ".holes", "w", encoding="utf-8") as handle:
        handle.write("\n".join(holes) + "\n")
    print(f"\n{len(holes)} uncovered points listed in {data}.holes")
    return status


if __name__ == "__main__":
    sys.exit(main())
