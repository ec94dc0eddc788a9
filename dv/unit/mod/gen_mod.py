#!/usr/bin/python3
# ============================================================================
# gen_mod.py : stimulus and expected results for the modulation tests
# ============================================================================
"""Writes the files of tb_mod (modes unit, off, ecg and ecg_off) or tb_mod_exp2
(mode exp2)."""

import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import mod_model as model  # noqa: E402

REC_W = 296
PANGLE_LSB = 100
ZFAC_LSB = 184
PPRED_LSB = 216
MAREQ_LSB = 232
FLAGS_LSB = 280
FLG_COMMIT = 9
FLG_ECG_REDUCED = 15
LAT = 17
WEIGHT_LSB = 440

OP_RESET = 1
OP_LOAD = 2
OP_RECORD = 3
OP_SHADOW = 6

FIELDS = [("ma_ref", 296, 16), ("gamma", 312, 16), ("p_ref", 328, 16),
          ("start", 344, 20), ("width", 364, 20), ("ramp", 384, 20),
          ("floor", 404, 16)]


def put(word, lsb, width, value):
    mask = ((1 << width) - 1) << lsb
    return (word & ~mask) | ((value & ((1 << width) - 1)) << lsb)


def get(word, lsb, width):
    return (word >> lsb) & ((1 << width) - 1)


class Builder:
    def __init__(self, seed):
        self.rng = random.Random(seed)
        self.ops = []

    def shadow(self, gap, **cfg):
        self.ops.append(dict(op=OP_SHADOW, gap=gap, cfg=cfg))

    def record(self, gap, ppred, zfac, pangle, commit=False, weight=model.ONE):
        rec = self.rng.getrandbits(REC_W)
        flags = self.rng.getrandbits(16) & ~(1 << FLG_COMMIT)
        if commit:
            flags |= 1 << FLG_COMMIT
        rec = put(rec, FLAGS_LSB, 16, flags)
        rec = put(rec, PPRED_LSB, 16, ppred)
        rec = put(rec, ZFAC_LSB, 16, zfac)
        rec = put(rec, PANGLE_LSB, 20, pangle)
        self.ops.append(dict(op=OP_RECORD, gap=gap, rec=rec, weight=weight))

    def gap(self):
        return self.rng.choice([16, 16, 17, 19, 23])

    def random_records(self, count, commit_at=(), weights=None):
        rng = self.rng
        for k in range(count):
            ppred = rng.choice([rng.getrandbits(16), rng.randint(0, 12000), 0, 0xFFFF])
            zfac = rng.choice([0x4000, rng.randint(0x2000, 0x8000), rng.getrandbits(16)])
            weight = weights() if weights else model.ONE
            self.record(self.gap(), ppred, zfac, rng.getrandbits(20), k in commit_at, weight)

    def window_edges(self, cfg):
        start, width, ramp = cfg["start"], cfg["width"], cfg["ramp"]
        points = [-2, -1, 0, 1, 2, ramp - 1, ramp, ramp + 1, width // 2 - 1, width // 2,
                  width // 2 + 1, width - ramp - 1, width - ramp, width - ramp + 1,
                  width - 2, width - 1, width, width + 1]
        for offset in points:
            angle = (start + offset) % (1 << 20)
            self.record(self.gap(), cfg["p_ref"], 0x4000, angle)
            self.record(self.gap(), self.rng.getrandbits(14), 0x5555, angle)


