#!/usr/bin/env python3
# ============================================================================
# latency.py : maximum frame latency over the top-level tests
# ============================================================================
"""Collects the latency lines of the top-level test logs and prints the
maximum, from the last sample beat of a view to the first byte of its
frame with the command link ready.

usage: latency.py RESULTS_FOLDER TEST...
"""

import os
import re
import sys

BOUND = 192
LINE = re.compile(r"^latency max (\d+) cycles over (\d+) views")
NONE = re.compile(r"^latency max none measured")


def main():
    folder, tests = sys.argv[1], sys.argv[2:]
    worst, worst_test, views, missing = -1, None, 0, []
    for name in tests:
        path = os.path.join(folder, name + ".log")
        found = False
        if os.path.exists(path):
            for line in open(path, errors="replace"):
                if NONE.match(line):
                    found = True
                m = LINE.match(line)
                if m:
                    found = True
                    views += int(m.group(2))
                    if int(m.group(1)) > worst:
                        worst, worst_test = int(m.group(1)), name
        if not found:
            missing.append(name)
    if missing:
        print("no latency measured in: " + " ".join(missing))
    if worst < 0:
        print("FAIL no latency measured in any top-level test")
        return 1
    print("latency max %d cycles over %d views, in %s (bound %d)" % (worst, views, worst_test, BOUND))
    if worst > BOUND:
        print("FAIL latency above the bound")
        return 1
    if missing:
        print("FAIL latency not measured in %d tests" % len(missing))
        return 1
    print("PASS latency")
    return 0


if __name__ == "__main__":
    sys.exit(main())
