# ============================================================================
# stats.py : per-rotation statistics, expected snapshots and their check
# ============================================================================
"""Per-rotation statistics of the register unit.

The model side (``Statistics``) is driven by ``model.Block``. Every record
that reaches the link is counted exactly, from the model's own flags, bound
code, final setpoint, metric and heat. Rotations close at a record with
ROT_START when the live set holds a record, at a disable as a partial
rotation, and an enable clears the live set. The model keeps the order of
these boundaries, but not their cycles.

The per-cycle facts (runts, new frames, resends, late and unknown acks,
readback mismatches, safe entries and the R waves, ignored edges and
suspensions of the ECG unit) depend on the cycle in which they
occur relative to a close. The testbench writes a trace of port events with
cycle stamps (``stats_trace.txt``): every frame with the cycles of its first
byte offered and transferred and of its last byte, every readback word,
every rise of ``mbt_safe_state``, every change of ``mbt_irq``, every short
packet, every ``CMD`` write with its decision cycle, every reset and every
read of the statistics range. ``check`` derives from that trace the cycle of every fact and an
interval for every boundary:

* a close takes place in cycle r + 1 of the record's arrival r at the link.
  A frame that starts in cycle s offers its first byte in s + 1, and its
  record arrived in s − 1 exactly when the link was free in s − 1. When the
  link was busy until s, r lies between the start of the frame before (or
  the arrival of its record) and s − 1;
* a partial close takes place in the first cycle after the disable that is
  16 cycles or more after the last record arrived;
* an enable clears the live set, with the facts of its own cycle, at the
  end of cycle 151 after the decision cycle of its ``CMD`` write
  (``MBT_REG_VAL_LAT``);
* the ECG facts occur in the cycle of the unit's pulse, which the ECG check
  places from the trigger pulses at the pin and the unit model
  (``ecg_check.py``);
* late and unknown acks occur 2 cycles after their readback word, a runt
  in the cycle after its TLAST, and a mismatch 4 to 6 cycles after its
  word, depending on whether its history read waits for a frame's write,
  which the trace does not show.

Late, unknown and compared acks are classified by replaying the ack table
of the link section on the traced frames and words, and compared words by
the readback rule on the traced setpoints.

A fact that falls on the same side of every boundary interval is attributed
exactly. A fact whose interval overlaps a boundary interval can belong to
either rotation. Its field is then checked only within bounds, the lower
bound without it and the upper bound with it, and the sum over the
snapshots concerned must still hold. The log names every such fact, and a
case that sets ``exact`` fails on any.

Every read of the statistics range is compared with the snapshot current in
its decision cycle. A read decided in the cycle of a close returns the old
snapshot. A read whose decision cycle falls inside an uncertain close
interval may return either.
"""

import os

from packets import (FLG_CAP_CUT, FLG_CRC_BAD, FLG_ECG_REDUCED, FLG_FIT_USED, FLG_FRAME_ERR,
                     FLG_OPP_USED,                     FLG_PRED_ONLY, FLG_REF_ONLY, FLG_RESEND, FLG_ROT_START, MIN_BEATS,
                     decode_frame)
from limits import BOUND_BUDGET, BOUND_FLOOR, BOUND_HEAT, BOUND_MAX, BOUND_POWER

M16 = 0xFFFF
M32 = 0xFFFFFFFF
VAL_LAT = 151
PARTIAL_GAP = 16
ACK_EVENT_LAT = 2
MISMATCH_FIRST = 4
MISMATCH_LAST = 6
HISTORY_DEPTH = 1024

RECORD_FIELDS = ["VIEWS", "CRC_BAD", "FRAME_ERR", "PRED_ONLY", "REF_ONLY", "OPP_USED",
                 "FIT_USED", "CAP_CUTS", "BOUND_MAX", "BOUND_POWER", "BOUND_HEAT",
                 "BOUND_BUDGET", "BOUND_FLOOR", "MA_MIN", "MA_MAX", "MA_SUM", "METRIC_MAX",
                 "METRIC_SUM", "HEAT_LIM", "HEAT_CHK", "ECG_REDUCED"]