def build(seed):
    b = Builder(seed)
    rng = b.rng
    b.ops.append(dict(op=OP_RESET, gap=1))
    b.record(1, 5000, 0x4000, 77)

    cfg = dict(ma_ref=200 << 4, gamma=0x4000, p_ref=6144, start=(1 << 20) - 1000,
               width=40000, ramp=5000, floor=0x2666)
    b.shadow(20, **cfg)
    b.ops.append(dict(op=OP_LOAD, gap=1))
    b.window_edges(cfg)
    b.random_records(300)

    # a commit with gamma and floor above 1.0, saturating products
    cfg = dict(ma_ref=0xFFFF, gamma=0xFFFF, p_ref=0, start=12345, width=300000,
               ramp=100000, floor=0xFFFF)
    b.shadow(5, **cfg)
    b.record(16, 0xFFFF, 0xFFFF, 5, commit=True)
    b.record(16, 0, 0xFFFF, 5)
    b.window_edges(cfg)
    b.random_records(100)

    # exponent extremes
    cfg = dict(ma_ref=0x0800, gamma=0x8000, p_ref=0xFFFF, start=0, width=0,
               ramp=0, floor=0)
    b.shadow(5, **cfg)
    b.record(16, 0, 0x4000, 1, commit=True)
    for ppred in range(0, 0x10000, 0x400):
        b.record(16, ppred, 0x4000, rng.getrandbits(20))
    cfg = dict(ma_ref=0x0010, gamma=0x8000, p_ref=0, start=0, width=0, ramp=0, floor=0)
    b.shadow(5, **cfg)
    b.record(16, 0, 0x4000, 1, commit=True)
    for ppred in range(0, 0x10000, 0x400):
        b.record(16, ppred, 0x4000, rng.getrandbits(20))
    b.record(16, 0xFFFF, 0xFFFF, 0)

    # step window, ramps that meet, a one-count ramp
    for start, width, ramp, floor in [(1000, 5000, 0, 0x1000), (1 << 19, 7, 100, 0),
                                      ((1 << 20) - 3, 9, 1, 0x4000),
                                      ((1 << 20) - 50000, 100000, 20000, 0)]:
        cfg = dict(ma_ref=0x7FFF, gamma=0x2000, p_ref=4096, start=start, width=width,
                   ramp=ramp, floor=floor)
        b.shadow(5, **cfg)
        b.record(16, 4096, 0x4000, start, commit=True)
        b.window_edges(cfg)

    # exact binary fractions of an even ramp
    # Each distance makes one divider step land exactly on the ramp width, where
    # the quotient bit must be set and the remainder cleared.
    cfg = dict(ma_ref=0xFFFF, gamma=0x4000, p_ref=0x2000, start=5000, width=100000,
               ramp=24000, floor=0)
    b.shadow(5, **cfg)
    b.record(16, cfg["p_ref"], 0x4000, cfg["start"], commit=True)
    for edge in (12000, 6000, 18000, 3000, 15000, 375):
        for offset in (edge, cfg["width"] - edge):
            b.record(16, cfg["p_ref"], 0x4000, cfg["start"] + offset)

    # reset with records in flight, then a record in the first cycle
    b.random_records(20)
    b.ops.append(dict(op=OP_RESET, gap=6))
    b.record(1, 4096, 0x4000, 0)
    cfg = dict(ma_ref=150 << 4, gamma=0x6000, p_ref=8000, start=200000, width=150000,
               ramp=30000, floor=0x4000)
    b.shadow(20, **cfg)
    b.ops.append(dict(op=OP_LOAD, gap=1))
    b.random_records(300, commit_at={150})
    b.ops.append(dict(op=OP_RESET, gap=40))
    return b.ops


# ECG weights: zero, one step, floor weights, one step below 1.0 and 1.0
ECG_WEIGHTS = [0, 1, 0x0CCD, 0x1000, 0x2000, 0x2666, 0x4000, 0x6000, 0x7FFF, 0x8000]

# Weights above 1.0 cannot come from the ECG unit and must act as 1.0.
ECG_ABOVE_ONE = [0x8001, 0xC000, 0xFFFF]


