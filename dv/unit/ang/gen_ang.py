#!/usr/bin/python3
# ============================================================================
# gen_ang.py : stimulus and expected records for the angle test
# ============================================================================
"""Writes stim.hex and exp.hex for tb_ang into the given folder."""

import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import ang_model as model  # noqa: E402

REC_W = 296
ANGLE_LSB = 80
VIEW_LSB = 16
TARGET_LSB = 48
PANGLE_LSB = 100
PSIN_LSB = 120
PCOS_LSB = 136
FLAGS_LSB = 280

OP_RESET = 1
OP_LOAD = 2
OP_RECORD = 3

CTRL_ARM = 1
CTRL_CANCEL = 2
CTRL_STICKY_ON = 3
CTRL_STICKY_OFF = 4

LAT = 10
FLG_CRC_BAD = 6
FLG_FRAME_ERR = 7


def put(word, lsb, width, value):
    mask = ((1 << width) - 1) << lsb
    return (word & ~mask) | ((value & ((1 << width) - 1)) << lsb)


def get(word, lsb, width):
    return (word >> lsb) & ((1 << width) - 1)


class Builder:
    def __init__(self, seed):
        self.rng = random.Random(seed)
        self.ops = []

    def reset(self, gap):
        self.ops.append(dict(op=OP_RESET, gap=gap))

    def load(self, gap, nviews, lookahead):
        self.ops.append(dict(op=OP_LOAD, gap=gap, nom=(1 << 32) // nviews,
                             lookahead=lookahead))

    def record(self, gap, view, angle, bad=0, ctrl=0):
        rec = self.rng.getrandbits(REC_W)
        rec = put(rec, VIEW_LSB, 32, view)
        rec = put(rec, ANGLE_LSB, 20, angle)
        flags = self.rng.getrandbits(16)
        flags &= ~((1 << 0) | (1 << 6) | (1 << 7))
        if bad == 1:
            flags |= (1 << 0) | (1 << FLG_CRC_BAD)
        elif bad == 2:
            flags |= (1 << 0) | (1 << FLG_FRAME_ERR)
        rec = put(rec, FLAGS_LSB, 16, flags)
        self.ops.append(dict(op=OP_RECORD, gap=gap, rec=rec, ctrl=ctrl))

    def gap(self):
        return self.rng.choice([16, 16, 17, 18, 21, 21, 24, 33])

    def scan(self, views, view0, angle0, step, bad_rate, actions=None,
             bad_at=(), backward_at=(), run_at=None):
        """Views with a true step in counts (float), with jitter."""
        actions = actions or {}
        rng = self.rng
        for k in range(views):
            true_angle = int(round(angle0 + k * step + rng.uniform(-2, 2)))
            angle = true_angle % (1 << 20)
            if k in backward_at:
                angle = (angle - 2000) % (1 << 20)
            bad = 0
            if rng.random() < bad_rate or k in bad_at:
                bad = rng.choice([1, 1, 2])
            if run_at and run_at[0] <= k < run_at[0] + run_at[1]:
                bad = 1
            view = (view0 + k) % (1 << 32)
            if bad:
                angle = rng.getrandbits(20)
                view = rng.getrandbits(32)
            self.record(self.gap(), view, angle, bad, actions.get(k, 0))

    def boundary_views(self, views, angle0, step):
        out = []
        for k in range(1, views):
            if int(angle0 + k * step) >> 20 != int(angle0 + (k - 1) * step) >> 20:
                out.append(k)
        return out