CYCLE_FIELDS = ["RUNTS", "FRAMES_NEW", "RESENDS", "ACKS_LATE", "ACKS_UNKNOWN", "RB_MISMATCH",
                "SAFE_ENTRIES", "ECG_BEATS", "ECG_IGNORED", "ECG_SUSPENDS"]

# ECG pulses of the unit model, by the statistics field they count in
ECG_PULSE_FIELDS = {"r_accepted": "ECG_BEATS", "edge_ignored": "ECG_IGNORED",
                    "suspend": "ECG_SUSPENDS"}
SUMS = {"MA_SUM", "METRIC_SUM"}
MAXIMA = {"MA_MAX", "METRIC_MAX", "HEAT_LIM", "HEAT_CHK"}

FLAG_FIELDS = [("CRC_BAD", FLG_CRC_BAD), ("FRAME_ERR", FLG_FRAME_ERR),
               ("PRED_ONLY", FLG_PRED_ONLY), ("REF_ONLY", FLG_REF_ONLY),
               ("OPP_USED", FLG_OPP_USED), ("FIT_USED", FLG_FIT_USED),
               ("CAP_CUTS", FLG_CAP_CUT), ("ECG_REDUCED", FLG_ECG_REDUCED)]
BOUND_FIELDS = {BOUND_MAX: "BOUND_MAX", BOUND_POWER: "BOUND_POWER", BOUND_HEAT: "BOUND_HEAT",
                BOUND_BUDGET: "BOUND_BUDGET", BOUND_FLOOR: "BOUND_FLOOR"}

# Snapshot registers: address, name, field of bits 15:0 or 31:0, field of 31:16
STAT_BASE = 0x0400
STAT_LAST = 0x044C
STAT_WINDOW_END = 0x04FF
REGISTERS = [
    (0x0400, "STAT_ROTATIONS", "ROTATIONS", None),
    (0x0404, "STAT_INFO", "INFO", None),
    (0x0408, "STAT_VIEWS", "VIEWS", "CRC_BAD"),
    (0x040C, "STAT_ERRORS", "FRAME_ERR", "RUNTS"),
    (0x0410, "STAT_FRAMES", "FRAMES_NEW", "RESENDS"),
    (0x0414, "STAT_ACKS", "ACKS_LATE", "ACKS_UNKNOWN"),
    (0x0418, "STAT_MONITOR", "RB_MISMATCH", "SAFE_ENTRIES"),
    (0x041C, "STAT_PRED", "PRED_ONLY", "REF_ONLY"),
    (0x0420, "STAT_USED", "OPP_USED", "FIT_USED"),
    (0x0424, "STAT_CUTS", "CAP_CUTS", "BOUND_MAX"),
    (0x0428, "STAT_BOUND_PH", "BOUND_POWER", "BOUND_HEAT"),
    (0x042C, "STAT_BOUND_BF", "BOUND_BUDGET", "BOUND_FLOOR"),
    (0x0430, "STAT_MA_RANGE", "MA_MIN", "MA_MAX"),
    (0x0434, "STAT_MA_SUM", "MA_SUM", None),
    (0x0438, "STAT_HEAT_LIM", "HEAT_LIM", None),
    (0x043C, "STAT_HEAT_CHK", "HEAT_CHK", None),
    (0x0440, "STAT_METRIC_MAX", "METRIC_MAX", None),
    (0x0444, "STAT_METRIC_SUM", "METRIC_SUM", None),
    (0x0448, "STAT_ECG_BEATS", "ECG_BEATS", "ECG_IGNORED"),
    (0x044C, "STAT_ECG_GATE", "ECG_SUSPENDS", "ECG_REDUCED"),
]
REGISTER_AT = {addr: (name, low, high) for addr, name, low, high in REGISTERS}
CMD_ADDR = 0x0004
CMD_ENABLE = 1
CMD_DISABLE = 2


