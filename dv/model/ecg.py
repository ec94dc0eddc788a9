# ============================================================================
# ecg.py : ECG gating unit, transaction-level model
# ============================================================================
"""Reference model of the ECG gating unit (interface section 10.11).

Every time is a clock cycle. An input is high in cycle c when it is sampled
high at the edge ending c, and a register value "in cycle c" is the value
that it holds after the edge ending c - 1. The model is driven by event
lists and jumps from event to event, so long rhythms cost no more than
their records.

The set switch is decided in cycle x = a + set_lat after the interval added
in cycle a, and the new set is in use from x + 1. The pipeline section of
the unit fixes set_lat at 35 (SWITCH_LAT), within the bound SET_LAT of the
set section. With set_lat None the model keeps only the bound: a record
sampled in [a + 2, a + SET_LAT] may take the old or the new set, so the
fields in which the two differ are None and ``alternatives`` holds both
outcomes; the status fields that follow the set are None in those cycles;
the GATING event of the switch has an ``EcgSpan`` in place of its cycle.
Everything else is exact, because no R wave, crossing or loss can be decided
within SET_LAT cycles of the add (the refractory time is at least
MBT_ECG_REFRACT_MIN). Anything else that the specification does not fix
raises ``EcgUndetermined``, and invalid stimulus raises ``ValueError``.

Besides the fields of the interface, the result lists the cycles of the
normal R waves (``normals``) and every set switched in with the cycle of the
add that completed it (``sets``).
"""

import bisect
from dataclasses import dataclass, replace

# ----------------------------------------------------------------------------
# Constants
# ----------------------------------------------------------------------------
TRIG_LAT = 3
REC_OFS = 11
LAT = 8
SET_LAT = 40
SWITCH_LAT = 35
REFRACT_MIN = 64
QUEUE_DEPTH = 8
II = 16
MIN_WIDTH = 3

TIMER_MAX = (1 << 32) - 1
ONE = 1 << 15
TOL_ONE = 1 << 16
PHASE_MOD = 1 << 16

ACQUIRE = 0
GATING = 1
SUSPENDED = 2
STATE_NAMES = {ACQUIRE: "ACQUIRE", GATING: "GATING", SUSPENDED: "SUSPENDED"}

EVT_SUSPEND = 0x11
EVT_CLEAR = 0x12
EVT_GATING = 0x13

CLR_LOSS = 0
CLR_RWAVE = 1
CLR_PASSED = 2

REF_ECG_FLOOR = 1 << 13
REF_ECG_WINDOW = 1 << 14
REF_ECG_RAMP = 1 << 15

RECORD_FIELDS = ("phase", "weight", "gated", "state", "elapsed", "mean", "recip", "lead")


class EcgUndetermined(Exception):
    """Raised for a case whose outcome the specification leaves open."""


# ----------------------------------------------------------------------------
# Configuration and window
# ----------------------------------------------------------------------------
@dataclass
class EcgConfig:
    mcode: int = 2
    tol: int = 0x2666
    refract: int = 4096
    loss: int = 1 << 20
    lookahead: int = 8
    view_period: int = 32

    @property
    def m(self):
        return 1 << self.mcode


@dataclass
class EcgWindow:
    gate: int = 0
    start: int = 0
    end: int = 0
    ramp: int = 0
    floor: int = ONE
    slope: int = None

    def __post_init__(self):
        if self.slope is None:
            self.slope = ecg_slope(self.floor, self.ramp)


def ecg_slope(floor, ramp):
    """K = floor((2^15 - F) * 2^16 / W), 0 for W = 0 or F >= 2^15."""
    if ramp == 0 or floor >= ONE:
        return 0
    return ((ONE - floor) << 16) // ramp


def ecg_weight(phase, w):
    """Weight of a record in GATING with gating on, clamped at 1.0."""
    length = (w.end - w.start) % PHASE_MOD
    u = (phase - w.start) % PHASE_MOD
    if u < length:
        e = ONE
    else:
        c = min(u - length + 1, PHASE_MOD - u)
        if c <= w.ramp:
            e = max(w.floor, ONE - ((w.slope * c) >> 16))
        else:
            e = w.floor
    return min(e, ONE)


def ecg_enable_refusal(tol, refract, loss):
    """True when a write setting the ECG enable is refused with code 7."""
    return tol == 0 or tol >= TOL_ONE or refract < REFRACT_MIN or refract >= loss