def run(ops):
    """Returns the expected output records and the stimulus words."""
    ang = model.AngModel()
    armed = False
    sticky = False
    block = False
    lookahead = 1
    expected = []
    attaches = 0
    for index, op in enumerate(ops):
        if op["op"] == OP_RESET:
            ang = model.AngModel()
            armed = sticky = block = False
            continue
        if op["op"] == OP_LOAD:
            ang.load(op["nom"])
            lookahead = op["lookahead"]
            continue
        ctrl = op["ctrl"]
        if ctrl == CTRL_ARM:
            armed = True
        elif ctrl == CTRL_CANCEL:
            armed = False
        elif ctrl == CTRL_STICKY_ON:
            sticky = True
            armed = True
        elif ctrl == CTRL_STICKY_OFF:
            sticky = False
            armed = False
        if not armed:
            block = False
        rec = op["rec"]
        flags = get(rec, FLAGS_LSB, 16)
        view, angle, target, pangle, sin2, cos2, rot = ang.record(
            get(rec, VIEW_LSB, 32), get(rec, ANGLE_LSB, 20), flags, lookahead)
        commit = rot and armed and not block
        if commit:
            attaches += 1
            if sticky:
                block = True
            else:
                armed = False
        out = rec
        out = put(out, VIEW_LSB, 32, view)
        out = put(out, ANGLE_LSB, 20, angle)
        out = put(out, TARGET_LSB, 32, target)
        out = put(out, PANGLE_LSB, 20, pangle)
        out = put(out, PSIN_LSB, 16, sin2)
        out = put(out, PCOS_LSB, 16, cos2)
        flags = (flags & ~((1 << 8) | (1 << 9))) | (int(rot) << 8) | (int(commit) << 9)
        out = put(out, FLAGS_LSB, 16, flags)
        lost = (index + 1 < len(ops) and ops[index + 1]["op"] == OP_RESET
                and ops[index + 1]["gap"] <= LAT)
        if not lost:
            expected.append(out)
    return expected, attaches


def build(seed):
    b = Builder(seed)

    # segment A: nominal 1,200 views, true rotation 1,187.3 views, d = 1
    b.reset(0)
    b.record(1, 5, 1000)
    b.load(20, 1200, 1)
    step = (1 << 20) / 1187.3
    angle0 = 1000.0
    views = 4900
    edges = b.boundary_views(views, angle0, step)
    actions = {1000: CTRL_ARM, 2000: CTRL_ARM, 2100: CTRL_CANCEL,
               2700: CTRL_STICKY_ON, 4850: CTRL_STICKY_OFF}
    b.scan(views, 100, angle0, step, 0.03, actions=actions,
           bad_at={edges[0], edges[2] + 1, edges[2] - 1},
           backward_at={2900}, run_at=(edges[1] - 20, 45))

    # segment B: reset with a record in flight, d = 256, N = 600
    b.reset(4)
    b.record(1, 77, 5)
    b.load(20, 600, 256)
    b.record(1, 0xFFFF_FFF0, 0xFFFF, bad=1)
    b.scan(1700, 0xFFFF_FFF1, 900000.0, (1 << 20) / 600.0, 0.05,
           actions={700: CTRL_ARM, 1300: CTRL_ARM})

    # segment C: reset after the last record left, d = 128, N = 4,800
    b.reset(30)
    b.load(1, 4800, 128)
    b.scan(5400, 1 << 20, 524288.0, (1 << 20) / 4811.0, 0.02,
           actions={2000: CTRL_ARM})
    b.reset(40)
    return b.ops


def main():
    folder = sys.argv[1]
    seed = int(sys.argv[2]) if len(sys.argv) > 2 else 1
    ops = build(seed)
    expected, attaches = run(ops)
    with open(os.path.join(folder, "stim.hex"), "w") as handle:
        for op in ops:
            word = op.get("rec", 0)
            word = put(word, 296, 16, op.get("lookahead", 0))
            word = put(word, 312, 32, op.get("nom", 0))
            word = put(word, 344, 8, op.get("ctrl", 0))
            word = put(word, 352, 16, op["gap"])
            word = put(word, 368, 4, op["op"])
            handle.write("%096x\n" % word)
    with open(os.path.join(folder, "exp.hex"), "w") as handle:
        for word in expected:
            handle.write("%074x\n" % word)
    with open(os.path.join(folder, "counts.txt"), "w") as handle:
        handle.write("%d %d %d\n" % (len(ops), len(expected), attaches))
    print("ops %d expected %d attaches %d" % (len(ops), len(expected), attaches))


if __name__ == "__main__":
    main()