def cleared():
    live = {name: 0 for name in RECORD_FIELDS}
    live["MA_MIN"] = M16
    return live


# ============================================================================
# Model side
# ============================================================================
class Statistics:
    """Record facts and rotation boundaries of every reset epoch."""

    def __init__(self):
        self.epochs = []

    def reset(self):
        self.epoch = {"snapshots": [], "boundaries": [], "commands": [], "short": [],
                      "enables": []}
        self.epochs.append(self.epoch)
        self.live = cleared()
        self.head = False
        self.last_seq = None
        self.count = 0
        self.events = []

    # ------------------------------------------------------------------
    # Software
    # ------------------------------------------------------------------
    def enable(self, passed, params=None):
        self.epoch["commands"].append(CMD_ENABLE)
        if not passed:
            return
        self.epoch["boundaries"].append({"kind": "enable",
                                         "command": len(self.epoch["commands"]) - 1})
        self.epoch["enables"].append(dict(params or {},
                                          command=len(self.epoch["commands"]) - 1))
        self.live = cleared()

    def disable(self):
        self.epoch["commands"].append(CMD_DISABLE)
        if self.live["VIEWS"]:
            self.close({"kind": "partial", "command": len(self.epoch["commands"]) - 1,
                        "last_seq": self.last_seq}, tail=True)

    # ------------------------------------------------------------------
    # Preview stream and records
    # ------------------------------------------------------------------
    def packet(self, beats, enabled):
        """Every packet the DAS ends with TLAST. Short ones are runts when
        they started while enabled."""
        if beats < MIN_BEATS:
            self.epoch["short"].append(bool(enabled))

    def record(self, seq, flags, code, mafin, metric, heat_lim, heat_chk):
        if flags & FLG_ROT_START and self.live["VIEWS"]:
            self.close({"kind": "close", "seq": seq}, tail=False)
        live = self.live
        if not live["VIEWS"]:
            self.head = not flags & FLG_ROT_START
        live["VIEWS"] += 1
        for name, bit in FLAG_FIELDS:
            if flags & bit:
                live[name] += 1
        if code in BOUND_FIELDS:
            live[BOUND_FIELDS[code]] += 1
        live["MA_MIN"] = min(live["MA_MIN"], mafin)
        live["MA_MAX"] = max(live["MA_MAX"], mafin)
        live["MA_SUM"] += mafin
        if not flags & (FLG_CRC_BAD | FLG_FRAME_ERR):
            live["METRIC_MAX"] = max(live["METRIC_MAX"], metric)
            live["METRIC_SUM"] += metric
        live["HEAT_LIM"] = max(live["HEAT_LIM"], heat_lim)
        live["HEAT_CHK"] = max(live["HEAT_CHK"], heat_chk)
        self.last_seq = seq

    def close(self, boundary, tail):
        snap = {}
        for name in RECORD_FIELDS:
            value = self.live[name]
            snap[name] = min(value, M32 if name in SUMS or name.startswith("HEAT") else M16)
        snap["INFO"] = (1 if self.head else 0) | (2 if tail else 0)
        boundary["snapshot"] = len(self.epoch["snapshots"])
        self.epoch["snapshots"].append(snap)
        self.epoch["boundaries"].append(boundary)
        self.live = cleared()
        self.count = (self.count + 1) & M32
        self.events.append((self.count & 0x3FFFFFFF) | (snap["INFO"] << 30))

    def take_events(self):
        """Data of the close events raised since the last call."""
        events, self.events = self.events, []
        return events

    def export(self):
        return self.epochs


# ============================================================================
# Check side
# ============================================================================
class Failures:
    def __init__(self):
        self.items = []

    def __call__(self, text):
        self.items.append(text)
        if len(self.items) <= 40:
            print("FAIL stats " + text)


