# ============================================================================
# angle.py : angle unit and sine and cosine of 2 theta, bit-exact
# ============================================================================
"""Angle unit: unwrap, rotation starts, mean increment, prediction of bad
views and of the target angle, and the quarter-wave ``sincos`` of the
shared pipeline. Integer steps follow the angle section of the
specification. Commit attachment is decided by the caller, which knows the
timing, and passed in as ``attach``.
"""

import math

M20 = (1 << 20) - 1
M32 = (1 << 32) - 1

SIN_B = [math.floor(16384.0 * math.sin(math.pi / 2.0 * i / 256.0) + 0.5) for i in range(257)]
SIN_E = [SIN_B[i + 1] - SIN_B[i] for i in range(256)] + [0]


def quarter(x):
    i = x >> 9
    f = x & 0x1FF
    return SIN_B[i] + ((SIN_E[i] * f + (1 << 8)) >> 9)


def sincos(angle):
    """(sin 2theta, cos 2theta) in signed Q1.14 for a 20-bit angle."""
    q = (angle >> 17) & 3
    p = angle & 0x1FFFF
    m = (1 << 17) - p
    if q == 0:
        return quarter(p), quarter(m)
    if q == 1:
        return quarter(m), -quarter(p)
    if q == 2:
        return -quarter(p), -quarter(m)
    return -quarter(m), quarter(p)


def sext20(x):
    x &= M20
    return x - (1 << 20) if x >> 19 else x


class Angle:
    def __init__(self):
        self.incr = 0
        self.load(0)

    def load(self, nom_incr):
        self.first = True
        self.have_good = False
        self.a_g = 0
        self.v_g = 0
        self.nbad = 0
        self.a_p = 0
        self.u_p = 0
        self.rev = 0
        self.meas = False
        self.spoil = False
        self.u_r = 0
        self.cnt = 0
        self.incr = nom_incr & M32
        self.pend = 0
        self.q = 0

    def record(self, good, view, angle, lookahead):
        """Fields of one record: dict with view, angle, target, pangle,
        psin, pcos, rot_start, backward."""
        if self.pend == 1:
            self.incr = self.q
        if self.pend:
            self.pend -= 1

        if good:
            n = 0
            angle &= M20
            view &= M32
        else:
            n = (self.nbad + 1) & M32
            angle = (self.a_g + (((n * self.incr) & M32) + (1 << 11) >> 12)) & M20
            view = (self.v_g + n) & M32

        pangle = (angle + (((lookahead * self.incr) & M32) + (1 << 11) >> 12)) & M20
        target = (view + lookahead) & M32
        psin, pcos = sincos(pangle)

        u = angle if self.first else (self.u_p + sext20(angle - self.a_p)) & M32
        r = (u >> 20) & 0xFFF
        backward = good and self.have_good and sext20(angle - self.a_g) < 0
        diff = (r - self.rev) & 0xFFF
        rot_start = (not self.first) and 1 <= diff <= 2047

        spoil = self.spoil or backward
        if rot_start and self.meas and not spoil and self.cnt != 65535:
            dividend = (((u - self.u_r) & M32) & 0x1FFFFF) << 12
            self.q = (dividend // (self.cnt + 1)) & M32
            self.pend = 2
        if rot_start:
            self.meas = True
            self.u_r = u
            self.cnt = 0
            self.spoil = False
        else:
            self.cnt = min(self.cnt + 1, 65535)
            self.spoil = spoil

        if self.first or rot_start:
            self.rev = r
        self.first = False
        self.a_p = angle
        self.u_p = u
        if good:
            self.a_g = angle
            self.v_g = view
            self.have_good = True
            self.nbad = 0
        else:
            self.nbad = n

        return {"view": view, "angle": angle, "target": target, "pangle": pangle,
                "psin": psin, "pcos": pcos, "rot_start": rot_start, "backward": backward}
