# ============================================================================
# sample_path.py : ingest, log and reduce, bit-exact
# ============================================================================
"""Sample path of the block: ingest framing and correction, the logarithm
with beam-hardening correction, and the reduction of a view to its metric.

Every step follows the integer arithmetic of the ingest, log and reduce
sections of the specification, so the metric is bit-exact. ``ln_q20`` and
``line_integral`` are also checked against float64 by the self-test.
"""

import math

import numpy as np

from packets import MASK32, crc32_words

SAMPLE_MAX = (1 << 24) - 1
MIN_BEATS = 21
LN2_Q20 = 726817
RED_RECIP = 932068
RED_SHIFT = 23
WIN = 9

# ln(1 + k/1024) in Q0.20, k = 0 .. 1024
LN_TABLE = np.array([math.floor(math.log1p(k / 1024.0) * (1 << 20) + 0.5) for k in range(1025)],
                    dtype=np.int64)
LN_STEP = LN_TABLE[1:] - LN_TABLE[:-1]

# ----------------------------------------------------------------------------
# Ingest
# ----------------------------------------------------------------------------
GOOD, CRC_FAIL, FRAME_ERR, RUNT = "good", "crc", "frame", "runt"


def judge(beats, nch, nrg):
    """Outcome of a candidate packet from its beats as received."""
    n = nch * nrg
    length = len(beats)
    if length < MIN_BEATS:
        return RUNT
    if length != 5 + n:
        return FRAME_ERR
    if crc32_words(beats[:-1]) != (beats[-1] & MASK32):
        return CRC_FAIL
    return GOOD


def header_fields(beats):
    def word(i):
        return beats[i] & MASK32 if i < len(beats) else 0
    return {"view": word(0), "angle": word(1) & 0xFFFFF, "couch": word(2),
            "i0": word(3) & 0xFFFFFF}


def correct(raw, table_words):
    """Offset and gain correction, before bad-channel replacement."""
    raw = np.asarray(raw, dtype=np.int64) & SAMPLE_MAX
    table = np.asarray(table_words, dtype=np.int64)
    offset = (table >> 16) & 0x7FFF
    gain = table & 0xFFFF
    d = np.maximum(raw - offset, 0)
    q = (d * gain + (1 << 13)) >> 14
    return np.clip(q, 1, SAMPLE_MAX)


def ingest_samples(beats, nch, nrg, gtab):
    """Corrected and replaced samples of one candidate, with row groups.

    Returns (values, rgs), one entry per sample position received, in
    order. ``gtab`` is the 8,192-word table (rg * 1024 + ch)."""
    n = nch * nrg
    samples = [b & SAMPLE_MAX for b in beats[4:4 + n]]
    count = len(samples)
    if count == 0:
        return np.zeros(0, dtype=np.int64), np.zeros(0, dtype=np.int64)
    pos = np.arange(count)
    rg = pos // nch
    ch = pos % nch
    addr = rg * 1024 + ch
    words = np.asarray(gtab, dtype=np.int64)[addr]
    c = correct(samples, words)
    bad = (words >> 31) & 1
    if not bad.any():
        return c, rg
    out = c.copy()
    i0 = header_fields(beats)["i0"]
    previous = i0 if i0 != 0 else 1
    for k in range(count):
        if bad[k]:
            left = k - 1 if ch[k] > 0 and not bad[k - 1] else None
            right = k + 1 if ch[k] < nch - 1 and k + 1 < count and not bad[k + 1] else None
            if left is not None and right is not None:
                value = (int(c[left]) + int(c[right]) + 1) >> 1
            elif left is not None:
                value = int(c[left])
            elif right is not None:
                value = int(c[right])
            else:
                value = previous
            out[k] = value
        previous = int(out[k])
    return out, rg


# ----------------------------------------------------------------------------
# Log
# ----------------------------------------------------------------------------
def ln_q20(x):
    """L(x) in Q5.20 for 24-bit integers x (0 is taken as 1)."""
    x = np.maximum(np.asarray(x, dtype=np.int64), 1)
    e = np.frexp(x.astype(np.float64))[1].astype(np.int64) - 1
    m = x << (23 - e)
    i = (m >> 13) & 1023
    t = m & 0x1FFF
    return e * LN2_Q20 + LN_TABLE[i] + ((LN_STEP[i] * t + (1 << 12)) >> 13)


def line_integral(i0, samples):
    """p = ln(I0/I) in Q4.12, rounded half up, clamped to [0, 65535]."""
    d = int(ln_q20(np.array([i0]))[0]) - ln_q20(samples)
    p = (d + (1 << 7)) >> 8
    return np.clip(p, 0, 65535)


def to_signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def beam_hardening(p, c1, c2, c3):
    """Cubic correction by Horner's rule in the integer steps of the spec."""
    p = np.asarray(p, dtype=np.int64)
    c1 = c1 & 0xFFFF
    c2 = to_signed(c2, 16)
    c3 = to_signed(c3, 16)
    a = p * c3
    h1 = c2 + ((a + (1 << 15)) >> 16)
    b = p * h1
    h2 = c1 + ((b + (1 << 15)) >> 16)
    c = p * h2
    return np.clip((c + (1 << 13)) >> 14, 0, 65535)


# ----------------------------------------------------------------------------
# Reduce
# ----------------------------------------------------------------------------
def metric_of(p, rgs, nrg, helical, lead_last):
    """Metric of one view from its line integrals and row groups."""
    maxsum = [0] * 8
    p = np.asarray(p, dtype=np.int64)
    rgs = np.asarray(rgs, dtype=np.int64)
    for g in range(8):
        run = p[rgs == g]
        if len(run) >= WIN:
            sums = np.convolve(run, np.ones(WIN, dtype=np.int64), mode="valid")
            maxsum[g] = int(sums.max())
    if not helical:
        smax = max(maxsum)
    elif lead_last:
        smax = maxsum[(nrg - 1) & 7]
    else:
        smax = maxsum[0]
    return ((smax + 4) * RED_RECIP) >> RED_SHIFT


class SamplePath:
    """Metric of each accepted view from its beats."""

    def __init__(self, nch, nrg, gtab=None, bhc=(0x4000, 0, 0), bhc_on=True,
                 helical=False, lead_last=False):
        self.nch = nch
        self.nrg = nrg
        self.gtab = np.asarray(gtab if gtab is not None else [0x4000] * 8192, dtype=np.int64)
        self.bhc = bhc
        self.bhc_on = bhc_on
        self.helical = helical
        self.lead_last = lead_last

    def line_integrals(self, beats):
        values, rgs = ingest_samples(beats, self.nch, self.nrg, self.gtab)
        i0 = header_fields(beats)["i0"]
        p = line_integral(i0, values) if len(values) else np.zeros(0, dtype=np.int64)
        if self.bhc_on:
            p = beam_hardening(p, *self.bhc)
        return p, rgs

    def metric(self, beats):
        p, rgs = self.line_integrals(beats)
        return metric_of(p, rgs, self.nrg, self.helical, self.lead_last)
