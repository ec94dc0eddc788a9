# ============================================================================
# modulation.py : exp2, organ-dose window and setpoint, bit-exact
# ============================================================================
"""Modulation unit: mA = mA_ref * ZFAC * 2^x * w(PANGLE) * e with
x = gamma (p_pred - p_ref) log2 e and the ECG weight e, in the integer steps
of the modulation section of the specification. ``exp2_mantissa`` is also
checked against float64 by the self-test."""

LOG2E_Q17 = 189097
C1 = 90852
C2 = 15743
EXP2_TABLE = [int(2.0 ** (s / 64.0) * 65536.0 + 0.5) for s in range(64)]


def exponent(ppred, pref, gamma):
    e = ppred - pref
    u = e * LOG2E_Q17
    v = (u + (1 << 10)) >> 11
    y = gamma * v
    x = (y + (1 << 16)) >> 17
    return x >> 16, x & 0xFFFF


def exp2_mantissa(f):
    """M ~ 2^(f / 2^16) in Q2.15."""
    s = f >> 10
    r = f & 0x3FF
    a = r * C1
    b = (((r * r) >> 2) * C2) >> 13
    p = (1 << 17) + ((a + b + (1 << 15)) >> 16)
    k = EXP2_TABLE[s] * p
    return (k + (1 << 17)) >> 18


def window(pangle, start, width, ramp, floor):
    """Organ-dose weight in Q1.15."""
    a = (pangle - start) & 0xFFFFF
    if width == 0 or a >= width:
        return 1 << 15
    e = min(a, width - a)
    t = (1 << 15) if e >= ramp else (e << 15) // ramp
    d = (1 << 15) - floor
    return (1 << 15) - ((d * t + (1 << 14)) >> 15)


class Modulation:
    def __init__(self, window_on=True):
        self.window_on = window_on
        self.load({})

    def load(self, shadow):
        self.ma_ref = shadow.get("MA_REF", 0) & 0xFFFF
        self.gamma = min(shadow.get("GAMMA", 0) & 0xFFFF, 0x8000)
        self.p_ref = shadow.get("P_REF", 0) & 0xFFFF
        self.ws = shadow.get("ORGAN_START", 0) & 0xFFFFF
        self.ww = shadow.get("ORGAN_WIDTH", 0) & 0xFFFFF
        self.wr = shadow.get("ORGAN_RAMP", 0) & 0xFFFFF
        self.wf = min(shadow.get("ORGAN_FLOOR", 0) & 0xFFFF, 0x8000)

    def record(self, ppred, zfac, pangle, weight=1 << 15):
        i, f = exponent(ppred, self.p_ref, self.gamma)
        m = (exp2_mantissa(f) * weight) >> 15
        w = window(pangle, self.ws, self.ww, self.wr, self.wf) if self.window_on else 1 << 15
        q1 = self.ma_ref * zfac
        q2 = (m * w + (1 << 12)) >> 13
        q3 = q1 * q2
        h = 31 - i
        return min((q3 + (1 << (h - 1))) >> h, 0xFFFF)
