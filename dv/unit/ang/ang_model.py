#!/usr/bin/python3
# ============================================================================
# ang_model.py : reference model of angle and sine-cosine
# ============================================================================
"""Bit-exact model of mbt_sincos and mbt_ang, written from the specification."""

import math

ANGLE_MOD = 1 << 20
VIEW_MOD = 1 << 32
REV_MOD = 1 << 12
CNT_MAX = 65535

FLG_PRED_ONLY = 0
FLG_ROT_START = 8
FLG_COMMIT = 9


# ----------------------------------------------------------------------------
# Sine and cosine
# ----------------------------------------------------------------------------
SC_BASE = [math.floor(16384 * math.sin(math.pi / 2 * i / 256) + 0.5)
           for i in range(257)]
SC_SLOPE = [SC_BASE[i + 1] - SC_BASE[i] for i in range(256)] + [0]


def quarter(x):
    i = x >> 9
    f = x & 511
    return SC_BASE[i] + ((SC_SLOPE[i] * f + 256) >> 9)


def sincos(angle):
    q = (angle >> 17) & 3
    p = angle & 0x1FFFF
    m = (1 << 17) - p
    direct = quarter(p)
    mirror = quarter(m)
    if q == 0:
        return direct, mirror
    if q == 1:
        return mirror, -direct
    if q == 2:
        return -direct, -mirror
    return -mirror, direct


def sext20(value):
    value &= ANGLE_MOD - 1
    return value - ANGLE_MOD if value & (1 << 19) else value


# ----------------------------------------------------------------------------
# Angle unit
# ----------------------------------------------------------------------------
class AngModel:
    def __init__(self):
        self.incr = 0
        self.load(0)

    def load(self, nom_incr):
        self.first = True
        self.have_good = False
        self.a_good = 0
        self.v_good = 0
        self.nbad = 0
        self.a_prev = 0
        self.u_prev = 0
        self.rev = 0
        self.meas = False
        self.spoil = False
        self.u_rot = 0
        self.cnt = 0
        self.incr = nom_incr
        self.pend = 0
        self.quot = 0

    def record(self, view, angle, flags, lookahead):
        """Returns (view, angle, target, pangle, sin, cos, rot_start)."""
        # step 1
        if self.pend == 1:
            self.incr = self.quot
        if self.pend:
            self.pend -= 1
        # step 2
        good = not (flags >> FLG_PRED_ONLY) & 1
        if good:
            n = 0
            angle_out = angle
            view_out = view
        else:
            n = (self.nbad + 1) % VIEW_MOD
            prod = (n * self.incr) % VIEW_MOD
            angle_out = (self.a_good + ((prod + 2048) >> 12)) % ANGLE_MOD
            view_out = (self.v_good + n) % VIEW_MOD
        # step 3
        dprod = (lookahead * self.incr) % VIEW_MOD
        pangle = (angle_out + ((dprod + 2048) >> 12)) % ANGLE_MOD
        target = (view_out + lookahead) % VIEW_MOD
        sin2, cos2 = sincos(pangle)
        # step 4
        if self.first:
            unwrap = angle_out
        else:
            unwrap = (self.u_prev + sext20(angle_out - self.a_prev)) % VIEW_MOD
        rev = unwrap >> 20
        # step 5
        back = good and self.have_good and sext20(angle_out - self.a_good) < 0
        # step 6
        rev_step = (rev - self.rev) % REV_MOD
        rot = (not self.first) and 1 <= rev_step <= 2047
        # measurement
        spoil_now = self.spoil or back
        if rot and self.meas and not spoil_now and self.cnt != CNT_MAX:
            advance = (unwrap - self.u_rot) % (1 << 21)
            self.quot = (advance << 12) // (self.cnt + 1)
            assert self.quot < (1 << 32)
            self.pend = 2
        if rot:
            self.meas = True
            self.u_rot = unwrap
            self.cnt = 0
            self.spoil = False
        else:
            self.cnt = min(self.cnt + 1, CNT_MAX)
            self.spoil = spoil_now
        # state update
        if self.first or rot:
            self.rev = rev
        self.first = False
        self.a_prev = angle_out
        self.u_prev = unwrap
        if good:
            self.a_good = angle_out
            self.v_good = view_out
            self.have_good = True
            self.nbad = 0
        else:
            self.nbad = n
        return view_out, angle_out, target, pangle, sin2, cos2, rot
