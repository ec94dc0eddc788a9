#!/usr/bin/env python3
# ============================================================================
# summarize.py : test results and closing line
# ============================================================================
"""A test passes when its command exited 0 and its log holds a line starting
with PASS and no line starting with FAIL, %Error or an assertion report.
Anything else, including a missing log, is a failure."""

import pathlib
import re
import sys

BAD = re.compile(r"^(FAIL|%Error|%Fatal|.*Assertion failed|.*assertion failed)")


def known_issues(path):
    known = {}
    p = pathlib.Path(path)
    if not p.exists():
        return known
    for line in p.read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        name, _, reason = line.partition(" ")
        known[name] = reason.strip()
    return known


def verdict(results, name):
    log = results / f"{name}.log"
    rc_file = results / f"{name}.rc"
    if not log.exists() or not rc_file.exists():
        return False, "no result"
    rc = rc_file.read_text().strip()
    lines = log.read_text(errors="replace").splitlines()
    bad = [l for l in lines if BAD.match(l)]
    passed = any(l.startswith("PASS") for l in lines)
    if rc != "0":
        return False, f"exit {rc}" + (f": {bad[0][:100]}" if bad else "")
    if bad:
        return False, bad[0][:120]
    if not passed:
        return False, "no PASS line"
    return True, ""


def main():
    results = pathlib.Path(sys.argv[1])
    known = known_issues(sys.argv[2])
    names = sys.argv[3:]
    if not names:
        print("no tests defined")
        print("0 passed, 1 failed")
        return 1
    n_pass = n_fail = n_known = 0
    for name in names:
        ok, why = verdict(results, name)
        if ok:
            n_pass += 1
            note = " (listed as a known issue, now passes)" if name in known else ""
            print(f"PASSED  {name}{note}")
        elif name in known:
            n_known += 1
            print(f"KNOWN   {name}: {why} [{known[name]}]")
        else:
            n_fail += 1
            print(f"FAILED  {name}: {why}")
    if n_known:
        print(f"{n_known} tests failed as listed in dv/known_issues.txt")
    print(f"{n_pass} passed, {n_fail} failed")
    return 1 if n_fail else 0


if __name__ == "__main__":
    sys.exit(main())
