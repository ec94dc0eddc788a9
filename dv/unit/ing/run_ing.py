#!/usr/bin/env python3
# ============================================================================
# run_ing.py : ingest test cases, simulation and comparison
# ============================================================================
"""Builds the stimulus of one ingest case, runs the testbench binary on it
and compares its log with the reference model line by line."""

import argparse
import bisect
import pathlib
import random
import subprocess
import sys
import zlib

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import ing_model  # noqa: E402
from ing_model import Inputs  # noqa: E402

TAIL = 40
MIN_BEATS = ing_model.MIN_BEATS


# ----------------------------------------------------------------------------
# Stimulus builder
# ----------------------------------------------------------------------------
class Stim:
    def __init__(self, nch, nrg, seed):
        self.rows = []
        self.nch, self.nrg = nch, nrg
        self.en = 0
        self.rng = random.Random(seed)

    def cyc(self, **kw):
        args = dict(en=self.en, nch=self.nch, nrg=self.nrg)
        args.update(kw)
        self.rows.append(Inputs(**args))

    def idle(self, n=1, **kw):
        for _ in range(n):
            self.cyc(**kw)

    def reset(self, n=3):
        for _ in range(n):
            self.cyc(rst=0)

    def write_table(self, table):
        for addr, word in sorted(table.items()):
            self.cyc(req=1, we=1, addr=addr, wdata=word)

    def read_table(self, addrs):
        for addr in addrs:
            self.cyc(req=1, we=0, addr=addr)
            self.idle(self.rng.randrange(0, 3))

    def send(self, words, gap=0.0, tlast_at=None, timeout_at=None, en_at=None, gap_at=None):
        """Sends words as one packet. tlast_at is the beat index carrying TLAST
        (default the last word); timeout_at pulses the view timeout in the
        cycle of that beat; en_at maps beat index to a new enable level."""
        if tlast_at is None:
            tlast_at = len(words) - 1
        for i, w in enumerate(words):
            if gap_at is not None and i in gap_at:
                self.idle(gap_at[i])
            while gap and self.rng.random() < gap:
                self.cyc()
            if en_at and i in en_at:
                self.en = en_at[i]
            self.cyc(tv=1, td=w, tl=1 if i == tlast_at else 0,
                     to=1 if timeout_at == i else 0)
            if i == tlast_at:
                break

    def write(self, path):
        with open(path, "w") as f:
            for x in self.rows:
                f.write("%x %x %x %x %x %x %x %x %x %x %x %x\n" % (
                    x.rst, x.en, x.to, x.tv, x.tl, x.td, x.req, x.we, x.addr,
                    x.wdata, x.nch, x.nrg))


def view_words(rng, nch, nrg, number, crc_flip=None, i0=None, upper=False, samples=None):
    top = (lambda: rng.randrange(256) << 24) if upper else (lambda: 0)
    angle = rng.randrange(1 << 20) | (rng.randrange(1 << 12) << 20 if upper else 0)
    header = [number & 0xFFFFFFFF, angle, rng.randrange(1 << 32),
              (rng.randrange(1 << 24) if i0 is None else i0) | top()]
    if samples is None:
        samples = [rng.randrange(1 << 24) | top() for _ in range(nch * nrg)]
    words = header + list(samples)
    crc = zlib.crc32(b"".join(w.to_bytes(4, "little") for w in words)) & 0xFFFFFFFF
    words.append(crc)
    if crc_flip is not None:
        pos, bit = crc_flip
        words[pos] ^= 1 << bit
    return words


def random_table(rng, nch, nrg, bad=0.0):
    table = {}
    for rg in range(nrg):
        for ch in range(nch):
            mask = 1 if rng.random() < bad else 0
            offset = rng.randrange(1 << 15)
            gain = rng.randrange(1 << 16)
            table[rg * 1024 + ch] = (mask << 31) | (offset << 16) | gain
    return table


# ----------------------------------------------------------------------------
# Cases
# ----------------------------------------------------------------------------
def case_crc(s):
    """Random good views with upper bits set, then one bit flipped at every
    position: every header word, every sample and the trailer."""
    rng = s.rng
    s.reset()
    s.write_table(random_table(rng, s.nch, s.nrg, 0.1))
    s.en = 1
    for v in range(40):
        s.send(view_words(rng, s.nch, s.nrg, v, upper=True))
    length = 5 + s.nch * s.nrg
    for pos in range(length):
        s.send(view_words(rng, s.nch, s.nrg, 100 + pos, upper=True,
                          crc_flip=(pos, rng.randrange(32))))
    s.idle(TAIL)


