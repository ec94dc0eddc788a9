# ============================================================================
# ecg_check.py : ECG schedule, status, events and flags after a run
# ============================================================================
"""Checks an ECG case after its run. The case placed its stimulus in cycles
from one origin mark per reset epoch (``ecg_cases.py``). From the traces of
the testbench this check

* finds the origin and compares the trigger pulses at the pin, the last beat
  of every packet and the decision cycle of every placed write with the
  schedule the expected frames were formed from;
* runs the ECG unit model on that schedule and compares every read of
  ``ECG_STATUS``, ``ECG_LAST_RR``, ``ECG_MEAN`` and ``ECG_R_COUNT`` with the
  model's status in the read's decision cycle, every ECG event popped with
  the model's events, and every APB refusal of the schedule;
* compares the ECG_REDUCED flag of every new frame with the model, and
  frames whose weight the model leaves open with either outcome;
* measures the regular-rhythm target when the case asks for it;
* places the unit's R waves, ignored edges and suspensions for the
  statistics check.

``ecg_trace.txt`` holds ``X cycle`` (reset released), ``K mark cycle``,
``P first last`` (trigger pin high in cycles first to last) and ``L cycle``
(a TLAST beat taken on the preview port) and ``E cycle`` at the end of the
run.
"""

import os

import event_log
import regs as R
from ecg import EcgSpan
from ecg_cases import STATUS_READS, run_model
from packets import FLG_ECG_REDUCED, FLG_RESEND, decode_frame

EDGE_MARGIN = 2.0 ** -12
EVENT_ENTRY = 3


def read_trace(path, fail):
    epochs = []
    pulses = []
    end = None
    for number, line in enumerate(open(path), 1):
        words = line.split()
        if not words:
            continue
        try:
            values = [int(w) for w in words[1:]]
        except ValueError:
            fail("ecg_trace.txt line %d not understood: %s" % (number, line.strip()))
            continue
        kind = words[0]
        if kind == "X":
            epochs.append({"start": values[0], "marks": {}, "lasts": []})
        elif kind == "P":
            pulses.append(tuple(values))
        elif kind == "E":
            end = values[0]
        elif kind in ("K", "L"):
            if not epochs:
                continue
            if kind == "K":
                epochs[-1]["marks"][values[0]] = values[1]
            else:
                epochs[-1]["lasts"].append(values[0])
        else:
            fail("ecg_trace.txt line %d not understood: %s" % (number, line.strip()))
    if end is None:
        fail("ecg_trace.txt without the end of the run")
        end = 0
    return epochs, pulses, end


def status_value(name, status):
    if name == "ECG_STATUS":
        parts = (status["state"], status["enable"], status["set_valid"], status["count"])
        if None in parts:
            return None
        return parts[0] | parts[1] << 2 | parts[2] << 3 | parts[3] << R.ECG_ST_COUNT_SHIFT
    return status[{"ECG_LAST_RR": "last_rr", "ECG_MEAN": "mean", "ECG_R_COUNT": "r_count"}[name]]


