#!/usr/bin/python3
# ============================================================================
# gen_zrf.py : stimulus and expected results for the z reference test
# ============================================================================
"""Writes stim.hex, exp.hex, rd.hex and counts.txt for tb_zrf."""

import math
import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import zrf_model as model  # noqa: E402

REC_W = 296
COUCH_LSB = 152
ZFAC_LSB = 184
FLAGS_LSB = 280
FLG_PRED_ONLY = 0
FLG_CRC_BAD = 6
FLG_COMMIT = 9
LAT = 17
LAT_OFF = 1

OP_RESET = 1
OP_LOAD = 2
OP_RECORD = 3
OP_WRITE = 4
OP_READ = 5
OP_SHADOW = 6


def put(word, lsb, width, value):
    mask = ((1 << width) - 1) << lsb
    return (word & ~mask) | ((value & ((1 << width) - 1)) << lsb)


def get(word, lsb, width):
    return (word >> lsb) & ((1 << width) - 1)


def scale_for(length_um):
    return int(round(4095 * (1 << 24) / length_um))


class Builder:
    def __init__(self, seed):
        self.rng = random.Random(seed)
        self.ops = []

    def add(self, **op):
        self.ops.append(op)

    def record(self, gap, couch, bad=False, commit=False):
        rec = self.rng.getrandbits(REC_W)
        flags = self.rng.getrandbits(16) & ~((1 << FLG_PRED_ONLY) | (1 << FLG_CRC_BAD)
                                             | (1 << FLG_COMMIT))
        if bad:
            flags |= (1 << FLG_PRED_ONLY) | (1 << FLG_CRC_BAD)
            couch = self.rng.getrandbits(32)
        if commit:
            flags |= 1 << FLG_COMMIT
        rec = put(rec, FLAGS_LSB, 16, flags)
        rec = put(rec, COUCH_LSB, 32, couch)
        self.add(op=OP_RECORD, gap=gap, rec=rec)

    def gap(self):
        return self.rng.choice([16, 16, 17, 21, 25])

    def helical(self, views, z0, step, bad_rate, commit_at=()):
        for k in range(views):
            z = int(round(z0 + k * step)) % (1 << 32)
            bad = self.rng.random() < bad_rate
            self.record(self.gap(), z, bad, k in commit_at)


def profile(rng):
    table = []
    for i in range(4096):
        value = 0x4000 + int(9000 * math.sin(i / 300.0) + 4000 * math.sin(i / 37.0))
        table.append(value & 0xFFFF)
    for i in range(1000, 1010):
        table[i] = 0xFFFF if i % 2 else 0
    table[0] = 0x1234
    table[4095] = 0xBEEF
    table[4094] = 0x0001
    return table


def build(seed, zref_on):
    b = Builder(seed)
    rng = b.rng
    b.add(op=OP_RESET, gap=1)
    b.add(op=OP_READ, gap=1, addr=7)
    for addr, data in enumerate(profile(rng)):
        b.add(op=OP_WRITE, gap=1, addr=addr, data=data)
    for addr in [0, 1, 999, 1000, 1001, 4094, 4095]:
        b.add(op=OP_READ, gap=1, addr=addr)
        b.add(op=OP_READ, gap=3, addr=addr)

    # helical scan, 50 um per view, scout of 1.2 m from -100 mm, d = 256
    b.add(op=OP_SHADOW, gap=1, origin=-100000, scale=scale_for(1200000))
    b.add(op=OP_LOAD, gap=1, lookahead=256)
    b.record(1, 0, bad=False)
    b.record(16, 50)
    b.record(16, 0, bad=True)
    b.record(16, 150)
    b.record(16, 200)
    # the review case: good at 0, bad, good at 100 keeps DZ at 50
    b.record(16, 0 + 250)
    b.record(16, 0, bad=True)
    b.record(16, 350)
    b.helical(600, 400, 50.0, 0.08)
    b.record(16, 0, bad=True)
    b.record(16, 0, bad=True)
    b.record(16, 0, bad=True)
    b.helical(300, 30600, 50.0, 0.0)

    # commit with a finer scale, then below the origin and past the end
    b.add(op=OP_SHADOW, gap=3, origin=20000, scale=scale_for(40000))
    b.helical(400, 45000, -60.0, 0.05, commit_at={5})
    b.add(op=OP_SHADOW, gap=3, origin=-(1 << 31), scale=0xFFFFFFFF)
    b.helical(200, -(1 << 31) + 7, 1.0, 0.05, commit_at={0})
    b.add(op=OP_SHADOW, gap=3, origin=(1 << 31) - 1, scale=0x00FFFFFF)
    b.helical(100, 5000, 3000.0, 0.0, commit_at={0})

    # reset with a record in flight, then a record in the first cycle
    b.add(op=OP_RESET, gap=5)
    b.record(1, 123456)
    b.add(op=OP_SHADOW, gap=20, origin=0, scale=scale_for(500000))
    b.add(op=OP_LOAD, gap=1, lookahead=1)
    b.helical(300, 250000, -1000.0, 0.1)
    b.add(op=OP_SHADOW, gap=3, origin=0, scale=(1 << 24) * 3)
    b.helical(200, 0, 7.3, 0.1, commit_at={100})
    b.add(op=OP_READ, gap=30, addr=4095)
    b.add(op=OP_RESET, gap=30)
    b.add(op=OP_READ, gap=1, addr=1)
    b.add(op=OP_READ, gap=5, addr=2)
    return b.ops


