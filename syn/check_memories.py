#!/usr/bin/env python3
"""Fail when a writable array over 4,096 bits was left to synthesis as flops."""
import json
import sys

LIMIT = 4096


def main():
    if len(sys.argv) != 2:
        print("usage: check_memories.py MEM_JSON", file=sys.stderr)
        return 2
    try:
        with open(sys.argv[1], encoding="utf-8") as handle:
            design = json.load(handle)
    except (OSError, ValueError) as error:
        print(f"FAIL memory check: {sys.argv[1]} does not read ({error})", file=sys.stderr)
        return 1

    failures = 0
    for module, body in design.get("modules", {}).items():
        for name, cell in body.get("cells", {}).items():
            if not cell["type"].startswith("$mem"):
                continue
            parameters = cell["parameters"]
            bits = int(parameters["WIDTH"], 2) * int(parameters["SIZE"], 2)
            writes = int(parameters["WR_PORTS"], 2)
            if bits > LIMIT and writes > 0:
                print(f"FAIL memory check: {module}/{name} is a {bits}-bit RAM outside aby_sram_1p")
                failures += 1
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
