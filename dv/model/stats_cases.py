# ============================================================================
# stats_cases.py : top-level cases of the per-rotation statistics
# ============================================================================
"""Cases that read the statistics snapshot of every rotation and compare it
field by field with the model (``stats.py``). They are registered in the
case table of ``cases.py`` and use its ``Top`` driver."""

import regs as R
from model import default_registers
from packets import FLG_COMMIT, FLG_ROT_START
from phantom import Ellipse, axis_ratio_phantom
from scan import Scan
from tbfiles import Packet

INT_ROT_CLOSE = 1 << 6
INT_ALL = 0x7E
EVT_ROT_CLOSE = 0x10
POLL_GAP = 64
ROTATIONS_ADDR = 0x0400
STAT_VIEWS_ADDR = 0x0408
STAT_MA_RANGE_ADDR = 0x0430
UNMAPPED_ADDR = 0x0450


def values_with(**over):
    v = default_registers()
    v.update(over)
    return v


def packets(words, **kw):
    return [Packet(w, **kw) for w in words]


def begin(t, values, scan, poll=True, weak_fields=()):
    """Reset, tables, registers, every interrupt cause, enable, clear, and
    the snapshot reader."""
    t.config["stats"] = {"exact": True, "weak_fields": list(weak_fields), "all_sets": poll,
                         "expect": []}
    t.start(values, scan)
    t.write("INT_ENABLE", INT_ALL)
    if poll:
        t.case.cmd("stat_poll", POLL_GAP)


def end(t):
    t.case.cmd("stat_poll", 0)
    t.case.cmd("wait_cycles", 200)
    t.case.cmd("stat_final")
    t.finish()


def expect(t, rotation, field, value, epoch=1):
    t.config["stats"]["expect"].append({"epoch": epoch, "rotation": rotation, "field": field,
                                        "value": value})


def rot_start_seqs(t):
    return [f["seq"] for f in t.frames if f["flags"] & FLG_ROT_START]


def arm_commit(t, changes):
    for name, value in changes.items():
        t.write(name, value)
    t.command(R.CMD_COMMIT)
    t.case.poll(R.REGS["STATUS"], R.ST_ARMED, R.ST_ARMED | R.ST_VBUSY, 400)
    reasons = t.block.arm_commit(t.block.seq)
    assert reasons == 0, "commit refused by the model: 0x%x" % reasons


# ============================================================================
# Scans
# ============================================================================
def case_stats_axial(t):
    """Axial scan of about three rotations with angle jitter and bubbles, a
    commit, and a disable. The interrupt cause and the close events are
    read back, the commit's event ahead of the close at the same edge."""
    ph = axis_ratio_phantom(1.8, off_centre=(20.0, -15.0), phi=0.3)
    scan = Scan(nch=16, nrg=1, nviews=600, phantom=ph, seed=51, jitter=3)
    values = values_with(NVIEWS=600, MA_REF=3200, GAMMA=0x6000, P_REF=0x3000, BLEND=0x5000)
    begin(t, values, scan)
    t.play(packets(scan.views(0, 700), bubble=5))
    arm_commit(t, {"MA_REF": 3000})
    t.play(packets(scan.views(700, 1200), bubble=5))
    t.case.cmd("wait_cycles", 300)
    t.disable()
    t.case.cmd("wait_cycles", 100)
    snaps = t.block.stats.epoch["snapshots"]
    assert len(snaps) >= 4 and snaps[-1]["INFO"] == 2

    # sticky cause, interrupt and its clear
    t.read("INT_STATUS", INT_ROT_CLOSE, INT_ROT_CLOSE)
    t.case.cmd("check_irq", 1)
    t.write("INT_STATUS", INT_ROT_CLOSE)
    t.read("INT_STATUS", 0, INT_ROT_CLOSE)

    # the safe-state clear, then one event per close, the commit done
    # ahead of the close at the same edge; the sequence field depends on the
    # views in flight and is not compared
    commit_seq = [f["seq"] for f in t.frames if f["flags"] & FLG_COMMIT]
    closing = [b.get("seq") for b in t.block.stats.epoch["boundaries"] if b["kind"] != "enable"]
    assert len(commit_seq) == 1 and commit_seq[0] in closing
    closes = 0
    for code, seq, data in t.block.fifo:
        if code == EVT_ROT_CLOSE:
            if closing[closes] == commit_seq[0]:
                t.read("EVT_HEAD", (1 << 31) | R.EVT_COMMIT_DONE, 0x800000FF)
                t.read("EVT_DATA", 1)
            closes += 1
        if seq is None:
            t.read("EVT_HEAD", (1 << 31) | code, 0x800000FF)
        else:
            t.read("EVT_HEAD", (1 << 31) | (seq << 8) | code)
        t.read("EVT_DATA", data)
    assert closes == len(snaps)
    t.read("EVT_HEAD", 0)
    end(t)


