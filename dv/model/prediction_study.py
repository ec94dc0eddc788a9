#!/usr/bin/env python3
# ============================================================================
# prediction_study.py : prediction forms measured on ellipse phantoms
# ============================================================================
"""Prediction forms measured on the phantoms of the prediction tests.

usage: prediction_study.py [PART ...]

PART is ``decompose``, ``forms``, ``grid``, ``widths``, ``held-out``,
``reach`` or ``angle``, all of them when none is given.
"""

import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import cases                                                       # noqa: E402
import opposite as opp_corr                                        # noqa: E402
from angle import sincos                                           # noqa: E402
from model import DEFAULT_BUILD, Block                             # noqa: E402
from modulation import Modulation                                  # noqa: E402
from packets import FLG_SAFE                                       # noqa: E402
from sample_path import RED_RECIP, RED_SHIFT, WIN                  # noqa: E402

W = 600
D = 8
LIMIT = 0.05
VIEWS = 1800
Q12 = 4096.0

TEST_PHANTOMS = [(ratio, centre, None) for ratio in cases.PREDICTION_RATIOS
                 for centre in cases.PREDICTION_CENTRES]
HELD_OUT_PHANTOMS = [(ratio, centre, 200 + i) for i, (ratio, centre) in enumerate(
    (ratio, centre) for ratio in (1.25, 1.75, 2.25, 2.5)
    for centre in ((40.0, 0.0), (0.0, -40.0), (20.0, 25.0), (-10.0, -15.0)))]
WIDTHS = [16, 24, 32, 48, 64]


def rshr15(x):
    return (x + (1 << 14)) >> 15


def clamp16(x):
    return min(max(int(x), 0), 0xFFFF)


def label(phantom):
    ratio, centre, _ = phantom
    return "%.2f (%g, %g)" % (ratio, centre[0], centre[1])


# ============================================================================
# Scans through the block model
# ============================================================================
class Records:
    """Metric, prediction and setpoint of every record of one phantom, with
    the angle, the row-group sum and the noise-free line integrals of each
    view."""

    def __init__(self, phantom):
        self.phantom = phantom
        self.angle = []
        self.metric = []
        self.ppred = []
        self.setpoint = []
        self.safe = []
        self.sums = []
        self.clean = []


def run_scans(nch, phantoms, blend=0x8000):
    """The prediction scans as the prediction tests run them, one enable per
    phantom, through the block model."""
    scans = [cases.prediction_scan(nch, i, ratio, centre, seed)
             for i, (ratio, centre, seed) in enumerate(phantoms)]
    return scan_records(cases.prediction_values(nch), scans, phantoms, blend)


def scan_records(values, scans, phantoms, blend=0x8000):
    values = dict(values, BLEND=blend)
    block = Block(DEFAULT_BUILD)
    block.gtab = scans[0].table()
    for name in cases.ORDER:
        block.write(name, values[name])
    block.write("OPP_WEIGHT", 0x8000)
    out = []
    for i, scan in enumerate(scans):
        if i:
            block.disable()
        if block.enable():
            raise RuntimeError("prediction registers refused")
        if not i:
            block.safe_clear()
        result = Records(phantoms[i])
        for view in range(VIEWS):
            beats = scan.view(view)
            frame = block.packet(beats)
            p, _ = block.sample.line_integrals(beats)
            result.angle.append(beats[1] & 0xFFFFF)
            result.metric.append(frame.metric)
            result.ppred.append(frame.ppred)
            result.setpoint.append(frame.setpoint)
            result.safe.append(bool(frame.flags & FLG_SAFE))
            result.sums.append(((int(p.sum()) + 4) * RED_RECIP) >> RED_SHIFT)
            result.clean.append(scan.scanner.line_integrals(scan.phantom, view)[0])
        out.append(result)
    return out


