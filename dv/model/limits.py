# ============================================================================
# limits.py : limiter, checker and validation, bit-exact
# ============================================================================
"""Limiter and checker with their shared history rules, and the validation
of a register set.

The limiter and the checker keep identical history in the hardware, so the
model keeps one ``History`` for both and computes the limiter's MALIM, the
checker's tests and the safe setpoint from it, in the integer arithmetic of
the limiter and checker sections of the specification. Cooling while the
block is disabled depends on the number of cycles and is applied by the
caller through ``cool``.
"""

from regs import ecg_window_reasons

M32 = (1 << 32) - 1

FAIL_MIN = 1 << 0
FAIL_MAX = 1 << 1
FAIL_POWER = 1 << 2
FAIL_SLEW_UP = 1 << 3
FAIL_SLEW_DOWN = 1 << 4
FAIL_HEAT = 1 << 5
FAIL_BUDGET = 1 << 6


def sub0(x, y):
    return max(x - y, 0)


class Static:
    """Static values the limits use."""

    def __init__(self, kv, ma_min, ma_max, nviews, kcool, kheat, shift, heat_init):
        self.kv = kv
        self.min = ma_min
        self.max = ma_max
        self.n = nviews
        self.kc = kcool
        self.kh = kheat
        self.s = shift
        self.heat_init = heat_init

    def heat_of(self, m):
        return (self.kv * self.kh * m) >> self.s

    def decay(self, h):
        return h - ((h * self.kc) >> 32)


