#!/usr/bin/env python3
# ============================================================================
# stats_selftest.py : checks of the statistics trace rules on made-up traces
# ============================================================================
"""Runs the placement rules of ``stats.py`` on short traces written by hand
and compares the outcome with values worked out from the specification:
record arrival from frame starts, close and enable cuts, fact attribution,
the ack table replay and the snapshot chosen for a read.

usage: stats_selftest.py
"""

import contextlib
import io
import sys

import stats

failures = []


def expect(name, seen, wanted):
    if seen != wanted:
        failures.append(name)
        print("FAIL %s: %r, expected %r" % (name, seen, wanted))
    else:
        print("ok   %s" % name)


def frame(offered, seq, resend=False, setpoint=1000):
    flags = stats.FLG_RESEND if resend else 0
    return ("F", [offered, offered, offered + 15, seq, flags, setpoint])


def model_epoch(boundaries, commands, snapshots, enables=None):
    return {"boundaries": boundaries, "commands": commands, "snapshots": snapshots,
            "short": [], "enables": enables or []}


def snapshot(views=1):
    snap = stats.cleared()
    snap["VIEWS"] = views
    snap["INFO"] = 0
    return snap


def run(lines, model):
    """Placement of one epoch. Its own failure lines are kept out of the log,
    because some checks expect failures."""
    fail = stats.Failures()
    with contextlib.redirect_stdout(io.StringIO()):
        ep = stats.Epoch(1, model, lines, fail)
        ep.expect(True)
    return ep, fail.items


def read_failures(lines, model):
    fail = stats.Failures()
    with contextlib.redirect_stdout(io.StringIO()):
        ep = stats.Epoch(1, model, lines, fail)
        ep.expect(True)
        ep.check_reads()
    return fail.items


# ----------------------------------------------------------------------------
# Arrival of records
# ----------------------------------------------------------------------------
def arrivals():
    # idle link: first byte offered in r + 2
    lines = [frame(100, 0), frame(130, 1), frame(146, 2, resend=True), frame(162, 3)]
    ep = stats.Epoch(1, model_epoch([], [], []), lines, stats.Failures())
    ep.arrivals()
    expect("arrival on an idle link", ep.arrival[0], (98, 98))
    expect("arrival after a frame that ended earlier", ep.arrival[1], (128, 128))
    # seq 3 starts in 161, the resend on the link ended in 161, so its
    # record arrived between the resend's start (145) and 160
    expect("arrival behind a resend", ep.arrival[3], (145, 160))
    expect("dropped record between its neighbours", ep.arrival_of(2), (129, 159))


# ----------------------------------------------------------------------------
# Cuts and attribution
# ----------------------------------------------------------------------------
def attribution():
    # enable decided in 10 clears at the end of 161; close by seq 1 (r = 300)
    lines = [("C", [10, stats.CMD_ENABLE, 0]), frame(200, 0), frame(302, 1),
             ("S", [161]), ("S", [162]), ("S", [300]), ("S", [301])]
    model = model_epoch([{"kind": "enable", "command": 0},
                         {"kind": "close", "seq": 1, "snapshot": 0}],
                        [stats.CMD_ENABLE], [snapshot()],
                        [{"command": 0, "deadline": 50, "latency": 0, "tol": 0, "count": 0,
                          "readback": 0, "first_seq": 0}])
    ep, errors = run(lines, model)
    expect("no failure", errors, [])
    expect("cuts", ep.cuts, [(161, 161), (300, 300)])
    e = ep.expected[0]
    # 161 is cleared by the enable, 162 and 300 fall in rotation 1, 301 after
    expect("safe entries of rotation 1", e["SAFE_ENTRIES"], (2, 2))
    expect("new frames of rotation 1", e["FRAMES_NEW"], (1, 1))

    # partial close: disable decided in 400, last record in 300, cut at 400
    lines2 = lines + [("C", [400, stats.CMD_DISABLE, 0]), ("S", [400]), ("S", [401])]
    model2 = dict(model)
    model2["boundaries"] = model["boundaries"] + [
        {"kind": "partial", "command": 1, "last_seq": 1, "snapshot": 1}]
    model2["commands"] = [stats.CMD_ENABLE, stats.CMD_DISABLE]
    model2["snapshots"] = [snapshot(), snapshot()]
    ep, errors = run(lines2, model2)
    expect("partial cut after the disable", ep.cuts[2], (400, 400))
    expect("safe entries of the partial rotation", ep.expected[1]["SAFE_ENTRIES"], (2, 2))

    # partial close right after the last record: r + 16
    lines3 = lines + [("C", [305, stats.CMD_DISABLE, 0])]
    ep, errors = run(lines3, dict(model2, boundaries=model2["boundaries"]))
    expect("partial cut at r + 16", ep.cuts[2], (315, 315))

    # a close behind a resend is uncertain, a fact inside it is bounded
    lines4 = [("C", [10, stats.CMD_ENABLE, 0]), frame(200, 0), frame(280, 0, resend=True),
              frame(296, 1), ("S", [290])]
    ep, errors = run(lines4, model)
    expect("uncertain close cut", ep.cuts[1], (279, 294))
    expect("bounded safe entries", ep.expected[0]["SAFE_ENTRIES"], (0, 1))
    expect("inexact attribution fails an exact case", len(errors) > 0, True)


