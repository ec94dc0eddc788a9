#!/usr/bin/env python3
# ============================================================================
# check_memories.py : no RAM array above 4,096 bits in logic
# ============================================================================
"""Reads the memory list that the flow writes after elaboration (mem.json)
and fails on any array over 4,096 bits that has a write port. Read-only
arrays are constant ROMs, which synthesis maps to logic."""

import json
import sys

RAM_MAX_BITS = 4096


def main():
    path = sys.argv[1]
    with open(path) as handle:
        design = json.load(handle)

    failures = []
    roms = 0
    for module in design["modules"].values():
        for name, cell in module["cells"].items():
            if not cell["type"].startswith("$mem"):
                continue
            params = cell["parameters"]
            bits = int(params["SIZE"], 2) * int(params["WIDTH"], 2)
            if bits <= RAM_MAX_BITS:
                continue
            if int(params["WR_PORTS"], 2) == 0:
                roms += 1
            else:
                failures.append(f"{name} ({bits} bits)")

    if failures:
        for failure in failures:
            print(f"FAIL memory: RAM array in logic, {failure}")
        return 1
    print(f"PASS memories: no RAM array over {RAM_MAX_BITS} bits in logic, "
          f"{roms} larger ROMs mapped to logic")
    return 0


if __name__ == "__main__":
    sys.exit(main())
