#!/usr/bin/python3
# ============================================================================
# zrf_model.py : reference model of the z reference unit
# ============================================================================
"""Bit-exact model of mbt_zrf, written from the specification."""

MOD32 = 1 << 32
LAST = 4095


def signed32(value):
    value %= MOD32
    return value - MOD32 if value >> 31 else value


class ZrfModel:
    def __init__(self, zref_on=True):
        self.zref_on = zref_on
        self.table = [None] * 4096
        self.origin = 0
        self.scale = 0
        self.load_state()

    def load_state(self):
        self.z_good = 0
        self.nbad = 0
        self.last_good = False
        self.dz = 0

    def reset(self):
        self.origin = 0
        self.scale = 0
        self.load_state()

    def load(self, origin, scale):
        self.origin = origin % MOD32
        self.scale = scale % MOD32
        self.load_state()

    def commit(self, origin, scale):
        self.origin = origin % MOD32
        self.scale = scale % MOD32

    def write(self, addr, data):
        if self.zref_on:
            self.table[addr] = data & 0xFFFF

    def read(self, addr):
        if not self.zref_on:
            return 0
        return self.table[addr]

    def position(self, z):
        rel = signed32(z) - signed32(self.origin)
        if rel < 0:
            return 0, 0
        pos = rel * self.scale
        index = pos >> 24
        if index >= LAST:
            return LAST, 0
        return index, (pos >> 10) & 0x3FFF

    def record(self, couch, good, lookahead):
        """Returns (couch, zfac) of the output record."""
        if not self.zref_on:
            return couch % MOD32, 0x4000
        if good:
            if self.last_good:
                self.dz = (couch - self.z_good) % MOD32
            self.z_good = couch % MOD32
            self.nbad = 0
            self.last_good = True
            couch_out = couch % MOD32
        else:
            n = (self.nbad + 1) % MOD32
            couch_out = (self.z_good + n * self.dz) % MOD32
            self.nbad = n
            self.last_good = False
        z = (couch_out + lookahead * self.dz) % MOD32
        index, frac = self.position(z)
        a = self.table[index]
        b = self.table[min(index + 1, LAST)]
        zfac = a + (((b - a) * frac + 8192) >> 14)
        assert 0 <= zfac <= 0xFFFF
        return couch_out, zfac
