# ============================================================================
# event_cases.py : top-level cases of the event log under clear storms
# ============================================================================
"""Cases in which software clears the safe state while causes keep coming
and pops the event log as it goes. ``event_log.py`` checks the log after the
run. They are registered in the case table of ``cases.py`` and use its
``Top`` driver."""

import numpy as np

import regs as R
from phantom import axis_ratio_phantom
from safe_cases import (CAP_MAX, CAUSE_ACK, CAUSE_BACKWARD, CAUSE_NAMES, CAUSE_OVERFLOW,
                        CAUSE_READBACK, CAUSE_WATCHDOG, EPISODES, FRAME_BYTES, Placed, lead_in,
                        offsets_values, values_with)
from safe_timing import LEAVE_AFTER_LAST_SAMPLE
from scan import Scan
from tbfiles import Packet

BEATS = 21
ACK_DELAY = 10

# ============================================================================
# Storm
# ============================================================================
# The ack deadline lets a frame whose acks are lost stay outstanding until
# the frame 16 places later takes its table entry when views come 21 cycles
# apart (an overflow), but not when they come 45 cycles apart (an ack
# cause after the resend).
STORM_DEADLINE = 300
STORM_PERIOD = 40
LEAD_IN = 20
QUIET_IDLE = 9
SLOW_IDLE = 24
QUIET_MARGIN = 400
SPAN_MARGIN = 60
BACKWARD_STEPS = [0, 3000, 6000, 9000]
EVICTED = (8, 12, 16)
GIVEN_UP = (21, 22, 23)
MARK_FIRST = 20
BUNCH = 14
BUNCH_BAD = 4
RUNTS = 2
RUNT_BEATS = 4
UNKNOWN_DELAY = 5
BACKLOG = 16
MIXED = 24


def storm_values():
    return values_with(NVIEWS=600, MA_REF=4800, GAMMA=0x2000, P_REF=0x3000, FALLBACK=1600,
                       SLEW_UP=640, SLEW_DOWN=960, VIEW_PERIOD=STORM_PERIOD,
                       ACK_DEADLINE=STORM_DEADLINE, RB_TOL=32, RB_COUNT=1, LOOP_LATENCY=0)


class Stream:
    """Packets of the whole run with the cycle of each trailer from the
    first, the generator's commands by sequence and the frames that must be
    resent."""

    def __init__(self, t, scan):
        self.t = t
        self.scan = scan
        self.packets = []
        self.trailers = []
        self.view = 0
        self.seq = t.block.seq
        self.first_seq = self.seq
        self.resends = []
        self.leave_after = LEAVE_AFTER_LAST_SAMPLE[t.build_name]

    def put(self, packet):
        before = self.trailers[-1] if self.trailers else 0
        self.packets.append(packet)
        self.trailers.append(before + packet.idle + len(packet.sent_beats()))

    def add(self, idle=0, ctrl="N", arg=0, mark=-1):
        seq = self.seq
        self.seq = (self.seq + 1) & 0xFFFF
        self.put(Packet(self.scan.view(self.view), ctrl=ctrl, arg=arg, idle=idle, mark=mark))
        self.view += 1
        return seq

    def runt(self, beats):
        """A packet of ``beats`` beats, which ingest drops and logs."""
        self.put(Packet([0x5A5A0000 | i for i in range(beats)]))

    def quiet_until(self, cycle, idle):
        while self.trailers[-1] < cycle:
            self.add(idle)

    def last_byte(self, index):
        """Cycle of the last frame byte of packet ``index`` on a free link."""
        return self.trailers[index] - 1 + self.leave_after + 1 + FRAME_BYTES

    def drop(self, seq):
        self.t.case.cmd("gen_drop", seq, 2)
        self.resends.append(seq)


def phase_bunch(stream, mark):
    """Zero acks of fourteen frames taken two cycles apart, so readback trips
    follow each other as closely as the clears, with CRC failures and runts
    (ingest events) while the burst lasts. Returns the cycle past the last
    trip and the idle cycles of the views that follow."""
    base = ACK_DELAY + (BEATS - 2) * (BUNCH - 1)
    first = len(stream.packets)
    for i in range(BUNCH):
        seq = stream.add(mark=mark if i == 0 else -1)
        stream.t.case.cmd("gen_zero", seq)
        stream.t.case.cmd("gen_copy", seq, base - (BEATS - 2) * i)
    for _ in range(BUNCH_BAD):
        stream.add(ctrl="C")
        for _ in range(RUNTS):
            stream.runt(RUNT_BEATS)
    return stream.last_byte(first) + base + 2 * BUNCH + SPAN_MARGIN, QUIET_IDLE