def case_stats_errors(t):
    """CRC failures, framing errors and runts, one of each next to a
    rotation start. A runt right after the first view of a rotation ends
    before that view's record reaches the link."""
    scan = Scan(nch=16, nrg=2, nviews=600, phantom=axis_ratio_phantom(1.4), seed=52)
    values = values_with(GEOMETRY=(2 << 16) | 16, NVIEWS=600, GAMMA=0x8000, P_REF=0x3000)
    begin(t, values, scan)
    words = scan.views(0, 1300)
    pk = packets(words)
    for i in range(20, 1280, 23):
        kind = i % 4
        if kind == 0:
            pk[i].ctrl = "C"
        elif kind == 1:
            pk[i].ctrl, pk[i].arg = "T", 36
        elif kind == 2:
            pk[i].ctrl, pk[i].arg = "L", 3
        else:
            pk[i].ctrl, pk[i].arg = "T", 5 + i % 15
    pk[600].ctrl = "C"
    pk[1199].ctrl, pk[1199].arg = "T", 30
    runt = Packet(words[601][:9])
    runt.ctrl, runt.arg = "T", 9
    pk.insert(601, runt)
    t.play(pk)
    t.case.cmd("wait_cycles", 300)
    t.disable()
    t.case.cmd("check_safe", 0)
    end(t)


def case_stats_acks(t):
    """Lost acks and resends, an ack after the resend started, unknown
    acks, readback mismatches counted without a trip, and at the end a
    frame given up, its safe entry and its late ack."""
    scan = Scan(nch=16, nrg=1, nviews=600, phantom=axis_ratio_phantom(2.0), seed=53)
    deadline = 200
    values = values_with(NVIEWS=600, MA_REF=3200, GAMMA=0x8000, P_REF=0x3000,
                         ACK_DEADLINE=deadline, RB_TOL=24, RB_COUNT=255, VIEW_PERIOD=20000)
    begin(t, values, scan, weak_fields=("RB_MISMATCH",))
    t.case.cmd("gen_lag", 100)
    for seq in (100, 250, 640, 905, 1190):
        t.case.cmd("gen_drop", seq, 1)
    t.case.cmd("gen_copy", 400, deadline + 2)
    t.case.cmd("gen_copy", 400, 40)
    t.play(packets(scan.views(0, 300)))
    t.case.cmd("gen_inject", 40000)
    t.case.cmd("gen_inject", 40001)
    t.play(packets(scan.views(300, 500)))
    t.case.cmd("gen_inject", 0xFFF0)
    t.play(packets(scan.views(800, 499)))

    # the last frame: both copies lost, given up, then acknowledged late
    last = t.block.seq
    t.case.cmd("gen_drop", last, 2)
    t.play(packets(scan.views(1299, 1)))
    t.case.cmd("wait_cycles", 3 * deadline + 200)
    t.case.cmd("check_safe", 1)
    t.case.cmd("gen_inject", last)
    t.case.cmd("wait_cycles", 100)
    t.disable()
    expect(t, 3, "SAFE_ENTRIES", 1)
    expect(t, 3, "ACKS_LATE", 1)
    end(t)


