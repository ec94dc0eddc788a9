# ============================================================================
# ecg_cases.py : top-level cases of ECG-gated modulation
# ============================================================================
"""Cases of ECG-gated modulation. They are registered in the case table of
``cases.py`` and use its ``Top`` driver.

The ECG weight of a record depends on the cycle of its packet's last beat
and on the cycles of the trigger pulses, so every ECG case places its
stimulus in cycles counted from a mark that the script sets once per reset:
every packet starts in a given cycle (views ``VIEW_PERIOD`` apart), every
trigger pulse is high in given cycles, and the ECG enable, the block enable,
the safe-state clear and the disable are decided in given cycles. The
expected frames are formed before the run from that schedule with the ECG
unit model (``ecg.py``). After the run ``ecg_check.py`` checks that the
schedule was kept at the ports and compares the ECG status reads, the ECG
events and the ECG_REDUCED flag of every frame with the same model.

Heart rates are scaled to simulation time through the rotation time: a
rhythm of B beats per minute at N views per rotation and a rotation time of
``ROTATION_S`` has N * 60 / (B * ROTATION_S) views per beat, and a beat lasts
that many view periods of the simulation.
"""

import copy

import ecg as unit
import regs as R
from model import default_registers
from packets import FLG_COMMIT
from phantom import axis_ratio_phantom
from scan import Scan
from tbfiles import Packet

ROTATION_S = 0.28
VIEW_PERIOD = 24
WRITE_AT = 2          # apb_write_at: decision two cycles after the placed cycle
ENABLE_TO_LOAD = 152  # CMD ENABLE decision to mbt_reg_cfg_load
MARK_BASE = 40
PULSE_WIDTH = 8
REFRACT = 400
STATUS_READS = ["ECG_STATUS", "ECG_LAST_RR", "ECG_MEAN", "ECG_R_COUNT"]
Q15 = 1 << 15


def views_per_beat(bpm, nviews):
    return int(round(nviews * 60.0 / (bpm * ROTATION_S)))


def phase(fraction):
    """Q0.16 phase of a fraction of the R-R interval."""
    return int(round(fraction * 65536.0)) & 0xFFFF


def rhythm_pulses(start, period, width, count, events=()):
    """Pin pulses (first, last high cycle) of a rhythm, the same rule as the
    testbench's rhythm generator: beats ``period`` apart from ``start``;
    events (beat, kind, arg, width) move one beat early (premature) or late,
    drop it (missed), add a pulse ``arg`` cycles after its nominal time
    (extra, of ``width`` when not 0), or set the interval ending at that
    beat and every later one (rate)."""
    nominal = []
    interval = period
    t = start
    for beat in range(count):
        for b, kind, arg, _ in events:
            if b == beat and kind == "rate":
                interval = arg
        if beat > 0:
            t += interval
        nominal.append(t)
    pulses = []
    for beat, t in enumerate(nominal):
        at, skip = t, False
        for b, kind, arg, _ in events:
            if b != beat:
                continue
            if kind == "premature":
                at -= arg
            elif kind == "late":
                at += arg
            elif kind == "missed":
                skip = True
            elif kind not in ("extra", "rate"):
                raise ValueError("unknown rhythm event %s" % kind)
        if not skip:
            pulses.append((at, at + width - 1))
        for b, kind, arg, w in events:
            if b == beat and kind == "extra":
                pulses.append((t + arg, t + arg + (w or width) - 1))
    return sorted(pulses)


def window_of(regs):
    floor = regs["ECG_FLOOR"] & 0xFFFF
    ramp = regs["ECG_RAMP"] & 0xFFFF
    return {"gate": regs["ECG_GATE"] & 1, "start": regs["ECG_WINDOW"] & 0xFFFF,
            "end": (regs["ECG_WINDOW"] >> 16) & 0xFFFF, "ramp": ramp, "floor": floor,
            "slope": unit.ecg_slope(floor, ramp) if floor <= Q15 else 0}


def make_window(w):
    return unit.EcgWindow(**w)


def run_model(plan, records):
    """The unit model on the stimulus of one reset epoch. The static values
    of the plan change at the cycles of its ``configs``."""
    configs = [(c, unit.EcgConfig(**values)) for c, values in plan["configs"]]
    model = unit.EcgModel(configs[0][1], unit.EcgWindow(floor=0))
    return model.run([tuple(e) for e in plan["enables"]],
                     [tuple(p) for p in plan["pulses"]],
                     [(s, make_window(w) if w is not None else None) for s, w in records],
                     [(c, make_window(w)) for c, w in plan["loads"]],
                     configs=configs[1:])


def ecg_values(**over):
    """Registers of the ECG cases: 16 channels, one row group, views every
    ``VIEW_PERIOD`` cycles, wide limits, slew and budget out of the way."""
    v = default_registers()
    v.update(NVIEWS=600, LOOKAHEAD=8, VIEW_PERIOD=VIEW_PERIOD, MA_REF=3200, GAMMA=0x6000,
             P_REF=0x3000, BLEND=0x4000, ACK_DEADLINE=400)
    v.update(over)
    return v


