# ============================================================================
# model.py : transaction-level model of the whole block
# ============================================================================
"""Transaction-level model of Maybole-ATCM, from preview packets and
register settings to command frames.

The model is driven in the order in which things happen at the ports:
``enable``, ``disable``, ``arm_commit``, ``hist_clear`` and ``packet``. Each
accepted packet yields one ``Frame`` as the link would first send it while
the block is out of safe state. Every unit follows its section of the
specification bit for bit, so setpoint, flags and target are exact.

What the model does not decide is timing. Whether a commit reaches a given
rotation start, how many cooling steps pass while the block is disabled, and
when a safe-state cause is detected relative to the records in flight are
passed in by the case that drives it. The heat check of an armed commit is
decided per record here, where the order of refusal and attach does not
depend on timing, and cycle by cycle from the port trace in
``heat_check.py``. After a safe-state entry the frames of
records that the checker or link process in safe state are compared by the
testbench by rule (setpoint at most the fallback, SAFE set).
"""

from angle import Angle, sincos
from fit import Fit
from limits import (HEAT_RECORDS, REF_HEAT_BELOW, Active, History, Static, bound_code, check,
                    heat_checked, heat_margin, limit, safe_setpoint, validate)
from modulation import Modulation
from regs import FEATURE_OF
from safe_timing import ENTRY_TO_LEAVE, LOOP_TO_LEAVE, SETPOINT_TO_LEAVE, Loads, Timeline
from packets import (FLG_COMMIT, FLG_CAP_CUT, FLG_CRC_BAD, FLG_ECG_REDUCED, FLG_FIT_USED,
                     FLG_FRAME_ERR, FLG_OPP_USED, FLG_PRED_ONLY, FLG_REF_ONLY, FLG_ROT_START, FLG_SAFE,
                     FLG_SAFE_REDUCED, encode_frame)
from sample_path import (CRC_FAIL, FRAME_ERR, GOOD, RUNT, SamplePath, header_fields, judge)
from stats import Statistics
from zref import ZRef

CAUSE_RESET = 6
EVT_ROT_CLOSE = 0x10
EVT_CRC_FAIL = 0x01
EVT_FRAME_ERR = 0x02
EVT_RUNT = 0x03
EVT_SAFE_CLEAR = 0x0D
EVT_COMMIT_REF = 0x09
VAL_COMMIT = 1 << 16
VAL_ENDED = 1 << 17

BUILD_PARAMS = ["ORGAN_WINDOW_ON", "ZREF_ON", "OPPOSITE_ON", "BEAM_HARDENING_ON", "READBACK_ON",
                "ECG_ON"]
DEFAULT_BUILD = {p: 1 for p in BUILD_PARAMS}
MINIMUM_BUILD = {p: 0 for p in BUILD_PARAMS}


def default_registers():
    """A register set that passes validation and never binds a cap."""
    return {
        "GEOMETRY": (1 << 16) | 16, "NVIEWS": 1200, "LOOKAHEAD": 8, "SCAN_MODE": 0,
        "KV_SEL": 0,
        "KV0": 120, "KV0_LIMITS": (12800 << 16) | 320,
        "KV1": 100, "KV1_LIMITS": (12800 << 16) | 320,
        "KV2": 80, "KV2_LIMITS": (12800 << 16) | 320,
        "KV3": 140, "KV3_LIMITS": (12800 << 16) | 320,
        "BHC_C1": 0x4000, "BHC_C2": 0, "BHC_C3": 0,
        "HEAT_KCOOL": 1 << 20, "HEAT_KHEAT": 1, "HEAT_SHIFT": 8, "HEAT_INIT": 0,
        "ACK_DEADLINE": 400, "LOOP_LATENCY": 0, "VIEW_PERIOD": 4000,
        "FIT_DET_FLOOR": 0,
        "MA_REF": 3200, "GAMMA": 0, "P_REF": 0x4000, "BLEND": 0x4000,
        "ORGAN_START": 0, "ORGAN_WIDTH": 0, "ORGAN_RAMP": 0, "ORGAN_FLOOR": 0x8000,
        "Z_ORIGIN": 0, "Z_SCALE": 0,
        "SLEW_UP": 0xFFFF, "SLEW_DOWN": 0xFFFF, "POWER_CAP": 0xFFFFFFFF,
        "HEAT_LIMIT": 0xFFFFFFFF, "BUDGET": 0xFFFFFFFF, "FALLBACK": 1600,
        "RB_TOL": 0xFFFF, "RB_COUNT": 0, "OPP_WEIGHT": 0,
        "ECG_CTRL": 0, "ECG_TOL": 0, "ECG_REFRACT": 0, "ECG_LOSS": 0,
        "ECG_GATE": 0, "ECG_WINDOW": 0, "ECG_RAMP": 0, "ECG_FLOOR": 0,
    }


