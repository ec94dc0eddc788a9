#!/usr/bin/env python3
# ============================================================================
# ecg_selftest.py : self-test of the ECG gating model
# ============================================================================
"""Checks the ECG model against float64 and against the properties that the
specification states, independently of the design."""

import os
import random
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import ecg  # noqa: E402
from ecg import (ACQUIRE, GATING, ONE, SUSPENDED, EcgConfig, EcgModel, EcgSpan,  # noqa: E402
                 EcgWindow, ecg_enable_refusal, ecg_phase, ecg_slope, ecg_weight,
                 ecg_window_reasons, make_set, phase_error)

results = []


def report(name, ok, detail=""):
    results.append(ok)
    print("%s %s %s" % ("ok  " if ok else "FAIL", name, detail))


# ----------------------------------------------------------------------------
# Phase against float64
# ----------------------------------------------------------------------------
def test_phase():
    rng = random.Random(11)
    worst = 0.0
    count = 0
    means = [64, 65, 127, 128, 129, 1000, 4095, 4096, 65535, 65536, 10 ** 6,
             (1 << 31) - 1, 1 << 31, (1 << 32) - 1]
    means += [rng.randrange(64, 1 << 32) for _ in range(300)]
    means += [rng.randrange(64, 1 << 20) for _ in range(300)]
    for mu in means:
        for mcode in range(4):
            s = make_set(mu << mcode, mcode, 0x2666)
            if s.mu != mu or not (1 << 31) <= s.recip < (1 << 32):
                report("set of mean %d" % mu, False)
                return
        s = make_set(mu, 0, 0x2666)
        limit = min(1 << 33, mu << 16)
        points = [0, 1, mu - 1, mu, mu + 1, 2 * mu - 1, limit - 1]
        points += [k * mu + o for k in (3, 7, 1000, 65535) for o in (-1, 0, 1)]
        points += [rng.randrange(limit) for _ in range(60)]
        for e in points:
            if not 0 <= e < limit:
                continue
            err = phase_error(ecg_phase(e, s), e, mu)
            worst = max(worst, err)
            count += 1
    report("phase within 2^-12 of float64 E/mu mod 1 on the circle", worst <= 2.0 ** -12,
           "%d points, worst %.3f of 2^-12" % (count, worst * 4096))


# ----------------------------------------------------------------------------
# Weight
# ----------------------------------------------------------------------------
def window_walk(w):
    return [ecg_weight(p, w) for p in range(1 << 16)]