def read_trace(path):
    """Trace lines split by reset into epochs. The testbench starts in
    epoch 0, and the release of every reset of the script opens the next
    one."""
    epochs = [[]]
    for number, line in enumerate(open(path), start=1):
        words = line.split()
        if not words:
            continue
        kind = words[0]
        if kind == "X":
            epochs.append([])
            continue
        try:
            values = [int(w, 16) if kind in ("R",) and i in (1, 2) else int(w)
                      for i, w in enumerate(words[1:])]
        except ValueError:
            raise ValueError("%s:%d: unparsed line %r" % (path, number, line.strip()))
        epochs[-1].append((kind, values))
    return epochs


class Epoch:
    """Trace of one reset epoch matched with the model's epoch."""

    def __init__(self, index, model, lines, fail, ecg_facts=()):
        self.index = index
        self.model = model
        self.ecg_facts = list(ecg_facts)
        self.fail = fail
        self.frames = []
        self.acks = []
        self.safe = []
        self.short = []
        self.commands = []
        self.reads = []
        self.sets = []
        self.probes = []
        self.timed_writes = []
        self.writes = []
        self.irq = []
        for kind, v in lines:
            if kind == "F":
                offered, first, last, seq, flags, setpoint = v
                self.frames.append({"offered": offered, "first": first, "last": last,
                                    "seq": seq, "flags": flags, "setpoint": setpoint,
                                    "resend": bool(flags & FLG_RESEND)})
            elif kind == "A":
                self.acks.append({"at": v[0], "seq": v[1], "data": v[2]})
            elif kind == "S":
                self.safe.append(v[0])
            elif kind == "T":
                self.short.append((v[0], v[1]))
            elif kind == "W":
                self.timed_writes.append(v[0])
            elif kind == "C":
                self.writes.append(v[0])
                if v[2] == 0 and v[1] in (CMD_ENABLE, CMD_DISABLE):
                    self.commands.append((v[0], v[1]))
            elif kind == "R":
                self.reads.append({"at": v[0], "addr": v[1], "data": v[2], "err": v[3]})
            elif kind == "G":
                self.sets.append(("G", v[0], v[0]))
            elif kind == "Y":
                self.sets.append(("Y", v[0], v[1]))
            elif kind == "Q":
                self.probes.append({"at": v[0], "delta": v[1]})
            elif kind == "I":
                self.irq.append((v[0], v[1]))
            else:
                fail("epoch %d: trace line of unknown kind %s" % (index, kind))
        self.frames.sort(key=lambda f: f["offered"])

    # ------------------------------------------------------------------
    # Arrival of records at the link
    # ------------------------------------------------------------------
    def arrivals(self):
        """Interval [lo, hi] of the arrival cycle of every record that
        became a frame, by sequence number."""
        known = {}
        previous = None
        for f in self.frames:
            start = f["offered"] - 1
            if not f["resend"]:
                hi = start - 1
                if previous is None or previous["last"] < start:
                    lo = hi
                elif previous["resend"]:
                    lo = previous["offered"] - 1
                else:
                    lo = known[previous["seq"]][0] + 1
                known.setdefault(f["seq"], (lo, hi))
            previous = f
        self.arrival = known

    def arrival_of(self, seq):
        if seq in self.arrival:
            return self.arrival[seq]
        # a record dropped on a full queue: between its neighbours
        before = [v for s, v in self.arrival.items() if s < seq]
        after = [v for s, v in self.arrival.items() if s > seq]
        lo = max(v[0] for v in before) + 1 if before else 0
        hi = min(v[1] for v in after) - 1 if after else 1 << 62
        return (lo, hi)

    # ------------------------------------------------------------------
    # Boundaries
    # ------------------------------------------------------------------
    def boundaries(self):
        """Cut interval [x_lo, x_hi] of every boundary: facts of cycles up
        to x belong before it, from x + 1 on after it."""
        model_cmds = self.model["commands"]
        seen = [value for _, value in self.commands]
        if seen != model_cmds:
            self.fail("epoch %d: ENABLE/DISABLE commands %s in the trace, %s in the model" % (
                self.index, seen, model_cmds))
            return None
        cuts = []
        for b in self.model["boundaries"]:
            if b["kind"] == "close":
                cuts.append(self.arrival_of(b["seq"]))
            elif b["kind"] == "enable":
                end = self.commands[b["command"]][0] + VAL_LAT
                cuts.append((end, end))
            else:
                decided = self.commands[b["command"]][0]
                lo, hi = self.arrival_of(b["last_seq"])
                first = max(decided + 1, lo + PARTIAL_GAP)
                last = max(decided + 1, hi + PARTIAL_GAP)
                cuts.append((first - 1, last - 1))
        for i in range(1, len(cuts)):
            if cuts[i][1] < cuts[i - 1][0]:
                self.fail("epoch %d: boundary %d at %s before boundary %d at %s" % (
                    self.index, i, cuts[i], i - 1, cuts[i - 1]))
        return cuts

    # ------------------------------------------------------------------
    # Per-cycle facts
    # ------------------------------------------------------------------
    def facts(self):
        out = []
        for f in self.frames:
            out.append(("RESENDS" if f["resend"] else "FRAMES_NEW", f["first"], f["first"],
                        "seq %d" % f["seq"]))
        for at in self.safe:
            out.append(("SAFE_ENTRIES", at, at, "safe entry"))
        counted = self.model["short"]
        if len(counted) != len(self.short):
            self.fail("epoch %d: %d short packets in the trace, %d in the model" % (
                self.index, len(self.short), len(counted)))
        for (at, beats), runt in zip(self.short, counted):
            if runt:
                out.append(("RUNTS", at + 1, at + 1, "runt of %d beats" % beats))
        out.extend(self.ack_facts())
        for at, kind in self.ecg_facts:
            out.append((ECG_PULSE_FIELDS[kind], at, at, "ECG %s" % kind))
        return out

    def ack_facts(self):
        """Replays the ack table of the link on the traced frames and words."""
        enables = self.model["enables"]
        if not enables:
            return []
        events = []
        for f in self.frames:
            events.append((f["offered"] - 1, 2, "start", f))
        for a in self.acks:
            events.append((a["at"] + 1, 0, "ack", a))
        events.sort(key=lambda e: (e[0], e[1]))
        table = {}
        history = {}
        out = []
        bad_run = 0

        def params_at(cycle):
            current = enables[0]
            for p in enables:
                if self.commands[p["command"]][0] <= cycle:
                    current = p
            return current

        def expire(entry, cycle, deadline):
            if entry["state"] == "WAIT1" and cycle >= entry["last"] + deadline + 1:
                entry["state"] = "PEND"
            if entry["state"] == "WAIT2" and cycle >= entry["last"] + deadline + 1:
                entry["state"] = "GONE"

        loaded_first = {}
        for cycle, _, kind, item in events:
            p = params_at(cycle)
            deadline = p["deadline"]
            if kind == "ack":
                slot = item["seq"] % 16
                entry = table.get(slot)
                if entry is not None:
                    expire(entry, cycle - 1, deadline)
                if entry is None or entry["state"] == "FREE" or entry["seq"] != item["seq"]:
                    out.append(("ACKS_UNKNOWN", item["at"] + ACK_EVENT_LAT,
                                item["at"] + ACK_EVENT_LAT,
                                "unknown ack of seq %d" % item["seq"]))
                    continue
                state = entry["state"]
                if state == "GONE":
                    out.append(("ACKS_LATE", item["at"] + ACK_EVENT_LAT,
                                item["at"] + ACK_EVENT_LAT,
                                "late ack of seq %d" % item["seq"]))
                    continue
                if state == "ACKRS":
                    entry["state"] = "FREE"
                    continue
                entry["state"] = "ACKRS" if state == "WAIT2" else "FREE"
                if p["readback"] and p["count"]:
                    first = p["first_seq"]
                    ref_seq = (item["seq"] - p["latency"]) & M16
                    since = (item["seq"] - first) & M16
                    if since >= p["latency"] and ref_seq in history:
                        diff = abs(item["data"] - history[ref_seq])
                        if diff > p["tol"]:
                            out.append(("RB_MISMATCH", item["at"] + MISMATCH_FIRST,
                                        item["at"] + MISMATCH_LAST,
                                        "readback of seq %d off by %d" % (item["seq"], diff)))
                continue
            f = item
            slot = f["seq"] % 16
            entry = table.get(slot)
            if entry is not None:
                expire(entry, cycle, deadline)
            if f["resend"]:
                if entry is None or entry["seq"] != f["seq"] or entry["state"] != "PEND":
                    self.fail("epoch %d: resend of seq %d at %d without a pending entry" % (
                        self.index, f["seq"], f["offered"]))
                    continue
                entry["state"] = "WAIT2"
                entry["last"] = f["last"]
            else:
                table[slot] = {"seq": f["seq"], "state": "WAIT1", "last": f["last"]}
                history[f["seq"]] = f["setpoint"]
        return out

    # ------------------------------------------------------------------
    # Expected snapshots
    # ------------------------------------------------------------------
    def expect(self, exact, weak_fields=()):
        self.arrivals()
        cuts = self.boundaries()
        if cuts is None:
            return None
        self.cuts = cuts
        bounds = self.model["boundaries"]
        snaps = self.model["snapshots"]
        low = [{name: 0 for name in CYCLE_FIELDS} for _ in snaps]
        high = [{name: 0 for name in CYCLE_FIELDS} for _ in snaps]
        self.weak = []
        self.attributed = []
        self.sure_total = {name: 0 for name in CYCLE_FIELDS}
        self.sum_exact = {name: True for name in CYCLE_FIELDS}
        for field, fa, fb, text in self.facts():
            first = sum(1 for x_lo, x_hi in cuts if x_hi + 1 <= fa)
            last = sum(1 for x_lo, x_hi in cuts if x_lo + 1 <= fb)
            segments = range(first, last + 1)
            targets = [bounds[j]["snapshot"] for j in segments
                       if j < len(bounds) and bounds[j]["kind"] != "enable"]
            where = ("snapshot %d" % (targets[0] + 1) if len(segments) == 1 and targets
                     else "no snapshot" if not targets else
                     "snapshots %s" % ",".join(str(t + 1) for t in targets))
            self.attributed.append((field, fa, text, where, targets if len(segments) == 1 else None))
            if len(targets) == len(segments):
                self.sure_total[field] += 1
            elif targets:
                self.sum_exact[field] = False
            if len(segments) == 1:
                if targets:
                    low[targets[0]][field] += 1
                    high[targets[0]][field] += 1
                continue
            allowed = not exact or field in weak_fields
            self.weak.append((field, "%s at cycle %d to %d (%s) may fall in %s" % (
                field, fa, fb, text, where)))
            print(("weak " if allowed else "FAIL stats ") + "epoch %d: %s" % (
                self.index, self.weak[-1][1]))
            if not allowed:
                self.fail("epoch %d: %s not attributed exactly" % (self.index, text))
            for t in targets:
                high[t][field] += 1
        expected = []
        for k, snap in enumerate(snaps):
            e = {name: (value, value) for name, value in snap.items()}
            for name in CYCLE_FIELDS:
                e[name] = (min(low[k][name], M16), min(high[k][name], M16))
            e["ROTATIONS"] = (k + 1, k + 1)
            expected.append(e)
        self.expected = expected
        return expected

    # ------------------------------------------------------------------
    # Reads
    # ------------------------------------------------------------------
    def register_range(self, k, addr):
        """Candidate (lo, hi) of the low and high fields of a register in
        snapshot k (0 before the first close)."""
        name, low, high = REGISTER_AT[addr]
        if k == 0:
            return (0, 0), (0, 0) if high else None
        e = self.expected[k - 1]
        return e[low], (e[high] if high else None)

    def matches(self, k, addr, data):
        low, high = self.register_range(k, addr)
        name, low_name, high_name = REGISTER_AT[addr]
        if high is None:
            if name == "STAT_METRIC_MAX":
                return low[0] <= (data & M16) <= low[1] and data >> 16 == 0
            return low[0] <= data <= low[1]
        return low[0] <= (data & M16) <= low[1] and high[0] <= data >> 16 <= high[1]

    def close_cuts(self):
        return [c for c, b in zip(self.cuts, self.model["boundaries"]) if b["kind"] != "enable"]

    def check_reads(self):
        closes = self.close_cuts()
        checked = 0
        for r in self.reads:
            d, addr, data = r["at"], r["addr"], r["data"]
            if addr > STAT_LAST:
                if not r["err"] or data:
                    self.fail("epoch %d: read of unmapped 0x%04x at %d gave %08x err %d" % (
                        self.index, addr, d, data, r["err"]))
                continue
            if r["err"]:
                self.fail("epoch %d: read of 0x%04x at %d refused" % (self.index, addr, d))
                continue
            k_lo = sum(1 for x_lo, x_hi in closes if d >= x_hi + 2)
            k_hi = sum(1 for x_lo, x_hi in closes if d >= x_lo + 2)
            if not any(self.matches(k, addr, data) for k in range(k_lo, k_hi + 1)):
                want = []
                for k in range(k_lo, k_hi + 1):
                    lo, hi = self.register_range(k, addr)
                    want.append("rotation %d: %s%s" % (k, lo, "" if hi is None else " %s" % (hi,)))
                self.fail("epoch %d: %s at cycle %d read %08x, expected %s" % (
                    self.index, REGISTER_AT[addr][0], d, data, "; ".join(want)))
            checked += 1
        return checked

    def check_sums(self):
        """Sum over the snapshots of every per-cycle field whose facts were
        not all attributed exactly, from reads decided while one snapshot
        was certainly current."""
        closes = self.close_cuts()
        weak_fields = sorted({field for field, _ in self.weak})
        for field in weak_fields:
            addr, high = next((a, h == field) for a, _, l, h in REGISTERS if field in (l, h))
            seen = {}
            for r in self.reads:
                if r["addr"] != addr or r["err"]:
                    continue
                k_lo = sum(1 for x_lo, x_hi in closes if r["at"] >= x_hi + 2)
                k_hi = sum(1 for x_lo, x_hi in closes if r["at"] >= x_lo + 2)
                if k_lo == k_hi and k_lo > 0:
                    seen[k_lo] = r["data"] >> 16 if high else r["data"] & M16
            if sorted(seen) != list(range(1, len(self.expected) + 1)):
                self.fail("epoch %d: %s not read in every rotation, so its sum is not checked" % (
                    self.index, field))
                continue
            total = sum(seen.values())
            if self.sum_exact[field] and total != self.sure_total[field]:
                self.fail("epoch %d: %s sums to %d over the snapshots, expected %d" % (
                    self.index, field, total, self.sure_total[field]))
            else:
                print("epoch %d: %s sums to %d over the snapshots (%s)" % (
                    self.index, field, total, "exact" if self.sum_exact[field] else "bounds only"))

    def check_probes(self):
        for target in self.timed_writes:
            if target not in self.writes:
                self.fail("epoch %d: CMD write meant for cycle %d decided elsewhere" % (
                    self.index, target))
        closes = self.close_cuts()
        for p in self.probes:
            target = p["at"]
            close = target - p["delta"]
            exact = [c for c in closes if c[0] == c[1] and c[0] + 1 == close]
            decided = [r for r in self.reads if r["at"] == target]
            if not exact:
                self.fail("epoch %d: probe decided at %d, but no close was exactly at %d" % (
                    self.index, target, close))
            elif not decided:
                self.fail("epoch %d: no read decided at %d" % (self.index, target))
            else:
                print("probe at cycle %d, %d after the close, read %s %08x" % (
                    target, p["delta"], REGISTER_AT[decided[0]["addr"]][0], decided[0]["data"]))


