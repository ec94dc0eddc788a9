#!/usr/bin/env python3
# ============================================================================
# full_cases.py : full-size top-level cases run outside CI
# ============================================================================
"""Writes the files of one full-size case into a folder.

usage: full_cases.py CASE FOLDER

The scans run at 1,024 channels by 8 row groups over one and a half
rotations, and the prediction case measures the prediction target on a
1,024-channel detector. View files are written in segments, so neither the
model nor the DAS holds a whole scan.
"""

import collections
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import cases                                                       # noqa: E402
from limits import (BOUND_BUDGET, BOUND_FLOOR, BOUND_HEAT, BOUND_MAX,  # noqa: E402
                    BOUND_NONE, BOUND_POWER)
from packets import FLG_FIT_USED, FLG_OPP_USED                     # noqa: E402
from phantom import Ellipse, axis_ratio_phantom                    # noqa: E402
from scan import Scan                                              # noqa: E402

NCH = 1024
NRG = 8
VIEW_BEATS = 4 + NCH * NRG + 1
SEGMENT_VIEWS = 48
KV = 120

BOUND_NAMES = {BOUND_NONE: "none", BOUND_MAX: "max", BOUND_POWER: "power",
               BOUND_HEAT: "heat", BOUND_BUDGET: "budget", BOUND_FLOOR: "floor"}

failures = []


def fail(text):
    failures.append(text)
    print("FAIL " + text)


# ============================================================================
# Per-view facts of the model
# ============================================================================
class Facts:
    """Counts taken from the model after the history update of every
    record: prediction sources, the opposite-view correction, the limit
    that bound the record and the wrap of the budget ring."""

    def __init__(self, t):
        self.t = t
        self.codes = collections.Counter()
        self.fit = 0
        self.opposite = 0
        self.corrected = 0
        self.ring_wraps = 0
        self.first_fit = None
        self.first_corrected = None
        record = t.block.stats.record

        def counted(seq, flags, code, *rest):
            record(seq, flags, code, *rest)
            self.note(seq, flags, code)

        t.block.stats.record = counted

    def note(self, seq, flags, code):
        block = self.t.block
        self.codes[code] += 1
        if flags & FLG_FIT_USED:
            self.fit += 1
            if self.first_fit is None:
                self.first_fit = seq
        if flags & FLG_OPP_USED:
            self.opposite += 1
        if block.fit.corrected:
            self.corrected += 1
            if self.first_corrected is None:
                self.first_corrected = seq

        # every update moves the write slot, so slot 0 after it is a wrap
        if block.hist.p == 0:
            self.ring_wraps += 1


def slew_counts(t, ma_min):
    """Records whose request lay outside the slew window around the previous
    final setpoint. The history clear sets the first reference to min."""
    up = t.regs["SLEW_UP"]
    down = t.regs["SLEW_DOWN"]
    rising = falling = 0
    ref = ma_min
    for f in t.frames:
        if f["mareq"] > ref + up:
            rising += 1
        elif f["mareq"] < ref - down:
            falling += 1
        ref = f["setpoint"]
    return rising, falling


# ============================================================================
# Scans
# ============================================================================
def stream(t, scan, count):
    """Plays views 0 to count - 1 in segments, each loaded when the DAS has
    sent the one before, and waits for every frame."""
    for first in range(0, count, SEGMENT_VIEWS):
        words = scan.views(first, min(SEGMENT_VIEWS, count - first))
        t.play(cases.packets(words), wait=False)
        t.case.cmd("wait_das")
    t.case.cmd("wait_frames", t.arrivals, 200000)


def channel_faults(seed):
    rng = np.random.default_rng(seed)
    offset = rng.integers(0, 3000, size=(NRG, NCH))
    gain = rng.uniform(0.7, 1.6, size=(NRG, NCH))
    bad = np.zeros((NRG, NCH), dtype=bool)
    for rg, ch in [(0, 0), (0, 1), (2, 300), (2, 301), (4, 700), (7, 1023)]:
        bad[rg][ch] = True
    return offset, gain, bad


