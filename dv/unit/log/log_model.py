#!/usr/bin/env python3
# ============================================================================
# log_model.py : log unit reference model and test vectors
# ============================================================================
"""Bit-exact model of mbt_log and the stimulus of its unit tests.

usage: log_model.py SCENARIO --bhc {0,1} --out DIR

Writes DIR/stim.txt and DIR/expect.txt for tb_log.sv. Every stimulus line is
"op a b c d" in hex:
  0 kind data ch rg   one beat
  1 n 0 0 0           n idle cycles
  2 n 0 0 0           reset held for n cycles
  3 c1 c2 c3 0        beam-hardening coefficients, set while idle
Every expect line belongs to one beat, in order: "kind p ch rg check ref tol",
where check 1 asks the testbench for |p * 2^12 - ref| <= tol, with ref and
tol in units of 2^-24.
"""

import argparse
import math
import pathlib
import sys

import numpy as np

KIND_I0 = 0
KIND_SAMPLE = 1
KIND_CLOSE = 2

LN2_Q20 = 726817
P_MAX = 0xFFFF
REF_SCALE = 1 << 24
LOG_TOL = 2.0 ** -10
IDENTITY = (0x4000, 0, 0)

# ----------------------------------------------------------------------------
# Arithmetic as specified
# ----------------------------------------------------------------------------
TABLE = [math.floor(math.log1p(k / 1024) * (1 << 20) + 0.5) for k in range(1025)]


def ln_fixed(x):
    if x == 0:
        x = 1
    e = x.bit_length() - 1
    m = x << (23 - e)
    i = (m >> 13) & 0x3FF
    t = m & 0x1FFF
    step = TABLE[i + 1] - TABLE[i]
    return e * LN2_Q20 + TABLE[i] + ((step * t + (1 << 12)) >> 13)


def line_integral(ln0, x):
    p = (ln0 - ln_fixed(x) + (1 << 7)) >> 8
    return min(max(p, 0), P_MAX)


def signed16(v):
    return v - 0x10000 if v & 0x8000 else v


def bhc(p, c1, c2, c3):
    a = p * signed16(c3)
    h1 = signed16(c2) + ((a + (1 << 15)) >> 16)
    assert -(1 << 17) <= h1 < (1 << 17)
    b = p * h1
    h2 = c1 + ((b + (1 << 15)) >> 16)
    assert -(1 << 17) <= h2 < (1 << 17)
    c = p * h2
    return min(max((c + (1 << 13)) >> 14, 0), P_MAX)


def bhc_float(p, c1, c2, c3):
    x = p / 4096.0
    y = (c1 / 2.0 ** 14) * x + (signed16(c2) / 2.0 ** 18) * x * x + \
        (signed16(c3) / 2.0 ** 22) * x ** 3
    return min(max(y, 0.0), P_MAX / 4096.0)


class LogModel:
    """Transaction model: one output beat per input beat."""

    def __init__(self, bhc_on):
        self.bhc_on = bhc_on
        self.ln0 = 0
        self.coef = IDENTITY

    def reset(self):
        self.ln0 = 0

    def beat(self, kind, data):
        if kind == KIND_I0:
            self.ln0 = ln_fixed(data)
            return 0, 0
        if kind != KIND_SAMPLE:
            return 0, 0
        p = line_integral(self.ln0, data)
        if self.bhc_on:
            return bhc(p, *self.coef), p
        return p, p