class Ecg:
    """ECG stimulus and model of a case, one plan per reset epoch, in cycles
    from the epoch's origin mark."""

    def __init__(self, t):
        self.t = t
        self.plans = []
        self.plan = None
        self.on = False
        self.enabled = False
        self.static = {"mcode": 0, "tol": 0, "refract": 0, "loss": 0}
        self.load_point = None
        self.horizon = None
        self.build_on = bool(t.build["ECG_ON"])
        t.config["ecg"] = {"epochs": self.plans, "ecg_on": int(self.build_on)}

    # ------------------------------------------------------------------
    # Setup outside the schedule
    # ------------------------------------------------------------------
    def reset(self):
        self.t.reset()
        self.on = False
        self.enabled = False
        self.static = {"mcode": 0, "tol": 0, "refract": 0, "loss": 0}
        self.plan = None

    def reset_epoch(self):
        """State of the driver after a reset that the script made itself."""
        self.on = False
        self.enabled = False
        self.static = {"mcode": 0, "tol": 0, "refract": 0, "loss": 0}
        self.plan = None
        self.load_point = None

    def setup(self, scan, values):
        """Reset, tables, every register but the ECG enable, interrupts."""
        self.reset()
        self.t.tables(scan.table(), scan.nch, scan.nrg)
        self.t.configure(values)
        self.view_period = values["VIEW_PERIOD"]
        self.beats = 4 + scan.nch * scan.nrg + 1
        self.t.write("INT_ENABLE", 0x3E)

    def set_static(self, mcode=0, tol=0x2000, refract=REFRACT, loss=None):
        """ECG_TOL, ECG_REFRACT, ECG_LOSS and MCODE before the origin, with
        the ECG enable off."""
        assert self.plan is None and not self.on
        loss = loss if loss is not None else 1 << 30
        self.t.write("ECG_TOL", tol)
        self.t.write("ECG_REFRACT", refract)
        self.t.write("ECG_LOSS", loss)
        self.t.write("ECG_CTRL", mcode << R.ECG_CTRL_MCODE_SHIFT)
        if self.build_on:
            self.static = {"mcode": mcode, "tol": tol, "refract": refract, "loss": loss}

    def set_window(self, gate=1, start=0, end=0, ramp=0, floor=0x2000):
        """The dynamic ECG registers, written to the shadow set."""
        self.t.write("ECG_GATE", gate)
        self.t.write("ECG_WINDOW", (end << 16) | start)
        self.t.write("ECG_RAMP", ramp)
        self.t.write("ECG_FLOOR", floor)

    # ------------------------------------------------------------------
    # Schedule
    # ------------------------------------------------------------------
    def origin(self):
        """Sets the origin mark of this reset epoch, where the script is."""
        mark = MARK_BASE + len(self.plans)
        self.t.case.cmd("mark", mark)
        self.plan = {"epoch": len(self.t.block.stats.epochs) - 1, "mark": mark,
                     "configs": [], "enables": [], "pulses": [], "loads": [], "writes": [],
                     "packets": [], "records": [], "scans": [], "refusals": [],
                     "lookahead": self.t.regs["LOOKAHEAD"], "view_period": self.view_period}
        self.plans.append(self.plan)
        self.horizon = 0
        self.config_at(0)

    def config_at(self, c):
        """The static inputs of the unit from cycle ``c`` on."""
        values = dict(self.static, lookahead=self.t.regs["LOOKAHEAD"] & 0x1FF,
                      view_period=self.t.regs["VIEW_PERIOD"] & 0xFFFFFF)
        configs = self.plan["configs"]
        if configs and configs[-1][1] == values:
            return
        if configs and configs[-1][0] >= c:
            raise ValueError("static change at %d not after %d" % (c, configs[-1][0]))
        configs.append([c, values])

    def pulse(self, first, width=PULSE_WIDTH):
        self.t.case.cmd("ecg_pulse", self.plan["mark"], first, width)
        self.add_pulses([(first, first + width - 1)])

    def rhythm(self, start, period, count, width=PULSE_WIDTH, events=()):
        """A rhythm on the trigger pin. Returns the detection cycles."""
        for beat, kind, arg, w in events:
            self.t.case.cmd("ecg_event", beat, kind, arg, w)
        self.t.case.cmd("ecg_rhythm", self.plan["mark"], start, period, width, count)
        pulses = rhythm_pulses(start, period, width, count, events)
        self.add_pulses(pulses)
        return [first + R.ECG_TRIG_LAT for first, _ in pulses]

    def add_pulses(self, pulses):
        if pulses and min(p[0] for p in pulses) <= self.horizon:
            raise ValueError("pulse at %d declared after the script waits for cycle %d" % (
                min(p[0] for p in pulses), self.horizon))
        merged = sorted(self.plan["pulses"] + [list(p) for p in pulses])
        for (a0, a1), (b0, b1) in zip(merged, merged[1:]):
            if b0 - a1 <= 3:
                raise ValueError("trigger pulses %d and %d less than 3 cycles apart" % (a1, b0))
        self.plan["pulses"] = merged

    def write_at(self, at, name, value, err=0):
        """A write decided in cycle ``at`` + 2 of the schedule."""
        addr = R.REGS[name] if isinstance(name, str) else name
        self.horizon = max(self.horizon, at)
        self.t.case.cmd("apb_write_at", self.plan["mark"], at, "%04x" % addr,
                        "%08x" % value, -1, err)
        self.plan["writes"].append([at + WRITE_AT, addr, value, err])
        return at + WRITE_AT

    def ecg_ctrl(self, at, enable, mcode=None):
        """ECG_CTRL written in the schedule, with the outcome of section
        10.11.12. Returns the refusal code, None when it takes effect."""
        mcode = self.static["mcode"] if mcode is None else mcode
        value = (enable & 1) | (mcode << R.ECG_CTRL_MCODE_SHIFT)
        code = None
        if self.build_on:
            if self.enabled:
                code = R.APB_REF_STATIC
            elif enable and self.on:
                code = R.APB_REF_ECG_LOCKED
            elif enable and R.ecg_enable_refused(self.static["tol"], self.static["refract"],
                                                 self.static["loss"]):
                code = R.APB_REF_ECG_INVALID
        w = self.write_at(at, "ECG_CTRL", value, 0 if code is None else 1)
        if code is not None:
            self.plan["refusals"].append([w, R.REGS["ECG_CTRL"], code])
            return code
        self.t.regs["ECG_CTRL"] = value
        self.t.block.write("ECG_CTRL", value)
        if self.build_on:
            self.static["mcode"] = mcode
            self.config_at(w + 1)
            if bool(enable) != self.on:
                self.plan["enables"].append([w, enable & 1])
            self.on = bool(enable)
        return None

    def static_write(self, at, name, value):
        """ECG_TOL, ECG_REFRACT or ECG_LOSS written in the schedule, refused
        with code 6 while the ECG enable is on."""
        code = None
        if self.build_on and self.enabled:
            code = R.APB_REF_STATIC
        elif self.build_on and self.on:
            code = R.APB_REF_ECG_LOCKED
        w = self.write_at(at, name, value, 0 if code is None else 1)
        if code is not None:
            self.plan["refusals"].append([w, R.REGS[name], code])
            return code
        self.t.regs[name] = value
        self.t.block.write(name, value)
        if self.build_on:
            key = {"ECG_TOL": "tol", "ECG_REFRACT": "refract", "ECG_LOSS": "loss"}[name]
            self.static[key] = value
            self.config_at(w + 1)
        return None

    def enable(self, at, reasons=0):
        """Block enable decided in ``at`` + 2. The copies load 152 cycles
        after the decision."""
        d = self.write_at(at, "CMD", R.CMD_ENABLE)
        self.config_at(d)
        got = self.t.block.enable()
        if got != reasons:
            raise ValueError("model validation 0x%x, case expects 0x%x" % (got, reasons))
        if not reasons:
            self.enabled = True
            self.active = window_of(self.t.block.regs)
            self.plan["loads"].append([d + ENABLE_TO_LOAD, self.active])
            self.plan["scans"].append({"lookahead": self.t.regs["LOOKAHEAD"],
                                       "view_period": self.view_period,
                                       "first_record": len(self.plan["records"])})
        return d + ENABLE_TO_LOAD

    def safe_clear(self, at):
        self.write_at(at, "CMD", R.CMD_SAFE_CLEAR)
        self.t.block.safe_clear()
        return at + WRITE_AT

    def disable(self, at):
        self.write_at(at, "CMD", R.CMD_DISABLE)
        self.t.block.disable()
        self.enabled = False
        return at + WRITE_AT

    def start_scan(self, at):
        """Enable, clear the safe state after the load and return the cycle
        of the first packet, so that the watchdog restarted by the clear
        sees the first record in time. The packets of the next ``play`` are
        loaded into the DAS ahead of these writes, because the script waits
        for each placed write."""
        self.hoist()
        load = self.enable(at)
        clear = self.safe_clear(load + 1)
        return clear + 1

    def hoist(self):
        """Packets of later ``play`` calls are loaded into the DAS at this
        point of the script, ahead of the placed writes and waits that
        follow, because the script waits for each of them."""
        self.load_point = len(self.t.case.lines)

    def commit(self, at):
        """COMMIT of the shadow set, armed for the next rotation start."""
        self.write_at(at, "CMD", R.CMD_COMMIT)
        reasons = self.t.block.arm_commit(self.t.block.seq)
        if reasons:
            raise ValueError("commit refused by the model, 0x%x" % reasons)

    def wait(self, at):
        self.horizon = max(self.horizon, at)
        self.t.case.cmd("wait_at", self.plan["mark"], at)

    def read_status(self, at=None):
        """The four ECG status registers, checked after the run against the
        model in their decision cycles."""
        if at is not None:
            self.wait(at)
        for name in STATUS_READS:
            self.t.case.cmd("apb_read", "%04x" % R.REGS[name], "00000000", "00000000", 0)

    def drain(self):
        self.t.case.cmd("evt_drain")

    # ------------------------------------------------------------------
    # Views
    # ------------------------------------------------------------------
    def play(self, words, first, slots=None, safe_at=None, starts=None, drop_last=0):
        """Packets whose first beats are offered in cycles ``first`` +
        slot * VIEW_PERIOD, or in the cycles ``starts``. Returns the cycle
        of the next slot after the last packet. A
        record whose weight the model leaves open (a set switch in its
        sample window) is compared by sequence and target in the run, and
        after the run with either outcome."""
        t = self.t
        plan = self.plan
        if starts is None:
            slots = list(range(len(words))) if slots is None else slots
            starts = [first + slot * self.view_period for slot in slots]
        for a, b in zip(starts, starts[1:]):
            if b - a < self.beats:
                raise ValueError("packets at %d and %d overlap" % (a, b))
        pk = [Packet(w, at=(plan["mark"], s)) for w, s in zip(words, starts)]
        trailers = [s + len(p.sent_beats()) - 1 for s, p in zip(starts, pk)]

        # The record that carries an armed commit takes the new window in
        # its own sample cycle.
        commit_seq = None
        armed = t.block.commit_armed
        if armed is not None:
            probe = copy.deepcopy(t.block)
            for p in pk:
                f = probe.packet(p.sent_beats())
                if f is not None and f.flags & FLG_COMMIT:
                    commit_seq = f.seq
                    break

        accepted = t.block.enabled
        new = []
        seq = t.block.seq
        if accepted:
            for trailer in trailers:
                window = window_of(armed["regs"]) if seq == commit_seq else None
                new.append({"seq": seq, "s": trailer + R.ECG_REC_OFS, "window": window})
                seq = (seq + 1) & 0xFFFF
        plan["records"].extend(new)
        outcome = [None] * len(new)
        if self.build_on and new:
            result = run_model(plan, [(r["s"], r["window"]) for r in plan["records"]])
            outcome = result.records[len(plan["records"]) - len(new):]

        expected = []
        index = 0
        for i, (p, trailer) in enumerate(zip(pk, trailers)):
            if safe_at is not None and i == safe_at:
                t.block.enter_safe()
            rec = new[index] if accepted else None
            out = outcome[index] if accepted else None
            weight = Q15 if out is None else out["weight"]
            others = []
            if out is not None and weight is None:
                weight = out["alternatives"][0]["weight"]
                for alt in out["alternatives"][1:]:
                    probe = copy.deepcopy(t.block)
                    f = probe.packet(p.sent_beats(), weight=alt["weight"])
                    others.append(f.data().hex())
            if rec is not None and rec["window"] is not None:
                self.active = rec["window"]
            frame = t.block.packet(p.sent_beats(), weight=weight)
            plan["packets"].append([starts[i], trailer, -1 if frame is None else frame.seq])
            if frame is None:
                continue
            index += 1
            p.seq = frame.seq
            assert rec["seq"] == frame.seq
            rec.update(weight=frame.weight, mareq=frame.mareq, setpoint=frame.setpoint,
                       flags=frame.flags, frame=frame.data().hex(), others=others,
                       gated=bool(out and out["gated"]), state=out["state"] if out else 0,
                       active=self.active)
            mode = "S" if others or (safe_at is not None and i >= safe_at) else "X"
            if i >= len(pk) - drop_last:
                mode = "D"
                rec["dropped"] = True
            expected.append((frame.data(), mode))
            if mode != "D":
                t.arrivals += 1
            t.frames.append({"seq": frame.seq, "view": frame.view, "metric": frame.metric,
                             "ppred": frame.ppred, "setpoint": frame.setpoint,
                             "flags": frame.flags, "target": frame.target,
                             "mareq": frame.mareq, "heat": t.block.hist.h,
                             "fallback": t.block.active.fallback, "weight": frame.weight})
        assert index == len(new), "a placed packet of an enabled block took no sequence number"
        t.segment += 1
        end = len(t.case.lines)
        t.case.expect("expected%d.txt" % t.segment, expected,
                      t.block.active.fallback if t.block.active else 0, t.regs["ACK_DEADLINE"])
        t.case.views("views%d.txt" % t.segment, pk)
        if self.load_point is not None:
            moved = t.case.lines[end:]
            del t.case.lines[end:]
            t.case.lines[self.load_point:self.load_point] = moved
            self.load_point += len(moved)
        return starts[-1] + self.view_period if starts else first

    def wait_frames(self, cycles=400000):
        self.t.case.cmd("wait_frames", self.t.arrivals, cycles)

    # ------------------------------------------------------------------
    # End
    # ------------------------------------------------------------------
    def target(self, scans=None):
        """Asks the check for the regular-rhythm target on the given scans
        of this plan, every scan by default."""
        self.t.config["ecg"]["target"] = {
            "plan": self.plans.index(self.plan),
            "scans": scans if scans is not None else list(range(len(self.plan["scans"])))}

    def finish(self, **config):
        self.t.case.cmd("evt_drain")
        self.t.case.cmd("apb_read", "%04x" % R.REGS["EVT_DROPS"], "00000000", "ffffffff", 0)
        self.t.finish(**config)