def test_weight():
    rng = random.Random(12)
    shapes = [(0x6000, 0xC000, 0x1000, 0x2000), (0xE000, 0x2000, 0x0800, 0x0000),
              (0x4000, 0x5000, 0, 0x4000), (0xF000, 0x1000, 0, 0x1000),
              (0x0000, 0x8000, 0x4000, 0x7FFF), (0x8000, 0x7FFF, 0, 0),
              (0x1234, 0x1235, 0x7FFF, 0x0001), (0x2000, 0x3000, 1, 0x3000)]
    for _ in range(12):
        start = rng.randrange(1 << 16)
        end = (start + rng.randrange(1, 1 << 16)) % (1 << 16)
        out = (1 << 16) - (end - start) % (1 << 16)
        shapes.append((start, end, rng.randrange(0, out // 2 + 1), rng.randrange(0, ONE + 1)))
    ok_bounds = ok_inside = ok_cont = ok_mono = True
    for start, end, ramp, floor in shapes:
        w = EcgWindow(1, start, end, ramp, floor)
        if ecg_window_reasons(w):
            report("shape %x %x %x %x passes validation" % (start, end, ramp, floor), False)
            continue
        e = window_walk(w)
        step = (w.slope >> 16) + 1
        length = (end - start) % (1 << 16)
        for p in range(1 << 16):
            u = (p - start) % (1 << 16)
            ok_bounds &= floor <= e[p] <= ONE
            if u < length:
                ok_inside &= e[p] == ONE
            if ramp:
                ok_cont &= abs(e[p] - e[(p + 1) % (1 << 16)]) <= step
        # ramp ends: one LSB from the floor, one step from 1.0
        if ramp:
            after = (end + ramp - 1) % (1 << 16)
            ok_cont &= e[after] - floor <= 1 and e[(after + 1) % (1 << 16)] == floor
            ok_cont &= ONE - e[end % (1 << 16)] <= step
        # monotone over each ramp
        up = [e[(start - k) % (1 << 16)] for k in range(1, ramp + 1)]
        down = [e[(end + k - 1) % (1 << 16)] for k in range(1, ramp + 1)]
        ok_mono &= all(a >= b for a, b in zip(up, up[1:])) and all(a >= b for a, b in zip(down, down[1:]))
    report("floor <= e <= 1.0", ok_bounds, "%d windows" % len(shapes))
    report("e = 1.0 inside the window", ok_inside)
    report("nonzero ramps continuous, within one slope step per phase step", ok_cont)
    report("ramps monotone towards the window", ok_mono)

    w = EcgWindow(1, 0x4000, 0x8000, 0, 0x9000, slope=0)
    report("floor above 1.0 clamped to 1.0", set(window_walk(w)) == {ONE})
    w = EcgWindow(1, 0x4000, 0x8000, 0, 0x1000)
    e = window_walk(w)
    report("ramp 0 is a step", e[0x3FFF] == 0x1000 and e[0x4000] == ONE and e[0x7FFF] == ONE
           and e[0x8000] == 0x1000)
    report("slope K", ecg_slope(0x2000, 0x1000) == ((ONE - 0x2000) << 16) // 0x1000
           and ecg_slope(0x2000, 0) == 0 and ecg_slope(ONE, 0x1000) == 0
           and ecg_slope(0x9000, 0x1000) == 0)


def test_registers():
    ok = ecg_enable_refusal(0, 100, 200) and ecg_enable_refusal(0x10000, 100, 200)
    ok &= ecg_enable_refusal(1, 63, 200) and ecg_enable_refusal(1, 200, 200)
    ok &= not ecg_enable_refusal(1, 64, 65) and not ecg_enable_refusal(0xFFFF, 100, 200)
    report("enable refusal, code 7", ok)
    ok = ecg_window_reasons(EcgWindow(0, 5, 5, 0x9000, 0x9000)) == 0
    ok &= ecg_window_reasons(EcgWindow(1, 5, 5, 0, 0x8001)) == (1 << 13) | (1 << 14)
    ok &= ecg_window_reasons(EcgWindow(1, 0, 0x8000, 0x4000, 0)) == 0
    ok &= ecg_window_reasons(EcgWindow(1, 0, 0x8000, 0x4001, 0)) == 1 << 15
    report("validation reasons 13 to 15", ok)


# ----------------------------------------------------------------------------
# R-R rules
# ----------------------------------------------------------------------------
CFG = EcgConfig(mcode=3, tol=0x2666, refract=800, loss=40000, lookahead=8, view_period=32)
WIN = EcgWindow(1, 0x6000, 0xC000, 0x0800, 0x2000)
MU = 4000


def beats(times):
    return [(t, t + 4) for t in times]


def regular(start, count, period=MU):
    return [start + k * period for k in range(count)]


def gating_events(res):
    return [(c, data) for c, code, data in res.events if code == ecg.EVT_GATING]


def run(times, records=(), cfg=CFG, set_lat=7):
    model = EcgModel(cfg, WIN, set_lat=set_lat)
    return model.run([(5, 1)], beats(times), list(records))


def events_before(res, end):
    return [(c, code, data) for c, code, data in res.events
            if isinstance(c, EcgSpan) or c < end]


def test_dr20():
    base = regular(100, 12)
    last = base[-1]

    def check(name, extra):
        resume = extra[-1]
        tail = [resume + k * MU for k in range(1, 10)]
        res = run(base + extra + tail)
        events = events_before(res, tail[-1])
        gates = [(c, data) for c, code, data in events if code == ecg.EVT_GATING]
        suspends = [c for c, code, _ in events if code == ecg.EVT_SUSPEND]
        clears = [c for c, code, _ in events if code == ecg.EVT_CLEAR]
        back = gates[1][0] - last if len(gates) > 1 else None
        ok = len(suspends) == 1 and not clears and len(gates) == 2 and gates[1][1] == MU
        ok &= back is not None and back <= 2 * MU + ecg.TRIG_LAT
        ok &= res.status(tail[-1])["mean"] == MU and res.status(tail[-1])["state"] == GATING
        report("DR-20 %s returns to GATING within two beats, mean unchanged" % name, ok,
               "back %s cycles after the last normal R wave" % back)

    check("premature beat with compensatory pause", [last + 600, last + 2 * MU])
    check("interpolated beat", [last + MU // 2, last + MU])
    check("glitch past the refractory time", [last + 900, last + MU])
    check("one missed R wave", [last + 2 * MU])

    new = 3000
    times = base + [last + k * new for k in range(1, 14)]
    res = run(times)
    events = events_before(res, times[-1])
    clears = [(c, data >> 30) for c, code, data in events if code == ecg.EVT_CLEAR]
    gates = [data for c, code, data in events if code == ecg.EVT_GATING]
    ok = len(clears) == 1 and clears[0][1] == ecg.CLR_RWAVE and gates == [MU, new]
    ok &= res.status(times[-1] + ecg.TRIG_LAT + 1)["mean"] == new
    report("real change of rate clears and learns the new mean", ok, str(clears))


def test_table():
    t = make_set(MU << 3, 3, CFG.tol)
    base = regular(100, 10)
    last = base[-1]
    d = ecg.TRIG_LAT
    cases = [
        ("GATING R wave at L1 stays", [last + t.l1], [], GATING),
        ("GATING R wave at L1 - 1 early", [last + t.l1 - 1], [ecg.EVT_SUSPEND], SUSPENDED),
        ("GATING R wave at H1 stays", [last + t.h1], [], GATING),
        ("GATING R wave at H1 + 1 late", [last + t.h1 + 1], [ecg.EVT_SUSPEND], SUSPENDED),
        ("GATING no R wave, late crossing", [], [ecg.EVT_SUSPEND], SUSPENDED),
        ("SUSPENDED R wave at L2 returns", [last + t.l2], [ecg.EVT_SUSPEND, ecg.EVT_GATING], GATING),
        ("SUSPENDED R wave at H2 returns", [last + t.h2], [ecg.EVT_SUSPEND, ecg.EVT_GATING], GATING),
        ("SUSPENDED R wave at L2 - 1 clears", [last + t.l2 - 1],
         [ecg.EVT_SUSPEND, ecg.EVT_CLEAR], ACQUIRE),
        ("SUSPENDED R wave at H2 + 1 clears", [last + t.h2 + 1],
         [ecg.EVT_SUSPEND, ecg.EVT_CLEAR], ACQUIRE),
        ("SUSPENDED absorbed", [last + 1000, last + 2000], [ecg.EVT_SUSPEND], SUSPENDED),
    ]
    for name, extra, codes, final in cases:
        res = run(base + extra)
        seen = [code for c, code, _ in res.events if not isinstance(c, EcgSpan) and c > last + d]
        end = max(extra) + d + 2 if extra else last + d + t.h1 + 3
        ok = seen[:len(codes)] == codes and res.status(end)["state"] == final
        report("transition: " + name, ok, "events %s" % [hex(x) for x in seen])

    res = run(base)
    clear = [(c, data) for c, code, data in res.events if code == ecg.EVT_CLEAR]
    ok = len(clear) == 2 and clear[1][1] >> 30 == ecg.CLR_LOSS and clear[0][1] >> 30 == ecg.CLR_PASSED
    ok &= clear[0][0] == last + d + t.h2 + 1 and clear[0][1] & ((1 << 30) - 1) == t.h2 + 1
    report("SUSPENDED T passing H2 clears, reason 2", ok)

    cfg = EcgConfig(mcode=3, tol=CFG.tol, refract=800, loss=t.h2, lookahead=8, view_period=32)
    res = run(base, cfg=cfg)
    clear = [(c, data >> 30) for c, code, data in res.events if code == ecg.EVT_CLEAR]
    report("loss and T passing H2 in one cycle give one CLEAR, reason 0",
           clear == [(last + d + t.h2 + 1, ecg.CLR_LOSS)], str(clear))


def test_switch_window():
    base = regular(100, 12)
    records = [(s, None) for s in range(40, base[-1], 17)]
    fixed = {lat: run(base, records, set_lat=lat).records for lat in range(1, 41)}
    res = run(base, records, set_lat=None)
    ok = True
    open_records = 0
    for i, rec in enumerate(res.records):
        if rec["determined"]:
            ok &= all(fixed[lat][i][k] == rec[k] for lat in fixed for k in ecg.RECORD_FIELDS)
        else:
            open_records += 1
            ok &= all(any(all(fixed[lat][i][k] == alt[k] for k in ecg.RECORD_FIELDS)
                          for alt in rec["alternatives"]) for lat in fixed)
    spans = [c for c, code, _ in res.events if isinstance(c, EcgSpan)]
    ok &= len(spans) == 1 and spans[0].hi - spans[0].lo == ecg.SET_LAT - 1
    report("open switch window covers every latency 1 to 40", ok and open_records > 0,
           "%d open records" % open_records)


def test_enable_off():
    base = regular(100, 12)
    last = base[-1]
    t = make_set(MU << 3, 3, CFG.tol)
    crossing = last + ecg.TRIG_LAT + t.h1 + 1
    model = EcgModel(CFG, WIN)
    res = model.run([(5, 1), (crossing - 1, 0)], beats(base), [(crossing, None), (crossing - 16, None)])
    off, before = res.records[1], res.records[0]
    ok = off["phase"] == 0 and off["weight"] == ONE and not off["gated"] and before["state"] == GATING
    ok &= not [e for e in res.events if not isinstance(e[0], EcgSpan) and e[0] >= crossing - 1]
    ok &= res.status(crossing)["state"] == GATING and res.status(crossing + 1)["state"] == ACQUIRE
    ok &= res.status(crossing + 1)["mean"] == 0 and res.status(crossing)["mean"] == MU
    report("enable off: no decision in its first cycle, a record there takes A = 0 and no set", ok)


def test_saturation():
    top = (1 << 32) - 1
    ok = True
    for loss, fires in ((top - 1, True), (top, False)):
        cfg = EcgConfig(mcode=0, tol=0x2000, refract=100, loss=loss, lookahead=256,
                        view_period=(1 << 24) - 1)
        res = EcgModel(cfg, WIN).run([(0, 1)], beats([1000, 2000]), [(1 << 33, None)])
        clears = [(c, data) for c, code, data in res.events
                  if code == ecg.EVT_CLEAR and data >> 30 == ecg.CLR_LOSS]
        if fires:
            ok &= clears == [(2003 + top, (ecg.CLR_LOSS << 30) | ((1 << 30) - 1))]
        else:
            ok &= clears == []
        rec = res.records[0]
        ok &= rec["elapsed"] == top + 256 * ((1 << 24) - 1) and rec["state"] == ACQUIRE
    report("timer saturation at 2^32 - 1, loss at the largest timeout, event data clipped", ok)


def test_speed():
    cfg = EcgConfig(mcode=3, tol=0x2000, refract=10 ** 7, loss=10 ** 9, lookahead=256,
                    view_period=(1 << 24) - 1)
    mu = 80 * 10 ** 6
    times = regular(1000, 13, mu)
    records = [(s, None) for s in range(500, times[-1], times[-1] // 1000)]
    t0 = time.time()
    res = EcgModel(cfg, WIN).run([(2, 1)], beats(times), records)
    spent = time.time() - t0
    worst = max(phase_error(r["phase"], r["elapsed"], r["mean"]) for r in res.records
                if r["determined"] and r["mean"] and r["elapsed"] < r["mean"] << 16)
    report("10^9 cycles, 1,000 records, event-driven", spent < 1.0 and worst <= 2.0 ** -12,
           "%.2f s, worst phase %.3f of 2^-12" % (spent, worst * 4096))


def main():
    for test in (test_phase, test_weight, test_registers, test_dr20, test_table,
                 test_switch_window, test_enable_off, test_saturation, test_speed):
        test()
    failed = results.count(False)
    if failed:
        print("FAIL %d of %d ECG model checks" % (failed, len(results)))
        return 1
    print("PASS ECG model self-test, %d checks" % len(results))
    return 0


if __name__ == "__main__":
    sys.exit(main())