# ============================================================================
# Scoring
# ============================================================================
class Scorer:
    """Share of views within the limit, with the prediction taken back from
    the setpoint as the check of the prediction tests does."""

    def __init__(self, values):
        self.ma_ref = values["MA_REF"]
        self.p_ref = values["P_REF"]
        self.floor = values["KV0_LIMITS"] & 0xFFFF
        self.modulation = Modulation(False)
        self.modulation.load(values)

    def setpoint(self, ppred):
        return max(self.floor, self.modulation.record(ppred, 0x4000, 0))

    def inverted(self, setpoint):
        return self.p_ref / Q12 + math.log(max(setpoint, 1) / self.ma_ref)

    def errors(self, scan, setpoints):
        m = scan.metric
        return np.array([self.inverted(setpoints[k]) - m[k + D] / Q12
                         for k in range(W, len(m) - D) if not scan.safe[k]])

    def share(self, scan, setpoints):
        return float(np.mean(np.abs(self.errors(scan, setpoints)) <= LIMIT))


class Ring(list):
    """Metrics of one scan. An entry before the load is never read, and the
    record then takes the plain opposite entry."""

    def __getitem__(self, i):
        if i < 0:
            raise IndexError(i)
        return list.__getitem__(self, i)


def predictions(scan, form, context=None):
    m = Ring(scan.metric)
    out = {}
    for k in range(W, len(m)):
        try:
            out[k] = clamp16(form(m, k, context))
        except IndexError:
            out[k] = m[k + D - W]
    return out


def share_of(scorer, scan, form, context=None):
    pred = predictions(scan, form, context)
    setpoints = {k: scorer.setpoint(v) for k, v in pred.items()}
    return scorer.share(scan, setpoints)


# ============================================================================
# Forms
# ============================================================================
def second_order(omega):
    def form(m, k, _):
        return opp_corr.corrected(omega, m[k + D - W], m[k], m[k - W], m[k - D], m[k - D - W])
    return form


def first_order(m, k, _):
    return m[k + D - W] + m[k] - m[k - W]


def plain_opposite(m, k, _):
    return m[k + D - W]


def shifted_opposite(shift):
    def form(m, k, _):
        j = k - W + shift
        return m[j + D] + 2 * (m[k] - m[j]) - (m[k - D] - m[j - D])
    return form


def linear(m, k, _):
    return 2 * m[k] - m[k - D]


def damped(weight):
    def form(m, k, _):
        return m[k] + rshr15(weight * (m[k] - m[k - D]))
    return form


def three_weights(a, b, c):
    """Weights in Q1.15 on the present, opposite and older differences."""
    def form(m, k, _):
        total = (a * (m[k] - m[k - D]) + b * (m[k + D - W] - m[k - W])
                 + c * (m[k - W] - m[k - D - W]))
        return m[k] + rshr15(total)
    return form


def median_of_three(m, k, context):
    values = [second_order(0x8000)(m, k, context), first_order(m, k, context),
              linear(m, k, context)]
    return sorted(values)[1]


def fit_blend(beta):
    def form(m, k, context):
        p_fit = context["fit"][k]
        return p_fit + rshr15(beta * (second_order(0x8000)(m, k, context) - p_fit))
    return form


def sum_change(m, k, context):
    s = context["sums"]
    s_next = s[k + D - W] + 2 * (s[k] - s[k - W]) - (s[k - D] - s[k - D - W])
    return m[k] + s_next - s[k]


def adaptive_switch(scan, scorer):
    """Design form or damped form, whichever has the smaller filtered error
    on the views that have arrived (filter 1/16)."""
    m = Ring(scan.metric)
    forms = [second_order(0x8000), damped(0x2000)]
    made = {}
    error = [0.0, 0.0]
    setpoints = {}
    for k in range(W, len(m)):
        values = []
        for form in forms:
            try:
                values.append(clamp16(form(m, k, None)))
            except IndexError:
                values.append(m[k + D - W])
        made[k] = values
        if k - D in made:
            for j in range(2):
                error[j] += (abs(made[k - D][j] - m[k]) - error[j]) / 16.0
        choice = values[0] if error[0] <= error[1] else values[1]
        setpoints[k] = scorer.setpoint(choice)
    return scorer.share(scan, setpoints)


