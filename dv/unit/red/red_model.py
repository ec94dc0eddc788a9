#!/usr/bin/env python3
# ============================================================================
# red_model.py : reduce unit reference model and test vectors
# ============================================================================
"""Bit-exact model of mbt_red and the stimulus of its unit tests.

usage: red_model.py SCENARIO --out DIR

Writes DIR/stim.txt and DIR/expect.txt for tb_red.sv. Every stimulus line is
"op a b c d" in hex:
  0 kind p ch rg                 one beat
  1 n 0 0 0                      n idle cycles
  2 n 0 0 0                      reset held for n cycles
  4 nch nrg helical lead_last    configuration, set while idle
Every expect line belongs to one CLOSE beat, in order: its metric and the
eight row-group sums at that point, in hex.
"""

import argparse
import pathlib
import sys

import numpy as np

KIND_I0 = 0
KIND_SAMPLE = 1
KIND_CLOSE = 2

WIN = 9
GROUPS = 8
RECIP = 932068
RECIP_SHIFT = 23
RGSUM_MOD = 1 << 29
P_MAX = 0xFFFF


class RedModel:
    """Transaction model of the view state and the metric."""

    def __init__(self):
        self.nch = 16
        self.nrg = 1
        self.helical = 0
        self.lead_last = 0
        self.clear()

    def clear(self):
        self.run = 0
        self.prev_rg = 0
        self.window = []
        self.maxsum = [0] * GROUPS
        self.rgsum = [0] * GROUPS

    def sample(self, p, rg):
        if self.run == 0 or rg != self.prev_rg:
            self.run = 1
            self.window = [p]
        else:
            self.run = min(self.run + 1, WIN)
            self.window = (self.window + [p])[-WIN:]
        self.prev_rg = rg
        self.rgsum[rg] = (self.rgsum[rg] + p) % RGSUM_MOD
        if self.run == WIN:
            self.maxsum[rg] = max(self.maxsum[rg], sum(self.window))

    def close(self):
        if not self.helical:
            smax = max(self.maxsum)
        elif self.lead_last:
            smax = self.maxsum[(self.nrg - 1) & 7]
        else:
            smax = self.maxsum[0]
        metric = ((smax + 4) * RECIP) >> RECIP_SHIFT
        assert metric == round(smax / 9) == (smax + 4) // 9
        return metric

    def boxcar_check(self, samples):
        """Independent form of the metric for a full view, from numpy."""
        groups = np.asarray(samples, dtype=np.int64).reshape(self.nrg, self.nch)
        kernel = np.ones(WIN, dtype=np.int64)
        means = [np.convolve(g, kernel, mode="valid") for g in groups]
        best = [int(np.floor(m.max() / 9.0 + 0.5)) for m in means]
        if not self.helical:
            return max(best)
        return best[self.nrg - 1] if self.lead_last else best[0]


