# ============================================================================
# fit_model.py : fit unit reference model, bit for bit
# ============================================================================

import numpy as np

FLG_PRED_ONLY = 0
FLG_REF_ONLY = 1
FLG_COMMIT = 9
FLG_OPP_USED = 10
FLG_FIT_USED = 11

V_MAX = 8191
WEIGHT_ONE = 0x8000


def rshr(x, k):
    return (x + (1 << (k - 1))) >> k if k > 0 else x


def mag_bits(x):
    return x.bit_length() if x >= 0 else (-x - 1).bit_length()


def normalize(values):
    q = max(0, max(mag_bits(v) for v in values) - 17)
    return [v >> q for v in values], q


def recip_rom(i):
    den = (1 << 17) + 512 * i + 256
    return (2 * (1 << 34) + den) // (2 * den)


def in_s18(x):
    return -(1 << 17) <= x < (1 << 17)


def solve(sums, pcos, psin):
    """Returns (P_fit, D', q) from the nine sums of the window."""
    n, sc, ss, scc, sss, scs, sp, spc, sps = sums
    big_l = max(n.bit_length(), 3)
    a00 = n << (17 - big_l)
    a01 = rshr(sc, big_l - 3)
    a02 = rshr(ss, big_l - 3)
    a11 = rshr(scc, big_l + 11)
    a22 = rshr(sss, big_l + 11)
    a12 = rshr(scs, big_l + 11)
    b0 = rshr(sp, big_l - 1)
    b1 = rshr(spc, big_l + 13)
    b2 = rshr(sps, big_l + 13)
    for v in (a00, a01, a02, a11, a22, a12, b0, b1, b2):
        assert in_s18(v), v

    c00 = a11 * a22 - a12 * a12
    c11 = a00 * a22 - a02 * a02
    c22 = a00 * a11 - a01 * a01
    c01 = a02 * a12 - a01 * a22
    c02 = a01 * a12 - a02 * a11
    c12 = a01 * a02 - a00 * a12
    (c00, c11, c22, c01, c02, c12), q = normalize([c00, c11, c22, c01, c02, c12])
    det = a00 * c00 + a01 * c01 + a02 * c02

    u0 = (1 << 14) * c00 + pcos * c01 + psin * c02
    u1 = (1 << 14) * c01 + pcos * c11 + psin * c12
    u2 = (1 << 14) * c02 + pcos * c12 + psin * c22
    (u0, u1, u2), q2 = normalize([u0, u1, u2])
    num = u0 * b0 + u1 * b1 + u2 * b2
    (num_n,), q3 = normalize([num])

    if det <= 0:
        return 0, det, q
    e = det.bit_length() - 1
    m = det >> (e - 17) if e >= 17 else det << (17 - e)
    y0 = recip_rom((m >> 9) & 0xFF)
    r = (1 << 34) - m * y0
    assert abs(r) <= (1 << 25)
    y1 = y0 + ((y0 * (r >> 9)) >> 25)
    y = min(y1, (1 << 17) - 1)
    g = num_n * y
    k = e + 15 - q2 - q3
    if g <= 0:
        p_fit = 0
    elif k < 0:
        p_fit = 0xFFFF
    else:
        p_fit = min(0xFFFF, rshr(g, k))
    return p_fit, det, q


def limit_weight(value):
    return min(value, WEIGHT_ONE)


def opposite_corrected(omega, p_opp, p0, p1, p2, p3):
    """Opposite value plus the weighted, extrapolated odd part."""
    extrapolated = 2 * (p0 - p1) - (p2 - p3)
    extrapolated = min(max(extrapolated, -(1 << 17)), (1 << 17) - 1)
    return min(max(p_opp + rshr(omega * extrapolated, 15), 0), 0xFFFF)


def fit_usable(v, w, n, det, q, floor):
    return v > w and 2 * n >= w and det > 0 and (det << q) > (floor << 16)


def blend(fit_ok, p_fit, opp_ok, p_opp, beta, p_ref):
    """Returns (PPRED, REF_ONLY, OPP_USED, FIT_USED)."""
    if fit_ok and opp_ok:
        x = p_fit + rshr(beta * (p_opp - p_fit), 15)
        return min(max(x, 0), 0xFFFF), 0, 1, 1
    if fit_ok:
        return p_fit, 0, 0, 1
    if opp_ok:
        return p_opp, 0, 1, 0
    return p_ref, 1, 0, 0


