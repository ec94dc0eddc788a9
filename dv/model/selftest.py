#!/usr/bin/env python3
# ============================================================================
# selftest.py : self-test of the reference model
# ============================================================================
"""Checks the model against float64, numpy.linalg.lstsq, zlib and the
invariants that the specification states, independently of the design."""

import math
import os
import random
import sys
import zlib

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import regs as R                                                   # noqa: E402
from angle import Angle, sincos                                    # noqa: E402
from fit import Fit, lstsq_value, solve                            # noqa: E402
import opposite as opp_corr                                         # noqa: E402
from heat_check import Heat, decide                                # noqa: E402
from limits import (Active, History, Static, check, heat_margin, limit, safe_setpoint,
                    validate)                                      # noqa: E402
from model import Block, DEFAULT_BUILD, MINIMUM_BUILD, default_registers, visible  # noqa: E402
from modulation import Modulation, exp2_mantissa, exponent, window  # noqa: E402
from packets import (FLG_COMMIT, FLG_ECG_REDUCED, build_view, check_view, crc32_bitwise, decode_frame,
                     encode_frame)                                 # noqa: E402
from phantom import Ellipse, Scanner                               # noqa: E402
from sample_path import (LN_TABLE, beam_hardening, correct, ingest_samples, line_integral,
                         ln_q20, metric_of)                        # noqa: E402
from zref import ZRef                                              # noqa: E402

results = []


def report(name, ok, detail=""):
    results.append(ok)
    print("%s %s %s" % ("ok  " if ok else "FAIL", name, detail))


# ----------------------------------------------------------------------------
# CRC and formats
# ----------------------------------------------------------------------------
def test_crc():
    rng = random.Random(1)
    ok = True
    for n in (0, 1, 4, 12, 100):
        data = bytes(rng.randrange(256) for _ in range(n))
        ok &= crc32_bitwise(data) == zlib.crc32(data)
    words = [rng.getrandbits(32) for _ in range(20)]
    view = build_view(3, 0x12345, -5, 1 << 22, words[:16])
    ok &= check_view(view) and not check_view(view[:-1] + [view[-1] ^ 1])
    frame = encode_frame(0x1234, 0x0A05, 0xDEADBEEF, 0x0C80)
    fields = decode_frame(frame)
    ok &= fields["crc_ok"] and fields["seq"] == 0x1234 and fields["target"] == 0xDEADBEEF
    ok &= frame[0] == 0x34 and frame[2] == 0x05 and frame[8] == 0x80
    report("crc32 against zlib and bit-serial, frame layout", ok)


# ----------------------------------------------------------------------------
# Log and beam hardening
# ----------------------------------------------------------------------------
def test_log():
    # both ends of every table segment at several exponents
    xs = []
    for e in range(11, 24):
        for i in range(1024):
            base = (1 << e) + ((i << e) >> 10)
            xs += [base, base + max(((1 << e) >> 10) - 1, 0)]
    xs = np.unique(np.clip(np.array(xs + list(range(1, 2048))), 1, (1 << 24) - 1))
    err = np.abs(ln_q20(xs) / 2.0 ** 20 - np.log(xs.astype(np.float64))).max()
    report("ln(x) in Q5.20 within 2^-16 of float64", err < 2.0 ** -16, "max %.3g" % err)

    i0 = (1 << 22) + 12345
    p = line_integral(i0, xs)
    exact = np.log(i0 / xs.astype(np.float64))
    mask = (exact > 0) & (exact < 15.9)
    err = np.abs(p[mask] / 4096.0 - exact[mask]).max()
    report("line integral within 2^-10 of float64", err <= 2.0 ** -10, "max %.3g (2^%.2f)" % (
        err, math.log2(err)))
    report("ln table ends", LN_TABLE[0] == 0 and LN_TABLE[1024] == 726817)

    ps = np.arange(0, 65536, 7)
    ident = beam_hardening(ps, 0x4000, 0, 0)
    ok = np.array_equal(ident, ps)
    c1, c2, c3 = 0x4100, 0x0200, 0xFF80
    got = beam_hardening(ps, c1, c2, c3) / 4096.0
    x = ps / 4096.0
    ref = np.clip(c1 / 2.0 ** 14 * x + c2 / 2.0 ** 18 * x ** 2 + (c3 - 65536) / 2.0 ** 22 * x ** 3,
                  0, 65535 / 4096.0)
    err = np.abs(got - ref)
    ok &= bool(np.all(err <= x * 2.0 ** -14 + 2.0 ** -13 + 2.0 ** -12))
    report("beam hardening identity and bound", ok, "max %.3g" % err.max())