class PlanCheck:
    def __init__(self, number, plan, ecg_on, fail):
        self.number = number
        self.plan = plan
        self.ecg_on = ecg_on
        self.fail = fail

    def locate(self, epochs, apb_epochs):
        """The reset epoch of the plan and its origin cycle."""
        index = self.plan["epoch"] - 1
        if not 0 <= index < len(epochs) or index >= len(apb_epochs):
            self.fail("plan %d: reset epoch %d not in the traces" % (self.number, index + 1))
            return False
        self.epoch = epochs[index]
        self.apb = apb_epochs[index]
        self.end = epochs[index + 1]["start"] if index + 1 < len(epochs) else 1 << 62
        if self.plan["mark"] not in self.epoch["marks"]:
            self.fail("plan %d: origin mark %d never set" % (self.number, self.plan["mark"]))
            return False
        self.origin = self.epoch["marks"][self.plan["mark"]]
        return True

    # ------------------------------------------------------------------
    # Schedule
    # ------------------------------------------------------------------
    def schedule(self, pulses, run_end):
        """Pulses that ended before the run did, packets and placed writes."""
        o = self.origin
        seen = [[a - o, b - o] for a, b in pulses if o <= a < self.end]
        wanted = [p for p in self.plan["pulses"] if p[0] + o < self.end and p[1] + o < run_end]
        if seen != wanted:
            diff = [(s, w) for s, w in zip(seen, wanted) if s != w][:3]
            self.fail("plan %d: %d trigger pulses at the pin, %d planned, first differences %s" % (
                self.number, len(seen), len(wanted), diff))
        lasts = [c - o for c in self.epoch["lasts"] if c >= o]
        planned = [p[1] for p in self.plan["packets"]]
        if lasts != planned:
            diff = [(s, w) for s, w in zip(lasts, planned) if s != w][:3]
            self.fail("plan %d: %d packets ended at the port, %d planned, first differences %s" % (
                self.number, len(lasts), len(planned), diff))
        writes = [(a["cycle"] - o, a["addr"], a["data"], int(a["err"]))
                  for a in self.apb.accesses if a["write"] and a["cycle"] >= o]
        for w, addr, value, err in self.plan["writes"]:
            if (w, addr, value, err) not in writes:
                near = [x for x in writes if x[1] == addr and x[2] == value]
                self.fail("plan %d: write %04x <= %08x not decided in cycle %d with PSLVERR %d, "
                          "seen %s" % (self.number, addr, value, w, err, near[:2]))
        return len(seen), len(lasts)

    # ------------------------------------------------------------------
    # Model
    # ------------------------------------------------------------------
    def model(self):
        records = [(r["s"], r["window"]) for r in self.plan["records"]]
        self.result = run_model(self.plan, records)
        return self.result

    def status_reads(self):
        o = self.origin
        addrs = {R.REGS[name]: name for name in STATUS_READS}
        checked = open_fields = 0
        for a in self.apb.accesses:
            if a["write"] or a["addr"] not in addrs or a["cycle"] < o:
                continue
            name = addrs[a["addr"]]
            c = a["cycle"] - o
            if a["err"]:
                self.fail("plan %d: read of %s in cycle %d refused" % (self.number, name, c))
                continue
            want = status_value(name, self.result.status(c)) if self.ecg_on else 0
            if want is None:
                open_fields += 1
                continue
            checked += 1
            if a["data"] != want:
                self.fail("plan %d: %s read %08x in cycle %d, model %08x" % (
                    self.number, name, a["data"], c, want))
        return checked, open_fields

    def events(self):
        """ECG and APB refusal events popped after the origin, against the
        model and the refusals of the schedule."""
        o = self.origin
        popped = [e for e in event_log.pops(self.apb, self.fail) if e["cycle"] >= o]
        ecg = [e for e in popped if e["code"] in R.ECG_EVENTS]
        last_pop = max([a["cycle"] for a in self.apb.accesses
                        if not a["write"] and a["addr"] == R.REGS["EVT_HEAD"]] or [o]) - o
        wanted = []
        for c, code, data in self.result.events:
            lo, hi = (c.lo, c.hi) if isinstance(c, EcgSpan) else (c, c)
            if hi + EVENT_ENTRY <= last_pop:
                wanted.append((lo, hi, code, data))
        packets = [p for p in self.plan["packets"] if p[2] >= 0]
        seq0 = packets[0][2] if packets else self.plan.get("seq0", 0)
        if len(ecg) != len(wanted):
            self.fail("plan %d: %d ECG events popped, model %d: %s / %s" % (
                self.number, len(ecg), len(wanted),
                [(e["code"], e["data"]) for e in ecg][:6], [w[2:] for w in wanted][:6]))
        for e, (lo, hi, code, data) in zip(ecg, wanted):
            seq_lo = (seq0 + sum(1 for p in packets if p[1] <= lo)) & 0xFFFF
            seq_hi = (seq0 + sum(1 for p in packets if p[1] <= hi)) & 0xFFFF
            if e["code"] != code or e["data"] != data or not seq_lo <= e["seq"] <= seq_hi:
                self.fail("plan %d: ECG event %02x data %08x seq %d, model %02x data %08x seq %s "
                          "(decided in %s)" % (self.number, e["code"], e["data"], e["seq"], code,
                                               data, seq_lo if seq_lo == seq_hi else
                                               "%d..%d" % (seq_lo, seq_hi),
                                               lo if lo == hi else "%d..%d" % (lo, hi)))
        placed = {addr for _, addr, _, _ in self.plan["writes"]}
        refused = [(e["data"] & 0xFFFF, (e["data"] >> 16) & 1, (e["data"] >> 17) & 7)
                   for e in popped if e["code"] == R.EVT_APB_REF and e["data"] & 0xFFFF in placed]
        planned = [(addr, 1, code) for _, addr, code in self.plan["refusals"]]
        if refused != planned:
            self.fail("plan %d: APB refusals %s, schedule %s" % (self.number, refused, planned))
        return len(ecg)

    def frames(self, by_seq):
        records = self.plan["records"]
        open_records = 0
        reduced = 0
        for r in records:
            f = by_seq.get(r["seq"])
            if f is None and r.get("dropped"):
                continue
            if f is None:
                self.fail("plan %d: no frame of seq %d" % (self.number, r["seq"]))
                continue
            if r["others"]:
                open_records += 1
                if f["hex"] != r["frame"] and f["hex"] not in r["others"]:
                    self.fail("plan %d: seq %d frame %s, model %s or %s" % (
                        self.number, r["seq"], f["hex"], r["frame"], " or ".join(r["others"])))
                continue
            want = r["flags"] & FLG_ECG_REDUCED
            reduced += bool(want)
            if f["flags"] & FLG_ECG_REDUCED != want:
                self.fail("plan %d: seq %d ECG_REDUCED %d, model %d (weight %04x)" % (
                    self.number, r["seq"], bool(f["flags"] & FLG_ECG_REDUCED), bool(want),
                    r["weight"]))
        return reduced, open_records

    def facts(self):
        return [(self.origin + c, kind) for c, kind in self.result.pulses]