def case_stats_helical(t):
    """Helical scan of 64 channels by four row groups with z reference,
    organ window and beam-hardening correction, and the command link ready
    only 70 % of the time and held at one rotation start. The record that
    waits there behind a stalled frame leaves its close uncertain, so the
    frame counts of the two rotations are checked within bounds and by
    their sum."""
    ph = Ellipse(160.0, 90.0, 10.0, 5.0, 0.2, taper=0.25, taper_period=300.0)
    scan = Scan(nch=64, nrg=4, nviews=600, phantom=ph, couch_step=150, couch_start=-20000,
                seed=62)
    ztab = {i: 0x3000 + (i * 37) % 0x2000 for i in range(0, 1200)}
    values = values_with(GEOMETRY=(4 << 16) | 64, NVIEWS=600, LOOKAHEAD=16, SCAN_MODE=3,
                         MA_REF=2400, GAMMA=0x8000, P_REF=0x2800, BLEND=0x4000,
                         Z_ORIGIN=-30000, Z_SCALE=int(round(1100 * (1 << 24) / 270000.0)),
                         ORGAN_START=0xF0000, ORGAN_WIDTH=0x30000, ORGAN_RAMP=0x8000,
                         ORGAN_FLOOR=0x5000, BHC_C1=0x4100, BHC_C2=0x0200, BHC_C3=0xFF80)
    t.config["stats"] = {"exact": True, "weak_fields": ["FRAMES_NEW", "RESENDS"],
                         "all_sets": True, "expect": []}
    t.start(values, scan, ztab)
    t.write("INT_ENABLE", INT_ALL)
    t.case.cmd("stat_poll", POLL_GAP)
    t.case.cmd("gen_ready_pct", 30)
    pk = packets(scan.views(0, 1300))
    pk[598].ctrl = "C"

    # the link held for 300 cycles from shortly after view 599, so the
    # record of view 600 waits behind the frame of 599 and its close is
    # known only within an interval that holds that frame's first byte
    pk[599].mark = 30
    t.play(pk, wait=False)
    t.case.cmd("wait_mark", 30)
    t.case.cmd("wait_cycles", 80)
    t.case.cmd("gen_hold", 300)
    t.case.cmd("wait_das")
    t.case.cmd("wait_frames", t.arrivals, 400000)
    t.case.cmd("wait_cycles", 300)
    t.disable()
    end(t)


def case_stats_caps(t):
    """Power cap and floor in the first rotation, max and budget after a
    commit that raises the request, heat after a commit that lowers the
    heat limit to just above the present heat plus the heat margin, with
    slew limits that make cap cuts."""
    scan = Scan(nch=16, nrg=1, nviews=600, phantom=axis_ratio_phantom(2.5), seed=54)
    values = values_with(NVIEWS=600, KV0_LIMITS=(7600 << 16) | 3200, MA_REF=3400,
                         GAMMA=0x8000, P_REF=9790, POWER_CAP=120 * 3700, BUDGET=600 * 6500,
                         FALLBACK=3200, HEAT_KCOOL=int(0.01 * 2 ** 32), HEAT_KHEAT=3,
                         HEAT_SHIFT=4, HEAT_INIT=5_000_000, SLEW_UP=400, SLEW_DOWN=150,
                         VIEW_PERIOD=20000)
    begin(t, values, scan)
    t.play(packets(scan.views(0, 450)))
    arm_commit(t, {"POWER_CAP": 0xFFFFFFFF, "MA_REF": 7000})
    t.play(packets(scan.views(450, 680)))

    # The heat falls from here to the rotation start, and the margin is
    # three records at heat(max) of the active kV entry.
    margin = 3 * ((120 * 7600 * 3) >> 4)
    arm_commit(t, {"HEAT_LIMIT": t.block.hist.h + margin + 100_000})
    t.play(packets(scan.views(1130, 620)))
    assert not t.block.heat_refusals, "heat check refused the commit in the model"
    t.read("COMMIT_COUNT", 2)
    t.case.cmd("wait_cycles", 300)
    t.disable()
    snaps = t.block.stats.epoch["snapshots"]
    for field in ("BOUND_POWER", "BOUND_FLOOR", "BOUND_MAX", "BOUND_BUDGET", "BOUND_HEAT",
                  "CAP_CUTS"):
        assert sum(s[field] for s in snaps) > 0, "%s never counted" % field
    t.case.cmd("check_safe", 0)
    end(t)


