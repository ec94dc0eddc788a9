#!/usr/bin/env python3
# ============================================================================
# run_ecg.py : ECG gating unit cases, simulation and comparison
# ============================================================================
"""Builds the stimulus of one ECG case, runs the testbench binary on it and
compares every output with the reference model (dv/model/ecg.py).

Rhythms run on a scaled time base. One second of the rhythm is SECOND
cycles and a view is VIEW cycles, so 2,000 views are taken per second as on
a 0.5 s rotation of 1,000 views. The beat lengths in cycles are then 72,000
at 40, 38,400 at 75, 24,000 at 120 and 16,000 at 180 beats per minute,
and the refractory time and loss timeout are scaled the same way."""

import argparse
import collections
import pathlib
import random
import subprocess
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import ecg  # noqa: E402
from ecg import (ACQUIRE, GATING, ONE, SUSPENDED, EcgConfig, EcgModel, EcgSpan,  # noqa: E402
                 EcgUndetermined, EcgWindow, enable_port, phase_error)

SECOND = 48000
VIEW = 24
TOL = 9830                 # 0.15
REFRACT = SECOND // 5      # 0.2 s
LOSS = 4 * SECOND
WIDTH = 48                 # trigger high time, 1 ms

OP_RESET, OP_TRIGGER, OP_ENABLE, OP_STATIC, OP_SHADOW, OP_LOAD, OP_RECORD, OP_POP = range(8)
OP_END = 15

POP_MIN = 25
TAIL = 64
PHASE_BOUND = 2.0 ** -12

WINDOW_INSIDE = EcgWindow(1, 0x6000, 0xC000, 0, 0x2000)
WINDOW_WRAP = EcgWindow(1, 0xE000, 0x2000, 0, 0x1000)


def bpm_period(bpm):
    return SECOND * 60 // bpm


def window(gate, start, end, ramp, floor):
    return EcgWindow(gate, start, end, ramp, floor)


def cfg(**kw):
    base = dict(mcode=2, tol=TOL, refract=REFRACT, loss=LOSS, lookahead=8, view_period=VIEW)
    base.update(kw)
    return EcgConfig(**base)


# ----------------------------------------------------------------------------
# Stimulus builder
# ----------------------------------------------------------------------------
class Case:
    def __init__(self, seed):
        self.rng = random.Random(seed)
        self.enable = []
        self.pulses = []
        self.forced = {}
        self.fill = []
        self.loads = []
        self.resets = []
        self.configs = []
        self.noise = []
        self.pop_delay = (POP_MIN, 60)
        self.end = 0
        self.checks = []
        self.wants = []
        self.target = None

    # time
    def at_least(self, c):
        self.end = max(self.end, c)

    # inputs
    def reset(self, c0, cycles=4):
        self.resets.append((c0, c0 + cycles - 1))
        self.at_least(c0 + cycles)

    def static(self, c, config):
        self.configs.append((c, config))
        self.at_least(c)

    def write_enable(self, w, on):
        self.enable.append((w, on))
        self.at_least(w + 1)

    def pulse(self, p0, width=WIDTH):
        self.pulses.append((p0, p0 + width - 1))
        self.at_least(p0 + width)

    def beat(self, r, width=WIDTH):
        """Trigger pulse detected in cycle r."""
        self.pulse(r - ecg.TRIG_LAT, width)
        return r

    def rhythm(self, first, period, count, width=WIDTH):
        return [self.beat(first + k * period, width) for k in range(count)]

    def record(self, s, commit=None):
        self.forced[s] = commit
        self.at_least(s + 200)

    def records(self, start, stop, spacing, jitter=0):
        s = start
        while s < stop:
            self.fill.append(s)
            s += spacing + (self.rng.randrange(jitter + 1) if jitter else 0)
        self.at_least(stop)

    def load(self, c, win):
        self.loads.append((c, win))
        self.at_least(c + 1)

    def shadow_noise(self, c):
        self.noise.append(c)

    # ------------------------------------------------------------------------
    def record_list(self):
        """Forced records first, then the filler records that keep the
        spacing of 16 cycles, outside reset. A commit record never meets a
        cfg_load, because the copies after that cycle are not specified."""
        loads = set(c for c, _ in self.loads)
        banned = set()
        for c0, c1 in self.resets:
            banned.update(range(c0, c1 + 1))
        chosen = dict((s, w) for s, w in self.forced.items()
                      if s not in banned and not (w is not None and s in loads))
        taken = sorted(chosen)
        for s in self.fill:
            if s in banned:
                continue
            i = _bisect(taken, s)
            if i > 0 and s - taken[i - 1] < ecg.II:
                continue
            if i < len(taken) and taken[i] - s < ecg.II:
                continue
            taken.insert(i, s)
            chosen[s] = None
        return sorted(chosen.items())

    def model(self, set_lat=ecg.SWITCH_LAT, until=None):
        records = self.record_list()
        if until is not None:
            records = [r for r in records if r[0] <= until]
        first = sorted(self.configs)[0][1] if self.configs else cfg()
        model = EcgModel(first, EcgWindow(), set_lat=set_lat)
        return model.run(self.enable, self.pulses, records, self.loads, self.resets, self.configs)

    def pops(self, records):
        """One pop per record that enters the queue, in order, at least
        POP_MIN cycles after it and never more than the queue depth ahead."""
        pops = []
        last = -1
        lo, hi = self.pop_delay
        for s, _ in records:
            out = s + ecg.LAT
            p = max(s + lo + self.rng.randrange(hi - lo + 1), last + 1)
            if any(s < c0 <= p for c0, _ in self.resets):
                continue
            pops.append((s, out, p))
            last = p
        # entries held from the weight's cycle to its pop, at most the depth
        for i, (s, out, p) in enumerate(pops):
            held = sum(1 for _, o, q in pops[max(0, i - 2 * ecg.QUEUE_DEPTH):i + 1] if o <= out <= q)
            if held > ecg.QUEUE_DEPTH:
                raise ValueError("weight queue over %d entries in cycle %d" % (ecg.QUEUE_DEPTH, out))
        return pops

    def write(self, path, records, pops):
        lines = []
        for c0, c1 in self.resets:
            lines.append((c0, OP_RESET, [0]))
            lines.append((c1 + 1, OP_RESET, [1]))
        for p0, p1 in self.pulses:
            lines.append((p0, OP_TRIGGER, [1]))
            lines.append((p1 + 1, OP_TRIGGER, [0]))
        for c, level in enable_port(self.enable, self.resets):
            lines.append((c, OP_ENABLE, [level]))
        for c, config in self.configs:
            lines.append((c, OP_STATIC, [config.mcode, config.tol, config.refract, config.loss,
                                         config.lookahead, config.view_period]))
        for c, win in self.loads:
            lines.append((c, OP_SHADOW, shadow_values(win)))
            lines.append((c, OP_LOAD, [0]))
        for s, win in records:
            if win is not None:
                lines.append((s, OP_SHADOW, shadow_values(win)))
            lines.append((s, OP_RECORD, [1 if win is not None else 0]))
        for c in self.noise:
            rng = self.rng
            lines.append((c, OP_SHADOW, [rng.randrange(2), rng.randrange(1 << 16), rng.randrange(1 << 16),
                                         rng.randrange(1 << 16), rng.randrange(1 << 16),
                                         rng.randrange(1 << 32)]))
        for _, _, p in pops:
            lines.append((p, OP_POP, [0]))
        lines.append((self.end, OP_END, [0]))
        # shadow values before the record or load that uses them
        order = {OP_RESET: 0, OP_STATIC: 1, OP_SHADOW: 2}
        lines.sort(key=lambda x: (x[0], order.get(x[1], 3)))
        with open(path, "w") as f:
            for c, op, values in lines:
                values = list(values) + [0] * (6 - len(values))
                f.write("%d %x %s\n" % (c, op, " ".join("%x" % v for v in values)))