class Active:
    """Active copies of the shadow set and derived constants."""

    def __init__(self, static, shadow):
        self.up = shadow["SLEW_UP"] & 0xFFFF
        self.down = shadow["SLEW_DOWN"] & 0xFFFF
        self.limit = shadow["HEAT_LIMIT"] & M32
        self.budget = shadow["BUDGET"] & M32
        self.fallback = shadow["FALLBACK"] & 0xFFFF
        self.pcap = shadow["POWER_CAP"] & M32
        self.pcap_ma = min(self.pcap // static.kv, 0xFFFF) if static.kv else 0
        kk = static.kv * static.kh
        self.recip = (1 << 40) // kk if kk else 0


class History:
    def __init__(self):
        self.ref = 0
        self.s = 0
        self.ring = [0] * 8192
        self.p = 0
        self.fill = 0
        self.h = 0
        self.psnap = 0
        self.fsnap = 0

    def clear(self, st):
        self.s = (st.n - 1) * st.min
        self.p = 0
        self.fill = 0
        self.ref = st.min

    def heat_init(self, st):
        self.h = st.heat_init & M32
        self.psnap = self.h
        self.fsnap = 0

    def cool(self, st, steps):
        for _ in range(steps):
            self.h = st.decay(self.h)

    def heat_bound(self, st, act, p):
        return min((sub0(act.limit, p) * act.recip << st.s) >> 40, (1 << 17) - 1)

    def apply(self, st, act, f, safe):
        dh = st.decay(self.h)
        self.psnap = st.decay(dh)
        self.fsnap = f
        self.h = min(dh + st.heat_of(f), M32)
        leaving = self.ring[self.p] if self.fill == st.n - 1 else st.min
        self.s = self.s - leaving + f
        self.ring[self.p] = f
        self.p = 0 if self.p >= st.n - 2 else self.p + 1
        self.fill = min(self.fill + 1, st.n - 1)
        self.ref = min(f, act.fallback) if safe else f


def limit_terms(hist, st, act, q):
    """Caps, slew window and MALIM of the limiter's steps 1 to 6."""
    h = min(sub0(hist.heat_bound(st, act, hist.psnap), hist.fsnap), 0xFFFF)
    b = min(sub0(act.budget, hist.s), 0xFFFF)
    hi = min(hist.ref + act.up, 0xFFFF)
    lo = sub0(hist.ref, act.down)
    v = min(max(q, lo), hi)
    u = min(st.max, act.pcap_ma, h, b)
    m = max(st.min, min(v, u))
    return {"h": h, "b": b, "hi": hi, "lo": lo, "v": v, "u": u, "m": m}


def limit(hist, st, act, q):
    """MALIM and the cap-cut flag for request q."""
    t = limit_terms(hist, st, act, q)
    return t["m"], t["m"] < t["lo"]


BOUND_NONE = 0
BOUND_MAX = 1
BOUND_POWER = 2
BOUND_HEAT = 3
BOUND_BUDGET = 4
BOUND_FLOOR = 5


def bound_code(hist, st, act, q):
    """Code of the limit that decided MALIM, the limiter's step 8."""
    t = limit_terms(hist, st, act, q)
    if min(t["v"], t["u"]) < st.min:
        return BOUND_FLOOR
    if t["u"] < t["v"]:
        for code, cap in ((BOUND_MAX, st.max), (BOUND_POWER, act.pcap_ma),
                          (BOUND_HEAT, t["h"]), (BOUND_BUDGET, t["b"])):
            if cap == t["u"]:
                return code
    return BOUND_NONE


def check(hist, st, act, m, cap_cut):
    """Failed-check vector of the checker for MALIM m."""
    failed = 0
    r = hist.ref
    if m < st.min:
        failed |= FAIL_MIN
    if m > st.max:
        failed |= FAIL_MAX
    if st.kv * m > act.pcap:
        failed |= FAIL_POWER
    if m - r > act.up:
        failed |= FAIL_SLEW_UP
    if r - m > act.down and not cap_cut:
        failed |= FAIL_SLEW_DOWN
    if st.decay(hist.h) + st.heat_of(m) > act.limit:
        failed |= FAIL_HEAT
    if hist.s + m > act.budget:
        failed |= FAIL_BUDGET
    return failed


def safe_setpoint(hist, st, act):
    h_c = min(sub0(hist.heat_bound(st, act, hist.psnap), hist.fsnap), 0xFFFF)
    return max(st.min, min(act.fallback, min(hist.ref + act.up, 0xFFFF),
                           min(sub0(act.budget, hist.s), 0xFFFF), h_c))


# ----------------------------------------------------------------------------
# Validation
# ----------------------------------------------------------------------------
REF_MIN_MAX = 1 << 0
REF_MIN_POWER = 1 << 1
REF_MIN_HEAT = 1 << 2
REF_MIN_BUDGET = 1 << 3
REF_FB_RANGE = 1 << 4
REF_FB_POWER = 1 << 5
REF_FB_HEAT = 1 << 6
REF_FB_BUDGET = 1 << 7
REF_BUDGET_LOWERED = 1 << 9
REF_STATIC_RANGE = 1 << 10
REF_HEAT_BELOW = 1 << 11
REF_NOT_DRAINED = 1 << 12
REF_ECG_FLOOR = 1 << 13
REF_ECG_WINDOW = 1 << 14
REF_ECG_RAMP = 1 << 15

# Records ahead of the marked one whose heat the margin covers
HEAT_RECORDS = 3


def static_ok(regs):
    nch = regs["GEOMETRY"] & 0x7FF
    nrg = (regs["GEOMETRY"] >> 16) & 0xF
    n = regs["NVIEWS"] & 0x1FFF
    d = regs["LOOKAHEAD"] & 0x1FF
    kv = regs["KV%d" % (regs["KV_SEL"] & 3)] & 0xFF
    return (16 <= nch <= 1024 and 1 <= nrg <= 8 and nch * nrg <= 8192
            and 600 <= n <= 4800 and n % 2 == 0 and 1 <= d <= 256 and kv >= 1
            and (regs["HEAT_KHEAT"] & 0xFFFF) >= 1 and (regs["ACK_DEADLINE"] & 0xFFFF) >= 1
            and (regs["VIEW_PERIOD"] & 0xFFFFFF) >= 21)


def heat_margin(regs):
    """Heat margin M of a commit validation, ``HEAT_RECORDS`` records at
    heat(max) of the active kV entry."""
    sel = regs["KV_SEL"] & 3
    kv = regs["KV%d" % sel] & 0xFF
    hi = (regs["KV%d_LIMITS" % sel] >> 16) & 0xFFFF
    return HEAT_RECORDS * ((kv * hi * (regs["HEAT_KHEAT"] & 0xFFFF)) >> (regs["HEAT_SHIFT"] & 0x3F))


def heat_checked(limit, in_force):
    """True when a commit of heat limit ``limit`` is subject to the heat
    check, which is only when it lowers the limit in force."""
    if in_force is None:
        raise ValueError("heat check of a commit without the limit in force")
    return (limit & M32) < (in_force & M32)


def validate(regs, present_heat, enable=True, hist_kept=False, hist_budget=0,
             will_clear=True, drained=True, margin=0, in_force=None):
    """Refusal bits of a validation of the register values ``regs``.
    ``present_heat`` is the heat in the cycle the checks are evaluated,
    ``margin`` the heat margin, 0 at an enable, and ``in_force`` the heat
    limit in force, which a commit needs."""
    sel = regs["KV_SEL"] & 3
    kv = regs["KV%d" % sel] & 0xFF
    limits = regs["KV%d_LIMITS" % sel]
    lo, hi = limits & 0xFFFF, (limits >> 16) & 0xFFFF
    n = regs["NVIEWS"] & 0x1FFF
    fb = regs["FALLBACK"] & 0xFFFF
    pcap = regs["POWER_CAP"] & M32
    budget = regs["BUDGET"] & M32
    limit_h = regs["HEAT_LIMIT"] & M32
    kh = regs["HEAT_KHEAT"] & 0xFFFF
    s = regs["HEAT_SHIFT"] & 0x3F
    kc = regs["HEAT_KCOOL"] & M32
    cool = (limit_h * kc) >> 32

    def heat(m):
        return (kv * m * kh) >> s

    bits = 0
    if lo > hi:
        bits |= REF_MIN_MAX
    if kv * lo > pcap:
        bits |= REF_MIN_POWER
    if heat(lo) > cool:
        bits |= REF_MIN_HEAT
    if n * lo > budget:
        bits |= REF_MIN_BUDGET
    if fb < lo or fb > hi:
        bits |= REF_FB_RANGE
    if kv * fb > pcap:
        bits |= REF_FB_POWER
    if heat(fb) > cool:
        bits |= REF_FB_HEAT
    if n * fb > budget:
        bits |= REF_FB_BUDGET
    if hist_kept and (not enable or not will_clear) and budget < hist_budget:
        bits |= REF_BUDGET_LOWERED
    if enable and not static_ok(regs):
        bits |= REF_STATIC_RANGE
    checked = enable or heat_checked(limit_h, in_force)
    if checked and present_heat + margin > limit_h:
        bits |= REF_HEAT_BELOW
    if enable and not drained:
        bits |= REF_NOT_DRAINED

    # ECG window, only with the ECG enable on; a build without the unit
    # reads its registers as zero
    if regs.get("ECG_CTRL", 0) & 1:
        window = regs.get("ECG_WINDOW", 0)
        bits |= ecg_window_reasons(regs.get("ECG_GATE", 0), window & 0xFFFF, window >> 16,
                                   regs.get("ECG_RAMP", 0) & 0xFFFF,
                                   regs.get("ECG_FLOOR", 0) & 0xFFFF)
    return bits