# ============================================================================
# Design review cases
# ============================================================================
def case_stats_dr12(t):
    """A scan disabled 700 views into a rotation of 1,200, then enabled with
    N = 800. The partial rotation and the first rotation of the next scan
    are separate snapshots."""
    scan = Scan(nch=16, nrg=1, nviews=1200, phantom=axis_ratio_phantom(1.6), seed=55)
    values = values_with(NVIEWS=1200, GAMMA=0x8000, P_REF=0x3000, VIEW_PERIOD=20000)
    begin(t, values, scan)
    t.play(packets(scan.views(0, 1900)))
    t.case.cmd("wait_cycles", 300)
    t.disable()
    t.case.cmd("wait_cycles", 200)

    # a second disable finds the live set empty and closes nothing
    t.disable()
    t.case.cmd("wait_cycles", 100)
    t.read(ROTATIONS_ADDR, 2)
    t.write("NVIEWS", 800)
    t.enable()
    second = Scan(nch=16, nrg=1, nviews=800, phantom=axis_ratio_phantom(2.0), seed=56,
                  angle_start=300000)
    t.play(packets(second.views(0, 1900)))
    expect(t, 2, "INFO", 2)
    expect(t, 2, "VIEWS", 700)
    expect(t, 3, "INFO", 1)
    end(t)


def case_stats_dr13(t):
    """The ack of the last frame of the first rotation is lost. Its resend
    starts about 1,000 cycles later and is counted in the second rotation.
    Views are 101 cycles apart, so the ack table holds a frame for 1,616
    cycles before its entry is taken again. In the third rotation a first
    copy is acknowledged after its resend started, and the resend after
    that, which counts neither a late nor an unknown ack."""
    scan = Scan(nch=16, nrg=1, nviews=600, phantom=axis_ratio_phantom(1.5), seed=57)
    deadline = 1000
    values = values_with(NVIEWS=600, ACK_DEADLINE=deadline, VIEW_PERIOD=20000)
    begin(t, values, scan)
    t.case.cmd("gen_drop", 599, 1)
    # the first copy of 1250 acknowledged after its resend started (ACKRS),
    # then the resend acknowledged: no late or unknown ack
    t.case.cmd("gen_copy", 1250, deadline + 20)
    t.play(packets(scan.views(0, 1300), idle=80))
    assert rot_start_seqs(t)[0] == 600
    t.case.cmd("wait_cycles", 300)
    t.disable()
    expect(t, 1, "RESENDS", 0)
    expect(t, 2, "RESENDS", 1)
    expect(t, 3, "RESENDS", 1)
    expect(t, 3, "ACKS_UNKNOWN", 0)
    end(t)


def case_stats_dr14(t):
    """Reads against the copy: one decided in the cycle of a close (old
    snapshot), one in the cycle after it (new), and a full read sequence
    that straddles a close and is repeated."""
    scan = Scan(nch=16, nrg=1, nviews=600, phantom=axis_ratio_phantom(1.5), seed=58)
    values = values_with(NVIEWS=600, VIEW_PERIOD=20000)
    begin(t, values, scan, poll=False)
    t.case.cmd("stat_final")
    words = scan.views(0, 2500)
    plan = [(600, ROTATIONS_ADDR, 0), (1200, STAT_VIEWS_ADDR, 0), (1800, ROTATIONS_ADDR, 1)]
    start = 0
    mark = 10
    for view, addr, delta in plan:
        # the view ten before the close calibrates the record latency
        pk = packets(words[start:view + 1])
        pk[view - 10 - start].mark = mark
        pk[view - start].mark = mark + 2
        t.case.cmd("sb_mark_first", view - 10, mark + 1)
        t.play(pk, wait=False)
        t.case.cmd("stat_probe", mark, mark + 1, mark + 2, delta, "%04x" % addr)
        t.case.cmd("wait_das")
        t.case.cmd("wait_frames", t.arrivals, 400000)
        t.config["stats"]["probes"] = t.config["stats"].get("probes", 0) + 1
        start = view + 1
        mark += 3
    pk = packets(words[start:2401])
    pk[2400 - start].mark = mark
    t.play(pk, wait=False)
    t.case.cmd("stat_set", mark, 58)
    t.case.cmd("wait_das")
    t.case.cmd("wait_frames", t.arrivals, 400000)
    t.play(packets(words[2401:2500]))
    assert rot_start_seqs(t) == [600, 1200, 1800, 2400]
    t.config["stats"]["expect"].append({"epoch": 1, "retry": True})
    end(t)


