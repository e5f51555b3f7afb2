#!/usr/bin/env python3
"""Deliberate one-line RTL faults: draw the table once, then apply each to a copy and run its test."""
import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
import tempfile
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "table.tsv")
FIELDS = ["id", "file", "line", "class", "old", "new", "test"]

# Fault operators, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r"!(?!=)", ""),
    (r"~", ""),
    (r" >> ", " << "),
    (r" < ", " <= "),
    (r" > ", " >= "),
]

CONTROL_WORDS = re.compile(
    r"valid|ready|state|busy|pending|count|full|empty|grant|stall|flush|kill|done|"
    r"req|ptr|alloc|free|wait|issue|resolve|hit|miss|release|ack"
)

UNIT_TEST = {
    "ctrl": "ctrl", "fetch": "fetch", "sched": "sched", "simt": "simt",
    "rfc": "regpath", "mrf": "regpath", "alu": "alu", "fpu": "fpu",
    "div": "div", "lsu": "lsu", "l1d": "l1d",
}


def test_of(path):
    """The unit testbench that covers a file; the SFU has a testbench of its own."""
    if "_sfu" in os.path.basename(path):
        return "sfu"
    return UNIT_TEST[path.split("/")[1]]


def candidate_lines():
    """Code lines of the units that one operator can change."""
    control, data = [], []
    for unit in sorted(UNIT_TEST):
        folder = os.path.join(ROOT, "rtl", unit)
        for name in sorted(os.listdir(folder)):
            if not name.endswith(".sv") or "checker" in name:
                continue
            path = os.path.join("rtl", unit, name)
            in_assert = False
            with open(os.path.join(ROOT, path)) as handle:
                for number, text in enumerate(handle, 1):
                    code = text.split("//")[0]
                    if re.search(r"\b(assert|assume|cover|property)\b", code):
                        in_assert = True
                    if in_assert:
                        if ";" in code:
                            in_assert = False
                        continue
                    if not code.strip() or re.match(r"\s*(localparam|parameter|import|typedef|`)", code):
                        continue
                    if not any(re.search(pattern, code) for pattern, _ in OPERATORS):
                        continue
                    entry = f"{path}:{number}"
                    (control if CONTROL_WORDS.search(code) else data).append(entry)
    return control, data


def shuf(entries, count, seed_file):
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={seed_file}"],
        input="\n".join(entries) + "\n", capture_output=True, text=True, check=True)
    return result.stdout.split()


def mutate(text):
    code = text.split("//")[0]
    for pattern, replacement in OPERATORS:
        match = re.search(pattern, code)
        if match:
            return code[:match.start()] + replacement + code[match.end():], code
    return None, code


def draw(args):
    rows = load_table()
    taken = {(row["file"], row["line"]) for row in rows}
    control, data = candidate_lines()
    control = [entry for entry in control if tuple(entry.split(":")) not in taken]
    data = [entry for entry in data if tuple(entry.split(":")) not in taken]
    with tempfile.NamedTemporaryFile("w", delete=False) as seed:
        seed.write(str(args.seed) * 4096)
    # A later draw that replaces removed rows names the class it restores
    control_count = {"both": args.count // 2, "control": args.count, "data": 0}[args.kind]
    picks = [("control", e) for e in shuf(control, control_count, seed.name)]
    picks += [("data", e) for e in shuf(data, args.count - control_count, seed.name)]
    os.unlink(seed.name)
    next_id = max((int(row["id"][1:]) for row in rows), default=0) + 1
    for kind, entry in picks:
        path, number = entry.split(":")
        with open(os.path.join(ROOT, path)) as handle:
            text = handle.readlines()[int(number) - 1].rstrip("\n")
        new, old = mutate(text)
        rows.append({"id": f"M{next_id:02d}", "file": path, "line": number, "class": kind,
                     "old": old.strip(), "new": new.strip(), "test": test_of(path)})
        next_id += 1
    save_table(rows)
    print(f"{len(picks)} rows added to {os.path.relpath(TABLE, ROOT)}")


def load_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def save_table(rows):
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w", newline="") as handle:
        handle.write("# Deliberate test bugs: each row is applied to a copy of the RTL, never to the product.\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def run_one(row, build):
    work = tempfile.mkdtemp(prefix=f"aby_{row['id']}_")
    try:
        for item in ("rtl", "dv", "include", "scripts", "Makefile"):
            source = os.path.join(ROOT, item)
            if os.path.isdir(source):
                shutil.copytree(source, os.path.join(work, item))
            else:
                shutil.copy(source, work)
        path = os.path.join(work, row["file"])
        with open(path) as handle:
            lines = handle.readlines()
        index = int(row["line"]) - 1
        if index >= len(lines) or row["old"] not in lines[index]:
            # The line may have moved since the draw; it is gone only if no
            # single line of the file still holds its text
            matches = [i for i, text in enumerate(lines) if row["old"] in text]
            if len(matches) != 1:
                return row, "line gone"
            index = matches[0]
        lines[index] = lines[index].replace(row["old"], row["new"], 1)
        with open(path, "w") as handle:
            handle.writelines(lines)
        result = subprocess.run(
            ["make", "--no-print-directory", "unit", f"BUILD={build}", f"TEST={row['test']}", "JOBS=2"],
            cwd=work, capture_output=True, text=True, timeout=1800)
        if result.returncode == 0:
            return row, "survived"
        binary = os.path.join(work, "build", build, f"unit_{row['test']}", "obj", f"Vtb_{row['test']}")
        if not os.path.exists(binary):
            return row, "build error"
        return row, "killed"
    except subprocess.TimeoutExpired:
        return row, "timeout"
    finally:
        shutil.rmtree(work, ignore_errors=True)


def run(args):
    rows = [row for row in load_table() if (not args.tests or row["test"] in args.tests.split(","))
            and (not args.ids or row["id"] in args.ids.split(","))]
    if not rows:
        print("no mutants selected")
        return 1
    waived = set(args.waived.split(",")) if args.waived else set()
    if len(waived) > 2:
        print("at most two mutants may be waived")
        return 1
    failures = 0
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, verdict in pool.map(lambda r: run_one(r, args.build), rows):
            note = " (waived)" if verdict != "killed" and row["id"] in waived else ""
            print(f"{row['id']}\t{row['test']}\t{verdict}{note}\t{row['file']}:{row['line']}")
            if verdict != "killed" and not note:
                failures += 1
    print(f"{len(rows)} mutants, {failures} not killed and not waived")
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", type=int, default=1)
    draw_parser.add_argument("--kind", choices=("both", "control", "data"), default="both")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--tests", default="")
    run_parser.add_argument("--ids", default="")
    run_parser.add_argument("--build", default="large")
    run_parser.add_argument("--jobs", type=int, default=4)
    run_parser.add_argument("--waived", default="")
    args = parser.parse_args()
    return draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main() or 0)