def registers(nviews, lookahead, ma_min, ma_max, **over):
    values = cases.wide_limits(GEOMETRY=(NRG << 16) | NCH, NVIEWS=nviews, LOOKAHEAD=lookahead,
                               KV0=KV, KV0_LIMITS=(ma_max << 16) | ma_min, MA_REF=3200,
                               GAMMA=0x4000, P_REF=0x3000, BLEND=0x6000, FALLBACK=ma_min + 400,
                               VIEW_PERIOD=12000)
    values.update(over)
    return values


def heat_registers(settle, limit, initial):
    """Heat that cools with a time constant of ``settle`` views, so the heat
    cap binds within the scan."""
    return {"HEAT_KCOOL": (1 << 32) // settle, "HEAT_KHEAT": 1, "HEAT_SHIFT": 8,
            "HEAT_LIMIT": limit, "HEAT_INIT": initial}


def axial_scan(nviews, seed):
    offset, gain, bad = channel_faults(seed)
    phantom = axis_ratio_phantom(2.2, off_centre=(30.0, -20.0), phi=0.4)
    return Scan(nch=NCH, nrg=NRG, nviews=nviews, phantom=phantom, seed=seed,
                offset=offset, gain=gain, bad=bad, angle_start=seed * 7919)


def helical_scan(nviews, seed, couch_step):
    phantom = Ellipse(170.0, 85.0, -25.0, 30.0, 1.1, taper=0.2, taper_period=150.0)
    return Scan(nch=NCH, nrg=NRG, nviews=nviews, phantom=phantom, seed=seed,
                couch_step=couch_step, couch_start=-20000, angle_start=seed * 7919)


def helical_registers(nviews, lookahead, ma_min, ma_max, **over):
    return registers(nviews, lookahead, ma_min, ma_max, SCAN_MODE=3,
                     Z_ORIGIN=-30000, Z_SCALE=int(round(1100 * (1 << 24) / 270000.0)),
                     ORGAN_START=0xF0000, ORGAN_WIDTH=0x30000, ORGAN_RAMP=0x8000,
                     ORGAN_FLOOR=0x5000, BHC_C1=0x4100, BHC_C2=0x0200, BHC_C3=0xFF80, **over)


def helical_table():
    return {i: 0x3000 + (i * 37) % 0x2000 for i in range(1200)}


def run_scan(t, scan, values, binding, ztab=None):
    """Plays one and a half rotations and checks the model's facts before
    the simulation is run."""
    views = values["NVIEWS"] * 3 // 2
    t.case.cmd("timeout", views * (VIEW_BEATS + 40) + 400000)
    facts = Facts(t)
    start(t, values, scan, ztab)
    stream(t, scan, views)
    t.case.cmd("check_safe", 0)
    report(t, facts, views, binding)
    t.config["exact_frames"] = True
    t.finish(check_slew=True, check_budget=True)


def start(t, values, scan, ztab):
    """As ``Top.start``, with the opposite-view correction weight at 1.0."""
    t.reset()
    t.tables(scan.table(), scan.nch, scan.nrg, ztab)
    t.configure(values)
    if t.build["OPPOSITE_ON"]:
        t.write("OPP_WEIGHT", 0x8000)
    t.write("INT_ENABLE", 0x3E)
    t.enable()
    t.safe_clear()