STATIC_NAMES = ["GEOMETRY", "NVIEWS", "LOOKAHEAD", "SCAN_MODE", "KV_SEL",
                "KV0", "KV0_LIMITS", "KV1", "KV1_LIMITS", "KV2", "KV2_LIMITS",
                "KV3", "KV3_LIMITS", "BHC_C1", "BHC_C2", "BHC_C3",
                "HEAT_KCOOL", "HEAT_KHEAT", "HEAT_SHIFT", "HEAT_INIT",
                "ACK_DEADLINE", "LOOP_LATENCY", "VIEW_PERIOD", "FIT_DET_FLOOR",
                "ECG_CTRL", "ECG_TOL", "ECG_REFRACT", "ECG_LOSS"]
SHADOW_NAMES = ["MA_REF", "GAMMA", "P_REF", "BLEND", "ORGAN_START", "ORGAN_WIDTH",
                "ORGAN_RAMP", "ORGAN_FLOOR", "Z_ORIGIN", "Z_SCALE", "SLEW_UP", "SLEW_DOWN",
                "POWER_CAP", "HEAT_LIMIT", "BUDGET", "FALLBACK", "RB_TOL", "RB_COUNT",
                "OPP_WEIGHT", "ECG_GATE", "ECG_WINDOW", "ECG_RAMP", "ECG_FLOOR"]
FIELD_MASKS = {
    "GEOMETRY": 0x000F07FF, "NVIEWS": 0x1FFF, "LOOKAHEAD": 0x1FF, "SCAN_MODE": 0x3,
    "KV_SEL": 0x3, "KV0": 0xFF, "KV1": 0xFF, "KV2": 0xFF, "KV3": 0xFF,
    "BHC_C1": 0xFFFF, "BHC_C2": 0xFFFF, "BHC_C3": 0xFFFF, "HEAT_KHEAT": 0xFFFF,
    "HEAT_SHIFT": 0x3F, "ACK_DEADLINE": 0xFFFF, "LOOP_LATENCY": 0x1FF,
    "VIEW_PERIOD": 0xFFFFFF, "MA_REF": 0xFFFF, "GAMMA": 0xFFFF, "P_REF": 0xFFFF,
    "BLEND": 0xFFFF, "ORGAN_START": 0xFFFFF, "ORGAN_WIDTH": 0xFFFFF, "ORGAN_RAMP": 0xFFFFF,
    "ORGAN_FLOOR": 0xFFFF, "SLEW_UP": 0xFFFF, "SLEW_DOWN": 0xFFFF, "FALLBACK": 0xFFFF,
    "RB_TOL": 0xFFFF, "RB_COUNT": 0xFF, "OPP_WEIGHT": 0xFFFF,
    "ECG_CTRL": 0x31, "ECG_TOL": 0x1FFFF, "ECG_GATE": 0x1, "ECG_RAMP": 0xFFFF,
    "ECG_FLOOR": 0xFFFF,
}
def visible(build, regs):
    """Register values as the block holds them: fields masked and the
    registers of left-out features at zero."""
    out = {}
    for name, value in regs.items():
        value &= FIELD_MASKS.get(name, 0xFFFFFFFF)
        if name in FEATURE_OF and not build[FEATURE_OF[name]]:
            value = 0
        out[name] = value
    return out