def run(ops, zref_on):
    m = model.ZrfModel(zref_on)
    lookahead = 1
    origin = scale = 0
    expected = []
    reads = []
    for index, op in enumerate(ops):
        kind = op["op"]
        if kind == OP_RESET:
            m.reset()
        elif kind == OP_SHADOW:
            origin, scale = op["origin"], op["scale"]
        elif kind == OP_LOAD:
            lookahead = op["lookahead"]
            m.load(origin, scale)
        elif kind == OP_WRITE:
            m.write(op["addr"], op["data"])
        elif kind == OP_READ:
            value = m.read(op["addr"])
            reads.append(0xFFFFFFFF if value is None else value)
        else:
            rec = op["rec"]
            flags = get(rec, FLAGS_LSB, 16)
            if (flags >> FLG_COMMIT) & 1:
                m.commit(origin, scale)
            good = not (flags >> FLG_PRED_ONLY) & 1
            couch, zfac = m.record(get(rec, COUCH_LSB, 32), good, lookahead)
            out = put(rec, COUCH_LSB, 32, couch)
            out = put(out, ZFAC_LSB, 16, zfac)
            lost = (index + 1 < len(ops) and ops[index + 1]["op"] == OP_RESET
                    and ops[index + 1]["gap"] <= (LAT if zref_on else LAT_OFF))
            if not lost:
                expected.append(out)
    return expected, reads


def main():
    folder = sys.argv[1]
    zref_on = int(sys.argv[2]) if len(sys.argv) > 2 else 1
    ops = build(1, zref_on)
    expected, reads = run(ops, zref_on)
    with open(os.path.join(folder, "stim.hex"), "w") as handle:
        for op in ops:
            word = op.get("rec", 0)
            word = put(word, 296, 16, op.get("lookahead", 0))
            word = put(word, 312, 32, op.get("origin", 0))
            word = put(word, 344, 32, op.get("scale", 0))
            word = put(word, 376, 12, op.get("addr", 0))
            word = put(word, 388, 16, op.get("data", 0))
            word = put(word, 404, 16, op["gap"])
            word = put(word, 420, 4, op["op"])
            handle.write("%108x\n" % word)
    with open(os.path.join(folder, "exp.hex"), "w") as handle:
        for word in expected:
            handle.write("%074x\n" % word)
    with open(os.path.join(folder, "rd.hex"), "w") as handle:
        for value in reads:
            handle.write("%08x\n" % value)
    with open(os.path.join(folder, "counts.txt"), "w") as handle:
        handle.write("%d %d %d\n" % (len(ops), len(expected), len(reads)))
    print("ops %d expected %d reads %d" % (len(ops), len(expected), len(reads)))


if __name__ == "__main__":
    main()
