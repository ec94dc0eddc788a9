# ============================================================================
# safe_cases.py : top-level cases of safe entries, clears and commits
# ============================================================================
"""Cases that place safe entries and clears in cycles against the records in
the limiter, checker and link, and compare every frame byte for byte with
the model. They are registered in the case table of ``cases.py`` and use its
``Top`` driver."""

import regs as R
from model import default_registers
from packets import FLG_COMMIT, FLG_ROT_START
from phantom import ANGLE_COUNTS, axis_ratio_phantom
from safe_timing import ENTRY_TO_LEAVE, LEAVE_AFTER_LAST_SAMPLE
from scan import Scan
from tbfiles import Packet

BEATS = 21
VIEW_PERIOD = 40
WATCHDOG = VIEW_PERIOD + VIEW_PERIOD // 2
DEADLINE = 360
ACK_DELAY = 10
ACK_SPACING = 50
FRAME_BYTES = 16
ANCHOR = 40
CLEAR_WRITE_TO_PULSE = 3
CAUSE_CAP, CAUSE_WATCHDOG, CAUSE_BACKWARD, CAUSE_READBACK, CAUSE_ACK, CAUSE_OVERFLOW = range(6)
CAUSE_NAMES = ["CAP", "WATCHDOG", "BACKWARD", "READBACK", "ACK", "OVERFLOW"]


def values_with(**over):
    v = default_registers()
    v.update(over)
    return v


# ============================================================================
# Link schedule
# ============================================================================
class QueueFull(Exception):
    pass


class Link:
    """Frame starts and last bytes on the command link, cycle by cycle, for
    records arriving in given cycles, ready held low over given spans and
    acks that the generator drops."""

    def __init__(self, deadline, holds, drops):
        self.deadline = deadline
        self.holds = holds
        self.drops = dict(drops)

    def ready(self, cycle):
        return not any(first < cycle < last for first, last in self.holds)

    def run(self, arrivals):
        """``arrivals`` maps sequence numbers to the cycle their record
        reaches the link. Returns the start and last byte of every new frame
        and every resend."""
        order = sorted(arrivals.items(), key=lambda item: item[1])
        cycle = order[0][1]
        end = order[-1][1] + 4 * self.deadline + 2000
        queue, pending, expiry = [], [], {}
        starts, lasts, resend_starts, resend_lasts = {}, {}, {}, {}
        on_link = None
        index = 0
        while cycle < end:
            free = on_link is None
            if on_link is not None and cycle > on_link["start"] and self.ready(cycle):
                on_link["left"] -= 1
                if on_link["left"] == 0:
                    seq, kind = on_link["seq"], on_link["kind"]
                    if kind == "new":
                        lasts[seq] = cycle
                    else:
                        resend_lasts[seq] = cycle
                    drops = self.drops.get(seq, 0)
                    if drops > 0:
                        self.drops[seq] = drops - 1
                        expiry[seq] = cycle + self.deadline + 1
                    on_link = None
                    free = True
            for seq, at in list(expiry.items()):
                if at == cycle:
                    del expiry[seq]
                    if seq not in resend_starts:
                        pending.append((cycle + 1, seq))
            if free:
                if queue:
                    seq = queue.pop(0)
                    starts[seq] = cycle
                    on_link = {"seq": seq, "kind": "new", "start": cycle, "left": FRAME_BYTES}
                else:
                    ready = [p for p in pending if p[0] <= cycle]
                    if ready:
                        pending.remove(ready[0])
                        seq = ready[0][1]
                        resend_starts[seq] = cycle
                        on_link = {"seq": seq, "kind": "resend", "start": cycle,
                                   "left": FRAME_BYTES}
            while index < len(order) and order[index][1] == cycle:
                queue.append(order[index][0])
                if len(queue) > 4:
                    raise QueueFull("record %d does not fit the queue" % order[index][0])
                index += 1
            if index == len(order) and on_link is None and not queue and not pending \
                    and not expiry:
                break
            cycle += 1
        return {"start": starts, "last": lasts, "resend_start": resend_starts,
                "resend_last": resend_lasts}