def regular_target(plan, result, by_seq, fail):
    """Share of the views inside the window by more than 2^-12 of their true
    phase that leave modulation at full weight once GATING is reached. The
    true phase of a target view is measured from the R waves as they arrive
    at the pin, the detection cycle being three cycles after the pin rises."""
    waves = [first + R.ECG_TRIG_LAT for first, _ in plan["pulses"]]
    inside = full = 0
    misses = []
    slewed = []
    gating = False
    scans = plan["scans"]
    for index in plan["target_scans"]:
        scan = scans[index]
        last = scans[index + 1]["first_record"] if index + 1 < len(scans) else len(plan["records"])
        d, period = scan["lookahead"], scan["view_period"]
        for k in range(scan["first_record"], last):
            r = plan["records"][k]
            gating = gating or r["gated"]
            if not gating or not r["gated"]:
                continue
            target = r["s"] + d * period
            before = [x for x in waves if x <= target]
            after = [x for x in waves if x > target]
            if not before or not after:
                continue
            true = (target - before[-1]) / float(after[0] - before[-1])
            w = r["active"]
            length = ((w["end"] - w["start"]) % 65536) / 65536.0
            u = (true - w["start"] / 65536.0) % 1.0
            if not (EDGE_MARGIN < u < length - EDGE_MARGIN):
                continue
            inside += 1
            f = by_seq.get(r["seq"])
            if f is not None and not f["flags"] & FLG_ECG_REDUCED:
                full += 1
                if f["setpoint"] < r["mareq"]:
                    slewed.append((r["seq"], f["setpoint"], r["mareq"]))
            else:
                misses.append((r["seq"], round(true, 5)))
    share = 100.0 * full / inside if inside else 0.0
    print("ECG target: %d of %d views inside the window by more than 2^-12 left modulation at "
          "full weight once gating (%.1f %%)" % (full, inside, share))
    if misses:
        print("  misses (seq, true phase): " + " ".join("%d:%.5f" % m for m in misses[:50]))
    print("  in-window views held below full by the slew: %d%s" % (
        len(slewed), "" if not slewed else " (seq, setpoint, request) " + " ".join(
            "%d:%d/%d" % s for s in slewed[:50])))
    if inside == 0:
        fail("ECG target: no view inside the window once gating")
    elif full < inside:
        fail("ECG target missed: %.1f %% of the in-window views at full weight" % share)


def check(folder, config, fail):
    setup = config["ecg"]
    path = os.path.join(folder, "ecg_trace.txt")
    apb_path = os.path.join(folder, "apb_trace.txt")
    for p in (path, apb_path):
        if not os.path.exists(p):
            fail("no %s" % os.path.basename(p))
            return
    epochs, pulses, run_end = read_trace(path, fail)
    apb_epochs = event_log.read_trace(apb_path, fail)
    frames = []
    frames_path = os.path.join(folder, "frames.txt")
    if not os.path.exists(frames_path):
        fail("no frames.txt")
        return
    for line in open(frames_path):
        cycle, hexdata, _ = line.split()
        f = decode_frame(bytes.fromhex(hexdata))
        f["hex"] = hexdata
        f["cycle"] = int(cycle)
        if not f["flags"] & FLG_RESEND:
            frames.append(f)
    facts = config.setdefault("stats", {}).setdefault("ecg_facts", {}) if "stats" in config else {}
    if not setup["epochs"]:
        fail("ECG case without a plan")
    for number, plan in enumerate(setup["epochs"]):
        pc = PlanCheck(number, plan, setup["ecg_on"], fail)
        if not pc.locate(epochs, apb_epochs):
            continue
        by_seq = {f["seq"]: f for f in frames if pc.epoch["start"] <= f["cycle"] < pc.end}
        npulses, npackets = pc.schedule(pulses, run_end)
        pc.model()
        reads, open_fields = pc.status_reads()
        events = pc.events()
        reduced, open_records = pc.frames(by_seq)
        facts[str(plan["epoch"])] = pc.facts()
        print("ECG plan %d (reset epoch %d, origin cycle %d): %d pulses, %d packets, %d records "
              "(%d reduced, %d open), %d status reads checked (%d fields open), %d ECG events" % (
                  number, plan["epoch"], pc.origin, npulses, npackets, len(plan["records"]),
                  reduced, open_records, reads, open_fields, events))
        target = setup.get("target")
        if target is not None and target["plan"] == number:
            plan["target_scans"] = target["scans"]
            regular_target(plan, pc.result, by_seq, fail)