# ============================================================================
# Cases
# ============================================================================
def gated_setup(t, bpm, nviews, mcode=1, tol=0x2666, window=(0.55, 0.80, 0.04, 0x2000),
                lookahead=8, loss_beats=4.0, seed=70, **over):
    """Registers, ECG static values and window, origin, and the ECG enable
    decided in cycle 22. Returns the driver, the scan, the R-R interval in
    cycles and the views per beat."""
    e = Ecg(t)
    scan = Scan(nch=16, nrg=1, nviews=nviews, phantom=axis_ratio_phantom(1.6), seed=seed)
    e.setup(scan, ecg_values(NVIEWS=nviews, LOOKAHEAD=lookahead, **over))
    per_beat = views_per_beat(bpm, nviews)
    rr = per_beat * e.view_period
    e.set_static(mcode=mcode, tol=tol, refract=REFRACT, loss=int(loss_beats * rr))
    start, end, ramp, floor = window
    e.set_window(1, phase(start), phase(end), phase(ramp), floor)
    t.case.cmd("note", "%d bpm, %d views per rotation, rotation %.2f s, %d views and %d cycles "
               "per beat" % (bpm, nviews, ROTATION_S, per_beat, rr))
    e.origin()
    e.ecg_ctrl(20, 1)
    return e, scan, rr, per_beat