# ============================================================================
# Views placed in cycles
# ============================================================================
class Placed:
    """Packets of one DAS load, placed in cycles counted from the trailer of
    the first, which carries the anchor mark. Safe entries, clears and ready
    holds are placed in the same count."""

    def __init__(self, t, scan, first_view, deadline=DEADLINE, anchor=ANCHOR):
        self.t = t
        self.deadline = deadline
        self.anchor = anchor
        self.scan = scan
        self.view = first_view
        self.items = []
        self.leave_after = LEAVE_AFTER_LAST_SAMPLE[t.build_name]
        self.writes = []
        self.pops = []
        self.holds = []
        self.drops = {}
        self.done = 0
        self.first_seq = t.block.seq
        self.entries = []
        self.clears = []
        t.block.start_timing()

    # views
    def add(self, idle=0, ctrl="N", arg=0):
        packet = Packet(self.scan.view(self.view), ctrl=ctrl, arg=arg, idle=idle)
        self.view += 1
        if self.items:
            trailer = self.items[-1]["trailer"] + idle + BEATS
        else:
            trailer = 0
            packet.mark = self.anchor
        item = {"packet": packet, "trailer": trailer, "ing": trailer + 1,
                "leave": trailer - 1 + self.leave_after,
                "seq": (self.first_seq + len(self.items)) & 0xFFFF}
        self.items.append(item)
        return item

    def last(self):
        return self.items[-1]

    # safe state
    def rise(self, cycle):
        """Entry of a cause that the model does not see, high from ``cycle``."""
        self.t.block.timeline.rise(cycle)
        self.entries.append(cycle)

    def clear(self, cycle):
        """Software clear whose pulse falls in ``cycle``."""
        self.t.block.timeline.clear(cycle)
        self.clears.append(cycle)
        self.write_at(cycle - CLEAR_WRITE_TO_PULSE, "CMD", R.CMD_SAFE_CLEAR)

    def write_at(self, cycle, name, value):
        """Register write whose access starts in ``cycle``."""
        self.writes.append((cycle, R.REGS[name], value))

    def pop_at(self, cycle):
        """EVT_HEAD read starting in ``cycle``, and EVT_DATA after it when the
        head is valid. The testbench logs both for the event-log check."""
        self.pops.append(cycle)

    def watchdog_entry(self):
        """Cycle of the next timeout when no view comes after the last one
        placed. A clear restarts the watchdog too."""
        return max([self.last()["ing"]] + self.clears) + WATCHDOG

    def hold(self, first, last):
        """Command ready low in the cycles after ``first`` and before
        ``last``."""
        self.holds.append((first, last))

    def hold_fitting(self, earliest, latest, last):
        """The earliest ready hold from ``earliest`` to ``latest`` that ends
        in ``last`` and never lets the queue overflow, tried on the link
        schedule of the records around it. The caller places the views that
        follow first, because they count too."""
        nearby = {i["seq"]: i["leave"] for i in self.items
                  if earliest - DRAIN * 3 < i["leave"] < last + DRAIN * 3}
        for first in range(earliest, latest + 1):
            try:
                Link(self.deadline, self.holds + [(first, last)], {}).run(nearby)
            except QueueFull:
                continue
            self.hold(first, last)
            return
        raise ValueError("no ready hold before %d fits the queue" % latest)

    # model
    def process(self):
        """Runs the model over every packet placed so far. Every entry and
        clear up to the last record must already be placed."""
        block = self.t.block
        while self.done < len(self.items):
            item = self.items[self.done]
            frame = block.packet(item["packet"].sent_beats(),
                                 at={"ing": item["ing"], "leave": item["leave"]})
            assert frame is not None
            assert frame.seq == item["seq"], "sequence %d, placed as %d" % (frame.seq, item["seq"])
            item["packet"].seq = frame.seq
            item["frame"] = frame
            item["fallback"] = block.active.fallback
            self.done += 1

    def schedule(self):
        link = Link(self.deadline, self.holds, self.drops)
        return link.run({i["seq"]: i["leave"] for i in self.items})

    def finish(self):
        """Script, expected frames and the link's reductions."""
        self.process()
        block = self.t.block
        sched = self.schedule()
        expected = []
        for item in self.items:
            frame = item["frame"]
            start = sched["start"][frame.seq]
            if start != frame.leave + 1 and any(
                    abs(start - edge) <= 2 for hold in self.holds for edge in hold):
                # a start that depends on a ready edge must not meet a safe change
                for cycle in range(start - 2, start + 3):
                    assert block.timeline.high(cycle) == block.timeline.high(start), \
                        "seq %d starts near a safe change" % frame.seq
            frame.setpoint, frame.flags = block.link_reduce(frame, start)
            expected.append((frame.data(), "X"))
            self.t.frames.append({"seq": frame.seq, "view": frame.view, "metric": frame.metric,
                                  "ppred": frame.ppred, "setpoint": frame.setpoint,
                                  "flags": frame.flags, "target": frame.target,
                                  "mareq": frame.mareq, "heat": block.hist.h,
                                  "fallback": item["fallback"]})
        self.t.arrivals += len(expected)
        self.t.segment += 1
        fallback = block.active.fallback
        self.t.case.expect("expected%d.txt" % self.t.segment, expected, fallback, self.deadline)
        self.t.case.views("views%d.txt" % self.t.segment, [i["packet"] for i in self.items])

        # ready holds, then the accesses in cycle order, a write taking 4
        # cycles and a pop 7
        for first, last in self.holds:
            self.t.case.cmd("gen_hold_at", self.anchor, first, last - first)
        accesses = sorted([(cycle, 4, address, value) for cycle, address, value in self.writes] +
                          [(cycle, 7, None, None) for cycle in self.pops])
        free = None
        for cycle, length, address, value in accesses:
            assert free is None or cycle >= free, "access at %d before %d" % (cycle, free)
            free = cycle + length
            if address is None:
                self.t.case.cmd("evt_pop_at", self.anchor, cycle)
            else:
                self.t.case.cmd("apb_write_at", self.anchor, cycle, "%04x" % address,
                                "%08x" % value)
        self.t.case.cmd("wait_das")
        self.t.case.cmd("wait_frames", self.t.arrivals, 400000)

        # every entry and every clear in its cycle
        timeline = block.timeline
        for cycle in sorted(set(self.entries + timeline.model_rises())):
            if not timeline.high(cycle - 1):
                self.t.case.cmd("check_safe_at", self.anchor, cycle, 1)
        for cycle in self.clears:
            if timeline.high(cycle) and not timeline.high(cycle + 1):
                self.t.case.cmd("check_safe_at", self.anchor, cycle + 1, 0)
        block.safe = block.timeline.high(1 << 40)
        block.timeline = None
        return sched