def phase_mixed(stream, mark):
    """Runs of three backward views, two CRC failures, zero acks on every
    third frame, an unknown ack after every frame (link events), and the
    acks of six frames lost. Three of these are evicted from the ack table
    after their resend, and the last three are given up after theirs, while
    the views that follow come slowly. Returns the cycle past the last ack
    cause and the idle cycles of the views that follow."""
    for i in range(MIXED):
        step = BACKWARD_STEPS[i % 4]
        if step:
            seq = stream.add(ctrl="B", arg=step)
        else:
            seq = stream.add(ctrl="C" if i in (4, 16) else "N", mark=mark if i == 0 else -1)
        if i in EVICTED or i in GIVEN_UP:
            stream.drop(seq)
        elif i % 3 == 1:
            stream.t.case.cmd("gen_zero", seq)
        stream.t.case.cmd("gen_also", seq, UNKNOWN_DELAY, stream.first_seq)

    # each resend may wait for one frame, and the last for the two before it
    resend = stream.last_byte(len(stream.packets) - 1) + STORM_DEADLINE + 2 + 3 * FRAME_BYTES
    return resend + FRAME_BYTES + STORM_DEADLINE + 3 + SPAN_MARGIN, SLOW_IDLE


def case_storm(t):
    scan = Scan(nch=16, nrg=1, nviews=600, phantom=axis_ratio_phantom(1.6), seed=81)
    t.start(storm_values(), scan)
    t.case.cmd("gen_delay", ACK_DELAY)
    t.case.cmd("gen_lag", 1)

    # the views and the generator's commands, then the clears against them
    stream = Stream(t, scan)
    for _ in range(LEAD_IN):
        stream.add()
    phases = [phase_mixed]
    if t.build["READBACK_ON"]:
        phases.insert(0, phase_bunch)
    storms = []
    mark = MARK_FIRST
    for clears in (4, 1):
        for phase in phases:
            first = len(stream.packets)
            end, idle = phase(stream, mark)
            stream.quiet_until(end + QUIET_MARGIN, idle)
            storms.append((mark, end - stream.trailers[first], clears))
            mark += 1
    t.play(stream.packets, wait=False)

    # From the storms on, frames are compared by sequence and target only,
    # because a safe record whose frame starts after a quick clear is not
    # formed in safe state and the model does not place the clears.
    t.case.cmd("wait_frames", LEAD_IN, 20000)
    t.case.cmd("sb_rules")
    for mark, span, clears in storms:
        t.case.cmd("evt_storm", mark, span, clears, BACKLOG)
        t.case.cmd("evt_quiet")

    # the stream stops and the watchdog trips again after every clear
    t.case.cmd("wait_das")
    for _ in range(4):
        t.case.poll(R.REGS["STATUS"], R.ST_SAFE, R.ST_SAFE, 100)
        t.case.cmd("apb_write", "%04x" % R.REGS["CMD"], "%08x" % R.CMD_SAFE_CLEAR, 0, -1)
    t.case.poll(R.REGS["STATUS"], R.ST_SAFE, R.ST_SAFE, 100)
    t.case.cmd("wait_cycles", 10)
    t.case.cmd("evt_quiet")
    t.case.cmd("wait_frames", t.arrivals, 40000)
    t.config["resends"] = sorted(stream.resends)
    t.config["event_log"] = {"quiet_checks": len(storms) + 1, "least_clears": 30}
    t.finish(check_slew=True)


# ============================================================================
# Random causes, clears, commits and history clears
# ============================================================================
RANDOM_SEGMENTS = 2
RANDOM_VIEWS = 760
ROTATION = 600
COMMIT_FIRST = 40
COMMIT_LAST = 420
POP_GAP = 10
POPS = 4
POP_CYCLES = 7
DETECTION_OFFSETS = {CAUSE_WATCHDOG: range(0, 33)}
ANCHOR_FIRST = 40


class RandomPlaced(Placed):
    """Placed views whose next clear can be left out, so the causes of two
    episodes add up, or followed by a second clear 4 to 7 cycles later."""

    def __init__(self, t, scan, first_view, anchor):
        super().__init__(t, scan, first_view, anchor=anchor)
        self.skip = False
        self.again = None
        self.last_access = 0

    def clear(self, cycle):
        if self.skip:
            self.skip = False
            return
        super().clear(cycle)
        self.last_access = max(self.last_access, cycle)
        if self.again is not None:
            super().clear(cycle + self.again)
            self.last_access = cycle + self.again
            self.again = None


def random_commit(t, placed, rng, fallback):
    """A commit of a new up slew, and of a new fallback when ``fallback`` is
    set, after the views placed so far, attached by the model to the next
    rotation start."""
    placed.process()
    cycle = max(placed.last()["trailer"], placed.last_access) + 40
    changes = [("SLEW_UP", int(rng.integers(160, 1281)))]
    if fallback:
        changes.append(("FALLBACK", int(rng.integers(320, 4001))))
    for name, value in changes:
        placed.write_at(cycle, name, value)
        t.regs[name] = value
        t.block.write(name, value)
        cycle += 4
    placed.write_at(cycle, "CMD", R.CMD_COMMIT)
    placed.last_access = cycle
    assert t.block.arm_commit(0) == 0