FORMS = [
    ("design, second order, omega 1.0", second_order(0x8000)),
    ("second order, omega 0.75", second_order(0x6000)),
    ("first order, omega 1.0", first_order),
    ("plain opposite, omega 0", plain_opposite),
    ("opposite entries 4 earlier", shifted_opposite(-4)),
    ("opposite entries 4 later", shifted_opposite(4)),
    ("fit blend, beta 0.9", fit_blend(0x7333)),
    ("row-group sum, second order", sum_change),
    ("median of design, first, linear", median_of_three),
    ("linear extrapolation of p(k)", linear),
    ("damped extrapolation, a = 0.25", damped(0x2000)),
]

# best grid points at 16 and 24 channels, and the design form in the same terms
WIDTH_FORMS = [
    ("design", second_order(0x8000)),
    ("damped", damped(0x2000)),
    ("weights (0.375, 0, -0.125)", three_weights(0x3000, 0, -0x1000)),
    ("weights (0.625, 0.125, -0.125)", three_weights(0x5000, 0x1000, -0x1000)),
]


# ============================================================================
# Bounds
# ============================================================================
BOUND_TAPS = list(range(-W - 12, -W + D + 13)) + list(range(0, -16, -1))


def least_squares_bound(scan):
    """Least squares over 41 ring entries, fitted to this phantom alone.
    The error is taken on the metric directly."""
    m = np.array(scan.metric, dtype=float) / Q12
    ks = np.arange(W + 20, len(m) - D)
    x = np.column_stack([m[ks + tap] for tap in BOUND_TAPS])
    weights = np.linalg.lstsq(x, m[ks + D], rcond=None)[0]
    return float(np.mean(np.abs(x @ weights - m[ks + D]) <= LIMIT))


def hindsight_bound(scan, scorer):
    """Per view the better of the design form and the damped form."""
    best = {}
    a = predictions(scan, second_order(0x8000))
    b = predictions(scan, damped(0x2000))
    for k in a:
        if k + D >= len(scan.metric):
            continue
        target = scan.metric[k + D] / Q12
        options = [scorer.setpoint(a[k]), scorer.setpoint(b[k])]
        best[k] = min(options, key=lambda s: abs(scorer.inverted(s) - target))
    return scorer.share(scan, best)


# ============================================================================
# Error sources of the design form
# ============================================================================
def kink_events(scan):
    """Views where the largest boxcar moves or an ellipse edge crosses a ray
    inside it, from the noise-free line integrals."""
    clean = np.array(scan.clean)
    sums = np.array([np.convolve(row, np.ones(WIN), mode="valid") for row in clean])
    # windows of equal sum (a centred ellipse) do not count as a move
    place = np.zeros(len(sums), dtype=int)
    place[0] = sums[0].argmax()
    for j in range(1, len(sums)):
        best = sums[j].argmax()
        keep = sums[j][place[j - 1]] >= sums[j][best] - 1e-9
        place[j] = place[j - 1] if keep else best
    inside = np.array([np.count_nonzero(clean[j][place[j]:place[j] + WIN] > 0)
                       for j in range(len(clean))])
    events = np.zeros(len(clean), bool)
    events[1:] = (np.diff(place) != 0) | (np.diff(inside) != 0)
    return events, sums.max(axis=1) / WIN


def fit_residual(scan):
    """RMS residual of the least-squares 2theta fit over the window, every
    50th view."""
    m = np.array(scan.metric, dtype=float) / Q12
    angles = np.array([sincos(a) for a in scan.angle]) / 16384.0
    rows = np.column_stack([np.ones(len(m)), angles[:, 1], angles[:, 0]])
    residuals = []
    for k in range(W, len(m), 50):
        x, y = rows[k - W + 1:k + 1], m[k - W + 1:k + 1]
        coef = np.linalg.lstsq(x, y, rcond=None)[0]
        residuals.append(np.sqrt(np.mean((x @ coef - y) ** 2)))
    return float(np.mean(residuals))