def ecg_window_reasons(w):
    """Validation reason bits 13 to 15 of a shadow set."""
    if not w.gate:
        return 0
    reasons = 0
    if w.floor > ONE:
        reasons |= REF_ECG_FLOOR
    if w.start == w.end:
        reasons |= REF_ECG_WINDOW
    if 2 * w.ramp > PHASE_MOD - ((w.end - w.start) % PHASE_MOD):
        reasons |= REF_ECG_RAMP
    return reasons


# ----------------------------------------------------------------------------
# Set
# ----------------------------------------------------------------------------
@dataclass(frozen=True)
class EcgSet:
    mu: int
    lead: int
    recip: int
    t: int
    l1: int
    h1: int
    l2: int
    h2: int


def make_set(total, mcode, tol):
    mu = total >> mcode
    if mu <= 0 or mu > TIMER_MAX:
        raise ValueError("mean %d out of range" % mu)
    lead = mu.bit_length() - 1
    recip = ((1 << (32 + lead)) - 1) // mu
    t = (mu * tol) >> 16
    return EcgSet(mu, lead, recip, t, mu - t, mu + t, 2 * mu - t, 2 * mu + t)


def ecg_phase(elapsed, s):
    """phi = floor(E * R / 2^(16+q)) mod 2^16, 0 without a set."""
    if s is None:
        return 0
    return ((elapsed * s.recip) >> (16 + s.lead)) % PHASE_MOD


def phase_error(phase, elapsed, mu):
    """Distance on the circle, in turns, from float64 E / mu mod 1."""
    exact = (float(elapsed) / float(mu)) % 1.0
    d = abs(phase / 65536.0 - exact)
    return min(d, 1.0 - d)


def enable_port(enable, resets=()):
    """Level of mbt_reg_cfg_ecg_enable as [(cycle, level)] changes. A write
    decided in w shows in w + 1, and reset clears the enable until the next
    write."""
    steps = [(w + 1, 1, 1 if on else 0) for w, on in enable]
    steps += [(c0, 0, 0) for c0, _ in resets]
    level = 0
    out = []
    for c, _, new in sorted(steps):
        if new != level:
            out.append((c, new))
            level = new
    return out


# ----------------------------------------------------------------------------
# Result
# ----------------------------------------------------------------------------
@dataclass(frozen=True)
class EcgSpan:
    """Decision cycle known only to lie in [lo, hi]. An optional event may
    also be absent."""
    lo: int
    hi: int
    optional: bool = False


STATUS_FIELDS = ("state", "enable", "set_valid", "count", "last_rr", "mean", "r_count")


class EcgResult:
    def __init__(self):
        self.records = []
        self.events = []
        self.pulses = []
        self._status = {f: ([], []) for f in STATUS_FIELDS}
        self._vague = []
        self.normals = []
        self.sets = []

    def _set(self, c, name, value):
        cycles, values = self._status[name]
        if cycles and cycles[-1] == c:
            values[-1] = value
        elif not values or values[-1] != value:
            cycles.append(c)
            values.append(value)

    def status(self, c):
        """Status outputs as seen in cycle c. A field is None while the
        switch of a set is undetermined."""
        out = {}
        for name, (cycles, values) in self._status.items():
            i = bisect.bisect_right(cycles, c) - 1
            out[name] = values[i] if i >= 0 else 0
        for lo, hi, names in self._vague:
            if lo <= c <= hi:
                for name in names:
                    out[name] = None
        return out

    def vague_status(self):
        """Cycle ranges [lo, hi] in which the named status fields are open."""
        return list(self._vague)

    def status_changes(self, name):
        cycles, values = self._status[name]
        return list(zip(cycles, values))