# ----------------------------------------------------------------------------
# Stimulus
# ----------------------------------------------------------------------------
class Writer:
    def __init__(self, rng):
        self.model = RedModel()
        self.rng = rng
        self.stim = []
        self.expect = []
        self.views = 0

    def idle(self, n):
        if n > 0:
            self.stim.append(f"1 {n:x} 0 0 0")

    def reset(self, n):
        self.stim.append(f"2 {n:x} 0 0 0")
        self.model.clear()

    def config(self, nch, nrg, helical, lead_last):
        self.idle(10)
        self.stim.append(f"4 {nch:x} {nrg:x} {helical:x} {lead_last:x}")
        m = self.model
        m.nch, m.nrg, m.helical, m.lead_last = nch, nrg, helical, lead_last

    def beat(self, kind, p=0, ch=0, rg=0):
        self.stim.append(f"0 {kind:x} {p:x} {ch:x} {rg:x}")
        if kind == KIND_I0:
            self.model.clear()
        elif kind == KIND_SAMPLE:
            self.model.sample(p, rg)
        elif kind == KIND_CLOSE:
            sums = " ".join(f"{v:x}" for v in self.model.rgsum)
            self.expect.append(f"{self.model.close():x} {sums}")

    def view(self, samples, count=None, close=True, gaps=0.0):
        """One view in stream order; count cuts it short."""
        m = self.model
        total = m.nch * m.nrg if count is None else count
        self.beat(KIND_I0)
        for n in range(total):
            if gaps and self.rng.random() < gaps:
                self.idle(int(self.rng.integers(1, 4)))
            self.beat(KIND_SAMPLE, samples[n], n % m.nch, n // m.nch)
        if close:
            if count is None:
                expected = m.boxcar_check(samples)
                if expected != m.close():
                    print(f"FAIL model boxcar {m.close()} against numpy {expected}")
            self.beat(KIND_CLOSE)
            self.views += 1

    def profile(self):
        """A projection of an ellipse per row group, with noise."""
        m = self.model
        rows = []
        for g in range(m.nrg):
            x = np.linspace(-1.0, 1.0, m.nch)
            width = self.rng.uniform(0.3, 1.2)
            height = self.rng.uniform(0.5, 15.5)
            core = np.clip(1.0 - (x / width) ** 2, 0.0, None)
            row = height * np.sqrt(core) + self.rng.normal(0.0, 0.05, m.nch)
            rows.append(np.clip(np.round(row * 4096), 0, P_MAX).astype(int))
        return [int(v) for v in np.concatenate(rows)]

    def samples(self, style=None):
        m = self.model
        n = m.nch * m.nrg
        style = style or self.rng.choice(["uniform", "profile", "profile", "spike", "max"])
        if style == "uniform":
            return [int(v) for v in self.rng.integers(0, P_MAX + 1, n)]
        if style == "spike":
            values = [int(v) for v in self.rng.integers(0, 200, n)]
            for _ in range(3):
                values[int(self.rng.integers(0, n))] = P_MAX
            return values
        if style == "max":
            return [P_MAX] * n
        if style == "zero":
            return [0] * n
        return self.profile()

    def save(self, out):
        out.mkdir(parents=True, exist_ok=True)
        (out / "stim.txt").write_text("\n".join(self.stim) + "\n")
        (out / "expect.txt").write_text("\n".join(self.expect) + "\n")


# ----------------------------------------------------------------------------
# Scenarios
# ----------------------------------------------------------------------------
GEOMETRIES = [(16, 1), (16, 8), (17, 3), (40, 2), (64, 8), (100, 5), (1024, 1), (1024, 2)]
MODES = [(0, 0), (1, 0), (1, 1)]


def scenario_random(w):
    w.reset(3)
    for nch, nrg in GEOMETRIES:
        for helical, lead_last in MODES:
            w.config(nch, nrg, helical, lead_last)
            views = 2 if nch * nrg > 1000 else 4
            for k in range(views):
                w.view(w.samples(), gaps=0.05 if k % 2 else 0.0)
                w.idle(int(w.rng.integers(0, 6)))
            # a short view, a runt without CLOSE, and a view that is all zero
            short = int(w.rng.integers(0, nch * nrg))
            w.view(w.samples(), count=short)
            w.view(w.samples(), count=int(w.rng.integers(0, 17)), close=False)
            w.view(w.samples("zero"))
            # short views whose last run is just below, at and above a window
            for count in (8, 9, 10, nch * (nrg - 1) + 8):
                w.view(w.samples("uniform"), count=count)
            w.idle(3)
    w.idle(20)


def scenario_helical(w):
    """Row groups at distinct levels, so each choice gives its own metric."""
    w.reset(2)
    for nrg in range(1, 9):
        for helical, lead_last in MODES:
            w.config(24, nrg, helical, lead_last)
            for _ in range(3):
                order = w.rng.permutation(nrg)
                values = []
                for g in range(nrg):
                    level = 1000 + 6000 * int(order[g])
                    values += [level + int(v) for v in w.rng.integers(0, 900, 24)]
                w.view(values)
                w.idle(4)
    w.idle(20)


def scenario_b2b(w):
    """Shortest views back to back: I0, 16 samples, CLOSE, 4 idle cycles."""
    w.reset(2)
    for helical, lead_last in MODES:
        w.config(16, 1, helical, lead_last)
        for _ in range(150):
            w.view(w.samples())
            w.idle(4)
    # closer still: the next I0 right after the CLOSE
    w.config(16, 1, 0, 0)
    for _ in range(50):
        w.view(w.samples())
    w.idle(20)


def scenario_reset(w):
    w.reset(5)
    # a CLOSE in the first cycle after reset, then an ordinary view
    w.beat(KIND_CLOSE)
    w.config(20, 2, 0, 0)
    w.view(w.samples())
    for n in range(30):
        helical, lead_last = MODES[n % 3]
        w.config(int(w.rng.choice([16, 33])), int(w.rng.integers(1, 9)), helical, lead_last)
        w.view(w.samples())
        m = w.model
        where = w.rng.random()
        if where < 0.4:
            # reset in mid-view
            w.beat(KIND_I0)
            for k in range(int(w.rng.integers(1, m.nch * m.nrg))):
                w.beat(KIND_SAMPLE, int(w.rng.integers(0, P_MAX + 1)), k % m.nch, k // m.nch)
        elif where < 0.8:
            # reset while a metric is in flight, which drops it
            w.view(w.samples())
            w.idle(int(w.rng.integers(0, 5)))
        w.reset(int(w.rng.integers(1, 4)))
        # first cycle after reset: a sample before any I0, or an I0, or a CLOSE
        first = n % 3
        if first == 0:
            w.beat(KIND_SAMPLE, 5000, 0, 0)
            w.beat(KIND_CLOSE)
        elif first == 1:
            w.view(w.samples())
        else:
            w.beat(KIND_CLOSE)
    w.idle(20)


SCENARIOS = {
    "random": scenario_random,
    "helical": scenario_helical,
    "b2b": scenario_b2b,
    "reset": scenario_reset,
}


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("scenario", choices=sorted(SCENARIOS))
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=5)
    args = parser.parse_args()
    writer = Writer(np.random.default_rng(args.seed))
    SCENARIOS[args.scenario](writer)
    writer.save(pathlib.Path(args.out))
    print(f"model {args.scenario}: {len(writer.stim)} stimulus lines, "
          f"{len(writer.expect)} metrics, {writer.views} views closed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
