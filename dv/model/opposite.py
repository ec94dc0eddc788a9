# ============================================================================
# opposite.py : opposite-view correction by the odd part, bit-exact
# ============================================================================
"""Correction of the opposite entry by the odd part of the metric,
extrapolated linearly over the lookahead from four ring values. The steps
and the validity rule follow the opposite-view correction of the fit
section of the specification."""

WEIGHT_ONE = 0x8000
E_MIN = -(1 << 17)
E_MAX = (1 << 17) - 1


def limit_weight(value):
    """Active copy of BLEND or OPP_WEIGHT, limited to 1.0 as it is loaded."""
    return min(value & 0xFFFF, WEIGHT_ONE)


def rshr15(x):
    return (x + (1 << 14)) >> 15


def correction(omega, p0, p1, p2, p3):
    """c = rshr(omega * sat18(2 (p0 - p1) - (p2 - p3)), 15)."""
    odd_new = p0 - p1
    odd_old = p2 - p3
    extrapolated = min(max(2 * odd_new - odd_old, E_MIN), E_MAX)
    return rshr15(omega * extrapolated)


def corrected(omega, p_opp, p0, p1, p2, p3):
    return min(max(p_opp + correction(omega, p0, p1, p2, p3), 0), 0xFFFF)


def entries_read(seq, window, lookahead, depth):
    """Ring addresses of the leaving, opposite and correction entries."""
    return {"leaving": (seq - window) % depth,
            "opposite": (seq + lookahead - window) % depth,
            "recent": (seq - lookahead) % depth,
            "older": (seq - lookahead - window) % depth}


def applies(views, window, lookahead, depth, present_valid, leaving, recent, older):
    """DR-11 rule: the correction is used only when the present record and
    the three entries are valid and written since the load. The opposite
    entry itself is checked by the caller."""
    if views <= window + lookahead or lookahead + window >= depth:
        return False
    for entry in (leaving, recent, older):
        if entry is None or not entry[2]:
            return False
    return bool(present_valid)