# ----------------------------------------------------------------------------
# Model
# ----------------------------------------------------------------------------
class EcgModel:
    def __init__(self, cfg, window, set_lat=SWITCH_LAT):
        if set_lat is not None and not 1 <= set_lat <= SET_LAT:
            raise ValueError("set_lat must lie in 1..%d" % SET_LAT)
        self.cfg0 = replace(cfg)
        self.window0 = replace(window)
        self.set_lat = set_lat

    # ------------------------------------------------------------------------
    # Inputs
    # ------------------------------------------------------------------------
    @staticmethod
    def _in_reset(resets, c):
        return any(c0 <= c <= c1 for c0, c1 in resets)

    @staticmethod
    def _reset_between(resets, lo, hi):
        """True when a reset starts in (lo, hi]."""
        return any(lo < c0 <= hi for c0, _ in resets)

    def _detections(self, pulses, resets):
        """Detection cycles of the trigger, with a flag for edges made only by
        a reset of the synchronizer."""
        pulses = sorted(pulses)
        for i, (p0, p1) in enumerate(pulses):
            if p1 - p0 + 1 < MIN_WIDTH:
                raise ValueError("trigger pulse %d..%d shorter than %d cycles" % (p0, p1, MIN_WIDTH))
            if i and p0 - pulses[i - 1][1] - 1 < MIN_WIDTH:
                raise ValueError("trigger low for less than %d cycles before %d" % (MIN_WIDTH, p0))
        found = []
        for p0, p1 in pulses:
            cuts = sorted((c0, c1) for c0, c1 in resets if c0 <= p1 and c1 >= p0)
            starts = [(p0, False)]
            for c0, c1 in cuts:
                if c1 + 1 <= p1:
                    starts.append((c1 + 1, True))
            for start, made in starts:
                # the synchronizer and detector flops are cleared by reset
                if any(c0 <= start + TRIG_LAT and c1 >= start for c0, c1 in resets):
                    continue
                found.append((start + TRIG_LAT, made))
        found.sort()
        return found

    def _enable_levels(self, enable, resets):
        changes = []
        for w, on in enable:
            c = w + 1
            if self._in_reset(resets, c):
                raise ValueError("enable write in cycle %d lands in reset" % w)
            changes.append((c, 1 if on else 0))
        changes.sort()
        return changes

    # ------------------------------------------------------------------------
    # Run
    # ------------------------------------------------------------------------
    def run(self, enable, pulses, records, loads=(), resets=(), configs=()):
        """enable: [(w, on)] writes decided in w, the port follows in w + 1.
        pulses: [(p_first_high, p_last_high)] on the trigger pin.
        records: [(s, window or None)] sample cycles, a window is a commit.
        loads: [(c, window)] cfg_load in cycle c, copies in use from c + 1.
        resets: [(c0, c1)] cycles in which rst_n is low.
        configs: [(c, EcgConfig)] static inputs from cycle c on."""
        res = EcgResult()
        resets = sorted(resets)
        records = sorted(records, key=lambda r: r[0])
        for i in range(1, len(records)):
            if records[i][0] - records[i - 1][0] < II:
                raise ValueError("records in %d and %d closer than %d cycles" %
                                 (records[i - 1][0], records[i][0], II))
        for s, _ in records:
            if self._in_reset(resets, s):
                raise ValueError("record in cycle %d during reset" % s)
        for c, _ in loads:
            if self._in_reset(resets, c):
                raise ValueError("load in cycle %d during reset" % c)
        load_cycles = {c for c, _ in loads}
        for s, win in records:
            if s in load_cycles and win is not None:
                raise EcgUndetermined("commit record and cfg_load in one cycle (%d): copies after it" % s)

        # inputs by cycle
        inputs = {}

        def add(c, kind, value):
            inputs.setdefault(c, []).append((kind, value))

        for c, level in self._enable_levels(enable, resets):
            add(c, "enable", level)
        for r, made in self._detections(pulses, resets):
            add(r, "edge", made)
        for s, win in records:
            add(s, "record", win)
        for c, win in loads:
            add(c, "load", win)
        for c, cfg in configs:
            add(c, "config", cfg)
        for c0, c1 in resets:
            add(c0, "reset", c1)
            add(c1 + 1, "unreset", None)
        input_cycles = sorted(inputs)

        self.res = res
        self.resets = resets
        self._clear_all(0)
        self.cfg = replace(self.cfg0)
        self.window = replace(self.window0)
        self.in_reset = False

        pos = 0
        last = None
        while True:
            nxt_input = input_cycles[pos] if pos < len(input_cycles) else None
            nxt_int = self._next_internal()
            if nxt_int is not None and last is not None and nxt_int <= last:
                raise EcgUndetermined("decision due in cycle %d was not taken" % nxt_int)
            cands = [x for x in (nxt_input, nxt_int) if x is not None]
            if not cands:
                break
            c = min(cands)
            last = c
            items = inputs.get(c, []) if c == nxt_input else []
            if c == nxt_input:
                pos += 1
            self._cycle(c, items)
        return res

    # ------------------------------------------------------------------------
    # State
    # ------------------------------------------------------------------------
    def _clear_all(self, c):
        self.en = 0
        self.state = ACQUIRE
        self.base_a = None
        self.base_t = None
        self.any_r = False
        self.started = False
        self.hist = []
        self.cur = None
        self.set_valid = 0
        self.pending = None
        self.loss_fired = False
        self.r_count = 0
        self.last_rr = 0
        self.window = EcgWindow()
        self.off_cycle = None
        self.undetermined_until = None
        self._log_status(c)

    def _clear_history(self):
        self.hist = []
        self.started = False
        self.pending = None

    def _timer(self, base, c):
        if base is None:
            return 0
        return min(c - base, TIMER_MAX)

    def _log_status(self, c, state=True):
        r = self.res
        r._set(c, "state", self.state)
        r._set(c, "enable", self.en)
        r._set(c, "set_valid", self.set_valid)
        r._set(c, "count", len(self.hist))
        r._set(c, "last_rr", self.last_rr)
        r._set(c, "mean", self.cur.mu if self.cur else 0)
        r._set(c, "r_count", self.r_count)

    def _out_ok(self, decision, out):
        return not self._reset_between(self.resets, decision, out)

    def _event(self, c, code, data):
        if self._out_ok(c, c + 1):
            self.res.events.append((c, code, data))

    def _pulse(self, c, kind):
        if self._out_ok(c, c + 1):
            self.res.pulses.append((c + 1, kind))

    def _next_internal(self):
        if self.in_reset or not self.en:
            return None
        times = []
        cfg = self.cfg
        if not self.loss_fired and cfg.loss + 1 <= TIMER_MAX:
            times.append(self.base_a + cfg.loss + 1)
        if self.cur is not None and self.base_t is not None:
            if self.state == GATING and self.cur.h1 + 1 <= TIMER_MAX:
                times.append(self.base_t + self.cur.h1 + 1)
            if self.state == SUSPENDED and self.cur.h2 + 1 <= TIMER_MAX:
                times.append(self.base_t + self.cur.h2 + 1)
        if self.pending is not None:
            times.append(self.pending["x"])
        return min(times) if times else None

    # ------------------------------------------------------------------------
    # One cycle
    # ------------------------------------------------------------------------
    def _cycle(self, c, items):
        kinds = {}
        for kind, value in items:
            kinds.setdefault(kind, []).append(value)

        # reset
        if "reset" in kinds:
            self._cut_pending(c - 1, c - 2)
            self._clear_all(c)
            self.in_reset = True
            return
        if "unreset" in kinds:
            self.in_reset = False
        if self.in_reset:
            return

        # static inputs
        for cfg in kinds.get("config", []):
            if self.en and (cfg.mcode, cfg.tol, cfg.refract, cfg.loss) != \
                    (self.cfg.mcode, self.cfg.tol, self.cfg.refract, self.cfg.loss):
                raise ValueError("MCODE, tol, refract or loss changed in cycle %d with the ECG enable on" % c)
            self.cfg = replace(cfg)

        # enable port
        turned_off = False
        for level in kinds.get("enable", []):
            if level and not self.en:
                self._enable_on(c)
            elif not level and self.en:
                turned_off = True
        if turned_off:
            self._enable_off(c, kinds)
            return

        # records take the copies, a commit first
        for win in kinds.get("record", []):
            if win is not None:
                self.window = replace(win)
            self._record(c)
        for win in kinds.get("load", []):
            self.window = replace(win)

        if not self.en:
            return
        self._decide(c, kinds.get("edge", []))

    def _enable_on(self, c):
        cfg = self.cfg
        if ecg_enable_refusal(cfg.tol, cfg.refract, cfg.loss):
            raise ValueError("ECG enable on in cycle %d with invalid static values" % c)
        if not 0 <= cfg.mcode <= 3:
            raise ValueError("MCODE %d" % cfg.mcode)
        self.en = 1
        self.state = ACQUIRE
        self.base_a = c
        self.base_t = c
        self.any_r = False
        self._clear_history()
        self.cur = None
        self.set_valid = 0
        self.loss_fired = False
        self._log_status(c)

    def _enable_off(self, c, kinds):
        """The port reads low in c. The status registers still show their
        values in c, nothing is decided in c, a record of c takes A = 0 and
        no set, and everything is cleared at the edge ending c."""
        self._cut_pending(c, c - 1)
        for win in kinds.get("record", []):
            if win is not None:
                self.window = replace(win)
            self._record(c, cleared=True)
        for win in kinds.get("load", []):
            self.window = replace(win)
        self.en = 0
        self.state = ACQUIRE
        self.base_a = None
        self.base_t = None
        self.any_r = False
        self._clear_history()
        self.cur = None
        self.set_valid = 0
        self.loss_fired = False
        self.undetermined_until = None
        self.res._set(c, "enable", 0)
        self._log_status(c + 1)

    def _pending_diff(self):
        """Status fields that the pending switch changes."""
        p = self.pending
        old = dict(state=self.state, set_valid=self.set_valid, mean=self.cur.mu if self.cur else 0)
        new = dict(state=GATING if self.state == ACQUIRE else self.state, set_valid=1, mean=p["set"].mu)
        return tuple(k for k in old if old[k] != new[k])

    def _cut_pending(self, last_status, last_decision):
        """A reset or the enable going off ends an undetermined switch
        window. The switch may have been decided up to last_decision, and
        the status is open up to last_status."""
        p = self.pending
        if p is None or self.set_lat is not None:
            return
        lo = p["a"] + 1
        names = self._pending_diff()
        hi = min(p["a"] + SET_LAT, last_status)
        if names and hi >= lo + 1:
            self.res._vague.append((lo + 1, hi, names))
        if self.state == ACQUIRE:
            self._event_span(lo, min(p["a"] + SET_LAT, last_decision), EVT_GATING, p["set"].mu, True)

    def _event_span(self, lo, hi, code, data, optional):
        if lo > hi:
            return
        if any(lo < c0 <= hi + 1 for c0, _ in self.resets):
            optional = True
            hi = min([hi] + [c0 - 2 for c0, _ in self.resets if lo < c0 <= hi + 1])
            if lo > hi:
                return
        self.res.events.append((EcgSpan(lo, hi, optional), code, data))

    def _crossing_at(self, c, name, state):
        if not self.en:
            return False
        if name == "loss":
            return not self.loss_fired and self._timer(self.base_a, c) == self.cfg.loss + 1 \
                and self.cfg.loss + 1 <= TIMER_MAX
        if self.cur is None or self.state != state or self.base_t is None:
            return False
        limit = self.cur.h1 if name == "h1" else self.cur.h2
        return limit + 1 <= TIMER_MAX and self._timer(self.base_t, c) == limit + 1

    # ------------------------------------------------------------------------
    # Records
    # ------------------------------------------------------------------------
    def _snapshot(self, c, state, cur, cleared=False):
        cfg = self.cfg
        if not 1 <= cfg.lookahead <= 256:
            raise ValueError("lookahead %d" % cfg.lookahead)
        if not 1 <= cfg.view_period < (1 << 24):
            raise ValueError("view period %d" % cfg.view_period)
        a = self._timer(self.base_a, c) if self.en and not cleared else 0
        elapsed = a + cfg.lookahead * cfg.view_period
        phase = ecg_phase(elapsed, cur)
        gated = bool(state == GATING and self.window.gate)
        weight = ecg_weight(phase, self.window) if gated else ONE
        return dict(phase=phase, weight=weight, gated=gated, state=state, elapsed=elapsed,
                    mean=cur.mu if cur else 0, recip=cur.recip if cur else 0,
                    lead=cur.lead if cur else 0)

    def _record(self, c, cleared=False):
        out = c + LAT
        p = self.pending
        alts = None
        if cleared:
            rec = self._snapshot(c, ACQUIRE, None, cleared=True)
        elif self.en and p is not None and self.set_lat is None and p["a"] + 2 <= c <= p["a"] + SET_LAT:
            old = self._snapshot(c, self.state, self.cur)
            new_state = GATING if self.state == ACQUIRE else self.state
            new = self._snapshot(c, new_state, p["set"])
            alts = [old, new]
            rec = {k: (old[k] if old[k] == new[k] else None) for k in RECORD_FIELDS}
        else:
            rec = self._snapshot(c, self.state, self.cur)
        rec["s"] = c
        rec["out"] = out if self._out_ok(c, out) else None
        rec["determined"] = alts is None or all(rec[k] is not None for k in RECORD_FIELDS)
        rec["alternatives"] = alts
        self.res.records.append(rec)

    # ------------------------------------------------------------------------
    # Decisions
    # ------------------------------------------------------------------------
    def _decide(self, c, edges):
        cfg = self.cfg
        a = self._timer(self.base_a, c)
        t = self._timer(self.base_t, c)
        accepted = False
        for made in edges:
            if made:
                raise EcgUndetermined("edge in cycle %d made by a reset of the synchronizer" % c)
            if self.any_r and a < cfg.refract:
                self._pulse(c, "edge_ignored")
            else:
                accepted = True

        p = self.pending
        if p is not None and p["a"] < c <= p["a"] + SET_LAT and (accepted or self._crossing_at(c, "loss", None)):
            raise EcgUndetermined("R wave or loss in cycle %d inside a set computation" % c)

        if accepted:
            self._r_wave(c, a, t)
        elif self._crossing_at(c, "loss", None):
            self.loss_fired = True
            self._event(c, EVT_CLEAR, (CLR_LOSS << 30) | min(a, (1 << 30) - 1))
            self.state = ACQUIRE
            self._clear_history()
            self.set_valid = 0
            self._log_status(c + 1)
        elif self._crossing_at(c, "h1", GATING):
            self._event(c, EVT_SUSPEND, (1 << 31) | min(t, (1 << 31) - 1))
            self._pulse(c, "suspend")
            self._to_state(c, SUSPENDED)
        elif self._crossing_at(c, "h2", SUSPENDED):
            self._event(c, EVT_CLEAR, (CLR_PASSED << 30) | min(t, (1 << 30) - 1))
            self.state = ACQUIRE
            self._clear_history()
            self.set_valid = 0
            self._log_status(c + 1)
        elif p is not None and p["x"] == c:
            self._switch(c)

    def _to_state(self, c, state):
        if self.cur is not None and self.base_t is not None:
            t_next = self._timer(self.base_t, c + 1)
            if (state == GATING and t_next > self.cur.h1) or (state == SUSPENDED and t_next > self.cur.h2):
                raise EcgUndetermined("state entered in cycle %d with T already past its limit" % (c + 1))
        self.state = state
        self._log_status(c + 1)

    def _r_wave(self, c, a, t):
        self.any_r = True
        self.r_count = (self.r_count + 1) & TIMER_MAX
        self.last_rr = a
        self._pulse(c, "r_accepted")
        self.base_a = c
        self.loss_fired = False
        cur = self.cur
        st = self.state
        if st == ACQUIRE:
            if not self.started and not self.hist:
                self.started = True
            else:
                self._add(c, a)
            self.base_t = c
            self.res.normals.append(c)
            self._log_status(c + 1)
        elif st == GATING:
            if cur.l1 <= t <= cur.h1:
                self.res.normals.append(c)
            if t < cur.l1:
                self._event(c, EVT_SUSPEND, min(t, (1 << 31) - 1))
                self._pulse(c, "suspend")
                self._to_state(c, SUSPENDED)
            elif t <= cur.h1:
                self._add(c, t)
                self.base_t = c
                self._log_status(c + 1)
            else:
                self._event(c, EVT_SUSPEND, (1 << 31) | min(t, (1 << 31) - 1))
                self._pulse(c, "suspend")
                self._to_state(c, SUSPENDED)
        else:
            if cur.l1 <= t <= cur.h1 or cur.l2 <= t <= cur.h2:
                self.res.normals.append(c)
                self._event(c, EVT_GATING, cur.mu)
                self.base_t = c
                self._to_state(c, GATING)
            elif t < cur.l1:
                self._log_status(c + 1)
            else:
                self._event(c, EVT_CLEAR, (CLR_RWAVE << 30) | min(t, (1 << 30) - 1))
                self.state = ACQUIRE
                self._clear_history()
                self.started = True
                self.set_valid = 0
                self._log_status(c + 1)

    def _add(self, c, interval):
        m = self.cfg.m
        self.hist.append(interval)
        if len(self.hist) > m:
            self.hist.pop(0)
        if len(self.hist) == m:
            new = make_set(sum(self.hist), self.cfg.mcode, self.cfg.tol)
            x = c + (self.set_lat if self.set_lat is not None else SET_LAT)
            self.pending = dict(a=c, x=x, set=new)

    def _switch(self, c):
        p = self.pending
        undetermined = self.set_lat is None
        if undetermined:
            names = self._pending_diff()
            if names:
                self.res._vague.append((p["a"] + 2, p["a"] + SET_LAT, names))
        self.pending = None
        self.res.sets.append((p["a"], p["set"]))
        if self.state == ACQUIRE:
            if undetermined:
                self._event_span(p["a"] + 1, p["a"] + SET_LAT, EVT_GATING, p["set"].mu, False)
            else:
                self._event(c, EVT_GATING, p["set"].mu)
            self.cur = p["set"]
            self.set_valid = 1
            self._to_state(c, GATING)
        else:
            self.cur = p["set"]
            self.set_valid = 1
            self._log_status(c + 1)