def random_segment(t, scan, first_view, anchor, rng, causes, episodes, fallback):
    """Episodes of drawn causes, clear offsets and phases, each followed by
    four pops, with a commit in the first part of a rotation now and then.
    The stream stops at the end and the watchdog trips. Returns the next
    view and the frames resent."""
    placed = RandomPlaced(t, scan, first_view, anchor)
    lead_in(placed, 6)
    committed_rotation = None
    cause = int(rng.choice(causes))
    while placed.view - first_view < RANDOM_VIEWS:
        rotation, place = divmod(placed.view, ROTATION)
        if committed_rotation != rotation and COMMIT_FIRST <= place <= COMMIT_LAST \
                and rng.random() < 0.3:
            random_commit(t, placed, rng, fallback)
            committed_rotation = rotation
            lead_in(placed, 2)
        # A clear may also fall in the detection cycle, where the cause wins.
        offset = int(rng.choice(list(DETECTION_OFFSETS.get(cause, range(-1, 32)))))
        phase = int(rng.integers(0, 11))

        # An ACK episode needs the block out of safe state when its lost
        # frame is resent, so the clear before it is never left out.
        following = int(rng.choice(causes))
        placed.skip = rng.random() < 0.2 and following != CAUSE_ACK
        if not placed.skip and rng.random() < 0.25:
            placed.again = int(rng.integers(4, 8))
        first = len(placed.items)
        skipped = placed.skip
        entry = EPISODES[cause](placed, offset, phase)
        if cause == CAUSE_WATCHDOG and offset == 0 and not skipped:
            # safe state is high in the watchdog's detection cycle itself
            placed.rise(entry + 1)
        episodes.append([CAUSE_NAMES[cause] + (" uncleared" if skipped else ""), offset,
                         placed.items[first]["seq"], placed.last()["seq"]])
        last = max(placed.last_access, placed.last()["ing"])
        if skipped:
            last = max(last, placed.entries[-1])
        for pop in range(POPS):
            placed.pop_at(last + POP_GAP + POP_CYCLES * pop)
        placed.last_access = last + POP_GAP + POP_CYCLES * (POPS - 1)
        placed.process()
        cause = following
    lead_in(placed, 4)
    placed.rise(placed.watchdog_entry())
    sched = placed.finish()
    return placed.view, sorted(sched["resend_start"])


def run_random(t, seed, cap=False):
    """Two segments of random episodes with a history clear between them.
    With ``cap`` the case runs on the limiter fault copy, whose command
    climbs by the up slew past max after every clear, so check failures
    join the drawn causes. The fallback then stays as it is, because the
    scoreboard lowers a resend after a safe cycle with one fallback."""
    rng = np.random.default_rng(seed)
    scan = Scan(nch=16, nrg=1, nviews=ROTATION, phantom=axis_ratio_phantom(1.8), seed=seed)
    values = offsets_values()
    if cap:
        from cases import limiter_without_max
        t.block.limit = limiter_without_max
        values["KV0_LIMITS"] = (CAP_MAX << 16) | 320
    t.start(values, scan)
    t.case.cmd("sb_strict")
    t.case.cmd("gen_delay", ACK_DELAY)
    t.case.cmd("gen_lag", 1)
    causes = [CAUSE_WATCHDOG, CAUSE_BACKWARD, CAUSE_ACK, CAUSE_OVERFLOW]
    if t.build["READBACK_ON"]:
        causes.append(CAUSE_READBACK)
    episodes = []
    resends = []
    view = 0
    for segment in range(RANDOM_SEGMENTS):
        if segment:
            # a history clear needs the block disabled and drained
            t.disable()
            t.case.poll(R.REGS["STATUS"], R.ST_DRAINED, R.ST_DRAINED, 100)
            t.command(R.CMD_HIST_CLEAR)
            t.block.hist_clear()
            t.enable()
            t.safe_clear()
        view, resent = random_segment(t, scan, view, ANCHOR_FIRST + segment, rng, causes,
                                      episodes, not cap)
        resends += resent
        t.case.cmd("evt_quiet")
    if cap:
        assert len(t.block.events) > 20, "%d check failures" % len(t.block.events)
    t.config["resends"] = resends
    t.config["episodes"] = episodes
    t.config["event_log"] = {"quiet_checks": RANDOM_SEGMENTS, "least_clears": 40}
    t.finish()


EVENT_CASES = {
    "safe_storm": case_storm,
    "safe_random1": lambda t: run_random(t, 811),
    "safe_random2": lambda t: run_random(t, 822),
    "safe_random1_cap": lambda t: run_random(t, 813, cap=True),
    "safe_random2_cap": lambda t: run_random(t, 824, cap=True),
}