# ============================================================================
# Episodes of each cause
# ============================================================================
def lead_in(placed, count, idle=0):
    for _ in range(count):
        placed.add(idle)


def in_loop_stage(placed, entry):
    """True when a record placed so far is in stage s5 in ``entry``."""
    return any(i["leave"] - 9 == entry for i in placed.items)


def episode_backward(placed, offset, phase):
    lead_in(placed, 4)
    if offset <= HIT_OFFSETS:
        # the entry falls in stage s5 of the fourth record back
        phase = placed.leave_after - 75
    view = placed.add(phase, ctrl="B", arg=3000)
    entry = view["ing"] + 1
    placed.rise(entry)
    placed.clear(entry + offset)
    lead_in(placed, 6)
    assert offset > HIT_OFFSETS or in_loop_stage(placed, entry)
    return entry


def episode_watchdog(placed, offset, phase):
    lead_in(placed, 4)
    last = placed.add(phase)
    entry = placed.watchdog_entry()
    placed.rise(entry)
    placed.clear(entry + offset)
    # The timeout ends a packet in progress as a runt, so the next view
    # starts after it and restarts the watchdog before it can trip again.
    placed.add(entry + 1 - last["trailer"])
    lead_in(placed, 5)
    return entry


def episode_overflow(placed, offset, phase):
    """The ack of one frame is held back until the frame 16 places later
    takes its ack table entry, which evicts it."""
    lead_in(placed, 1)
    first = placed.add(phase)
    for _ in range(FRAME_BYTES - 1):
        placed.add(0)
    evicting = placed.add(0)
    start = evicting["leave"] + 1
    delay = start - (first["leave"] + 1 + FRAME_BYTES) + 12
    assert delay < DEADLINE
    placed.t.case.cmd("gen_copy", first["seq"], delay)
    entry = start + 2
    placed.rise(entry)
    placed.clear(entry + offset)
    lead_in(placed, 6)
    return entry