def decompose(nch, scans, scorer, names=None):
    print("\nError sources of the design form, %d channels" % nch)
    width = max(len(name) for name in names) if names else 18
    print("%-*s %6s %6s %6s %6s %6s %6s %6s %6s %6s %6s" % (
        width, "phantom", "share", "range", "step", "events", "fitres", "offset", "error",
        "clean", "missev", "allev"))
    for i, scan in enumerate(scans):
        m = np.array(scan.metric, dtype=float) / Q12
        ks = np.arange(W, len(m) - D)
        share = scorer.share(scan, scan.setpoint)
        events, box = kink_events(scan)
        near = np.array([events[k - D + 1:k + D + 1].any()
                         or events[k - W - D + 1:k - W + D + 1].any() for k in ks])
        errors = np.abs(scorer.errors(scan, scan.setpoint))
        miss = errors > LIMIT
        offset = np.abs(m[ks + D] - m[ks + D - W])
        odd = np.zeros(len(box))
        odd[W:] = box[W:] - box[:-W]
        clean = np.abs(2 * odd[ks] - odd[ks - D] - odd[ks + D])
        clean[ks < W + D] = np.abs(odd[ks + D])[ks < W + D]
        one = m[W:W + 2 * W]
        print("%-*s %6.1f %6.2f %6.3f %6d %6.3f %6.3f %6.3f %6.3f %6.1f %6.1f" % (
            width, names[i] if names else label(scan.phantom), 100 * share, one.max() - one.min(),
            np.abs(np.diff(one)).max(), int(events[W:W + 2 * W].sum()), fit_residual(scan),
            np.percentile(offset, 95), np.percentile(errors, 95), np.percentile(clean, 95),
            100 * near[miss].mean() if miss.any() else 0.0, 100 * near.mean()))


# ============================================================================
# Parts
# ============================================================================
def load(nch, phantoms, with_fit=False):
    scans = run_scans(nch, phantoms)
    if with_fit:
        for scan, fitted in zip(scans, run_scans(nch, phantoms, blend=0)):
            scan.fit = fitted.ppred
    return scans


def check_design(scans, scorer):
    """The design form as computed here must give the model's own PPRED and
    setpoint on every record."""
    form = second_order(0x8000)
    for scan in scans:
        pred = predictions(scan, form)
        for k, value in pred.items():
            if value != scan.ppred[k] or scorer.setpoint(value) != scan.setpoint[k]:
                raise AssertionError("design form differs from the model at record %d of %s"
                                     % (k, label(scan.phantom)))


def table(title, names, rows):
    print("\n" + title)
    print("%-44s %s %6s" % ("form", " ".join("%6s" % n for n in names), "min"))
    for name, shares in rows:
        print("%-44s %s %6.1f" % (name, " ".join("%6.1f" % (100 * s) for s in shares),
                                  100 * min(shares)))


def forms_part(nch, scans, scorer):
    rows = []
    for name, form in FORMS:
        rows.append((name, [share_of(scorer, s, form, {"fit": s.fit, "sums": Ring(s.sums)})
                            for s in scans]))
    rows.append(("adaptive switch, design or damped", [adaptive_switch(s, scorer) for s in scans]))
    rows.append(("bound: least squares, 41 entries", [least_squares_bound(s) for s in scans]))
    rows.append(("bound: better of design, damped", [hindsight_bound(s, scorer) for s in scans]))
    names = ["%d" % i for i in range(len(scans))]
    table("Share within %.2f, %d channels, phantoms in the order of the legend" % (LIMIT, nch),
          names, rows)