def check(folder, config):
    """Compares the statistics read in a run with the model. Returns the
    failure texts."""
    fail = Failures()
    setup = config["stats"]
    path = os.path.join(folder, "stats_trace.txt")
    if not os.path.exists(path):
        fail("no stats_trace.txt")
        return fail.items
    try:
        traced = read_trace(path)
    except ValueError as err:
        fail(str(err))
        return fail.items
    model = setup["epochs"]
    if len(traced) != len(model):
        fail("%d reset epochs in the trace, %d in the model" % (len(traced), len(model)))
        return fail.items
    total_reads = 0
    probes = 0
    ecg_facts = setup.get("ecg_facts", {})
    for index, (lines, m) in enumerate(zip(traced, model)):
        ep = Epoch(index, m, lines, fail, ecg_facts.get(str(index), ()))
        if ep.expect(setup.get("exact", True), setup.get("weak_fields", ())) is None:
            continue
        total_reads += ep.check_reads()
        ep.check_sums()
        ep.check_probes()
        probes += len(ep.probes)
        snaps = len(m["snapshots"])
        if snaps:
            print("epoch %d: %d rotations closed, %d reads checked" % (index, snaps, len(ep.reads)))
        for k, e in enumerate(ep.expected):
            print("  rotation %d: %s" % (k + 1, " ".join(
                "%s=%s" % (n, v[0] if v[0] == v[1] else "%d..%d" % v)
                for n, v in e.items() if n not in ("ROTATIONS",))))
        if setup.get("all_sets") and snaps:
            got = sorted({n for kind, n, _ in ep.sets if kind == "G" and n > 0})
            if got != list(range(1, snaps + 1)):
                fail("epoch %d: consistent sets read for rotations %s, closed %d" % (
                    index, got, snaps))
        retries = sum(1 for kind, _, _ in ep.sets if kind == "Y")
        if retries:
            print("epoch %d: %d read sequences saw a close and were repeated" % (index, retries))
        for want in setup.get("expect", []):
            if want["epoch"] != index:
                continue
            if "field" in want:
                k = want["rotation"] - 1
                value = ep.expected[k][want["field"]] if k < len(ep.expected) else None
                if value != (want["value"], want["value"]):
                    fail("epoch %d: case expects %s = %d in rotation %d, model and trace give %s" % (
                        index, want["field"], want["value"], k + 1, value))
            if want.get("retry") and not retries:
                fail("epoch %d: no read sequence straddled a close" % index)
            if want.get("retry"):
                repeated = [(a, b) for a, b in zip(ep.sets, ep.sets[1:])
                            if a[0] == "Y" and b[0] == "G" and b[1] == a[2]]
                if not repeated:
                    fail("epoch %d: no straddled sequence was followed by a consistent one" % index)
        for field, fa, text, where, targets in ep.attributed:
            if field in ("RESENDS", "ACKS_LATE", "ACKS_UNKNOWN", "RB_MISMATCH", "SAFE_ENTRIES",
                         "RUNTS", "ECG_IGNORED", "ECG_SUSPENDS"):
                print("  %s at cycle %d (%s): %s" % (field, fa, text, where))
    if total_reads == 0:
        fail("no statistics register was read")
    if probes != setup.get("probes", 0):
        fail("%d probe reads at a close, the case asks for %d" % (probes, setup.get("probes", 0)))
    print("statistics: %d reads checked, %d failures" % (total_reads, len(fail.items)))
    return fail.items