# ----------------------------------------------------------------------------
# Stimulus
# ----------------------------------------------------------------------------
class Writer:
    def __init__(self, model):
        self.model = model
        self.stim = []
        self.expect = []
        self.worst = {}

    def note(self, name, err):
        self.worst[name] = max(self.worst.get(name, 0.0), err)

    def idle(self, n):
        if n > 0:
            self.stim.append(f"1 {n:x} 0 0 0")

    def reset(self, n):
        self.stim.append(f"2 {n:x} 0 0 0")
        self.model.reset()

    def coefficients(self, c1, c2, c3):
        self.idle(16)
        self.stim.append(f"3 {c1:x} {c2:x} {c3:x} 0")
        self.model.coef = (c1, c2, c3)

    def beat(self, kind, data, ch=0, rg=0, check=None):
        if check == "log" and self.model.bhc_on and self.model.coef != IDENTITY:
            check = "bhc"
        ln0 = self.model.ln0
        out, p = self.model.beat(kind, data)
        self.stim.append(f"0 {kind:x} {data:x} {ch:x} {rg:x}")
        flag, ref, tol = 0, 0, 0
        if kind == KIND_SAMPLE and check == "log":
            i0 = math.exp(ln0 / 2.0 ** 20)
            exact = self.log_reference(data)
            if exact is not None:
                flag, ref, tol = 1, round(exact * REF_SCALE), round(LOG_TOL * REF_SCALE)
                err = abs(out / 4096.0 - exact)
                self.note("log", err)
                if err > LOG_TOL:
                    print(f"FAIL model log error {err:.3g} at I0 ~ {i0:.0f}, I = {data}")
        elif kind == KIND_SAMPLE and check == "bhc":
            exact = bhc_float(p, *self.model.coef)
            bound = (p / 4096.0) * 2.0 ** -14 + 2.0 ** -13 + 2.0 ** -30
            flag, ref, tol = 1, round(exact * REF_SCALE), math.floor(bound * REF_SCALE)
            err = abs(out / 4096.0 - exact)
            self.note("bhc", err)
            if err > bound:
                print(f"FAIL model correction error {err:.3g} at p = {p}")
        self.expect.append(f"{kind:x} {out:x} {ch:x} {rg:x} {flag:x} {ref:x} {tol:x}")

    def log_reference(self, data):
        """float64 ln(I0/I), limited like the result; None where it is not
        comparable (the current I0 is not known to the writer)."""
        if self.view_i0 is None:
            return None
        i0 = max(self.view_i0, 1)
        x = max(data, 1)
        value = float(np.log(np.float64(i0)) - np.log(np.float64(x)))
        return min(max(value, 0.0), P_MAX / 4096.0)

    view_i0 = None

    def view(self, i0, samples, nch=1024, close=True, check=None, gaps=None, rng=None):
        self.beat(KIND_I0, i0)
        self.view_i0 = i0
        for n, x in enumerate(samples):
            if gaps and rng.random() < gaps:
                self.idle(int(rng.integers(1, 4)))
            self.beat(KIND_SAMPLE, x, n % nch, (n // nch) & 7, check)
        if close:
            self.beat(KIND_CLOSE, 0)

    def save(self, out):
        out.mkdir(parents=True, exist_ok=True)
        (out / "stim.txt").write_text("\n".join(self.stim) + "\n")
        (out / "expect.txt").write_text("\n".join(self.expect) + "\n")


# ----------------------------------------------------------------------------
# Scenarios
# ----------------------------------------------------------------------------
def segment_grid(e):
    """Inputs with leading one at e that hit both ends of every segment."""
    values = set()
    drop = 23 - e
    for i in range(1024):
        for t in (0, 0x1FFF):
            m = (1 << 23) | (i << 13) | t
            values.add(m >> drop)
    return sorted(values)


def scenario_accuracy(w, rng):
    w.reset(3)
    if not w.model.bhc_on:
        w.coefficients(0x1234, 0x8765, 0x7FFF)
    # every segment at every exponent against the largest I0
    for e in range(23, -1, -1):
        grid = segment_grid(e)
        w.view(0xFFFFFF, grid, check="log")
    # I0 on the grid too, with samples a fixed ratio below
    for shift in (0, 1, 3, 7, 12, 20):
        grid = [x for x in segment_grid(23) if (x >> shift) > 0]
        for chunk in range(0, len(grid), 512):
            part = grid[chunk:chunk + 512]
            for i0 in part[:: 64]:
                w.view(i0, [max(i0 >> shift, 1), i0, max(i0 - 1, 1)], check="log")
    # clamp: samples brighter than I0
    w.view(1000, [1001, 2000, 0xFFFFFF, 1000, 999], check="log")
    w.view(1, [1, 2, 0xFFFFFF], check="log")
    # saturation: ln(I0/I) of 16 or more, and the last values below it
    w.view(0xFFFFFF, [1, 2, 3, 0x7F], check="log")
    w.view(0x8E0000, [1, 2], check="log")
    # I0 of zero is taken as one
    w.view(0, [1, 5], check="log")
    w.idle(20)


def coefficient_sets(rng):
    sets = [
        IDENTITY,
        (0x4000, round(0.02 * 2 ** 18), round(0.0005 * 2 ** 22)),
        (0x4400, round(0.035 * 2 ** 18) & 0xFFFF, (-round(0.0004 * 2 ** 22)) & 0xFFFF),
        (0xFFFF, 0x7FFF, 0x7FFF),
        (0xFFFF, 0x8000, 0x8000),
        (0x0000, 0x8000, 0x7FFF),
        (0x0000, 0x7FFF, 0x8000),
        (0x2000, 0xFFFF, 0x0001),
    ]
    for _ in range(6):
        sets.append(tuple(int(v) for v in rng.integers(0, 0x10000, 3)))
    return sets


def scenario_bhc(w, rng):
    w.reset(2)
    for coef in coefficient_sets(rng):
        w.coefficients(*coef)
        # p spread over the whole Q4.12 range, ends included
        xs = np.unique(np.round(np.exp(rng.uniform(0, math.log(0xFFFFFF), 700))).astype(int))
        xs = [int(x) for x in xs] + [0xFFFFFF, 0xFFFFFE, 1, 2, 3]
        w.view(0xFFFFFF, xs, check="bhc")
    w.idle(20)


def random_view(w, rng, nch, nrg, i0=None, length=None, close=True, gaps=0.0):
    if i0 is None:
        i0 = int(rng.integers(0, 1 << 24))
    total = nch * nrg if length is None else length
    samples = [int(x) for x in rng.integers(1, 1 << 24, total)]
    w.view(i0, samples, nch, close, "log", gaps, rng)


def scenario_stream(w, rng):
    # a beat in the first cycle after reset, before any I0
    w.reset(4)
    w.beat(KIND_SAMPLE, 1234, 0, 0)
    w.beat(KIND_CLOSE, 0)
    if w.model.bhc_on:
        w.coefficients(0x4000, round(0.02 * 2 ** 18), round(0.0005 * 2 ** 22))
    for n in range(40):
        nch = int(rng.choice([16, 20, 64]))
        nrg = int(rng.integers(1, 5))
        kind = rng.random()
        if kind < 0.15:
            random_view(w, rng, nch, nrg, length=int(rng.integers(0, 17)), close=False)
        elif kind < 0.3:
            random_view(w, rng, nch, nrg, length=int(rng.integers(1, nch * nrg)))
        else:
            random_view(w, rng, nch, nrg, gaps=0.1 if n % 2 else 0.0)
        w.idle(int(rng.integers(0, 5)))
        if n in (7, 19, 31):
            # reset in mid-view, then traffic in the first cycle after it
            w.beat(KIND_I0, int(rng.integers(1, 1 << 24)))
            for k in range(int(rng.integers(3, 30))):
                w.beat(KIND_SAMPLE, int(rng.integers(1, 1 << 24)), k, 0)
            w.reset(int(rng.integers(1, 4)))
            w.view_i0 = None
            w.beat(KIND_SAMPLE, 777, 0, 0, "log")
    w.idle(20)


SCENARIOS = {
    "accuracy": scenario_accuracy,
    "bhc": scenario_bhc,
    "stream": scenario_stream,
}


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("scenario", choices=sorted(SCENARIOS))
    parser.add_argument("--bhc", type=int, choices=(0, 1), required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=3)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    writer = Writer(LogModel(args.bhc == 1))
    SCENARIOS[args.scenario](writer, rng)
    writer.save(pathlib.Path(args.out))
    for name, err in sorted(writer.worst.items()):
        print(f"model {name} worst error against float64: {err:.3g}")
    print(f"model {args.scenario}: {len(writer.stim)} stimulus lines, "
          f"{len(writer.expect)} beats")
    return 0


if __name__ == "__main__":
    sys.exit(main())