def case_stats_edges(t):
    """Per-cycle facts in the last cycle before and the first cycle after a
    close, a partial close after a late disable, an enable, and a partial
    close after a disable decided while the last record is on its way:
    unknown acks, counted two cycles after their word, placed around each
    boundary."""
    scan = Scan(nch=16, nrg=1, nviews=600, phantom=axis_ratio_phantom(1.5), seed=61)
    values = values_with(NVIEWS=600, VIEW_PERIOD=20000)
    begin(t, values, scan)
    words = scan.views(0, 1300)
    unknown = 40000

    # close at view 600: words taken 3 and 2 cycles before the close cycle,
    # and a runt whose fact falls in the cycle before the close
    pk = packets(words[:601]) + [runt_at_close(words[601], 10, 11, -1)]
    pk[590].mark = 10
    pk[600].mark = 12
    t.case.cmd("sb_mark_first", 590, 11)
    t.play(pk, wait=False)
    t.case.cmd("stat_ack_close", 10, 11, 12, -3, unknown)
    t.case.cmd("stat_ack_close", 10, 11, 12, -2, unknown)
    t.case.cmd("wait_das")
    t.case.cmd("wait_frames", t.arrivals, 400000)
    t.play(packets(words[601:900]))

    # partial close at the end of the cycle after the disable decision
    t.case.cmd("stat_poll", 0)
    t.case.cmd("wait_cycles", 300)
    t.case.cmd("mark", 20)
    t.case.cmd("stat_ack_at", 20, 100, unknown)
    t.case.cmd("stat_ack_at", 20, 101, unknown)
    t.case.cmd("stat_write_at", 20, 102, "%04x" % R.REGS["CMD"], "%08x" % R.CMD_DISABLE)
    t.block.disable()

    # enable decided in e clears the live set at the end of e + 151
    t.case.cmd("wait_cycles", 300)
    t.case.cmd("mark", 21)
    t.case.cmd("stat_ack_at", 21, 100 + 151 - 2, unknown)
    t.case.cmd("stat_ack_at", 21, 100 + 151 - 1, unknown)
    t.case.cmd("stat_write_at", 21, 100, "%04x" % R.REGS["CMD"], "%08x" % R.CMD_ENABLE)
    t.case.poll(R.REGS["STATUS"], 0, R.ST_VBUSY, 200)
    assert t.block.enable() == 0
    t.read("STATUS", R.ST_ENABLED, R.ST_ENABLED)
    t.case.cmd("stat_poll", POLL_GAP)
    # a runt whose fact falls in the cycle of the close at view 1200
    pk = packets(words[900:1201]) + [runt_at_close(words[1201], 25, 26, 0)]
    pk[1190 - 900].mark = 25
    t.case.cmd("sb_mark_first", 1190, 26)
    t.play(pk)
    t.play(packets(words[1201:1290]))

    # a disable decided while the last record is on its way: the partial
    # close ends cycle r + 16 of that record
    t.case.cmd("stat_poll", 0)
    t.case.cmd("wait_cycles", 200)
    pk = packets(words[1290:1300])
    pk[0].mark = 23
    pk[9].mark = 22
    t.case.cmd("sb_mark_first", 1290, 24)
    t.play(pk, wait=False)
    t.case.cmd("stat_ack_close", 23, 24, 22, 12, unknown)
    t.case.cmd("stat_ack_close", 23, 24, 22, 13, unknown)
    t.case.cmd("stat_write_at", 22, 10, "%04x" % R.REGS["CMD"], "%08x" % R.CMD_DISABLE)
    t.block.disable()
    t.case.cmd("wait_das")
    t.case.cmd("wait_frames", t.arrivals, 400000)
    t.case.cmd("stat_poll", POLL_GAP)
    expect(t, 1, "ACKS_UNKNOWN", 1)
    expect(t, 2, "ACKS_UNKNOWN", 2)
    expect(t, 3, "ACKS_UNKNOWN", 1)
    expect(t, 4, "ACKS_UNKNOWN", 1)
    expect(t, 4, "INFO", 2)

    # these hold only while the runts sit on their boundaries
    expect(t, 1, "RUNTS", 1)
    expect(t, 3, "RUNTS", 0)
    expect(t, 4, "RUNTS", 1)
    end(t)


