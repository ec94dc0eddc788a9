#!/usr/bin/env python3
# ============================================================================
# run_crc.py : CRC step against zlib
# ============================================================================
"""Checks mbt_crc32_step alone: single steps from random registers, and
random packets folded from 0xFFFFFFFF, both against zlib.crc32."""

import argparse
import pathlib
import random
import subprocess
import sys
import zlib


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--work", required=True)
    ap.add_argument("--seed", type=int, default=3)
    ap.add_argument("sim", nargs=argparse.REMAINDER, help="testbench binary and its options")
    args = ap.parse_args()
    if args.sim and args.sim[0] == "--":
        args.sim = args.sim[1:]
    rng = random.Random(args.seed)
    work = pathlib.Path(args.work)
    work.mkdir(parents=True, exist_ok=True)

    vec, expected = [], []
    specials = [0, 0xFFFFFFFF, 0x80000000, 0x00000001, 0xEDB88320]
    steps = [(a, b) for a in specials for b in specials]
    steps += [(rng.randrange(1 << 32), rng.randrange(1 << 32)) for _ in range(5000)]
    steps += [(1 << i, 0) for i in range(32)] + [(0, 1 << i) for i in range(32)]
    for crc_in, data in steps:
        vec.append("V %08x %08x" % (crc_in, data))
        step = zlib.crc32(data.to_bytes(4, "little"), (~crc_in) & 0xFFFFFFFF)
        expected.append("V %08x" % ((~step) & 0xFFFFFFFF))
    for n in list(range(1, 40)) + [rng.randrange(1, 8198) for _ in range(30)] + [8197]:
        words = [rng.randrange(1 << 32) for _ in range(n)]
        for i, w in enumerate(words):
            vec.append("W %08x %x" % (w, 1 if i == n - 1 else 0))
        raw = b"".join(w.to_bytes(4, "little") for w in words)
        expected.append("P %08x" % (zlib.crc32(raw) & 0xFFFFFFFF))

    vec_path, out_path = work / "vec.txt", work / "out.txt"
    vec_path.write_text("\n".join(vec) + "\n")
    run = subprocess.run(args.sim + ["+vec=%s" % vec_path, "+out=%s" % out_path],
                         capture_output=True, text=True)
    sys.stdout.write(run.stdout + run.stderr)
    if run.returncode != 0 or "SIM_DONE" not in run.stdout:
        print("FAIL crc_step: simulation ended abnormally")
        return 1
    actual = out_path.read_text().splitlines()
    bad = [i for i, (e, a) in enumerate(zip(expected, actual)) if e != a]
    if len(actual) != len(expected):
        print("FAIL crc_step: %d results for %d expected" % (len(actual), len(expected)))
        return 1
    for i in bad[:10]:
        print("FAIL crc_step: entry %d expected %s got %s" % (i, expected[i], actual[i]))
    if bad:
        return 1
    print("PASS ing_crc_step: %d single steps and %d packets match zlib" % (
        len(steps), len(expected) - len(steps)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