def report(t, facts, views, binding):
    nviews = t.regs["NVIEWS"]
    window = nviews // 2
    ma_min = t.regs["KV0_LIMITS"] & 0xFFFF
    rising, falling = slew_counts(t, ma_min)
    print("model: %d views of %d x %d at N %d, d %d, W %d" % (
        len(t.frames), NCH, NRG, nviews, t.regs["LOOKAHEAD"], window))
    print("model: fit used on %d views from seq %s, opposite on %d, its correction on %d "
          "from seq %s" % (facts.fit, facts.first_fit, facts.opposite, facts.corrected,
                           facts.first_corrected))
    print("model: budget ring wrapped %d times, fit ring %d times" % (
        facts.ring_wraps, len(t.frames) // 4096))
    print("model: bound codes " + ", ".join(
        "%s %d" % (BOUND_NAMES[c], facts.codes[c]) for c in sorted(BOUND_NAMES)))
    print("model: slew window cut the request upward on %d views, downward on %d" % (
        rising, falling))
    setpoints = [f["setpoint"] for f in t.frames]
    print("model: final setpoints %d to %d, peak heat %d" % (
        min(setpoints), max(setpoints), max(f["heat"] for f in t.frames)))

    if len(t.frames) != views:
        fail("%d frames for %d views" % (len(t.frames), views))
    if facts.fit == 0 or facts.first_fit is None or facts.first_fit < window:
        fail("fit window never filled")
    if t.build["OPPOSITE_ON"] and (facts.opposite == 0 or facts.corrected == 0):
        fail("opposite view or its correction never used")
    if not t.build["OPPOSITE_ON"] and facts.opposite:
        fail("opposite view used in a build without it")
    if facts.ring_wraps == 0:
        fail("budget ring never wrapped")
    for code in binding:
        if facts.codes[code] == 0:
            fail("the %s limit never bound" % BOUND_NAMES[code])
    if rising + falling == 0:
        fail("the slew limit never bound")


def case_axial(t, nviews, lookahead, binding, **limits):
    values = registers(nviews, lookahead, 3600, limits.pop("ma_max", 14000), **limits)
    run_scan(t, axial_scan(nviews, 81), values, binding)


def case_helical(t, nviews, lookahead, couch_step, binding, **limits):
    values = helical_registers(nviews, lookahead, 3600, limits.pop("ma_max", 16000), **limits)
    run_scan(t, helical_scan(nviews, 82, couch_step), values, binding, helical_table())


# The budget allows a mean of 406 mA over a rotation, and the heat limit is
# the equilibrium heat of a steady 373 mA.
def full_axial_4800(t):
    case_axial(t, 4800, 48, (BOUND_MAX, BOUND_BUDGET, BOUND_FLOOR),
               SLEW_UP=24, SLEW_DOWN=40, BUDGET=4800 * 6500)


def full_helical_4800(t):
    case_helical(t, 4800, 128, 10, (BOUND_POWER, BOUND_HEAT, BOUND_FLOOR),
                 SLEW_UP=24, SLEW_DOWN=40, POWER_CAP=KV * 13000,
                 **heat_registers(2000, 5_600_000, 4_500_000))


def full_axial_600(t):
    case_axial(t, 600, 16, (BOUND_MAX, BOUND_HEAT, BOUND_FLOOR),
               SLEW_UP=160, SLEW_DOWN=240, **heat_registers(250, 700_000, 560_000))


def full_helical_600(t):
    case_helical(t, 600, 32, 80, (BOUND_POWER, BOUND_BUDGET, BOUND_FLOOR),
                 SLEW_UP=160, SLEW_DOWN=240, POWER_CAP=KV * 13000, BUDGET=600 * 6500)


def full_prediction_1024(t):
    t.case.cmd("timeout", 12 * 1800 * 1100 + 2_000_000)
    t.config["exact_frames"] = True
    cases.prediction_scans(t, NCH)


CASES = {
    "full_axial_4800": (full_axial_4800, "default"),
    "full_helical_4800": (full_helical_4800, "default"),
    "full_axial_600": (full_axial_600, "default"),
    "full_helical_600": (full_helical_600, "default"),
    "full_axial_4800_minimum": (full_axial_4800, "minimum"),
    "full_prediction_1024": (full_prediction_1024, "default"),
}


def main():
    if len(sys.argv) != 3 or sys.argv[1] not in CASES:
        print("usage: full_cases.py CASE FOLDER; cases: " + " ".join(sorted(CASES)))
        return 2
    name, folder = sys.argv[1:]
    function, build = CASES[name]
    top = cases.Top(folder, build)
    top.config["case"] = name
    function(top)
    if failures:
        print("FAIL %d model facts not reached" % len(failures))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
