# ============================================================================
# zref.py : couch prediction and z reference factor, bit-exact
# ============================================================================
"""Z reference unit: couch step between consecutive good views, couch of a
bad view, predicted position of the target and the interpolated scout
factor in Q2.14, as the z reference section of the specification gives."""

M32 = (1 << 32) - 1
ONE = 0x4000


def s32(x):
    x &= M32
    return x - (1 << 32) if x >> 31 else x


class ZRef:
    def __init__(self, enabled=True, table=None):
        self.enabled = enabled
        self.table = list(table) if table is not None else [ONE] * 4096
        self.org = 0
        self.scl = 0
        self.load(0, 0)

    def load(self, origin, scale):
        self.z_g = 0
        self.nbad = 0
        self.last_good = False
        self.dz = 0
        self.commit(origin, scale)

    def commit(self, origin, scale):
        self.org = s32(origin)
        self.scl = scale & M32

    def record(self, good, couch, lookahead):
        """(COUCH, ZFAC, predicted Z) of one record."""
        if not self.enabled:
            return couch & M32, ONE, None
        if good:
            couch = s32(couch)
            if self.last_good:
                self.dz = s32(couch - self.z_g)
            self.z_g = couch
            self.nbad = 0
            self.last_good = True
        else:
            n = (self.nbad + 1) & M32
            couch = s32(self.z_g + ((n * self.dz) & M32))
            self.nbad = n
            self.last_good = False
        z = s32(couch + ((lookahead * self.dz) & M32))

        r = z - self.org
        if r < 0:
            index, frac = 0, 0
        else:
            p = r * self.scl
            if (p >> 24) >= 4095:
                index, frac = 4095, 0
            else:
                index, frac = p >> 24, (p >> 10) & 0x3FFF
        a = self.table[index]
        b = self.table[min(index + 1, 4095)]
        zfac = a + (((b - a) * frac + (1 << 13)) >> 14)
        return couch & M32, zfac, z