class Frame:
    def __init__(self, seq, flags, target, setpoint, view, metric, ppred, mareq):
        self.seq = seq
        self.flags = flags
        self.target = target
        self.setpoint = setpoint
        self.view = view
        self.metric = metric
        self.ppred = ppred
        self.mareq = mareq

    def data(self):
        return encode_frame(self.seq, self.flags, self.target, self.setpoint)


class Block:
    """The block between reset and the next reset."""

    def __init__(self, build, gtab=None, ztab=None):
        self.build = dict(build)
        self.gtab = list(gtab) if gtab is not None else [0x4000] * 8192
        self.ztab = list(ztab) if ztab is not None else [0x4000] * 4096
        self.stats = Statistics()
        # A case that runs a design with a planted limiter fault sets this to
        # the faulty limiter, called as limit(hist, st, act, request).
        self.limit = limit
        self.reset()

    def reset(self):
        self.regs = visible(self.build, default_registers())
        self.enabled = False
        self.first_enable = True
        self.safe = True
        self.seq = 0
        self.hist = History()
        self.loaded_key = None
        self.hist_kept = False
        self.hist_budget = 0
        self.angle = Angle()
        self.zref = ZRef(bool(self.build["ZREF_ON"]), self.ztab)
        self.fit = Fit(sincos, bool(self.build["OPPOSITE_ON"]))
        self.mod = Modulation(bool(self.build["ORGAN_WINDOW_ON"]))
        self.commit_armed = None
        self.limit_in_force = 0
        self.heat_refusals = []
        self.val_result = 0
        self.chk_angle = None
        self.static = None
        self.active = None
        self.runts = 0
        self.events = []
        self.fifo = []
        self.causes = 1 << CAUSE_RESET
        self.last_seq_out = 0
        self.timeline = None
        self.stats.reset()

    # ------------------------------------------------------------------
    # Software
    # ------------------------------------------------------------------
    def write(self, name, value):
        self.regs[name] = visible(self.build, {name: value})[name]

    def present_heat(self):
        return self.regs["HEAT_INIT"] if self.first_enable else self.hist.h

    def make_static(self):
        r = self.regs
        sel = r["KV_SEL"] & 3
        limits = r["KV%d_LIMITS" % sel]
        return Static(r["KV%d" % sel], limits & 0xFFFF, limits >> 16, r["NVIEWS"],
                      r["HEAT_KCOOL"], r["HEAT_KHEAT"], r["HEAT_SHIFT"], r["HEAT_INIT"])

    def enable(self):
        """Validation and, when it passes, the load. Returns the reasons."""
        st = self.make_static()
        key = (st.n, st.kv, st.min, st.max)
        will_clear = self.first_enable or key != self.loaded_key
        reasons = validate(self.regs, self.present_heat(), True, self.hist_kept,
                           self.hist_budget, will_clear)
        self.val_result = VAL_ENDED | reasons
        if reasons:
            self.stats.enable(False)
            return reasons
        r = self.regs
        self.stats.enable(True, {"deadline": r["ACK_DEADLINE"], "latency": r["LOOP_LATENCY"],
                                 "tol": r["RB_TOL"], "count": r["RB_COUNT"],
                                 "readback": self.build["READBACK_ON"], "first_seq": self.seq})
        self.static = st
        self.active = Active(st, r)
        self.nch = r["GEOMETRY"] & 0x7FF
        self.nrg = (r["GEOMETRY"] >> 16) & 0xF
        self.lookahead = r["LOOKAHEAD"]
        self.sample = SamplePath(self.nch, self.nrg, self.gtab,
                                 (r["BHC_C1"], r["BHC_C2"], r["BHC_C3"]),
                                 bool(self.build["BEAM_HARDENING_ON"]),
                                 bool(r["SCAN_MODE"] & 1), bool(r["SCAN_MODE"] & 2))
        if will_clear:
            self.hist.clear(st)
        if self.first_enable:
            self.hist.heat_init(st)
        else:
            # the heat coefficients may have changed, and H bounds its own decay
            self.hist.psnap = self.hist.h
            self.hist.fsnap = 0
        self.first_enable = False
        self.loaded_key = key
        self.hist_kept = True
        self.hist_budget = r["BUDGET"]
        self.limit_in_force = r["HEAT_LIMIT"]
        self.angle.load((1 << 32) // st.n)
        self.zref.load(r["Z_ORIGIN"], r["Z_SCALE"])
        self.fit.load(st.n // 2, r["P_REF"], r["BLEND"] if self.build["OPPOSITE_ON"] else 0,
                      r["OPP_WEIGHT"] if self.build["OPPOSITE_ON"] else 0)
        self.mod.load(r)
        self.chk_angle = None
        self.enabled = True
        return 0

    def disable(self, cooling_steps=0):
        self.enabled = False
        self.stats.disable()
        for data in self.stats.take_events():
            self.fifo.append((EVT_ROT_CLOSE, self.seq, data))
        if self.commit_armed is not None and not self.commit_armed.get("attached"):
            self.commit_armed = None
        if self.static is not None:
            self.hist.cool(self.static, cooling_steps)

    def hist_clear(self):
        self.hist.clear(self.make_static())
        self.hist_kept = False

    def arm_commit(self, from_seq):
        """Validates the shadow set now in ``regs`` against the present heat
        and arms it when it passes. The case calls this when no record is in
        flight, so the heat of the check cycle is the heat of the last
        record. An armed set attaches to the first rotation start at or
        after sequence ``from_seq`` unless the heat check refuses it first.
        Only a commit that lowers the heat limit below the limit in force
        is subject to the heat check."""
        margin = heat_margin(self.regs)
        reasons = validate(self.regs, self.hist.h, False, True, self.hist_budget, margin=margin,
                           in_force=self.limit_in_force)
        self.val_result = VAL_ENDED | VAL_COMMIT | reasons
        self.commit_armed = None
        if not reasons:
            limit_h = self.regs["HEAT_LIMIT"]
            self.commit_armed = {"regs": dict(self.regs), "from": from_seq, "margin": margin,
                                 "limit": limit_h, "in_force": self.limit_in_force,
                                 "checked": heat_checked(limit_h, self.limit_in_force)}
        return reasons

    def cancel_commit(self):
        """CANCEL of an armed commit. Returns False when nothing is armed,
        where the command is refused."""
        if self.commit_armed is None:
            return False
        self.commit_armed = None
        return True

    def heat_check(self, seq):
        """Heat check of an armed commit after the heat update of record
        ``seq``. The heat of a record reaches the check before the attach
        of any record at least ``HEAT_RECORDS`` + 1 places later, so the
        commit is refused here. Whether it still attaches to one of the
        next ``HEAT_RECORDS`` records depends on their spacing, which the
        rotation start checks."""
        armed = self.commit_armed
        if armed is None or not armed["checked"]:
            return
        if self.hist.h + armed["margin"] <= armed["limit"]:
            return
        self.commit_armed = None
        self.heat_refusals.append({"seq": seq, "from": armed["from"], "heat": self.hist.h,
                                   "margin": armed["margin"], "limit": armed["limit"]})
        self.val_result = VAL_ENDED | VAL_COMMIT | REF_HEAT_BELOW
        self.fifo.append((EVT_COMMIT_REF, None, REF_HEAT_BELOW))

    def safe_clear(self):
        """Software clear. Events of ingest and the clear itself go to
        ``fifo``; the events of other units are not modelled."""
        if self.causes:
            self.fifo.append((EVT_SAFE_CLEAR, self.last_seq_out, self.causes))
        self.causes = 0
        self.safe = False

    def enter_safe(self):
        """Safe state from now on. The slew reference drops to the fallback."""
        self.safe = True
        if self.active is not None:
            self.hist.ref = min(self.hist.ref, self.active.fallback)

    # ------------------------------------------------------------------
    # Safe state placed in cycles
    # ------------------------------------------------------------------
    def start_timing(self):
        """From here on the case places safe entries, clears and records in
        cycles (``safe_timing``). The block must be enabled."""
        self.timeline = Timeline(self.safe)
        self.loads = Loads()
        self.loads.load(-(1 << 40), self.active.fallback)
        self.ref_until = -(1 << 40)

    def drop_ref(self, upto):
        """The slew reference of limiter and checker is the lower of itself
        and the fallback in every safe cycle up to ``upto``."""
        low = self.loads.lowest(self.timeline, self.ref_until + 1, upto)
        if low is not None:
            self.hist.ref = min(self.hist.ref, low)
        self.ref_until = max(self.ref_until, upto)

    def link_reduce(self, frame, start):
        """Setpoint and flags of a timed record's frame that starts in cycle
        ``start``. The link lowers a record for good in every safe cycle from
        its arrival to its start."""
        low = self.loads.lowest(self.timeline, frame.leave, start)
        if low is None:
            return frame.setpoint, frame.flags
        return min(frame.setpoint, low), frame.flags | FLG_SAFE

    # ------------------------------------------------------------------
    # Views
    # ------------------------------------------------------------------
    def packet(self, beats, at=None, weight=None):
        """Frame of one packet that starts while ``enabled`` is as given,
        or None for a skipped packet or a runt. With a timeline, ``at``
        gives the cycles of the record: ``ing`` where it leaves ingest and
        ``leave`` where it leaves the checker, and the frame comes back
        without the link's safe reduction. ``weight`` is the ECG weight of
        the record in Q1.15, 1.0 when not given."""
        timed = self.timeline is not None and at is not None
        self.stats.packet(len(beats), self.enabled)
        if not self.enabled:
            return None
        outcome = judge(beats, self.nch, self.nrg)
        if outcome == RUNT:
            self.runts += 1
            self.fifo.append((EVT_RUNT, self.seq, min(len(beats), 0xFFFF)))
            return None
        seq = self.seq
        self.seq = (self.seq + 1) & 0xFFFF
        flags = 0
        if outcome == CRC_FAIL:
            flags |= FLG_PRED_ONLY | FLG_CRC_BAD
            self.fifo.append((EVT_CRC_FAIL, seq, beats[-1] & 0xFFFFFFFF))
        elif outcome == FRAME_ERR:
            flags |= FLG_PRED_ONLY | FLG_FRAME_ERR
            self.fifo.append((EVT_FRAME_ERR, seq, min(len(beats), 0xFFFF)))
        good = outcome == GOOD
        head = header_fields(beats)
        metric = self.sample.metric(beats)

        # backward angle, checker's own comparison
        if good:
            if self.chk_angle is not None and ((head["angle"] - self.chk_angle) & 0xFFFFF) >> 19:
                if timed:
                    # the case places this entry ahead of the records in flight
                    if not self.timeline.high(at["ing"] + 1):
                        raise ValueError("backward angle at seq %d not placed" % seq)
                else:
                    self.enter_safe()
                self.events.append(("backward", seq))
            self.chk_angle = head["angle"]

        ang = self.angle.record(good, head["view"], head["angle"], self.lookahead)
        if ang["rot_start"]:
            flags |= FLG_ROT_START
            for refusal in self.heat_refusals:
                if refusal["from"] <= seq and 0 < seq - refusal["seq"] <= HEAT_RECORDS:
                    raise ValueError(
                        "heat check refused the commit at seq %d and seq %d starts a rotation "
                        "%d records later, so the record spacing decides whether it attaches"
                        % (refusal["seq"], seq, seq - refusal["seq"]))
            armed = self.commit_armed
            if armed is not None and seq >= armed["from"]:
                flags |= FLG_COMMIT
                self.commit_armed = None
                self.limit_in_force = armed["regs"]["HEAT_LIMIT"]
                self.load_commit(armed["regs"])
                if timed:
                    self.loads.load(at["leave"] - ENTRY_TO_LEAVE + 1, self.active.fallback)

        couch, zfac, _ = self.zref.record(good, head["couch"], self.lookahead)
        ppred, fit_ok, opp_ok = self.fit.record(seq, metric, ang["angle"], good, self.lookahead,
                                                ang["pcos"], ang["psin"],
                                                self.regs["FIT_DET_FLOOR"])
        if fit_ok:
            flags |= FLG_FIT_USED
        if opp_ok:
            flags |= FLG_OPP_USED
        if not fit_ok and not opp_ok:
            flags |= FLG_REF_ONLY
        if weight is None or not self.build["ECG_ON"]:
            weight = 1 << 15
        if not 0 <= weight <= 1 << 15:
            raise ValueError("ECG weight 0x%x of seq %d above 1.0" % (weight, seq))
        if weight < 1 << 15:
            flags |= FLG_ECG_REDUCED
        mareq = self.mod.record(ppred, zfac, ang["pangle"], weight)

        st, act, hist = self.static, self.active, self.hist
        if timed:
            leave = at["leave"]
            self.drop_ref(leave - LOOP_TO_LEAVE)
        malim, cut = self.limit(hist, st, act, mareq)
        code = bound_code(hist, st, act, mareq)
        if cut:
            flags |= FLG_CAP_CUT
        failed = check(hist, st, act, malim, cut)
        if failed:
            if timed:
                self.timeline.rise(leave)
            else:
                self.enter_safe()
            self.events.append(("cap", seq, failed, malim))
        if timed:
            safe_record = self.timeline.any_high(leave - LOOP_TO_LEAVE, leave)
            safe_at_fin = self.timeline.high(leave)
        else:
            safe_record = safe_at_fin = self.safe
        if safe_record:
            if timed:
                self.drop_ref(leave - SETPOINT_TO_LEAVE)
            final = safe_setpoint(hist, st, act)
            flags |= FLG_SAFE
            if final < act.fallback:
                flags |= FLG_SAFE_REDUCED
        else:
            final = malim
        hist.apply(st, act, final, safe_at_fin)
        if timed:
            self.ref_until = leave
        self.heat_check(seq)
        self.stats.record(seq, flags, code, final, metric, hist.h, hist.h)
        # The close is raised when the closing record reaches the link, so
        # its sequence field and its place among the ingest events of the
        # views that follow depend on timing.
        for data in self.stats.take_events():
            self.fifo.append((EVT_ROT_CLOSE, None, data))
        self.last_seq_out = seq
        if self.safe and not timed:
            final = min(final, act.fallback)
        frame = Frame(seq, flags, ang["target"], final, ang["view"], metric, ppred, mareq)
        frame.code = code
        frame.weight = weight
        if timed:
            frame.leave = leave
        return frame

    def load_commit(self, regs):
        self.zref.commit(regs["Z_ORIGIN"], regs["Z_SCALE"])
        self.fit.commit(regs["P_REF"], regs["BLEND"] if self.build["OPPOSITE_ON"] else 0,
                        regs["OPP_WEIGHT"] if self.build["OPPOSITE_ON"] else 0)
        self.mod.load(regs)
        self.active = Active(self.static, regs)
        self.hist_budget = max(self.hist_budget, regs["BUDGET"])