# ----------------------------------------------------------------------------
# Ack table replay
# ----------------------------------------------------------------------------
def acks():
    deadline = 100
    lines = [("C", [0, stats.CMD_ENABLE, 0]),
             # seq 16 acked on time, then again: unknown
             frame(200, 16), ("A", [240, 16, 1000]), ("A", [260, 16, 1000]),
             # seq 17 last byte 240, deadline expires in 341, resend starts 345
             frame(225, 17), frame(346, 17, resend=True),
             # the first copy's ack after the resend started, then the resend's
             ("A", [350, 17, 1000]), ("A", [400, 17, 1000]),
             # seq 18 given up: last 270, resend last 420, expiry 521
             frame(255, 18), frame(405, 18, resend=True), ("A", [530, 18, 1000]),
             # ack in the deadline cycle of seq 19 (last 600): on time
             frame(585, 19), ("A", [700, 19, 1000]),
             # readback: seq 20 compared with itself, 5 off, tolerance 4
             frame(800, 20, setpoint=500), ("A", [850, 20, 505])]
    model = model_epoch([{"kind": "enable", "command": 0}], [stats.CMD_ENABLE], [],
                        [{"command": 0, "deadline": deadline, "latency": 0, "tol": 4,
                          "count": 3, "readback": 1, "first_seq": 16}])
    ep = stats.Epoch(1, model, lines, stats.Failures())
    facts = [(f, a, b) for f, a, b, _ in ep.ack_facts()]
    expect("ack replay", facts, [("ACKS_UNKNOWN", 262, 262), ("ACKS_LATE", 532, 532),
                                 ("RB_MISMATCH", 854, 856)])


# ----------------------------------------------------------------------------
# Reads
# ----------------------------------------------------------------------------
def reads():
    lines = [("C", [10, stats.CMD_ENABLE, 0]), frame(200, 0), frame(302, 1),
             ("R", [300, 0x0400, 0, 0]), ("R", [301, 0x0400, 0, 0]), ("R", [302, 0x0400, 1, 0]),
             ("R", [302, 0x0408, 5, 0])]
    model = model_epoch([{"kind": "enable", "command": 0},
                         {"kind": "close", "seq": 1, "snapshot": 0}],
                        [stats.CMD_ENABLE], [snapshot(5)])
    # close in cycle 301: a read decided in 301 is old, in 302 new
    expect("reads around a close", read_failures(lines, model), [])
    lines[4] = ("R", [301, 0x0400, 1, 0])
    expect("new value in the close cycle is a failure", len(read_failures(lines, model)), 1)


def main():
    arrivals()
    attribution()
    acks()
    reads()
    if failures:
        print("FAIL %d statistics rule checks" % len(failures))
        return 1
    print("PASS statistics rule checks")
    return 0


if __name__ == "__main__":
    sys.exit(main())