def grid_part(nch, scans):
    """Three weights on the present, opposite and older differences, each
    from -1 to 1.5 in steps of 0.125, scored on the metric directly."""
    terms = []
    for scan in scans:
        m = np.array(scan.metric, dtype=np.int64)
        ks = np.arange(W + D, len(m) - D)
        terms.append((np.stack([m[ks], m[ks] - m[ks - D], m[ks + D - W] - m[ks - W],
                                m[ks - W] - m[ks - D - W]]), m[ks + D]))
    steps = np.arange(-8, 13) / 8.0
    results = []
    for a in steps:
        for b in steps:
            for c in steps:
                shares = [np.mean(np.abs(np.clip(np.rint(t[0] + a * t[1] + b * t[2] + c * t[3]),
                                                 0, 0xFFFF) - y) <= LIMIT * Q12)
                          for t, y in terms]
                results.append((min(shares), float(np.mean(shares)), a, b, c))
    results.sort(reverse=True)
    print("\nBest weights of p(k) + a (p(k) - p(k-d)) + b (p(k+d-W) - p(k-W))"
          " + c (p(k-W) - p(k-d-W)), %d channels" % nch)
    print("%7s %7s %7s %7s %7s" % ("a", "b", "c", "min", "mean"))
    for share, mean, a, b, c in results[:5]:
        print("%7.3f %7.3f %7.3f %7.1f %7.1f" % (a, b, c, 100 * share, 100 * mean))


def reach_phantoms():
    """Channels, semi-axes along x and y, centre, I0 and seed of each phantom
    of the reach part. The 32-channel scans at 2^20 are those of the test,
    and each one at 2^22 keeps the seed of its scan at 2^20."""
    rows = [(32, axes, centre, i0, 300 + i)
            for i, (axes, centre, i0) in enumerate(cases.PREDICTION32_PHANTOMS)]
    rows += [(32, axes, centre, 1 << 22, seed) for _, axes, centre, _, seed in rows
             if max(axes) == 170.0]
    rows.append((16, (150.0, 150.0), (-28.0, 28.0), 1 << 20, 320))
    rows += [(64, (150.0, 150.0 / ratio), centre, 1 << 20, 330 + i)
             for i, (ratio, centre) in enumerate(
                 (ratio, centre) for ratio in cases.PREDICTION_RATIOS
                 for centre in cases.PREDICTION_CENTRES)]
    return rows


def design_scans(nch, specs, blend=0x8000, **scanner):
    """Records of scans of (semi-axes, centre, I0, seed) at nch channels, with
    a reference current of 200 mA, with the scorer and the count of records
    within the limit and of records scored for each scan. ``scanner`` takes
    the ``spacing`` and ``header_i0`` of the scans. At a ``BLEND`` of 1.0 the
    design form must give the model's own records."""
    values = cases.prediction_values(nch, ma_ref=3200)
    scorer = Scorer(values)
    scans = [cases.ellipse_scan(nch, axes, centre, i0, seed, **scanner)
             for axes, centre, i0, seed in specs]
    phantoms = [(max(axes) / min(axes), centre, seed) for axes, centre, _, seed in specs]
    records = scan_records(values, scans, phantoms, blend)
    if blend == 0x8000:
        check_design(records, scorer)
    counts = []
    for scan in records:
        errors = np.abs(scorer.errors(scan, scan.setpoint))
        counts.append((int(np.count_nonzero(errors <= LIMIT)), len(errors)))
    return records, scorer, counts


def reach_part():
    """The design form on ellipses of 150 and 170 mm at 16, 32 and 64
    channels, with a reference current of 200 mA, scored as the test does."""
    print("\nDesign form, MA_REF 200 mA, views %d to %d" % (W, VIEWS - D - 1))
    print("%8s  %-40s %6s %6s %7s %10s" % ("channels", "phantom", "within", "views", "share",
                                          "max mA"))
    rows = reach_phantoms()
    sources = None
    for nch in sorted({row[0] for row in rows}):
        group = [row[1:] for row in rows if row[0] == nch]
        records, scorer, counts = design_scans(nch, group)
        names = [cases.ellipse_label(axes, centre, i0) for axes, centre, i0, _ in group]
        for name, scan, (within, views) in zip(names, records, counts):
            print("%8d  %-40s %6d %6d %6.1f%% %10.1f%s" % (
                nch, name, within, views, 100.0 * within / views, max(scan.setpoint) / 16.0,
                "" if within >= 0.95 * views else "  below 95 %"))
        if nch == 32:
            sources = (records, scorer, names)
    decompose(32, *sources)