def _bisect(a, x):
    lo, hi = 0, len(a)
    while lo < hi:
        mid = (lo + hi) // 2
        if a[mid] < x:
            lo = mid + 1
        else:
            hi = mid
    return lo


def shadow_values(win):
    return [win.gate, win.start, win.end, win.ramp, win.floor, win.slope]


# ----------------------------------------------------------------------------
# Planning helpers
# ----------------------------------------------------------------------------
def set_in_use(case, at):
    """Set in use after cycle `at` for the stimulus built so far."""
    res = case.model(until=at)
    sets = [s for a, s in res.sets if a <= at]
    return sets[-1] if sets else None


def last_normal(case, at):
    res = case.model(until=at)
    normals = [c for c in res.normals if c <= at]
    return normals[-1] if normals else None


def setup(case, config, win=WINDOW_INSIDE, start=10):
    """Reset, static values, window loaded, enable written."""
    case.reset(0, 4)
    case.static(1, config)
    case.load(start, win)
    case.write_enable(start + 2, 1)
    return start + 3


# ----------------------------------------------------------------------------
# Cases
# ----------------------------------------------------------------------------
def case_rate(case, bpm):
    """Regular rhythm at a given rate, lookaheads 1, 8 and 256, inside and
    wrapping windows with ramps of 0 and 0x0800, each switched by a commit."""
    period = bpm_period(bpm)
    config = cfg(mcode=2, lookahead=1)
    on = setup(case, config, WINDOW_INSIDE)
    first = on + 1000
    shapes = [window(1, 0x6000, 0xC000, 0, 0x2000), window(1, 0x6000, 0xC000, 0x0800, 0x2000),
              window(1, 0xE000, 0x2000, 0, 0x1000), window(1, 0xE000, 0x2000, 0x0C00, 0x0000)]
    segment = period * 5 // 4
    learn = first + period * 6
    beats = (learn + 3 * 4 * segment + 2 * period - first) // period
    times = case.rhythm(first, period, beats)
    case.records(on + 1, learn, VIEW)
    c = learn
    for d in (1, 8, 256):
        # block disabled while the lookahead changes
        case.static(c + 40, cfg(mcode=2, lookahead=d))
        c += 100
        for shape in shapes:
            case.record(c, shape)
            case.records(c + VIEW, c + segment, VIEW)
            c += segment
    case.records(c, times[-1], VIEW)
    case.at_least(times[-1] + 100)
    case.target = times
    case.wants = ["ACQUIRE->GATING", "GATING normal"]