def episode_ack(placed, offset, phase):
    """Both copies of one frame lose their ack. Records come 50 cycles apart
    until the resend's deadline, so that no frame 16 places later takes the
    entry first, and none reaches the link while the resend starts or is on
    it."""
    lead_in(placed, 2)
    lost = placed.add(phase)
    placed.drops[lost["seq"]] = 2
    placed.t.case.cmd("gen_drop", lost["seq"], 2)
    resend = lost["leave"] + 1 + FRAME_BYTES + DEADLINE + 2
    entry = resend + FRAME_BYTES + DEADLINE + 3
    placed.rise(entry)
    while placed.last()["leave"] + ACK_SPACING <= entry - 33:
        leave = placed.last()["leave"] + ACK_SPACING
        if resend - FRAME_BYTES <= leave < resend + FRAME_BYTES:
            leave = resend + FRAME_BYTES
        placed.add(leave - placed.last()["leave"] - BEATS)

    # two records, the second in stage s5 in the entry cycle or later
    target = entry + 9 + (0 if offset <= HIT_OFFSETS else phase)
    gap = target - placed.last()["leave"] - 2 * BEATS
    placed.add(gap // 2)
    placed.add(gap - gap // 2)
    placed.clear(entry + offset)
    lead_in(placed, 5)
    assert offset > HIT_OFFSETS or in_loop_stage(placed, entry)
    evicting = placed.items[placed.items.index(lost) + FRAME_BYTES]
    assert evicting["leave"] + 1 >= entry, "seq %d takes the entry of the lost frame" % (
        evicting["seq"])
    return entry


def episode_readback(placed, offset, phase):
    """Two acks in a row read zero, with RB_COUNT at 2."""
    lead_in(placed, 3)
    first = placed.add(phase)
    second = placed.add(0)
    placed.t.case.cmd("gen_zero", first["seq"])
    placed.t.case.cmd("gen_zero", second["seq"])
    taken = second["leave"] + 1 + FRAME_BYTES + ACK_DELAY
    entry = taken + 5
    placed.rise(entry)
    # the next record is in stage s5 in the entry cycle
    placed.add(entry + 9 - second["leave"] - BEATS if offset <= HIT_OFFSETS else 0)
    placed.clear(entry + offset)
    lead_in(placed, 5)
    assert offset > HIT_OFFSETS or in_loop_stage(placed, entry)
    return entry


EPISODES = {
    CAUSE_BACKWARD: episode_backward,
    CAUSE_WATCHDOG: episode_watchdog,
    CAUSE_OVERFLOW: episode_overflow,
    CAUSE_ACK: episode_ack,
    CAUSE_READBACK: episode_readback,
}

# Ready falls this many cycles before the entry, so that records which left
# the checker before it wait in the queue across the entry and the clear. An
# overflow needs the evicting frame to start and a readback trip needs the
# frame before to finish, so ready falls after those cycles.
HOLD_LEAD = {CAUSE_WATCHDOG: 30, CAUSE_BACKWARD: 30, CAUSE_ACK: 30, CAUSE_CAP: 45,
             CAUSE_READBACK: 13, CAUSE_OVERFLOW: 2}
HOLD_TAIL = 8

# Clears up to this offset come before a record whose stage s5 is the entry
# cycle leaves, so those episodes place such a record where the cause allows.
HIT_OFFSETS = 8

# cycles after a hold in which the queue can still hold its backlog
DRAIN = 40

# A clear in the watchdog's detection cycle leaves the block in safe state,
# so its clears start one cycle after the entry.
OFFSETS = {CAUSE_WATCHDOG: range(1, 33)}


def offsets_values():
    return values_with(NVIEWS=600, MA_REF=4800, GAMMA=0x2000, P_REF=0x3000, FALLBACK=1600,
                       SLEW_UP=640, SLEW_DOWN=960, VIEW_PERIOD=VIEW_PERIOD,
                       ACK_DEADLINE=DEADLINE, RB_TOL=32, RB_COUNT=2, LOOP_LATENCY=0)


def begin_offsets(t, scan):
    t.start(offsets_values(), scan)
    t.case.cmd("sb_strict")
    t.case.cmd("gen_delay", ACK_DELAY)
    t.case.cmd("gen_lag", 1)


def run_offsets(t, causes, ready_low):
    scan = Scan(nch=16, nrg=1, nviews=600, phantom=axis_ratio_phantom(1.8), seed=71)
    begin_offsets(t, scan)
    placed = Placed(t, scan, 0)
    lead_in(placed, 6)
    episodes = []
    for cause in causes:
        for offset in OFFSETS.get(cause, range(0, 32)):
            phase = (offset * 5) % 11
            first = len(placed.items)
            entry = EPISODES[cause](placed, offset, phase)
            episodes.append([CAUSE_NAMES[cause], offset, placed.items[first]["seq"],
                             placed.last()["seq"]])
            if ready_low:
                placed.hold_fitting(entry - HOLD_LEAD[cause], entry - 2, entry + offset + HOLD_TAIL)
                # slower views, so the link works off its backlog
                lead_in(placed, 4, idle=15)
            placed.process()
    lead_in(placed, 4)
    # the stream stops, and the watchdog trips on the last records in flight
    placed.rise(placed.watchdog_entry())
    sched = placed.finish()
    t.config["resends"] = sorted(sched["resend_start"])
    t.config["episodes"] = episodes
    t.finish()


def case_safe_offsets(t):
    causes = [CAUSE_WATCHDOG, CAUSE_BACKWARD, CAUSE_ACK, CAUSE_OVERFLOW]
    if t.build["READBACK_ON"]:
        causes.append(CAUSE_READBACK)
    run_offsets(t, causes, ready_low=False)


def case_safe_offsets_ready_low(t):
    causes = [CAUSE_WATCHDOG, CAUSE_BACKWARD, CAUSE_ACK, CAUSE_OVERFLOW]
    if t.build["READBACK_ON"]:
        causes.append(CAUSE_READBACK)
    run_offsets(t, causes, ready_low=True)


# ============================================================================
# Check failures, with the limiter fault of top_cap_fault
# ============================================================================
CAP_MAX = 4000


def run_offsets_cap(t, ready_low):
    """The limiter copy leaves out the max of the active kV, so the command
    climbs from the safe setpoint by the up slew and the fourth command after
    every clear fails MAX in the checker. Each failure is answered by a clear
    at the next offset."""
    from cases import limiter_without_max
    scan = Scan(nch=16, nrg=1, nviews=600, phantom=axis_ratio_phantom(1.8), seed=72)
    t.block.limit = limiter_without_max
    values = offsets_values()
    values["KV0_LIMITS"] = (CAP_MAX << 16) | 320
    t.start(values, scan)
    t.case.cmd("sb_strict")
    t.case.cmd("gen_delay", ACK_DELAY)
    t.case.cmd("gen_lag", 1)
    placed = Placed(t, scan, 0)
    episodes = []
    offsets = list(range(0, 32))
    first = 0
    holds = []
    while offsets or holds:
        placed.add((len(placed.items) * 3) % 7 + (12 if ready_low else 0))
        placed.process()

        # a hold is placed once every record that can arrive during it is
        while holds and placed.last()["leave"] > holds[0][2] + DRAIN:
            placed.hold_fitting(*holds.pop(0))
        events = t.block.events
        if offsets and events and events[-1][0] == "cap" and events[-1][1] == placed.last()["seq"]:
            failing = placed.last()
            offset = offsets.pop(0)
            entry = failing["leave"]
            placed.entries.append(entry)
            placed.clear(entry + offset)
            if ready_low:
                holds.append((entry - HOLD_LEAD[CAUSE_CAP], entry - 2, entry + offset + HOLD_TAIL))
            episodes.append(["CAP", offset, placed.items[first]["seq"], failing["seq"] + 2])
            first = len(placed.items)
    lead_in(placed, 4)
    placed.rise(placed.watchdog_entry())
    placed.process()
    assert all(e[0] == "cap" for e in t.block.events)
    placed.finish()
    t.config["resends"] = []
    t.config["episodes"] = episodes
    t.finish()


def case_safe_offsets_cap(t):
    run_offsets_cap(t, ready_low=False)


def case_safe_offsets_cap_ready_low(t):
    run_offsets_cap(t, ready_low=True)


# ============================================================================
# DR-17: a commit raising the fallback next to a safe entry
# ============================================================================
DR17_MAX = 4000
DR17_ROTATION_VIEW = 24


def run_dr17(t, ready_low):
    """Record P leaves the checker at 4,000 in cycle p and waits behind a
    resend (ready high) or behind a stalled frame (ready low). Record C, the
    first view of a rotation, carries a commit raising the fallback from
    1,600 to 3,000 and reads its slew reference in p + 12. A backward angle
    puts the block in safe state in p + 13, and the clear comes in p + 17,
    before C leaves. One rotation later a commit lowers the fallback again
    next to a safe entry."""
    nviews = 600
    start = ANGLE_COUNTS - (DR17_ROTATION_VIEW * ANGLE_COUNTS) // nviews + 1
    scan = Scan(nch=16, nrg=1, nviews=nviews, phantom=axis_ratio_phantom(1.4), seed=73,
                angle_start=start)
    deadline = DEADLINE if ready_low else 19
    values = values_with(NVIEWS=nviews, KV0_LIMITS=(DR17_MAX << 16) | 320, MA_REF=4800, GAMMA=0,
                         FALLBACK=1600, SLEW_UP=640, SLEW_DOWN=960, VIEW_PERIOD=20000,
                         ACK_DEADLINE=deadline)
    t.start(values, scan)
    t.case.cmd("sb_strict")
    t.case.cmd("gen_delay", ACK_DELAY)

    # commit armed before the views start, attached to the rotation start
    t.write("FALLBACK", 3000)
    t.command(R.CMD_COMMIT)
    t.case.poll(R.REGS["STATUS"], R.ST_ARMED, R.ST_ARMED | R.ST_VBUSY, 200)
    assert t.block.arm_commit(0) == 0

    placed = Placed(t, scan, 0, deadline)
    lead_in(placed, DR17_ROTATION_VIEW - 2)
    before = placed.add(0)
    record_p = placed.add(40 - BEATS)
    record_c = placed.add(0)
    p = record_p["leave"]
    placed.add(0)
    backward = placed.add(p + 11 - placed.last()["trailer"] - BEATS, ctrl="B", arg=3000)
    assert backward["ing"] == p + 12
    placed.rise(p + 13)
    placed.clear(p + 17)
    if ready_low:
        placed.hold(p - 30, p + 40)
    else:
        # the first copy of the frame before P loses its ack, and its resend
        # starts two cycles before P reaches the link
        placed.drops[before["seq"]] = 1
        t.case.cmd("gen_drop", before["seq"], 1)
        assert before["leave"] + 1 + FRAME_BYTES + deadline + 2 == p - 2
    lead_in(placed, 12)

    # A second commit lowers the fallback back to 1,600 at the next rotation
    # start C2. P2 leaves at 4,000 and its frame starts in the first safe
    # cycle, one cycle after C2 entered the checker, so the link must lower
    # it with the new fallback although C2 has not reached the link yet.
    placed.process()
    armed_at = placed.last()["leave"] + 40
    placed.write_at(armed_at, "FALLBACK", 1600)
    placed.write_at(armed_at + 4, "CMD", R.CMD_COMMIT)
    t.block.write("FALLBACK", 1600)
    assert t.block.arm_commit(0) == 0
    lead_in(placed, DR17_ROTATION_VIEW + nviews - 2 - placed.view)
    before2 = placed.add(0)
    record_p2 = placed.add(38 - BEATS)
    record_c2 = placed.add(0)
    p2 = record_p2["leave"]
    assert armed_at + 4 + 200 < p2
    placed.add(0)
    backward2 = placed.add(p2 + 14 - placed.last()["trailer"] - BEATS, ctrl="B", arg=3000)
    assert backward2["ing"] + 1 == record_c2["leave"] - ENTRY_TO_LEAVE + 1
    placed.rise(p2 + 16)
    placed.clear(p2 + 40)
    if ready_low:
        placed.hold(p2 - 30, p2 + 60)
    else:
        placed.drops[before2["seq"]] = 1
        t.case.cmd("gen_drop", before2["seq"], 1)
        assert before2["leave"] + 1 + FRAME_BYTES + deadline + 2 == p2
    lead_in(placed, 12)
    sched = placed.finish()

    frames = {f["seq"]: f for f in t.frames}
    fp, fc = frames[record_p["seq"]], frames[record_c["seq"]]
    assert fc["flags"] & FLG_COMMIT and fc["flags"] & FLG_ROT_START
    assert fp["setpoint"] == 1600 and fc["setpoint"] == 2240, (fp["setpoint"], fc["setpoint"])
    assert sched["start"][record_p["seq"]] >= p + 13
    fp2, fc2 = frames[record_p2["seq"]], frames[record_c2["seq"]]
    assert fc2["flags"] & FLG_COMMIT and fc2["flags"] & FLG_ROT_START
    assert fp2["setpoint"] == 1600 and fc2["setpoint"] == 1600, (fp2["setpoint"], fc2["setpoint"])
    assert ready_low or sched["start"][record_p2["seq"]] == p2 + 16
    t.read("COMMIT_COUNT", 2)
    t.config["resends"] = sorted(sched["resend_start"])
    t.config["episodes"] = [["DR-17", 4, 0, placed.last()["seq"]]]
    t.finish(check_slew=True)


def case_safe_dr17(t):
    run_dr17(t, ready_low=False)


def case_safe_dr17_ready_low(t):
    run_dr17(t, ready_low=True)


# ============================================================================
# DR-18: a clear and a new cause right after a check failure
# ============================================================================
def dr18_places(failing):
    """Ack deadline and the cycles in which records 1 to ``failing`` leave
    the checker, counted from record 0, such that the resend of record 0
    starts on an idle link and its deadline expires in the cycle record
    ``failing`` leaves the checker. The ACK cause is then detected in that
    cycle, the one after the failure."""
    for deadline in range(40, 400):
        resend = FRAME_BYTES + 1 + deadline + 2
        leaves = [0]
        for _ in range(failing - 1):
            leave = leaves[-1] + BEATS
            if resend - FRAME_BYTES <= leave < resend + FRAME_BYTES:
                leave = resend + FRAME_BYTES
            leaves.append(leave)
        cause = resend + FRAME_BYTES + deadline + 2
        if BEATS <= cause - leaves[-1] < WATCHDOG - 1 and cause > resend + FRAME_BYTES:
            return deadline, leaves + [cause]
    raise ValueError("no deadline places the ACK cause")


def case_safe_dr18(t):
    """The command of record f fails MAX in the checker (limiter fault copy),
    which decides the failure in stage c5 and raises CHK_FAIL and the safe
    entry of CAP. In the next cycle, the one in which f leaves, the resend of
    record 0 expires, so the link detects the ACK cause, and a clear comes
    in the same cycle. The cause of that cycle wins, so the log must read
    CHK_FAIL, SAFE_ENTRY(CAP), SAFE_CLEAR(CAP), SAFE_ENTRY(ACK) and safe
    state stays high with the ACK cause alone."""
    from cases import limiter_without_max
    scan = Scan(nch=16, nrg=1, nviews=600, phantom=axis_ratio_phantom(1.4), seed=74)
    t.block.limit = limiter_without_max
    values = values_with(NVIEWS=600, KV0_LIMITS=(CAP_MAX << 16) | 320, MA_REF=4800, GAMMA=0,
                         FALLBACK=1600, SLEW_UP=640, SLEW_DOWN=960, VIEW_PERIOD=20000)

    # the record that fails, found on a copy of the model
    probe = Top_probe(t, values, scan)
    failing = probe
    deadline, leaves = dr18_places(failing)
    values["ACK_DEADLINE"] = deadline
    t.start(values, scan)
    start_events = list(t.block.fifo)
    t.case.cmd("sb_strict")
    t.case.cmd("gen_delay", ACK_DELAY)
    t.case.cmd("gen_drop", t.block.seq, 2)

    placed = Placed(t, scan, 0, deadline)
    placed.drops[placed.first_seq] = 2
    placed.add(0)
    for previous, leave in zip(leaves, leaves[1:]):
        placed.add(leave - previous - BEATS)
    record = placed.last()
    placed.process()
    assert [e[0] for e in t.block.events] == ["cap"] and t.block.events[0][1] == record["seq"]
    _, seq, failed, command = t.block.events[0]
    cycle = record["leave"]
    placed.rise(cycle + 1)
    placed.clear(cycle)
    sched = placed.finish()
    assert sched["resend_start"][placed.first_seq] + FRAME_BYTES + deadline + 2 == cycle, (
        sched["resend_start"], deadline, leaves, [i["leave"] for i in placed.items])

    # safe state stays high with the ACK cause alone
    t.case.cmd("check_safe", 1)
    t.read("STATUS", R.ST_SAFE | (1 << (8 + CAUSE_ACK)), R.ST_SAFE | 0xFF00)
    events = start_events + [
        (R.EVT_RESEND, placed.first_seq, placed.first_seq),
        (R.EVT_CHK_FAIL, seq, (failed << 16) | command),
        (R.EVT_SAFE_ENTRY, seq, 1 << CAUSE_CAP),
        (R.EVT_SAFE_CLEAR, seq, 1 << CAUSE_CAP),
        (R.EVT_SAFE_ENTRY, seq, 1 << CAUSE_ACK)]
    t.read("EVT_STATUS", len(events), 0x3F)
    for code, event_seq, data in events:
        t.read("EVT_HEAD", (1 << 31) | (event_seq << 8) | code)
        t.read("EVT_DATA", data)
    t.read("EVT_HEAD", 0)
    t.config["resends"] = [placed.first_seq]
    t.config["episodes"] = [["DR-18", 0, 0, record["seq"]]]
    t.finish()


def Top_probe(t, values, scan):
    """Index of the first record whose command fails, on a copy of the
    block started with ``values``."""
    import copy
    block = copy.deepcopy(t.block)
    for name, value in values.items():
        block.write(name, value)
    assert block.enable() == 0
    block.safe_clear()
    for index in range(40):
        block.packet(scan.view(index))
        if block.events:
            return index
    raise ValueError("no command fails")


SAFE_CASES = {
    "safe_dr18": case_safe_dr18,
    "safe_dr17": case_safe_dr17,
    "safe_dr17_ready_low": case_safe_dr17_ready_low,
    "safe_offsets_cap": case_safe_offsets_cap,
    "safe_offsets_ready_low_cap": case_safe_offsets_cap_ready_low,
    "safe_offsets": case_safe_offsets,
    "safe_offsets_ready_low": case_safe_offsets_ready_low,
}