# ----------------------------------------------------------------------------
# exp2 and modulation
# ----------------------------------------------------------------------------
def test_exp():
    fs = []
    for s in range(64):
        fs += [s << 10, (s << 10) + 1023]
    fs = sorted(set(fs + list(range(0, 65536, 97))))
    worst = max(abs(exp2_mantissa(f) / 32768.0 / 2.0 ** (f / 65536.0) - 1.0) for f in fs)
    report("exp2 mantissa within 2^-15.3 relative", worst <= 2.0 ** -15.3,
           "2^%.2f" % math.log2(worst))
    worst = 0.0
    for ppred in range(0, 65536, 61):
        for gamma in (0x8000, 0x4000, 0x1234):
            i, f = exponent(ppred, 0x3000, gamma)
            if not -15 <= i <= 15:
                continue
            value = exp2_mantissa(f) * 2.0 ** (i - 15)
            x = gamma / 32768.0 * (ppred - 0x3000) / 4096.0
            worst = max(worst, abs(value / math.exp(x) - 1.0))
    report("exp within 2^-11 relative of float64", worst <= 2.0 ** -11, "2^%.2f" % math.log2(worst))


# ----------------------------------------------------------------------------
# Sine, angle and z reference
# ----------------------------------------------------------------------------
def test_angle():
    worst = 0.0
    for a in range(0, 1 << 20, 13):
        s, c = sincos(a)
        t = 4.0 * math.pi * a / 2 ** 20
        worst = max(worst, abs(s - 16384 * math.sin(t)), abs(c - 16384 * math.cos(t)))
    report("sin and cos 2theta within 1.0006 LSB", worst <= 1.0006, "%.4f" % worst)

    ang = Angle()
    n = 600
    nominal = (1 << 32) // n
    ang.load(nominal)
    starts = 0
    for v in range(3 * n + 5):
        r = ang.record(True, v, (v * (1 << 20) // n + 100) % (1 << 20), 8)
        starts += r["rot_start"]
    ok = starts == 3 and abs(ang.incr - (1 << 32) / n) < 2
    r = ang.record(False, 0, 0, 8)
    ok &= r["view"] == 3 * n + 5
    report("angle rotation starts, mean increment, bad-view prediction", ok,
           "incr %d nominal %d" % (ang.incr, nominal))

    z = ZRef(True)
    z.load(0, 0)
    z.record(True, -50, 256)
    z.record(True, 0, 256)
    z.record(False, 0, 256)
    couch, _, predicted = z.record(True, 100, 256)
    report("z step kept across a bad view", predicted == 12900 and z.dz == 50,
           "Z %d" % predicted)


# ----------------------------------------------------------------------------
# Fit
# ----------------------------------------------------------------------------
def test_fit():
    rng = np.random.default_rng(7)
    w = 300
    fit = Fit(sincos, True)
    fit.load(w, 0x3000, 0x4000)
    worst = 0
    exact = True
    checked = 0
    for k in range(1500):
        angle = (k * (1 << 20) // 600 + int(rng.integers(-50, 50))) % (1 << 20)
        p = int(12000 + 4000 * math.cos(4 * math.pi * angle / 2 ** 20) + rng.integers(-300, 300))
        valid = rng.random() > 0.03
        pangle = (angle + 8 * (1 << 20) // 600) % (1 << 20)
        ps, pc = sincos(pangle)
        ppred, fit_ok, opp_ok = fit.record(k, p, angle, valid, 8, pc, ps, 0)
        entries = fit.window_entries(k)
        sums = [0] * 9
        for e in entries:
            sums = [a + b for a, b in zip(sums, fit.terms(e[0], e[1]))]
        exact &= sums == fit.sums
        if fit_ok:
            p_fit, det, q = solve(fit.sums, pc, ps)
            if (det << q) > (1 << 42):
                ref = lstsq_value(entries, sincos, pc, ps)
                if 0 <= ref < 65536:
                    worst = max(worst, abs(p_fit - ref))
                    checked += 1
    report("fit sums equal the stored window at every view", exact)
    report("fit within 4 LSB of numpy.linalg.lstsq", worst <= 4 and checked > 1000,
           "max %.2f LSB over %d views" % (worst, checked))


# ----------------------------------------------------------------------------
# Reduce and ingest
# ----------------------------------------------------------------------------
def test_sample_path():
    rng = np.random.default_rng(3)
    ok = True
    for _ in range(50):
        nch, nrg = 16 + int(rng.integers(0, 40)), int(rng.integers(1, 9))
        p = rng.integers(0, 65536, size=nch * nrg)
        rgs = np.repeat(np.arange(nrg), nch)
        m = metric_of(p, rgs, nrg, False, False)
        best = max(np.convolve(p[rgs == g], np.ones(9), "valid").max() for g in range(nrg))
        ok &= m == int(math.floor(best / 9.0 + 0.5))
    report("metric is the rounded largest boxcar mean", ok)

    raw = np.array([5000, 100, 70000])
    words = np.array([(1000 << 16) | 0x6000, (200 << 16) | 0x4000, 0x2000])
    got = correct(raw, words).tolist()
    ok = got == [6000, 1, 35000]
    nch = 16
    table = [0x4000] * 8192
    for ch in (5, 6, 7):
        table[ch] |= 1 << 31
    beats = [0, 0, 0, 1000] + [100 * (c + 1) for c in range(nch)] + [0]
    values, _ = ingest_samples(beats, nch, 1, table)
    ok &= values[5] == 500 and values[6] == 500 and values[7] == 900
    report("correction and bad-channel replacement", ok, str(got))


# ----------------------------------------------------------------------------
# Limits
# ----------------------------------------------------------------------------
def test_limits():
    rng = np.random.default_rng(9)
    worst = {"budget": 0, "heat": 0}
    failed_any = 0
    for trial in range(6):
        n = 600
        st = Static(120, 320, 12800, n, int(0.001 * 2 ** 32), 2, 5, 1000000)
        shadow = default_registers()
        shadow.update(SLEW_UP=200, SLEW_DOWN=300, HEAT_LIMIT=60000000, BUDGET=n * 2500,
                      FALLBACK=400, POWER_CAP=120 * 9000)
        act = Active(st, shadow)
        hist = History()
        hist.clear(st)
        hist.heat_init(st)
        window = [st.min] * (n - 1)
        for k in range(3000):
            q = int(rng.integers(0, 14000))
            m, cut = limit(hist, st, act, q)
            failed = check(hist, st, act, m, cut)
            failed_any |= failed
            f = safe_setpoint(hist, st, act) if failed else m
            heat_next = st.decay(hist.h) + st.heat_of(f)
            worst["heat"] = max(worst["heat"], heat_next - act.limit)
            worst["budget"] = max(worst["budget"], sum(window) + f - act.budget)
            window = window[1:] + [f]
            hist.apply(st, act, f, False)
    report("limiter output passes the checker, caps and budget hold",
           failed_any == 0 and worst["heat"] <= 0 and worst["budget"] <= 0,
           "checks 0x%x, heat margin %d, budget margin %d" % (failed_any, worst["heat"],
                                                              worst["budget"]))

    # the first rotation with the budget binding
    n = 1200
    st = Static(120, 320, 12800, n, 1 << 20, 1, 8, 0)
    shadow = default_registers()
    shadow.update(BUDGET=1920000)
    act = Active(st, shadow)
    hist = History()
    hist.clear(st)
    hist.heat_init(st)
    failed_any = 0
    for k in range(2 * n):
        m, cut = limit(hist, st, act, 3200)
        failed_any |= check(hist, st, act, m, cut)
        hist.apply(st, act, m, False)
    report("budget in the first rotation needs no illegal command", failed_any == 0)


# ----------------------------------------------------------------------------
# Phantom and registers
# ----------------------------------------------------------------------------
def test_phantom():
    e = Ellipse(150.0, 60.0, 20.0, -10.0, 0.4)
    worst = 0.0
    for theta in (0.0, 0.7, 1.9, 3.0):
        for t in (-100.0, -20.0, 0.0, 35.0, 58.0):
            # ray x cos + y sin = t, direction (-sin, cos)
            u = np.linspace(-400, 400, 400001)
            x = t * math.cos(theta) - u * math.sin(theta) - e.x0
            y = t * math.sin(theta) + u * math.cos(theta) - e.y0
            xr = x * math.cos(e.phi) + y * math.sin(e.phi)
            yr = -x * math.sin(e.phi) + y * math.cos(e.phi)
            inside = (xr / e.a) ** 2 + (yr / e.b) ** 2 <= 1.0
            numeric = inside.sum() * (u[1] - u[0]) * e.mu
            worst = max(worst, abs(numeric - float(e.project(theta, np.array([t]))[0])))
    report("ellipse projection against numeric integration", worst < 1e-3, "%.2g" % worst)

    sc = Scanner(nch=16, nviews=1200, seed=4)
    i0, raw = sc.counts(e, 0)
    i0b, rawb = Scanner(nch=16, nviews=1200, seed=4).counts(e, 0)
    report("counts repeat with the seed", i0 == i0b and np.array_equal(raw, rawb))

    found = R.check_header()
    if found is None:
        report("register map against the software header", False, "header missing")
    else:
        diffs, missing = found
        report("register map against the software header", not diffs,
               "; ".join(diffs) + ("" if not missing else " (not in header: %s)" % " ".join(missing)))

    release = R.header_release()
    if release is None:
        report("release number against the software header", False, "header missing")
    else:
        wanted = {"MBT_RELEASE_MAJOR": R.RELEASE_MAJOR, "MBT_RELEASE_MINOR": R.RELEASE_MINOR,
                  "MBT_FEATURE_MAJOR": R.RELEASE_MAJOR, "MBT_FEATURE_MINOR": R.RELEASE_MINOR}
        wrong = ["%s %s, model %d" % (name, "missing" if release[name] is None else release[name],
                                      value)
                 for name, value in wanted.items() if release[name] != value]
        report("release number against the software header", not wrong,
               "; ".join(wrong) if wrong else "%d.%d" % (R.RELEASE_MAJOR, R.RELEASE_MINOR))


def test_block():
    block = Block(DEFAULT_BUILD)
    for name, value in default_registers().items():
        block.write(name, value)
    ok = block.enable() == 0
    block.safe_clear()
    sc = Scanner(nch=16, nviews=1200, seed=2)
    e = Ellipse(170.0, 100.0)
    seqs = []
    for v in range(30):
        i0, raw = sc.counts(e, v)
        frame = block.packet(build_view(v, sc.angle_of(v), 0, i0, raw))
        seqs.append(frame.seq)
        ok &= frame.target == v + 8 and frame.setpoint == 3200
    ok &= seqs == list(range(30))
    ok &= block.packet([1] * 20) is None
    report("block: one frame per accepted view, none for a runt", ok)


def test_heat_check():
    # validation in cycles 0 to 151, first armed cycle 152, limit lowered
    decision, margin, limit_h, in_force = 1000, 100, 1000, 1001

    def outcome(step, **requests):
        heat = Heat(500, [(step, 950)])
        return decide(decision, heat, margin, limit_h, in_force, end=3000, **requests)

    expected = [
        ("heat shown in the check cycle of the validation", outcome(1150),
         ("refused", 1151, [])),
        ("heat shown in the result cycle, refused in the first armed cycle", outcome(1151),
         ("heat_refused", 1152, [])),
        ("check of cycle y - 1 refuses in cycle y", outcome(2000), ("heat_refused", 2001, [])),
        ("attach in the refusal cycle is not seen", outcome(2000, attach=[2001]),
         ("heat_refused", 2001, [])),
        ("failing check and attach in one cycle", outcome(2000, attach=[2000]),
         ("attached", 2000, [])),
        ("cancel in the refusal cycle is refused", outcome(2000, cancel=[2001]),
         ("heat_refused", 2001, [2001])),
        ("disable in the refusal cycle drops the commit", outcome(2000, disable=[2001]),
         ("dropped", 2001, [])),
        ("cancel before the refusal", outcome(2000, cancel=[2000]), ("cancelled", 2000, [])),
        ("cancel and attach in one cycle", outcome(2000, attach=[1500], cancel=[1500]),
         ("attached", 1500, [1500])),
        ("disable while the validation runs", outcome(2000, disable=[1151]),
         ("aborted", 1151, [])),
    ]
    for name, got, want in expected:
        report("heat check: " + name, got == want, "%s" % (got,))
    level = decide(decision, Heat(900, []), margin, limit_h, in_force, end=3000)
    report("heat check: heat plus margin equal to the limit passes", level == ("armed", None, []))

    # a kept or raised limit is never checked, whatever the heat
    hot = Heat(950, [(1500, 1100)])
    for name, kept_from in (("kept", limit_h), ("raised", limit_h - 1)):
        got = [decide(decision, hot, margin, limit_h, kept_from, end=3000),
               decide(decision, hot, margin, limit_h, kept_from, attach=[2000], end=3000),
               decide(decision, hot, margin, limit_h, kept_from, cancel=[1600], end=3000)]
        want = [("armed", None, []), ("attached", 2000, []), ("cancelled", 1600, [])]
        report("heat check: %s limit is not checked" % name, got == want, "%s" % (got,))
    got = decide(decision, hot, margin, limit_h, limit_h + 1, end=3000)
    report("heat check: limit one below the limit in force is checked",
           got == ("refused", 1151, []), "%s" % (got,))

    regs = default_registers()
    report("heat margin of the default registers", heat_margin(regs) == 3 * 6000)
    regs.update(HEAT_LIMIT=50000, HEAT_KCOOL=1 << 31)
    ok = validate(regs, 50000) == 0 and validate(regs, 50001) == R.REF_HEAT_BELOW
    ok &= validate(regs, 32000, False, True, margin=18000, in_force=50001) == 0
    ok &= validate(regs, 32001, False, True, margin=18000, in_force=50001) == R.REF_HEAT_BELOW
    report("validation: present heat plus margin against the heat limit", ok)
    ok = validate(regs, 60000, False, True, margin=18000, in_force=50000) == 0
    ok &= validate(regs, 60000, False, True, margin=18000, in_force=40000) == 0
    ok &= validate(regs, 60000, True, in_force=60000) == R.REF_HEAT_BELOW
    try:
        validate(regs, 0, False, True, margin=18000)
        ok = False
    except ValueError:
        pass
    report("validation: bit 11 only for a commit below the limit in force", ok)

    # a crossing two records ahead of the rotation start is left to timing
    block = Block(DEFAULT_BUILD)
    values = default_registers()
    values.update(NVIEWS=600, MA_REF=8000, HEAT_KCOOL=int(0.001 * 2 ** 32), HEAT_SHIFT=4)
    for name, value in values.items():
        block.write(name, value)
    block.enable()
    block.safe_clear()
    sc = Scanner(nch=16, nviews=600, seed=3)
    e = Ellipse(170.0, 100.0)
    views = []
    for v in range(601):
        i0, raw = sc.counts(e, v)
        views.append(build_view(v, sc.angle_of(v), 0, i0, raw))
    heats = []
    for v in views[:599]:
        block.packet(v)
        heats.append(block.hist.h)
    # replay with a limit crossed by record 598
    block = Block(DEFAULT_BUILD)
    for name, value in values.items():
        block.write(name, value)
    block.enable()
    block.safe_clear()
    for v in views[:10]:
        block.packet(v)
    block.write("HEAT_LIMIT", heats[598] + heat_margin(block.regs) - 1)
    ok = block.arm_commit(10) == 0
    try:
        for v in views[10:]:
            block.packet(v)
        ok = False
    except ValueError:
        ok &= [r["seq"] for r in block.heat_refusals] == [598]
    report("heat check: a refusal two records ahead of the attach is not decided per record", ok)


def test_limit_in_force():
    values = default_registers()
    values.update(NVIEWS=600, MA_REF=8000, HEAT_KCOOL=int(0.002 * 2 ** 32), HEAT_KHEAT=3,
                  HEAT_SHIFT=4, HEAT_INIT=10_000_000, HEAT_LIMIT=40_000_000, FALLBACK=320)
    block = Block(DEFAULT_BUILD)
    for name, value in values.items():
        block.write(name, value)
    block.enable()
    block.safe_clear()
    sc = Scanner(nch=16, nviews=600, seed=5)
    e = Ellipse(170.0, 100.0)
    frames = []

    def play(count):
        for _ in range(count):
            v = len(frames)
            i0, raw = sc.counts(e, v)
            frames.append(block.packet(build_view(v, sc.angle_of(v), 0, i0, raw)))

    def commit(**changes):
        for name, value in changes.items():
            block.write(name, value)
        return block.arm_commit(block.seq)

    play(400)
    margin = heat_margin(block.regs)
    binds = frames[-1].setpoint < 8000 and block.hist.h + margin > 40_000_000
    ok = binds and block.limit_in_force == 40_000_000
    report("limit in force: loaded by the enable, heat cap binding", ok)

    # MA_REF alone, the heat limit kept
    ok = commit(MA_REF=3500) == 0 and not block.commit_armed["checked"]
    play(300)
    starts = [f.seq for f in frames if f.flags & FLG_COMMIT]
    ok &= starts == [600] and not block.heat_refusals
    ok &= all(f.setpoint == 3500 for f in frames[600:])
    ok &= block.limit_in_force == 40_000_000 and block.hist.h + margin > 40_000_000
    report("limit in force: a commit keeping the limit attaches while the cap binds", ok)

    # no change by a lowered, a refused or a cancelled commit
    ok = commit(HEAT_LIMIT=39_900_000) == R.REF_HEAT_BELOW
    ok &= commit(HEAT_LIMIT=45_000_000, POWER_CAP=120 * 320 - 1) == (
        R.REF_MIN_POWER | R.REF_FB_POWER)
    ok &= commit(POWER_CAP=0xFFFFFFFF) == 0 and block.cancel_commit()
    ok &= not block.cancel_commit() and block.limit_in_force == 40_000_000
    report("limit in force: kept over a refused and a cancelled commit", ok)

    # a raise within the margin attaches and becomes the limit in force
    ok = commit(HEAT_LIMIT=40_100_000) == 0
    ok &= block.hist.h + margin > 40_100_000
    play(550)
    ok &= [f.seq for f in frames if f.flags & FLG_COMMIT] == [600, 1200]
    ok &= block.limit_in_force == 40_100_000
    ok &= commit(HEAT_LIMIT=40_000_000) == R.REF_HEAT_BELOW
    report("limit in force: loaded at the attach, a return to the old limit is checked", ok)


def test_opposite():
    rng = random.Random(7)
    exact = True
    for _ in range(20000):
        omega = rng.choice([0, 1, 0x4000, 0x7FFF, 0x8000, rng.randrange(0x8001)])
        p = [rng.choice([0, 0xFFFF, rng.randrange(0x10000)]) for _ in range(5)]
        e = min(max(2.0 * (p[1] - p[2]) - (p[3] - p[4]), -131072.0), 131071.0)
        c = math.floor(omega * e / 32768.0 + 0.5)
        exact &= opp_corr.corrected(omega, *p) == min(max(p[0] + c, 0), 0xFFFF)
    exact &= opp_corr.corrected(0, 1234, 0xFFFF, 0, 0, 0xFFFF) == 1234
    exact &= opp_corr.limit_weight(0xFFFF) == 0x8000 and opp_corr.limit_weight(0x7FFF) == 0x7FFF
    report("opposite correction against float64, saturation and weight limit", exact)

    # noise-free fan-beam metric of an off-centre 2.5 ellipse, 256 channels
    sc = Scanner(nch=256, nviews=1200, seed=3)
    e = Ellipse(170.0, 68.0, 34.0, -20.0)
    box = np.ones(9) / 9.0
    metric = []
    for v in range(1800):
        theta = 2.0 * np.pi * sc.angle_of(v) / (1 << 20)
        p = e.project(theta + sc.gamma, sc.t)
        metric.append(int(round(np.convolve(p, box, mode="valid").max() * 4096)))
    w, d = 600, 8
    plain = hits = count = 0
    for k in range(w + d, 1800 - d):
        target = metric[k + d]
        opp = metric[k + d - w]
        c = opp_corr.corrected(0x8000, opp, metric[k], metric[k - w], metric[k - d],
                               metric[k - d - w])
        count += 1
        plain += abs(opp - target) <= 0.05 * 4096
        hits += abs(c - target) <= 0.05 * 4096
    report("corrected opposite view on an off-centre ellipse, noise-free",
           hits >= 0.95 * count and plain < 0.5 * count,
           "%.1f %% within 0.05, plain %.1f %%" % (100.0 * hits / count, 100.0 * plain / count))

    # an invalid correction entry leaves the plain opposite entry
    fit = Fit(sincos, True)
    fit.load(w, 0x3000, 0x8000, 0x8000)
    bad = w + d
    ok = True
    for k in range(w + 3 * d):
        views = k + 1
        ppred, fit_ok, opp_ok = fit.record(k, 0x3000 + 7 * k, 0, k != bad, d, 0, 0, 0)
        plain_value = 0x3000 + 7 * (k + d - w)
        if views <= w:
            ok &= not opp_ok
        elif views <= w + d or k in (bad, bad + d):
            ok &= opp_ok and ppred == plain_value and not fit.corrected
        else:
            ok &= opp_ok and fit.corrected and ppred == plain_value + 7 * w
    report("correction only with every entry valid and written since the load", ok)


# ----------------------------------------------------------------------------
# ECG weight and registers
# ----------------------------------------------------------------------------
def test_ecg():
    rng = random.Random(7)
    mod = Modulation(True)
    mod.load({"MA_REF": 3200, "GAMMA": 0x6000, "P_REF": 0x3000, "ORGAN_START": 0x10000,
              "ORGAN_WIDTH": 0x40000, "ORGAN_RAMP": 0x8000, "ORGAN_FLOOR": 0x4000})
    ok = True
    for _ in range(2000):
        ppred, zfac, pangle = rng.randrange(0x8000), rng.randrange(0x10000), rng.randrange(1 << 20)
        weight = rng.choice([0, 1, 0x4000, 0x7FFF, 0x8000, rng.randrange(0x8001)])
        i, f = exponent(ppred, mod.p_ref, mod.gamma)
        m = exp2_mantissa(f) * weight // (1 << 15)
        w = window(pangle, mod.ws, mod.ww, mod.wr, mod.wf)
        q3 = mod.ma_ref * zfac * ((m * w + (1 << 12)) >> 13)
        h = 31 - i
        want = min((q3 + (1 << (h - 1))) >> h, 0xFFFF)
        ok &= mod.record(ppred, zfac, pangle, weight) == want
        ok &= mod.record(ppred, zfac, pangle, 1 << 15) == mod.record(ppred, zfac, pangle)
    report("modulation with the ECG weight, M_e = floor(M e / 2^15)", ok)

    # ECG_REDUCED below 1.0, frames of weight 1.0 unchanged, no weight without the unit
    sc = Scanner(nch=16, nviews=1200, seed=2)
    e = Ellipse(170.0, 100.0)
    flags_ok = True
    for build in (DEFAULT_BUILD, MINIMUM_BUILD):
        blocks = [Block(build), Block(build), Block(build)]
        for block in blocks:
            for name, value in default_registers().items():
                block.write(name, value)
            block.enable()
            block.safe_clear()
        for v in range(20):
            i0, raw = sc.counts(e, v)
            beats = build_view(v, sc.angle_of(v), 0, i0, raw)
            plain = blocks[0].packet(beats)
            full = blocks[1].packet(beats, weight=1 << 15)
            low = blocks[2].packet(beats, weight=0x2000 + 0x100 * v)
            flags_ok &= plain.data() == full.data() and not plain.flags & FLG_ECG_REDUCED
            if build["ECG_ON"]:
                flags_ok &= bool(low.flags & FLG_ECG_REDUCED) and low.setpoint < plain.setpoint
            else:
                flags_ok &= low.data() == plain.data()
    report("ECG_REDUCED flag and weight 1.0 frames equal to release 1.0 frames", flags_ok)

    # register checks of the ECG enable and the window
    ok = (R.ecg_enable_refused(0, 64, 65) and R.ecg_enable_refused(0x10000, 64, 65)
          and R.ecg_enable_refused(1, 63, 1000) and R.ecg_enable_refused(1, 1000, 1000)
          and not R.ecg_enable_refused(0xFFFF, 64, 65) and not R.ecg_enable_refused(1, 64, 65))
    report("ECG enable check, refusal code 7", ok)
    cases = [((1, 0x1000, 0x2000, 0, 0x8000), 0),
             ((1, 0x1000, 0x2000, 0, 0x8001), R.REF_ECG_FLOOR),
             ((1, 0x1000, 0x1000, 0, 0), R.REF_ECG_WINDOW),
             ((1, 0x1000, 0x1000, 1, 0), R.REF_ECG_WINDOW),
             ((1, 0x1000, 0x9000, 0x4000, 0), 0),
             ((1, 0x1000, 0x9000, 0x4001, 0), R.REF_ECG_RAMP),
             ((1, 0xF000, 0x1000, 0x7000, 0), 0),
             ((1, 0xF000, 0x1000, 0x7001, 0), R.REF_ECG_RAMP),
             ((0, 0x1000, 0x1000, 0xFFFF, 0xFFFF), 0)]
    wrong = [args for args, want in cases if R.ecg_window_reasons(*args) != want]
    report("ECG window reasons 13 to 15", not wrong, str(wrong) if wrong else "")
    regs = dict(default_registers(), ECG_WINDOW=0x10001000, ECG_GATE=1, ECG_FLOOR=0x9000)
    ok = validate(regs, 0) == 0
    regs["ECG_CTRL"] = 1
    ok &= validate(regs, 0) == R.REF_ECG_FLOOR | R.REF_ECG_WINDOW
    ok &= validate(visible(MINIMUM_BUILD, regs), 0) == 0
    report("ECG window checked only with the ECG enable and gating on, not in the minimum build", ok)
    worst = 0.0
    for floor in (0, 0x2000, 0x7FFF, 0x8000):
        for ramp in (1, 2, 0x123, 0x4000, 0xFFFF):
            k = R.ecg_slope(floor, ramp)
            worst = max(worst, abs(k * ramp / 2 ** 16 - ((1 << 15) - floor)))
    report("ramp slope K against float64", worst <= 1.0 and R.ecg_slope(0x1000, 0) == 0,
           "worst %.3f LSB of e over the ramp" % worst)


def main():
    for test in (test_crc, test_log, test_exp, test_angle, test_fit, test_sample_path,
                 test_limits, test_phantom, test_block, test_heat_check, test_limit_in_force,
                 test_opposite, test_ecg):
        test()
    failed = results.count(False)
    if failed:
        print("FAIL %d of %d model checks" % (failed, len(results)))
        return 1
    print("PASS model self-test, %d checks" % len(results))
    return 0


if __name__ == "__main__":
    sys.exit(main())