def case_states(case):
    """Every transition of the state table at its boundaries."""
    period = 4000
    loss = 30000
    config = cfg(mcode=0, refract=800, loss=loss, lookahead=8, view_period=32)
    on = setup(case, config, WINDOW_INSIDE)
    r = [case.beat(on + 500)]

    def learn(n=3):
        for _ in range(n):
            r.append(case.beat(r[-1] + period))

    def plan(offsets):
        """R waves at T offsets from the last normal R wave, each offset
        taken from the thresholds of the set in use, as a callable."""
        base = last_normal(case, r[-1])
        s = set_in_use(case, r[-1])
        for off in offsets:
            t = off(s) if callable(off) else off
            r.append(case.beat(base + t))

    learn()
    # GATING stays at L1 and at H1
    plan([lambda s: s.l1])
    plan([lambda s: s.h1])
    learn(2)
    # early at L1 - 1, back at L2
    plan([lambda s: s.l1 - 1, lambda s: s.l2])
    learn(2)
    # late R wave at H1 + 1, back at H2
    plan([lambda s: s.h1 + 1, lambda s: s.h2])
    learn(2)
    # early, back at L1, then early, back at H1
    plan([lambda s: s.mu // 2, lambda s: s.l1])
    learn(2)
    plan([lambda s: s.mu // 2, lambda s: s.h1])
    learn(2)
    # early, absorbed at L1 - 1, back at H1
    plan([lambda s: s.mu // 4, lambda s: s.l1 - 1, lambda s: s.h1])
    learn(2)
    # cleared by R waves at H1 + 1, at L2 - 1 and at H2 + 1
    plan([lambda s: s.mu // 2, lambda s: s.h1 + 1])
    learn(3)
    plan([lambda s: s.mu // 2, lambda s: s.l2 - 1])
    learn(3)
    plan([lambda s: s.h2 + 1])
    learn(3)
    # late crossing, then T passes H2
    plan([lambda s: s.h2 + 200])
    learn(3)

    # loss between mu and H1: a missed beat ends GATING by loss, an early
    # beat and no more ends SUSPENDED by loss, one R wave and no more ends
    # ACQUIRE by loss
    stop = r[-1] + 6000
    case.write_enable(stop, 0)
    s = set_in_use(case, r[-1])
    short = s.mu + s.t // 2
    case.static(stop + 10, cfg(mcode=0, refract=800, loss=short, lookahead=8, view_period=32))
    case.write_enable(stop + 20, 1)
    r.append(case.beat(stop + 500))
    learn(3)
    r.append(case.beat(r[-1] + short + 2000))
    learn(3)
    plan([lambda s: s.mu // 2])
    r.append(case.beat(r[-1] + 3 * short))
    r.append(case.beat(r[-1] + 2 * short))
    learn(3)

    # loss and T passing H2 in one cycle
    stop = r[-1] + 20000
    case.write_enable(stop, 0)
    case.static(stop + 10, cfg(mcode=0, refract=800, loss=s.h2, lookahead=8, view_period=32))
    case.write_enable(stop + 20, 1)
    r.append(case.beat(stop + 500))
    learn(2)
    case.at_least(r[-1] + 3 * s.h2)
    case.records(on + 1, case.end - 100, 32, 8)
    case.wants = ["ACQUIRE first R", "ACQUIRE add", "ACQUIRE->GATING", "GATING normal",
                  "GATING early", "GATING late R", "GATING late crossing", "SUSPENDED return 1",
                  "SUSPENDED return 2", "SUSPENDED absorbed", "SUSPENDED clear R",
                  "SUSPENDED passed H2", "loss ACQUIRE", "loss GATING", "loss SUSPENDED",
                  "loss with H2"]


def case_dr20(case):
    """Premature beat with a compensatory pause, interpolated beat, glitch past
    the refractory time and one missed R wave, each back to GATING within two
    beats with the mean unchanged, then a real change of rate. The proportions
    are those of the review: mean 1.000 s, tol 0.15, M = 8, premature beat at
    0.60 s."""
    period = 8000
    config = cfg(mcode=3, refract=1600, loss=5 * period, lookahead=16, view_period=32)
    on = setup(case, config, window(1, 0x5000, 0xB000, 0x0800, 0x2000))
    r = case.rhythm(on + 700, period, 11)
    checks = []

    def disturb(name, offsets):
        base = r[-1]
        for off in offsets:
            r.append(case.beat(base + off))
        checks.append((name, base, r[-1]))
        r.extend(case.rhythm(r[-1] + period, period, 3))

    disturb("premature beat with compensatory pause", [period * 6 // 10, 2 * period])
    disturb("interpolated beat", [period // 2, period])
    disturb("glitch past the refractory time", [1700, period])
    disturb("one missed R wave", [2 * period])
    fast = period * 3 // 4
    change = r[-1]
    r.extend(case.rhythm(r[-1] + fast, fast, 12))
    case.records(on + 1, r[-1] + 200, 32, 4)
    case.at_least(r[-1] + 500)

    def check(res, obs):
        errors = []
        gates = [c for c, code, _ in obs["events"] if code == ecg.EVT_GATING]
        for name, base, back in checks:
            after = [g for g in gates if g > base]
            mean_before = obs_status(obs, base)["mean"]
            mean_after = obs_status(obs, back + 100)["mean"]
            if not after or after[0] - base > 2 * period + 1:
                errors.append("%s: no return to GATING within two beats of %d" % (name, base))
            elif mean_after != mean_before:
                errors.append("%s: mean %d after, %d before" % (name, mean_after, mean_before))
            else:
                print("%s: GATING again %d cycles (%.2f beats) after the last normal R wave, "
                      "mean %d unchanged" % (name, after[0] - base, (after[0] - base) / period,
                                             mean_after))
        clears = [c for c, code, data in obs["events"] if code == ecg.EVT_CLEAR and c > change]
        relearned = obs_status(obs, r[-1] + 100)["mean"]
        if not clears or relearned != fast:
            errors.append("rate change: clears %s, mean %d, not %d" % (clears, relearned, fast))
        else:
            print("rate change: history cleared in %d, mean learned again as %d" % (clears[0], relearned))
        return errors
    case.checks.append(check)


def case_refract(case):
    """Edges inside the refractory time are ignored and counted, at A =
    refract - 1 and in runs of double triggers, while A = refract is an R
    wave. The first R wave after the enable has no refractory time."""
    period = 6000
    refract = 1000
    config = cfg(mcode=1, refract=refract, loss=40000, view_period=32)
    on = setup(case, config)
    r = [case.beat(on + 1)]
    r.append(case.beat(r[-1] + 300))      # refractory, before any set
    r.append(case.beat(r[-1] + refract - 300 - 1))
    r.append(case.beat(r[0] + period))
    for k in range(5):
        r.append(case.beat(r[-1] + period))
    for k in range(4):
        base = r[-1]
        case.beat(base + 60 + 40 * k)       # T-wave double trigger
        case.beat(base + refract - 1)
        r.append(case.beat(base + period))
    base = r[-1]
    case.beat(base + refract)               # accepted: early
    r.append(case.beat(base + period))
    r.extend(case.rhythm(r[-1] + period, period, 3))
    case.records(on + 2, r[-1] + 100, 32, 5)
    case.wants = ["edge ignored", "GATING early"]


def case_loss(case):
    """Loss in every state and a return to GATING after each. The loss
    timeout lies between the mean and H1, so a missed beat ends GATING by
    loss and an early beat followed by silence ends SUSPENDED by loss."""
    period = 5000
    loss = 5600
    config = cfg(mcode=1, refract=800, loss=loss, view_period=32)
    on = setup(case, config)
    # loss before the first R wave after the enable
    r = [case.beat(on + loss + 3000)]
    r.extend(case.rhythm(r[-1] + period, period, 4))
    # missed beat: loss in GATING
    r.append(case.beat(r[-1] + 2 * period))
    r.extend(case.rhythm(r[-1] + period, period, 4))
    # early beat, then silence: loss in SUSPENDED
    r.append(case.beat(r[-1] + period // 2))
    r.append(case.beat(r[-1] + 3 * period))
    r.extend(case.rhythm(r[-1] + period, period, 4))
    # one R wave after a loss, then silence: loss in ACQUIRE after the first R
    r.append(case.beat(r[-1] + 2 * period))
    r.append(case.beat(r[-1] + 2 * period))
    r.extend(case.rhythm(r[-1] + period, period, 4))
    case.records(on + 1, r[-1] + 100, 40, 5)
    case.at_least(r[-1] + 4 * loss)
    case.wants = ["loss ACQUIRE", "loss GATING", "loss SUSPENDED", "ACQUIRE->GATING"]


def case_trigger_high(case):
    """The trigger is already high when the enable goes on: no edge. Edges
    detected in the cycle before the enable port rises are ignored, and in the
    cycle in which it rises they are R waves."""
    period = 5000
    config = cfg(mcode=0, refract=800, loss=30000, view_period=32)
    case.reset(0, 4)
    case.static(1, config)
    case.load(8, WINDOW_INSIDE)
    case.pulse(20, 400)
    case.write_enable(100, 1)
    r = [case.beat(2000)]
    r.extend(case.rhythm(r[-1] + period, period, 3))

    # detected in the last cycle with the port low, high when it rises
    stop = r[-1] + 1000
    case.write_enable(stop, 0)
    w = stop + 300
    case.beat(w)
    case.write_enable(w, 1)
    r.append(case.beat(w + 2000))
    r.extend(case.rhythm(r[-1] + period, period, 3))

    # detected in the first cycle with the port high
    stop = r[-1] + 1000
    case.write_enable(stop, 0)
    w = stop + 300
    case.write_enable(w, 1)
    r.append(case.beat(w + 1))
    r.extend(case.rhythm(r[-1] + period, period, 3))
    case.records(30, r[-1] + 100, 32, 3)
    case.wants = ["ACQUIRE first R"]


def case_enable(case):
    """The enable goes off and on in mid-rhythm, in GATING, in SUSPENDED, in
    ACQUIRE and inside the computation of a set."""
    period = 5000
    config = cfg(mcode=1, refract=800, loss=30000, view_period=32)
    on = setup(case, config)
    r = case.rhythm(on + 200, period, 5)
    for where in ("gating", "suspended", "switch", "acquire"):
        if where == "suspended":
            r.append(case.beat(r[-1] + period // 2))
        stop = r[-1] + (20 if where == "switch" else 1500)
        case.write_enable(stop, 0)
        case.write_enable(stop + 300, 1)
        r.append(case.beat(stop + 400))
        r.extend(case.rhythm(r[-1] + period, period, 4 if where != "acquire" else 1))
    # the port goes low in the cycle of a late crossing, with a record there
    r.extend(case.rhythm(r[-1] + period, period, 4))
    s = set_in_use(case, r[-1])
    crossing = r[-1] + s.h1 + 1
    case.write_enable(crossing - 1, 0)
    case.record(crossing)
    case.write_enable(crossing + 200, 1)
    r.append(case.beat(crossing + 400))
    r.extend(case.rhythm(r[-1] + period, period, 4))
    # and in the cycle of a set switch, with a record there
    switch = r[-1] + ecg.SWITCH_LAT
    case.write_enable(switch - 1, 0)
    case.record(switch)
    case.record(r[-1] + 3)
    case.write_enable(switch + 200, 1)
    r.append(case.beat(switch + 400))
    r.extend(case.rhythm(r[-1] + period, period, 4))
    case.records(on + 1, r[-1] + 300, 32, 7)
    case.at_least(r[-1] + 2000)


def case_reset(case):
    """Reset in mid-traffic: with a trigger pulse high, with weights in the
    queue, inside the computation of a set and in SUSPENDED, then a record, a
    pulse and the enable in the first cycles after reset."""
    period = 5000
    config = cfg(mcode=1, refract=800, loss=30000, view_period=32)
    on = setup(case, config)
    r = case.rhythm(on + 200, period, 5, width=8)
    c = r[-1] + 1200
    for k, where in enumerate(("pulse", "queue", "switch", "suspended")):
        if where == "pulse":
            case.pulse(c - 10, 30)
            c0 = c
        elif where == "switch":
            c0 = r[-1] + 25
        elif where == "suspended":
            r.append(case.beat(r[-1] + period // 2))
            c0 = r[-1] + 700
        else:
            c0 = c
        case.reset(c0, 3 + k)
        c1 = c0 + 3 + k
        # a weight popped after reset, a record cut by reset, or one in the
        # first cycle after reset
        case.record(c0 - 40)
        if k % 2:
            case.record(c0 - 20)
            case.record(c1)
        else:
            case.record(c0 - 23)
            case.record(c0 - 7)
        if where != "pulse":
            case.beat(c1 + ecg.TRIG_LAT)
        case.static(c1, config)
        case.load(c1 + 20, WINDOW_WRAP if k % 2 else WINDOW_INSIDE)
        case.write_enable(c1 + 40, 1)
        r = case.rhythm(c1 + 400, period, 5, width=8)
        c = r[-1] + 1200
    case.records(on + 1, r[-1] + 300, 32, 3)
    case.at_least(r[-1] + 2000)


def case_commit(case):
    """Commits of new window copies on records, back to back and inside a set
    computation, loads, and shadow values changing without a commit."""
    period = 7000
    config = cfg(mcode=2, refract=800, loss=30000, lookahead=16, view_period=20)
    on = setup(case, config)
    r = case.rhythm(on + 100, period, 14)
    rng = case.rng
    c = r[5] + 50
    while c < r[-1] - 200:
        kind = rng.randrange(4)
        if kind == 0:
            c0 = c
            for k in range(3):
                case.record(c0 + 16 * k, random_window(rng))
            c += 48
        elif kind == 1:
            nxt = min(x for x in r if x > c)
            case.record(nxt + 2 + rng.randrange(38), random_window(rng))
            c = nxt + 60
        elif kind == 2:
            case.load(c, random_window(rng))
        else:
            case.shadow_noise(c)
        c += rng.randrange(200, 1500)
    # a load or a commit 0 to 16 cycles after a record's sample cycle
    c = r[-1] + 100
    more = case.rhythm(c, period, 5)
    for k in range(17):
        x = c + 400 + 300 * k
        case.record(x)
        if k < 16:
            case.load(x + k, random_window(rng))
            case.load(x + k + 100, random_window(rng))
        else:
            case.record(x + k, random_window(rng))
    r.extend(more)
    case.records(on + 1, r[-1] + 300, 20, 3)
    case.at_least(r[-1] + 500)


def random_window(rng, legal=True):
    start = rng.randrange(1 << 16)
    length = rng.randrange(1, 1 << 16)
    end = (start + length) % (1 << 16)
    ramp = rng.choice([0, rng.randrange(((1 << 16) - length) // 2 + 1)])
    floor = rng.choice([0, ONE, rng.randrange(ONE + 1)])
    gate = 1 if rng.random() < 0.85 else 0
    if not legal and rng.random() < 0.3:
        floor = rng.randrange(ONE + 1, 1 << 16)
    w = EcgWindow(gate, start, end, ramp, min(floor, ONE))
    if floor > ONE:
        w = EcgWindow(gate, start, end, ramp, floor, slope=rng.randrange(1 << 20))
    return w


def case_history(case, mcode):
    """Intervals that vary within the tolerance, so the sum and the mean of
    M intervals change on every beat, with the history wrapping many times."""
    m = 1 << mcode
    period = 6000
    config = cfg(mcode=mcode, tol=0x3000, refract=800, loss=40000, lookahead=8, view_period=32)
    on = setup(case, config, window(1, 0x3000, 0xD000, 0x1000, 0x0800))
    t = on + 100
    times = []
    for k in range(4 * m + 10):
        times.append(case.beat(t))
        t += period + case.rng.randrange(-300, 301)
    case.records(on + 1, t, 32, 9)
    case.at_least(t + 8000)
    case.wants = ["ACQUIRE add", "GATING normal"]


def case_phase(case):
    """Phase of every record against float64 over means from 97 to about
    2^20 cycles, lookaheads 1 to 256 and view periods up to 2^24 - 1."""
    settings = [(97, 1, 16, 16), (97, 256, 25000, 16), (1000, 8, 4095, 16), (4099, 255, 4096, 37),
                (65537, 256, 65535, 501), (131071, 200, 1 << 20, 2003),
                (1048573, 256, (1 << 24) - 1, 30011)]
    case.reset(0, 4)
    case.load(6, EcgWindow(1, 0x2000, 0xA000, 0x1000, 0x1000))
    c = 10
    for mu, d, vp, spacing in settings:
        refract = max(64, mu // 3)
        config = cfg(mcode=0, refract=refract, loss=3 * mu, lookahead=d, view_period=vp)
        case.static(c, config)
        case.write_enable(c + 1, 1)
        r = case.rhythm(c + 100, mu, 4, width=3)
        case.records(c + 3, r[-1] + mu // 2, spacing, spacing // 3)
        stop = r[-1] + mu // 2 + 100
        case.write_enable(stop, 0)
        c = stop + 50
    case.at_least(c + 100)


def case_weight(case):
    """Windows of every shape on a regular rhythm with dense records, each set
    by a commit: ramps from 1 to the widest legal, floors 0 to 1.0, gating
    off, and floors above 1.0 with gating on, which the unit clamps."""
    period = 20000
    config = cfg(mcode=0, refract=1000, loss=60000, lookahead=1, view_period=17)
    on = setup(case, config)
    rng = case.rng
    r = case.rhythm(on + 100, period, 40)
    shapes = [window(1, 0x4000, 0x8000, 1, 0x2000), window(1, 0x4000, 0x8000, 0x6000, 0x0000),
              window(1, 0xF000, 0x0800, 0x7BFF, 0x0001), window(1, 0x8000, 0x7FFF, 0, 0x4000),
              window(0, 0x4000, 0x8000, 0x1000, 0x0000), window(1, 0x0001, 0x0000, 0, 0x7FFF),
              EcgWindow(1, 0x4000, 0x8000, 0x1000, 0x9000, slope=0x12345),
              EcgWindow(1, 0xC000, 0x4000, 0, 0xFFFF, slope=0)]
    while len(shapes) < 36:
        shapes.append(random_window(rng, legal=False))
    for k, shape in enumerate(shapes):
        case.record(r[3 + k] + 100, shape)
    case.records(on + 1, r[-1] + 100, 17, 1)
    case.at_least(r[-1] + 300)


def case_queue(case):
    """Pops as late as the queue of 8 allows, with records 16 cycles apart."""
    period = 4000
    config = cfg(mcode=0, refract=800, loss=30000, lookahead=4, view_period=16)
    on = setup(case, config, WINDOW_WRAP)
    r = case.rhythm(on + 100, period, 12)
    case.records(on + 1, r[-1] + 100, 16)
    case.pop_delay = (ecg.LAT + 16 * 7, ecg.LAT + 16 * 7 + 6)
    case.at_least(r[-1] + 400)


def case_reaction(case):
    """Records in the decision cycle c of an early R wave, a late crossing and
    a loss in GATING, or in c + 1, with a window that keeps the records of
    cycle c below 1.0. Late crossings run with a long loss timeout, losses
    with one between the mean and H1."""
    period = 6000
    shape = window(1, 0xF000, 0xF800, 0, 0x1000)
    long_loss = cfg(mcode=0, refract=800, loss=4 * period, lookahead=2, view_period=20)
    on = setup(case, long_loss, shape)
    r = case.rhythm(on + 100, period, 4)
    k = 0
    for segment in ("long", "short"):
        if segment == "short":
            stop = r[-1] + 3000
            case.write_enable(stop, 0)
            case.static(stop + 10, cfg(mcode=0, refract=800, loss=period + 450, lookahead=2,
                                       view_period=20))
            case.write_enable(stop + 20, 1)
            r = case.rhythm(stop + 200, period, 4)
        for _ in range(8):
            s = set_in_use(case, r[-1])
            if segment == "long" and k % 2 == 0:
                c = case.beat(r[-1] + s.l1 - 500)
                nxt = c + period
            elif segment == "long":
                c = r[-1] + s.h1 + 1
                nxt = r[-1] + 2 * period
            else:
                c = r[-1] + period + 450 + 1
                nxt = r[-1] + 2 * period
            case.record(c + k % 2)
            case.record(c - 16 if k % 2 else c + 16)
            r.append(case.beat(nxt))
            r.extend(case.rhythm(r[-1] + period, period, 3))
            k += 1
    case.records(on + 1, r[-1] + 100, 20, 3)
    case.at_least(r[-1] + 200)
    case.wants = ["GATING early", "GATING late crossing", "loss GATING"]


def case_random(case, seed):
    """Drawn static values, rhythms with arrhythmias, commits, loads, enable
    changes and resets."""
    rng = case.rng
    period = rng.randrange(2000, 12000)
    mcode = rng.randrange(4)
    refract = rng.randrange(64, period // 3)
    loss = rng.randrange(3 * period, 6 * period)
    config = cfg(mcode=mcode, tol=rng.randrange(0x800, 0x6000), refract=refract, loss=loss,
                 lookahead=rng.randrange(1, 257), view_period=rng.randrange(16, 64))
    on = setup(case, config, random_window(rng))
    t = on + rng.randrange(1, 3000)
    last = -10 ** 9
    for _ in range(120):
        event = rng.random()
        if event < 0.70:
            t += period + rng.randrange(-period // 20, period // 20 + 1)
        elif event < 0.78:
            t += rng.randrange(refract, period)
        elif event < 0.82:
            t += rng.randrange(10, refract)
        elif event < 0.88:
            t += 2 * period + rng.randrange(-period // 10, period // 10 + 1)
        elif event < 0.91:
            t += rng.randrange(loss // 2, loss + period)
        elif event < 0.94:
            period = max(1000, period + rng.randrange(-period // 3, period // 3))
            t += period
        elif event < 0.97:
            stop = t + rng.randrange(100, 2000)
            case.write_enable(stop, 0)
            config = cfg(mcode=rng.randrange(4), tol=rng.randrange(0x800, 0x6000),
                         refract=refract, loss=loss, lookahead=rng.randrange(1, 257),
                         view_period=rng.randrange(16, 64))
            case.static(stop + 5, config)
            case.write_enable(stop + 10, 1)
            t = stop + rng.randrange(100, 3000)
        else:
            c0 = t + rng.randrange(100, 3000)
            case.reset(c0, rng.randrange(1, 6))
            case.static(c0 + 8, config)
            case.load(c0 + 10, random_window(rng))
            case.write_enable(c0 + 12, 1)
            t = c0 + rng.randrange(100, 3000)
        # the pin stays low for 3 cycles or more between pulses
        t = max(t, last + 3)
        width = rng.randrange(3, 40)
        case.beat(t, width=width)
        last = t + width
        if rng.random() < 0.2:
            case.record(t + rng.randrange(-500, 500), random_window(rng))
        if rng.random() < 0.05:
            case.load(t + rng.randrange(50, 500), random_window(rng))
    case.records(on + 1, t + 500, config.view_period, 5)
    case.at_least(t + loss + 1000)


CASES = {
    "rate40": lambda c: case_rate(c, 40),
    "rate75": lambda c: case_rate(c, 75),
    "rate120": lambda c: case_rate(c, 120),
    "rate180": lambda c: case_rate(c, 180),
    "states": case_states,
    "dr20": case_dr20,
    "refract": case_refract,
    "loss": case_loss,
    "trigger_high": case_trigger_high,
    "enable": case_enable,
    "reset": case_reset,
    "commit": case_commit,
    "m1": lambda c: case_history(c, 0),
    "m2": lambda c: case_history(c, 1),
    "m4": lambda c: case_history(c, 2),
    "m8": lambda c: case_history(c, 3),
    "phase": case_phase,
    "weight": case_weight,
    "queue": case_queue,
    "reaction": case_reaction,
    "random1": lambda c: case_random(c, 1),
    "random2": lambda c: case_random(c, 2),
    "random3": lambda c: case_random(c, 3),
}
SEEDS = {"random1": 101, "random2": 202, "random3": 303}


# ----------------------------------------------------------------------------
# Observed log
# ----------------------------------------------------------------------------
def parse(path):
    obs = dict(records=[], pops=[], events=[], pulses=[], status=[], head=[])
    for line in path.read_text().splitlines():
        f = line.split()
        c = int(f[1])
        if f[0] == "V":
            obs["records"].append((c, int(f[2], 16), int(f[3], 16), bool(int(f[4]))))
        elif f[0] == "W":
            obs["pops"].append((c, int(f[2], 16)))
        elif f[0] == "H":
            obs["head"].append((c, int(f[2], 16)))
        elif f[0] == "E":
            obs["events"].append((c - 1, int(f[2], 16), int(f[3], 16)))
        elif f[0] == "P":
            obs["pulses"].append((c, f[2]))
        elif f[0] == "S":
            obs["status"].append((c, dict(state=int(f[2]), set_valid=int(f[3]), count=int(f[4]),
                                          last_rr=int(f[5]), mean=int(f[6]), r_count=int(f[7]))))
        else:
            raise ValueError("unparsed line: " + line)
    obs["status_cycles"] = [c for c, _ in obs["status"]]
    return obs


def obs_status(obs, c):
    i = _bisect(obs["status_cycles"], c + 1) - 1
    return obs["status"][i][1] if i >= 0 else None


# ----------------------------------------------------------------------------
# Comparison
# ----------------------------------------------------------------------------
STATUS_COMPARED = ("state", "set_valid", "count", "last_rr", "mean", "r_count")


class Checker:
    def __init__(self, case, res, records, pops, obs):
        self.case, self.res, self.records, self.pops, self.obs = case, res, records, pops, obs
        self.errors = []
        self.counts = collections.Counter()

    def fail(self, text):
        self.errors.append(text)

    def run(self):
        self.check_records()
        self.check_pops()
        self.check_head()
        self.check_events()
        self.check_pulses()
        self.check_status()
        self.check_rate()
        for check in self.case.checks:
            self.errors.extend(check(self.res, self.obs))
        return self.errors

    def check_records(self):
        end = self.case.end
        expected = [r for r in self.res.records if r["out"] is not None and r["out"] <= end]
        seen = self.obs["records"]
        if len(seen) != len(expected):
            self.fail("%d records seen, %d expected" % (len(seen), len(expected)))
        self.chosen = {}
        worst = 0.0
        window_state = None
        for rec, (c, phase, weight, gated) in zip(expected, seen):
            got = dict(phase=phase, weight=weight, gated=gated)
            if c != rec["out"]:
                self.fail("record of sample cycle %d seen in %d, expected %d" % (rec["s"], c, rec["out"]))
                break
            if rec["determined"] or rec["alternatives"] is None:
                options = [rec]
            else:
                options = rec["alternatives"]
                self.counts["open records"] += 1
            match = [i for i, o in enumerate(options) if all(o[k] == got[k] for k in got)]
            if not match:
                self.fail("record s=%d: phase %04x weight %04x gated %d, expected %s" % (
                    rec["s"], phase, weight, gated,
                    " or ".join("phase %04x weight %04x gated %d" % (o["phase"], o["weight"], o["gated"])
                                for o in options)))
                if len(self.errors) > 20:
                    break
                continue
            # within a switch window the old set may give way to the new once
            if len(options) == 1:
                which = 0
                window_state = None
            else:
                if window_state == 1 and 1 not in match:
                    self.fail("record s=%d takes the old set after an earlier one took the new" % rec["s"])
                which = 1 if window_state == 1 or match == [1] else match[0]
                window_state = which
            choice = options[which]
            self.chosen[rec["s"]] = choice
            self.counts["records"] += 1
            if choice["mean"] and choice["elapsed"] < choice["mean"] << 16:
                err = phase_error(phase, choice["elapsed"], choice["mean"])
                worst = max(worst, err)
                self.counts["phase checked"] += 1
                if err > PHASE_BOUND:
                    self.fail("record s=%d: phase %04x is %.2f of 2^-12 from float64" % (
                        rec["s"], phase, err / PHASE_BOUND))
        self.worst_phase = worst

    def check_pops(self):
        by_sample = {r["s"]: r for r in self.res.records}
        seen = self.obs["pops"]
        if len(seen) != len(self.pops):
            self.fail("%d pops logged, %d driven" % (len(seen), len(self.pops)))
        for (s, out, p), (c, weight) in zip(self.pops, seen):
            rec = self.chosen.get(s)
            if c != p:
                self.fail("pop of cycle %d logged in %d" % (p, c))
                break
            if rec is None:
                self.fail("pop in %d for record s=%d that was not matched" % (p, s))
                continue
            if weight != rec["weight"]:
                self.fail("pop in %d: weight %04x, record s=%d has %04x" % (p, weight, s, rec["weight"]))
            self.counts["pops"] += 1

    def check_head(self):
        """The head of the weight queue: each weight from s + 9 until the
        cycle of its pop, 0x8000 while the queue is empty."""
        popped = dict((s, p) for s, _, p in self.pops)
        changes = []
        for rec in self.res.records:
            s, out = rec["s"], rec["out"]
            if out is None or s not in self.chosen:
                continue
            leave = popped.get(s)
            if leave is None:
                cut = [c0 for c0, _ in self.case.resets if c0 > s]
                leave = min(cut) - 1 if cut else self.case.end
            changes.append((out + 1, leave, self.chosen[s]["weight"]))
        expected = []
        for enter, leave, weight in changes:
            start = max(enter, expected[-1][1] + 1) if expected else enter
            expected.append((start, leave, weight))
        starts = [e[0] for e in expected]

        def want(c):
            i = _bisect(starts, c + 1) - 1
            if i >= 0 and expected[i][0] <= c <= expected[i][1]:
                return expected[i][2]
            return ONE
        cycles = set(c for c, _ in self.obs["head"])
        for start, leave, _ in expected:
            cycles.update((start - 1, start, leave, leave + 1))
        heads = self.obs["head"]
        head_cycles = [c for c, _ in heads]
        bad = 0
        for c in sorted(cycles):
            if c < 0 or c > self.case.end or any(c0 <= c <= c1 for c0, c1 in self.case.resets):
                continue
            i = _bisect(head_cycles, c + 1) - 1
            if i < 0:
                continue
            if heads[i][1] != want(c):
                bad += 1
                if bad <= 5:
                    self.fail("weight queue head in cycle %d: %04x, expected %04x" % (c, heads[i][1], want(c)))
        self.counts["head cycles"] = len(cycles)

    def check_events(self):
        seen = list(self.obs["events"])
        i = 0
        end = self.case.end
        for c, code, data in self.res.events:
            cand = seen[i] if i < len(seen) else None
            if (c.lo if isinstance(c, EcgSpan) else c) + 1 > end:
                break
            if isinstance(c, EcgSpan):
                ok = cand is not None and c.lo <= cand[0] <= c.hi and cand[1:] == (code, data)
                if ok:
                    self.counts["events"] += 1
                    self.counts["events in a switch window"] += 1
                    i += 1
                elif not c.optional:
                    self.fail("event %02x %08x expected in %d..%d, seen %s" % (code, data, c.lo, c.hi, cand))
                    return
                continue
            if cand != (c, code, data):
                self.fail("event %02x %08x decided in %d expected, seen %s" % (code, data, c, cand))
                return
            self.counts["events"] += 1
            i += 1
        if i < len(seen):
            self.fail("unexpected event %s" % (seen[i],))
        cycles = [c for c, _, _ in seen]
        for k in range(2, len(cycles)):
            if cycles[k] - cycles[k - 2] < ecg.REFRACT_MIN:
                self.fail("three events within %d cycles: %s" % (ecg.REFRACT_MIN, cycles[k - 2:k + 1]))

    def check_pulses(self):
        expected = sorted(p for p in self.res.pulses if p[0] <= self.case.end)
        seen = sorted(self.obs["pulses"])
        if expected != seen:
            missing = sorted(set(expected) - set(seen))[:5]
            extra = sorted(set(seen) - set(expected))[:5]
            self.fail("pulses differ: missing %s, unexpected %s" % (missing, extra))
        self.counts["pulses"] = len(seen)

    def check_status(self):
        cycles = set(c for c, _ in self.obs["status"])
        for name in STATUS_COMPARED:
            cycles.update(c for c, _ in self.res.status_changes(name))
        vague = self.res.vague_status()
        for lo, hi, _ in vague:
            cycles.update((lo - 1, hi + 1))
        bad = 0
        for c in sorted(cycles):
            if c < 0 or c > self.case.end:
                continue
            want = self.res.status(c)
            got = obs_status(self.obs, c)
            if got is None:
                continue
            for name in STATUS_COMPARED:
                if want[name] is None:
                    continue
                if want[name] != got[name]:
                    bad += 1
                    if bad <= 10:
                        self.fail("status %s in cycle %d: %d, expected %d" % (name, c, got[name], want[name]))
        # inside a switch window each open field holds its old value, then its new one
        for lo, hi, names in vague:
            before = self.res.status(lo - 1)
            after = self.res.status(hi + 1)
            for name in names:
                values = [obs_status(self.obs, c)[name] for c in range(lo, hi + 1)]
                allowed = {before[name], after[name]}
                changes = sum(1 for a, b in zip(values, values[1:]) if a != b)
                if not set(values) <= allowed or changes > 1:
                    self.fail("status %s in cycles %d..%d: %s" % (name, lo, hi, sorted(set(values))))
            self.counts["switch windows"] += 1
        self.counts["status cycles"] = len(cycles)

    def check_rate(self):
        """Every record whose target lies inside the window by more than
        2^-12 of the true phase, measured from the R waves as they arrive,
        gets 1.0 once GATING is reached."""
        times = self.case.target
        if not times:
            return
        detections = sorted(times)
        gated_from = None
        for c, code, _ in self.obs["events"]:
            if code == ecg.EVT_GATING:
                gated_from = c + 1
                break
        if gated_from is None:
            self.fail("GATING never reached")
            return
        # the copies in use at each record come from the commits
        copies = EcgWindow()
        commits = dict((s, w) for s, w in self.records if w is not None)
        loads = sorted(self.case.loads)
        checked = 0
        inside = 0
        misses = []
        li = 0
        for rec in self.res.records:
            s = rec["s"]
            while li < len(loads) and loads[li][0] < s:
                copies = loads[li][1]
                li += 1
            if s in commits:
                copies = commits[s]
            if s < gated_from or rec["out"] is None:
                continue
            cfg_at = self.config_at(s)
            target = s + cfg_at.lookahead * cfg_at.view_period
            i = _bisect(detections, target + 1) - 1
            if i < 0 or i + 1 >= len(detections):
                continue
            true = (target - detections[i]) / (detections[i + 1] - detections[i])
            start, end = copies.start / 65536.0, copies.end / 65536.0
            into = (true - start) % 1.0
            length = (end - start) % 1.0
            checked += 1
            if into < length and min(into, length - into) > PHASE_BOUND:
                inside += 1
                got = self.chosen.get(s)
                if got is None or got["weight"] != ONE:
                    misses.append(s)
        self.counts["target checked"] = checked
        self.counts["target inside"] = inside
        if misses:
            self.fail("%d records inside the window by more than 2^-12 below 1.0, first %s" % (
                len(misses), misses[:5]))

    def config_at(self, c):
        best = None
        for cc, config in sorted(self.case.configs):
            if cc <= c:
                best = config
        return best

    def switch_latency(self):
        """Cycles from the add that completed a history to the switch, as
        the mean output shows it, for every switch that changes the mean."""
        seen = []
        previous = 0
        for a, new in self.res.sets:
            if new.mu != previous:
                for c in range(a + 1, a + ecg.SET_LAT + 3):
                    st = obs_status(self.obs, c)
                    if st is not None and st["mean"] == new.mu:
                        seen.append(c - 1 - a)
                        break
            previous = new.mu
        return seen

    # ------------------------------------------------------------------------
    def coverage(self):
        """Transitions reached, from the model's events, pulses and status."""
        res = self.res
        got = collections.Counter()
        accepted = set(c - 1 for c, k in res.pulses if k == "r_accepted")
        ignored = sum(1 for _, k in res.pulses if k == "edge_ignored")
        if ignored:
            got["edge ignored"] = ignored
        events = {}
        for c, code, data in res.events:
            if isinstance(c, EcgSpan):
                got["ACQUIRE->GATING"] += 1
                continue
            events[c] = (code, data)
        for c in sorted(accepted):
            st = res.status(c)
            state = st["state"]
            code, data = events.get(c, (None, None))
            if state == ACQUIRE:
                added = res.status(c + 1)["count"] > st["count"]
                got["ACQUIRE add" if added else "ACQUIRE first R"] += 1
            elif state == GATING:
                if code is None:
                    got["GATING normal"] += 1
                elif code == ecg.EVT_SUSPEND:
                    got["GATING late R" if data >> 31 else "GATING early"] += 1
            elif state == SUSPENDED:
                if code == ecg.EVT_CLEAR:
                    got["SUSPENDED clear R"] += 1
                else:
                    got["SUSPENDED absorbed"] += 1
        for c, (code, data) in events.items():
            if c in accepted:
                continue
            st = res.status(c)["state"]
            if code == ecg.EVT_GATING:
                got["ACQUIRE->GATING"] += 1
            elif code == ecg.EVT_SUSPEND:
                got["GATING late crossing"] += 1
            elif code == ecg.EVT_CLEAR:
                reason = data >> 30
                if reason == ecg.CLR_PASSED:
                    got["SUSPENDED passed H2"] += 1
                elif reason == ecg.CLR_LOSS:
                    got["loss " + ecg.STATE_NAMES[st]] += 1
                    normals = [n for n in res.normals if n < c]
                    if st == SUSPENDED and normals:
                        cur = [s for a, s in res.sets if a < c][-1]
                        if c - normals[-1] == cur.h2 + 1:
                            got["loss with H2"] += 1
        # return to GATING within 1 +- tol or 2 +- tol, from the normals list
        for c in sorted(accepted):
            code, data = events.get(c, (None, None))
            if code == ecg.EVT_GATING and res.status(c)["state"] == SUSPENDED:
                prev = [n for n in res.normals if n < c][-1]
                cur = [s for a, s in res.sets if a < c][-1]
                got["SUSPENDED return 1" if c - prev <= cur.h1 else "SUSPENDED return 2"] += 1
        return got

    def reaction(self):
        """Records after an early R wave, a late crossing or a loss in GATING:
        the largest sample offset from the decision cycle that still had a
        weight below 1.0, and the count of records seen in cycle c + 1."""
        res = self.res
        decisions = []
        for c, code, data in res.events:
            if isinstance(c, EcgSpan):
                continue
            if res.status(c)["state"] != GATING:
                continue
            if code == ecg.EVT_SUSPEND or (code == ecg.EVT_CLEAR and data >> 30 == ecg.CLR_LOSS):
                decisions.append(c)
        gates = sorted(c.lo if isinstance(c, EcgSpan) else c for c, code, _ in res.events
                       if code == ecg.EVT_GATING)
        worst = None
        at_next = at_same = reduced_same = 0
        for c in decisions:
            back = next((g for g in gates if g > c), None)
            for s, rec in self.chosen.items():
                if s <= c - 1 or (back is not None and s > back):
                    continue
                if s == c:
                    at_same += 1
                    reduced_same += rec["weight"] < ONE
                    continue
                if s == c + 1:
                    at_next += 1
                if rec["weight"] < ONE:
                    worst = max(worst or 0, s - c)
        return len(decisions), at_next, at_same, reduced_same, worst


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--case", required=True, choices=sorted(CASES))
    ap.add_argument("--work", required=True)
    ap.add_argument("--model-only", action="store_true", help="build the stimulus and run the model")
    ap.add_argument("sim", nargs=argparse.REMAINDER, help="testbench binary and its options")
    args = ap.parse_args()
    if args.sim and args.sim[0] == "--":
        args.sim = args.sim[1:]
    if not args.sim and not args.model_only:
        print("FAIL %s: no testbench binary given" % args.case)
        return 1

    work = pathlib.Path(args.work)
    work.mkdir(parents=True, exist_ok=True)
    case = Case(SEEDS.get(args.case, 1))
    CASES[args.case](case)
    try:
        res = case.model()
    except (EcgUndetermined, ValueError) as err:
        print("FAIL %s: the model refuses the stimulus: %s" % (args.case, err))
        return 1
    records = case.record_list()
    pops = case.pops([(s, w) for s, w in records
                      if not any(s < c0 <= s + ecg.LAT for c0, _ in case.resets)])
    pops = [p for p in pops if p[2] <= case.end]
    stim_path = work / "stim.txt"
    out_path = work / "out.txt"
    case.write(stim_path, records, pops)
    if args.model_only:
        print("model: %d records, %d events, %d pulses, %d cycles" % (
            len(res.records), len(res.events), len(res.pulses), case.end))
        return 0

    run = subprocess.run(args.sim + ["+stim=%s" % stim_path, "+out=%s" % out_path],
                         capture_output=True, text=True)
    sys.stdout.write(run.stdout)
    sys.stdout.write(run.stderr)
    if run.returncode != 0 or "SIM_DONE" not in run.stdout:
        print("FAIL %s: simulation ended abnormally (exit %d)" % (args.case, run.returncode))
        return 1

    obs = parse(out_path)
    checker = Checker(case, res, records, pops, obs)
    errors = checker.run()
    reached = checker.coverage()
    missing = [w for w in case.wants if not reached.get(w)]
    if missing:
        errors.append("stimulus does not reach: %s" % ", ".join(missing))
    print("transitions: %s" % ", ".join("%s %d" % kv for kv in sorted(reached.items())))
    n, at_next, at_same, reduced_same, worst = checker.reaction()
    if n:
        print("reaction: %d decisions in GATING, records in c + 1 for %d, in c for %d (%d below 1.0); "
              "latest record below 1.0 after c: %s" % (
                  n, at_next, at_same, reduced_same,
                  "none" if worst is None else "c + %d" % worst))
        if worst is not None:
            errors.append("a record sampled %d cycles after the decision was below 1.0" % worst)
    latencies = checker.switch_latency()
    if latencies:
        print("set switch decided %d to %d cycles after the add, over %d switches" % (
            min(latencies), max(latencies), len(latencies)))
    if case.target:
        print("rhythm target: %d records after GATING, %d inside the window by more than 2^-12" % (
            checker.counts["target checked"], checker.counts["target inside"]))
    print("phase: worst %.3f of 2^-12 over %d records" % (
        checker.worst_phase / PHASE_BOUND, checker.counts["phase checked"]))
    for e in errors:
        print("FAIL %s: %s" % (args.case, e))
    if errors:
        return 1
    print("PASS ecg_%s: %d cycles, %s" % (args.case, case.end, ", ".join(
        "%s %d" % kv for kv in sorted(checker.counts.items()))))
    return 0


if __name__ == "__main__":
    sys.exit(main())