def lstsq_fit(entries, pcos, psin):
    """Float64 least squares over columns (c, s, p) in raw units, in Q4.12."""
    c = np.asarray(entries[0], dtype=np.float64) / 16384.0
    s = np.asarray(entries[1], dtype=np.float64) / 16384.0
    p = np.asarray(entries[2], dtype=np.float64)
    a = np.stack([np.ones_like(c), c, s], axis=1)
    x, *_ = np.linalg.lstsq(a, p, rcond=None)
    return x[0] + x[1] * pcos / 16384.0 + x[2] * psin / 16384.0


class FitModel:
    """Transaction-level model of mbt_fit."""

    def __init__(self, depth=4096, opposite_on=1):
        self.depth = depth
        self.opposite_on = opposite_on
        self.ring_valid = np.zeros(depth, dtype=bool)
        self.ring_c = np.zeros(depth, dtype=np.int64)
        self.ring_s = np.zeros(depth, dtype=np.int64)
        self.ring_p = np.zeros(depth, dtype=np.int64)
        self.reset()

    def reset(self):
        self.v = 0
        self.w = 0
        self.p_ref = 0
        self.beta = 0
        self.omega = 0
        self.sums = [0] * 9

    def load(self, w, p_ref, beta, omega=0):
        self.v = 0
        self.w = w
        self.p_ref = p_ref
        self.beta = limit_weight(beta) if self.opposite_on else 0
        self.omega = limit_weight(omega) if self.opposite_on else 0
        self.sums = [0] * 9

    @staticmethod
    def terms(c, s, p):
        return [1, c, s, c * c, s * s, c * s, p, p * c, p * s]

    def entry(self, address):
        return (bool(self.ring_valid[address]), int(self.ring_c[address]),
                int(self.ring_s[address]), int(self.ring_p[address]))

    def record(self, seq, c, s, metric, flags, pcos, psin, d, floor,
               shd_p_ref, shd_beta, shd_omega=0):
        """c, s: mbt_sincos of the record's ANGLE. Returns a result dict."""
        if (flags >> FLG_COMMIT) & 1:
            self.p_ref = shd_p_ref
            self.beta = limit_weight(shd_beta) if self.opposite_on else 0
            self.omega = limit_weight(shd_omega) if self.opposite_on else 0
        self.v = min(self.v + 1, V_MAX)
        valid = not ((flags >> FLG_PRED_ONLY) & 1)
        w = self.w
        leave = self.entry((seq - w) % self.depth)
        opp = self.entry((seq + d - w) % self.depth)
        recent = self.entry((seq - d) % self.depth)
        older = self.entry((seq - d - w) % self.depth)
        address = seq % self.depth
        self.ring_valid[address] = valid
        self.ring_c[address] = c
        self.ring_s[address] = s
        self.ring_p[address] = metric
        if w > 0 and valid:
            t = self.terms(c, s, metric)
            self.sums = [a + b for a, b in zip(self.sums, t)]
        if w > 0 and self.v > w and leave[0]:
            t = self.terms(leave[1], leave[2], leave[3])
            self.sums = [a - b for a, b in zip(self.sums, t)]
        p_fit, det, q = solve(self.sums, pcos, psin)
        fit_ok = fit_usable(self.v, w, self.sums[0], det, q, floor)
        opp_ok = bool(self.opposite_on and self.v > w and d < w and opp[0])
        p_opp = opp[3] if opp_ok else 0
        corrected = (opp_ok and self.v > w + d and d + w < self.depth and valid
                     and leave[0] and recent[0] and older[0])
        if corrected:
            p_opp = opposite_corrected(self.omega, p_opp, metric, leave[3],
                                       recent[3], older[3])
        ppred, ref_only, opp_used, fit_used = blend(
            fit_ok, p_fit, opp_ok, p_opp, self.beta, self.p_ref)
        return dict(sums=list(self.sums), p_fit=p_fit, det=det, q=q,
                    fit_ok=fit_ok, opp_ok=opp_ok, p_opp=p_opp, corrected=corrected,
                    roles_bad=(not valid, not leave[0], not recent[0], not older[0]),
                    ppred=ppred,
                    ref_only=ref_only, opp_used=opp_used, fit_used=fit_used)

    def window(self, seq):
        """Valid (c, s, p) columns of the present window of record seq."""
        span = min(self.w, self.v)
        index = (seq - np.arange(span)) % self.depth
        keep = index[self.ring_valid[index]]
        return self.ring_c[keep], self.ring_s[keep], self.ring_p[keep]