# Channels, semi-axes along x and y, centre, I0 and seeds of each phantom of
# the angle part
ANGLE_PHANTOMS = (
    [(16, (150.0, 150.0), (-28.0, 28.0), 1 << 20, range(1000, 1040)),
     (16, (150.0, 150.0), (34.0, -20.0), 1 << 20, range(1040, 1050)),
     (16, (150.0, 150.0), (0.0, 0.0), 1 << 20, range(1050, 1060))]
    + [(32, (170.0, 68.0), centre, i0, range(1100 + 10 * i, 1105 + 10 * i))
       for i, (centre, i0) in enumerate(
           (centre, i0) for centre in ((-28.0, 28.0), (40.0, 0.0), (34.0, -20.0))
           for i0 in (1 << 20, 1 << 22))]
    + [(64, (150.0, 150.0 / ratio), centre, 1 << 20, range(1200 + 10 * i, 1203 + 10 * i))
       for i, (ratio, centre) in enumerate(
           (ratio, centre) for ratio in cases.PREDICTION_RATIOS
           for centre in cases.PREDICTION_CENTRES)])

# the ellipse of the angle part on which other settings and forms are tried
ANGLE_WORST = ((170.0, 68.0), (40.0, 0.0))

# forms that read only ring entries and the row-group sums
SETTING_FORMS = [
    ("OPP_WEIGHT 0", plain_opposite),
    ("OPP_WEIGHT 0.25", second_order(0x2000)),
    ("OPP_WEIGHT 0.5", second_order(0x4000)),
    ("OPP_WEIGHT 0.75", second_order(0x6000)),
    ("first order", first_order),
    ("opposite entries 4 earlier", shifted_opposite(-4)),
    ("opposite entries 4 later", shifted_opposite(4)),
    ("row-group sum, second order", sum_change),
    ("median of design, first, linear", median_of_three),
    ("linear extrapolation of p(k)", linear),
    ("damped extrapolation, a = 0.25", damped(0x2000)),
]
SETTING_BLENDS = [0, 0x2000, 0x4000, 0x6000]


