#!/usr/bin/env python3
# ============================================================================
# elab_check.py : Yosys elaboration and structural checks
# ============================================================================
"""Reads the whole design with Yosys (slang front end) and fails on a latch,
a combinational loop, an undriven net or a net with more than one driver.
Any Yosys error, or a report that cannot be found in the log, also fails."""

import argparse
import pathlib
import re
import subprocess
import sys


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--build", required=True)
    ap.add_argument("--filelist", required=True)
    ap.add_argument("--top", required=True)
    ap.add_argument("--params", nargs="*", default=[])
    args = ap.parse_args()

    build = pathlib.Path(args.build)
    build.mkdir(parents=True, exist_ok=True)
    tag = "minimum" if args.params else "default"
    log = build / f"elab_{tag}.log"
    params = " ".join(f"-G {p}" for p in args.params)

    script = "\n".join([
        f"read_slang --std 1364-2005 -f {args.filelist} --top {args.top} {params}",
        f"hierarchy -check -top {args.top}",
        "proc",
        "flatten",
        "opt_clean",
        "tee -o {} select -count t:$dlatch t:$adlatch t:$dlatchsr".format(build / f"latches_{tag}.txt"),
        "tee -o {} check".format(build / f"check_{tag}.txt"),
        "stat",
    ])
    (build / f"elab_{tag}.ys").write_text(script + "\n")
    result = subprocess.run(["yosys", "-q", "-l", str(log), "-s", str(build / f"elab_{tag}.ys")],
                            capture_output=True, text=True)
    if result.returncode != 0:
        print(result.stdout[-3000:])
        print(result.stderr[-3000:])
        print(f"FAIL elab {tag}: yosys exited {result.returncode}")
        return 1

    failures = []
    latch_text = (build / f"latches_{tag}.txt").read_text()
    m = re.search(r"(\d+)\s+objects", latch_text)
    if not m:
        failures.append("latch count not found in the log")
    elif int(m.group(1)) != 0:
        failures.append(f"{m.group(1)} latches")

    check_text = (build / f"check_{tag}.txt").read_text()
    if "Found and reported" not in check_text:
        failures.append("check summary not found in the log")
    else:
        m = re.search(r"Found and reported (\d+) problems", check_text)
        if m and int(m.group(1)) != 0:
            failures.append(f"{m.group(1)} problems from check")
    for pattern, what in [(r"found logic loop", "combinational loop"),
                          (r"multiple conflicting drivers", "multiply driven net"),
                          (r"is used but has no driver", "undriven net"),
                          (r"Drivers conflicting", "multiply driven net")]:
        if re.search(pattern, check_text, re.IGNORECASE):
            failures.append(what)

    if failures:
        print(check_text[-4000:])
        print(f"FAIL elab {tag}: " + ", ".join(sorted(set(failures))))
        return 1
    print(f"PASS elab {tag}: no latch, loop, undriven or multiply driven net")
    return 0


if __name__ == "__main__":
    sys.exit(main())