def case_full(s):
    """Largest geometry, views back to back with no gap at all."""
    rng = s.rng
    s.reset()
    s.write_table(random_table(rng, s.nch, s.nrg, 0.05))
    s.en = 1
    for v in range(4):
        flip = (4 + rng.randrange(s.nch * s.nrg), 3) if v == 2 else None
        s.send(view_words(rng, s.nch, s.nrg, v, crc_flip=flip))
    s.idle(TAIL)


def case_small(s):
    """Smallest geometry, 21-beat views back to back."""
    rng = s.rng
    s.reset()
    s.write_table(random_table(rng, s.nch, s.nrg, 0.2))
    s.en = 1
    for v in range(400):
        flip = (rng.randrange(21), rng.randrange(32)) if v % 37 == 5 else None
        s.send(view_words(rng, s.nch, s.nrg, v, crc_flip=flip))
    s.idle(TAIL)


def case_bubbles(s):
    """Gaps in TVALID inside and between packets."""
    rng = s.rng
    s.reset()
    s.write_table(random_table(rng, s.nch, s.nrg, 0.15))
    s.en = 1
    for v in range(30):
        s.send(view_words(rng, s.nch, s.nrg, v), gap=0.4)
        s.idle(rng.randrange(0, 6))
    # long pause before the trailer and before the last sample
    words = view_words(rng, s.nch, s.nrg, 99)
    s.send(words, gap_at={len(words) - 1: 30, len(words) - 2: 17})
    s.idle(TAIL)


def case_framing(s):
    rng = s.rng
    nch, nrg = s.nch, s.nrg
    full = 5 + nch * nrg
    s.reset()
    s.write_table(random_table(rng, nch, nrg, 0.1))
    s.en = 1

    def pkt(n):
        w = view_words(rng, nch, nrg, rng.randrange(1 << 32))
        while len(w) < n:
            w.append(rng.randrange(1 << 32))
        return w

    # runt stream, TLAST on every header beat included
    for n in range(1, 21):
        s.send(pkt(n), tlast_at=n - 1)
    s.send(pkt(full))
    # early and late TLAST
    for n in (21, 22, 30, full - 1):
        s.send(pkt(full), tlast_at=n - 1)
    for n in (full + 1, full + 9):
        s.send(pkt(n), tlast_at=n - 1)
    s.send(pkt(full), gap=0.3)
    # view timeout: as a runt, as a framing error, past the trailer
    s.send(pkt(full), timeout_at=10)
    s.send(pkt(full), timeout_at=20)
    s.send(pkt(full), timeout_at=21)
    s.send(pkt(full), timeout_at=25, gap=0.2)
    s.send(pkt(full + 10), timeout_at=full + 4)
    # timeout on the TLAST beat itself, and on the first beat of a packet
    s.send(pkt(full), timeout_at=full - 1)
    s.send(pkt(full), timeout_at=0)
    # timeout in a gap of a packet, and when idle
    s.send(pkt(full), gap_at={30: 3})
    s.rows[-8].to = 1
    s.idle(3, to=1)
    # packets started while disabled
    s.en = 0
    s.send(pkt(full), en_at={12: 1})
    s.en = 0
    s.send(pkt(full))
    s.send(pkt(full), timeout_at=5)
    s.en = 1
    # disable in mid-view: still accepted
    s.send(pkt(full), en_at={7: 0})
    s.en = 1
    s.send(pkt(full))
    # enable in the cycle of the first beat and disable right after
    s.en = 0
    s.idle(2)
    s.send(pkt(full), en_at={0: 1, 1: 0})
    s.en = 1
    s.send(pkt(full), tlast_at=3)
    s.send(pkt(full))
    s.idle(TAIL)


