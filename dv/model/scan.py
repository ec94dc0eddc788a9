# ============================================================================
# scan.py : view sequences of phantom scans
# ============================================================================
"""View packets of phantom scans, with the correction table that the DAS
counts were made for."""

import numpy as np

from packets import build_view
from phantom import ANGLE_COUNTS, Scanner, axis_ratio_phantom


class Scan:
    """A scan of one phantom. ``offset``, ``gain`` and ``bad`` describe the
    channels (arrays of nrg x nch); the table words that undo them are
    ``table()``."""

    def __init__(self, nch=16, nrg=1, nviews=1200, phantom=None, couch_step=0,
                 angle_start=0, couch_start=0, seed=1, offset=None, gain=None,
                 bad=None, i0=1 << 22, jitter=0, spacing="distance", header_i0="draw"):
        self.scanner = Scanner(nch, nrg, nviews, i0=i0, angle_start=angle_start,
                               couch_start=couch_start, couch_step=couch_step, seed=seed,
                               spacing=spacing, header_i0=header_i0)
        self.phantom = phantom or axis_ratio_phantom(1.5)
        self.nch = nch
        self.nrg = nrg
        self.offset = offset
        self.gain = gain
        self.bad = bad
        self.jitter = jitter
        self.rng = np.random.default_rng(seed + 1000)

    def table(self):
        """Gain table words, 8,192 entries at rg * 1024 + ch."""
        words = [0x4000] * 8192
        for rg in range(self.nrg):
            for ch in range(self.nch):
                gain_q14 = 0x4000
                offset = 0
                if self.gain is not None:
                    gain_q14 = int(round(self.gain[rg][ch] * 16384))
                if self.offset is not None:
                    offset = int(self.offset[rg][ch])
                mask = 1 if self.bad is not None and self.bad[rg][ch] else 0
                words[rg * 1024 + ch] = (mask << 31) | (offset << 16) | gain_q14
        return words

    def view(self, number):
        sc = self.scanner
        i0, raw = sc.counts(self.phantom, number,
                            None if self.offset is None else np.asarray(self.offset, dtype=float),
                            None if self.gain is None else np.asarray(self.gain, dtype=float))
        angle = sc.angle_of(number)
        if self.jitter:
            angle = (angle + int(self.rng.integers(-self.jitter, self.jitter + 1))) % ANGLE_COUNTS
        return build_view(number, angle, sc.couch_of(number), i0, raw)

    def views(self, first, count):
        return [self.view(v) for v in range(first, first + count)]