def end_scan(e, last):
    """Disable right after the last packet, before the watchdog, then the
    status, the log and the frames."""
    e.disable(last + 2)
    e.read_status()
    e.drain()
    e.wait_frames()


def model_status(e, at):
    """Status of the unit model at cycle ``at`` of the present plan, from the
    stimulus so far."""
    return run_model(e.plan, [(r["s"], r["window"]) for r in e.plan["records"]]).status(at)


def regular_rhythm(t, bpm, nviews, lookaheads, window, beats, mcode=1, seed=70):
    """Gating set up before the scan at a regular rhythm, then one scan per
    lookahead, each ``beats`` beats long, with the ECG enable kept on across
    the disable between scans. The check measures the target on every
    scan."""
    e, scan, rr, per_beat = gated_setup(t, bpm, nviews, mcode, window=window,
                                        lookahead=lookaheads[0], seed=seed)
    count = int(beats * per_beat)
    first_r = 300
    at = first_r + (1 << mcode) * rr + 200
    total = at + len(lookaheads) * (count * e.view_period + 800)
    e.rhythm(first_r, rr, total // rr + 2)
    view = 0
    for k, d in enumerate(lookaheads):
        if k:
            t.write("LOOKAHEAD", d)
        first = e.start_scan(at)
        last = e.play(scan.views(view, count), first)
        view += count
        end_scan(e, last)
        at = last + 400
        e.wait(at - 40)
    assert e.plan["records"][e.plan["scans"][0]["first_record"]]["gated"], "scan not gated"
    e.target()
    e.finish()


def case_ecg_rhythm_40(t):
    regular_rhythm(t, 40, 4800, [8], (0.55, 0.80, 0.04, 0x2000), 1.3, mcode=0)


def case_ecg_rhythm_75(t):
    regular_rhythm(t, 75, 600, [1, 256], (0.85, 0.15, 0.03, 0x1000), 2.0, mcode=2, seed=71)


def case_ecg_rhythm_120(t):
    regular_rhythm(t, 120, 4800, [256, 8], (0.92, 0.08, 0.02, 0x3000), 1.2, mcode=1, seed=72)


def case_ecg_rhythm_180(t):
    regular_rhythm(t, 180, 600, [8, 256], (0.30, 0.55, 0.05, 0x2000), 3.0, mcode=3, seed=73)


def case_ecg_dr20(t):
    """DR-20: a premature beat with its compensatory pause, an interpolated
    beat, a glitch past the refractory time and one missed R wave each
    return to GATING within two beats with the mean unchanged. A glitch
    within the refractory time is ignored and counted. A real change of
    rate clears the history and the mean is learned again."""
    e, scan, rr, per_beat = gated_setup(t, 120, 600, mcode=2)
    events = [(7, "premature", int(0.4 * rr), 0),
              (11, "extra", rr // 2, 0),
              (14, "extra", rr // 5, 4),
              (17, "missed", 0, 0),
              (20, "extra", REFRACT // 3, 4),
              (22, "rate", 3 * rr // 4, 0)]
    first_r = 300
    waves = e.rhythm(first_r, rr, 29, events=events)
    first = e.start_scan(first_r + 4 * rr + 200)
    count = 24 * per_beat
    last = e.play(scan.views(0, count), first)

    # back to GATING two beats after each event, mean kept
    nominal = [first_r + R.ECG_TRIG_LAT + k * rr for k in range(23)]
    for beat, after in ((7, 2), (11, 2), (14, 2), (17, 2), (20, 1)):
        at = nominal[beat + after] + rr // 3
        status = model_status(e, at)
        assert status["state"] == R.ECG_GATING and status["mean"] == rr, (beat, status)
        e.read_status(at)
        e.drain()
    relearned = waves[-1] + rr // 8
    status = model_status(e, relearned)
    assert status["state"] == R.ECG_GATING and status["mean"] == 3 * rr // 4, status
    ignored = run_model(e.plan, [(r["s"], r["window"]) for r in e.plan["records"]]).pulses
    assert sum(1 for _, kind in ignored if kind == "edge_ignored") == 1
    end_scan(e, last)
    e.read_status()
    e.finish()


def aligned_start(first, period, cycle, offset):
    """Start of the packet, among those placed ``period`` apart from
    ``first``, whose record is sampled ``offset`` cycles after ``cycle``."""
    s0 = first + 20 + R.ECG_REC_OFS
    k = (cycle + offset - s0 + period - 1) // period
    return k, cycle + offset - s0 - k * period


def case_ecg_loss(t):
    """Early R wave, late crossing and loss, each setting e = 1.0 from the
    record sampled in the cycle after the decision, and the return of the
    rhythm after the loss. The early R wave is detected in the sample cycle
    of one record, which keeps its gated weight, and the loss is decided in
    the cycle before the sample cycle of another, which takes e = 1.0."""
    e, scan, rr, per_beat = gated_setup(t, 120, 600, mcode=1, tol=0x2666, loss_beats=4.0,
                                        window=(0.05, 0.30, 0.02, 0x1800))
    first_r = 300
    first = first_r + 2 * rr + 300
    p = e.view_period
    s0 = first + 20 + R.ECG_REC_OFS

    # premature beat 5 detected in the sample cycle of a record
    nominal5 = first_r + 5 * rr
    k = (nominal5 - rr // 3 + R.ECG_TRIG_LAT - s0) // p
    early = nominal5 - (s0 + k * p - R.ECG_TRIG_LAT)
    e.rhythm(first_r, rr, 11, events=[(5, "premature", early, 0), (8, "missed", 0, 0)])
    e.hoist()
    e.enable(first - 160)
    e.safe_clear(first - 3)
    count = 10 * per_beat
    last = e.play(scan.views(0, count), first)
    rec = e.plan["records"][k]
    assert rec["s"] == nominal5 - early + R.ECG_TRIG_LAT and rec["gated"]
    assert not e.plan["records"][k + 1]["gated"]
    end_scan(e, last)

    # tol 0.5 and a loss timeout inside it: a missed beat ends in a loss
    # decided from GATING
    at = last + 600
    e.wait(at - 60)
    e.ecg_ctrl(at, 0)
    e.static_write(at + 10, "ECG_TOL", 0x8000)
    loss = int(1.3 * rr)
    first_r2 = at + 300
    first2 = first_r2 + 2 * rr + 300
    s2 = first2 + 20 + R.ECG_REC_OFS
    missed = first_r2 + 3 * rr + R.ECG_TRIG_LAT
    k2 = (missed - rr + loss - s2) // p
    loss = s2 + k2 * p - 1 - (missed - rr) - 1
    e.static_write(at + 20, "ECG_LOSS", loss)
    e.ecg_ctrl(at + 30, 1)
    e.rhythm(first_r2, rr, 11, events=[(3, "missed", 0, 0)])
    e.hoist()
    e.enable(first2 - 160)
    e.safe_clear(first2 - 3)
    scan_first = len(e.plan["records"])
    last = e.play(scan.views(count, 7 * per_beat), first2)
    recs = e.plan["records"][scan_first:]
    assert recs[k2]["s"] == missed - rr + loss + 2
    assert recs[k2 - 1]["gated"] and not recs[k2]["gated"], "loss not aligned"
    assert recs[-1]["gated"], "no return to GATING after the loss"
    end_scan(e, last)
    e.finish()


def case_ecg_dr21(t):
    """DR-21: the ECG enable refused with each invalid static value and
    while it is on, the static values locked while it is on, gating set up
    before the scan, and a scan that starts gated."""
    e = Ecg(t)
    scan = Scan(nch=16, nrg=1, nviews=600, phantom=axis_ratio_phantom(1.6), seed=74)
    e.setup(scan, ecg_values(NVIEWS=600))
    per_beat = views_per_beat(100, 600)
    rr = per_beat * e.view_period
    e.set_static(mcode=1, tol=0, refract=REFRACT, loss=4 * rr)
    e.set_window(1, phase(0.6), phase(0.8), phase(0.05), 0x2000)
    e.origin()
    assert e.ecg_ctrl(20, 1) == R.APB_REF_ECG_INVALID
    e.static_write(30, "ECG_TOL", 0x10000)
    assert e.ecg_ctrl(40, 1) == R.APB_REF_ECG_INVALID
    e.static_write(50, "ECG_TOL", 0xFFFF)
    e.static_write(60, "ECG_REFRACT", R.ECG_REFRACT_MIN - 1)
    assert e.ecg_ctrl(70, 1) == R.APB_REF_ECG_INVALID
    e.static_write(80, "ECG_REFRACT", 4 * rr)
    assert e.ecg_ctrl(90, 1) == R.APB_REF_ECG_INVALID
    e.static_write(100, "ECG_REFRACT", R.ECG_REFRACT_MIN)
    e.static_write(110, "ECG_LOSS", R.ECG_REFRACT_MIN)
    assert e.ecg_ctrl(120, 1) == R.APB_REF_ECG_INVALID
    e.static_write(130, "ECG_LOSS", 4 * rr)
    e.static_write(140, "ECG_TOL", 0x2666)
    assert e.ecg_ctrl(150, 1) is None
    assert e.static_write(160, "ECG_TOL", 0x2000) == R.APB_REF_ECG_LOCKED
    assert e.static_write(170, "ECG_REFRACT", REFRACT) == R.APB_REF_ECG_LOCKED
    assert e.static_write(180, "ECG_LOSS", 5 * rr) == R.APB_REF_ECG_LOCKED
    assert e.ecg_ctrl(190, 1) == R.APB_REF_ECG_LOCKED
    e.read_status(200)

    # gating learned while the block is disabled, the scan starts gated
    first_r = 400
    e.rhythm(first_r, rr, 6)
    first = e.start_scan(first_r + 2 * rr + 300)
    count = 2 * per_beat
    last = e.play(scan.views(0, count), first)
    assert all(r["gated"] for r in e.plan["records"]), "scan did not start gated"
    e.wait(first + 200)
    assert e.ecg_ctrl(first + 220, 0) == R.APB_REF_STATIC
    assert e.static_write(first + 240, "ECG_TOL", 0x2000) == R.APB_REF_STATIC
    end_scan(e, last)
    e.wait(last + 200)
    e.ecg_ctrl(last + 220, 0)
    e.read_status(last + 260)
    e.finish()


def case_ecg_window(t):
    """Every invalid window refused at enable and at commit, each reason
    alone and all three together, none with gating off or the ECG enable
    off, and the ramp slope of a passing set."""
    scan = Scan(nch=16, nrg=1, nviews=600, phantom=axis_ratio_phantom(1.6), seed=75)
    t.reset()
    t.tables(scan.table(), 16, 1)
    t.configure(ecg_values())
    t.write("ECG_TOL", 0x2666)
    t.write("ECG_REFRACT", REFRACT)
    t.write("ECG_LOSS", 1 << 24)
    bad = [(0x8001, 0x2000, 0x6000, 0x0800, R.REF_ECG_FLOOR),
           (0x2000, 0x5000, 0x5000, 0x0000, R.REF_ECG_WINDOW),
           (0x2000, 0x2000, 0xA000, 0x4001, R.REF_ECG_RAMP),
           (0xF000, 0x1000, 0x1000, 0x8001, R.REF_ECG_FLOOR | R.REF_ECG_WINDOW | R.REF_ECG_RAMP),
           (0x2000, 0xE000, 0x2000, 0x6001, R.REF_ECG_RAMP)]

    def window(floor, start, end, ramp, gate=1):
        t.write("ECG_GATE", gate)
        t.write("ECG_WINDOW", (end << 16) | start)
        t.write("ECG_RAMP", ramp)
        t.write("ECG_FLOOR", floor)

    # ECG enable off: nothing refused; gating off: nothing refused
    window(*bad[3][:4])
    t.enable()
    t.disable()
    t.write("ECG_CTRL", 1)
    window(*bad[3][:4], gate=0)
    t.enable()
    t.disable()
    for floor, start, end, ramp, reasons in bad:
        window(floor, start, end, ramp)
        t.enable(expect_reasons=reasons if t.build["ECG_ON"] else 0)
        if not t.build["ECG_ON"]:
            t.disable()
    floor, start, end, ramp = 0x2000, 0xE000, 0x2000, 0x6000
    window(floor, start, end, ramp)
    t.enable()
    t.read("DRV_ECG_SLOPE", R.ecg_slope(floor, ramp) if t.build["ECG_ON"] else 0)

    # commits of the same windows while enabled
    for floor, start, end, ramp, reasons in bad:
        window(floor, start, end, ramp)
        t.command(R.CMD_COMMIT)
        t.case.poll(R.REGS["STATUS"], 0, R.ST_VBUSY, 200)
        got = t.block.arm_commit(t.block.seq)
        assert got == (reasons if t.build["ECG_ON"] else 0)
        t.read("VAL_RESULT", (3 << 16) | got, 0x3FFFF)
        if not got:
            t.command(R.CMD_CANCEL)
            t.block.cancel_commit()
    window(0x4000, 0x3000, 0x9000, 0x1000)
    t.command(R.CMD_COMMIT)
    t.case.poll(R.REGS["STATUS"], R.ST_ARMED, R.ST_ARMED | R.ST_VBUSY, 200)
    assert t.block.arm_commit(t.block.seq) == 0
    t.read("DRV_ECG_SLOPE", R.ecg_slope(0x4000, 0x1000) if t.build["ECG_ON"] else 0)
    t.disable()
    t.read("STATUS", 0, R.ST_ARMED | R.ST_ENABLED)
    t.finish()


def commit_window(e, at, **changes):
    """Shadow writes and COMMIT from cycle ``at`` of the schedule, after the
    last commit completed. The commit attaches to the next rotation start."""
    t = e.t
    e.wait(at)
    t.case.poll(R.REGS["STATUS"], 0, R.ST_ARMED | R.ST_ATTACHED, 400)
    for name, value in changes.items():
        t.write(name, value)
    t.command(R.CMD_COMMIT)
    t.case.poll(R.REGS["STATUS"], R.ST_ARMED, R.ST_ARMED | R.ST_VBUSY, 200)
    assert t.block.arm_commit(t.block.seq) == 0


def rotation_commits(t, commits, slew_up=0xFFFF, ma_ref=3200, seed=76):
    """A gated scan at 120 bpm and 600 views per rotation with one commit
    in each of the listed rotations, attached to the rotation after it."""
    e, scan, rr, per_beat = gated_setup(t, 120, 600, mcode=1, seed=seed,
                                        window=(0.40, 0.70, 0.05, 0x2000), SLEW_UP=slew_up,
                                        MA_REF=ma_ref)
    first_r = 300
    rotations = max(commits) + 2
    e.rhythm(first_r, rr, 4 + (rotations * 600 * e.view_period) // rr)
    first = e.start_scan(first_r + 2 * rr + 300)
    p = e.view_period
    view = 0
    last = first
    for rotation in range(rotations):
        last = e.play(scan.views(view, 600), first + view * p)
        if rotation in commits:
            commit_window(e, first + (view + 200) * p, **commits[rotation])
        view += 600
    end_scan(e, last)
    t.read("COMMIT_COUNT", len(commits))
    flags = [f["flags"] for f in t.frames]
    assert sum(1 for f in flags if f & FLG_COMMIT) == len(commits)
    return e


def case_ecg_commit(t):
    """Gating switched off and on and the window moved by commits at
    rotation boundaries."""
    e = rotation_commits(t, {
        1: {"ECG_WINDOW": (phase(0.95) << 16) | phase(0.75)},
        2: {"ECG_GATE": 0},
        3: {"ECG_GATE": 1, "ECG_RAMP": phase(0.10), "ECG_FLOOR": 0x1000}})
    e.finish()


def case_ecg_dr22(t):
    """DR-22: gating switched off by a commit while the upward slew binds,
    so the frames after it climb from the reduced current, compared with
    the model that carries the weight through the limiter history."""
    e = rotation_commits(t, {2: {"ECG_GATE": 0}}, slew_up=24, ma_ref=6400, seed=77)
    setpoints = [f["setpoint"] for f in e.t.frames]
    mareqs = [f["mareq"] for f in e.t.frames]
    start = next(i for i, f in enumerate(e.t.frames) if f["flags"] & FLG_COMMIT)
    assert any(s < m for s, m in zip(setpoints[start:], mareqs[start:])), "slew never binds"
    e.finish(check_slew=True)


def case_ecg_trigger_high(t):
    """The trigger high when the ECG enable goes on is no edge, also when
    it goes on again; the next pulse is the first R wave."""
    e = Ecg(t)
    scan = Scan(nch=16, nrg=1, nviews=600, phantom=axis_ratio_phantom(1.6), seed=78)
    e.setup(scan, ecg_values())
    rr = 20000
    e.set_static(mcode=0, tol=0x2666, refract=REFRACT, loss=4 * rr)
    e.set_window(1, phase(0.5), phase(0.7), 0, 0x2000)
    e.origin()
    e.pulse(10, 40)
    e.ecg_ctrl(20, 1)
    e.read_status(60)
    e.rhythm(2000, rr, 3)
    e.read_status(2100)
    e.read_status(2000 + rr + 200)
    e.ecg_ctrl(2000 + 2 * rr + 5000, 0)
    e.pulse(2000 + 2 * rr + 5010, 60)
    e.ecg_ctrl(2000 + 2 * rr + 5040, 1)
    e.read_status(2000 + 2 * rr + 5100)
    e.rhythm(2000 + 3 * rr, rr, 2)
    e.read_status(2000 + 4 * rr + 200)
    status = model_status(e, 2000 + 4 * rr + 200)
    assert status["r_count"] == 5 and status["state"] == R.ECG_GATING, status
    e.finish()


def case_ecg_reset(t):
    """Reset in mid-scan with a trigger pulse high across it, a read of
    ECG_STATUS decided in the first cycle after reset, then gating learned
    again after the reset."""
    e, scan, rr, per_beat = gated_setup(t, 120, 600, mcode=1)
    first_r = 300
    first = first_r + 2 * rr + 300 + ENABLE_TO_LOAD + 2 * WRITE_AT + 2
    count = per_beat
    cut = first + (count - 1) * e.view_period + 40
    e.rhythm(first_r, rr, 4)
    # the last pulse is high across the reset
    e.pulse(cut - 20, 60)
    assert e.start_scan(first_r + 2 * rr + 300) == first
    last = e.play(scan.views(0, count), first, drop_last=8)
    e.read_status(last - 200)
    e.drain()
    e.wait(cut)
    t.reset(3, probe=None)
    t.case.lines[-1] = "reset 3 %04x 00000000 ffffffff 1" % R.REGS["ECG_STATUS"]
    e.reset_epoch()
    t.tables(scan.table(), 16, 1)
    t.configure({})
    t.write("INT_ENABLE", 0x3E)
    e.set_static(mcode=1, tol=0x2666, refract=REFRACT, loss=4 * rr)
    e.set_window(1, phase(0.55), phase(0.80), phase(0.04), 0x2000)
    e.origin()
    e.ecg_ctrl(20, 1)
    e.rhythm(300, rr, 5)
    first = e.start_scan(300 + 2 * rr + 300)
    last = e.play(scan.views(count, per_beat), first)
    assert e.plan["records"][0]["gated"] or not e.build_on
    end_scan(e, last)
    e.finish()


def case_ecg_safe(t):
    """Gated views in safe state: a missing view trips the watchdog, and
    every frame after it carries the fallback with its ECG_REDUCED flag as
    the model gives it."""
    e, scan, rr, per_beat = gated_setup(t, 120, 600, mcode=1, FALLBACK=1600)
    first_r = 300
    e.rhythm(first_r, rr, 5)
    first = e.start_scan(first_r + 2 * rr + 300)
    count = 2 * per_beat
    gap = per_beat // 2
    slots = list(range(gap)) + list(range(gap + 2, count + 2))
    last = e.play(scan.views(0, count), first, slots=slots, safe_at=gap)
    e.t.case.cmd("note", "watchdog expected after view %d" % (gap - 1))
    end_scan(e, last)
    e.t.read("STATUS", R.ST_SAFE | (1 << (8 + 1)), R.ST_SAFE | (1 << (8 + 1)))
    reduced = sum(1 for r in e.plan["records"][gap + 8:] if r["flags"] & (1 << 15))
    assert reduced > 100, "no reduced view in safe state"
    e.finish()


def case_ecg_stats(t):
    """Statistics of a gated scan: R waves, ignored edges, suspensions and
    reduced views in every rotation snapshot, and the ECG events."""
    e, scan, rr, per_beat = gated_setup(t, 120, 600, mcode=1, seed=79)
    t.config["stats"] = {"exact": True, "weak_fields": [], "all_sets": True, "expect": []}
    t.write("INT_ENABLE", 0x7E)
    first_r = 300
    events = [(3, "premature", rr // 3, 0), (5, "extra", REFRACT // 2, 4),
              (6, "extra", rr // 4, 0), (7, "extra", REFRACT // 4, 4)]
    e.rhythm(first_r, rr, 10, events=events)
    first = e.start_scan(first_r + 2 * rr + 300)
    t.case.cmd("stat_poll", 64)
    count = 7 * per_beat
    last = e.play(scan.views(0, count), first)
    for k in range(1, 7):
        e.wait(first + k * per_beat * e.view_period)
        e.drain()
    end_scan(e, last)
    t.case.cmd("stat_poll", 0)
    t.case.cmd("wait_cycles", 200)
    t.case.cmd("stat_final")
    e.finish()


def case_ecg_inert(t):
    """ECG enable off in the default build and no ECG unit in the minimum
    build: pulses on the trigger change nothing, every weight is 1.0, and
    the ECG registers read as the build gives them."""
    e = Ecg(t)
    scan = Scan(nch=16, nrg=1, nviews=600, phantom=axis_ratio_phantom(1.6), seed=80)
    e.setup(scan, ecg_values())
    on = t.build["ECG_ON"]
    feature = R.FEATURE_RELEASE | sum(1 << i for i, name in enumerate(R.FEATURE_BITS)
                                      if t.build[name])
    t.read("FEATURE", feature)
    e.set_static(mcode=2, tol=0x2666, refract=REFRACT, loss=1 << 20)
    e.set_window(1, phase(0.5), phase(0.6), phase(0.02), 0x1000)
    for name, value in (("ECG_TOL", 0x2666), ("ECG_REFRACT", REFRACT), ("ECG_LOSS", 1 << 20),
                        ("ECG_CTRL", 2 << 4), ("ECG_GATE", 1),
                        ("ECG_WINDOW", (phase(0.6) << 16) | phase(0.5)),
                        ("ECG_RAMP", phase(0.02)), ("ECG_FLOOR", 0x1000)):
        t.read(name, value if on else 0)
    if not on:
        # the enable write is ignored without an error
        t.write("ECG_CTRL", 1)
        t.read("ECG_CTRL", 0)
    e.origin()
    rr = 12000
    e.rhythm(200, rr, 9, events=[(4, "extra", 100, 4)])
    first = e.start_scan(1000)
    last = e.play(scan.views(0, 4000), first)
    end_scan(e, last)
    t.read("DRV_ECG_SLOPE", R.ecg_slope(0x1000, phase(0.02)) if on else 0)
    assert not any(f["flags"] & (1 << 15) for f in t.frames)
    e.finish(exact_frames=True)


ECG_CASES = {
    "ecg_rhythm_40": case_ecg_rhythm_40,
    "ecg_rhythm_75": case_ecg_rhythm_75,
    "ecg_rhythm_120": case_ecg_rhythm_120,
    "ecg_rhythm_180": case_ecg_rhythm_180,
    "ecg_dr20": case_ecg_dr20,
    "ecg_loss": case_ecg_loss,
    "ecg_dr21": case_ecg_dr21,
    "ecg_window": case_ecg_window,
    "ecg_commit": case_ecg_commit,
    "ecg_dr22": case_ecg_dr22,
    "ecg_trigger_high": case_ecg_trigger_high,
    "ecg_reset": case_ecg_reset,
    "ecg_safe": case_ecg_safe,
    "ecg_stats": case_ecg_stats,
    "ecg_inert": case_ecg_inert,
}
