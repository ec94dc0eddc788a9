#!/usr/bin/python3
# ============================================================================
# mod_model.py : reference model of the modulation unit
# ============================================================================
"""Bit-exact model of mbt_mod, written from the specification."""

import math

LOG2E = 189097
C1 = 90852
C2 = 15743
TABLE = [math.floor(2 ** (s / 64) * (1 << 16) + 0.5) for s in range(64)]
ONE = 0x8000


def exponent(ppred, p_ref, gamma):
    """Steps 1 to 5: returns x in Q6.16 as a signed integer."""
    e = ppred - p_ref
    u = e * LOG2E
    v = (u + (1 << 10)) >> 11
    v_high = v >> 12
    v_low = v & 0xFFF
    y = gamma * v_high * (1 << 12) + gamma * v_low
    return (y + (1 << 16)) >> 17


def exp2(x):
    """Steps 6 to 11: returns (mantissa M in Q1.15, integer part i)."""
    i = x >> 16
    f = x & 0xFFFF
    s = f >> 10
    r = f & 0x3FF
    a = r * C1
    b = (((r * r) >> 2) * C2) >> 13
    p = (1 << 17) + ((a + b + (1 << 15)) >> 16)
    k = TABLE[s] * p
    m = (k + (1 << 17)) >> 18
    return m, i


def window(angle, start, width, ramp, floor):
    floor = min(floor, ONE)
    a = (angle - start) % (1 << 20)
    if a >= width:
        return ONE
    edge = min(a, width - a)
    if edge >= ramp:
        t = ONE
    else:
        t = (edge << 15) // ramp
    depth = ONE - floor
    return ONE - ((depth * t + (1 << 14)) >> 15)


def ecg_reduced(weight):
    """FLAGS.ECG_REDUCED of a record sampled with this weight."""
    return weight < ONE


def request(ppred, zfac, pangle, cfg, window_on=True, weight=ONE):
    gamma = min(cfg["gamma"], ONE)
    x = exponent(ppred, cfg["p_ref"], gamma)
    m, i = exp2(x)
    m_e = (m * min(weight, ONE)) >> 15
    if window_on:
        w = window(pangle, cfg["start"], cfg["width"], cfg["ramp"], cfg["floor"])
    else:
        w = ONE
    q1 = cfg["ma_ref"] * zfac
    q2 = (m_e * w + (1 << 12)) >> 13
    q3 = q1 * q2
    h = 31 - i
    if h >= 51:
        return 0
    value = (q3 + (1 << (h - 1))) >> h
    return min(value, 0xFFFF)