def build_ecg(seed):
    b = Builder(seed)
    rng = b.rng
    b.ops.append(dict(op=OP_RESET, gap=1))
    b.record(1, 5000, 0x4000, 77, weight=0)

    cfg = dict(ma_ref=200 << 4, gamma=0x4000, p_ref=6144, start=(1 << 20) - 1000,
               width=40000, ramp=5000, floor=0x2666)
    b.shadow(20, **cfg)
    b.ops.append(dict(op=OP_LOAD, gap=1))

    # every listed weight on a fixed record, inside and outside the organ sector
    for weight in ECG_WEIGHTS + ECG_ABOVE_ONE:
        for angle in (cfg["start"] + cfg["width"] // 2, cfg["start"] + cfg["ramp"] // 2, 1 << 19):
            b.record(b.gap(), cfg["p_ref"], 0x4000, angle % (1 << 20), weight=weight)
            b.record(b.gap(), rng.getrandbits(16), rng.getrandbits(16), angle % (1 << 20),
                     weight=weight)

    # random weights, mostly at or below 1.0
    def mixed():
        return rng.choice([rng.randint(0, model.ONE), rng.choice(ECG_WEIGHTS),
                           rng.randint(0, 0xFFFF)])
    b.random_records(300, weights=mixed)

    # saturating products and large exponents with small weights
    cfg = dict(ma_ref=0xFFFF, gamma=0x8000, p_ref=0, start=12345, width=300000,
               ramp=100000, floor=0)
    b.shadow(5, **cfg)
    b.record(16, 0xFFFF, 0xFFFF, 5, commit=True, weight=0x4000)
    for weight in ECG_WEIGHTS + ECG_ABOVE_ONE:
        b.record(16, 0xFFFF, 0xFFFF, 5, weight=weight)
        b.record(16, 0x8000, 0xFFFF, 1 << 19, weight=weight)
    b.random_records(100, weights=lambda: rng.randint(0, model.ONE))

    # reset with records in flight, then a reduced record in the first cycle
    b.random_records(20, weights=lambda: rng.randint(0, model.ONE - 1))
    b.ops.append(dict(op=OP_RESET, gap=6))
    b.record(1, 4096, 0x4000, 0, weight=0x1000)
    cfg = dict(ma_ref=150 << 4, gamma=0x6000, p_ref=8000, start=200000, width=150000,
               ramp=30000, floor=0x4000)
    b.shadow(20, **cfg)
    b.ops.append(dict(op=OP_LOAD, gap=1))
    b.random_records(200, commit_at={100}, weights=mixed)
    b.ops.append(dict(op=OP_RESET, gap=40))
    return b.ops


def run(ops, window_on):
    cfg = {name: 0 for name, _, _ in FIELDS}
    shadow = dict(cfg)
    expected = []
    for index, op in enumerate(ops):
        kind = op["op"]
        if kind == OP_RESET:
            cfg = {name: 0 for name, _, _ in FIELDS}
        elif kind == OP_SHADOW:
            shadow = dict(op["cfg"])
        elif kind == OP_LOAD:
            cfg = dict(shadow)
        elif kind == OP_RECORD:
            rec = op["rec"]
            if (get(rec, FLAGS_LSB, 16) >> FLG_COMMIT) & 1:
                cfg = dict(shadow)
            value = model.request(get(rec, PPRED_LSB, 16), get(rec, ZFAC_LSB, 16),
                                  get(rec, PANGLE_LSB, 20), cfg, window_on, op["weight"])
            out = put(rec, MAREQ_LSB, 16, value)
            out = put(out, FLAGS_LSB + FLG_ECG_REDUCED, 1, model.ecg_reduced(op["weight"]))
            lost = (index + 1 < len(ops) and ops[index + 1]["op"] == OP_RESET
                    and ops[index + 1]["gap"] <= LAT)
            if not lost:
                expected.append(out)
    return expected


def write_unit(folder, window_on, ecg):
    ops = build_ecg(3) if ecg else build(1)
    expected = run(ops, window_on)
    with open(os.path.join(folder, "stim.hex"), "w") as handle:
        for op in ops:
            word = op.get("rec", 0)
            for name, lsb, width in FIELDS:
                word = put(word, lsb, width, op.get("cfg", {}).get(name, 0))
            word = put(word, 420, 16, op["gap"])
            word = put(word, 436, 4, op["op"])
            word = put(word, WEIGHT_LSB, 16, op.get("weight", 0))
            handle.write("%116x\n" % word)
    with open(os.path.join(folder, "exp.hex"), "w") as handle:
        for word in expected:
            handle.write("%074x\n" % word)
    with open(os.path.join(folder, "counts.txt"), "w") as handle:
        handle.write("%d %d\n" % (len(ops), len(expected)))
    saturated = sum(1 for word in expected if get(word, MAREQ_LSB, 16) == 0xFFFF)
    zero = sum(1 for word in expected if get(word, MAREQ_LSB, 16) == 0)
    reduced = sum(1 for word in expected if get(word, FLAGS_LSB + FLG_ECG_REDUCED, 1))
    print("ops %d expected %d saturated %d zero %d ECG reduced %d"
          % (len(ops), len(expected), saturated, zero, reduced))


def write_exp2(folder):
    """Grid with both ends of every segment at every integer part."""
    rng = random.Random(2)
    grid = []
    for i in range(-24, 24):
        for s in range(64):
            for r in (0, 1, 512, 1022, 1023):
                grid.append(i * 65536 + s * 1024 + r)
    grid += [rng.randint(-24 * 65536, 24 * 65536 - 1) for _ in range(4000)]
    with open(os.path.join(folder, "grid.hex"), "w") as handle:
        for x in grid:
            m, i = model.exp2(x)
            handle.write("%06x%04x%02x\n" % (x & 0x3FFFFF, m, i & 0x3F))
    with open(os.path.join(folder, "counts.txt"), "w") as handle:
        handle.write("%d\n" % len(grid))
    print("grid %d" % len(grid))


def main():
    folder = sys.argv[1]
    mode = sys.argv[2]
    if mode == "exp2":
        write_exp2(folder)
    else:
        write_unit(folder, mode in ("unit", "ecg"), mode.startswith("ecg"))


if __name__ == "__main__":
    main()