def case_badch(s):
    rng = s.rng
    nch, nrg = s.nch, s.nrg
    s.reset()

    def table_with(bad):
        t = random_table(rng, nch, nrg, 0.0)
        for rg, ch in bad:
            t[rg * 1024 + ch] |= 1 << 31
        return t

    patterns = [
        # edges and edge pairs
        [(0, 0), (1, nch - 1), (2, 0), (2, 1), (3, nch - 2), (3, nch - 1)],
        # adjacent pair, triple, whole row group, all but one
        [(0, 5), (0, 6), (0, 8), (0, 9), (0, 10)] + [(1, c) for c in range(nch)]
        + [(2, c) for c in range(nch) if c != 7],
        # whole first and second row group: previous output and I0
        [(0, c) for c in range(nch)] + [(1, c) for c in range(nch)] + [(3, 3)],
        # random dense
        [(rg, c) for rg in range(nrg) for c in range(nch) if rng.random() < 0.5],
    ]
    for n, bad in enumerate(patterns):
        s.en = 0
        s.idle(2)
        s.write_table(table_with(bad))
        s.en = 1
        s.send(view_words(rng, nch, nrg, 10 * n))
        s.send(view_words(rng, nch, nrg, 10 * n + 1), gap=0.5)
        s.send(view_words(rng, nch, nrg, 10 * n + 2, i0=0))
        # cut inside a row group on a bad channel by TLAST and by a timeout
        s.send(view_words(rng, nch, nrg, 10 * n + 3), tlast_at=4 + nch + 6)
        s.send(view_words(rng, nch, nrg, 10 * n + 4), timeout_at=4 + 5, gap=0.3)
        s.send(view_words(rng, nch, nrg, 10 * n + 5), timeout_at=4 + 2 * nch + 9)
    s.idle(TAIL)


def case_reset(s):
    rng = s.rng
    nch, nrg = s.nch, s.nrg
    full = 5 + nch * nrg
    table = random_table(rng, nch, nrg, 0.2)
    s.reset()
    # table access in the first cycle after reset
    s.cyc(req=1, we=1, addr=3, wdata=table[3])
    s.write_table(table)
    s.en = 1
    for cut, keep_en in ((2, 1), (9, 1), (full - 1, 0), (full - 2, 1), (20, 0)):
        words = view_words(rng, nch, nrg, cut)
        s.send(words, tlast_at=cut - 1 if cut > 0 else 0)
        # the packet continues after reset: its remainder is a packet of its own
        s.rows[-1].tl = 0
        s.reset(2)
        s.en = keep_en
        s.send(words[cut:])
        s.en = 1
        s.send(view_words(rng, nch, nrg, 500 + cut))
    # reset in the record cycle and with a table read in flight
    s.send(view_words(rng, nch, nrg, 900))
    s.reset(1)
    s.en = 0
    s.cyc(req=1, we=0, addr=5)
    s.reset(1)
    s.cyc(req=1, we=0, addr=6)
    s.idle(3)
    # a beat in the first cycle after reset, block enabled at once
    s.reset(2)
    s.en = 1
    s.send(view_words(rng, nch, nrg, 1000))
    s.send(view_words(rng, nch, nrg, 1001))
    s.idle(TAIL)


def case_table(s):
    rng = s.rng
    nch, nrg = s.nch, s.nrg
    s.reset()
    table = random_table(rng, nch, nrg, 0.05)
    # extremes: zero gain, largest gain, offset above every raw value
    table[0] = (0 << 16) | 0xFFFF
    table[1] = (0x7FFF << 16) | 0x4000
    table[2] = (0 << 16) | 0x0000
    table[3] = (0 << 16) | 0x2000
    table[1024 + 5] = (100 << 16) | 0x8000
    s.write_table(table)
    s.read_table(sorted(table)[::3])
    s.en = 1
    for v in range(12):
        samples = [rng.randrange(1 << 24) for _ in range(nch * nrg)]
        samples[0] = (1 << 24) - 1 if v % 2 else rng.randrange(1 << 24)
        samples[1] = rng.randrange(0x7FFF)
        samples[3] = 2 * rng.randrange(1 << 23) + 1  # gain 0.5 on odd: a tie
        s.send(view_words(rng, nch, nrg, v, samples=samples))
    s.en = 0
    s.idle(3)
    for addr in rng.sample(sorted(table), 20):
        table[addr] = rng.randrange(1 << 32)
        s.cyc(req=1, we=1, addr=addr, wdata=table[addr])
        s.cyc(req=1, we=0, addr=addr)
    s.en = 1
    for v in range(3):
        s.send(view_words(rng, nch, nrg, 50 + v))
    s.idle(TAIL)


def case_wrap(s):
    """Sequence number wrap at 2^16, with views back to back."""
    rng = s.rng
    s.reset()
    s.write_table(random_table(rng, s.nch, s.nrg, 0.1))
    s.en = 1
    for v in range((1 << 16) + 4):
        s.send(view_words(rng, s.nch, s.nrg, v))
    s.idle(TAIL)