def runt_at_close(words, cal_last, cal_first, delta):
    """A runt of the first five words of a view, sent after the trailer of a
    view with ROT_START so that its fact falls ``delta`` cycles after the
    cycle of that view's close.

    The DAS measures the latency L from the trailer to the first frame byte
    on an earlier view (trailer marked ``cal_last``, first byte marked
    ``cal_first``). With the link idle the first byte is offered in r + 2
    and the close ends cycle r + 1, so the close cycle is the trailer cycle
    T plus L - 1. The runt's first beat goes in T + idle + 1, its TLAST in
    T + idle + 5, and ingest raises the runt event one cycle after its TLAST.
    """
    beats = 5
    p = Packet(words[:beats], idle=delta - beats - 2, calibration=(cal_last, cal_first))
    p.ctrl, p.arg = "T", beats
    return p


def case_stats_reset(t):
    """Snapshot reads in the first cycle after reset, after scans that
    closed rotations, and a read past the last snapshot register."""
    scan = Scan(nch=16, nrg=1, nviews=600, phantom=axis_ratio_phantom(1.5), seed=59)
    values = values_with(NVIEWS=600, VIEW_PERIOD=20000)
    begin(t, values, scan)
    t.play(packets(scan.views(0, 1300)))
    t.read(UNMAPPED_ADDR, 0, err=1)
    t.case.cmd("stat_poll", 0)
    t.case.cmd("wait_cycles", 200)
    t.case.cmd("stat_final")
    probe_reset(t, ROTATIONS_ADDR)
    t.tables(scan.table(), 16, 1)
    t.configure(values)
    t.write("INT_ENABLE", INT_ALL)
    t.enable()
    t.safe_clear()
    t.case.cmd("stat_poll", POLL_GAP)
    t.play(packets(scan.views(1300, 700)))
    t.case.cmd("stat_poll", 0)
    t.case.cmd("wait_cycles", 200)
    t.case.cmd("stat_final")
    probe_reset(t, STAT_MA_RANGE_ADDR)
    t.case.cmd("wait_cycles", 50)
    t.case.cmd("stat_final")
    t.config["stats"]["all_sets"] = True
    t.finish()


def case_stats_saturate(t):
    """More than 65,535 runts in one rotation. The runt count stops at
    0xFFFF. Runts of five beats two cycles apart keep ingest within four
    events in 21 cycles."""
    scan = Scan(nch=16, nrg=1, nviews=600, phantom=axis_ratio_phantom(1.5), seed=60)
    values = values_with(NVIEWS=600, VIEW_PERIOD=(1 << 24) - 1)
    begin(t, values, scan)
    words = scan.views(0, 700)
    t.play(packets(words[:300]))
    runts = []
    for i in range(66000):
        p = Packet(words[300][:5], idle=2)
        p.ctrl, p.arg = "T", 5
        runts.append(p)
    t.play(runts, wait=False)
    t.play(packets(words[300:700]))
    assert t.block.stats.epoch["snapshots"][0]["VIEWS"] == 600
    t.case.cmd("wait_cycles", 300)
    t.disable()
    expect(t, 1, "RUNTS", 0xFFFF)
    end(t)


def probe_reset(t, addr):
    """Reset with a read of ``addr`` in the first cycle after it ends."""
    t.case.cmd("reset", 3, "%04x" % addr, "00000000", "ffffffff", 1)
    t.block.reset()


STATS_CASES = {
    "stats_axial": case_stats_axial,
    "stats_errors": case_stats_errors,
    "stats_acks": case_stats_acks,
    "stats_caps": case_stats_caps,
    "stats_helical": case_stats_helical,
    "stats_dr12": case_stats_dr12,
    "stats_dr13": case_stats_dr13,
    "stats_dr14": case_stats_dr14,
    "stats_reset": case_stats_reset,
    "stats_saturate": case_stats_saturate,
    "stats_edges": case_stats_edges,
}