def angle_part():
    """The design form with the channels spaced evenly in fan angle and the
    header carrying I0 itself rather than a draw, over several noise seeds
    per phantom, scored as the test does. Other register settings and forms
    are then tried on the worst ellipse."""
    print("\nDesign form, channels evenly in fan angle, header I0 not drawn,"
          " MA_REF 200 mA, views %d to %d" % (W, VIEWS - D - 1))
    print("%8s  %-40s %5s %13s %15s %9s" % ("channels", "phantom", "seeds", "within",
                                           "share", "below 95 %"))
    views = VIEWS - W - D
    angle = {"spacing": "angle", "header_i0": "mean"}
    worst = {}
    for nch, axes, centre, i0, seeds in ANGLE_PHANTOMS:
        specs = [(axes, centre, i0, seed) for seed in seeds]
        records, scorer, counts = design_scans(nch, specs, **angle)
        if any(scored != views for _, scored in counts):
            raise AssertionError("safe records in a scan of the angle part")
        within = [n for n, _ in counts]
        below = sum(1 for n in within if n < 0.95 * views)
        print("%8d  %-40s %5d %6d-%-6d %6.1f-%5.1f%% %4d of %d" % (
            nch, cases.ellipse_label(axes, centre, i0), len(within), min(within),
            max(within), 100.0 * min(within) / views, 100.0 * max(within) / views,
            below, len(within)))
        if nch == 32 and (axes, centre) == ANGLE_WORST:
            worst[i0] = (records, scorer, specs)

    (width, height), (x0, y0) = ANGLE_WORST
    print("\nOther settings and forms, 32 channels, %g x %g mm at (%g, %g) mm,"
          " share within %.2f over the seeds" % (width, height, x0, y0, LIMIT))
    doses = sorted(worst)
    print("%-36s %s" % ("setting or form", " ".join("%15s" % ("I0 2^%d" % (i0.bit_length() - 1))
                                                    for i0 in doses)))
    rows = []
    for name, form in SETTING_FORMS:
        rows.append((name, [[share_of(scorer, scan, form, {"sums": Ring(scan.sums)})
                             for scan in records]
                            for records, scorer, _ in (worst[i0] for i0 in doses)]))
    rows.append(("adaptive switch, design or damped",
                 [[adaptive_switch(scan, scorer) for scan in records]
                  for records, scorer, _ in (worst[i0] for i0 in doses)]))
    for blend in SETTING_BLENDS:
        shares = []
        for i0 in doses:
            _, _, counts = design_scans(32, worst[i0][2], blend, **angle)
            shares.append([within / scored for within, scored in counts])
        rows.append(("BLEND %.2f" % (blend / 32768.0), shares))
    for name, shares in rows:
        print("%-36s %s" % (name, " ".join("%6.1f-%5.1f%%  " % (100 * min(s), 100 * max(s))
                                           for s in shares)))
    best = max(max(max(s) for s in shares) for _, shares in rows)
    print("highest share of any setting or form on any seed: %.1f%%" % (100 * best))


def legend(phantoms):
    print("\nLegend: " + ", ".join("%d %s" % (i, label(p)) for i, p in enumerate(phantoms)))


def main():
    known = ["decompose", "forms", "grid", "widths", "held-out", "reach", "angle"]
    parts = sys.argv[1:] or known
    if set(parts) - set(known):
        print(__doc__)
        return 2
    if set(parts) & {"decompose", "forms", "grid"}:
        legend(TEST_PHANTOMS)
        for nch in (16, 64):
            scorer = Scorer(cases.prediction_values(nch))
            scans = load(nch, TEST_PHANTOMS, with_fit="forms" in parts)
            check_design(scans, scorer)
            if "decompose" in parts:
                decompose(nch, scans, scorer)
            if "forms" in parts:
                forms_part(nch, scans, scorer)
            if "grid" in parts and nch == 16:
                grid_part(nch, scans)
    if "grid" in parts:
        grid_part(24, load(24, TEST_PHANTOMS))
    if "widths" in parts:
        rows = []
        for nch in WIDTHS:
            scorer = Scorer(cases.prediction_values(nch))
            scans = load(nch, TEST_PHANTOMS)
            check_design(scans, scorer)
            for name, form in WIDTH_FORMS:
                shares = [share_of(scorer, s, form) for s in scans]
                rows.append(("%d channels, %s" % (nch, name), shares))
        table("Share within %.2f by detector width" % LIMIT,
              ["%d" % i for i in range(len(TEST_PHANTOMS))], rows)
    if "held-out" in parts:
        legend(HELD_OUT_PHANTOMS)
        rows = []
        for nch in (16, 64):
            scorer = Scorer(cases.prediction_values(nch))
            scans = load(nch, HELD_OUT_PHANTOMS)
            check_design(scans, scorer)
            for name, form in (FORMS[0], FORMS[-1]):
                rows.append(("%d channels, %s" % (nch, name.split(",")[0]),
                             [share_of(scorer, s, form) for s in scans]))
        table("Share within %.2f on held-out phantoms" % LIMIT,
              ["%d" % i for i in range(len(HELD_OUT_PHANTOMS))], rows)
    if "reach" in parts:
        reach_part()
    if "angle" in parts:
        angle_part()
    return 0


if __name__ == "__main__":
    sys.exit(main())