def case_spacing(s):
    """Closes at their tightest spacing with the geometry held. Back-to-back
    21-beat views at 16 x 1 close 20 cycles after the previous record and 21
    after the previous CLOSE. After the stream has drained, back-to-back
    views at 16 x 2 cut by TLAST on their 21st beat close in the cycle after
    it, again 21 cycles apart."""
    rng = s.rng
    s.reset()
    s.nrg = 2
    s.write_table(random_table(rng, s.nch, s.nrg, 0.1))
    s.en = 1
    s.nrg = 1
    for v in range(16):
        s.send(view_words(rng, s.nch, s.nrg, v))
    s.idle(TAIL)
    s.nrg = 2
    for v in range(16):
        s.send(view_words(rng, s.nch, s.nrg, 100 + v), tlast_at=MIN_BEATS - 1)
    s.send(view_words(rng, s.nch, s.nrg, 200))
    s.idle(TAIL)


CASES = {
    "crc": (16, 2, case_crc),
    "full": (1024, 8, case_full),
    "small": (16, 1, case_small),
    "bubbles": (40, 3, case_bubbles),
    "framing": (16, 2, case_framing),
    "badch": (16, 4, case_badch),
    "reset": (16, 2, case_reset),
    "table": (64, 8, case_table),
    "wrap": (16, 1, case_wrap),
    "spacing": (16, 1, case_spacing),
}

# Cases that must reach the tightest close spacings with NCH and NRG held, in
# cycles: CLOSE after CLOSE, and CLOSE after the previous record
TIGHT_CLOSE = {"small": (21, 20), "spacing": (21, 20)}


# ----------------------------------------------------------------------------
# Run and compare
# ----------------------------------------------------------------------------
def close_spacing(lines):
    """Smallest distance of a CLOSE token to the CLOSE token and to the record
    before it, in cycles. CLOSE is on the stream TOK_LAT cycles after its
    token."""
    closes = sorted(int(l.split()[1]) - ing_model.TOK_LAT for l in lines
                    if l.startswith("S ") and int(l.split()[2]) == ing_model.KIND_CLOSE)
    records = sorted(int(l.split()[1]) for l in lines if l.startswith("R "))
    after_close = min((b - a for a, b in zip(closes, closes[1:])), default=None)
    after_record = min((c - records[bisect.bisect_left(records, c) - 1] for c in closes
                        if bisect.bisect_left(records, c) > 0), default=None)
    return after_close, after_record


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--case", required=True, choices=sorted(CASES))
    ap.add_argument("--work", required=True)
    ap.add_argument("--seed", type=int, default=1)
    ap.add_argument("sim", nargs=argparse.REMAINDER, help="testbench binary and its options")
    args = ap.parse_args()
    if args.sim and args.sim[0] == "--":
        args.sim = args.sim[1:]

    nch, nrg, build = CASES[args.case]
    work = pathlib.Path(args.work)
    work.mkdir(parents=True, exist_ok=True)
    stim = Stim(nch, nrg, args.seed)
    build(stim)
    stim_path = work / "stim.txt"
    out_path = work / "out.txt"
    stim.write(stim_path)

    expected = [l for l in ing_model.IngModel().run(stim.rows)
                if int(l.split()[1]) < len(stim.rows)]

    run = subprocess.run(args.sim + ["+stim=%s" % stim_path, "+out=%s" % out_path],
                         capture_output=True, text=True)
    sys.stdout.write(run.stdout)
    sys.stdout.write(run.stderr)
    if run.returncode != 0 or "SIM_DONE" not in run.stdout:
        print("FAIL %s: simulation ended abnormally (exit %d)" % (args.case, run.returncode))
        return 1

    actual = out_path.read_text().splitlines()
    errors = ing_model.compare(expected, actual)
    if args.case in TIGHT_CLOSE:
        wanted = TIGHT_CLOSE[args.case]
        reached = close_spacing(expected)
        if reached != wanted:
            errors.append("stimulus reaches close spacings %s, not %s" % (reached, wanted))
        print("close spacing in the log: %s cycles after a CLOSE, %s after a record" %
              close_spacing(actual))
    for e in errors:
        print("FAIL %s: %s" % (args.case, e))
    if errors:
        return 1
    kinds = {}
    for l in expected:
        kinds[l[0]] = kinds.get(l[0], 0) + 1
    print("PASS ing_%s: %d cycles, %d lines matched (%s)" % (
        args.case, len(stim.rows), len(expected),
        ", ".join("%s=%d" % kv for kv in sorted(kinds.items()))))
    return 0


if __name__ == "__main__":
    sys.exit(main())
