#!/usr/bin/env python3
# ============================================================================
# cases.py : top-level test cases, stimulus and expected frames
# ============================================================================
"""Writes the files of one top-level case into a folder.

usage: cases.py CASE BUILD FOLDER

BUILD is ``default`` or ``minimum``. The case writes ``script.txt``, its
view files, its expected frames and ``config.json`` for ``check.py``. Every
random choice uses a fixed seed.
"""

import copy
import json
import math
import os
import sys

import numpy as np

import regs as R
from limits import heat_margin, limit_terms
from model import DEFAULT_BUILD, FIELD_MASKS, MINIMUM_BUILD, Block, default_registers
import opposite as opp_corr
from packets import (FLG_CAP_CUT, FLG_COMMIT, FLG_FIT_USED, FLG_FRAME_ERR, FLG_OPP_USED,
                     FLG_PRED_ONLY, FLG_REF_ONLY, FLG_ROT_START, crc32_words)
from phantom import Ellipse, axis_ratio_phantom
from scan import Scan
from tbfiles import Case, Packet

ORDER = ["GEOMETRY", "NVIEWS", "LOOKAHEAD", "SCAN_MODE", "KV_SEL",
         "KV0", "KV0_LIMITS", "KV1", "KV1_LIMITS", "KV2", "KV2_LIMITS", "KV3", "KV3_LIMITS",
         "BHC_C1", "BHC_C2", "BHC_C3", "HEAT_KCOOL", "HEAT_KHEAT", "HEAT_SHIFT", "HEAT_INIT",
         "ACK_DEADLINE", "LOOP_LATENCY", "VIEW_PERIOD", "FIT_DET_FLOOR",
         "MA_REF", "GAMMA", "P_REF", "BLEND", "ORGAN_START", "ORGAN_WIDTH", "ORGAN_RAMP",
         "ORGAN_FLOOR", "Z_ORIGIN", "Z_SCALE", "SLEW_UP", "SLEW_DOWN", "POWER_CAP",
         "HEAT_LIMIT", "BUDGET", "FALLBACK", "RB_TOL", "RB_COUNT"]

MARK_SAFE = 1
MARK_FAULT = 2
MARK_CLEAR = 3
CAUSE_CAP = 0


class Top:
    """One case: the testbench script, the model and the expected frames."""

    def __init__(self, folder, build, timeout=3_000_000):
        self.case = Case(folder)
        self.folder = folder
        self.build = DEFAULT_BUILD if build == "default" else MINIMUM_BUILD
        self.build_name = build
        self.block = Block(self.build)
        self.regs = default_registers()
        self.segment = 0
        self.frames = []
        self.arrivals = 0
        self.config = {"build": build, "checks": []}
        self.case.cmd("timeout", timeout)

    # ------------------------------------------------------------------
    # Software steps
    # ------------------------------------------------------------------
    def reset(self, cycles=8, probe=None):
        """Reset. With ``probe`` a STATUS read starts that many cycles after
        rst_n rises, and a readback word is offered from that edge."""
        if probe is not None:
            self.case.cmd("reset", cycles, "%04x" % R.REGS["STATUS"],
                          "%08x" % (R.ST_FIRST | R.ST_SAFE),
                          "%08x" % (R.ST_FIRST | R.ST_SAFE | R.ST_ENABLED | R.ST_ARMED), probe)
        else:
            self.case.cmd("reset", cycles)
        self.block.reset()

    def write(self, name, value, err=0, mark=-1):
        addr = R.REGS[name] if isinstance(name, str) else name
        self.case.cmd("apb_write", "%04x" % addr, "%08x" % (value & 0xFFFFFFFF), err, mark)
        if isinstance(name, str) and name in self.regs and err == 0:
            self.regs[name] = value
            self.block.write(name, value)

    def read(self, name, value, mask=0xFFFFFFFF, err=0):
        addr = R.REGS[name] if isinstance(name, str) else name
        self.case.read(addr, value, mask, err)

    def command(self, bit, err=0, mark=-1):
        self.write("CMD", bit, err, mark)

    def tables(self, gtab_words, nch, nrg, ztab=None):
        for rg in range(nrg):
            for ch in range(nch):
                i = rg * 1024 + ch
                self.case.cmd("apb_write", "%04x" % (R.GTAB_BASE + 4 * i), "%08x" % gtab_words[i], 0)
        self.block.gtab = list(gtab_words)
        if ztab is not None:
            entries = ztab
        else:
            entries = {0: 0x4000, 1: 0x4000}
        if self.build["ZREF_ON"]:
            for i, v in sorted(entries.items()):
                self.case.cmd("apb_write", "%04x" % (R.ZTAB_BASE + 4 * i), "%08x" % v, 0)
            for i, v in entries.items():
                self.block.ztab[i] = v
            self.block.zref.table = self.block.ztab
        else:
            # unmapped without the z reference, refused and logged
            self.case.cmd("apb_write", "%04x" % R.ZTAB_BASE, "00000001", 1)
            self.block.fifo.append((R.EVT_APB_REF, self.block.seq, R.ZTAB_BASE | (1 << 16)))

    def configure(self, values):
        self.regs.update(values)
        for name in ORDER:
            self.write(name, self.regs[name])

    def enable(self, expect_reasons=0):
        self.command(R.CMD_ENABLE)
        self.case.poll(R.REGS["STATUS"], 0, R.ST_VBUSY, 200)
        reasons = self.block.enable()
        assert reasons == expect_reasons, "model validation 0x%x, case expects 0x%x" % (
            reasons, expect_reasons)
        if reasons:
            self.read("STATUS", 0, R.ST_ENABLED)
            self.read("VAL_RESULT", (1 << 17) | reasons, 0x3FFFF)
        else:
            self.read("STATUS", R.ST_ENABLED, R.ST_ENABLED)
            self.read("VAL_RESULT", 1 << 17, 0x3FFFF)
        return reasons

    def safe_clear(self, mark=-1):
        self.command(R.CMD_SAFE_CLEAR, mark=mark)
        self.block.safe_clear()
        self.case.cmd("wait_cycles", 2)
        self.case.cmd("check_safe", 0)

    def disable(self, cooling_steps=0):
        self.command(R.CMD_DISABLE)
        self.block.disable(cooling_steps)

    def start(self, values, scan, ztab=None, clear_mark=-1):
        """Reset, tables, registers, enable and safe-state clear."""
        self.reset()
        self.tables(scan.table(), scan.nch, scan.nrg, ztab)
        self.configure(values)
        self.write("INT_ENABLE", 0x3E)
        self.enable()
        self.safe_clear(mark=clear_mark)

    # ------------------------------------------------------------------
    # Views
    # ------------------------------------------------------------------
    def play(self, packets, mode=None, wait=True, modes=None, safe_at=None):
        """Plays packets and expects the model's frames. ``modes`` gives the
        comparison of each packet's frame, ``safe_at`` the packet before
        which the checker is in safe state."""
        self.segment += 1
        expected = []
        for i, p in enumerate(packets):
            if safe_at is not None and i == safe_at:
                self.block.enter_safe()
            frame = self.block.packet(p.sent_beats()) if p.has_tlast() else None
            if frame is not None:
                p.seq = frame.seq
                m = (modes[i] if modes else None) or mode or "X"
                expected.append((frame.data(), m))
                if m != "D":
                    self.arrivals += 1
                self.frames.append({"seq": frame.seq, "view": frame.view, "metric": frame.metric,
                                    "ppred": frame.ppred, "setpoint": frame.setpoint,
                                    "flags": frame.flags, "target": frame.target,
                                    "mareq": frame.mareq, "heat": self.block.hist.h,
                                    "fallback": self.block.active.fallback})
        fallback = self.block.active.fallback if self.block.active else 0
        self.case.expect("expected%d.txt" % self.segment, expected, fallback,
                         self.regs["ACK_DEADLINE"])
        self.case.views("views%d.txt" % self.segment, packets)
        if wait:
            self.case.cmd("wait_das")
            self.case.cmd("wait_frames", self.arrivals, 400000)
        return expected

    def finish(self, **config):
        self.case.cmd("wait_cycles", 300)
        self.case.finish()
        self.config.update(config)
        self.config["regs"] = self.regs
        self.config["frames"] = self.frames
        if "stats" in self.config:
            self.config["stats"]["epochs"] = self.block.stats.export()
        with open(os.path.join(self.folder, "config.json"), "w") as f:
            json.dump(self.config, f)


def packets(words_list, **kw):
    return [Packet(w, **kw) for w in words_list]


def wide_limits(**over):
    v = default_registers()
    v.update(over)
    return v


# ============================================================================
# Scans
# ============================================================================
def case_axial(t):
    ph = axis_ratio_phantom(1.8, off_centre=(20.0, -15.0), phi=0.3)
    scan = Scan(nch=16, nrg=1, nviews=600, phantom=ph, seed=11, jitter=3)
    values = wide_limits(NVIEWS=600, LOOKAHEAD=8, MA_REF=3200, GAMMA=0x6000, P_REF=0x3000,
                         BLEND=0x5000, FIT_DET_FLOOR=0)
    t.start(values, scan)
    t.play(packets(scan.views(0, 1800), bubble=5))
    flags = [f["flags"] for f in t.frames]
    assert all(f & FLG_REF_ONLY for f in flags[:300]), "first half rotation not on reference"
    assert sum(1 for f in flags if f & FLG_FIT_USED) > 1000
    assert sum(1 for f in flags if f & FLG_ROT_START) >= 2
    t.finish()


def case_helical(t):
    ph = Ellipse(160.0, 90.0, 10.0, 5.0, 0.2, taper=0.25, taper_period=300.0)
    scan = Scan(nch=16, nrg=4, nviews=600, phantom=ph, couch_step=150, couch_start=-20000,
                seed=12)
    ztab = {i: 0x3000 + (i * 37) % 0x2000 for i in range(0, 1200)}
    values = wide_limits(GEOMETRY=(4 << 16) | 16, NVIEWS=600, LOOKAHEAD=16, SCAN_MODE=3,
                         MA_REF=2400, GAMMA=0x8000, P_REF=0x2800, BLEND=0x4000,
                         Z_ORIGIN=-30000, Z_SCALE=int(round(1100 * (1 << 24) / 270000.0)),
                         ORGAN_START=0xF0000, ORGAN_WIDTH=0x30000, ORGAN_RAMP=0x8000,
                         ORGAN_FLOOR=0x5000, BHC_C1=0x4100, BHC_C2=0x0200, BHC_C3=0xFF80)
    t.start(values, scan, ztab)
    words = scan.views(0, 1300)
    pk = packets(words)
    pk[700].ctrl = "C"
    t.case.cmd("gen_ready_pct", 30)
    t.play(pk)
    t.finish()


def case_large(t):
    rng = np.random.default_rng(5)
    nch, nrg = 1024, 8
    offset = rng.integers(0, 3000, size=(nrg, nch))
    gain = rng.uniform(0.7, 1.6, size=(nrg, nch))
    bad = np.zeros((nrg, nch), dtype=bool)
    for rg, ch in [(0, 0), (0, 5), (0, 6), (0, 7), (3, 1023), (7, 512), (7, 513)]:
        bad[rg][ch] = True
    scan = Scan(nch=nch, nrg=nrg, nviews=600, phantom=axis_ratio_phantom(2.2, off_centre=(30, 0)),
                seed=13, offset=offset, gain=gain, bad=bad)
    values = wide_limits(GEOMETRY=(nrg << 16) | nch, NVIEWS=600, LOOKAHEAD=4, MA_REF=3000,
                         GAMMA=0x8000, P_REF=0x3000, VIEW_PERIOD=20000)
    t.start(values, scan)
    pk = packets(scan.views(0, 6))
    t.play(pk)
    t.disable()
    t.case.cmd("wait_cycles", 50)
    t.write("SCAN_MODE", 1)
    t.enable()
    pk = packets(scan.views(6, 4), bubble=20)
    pk[1].ctrl = "C"
    t.play(pk)
    t.finish()


# ============================================================================
# Errors on the preview stream
# ============================================================================
def case_errors(t):
    scan = Scan(nch=16, nrg=2, nviews=600, phantom=axis_ratio_phantom(1.4), seed=14)
    values = wide_limits(GEOMETRY=(2 << 16) | 16, NVIEWS=600, LOOKAHEAD=8, GAMMA=0x8000,
                         P_REF=0x3000, VIEW_PERIOD=80)
    t.start(values, scan)
    pk = packets(scan.views(0, 700))
    rng = np.random.default_rng(3)
    for i in range(20, 680, 23):
        kind = i % 5
        if kind == 0:
            pk[i].ctrl = "C"
        elif kind == 1:
            pk[i].ctrl, pk[i].arg = "T", 36          # one beat short, DR-5
        elif kind == 2:
            pk[i].ctrl, pk[i].arg = "L", int(rng.integers(1, 9))
        elif kind == 3:
            pk[i].ctrl, pk[i].arg = "T", int(rng.integers(1, 21))
        else:
            pk[i].bubble = 40
    # The period is short, so the block is disabled as soon as the stream ends
    t.play(pk, wait=False)
    t.case.cmd("wait_das")
    t.disable()
    t.case.cmd("wait_frames", t.arrivals, 20000)
    t.case.cmd("check_safe", 0)
    t.read("STATUS", 0, R.ST_SAFE)

    # the clear of the reset cause, then every CRC, framing and runt event
    events = t.block.fifo
    assert 20 < len(events) <= 32
    t.read("EVT_STATUS", len(events))
    t.read("INT_STATUS", R.INT_EVT_PENDING, 0x3F)
    for code, seq, data in events:
        if seq is None:
            t.read("EVT_HEAD", (1 << 31) | code, 0x800000FF)
        else:
            t.read("EVT_HEAD", (1 << 31) | (seq << 8) | code)
        t.read("EVT_DATA", data)
    t.read("EVT_HEAD", 0)
    t.finish()


def case_ring_wrap(t):
    """A CRC-bad view written at ring address 0 after the wrap, used later as
    the opposite view."""
    scan = Scan(nch=16, nrg=1, nviews=600, phantom=axis_ratio_phantom(2.0), seed=15)
    values = wide_limits(NVIEWS=600, LOOKAHEAD=8, GAMMA=0x8000, P_REF=0x3000, BLEND=0x6000)
    t.start(values, scan)
    pk = packets(scan.views(0, 4420))
    for i in (4095, 4096, 4097):
        pk[i].ctrl = "C"
    t.play(pk)
    w, d = 300, 8
    for k in (4096 - d + w, 4097 - d + w):
        f = t.frames[k]
        assert not f["flags"] & FLG_OPP_USED, "bad opposite entry used at %d" % k
        assert f["flags"] & FLG_FIT_USED
    if t.build["OPPOSITE_ON"]:
        assert t.frames[4096 - d + w - 2]["flags"] & FLG_OPP_USED
    t.finish()


def case_lookahead_wrap(t):
    scan = Scan(nch=16, nrg=1, nviews=600, phantom=axis_ratio_phantom(2.3), seed=16,
                angle_start=(1 << 20) - 5000)
    values = wide_limits(NVIEWS=600, LOOKAHEAD=256, GAMMA=0x8000, P_REF=0x3000)
    t.start(values, scan)
    t.play(packets(scan.views(0, 1500)))
    t.finish()


# ============================================================================
# Link
# ============================================================================
def case_ack_deadline(t):
    """Acks in the deadline cycle, one cycle after it and in the cycle the
    resend starts. Views are 51 cycles apart and D = 280, so no frame is on
    the link when a first deadline expires and a resend starts in cycle
    t_L + D + 2."""
    scan = Scan(nch=16, nrg=1, nviews=600, phantom=axis_ratio_phantom(1.2), seed=17)
    deadline = 280
    values = wide_limits(NVIEWS=600, ACK_DEADLINE=deadline, VIEW_PERIOD=20000)
    t.start(values, scan)
    t.case.cmd("gen_delay", 30)
    t.case.cmd("gen_copy", 10, deadline)          # on time in the deadline cycle
    t.case.cmd("gen_copy", 20, deadline + 1)      # after expiry, in PEND, cancels
    t.case.cmd("gen_copy", 30, -1)                # resend acked in its deadline cycle
    t.case.cmd("gen_copy", 30, deadline)
    t.case.cmd("gen_copy", 35, deadline + 2)      # in the cycle the resend starts
    t.case.cmd("gen_copy", 40, -1)                # resend acked one cycle late
    t.case.cmd("gen_copy", 40, deadline + 1)
    t.case.cmd("sb_mark_resend", 40, MARK_SAFE)
    pk = packets(scan.views(0, 60), idle=30)
    t.play(pk)
    t.case.cmd("check_safe_rise", MARK_SAFE, deadline + 1, 8)
    t.config["resends"] = [30, 35, 40]

    # events of one source keep their order; the late ack and the safe
    # entry come from two sources, so the check stops before them
    for code, seq, data in t.block.fifo:
        t.read("EVT_HEAD", (1 << 31) | (seq << 8) | code)
        t.read("EVT_DATA", data)
    for seq in (30, 35, 40):
        t.read("EVT_HEAD", (1 << 31) | (seq << 8) | R.EVT_RESEND, 0x8000FFFF)
        t.read("EVT_DATA", seq)
    t.finish()


# ============================================================================
# Safe state
# ============================================================================
def case_safe_backward(t):
    scan = Scan(nch=16, nrg=1, nviews=600, phantom=axis_ratio_phantom(1.5), seed=18)
    values = wide_limits(NVIEWS=600, MA_REF=6400, FALLBACK=1600, SLEW_UP=320)
    t.start(values, scan)
    pk = packets(scan.views(0, 80))
    pk[50].ctrl, pk[50].arg, pk[50].mark = "B", 3000, MARK_SAFE
    t.play(pk)
    t.case.cmd("check_safe_rise", MARK_SAFE, 1, 8)
    t.read("STATUS", R.ST_SAFE | (1 << (8 + 2)), R.ST_SAFE | 0xFF00)
    t.read("INT_STATUS", R.INT_SAFE_ENTRY, R.INT_SAFE_ENTRY)
    t.case.cmd("check_irq", 1)
    t.write("INT_STATUS", R.INT_SAFE_ENTRY)
    t.read("INT_STATUS", 0, R.INT_SAFE_ENTRY)
    t.case.cmd("check_irq", 0)
    t.finish(check_slew=True)


def limiter_without_max(hist, st, act, q):
    """The limiter with the planted fault of ``top_cap_fault``: the max of
    the active kV is left out of the upper caps."""
    terms = limit_terms(hist, st, act, q)
    upper = min(act.pcap_ma, terms["h"], terms["b"])
    command = max(st.min, min(terms["v"], upper))
    return command, command < terms["lo"]


def case_cap_fault(t):
    """Command above a cap, made by a limiter copy that leaves out the max of
    the active kV (planted by tests.mk, the model runs the same fault). The
    request stands above max and the command climbs by the up slew, so the
    first command above max is the first faulty one. With views 21 cycles
    apart the link is idle when that record arrives, so its first byte is
    offered 8 cycles after the limiter's record (checker latency 6, first
    byte in r + 2), and safe state must rise in that window. Every frame up
    to the clear carries the fallback, and the frames after it follow the
    normal path again."""
    scan = Scan(nch=16, nrg=1, nviews=600, phantom=axis_ratio_phantom(1.5), seed=62)
    ma_max, fallback = 4000, 1600
    values = wide_limits(NVIEWS=600, KV0_LIMITS=(ma_max << 16) | 320, MA_REF=6400, SLEW_UP=64,
                         FALLBACK=fallback)
    t.block.limit = limiter_without_max
    t.start(values, scan, clear_mark=MARK_CLEAR)
    events = list(t.block.fifo)

    # the view of the first faulty command, found on a copy of the model
    pk = packets(scan.views(0, 80))
    probe = copy.deepcopy(t.block)
    for p in pk:
        probe.packet(p.sent_beats())
        if probe.events:
            break
    _, seq, failed, command = probe.events[0]
    assert command > ma_max and 20 <= seq < 70, "faulty command %d at seq %d" % (command, seq)

    t.case.cmd("sb_mark_first", seq, MARK_FAULT)
    expected = t.play(pk)
    t.case.cmd("check_safe_rise", MARK_FAULT, -8, 8, MARK_CLEAR)
    t.case.cmd("check_safe_rise", MARK_FAULT, -8, 6, MARK_CLEAR)
    t.read("STATUS", R.ST_SAFE | (1 << (8 + CAUSE_CAP)), R.ST_SAFE | 0xFF00)
    t.read("INT_STATUS", R.INT_SAFE_ENTRY, R.INT_SAFE_ENTRY)
    last = t.frames[-1]["seq"]
    assert [e[:3] for e in t.block.events] == [("cap", seq, failed)]

    # clear, then the normal path again, exact from the first frame on
    t.safe_clear()
    t.case.cmd("sb_exact")
    expected += t.play(packets(scan.views(80, 20)))
    assert len(t.block.events) == 1 and t.block.fifo == events
    assert not any(f["flags"] & FLG_CAP_CUT for f in t.frames)

    # events: check failure, safe entry, clear, after those of the start
    events += [(R.EVT_CHK_FAIL, seq, (failed << 16) | command),
               (R.EVT_SAFE_ENTRY, seq, 1 << CAUSE_CAP),
               (R.EVT_SAFE_CLEAR, last, 1 << CAUSE_CAP)]
    t.read("EVT_STATUS", len(events))
    for code, event_seq, data in events:
        t.read("EVT_HEAD", (1 << 31) | (event_seq << 8) | code)
        t.read("EVT_DATA", data)
    t.read("EVT_HEAD", 0)

    t.config["resends"] = []
    t.config["cap_fault"] = {"seq": seq, "command": command, "clear_after": last,
                             "fallback": fallback,
                             "frames": [bytes(data).hex() for data, _ in expected]}
    t.finish(check_slew=True)


def case_safe_watchdog(t):
    scan = Scan(nch=16, nrg=1, nviews=600, phantom=axis_ratio_phantom(1.5), seed=19)
    period = 200
    values = wide_limits(NVIEWS=600, VIEW_PERIOD=period)
    t.start(values, scan)
    pk = packets(scan.views(0, 40), idle=20)
    pk[-1].mark = MARK_SAFE
    t.play(pk)
    total = period + period // 2
    t.case.cmd("wait_cycles", total + 40)
    t.case.cmd("check_safe_rise", MARK_SAFE, 1 + total, 8)
    t.safe_clear(mark=2)
    t.case.cmd("wait_cycles", total + 40)
    t.case.cmd("check_safe_rise", 2, total, 8)
    t.finish()


def case_halt_timeout(t):
    """The DAS stops in mid-packet. The watchdog ends the packet, which is
    long enough to be accepted as a framing error."""
    scan = Scan(nch=16, nrg=2, nviews=600, phantom=axis_ratio_phantom(1.5), seed=35)
    period = 120
    values = wide_limits(GEOMETRY=(2 << 16) | 16, NVIEWS=600, VIEW_PERIOD=period)
    t.start(values, scan)
    pk = packets(scan.views(0, 21), idle=5)
    pk[19].mark = MARK_SAFE
    pk[20].ctrl, pk[20].arg = "H", 30
    t.play(pk[:20])
    t.play(pk[20:], mode="S", wait=False)
    total = period + period // 2
    t.case.cmd("wait_cycles", total + 200)
    t.case.cmd("check_safe_rise", MARK_SAFE, 1 + total, 8)
    t.case.cmd("wait_frames", t.arrivals, 1000)
    t.finish()


def case_halt_disable(t):
    """The DAS stops in mid-packet and the block is disabled before the
    watchdog has ended the packet. The packet must still end as a framing
    error and yield its frame, so that the block drains and can be enabled
    again."""
    scan = Scan(nch=16, nrg=2, nviews=600, phantom=axis_ratio_phantom(1.5), seed=35)
    period = 2000
    values = wide_limits(GEOMETRY=(2 << 16) | 16, NVIEWS=600, VIEW_PERIOD=period)
    t.start(values, scan)
    pk = packets(scan.views(0, 21), idle=5)
    pk[20].ctrl, pk[20].arg = "H", 30
    t.play(pk[:20])
    t.play(pk[20:], mode="S", wait=False)
    t.case.cmd("wait_cycles", 60)
    t.disable()
    t.case.cmd("wait_frames", t.arrivals, 10 * period)
    t.case.poll(R.REGS["STATUS"], R.ST_DRAINED, R.ST_DRAINED, 100)
    t.finish()


def case_drain_heat(t):
    """A HEAT_SHIFT write that software repeats until it is accepted, after a
    disable with the last view still in flight. The first accepted write
    falls in the first drained cycle in one of the four phases tried. The
    heat of the last view must still be formed with the shift of its scan."""
    scan = Scan(nch=16, nrg=1, nviews=600, phantom=axis_ratio_phantom(1.5), seed=39)
    values = wide_limits(GEOMETRY=(1 << 16) | 16, NVIEWS=600, VIEW_PERIOD=20000, HEAT_SHIFT=0)
    t.start(values, scan)
    shift_addr = "%04x" % R.REGS["HEAT_SHIFT"]
    for phase in range(4):
        new_shift = 8 if phase % 2 == 0 else 0
        pk = packets(scan.views(10 * phase, 10))
        pk[-1].mark = 10 + phase
        t.play(pk, wait=False)
        t.case.cmd("wait_mark", 10 + phase)
        t.disable()
        t.case.cmd("wait_cycles", 50 + phase)
        for _ in range(24):
            t.case.cmd("apb_write", shift_addr, "%08x" % new_shift, -1, -1)
        t.regs["HEAT_SHIFT"] = new_shift
        t.block.write("HEAT_SHIFT", new_shift)
        t.case.cmd("wait_frames", t.arrivals, 5000)
        t.read("HEAT_SHIFT", new_shift)
        t.read("HEAT_LIM", t.block.hist.h)
        t.read("HEAT_CHK", t.block.hist.h)
        t.enable()
    t.finish()


def case_safe_readback(t):
    scan = Scan(nch=16, nrg=1, nviews=600, phantom=axis_ratio_phantom(1.5), seed=20)
    values = wide_limits(NVIEWS=600, LOOP_LATENCY=0, RB_TOL=160, RB_COUNT=3, VIEW_PERIOD=20000)
    t.start(values, scan)
    t.case.cmd("gen_scale", 0)
    t.case.cmd("gen_mark_ack", 2, MARK_SAFE)
    pk = packets(scan.views(0, 30), idle=10)
    t.play(pk)
    if t.build["READBACK_ON"]:
        t.case.cmd("check_safe_rise", MARK_SAFE, 0, 8)
    else:
        t.case.cmd("check_safe", 0)
    t.finish()


def case_safe_ack(t):
    scan = Scan(nch=16, nrg=1, nviews=600, phantom=axis_ratio_phantom(1.5), seed=21)
    deadline = 200
    values = wide_limits(NVIEWS=600, ACK_DEADLINE=deadline, VIEW_PERIOD=20000)
    t.start(values, scan)
    t.case.cmd("gen_drop", 5, 2)
    t.case.cmd("sb_mark_resend", 5, MARK_SAFE)
    t.play(packets(scan.views(0, 40), idle=20))
    t.case.cmd("wait_cycles", 2 * deadline)
    t.case.cmd("check_safe_rise", MARK_SAFE, deadline + 1, 8)
    t.finish()


def case_safe_overflow(t):
    scan = Scan(nch=16, nrg=1, nviews=600, phantom=axis_ratio_phantom(1.5), seed=22)
    values = wide_limits(NVIEWS=600, ACK_DEADLINE=60000, VIEW_PERIOD=20000)
    t.start(values, scan)
    # ack table: 16 outstanding frames, the 17th start evicts
    t.case.cmd("gen_acks", 0)
    t.case.cmd("sb_mark_first", 16, MARK_SAFE)
    t.play(packets(scan.views(0, 17), idle=10))
    t.case.cmd("check_safe_rise", MARK_SAFE, -1, 8)
    t.finish()


def case_safe_queue(t):
    """Queue overflow under a stalled link, and queued records that must stay
    reduced after a clear."""
    scan = Scan(nch=16, nrg=1, nviews=600, phantom=axis_ratio_phantom(1.5), seed=23)
    values = wide_limits(NVIEWS=600, MA_REF=12800, FALLBACK=1600, SLEW_UP=320,
                         ACK_DEADLINE=60000, VIEW_PERIOD=20000)
    t.start(values, scan)
    t.play(packets(scan.views(0, 20), idle=10))

    # frame 20 stalls on the link, 21 to 24 fill the queue, 25 does not fit
    t.case.cmd("gen_hold", 100000)
    held = packets(scan.views(20, 8), idle=10)
    held[5].mark = MARK_SAFE
    t.play(held, modes=["X"] + ["R"] * 4 + ["D"] * 3, safe_at=6, wait=False)
    t.case.cmd("wait_das")
    t.case.cmd("wait_cycles", 300)
    t.case.cmd("check_safe_rise_lat", MARK_SAFE, -3, 8)

    # clear while the first held frame is on the link
    t.case.cmd("gen_hold", 0)
    t.case.cmd("wait_cycles", 6)
    t.safe_clear()
    t.case.cmd("wait_frames", t.arrivals, 20000)
    t.case.cmd("sb_exact")
    t.play(packets(scan.views(28, 60), idle=10))
    t.finish(check_slew=True)


def case_safe_queue_gap(t):
    """Queue overflow while the command climbs by the up slew below the
    fallback, with the rotation start that carries a commit raising the up
    slew among the dropped records."""
    scan = Scan(nch=16, nrg=1, nviews=600, phantom=axis_ratio_phantom(1.5), seed=23)
    values = wide_limits(NVIEWS=600, MA_REF=9000, FALLBACK=12000, SLEW_UP=8,
                         ACK_DEADLINE=60000, VIEW_PERIOD=20000)
    t.start(values, scan)
    t.play(packets(scan.views(0, 592), idle=10))

    # armed now, attached to the rotation start at view 600
    t.write("SLEW_UP", 40)
    t.command(R.CMD_COMMIT)
    t.case.poll(R.REGS["STATUS"], R.ST_ARMED, R.ST_ARMED | R.ST_VBUSY, 200)
    assert t.block.arm_commit(t.block.seq) == 0

    # frame 592 stalls on the link, 593 to 596 fill the queue, 597 to 602 do
    # not fit
    t.case.cmd("gen_hold", 100000)
    held = packets(scan.views(592, 11), idle=10)
    held[5].mark = MARK_SAFE
    t.play(held, modes=["X"] + ["R"] * 4 + ["D"] * 6, safe_at=6, wait=False)
    t.case.cmd("wait_das")
    t.case.cmd("wait_cycles", 300)
    t.case.cmd("check_safe_rise_lat", MARK_SAFE, -3, 8)
    dropped = [f for f in t.frames[-6:]]
    assert any(f["flags"] & FLG_COMMIT for f in dropped), "commit not on a dropped record"

    t.case.cmd("gen_hold", 0)
    t.case.cmd("wait_cycles", 6)
    t.safe_clear()
    t.case.cmd("wait_frames", t.arrivals, 20000)
    t.case.cmd("sb_exact")
    t.play(packets(scan.views(603, 40), idle=10))
    t.read("COMMIT_COUNT", 1)
    t.finish()


def case_reset_traffic(t):
    scan = Scan(nch=16, nrg=1, nviews=600, phantom=axis_ratio_phantom(1.5), seed=24)
    values = wide_limits(NVIEWS=600)
    t.start(values, scan)
    t.play(packets(scan.views(0, 30)))

    # a frame stalled on the link and a register read in flight when reset comes
    t.case.cmd("gen_hold", 100000)
    t.play(packets(scan.views(30, 1)), mode="D", wait=False)
    t.case.cmd("wait_das")
    t.case.cmd("wait_cycles", 150)
    t.case.cmd("apb_fork_read", "%04x" % R.REGS["STATUS"], "%08x" % (R.ST_FIRST | R.ST_SAFE),
               "%08x" % (R.ST_FIRST | R.ST_SAFE | R.ST_ENABLED))
    t.reset(2)
    t.case.cmd("wait_cycles", 10)
    t.case.cmd("gen_hold", 0)
    t.tables(scan.table(), 16, 1)
    t.configure({})
    t.enable()
    t.safe_clear()
    t.play(packets(scan.views(31, 30)))

    # the first packet is slow, so reset cuts it, and the rest arrive disabled
    pk = packets(scan.views(61, 30))
    pk[0].bubble = 90
    t.case.views("views_cut.txt", pk)
    t.case.cmd("wait_cycles", 100)
    t.reset(3, probe=1)
    t.case.cmd("wait_das")
    t.case.cmd("check_safe", 1)
    t.read("SEQ", 0)
    t.tables(scan.table(), 16, 1)
    t.configure({})
    t.enable()
    t.safe_clear()
    t.play(packets(scan.views(91, 30)))
    t.finish()


def case_enable_disable(t):
    """Disable and enable in mid-scan with slew and budget binding, and a
    packet in progress at enable."""
    scan = Scan(nch=16, nrg=1, nviews=600, phantom=axis_ratio_phantom(2.0), seed=25)
    values = wide_limits(NVIEWS=600, MA_REF=6400, GAMMA=0x8000, P_REF=0x3000,
                         SLEW_UP=64, SLEW_DOWN=96, BUDGET=600 * 1500, FALLBACK=320)
    t.start(values, scan)
    t.play(packets(scan.views(0, 400)))
    t.disable()
    t.case.cmd("wait_cycles", 100)
    t.play(packets(scan.views(400, 5)))             # skipped while disabled
    slow = packets(scan.views(405, 1), bubble=95)   # in progress at enable
    t.play(slow, wait=False)
    t.case.cmd("wait_cycles", 10)
    t.enable()
    t.case.cmd("wait_das")
    t.play(packets(scan.views(406, 500)))
    t.finish(check_slew=True, check_budget=True)


def case_commit(t):
    scan = Scan(nch=16, nrg=1, nviews=600, phantom=axis_ratio_phantom(1.6), seed=26)
    values = wide_limits(NVIEWS=600, MA_REF=3200, GAMMA=0x4000, P_REF=0x3000)
    t.start(values, scan)
    t.play(packets(scan.views(0, 150)))
    t.write("MA_REF", 4000)
    t.write("GAMMA", 0x6000)
    t.command(R.CMD_COMMIT)
    t.case.poll(R.REGS["STATUS"], R.ST_ARMED, R.ST_ARMED | R.ST_VBUSY, 200)
    assert t.block.arm_commit(150) == 0
    t.write("MA_REF", 1000, err=1)                 # shadow locked while armed
    t.play(packets(scan.views(150, 600)))
    t.read("COMMIT_COUNT", 1)
    assert sum(1 for f in t.frames if f["flags"] & FLG_COMMIT) == 1

    # an armed commit is cancelled by disable, and the shadow set unlocks
    t.write("FALLBACK", 2000)
    t.command(R.CMD_COMMIT)
    t.case.poll(R.REGS["STATUS"], R.ST_ARMED, R.ST_ARMED | R.ST_VBUSY, 200)
    t.disable()
    t.read("STATUS", 0, R.ST_ARMED | R.ST_ATTACHED | R.ST_ENABLED)
    t.write("FALLBACK", 480)
    t.write("KV_SEL", 2)
    t.write("KV2_LIMITS", (12800 << 16) | 480)
    t.enable()
    t.play(packets(scan.views(750, 100)))
    t.read("COMMIT_COUNT", 1)
    t.finish()


HEAT_VALUES = dict(NVIEWS=600, MA_REF=8000, GAMMA=0, HEAT_KCOOL=int(0.001 * 2 ** 32),
                   HEAT_KHEAT=1, HEAT_SHIFT=4, HEAT_INIT=0, VIEW_PERIOD=20000)


def commit_heat_expect(t, epoch=1, initial=0):
    """Lists every commit of the case for the cycle-by-cycle heat check,
    with the heat after each record and the outcome the model expects."""
    heats = [(f["seq"], f["heat"]) for f in t.frames]
    starts = [f["seq"] for f in t.frames if f["flags"] & FLG_ROT_START]
    setup = t.config.setdefault("commit_heat", {"commits": []})
    for index, want in enumerate(t.heat_commits):
        setup["commits"].append(dict(want, commit=index, epoch=epoch, initial=initial,
                                     heats=heats, rot_starts=starts))


def heat_commit(t, limit, first, outcome):
    """COMMIT of a new heat limit after every frame so far, armed from
    sequence ``first``."""
    t.write("HEAT_LIMIT", limit)
    t.command(R.CMD_COMMIT)
    t.case.poll(R.REGS["STATUS"], 0, R.ST_VBUSY, 200)
    assert t.block.arm_commit(first) == 0, "commit refused at its validation"
    t.heat_commits.append({"margin": t.block.commit_armed["margin"], "limit": limit,
                           "in_force": t.block.commit_armed["in_force"], "outcome": outcome})


def expect_heat_refusal(t):
    """Registers and events after a commit refused by the heat check."""
    t.read("STATUS", 0, R.ST_ARMED | R.ST_ATTACHED)
    t.read("VAL_RESULT", t.block.val_result)
    t.read("INT_STATUS", R.INT_COMMIT_REF, R.INT_COMMIT_REF | R.INT_COMMIT_DONE)
    t.case.cmd("check_irq", 1)
    events = t.block.fifo
    t.read("EVT_STATUS", len(events), 0x3F)
    for code, seq, data in events:
        if seq is None:
            t.read("EVT_HEAD", (1 << 31) | code, 0x800000FF)
        else:
            t.read("EVT_HEAD", (1 << 31) | (seq << 8) | code)
        t.read("EVT_DATA", data)
    t.read("EVT_HEAD", 0)
    t.block.fifo = []
    t.write("INT_STATUS", R.INT_COMMIT_REF)
    t.case.cmd("wait_cycles", 2)
    t.case.cmd("check_irq", 0)


def case_commit_heat(t):
    """A commit that lowers the heat limit to a value above the heat at its
    validation. The heat keeps rising, and about 190 views later the heat
    plus the margin exceeds the new limit, so the commit is refused long
    before the rotation start. The shadow set is writable again, a cancel
    finds nothing armed, and a commit of a higher limit then attaches."""
    scan = Scan(nch=16, nrg=1, nviews=600, phantom=axis_ratio_phantom(1.3), seed=41)
    t.heat_commits = []
    t.start(wide_limits(**HEAT_VALUES), scan)
    first = 50
    t.play(packets(scan.views(0, first)))
    limit = 13_000_000
    heat_commit(t, limit, first, "heat_refused")
    t.play(packets(scan.views(first, 250)))
    assert t.block.commit_armed is None and len(t.block.heat_refusals) == 1
    expect_heat_refusal(t)
    t.command(R.CMD_CANCEL, err=1)
    t.play(packets(scan.views(300, 350)))
    assert not any(f["flags"] & FLG_COMMIT for f in t.frames)
    t.read("COMMIT_COUNT", 0)

    heat_commit(t, 200_000_000, 650, "attached")
    t.play(packets(scan.views(650, 600)))
    t.read("COMMIT_COUNT", 1)
    assert [f["seq"] for f in t.frames if f["flags"] & FLG_COMMIT] == [1200]
    t.case.cmd("check_safe", 0)
    commit_heat_expect(t)
    t.finish()


def case_commit_heat_pass(t):
    """A commit that lowers the heat limit to just above the heat plus the
    margin that the heat reaches by the rotation start. It attaches, and the
    heat cap of the new limit then binds while min stays feasible."""
    scan = Scan(nch=16, nrg=1, nviews=600, phantom=axis_ratio_phantom(1.3), seed=42)
    t.heat_commits = []
    t.start(wide_limits(**HEAT_VALUES), scan)
    first = 50
    t.play(packets(scan.views(0, first)))

    # the heat the model reaches at view 599, plus the margin and 40 views
    # of heat at the request, below which the check must never fail
    probe = copy.deepcopy(t.block)
    for words in scan.views(first, 600 - first):
        probe.packet(words)
    margin = heat_margin(t.block.regs)
    limit = probe.hist.h + margin + 40 * t.block.static.heat_of(HEAT_VALUES["MA_REF"])
    heat_commit(t, limit, first, "attached")
    t.play(packets(scan.views(first, 900)))
    assert not t.block.heat_refusals
    assert [f["seq"] for f in t.frames if f["flags"] & FLG_COMMIT] == [600]
    assert max(f["heat"] for f in t.frames[:600]) + margin < limit
    capped = [f for f in t.frames[600:] if f["setpoint"] < 8000]
    assert capped, "heat cap of the new limit never bound"
    assert max(f["heat"] for f in t.frames) <= limit
    t.read("COMMIT_COUNT", 1)
    t.read("VAL_RESULT", t.block.val_result)
    t.read("INT_STATUS", R.INT_COMMIT_DONE, R.INT_COMMIT_DONE | R.INT_COMMIT_REF)
    t.case.cmd("check_safe", 0)
    commit_heat_expect(t)
    t.finish()


def case_commit_heat_late(t):
    """A commit whose limit the heat itself never exceeds before the
    rotation start. The heat plus the margin first exceeds it six records
    ahead of the rotation-start view, after about 540 views armed, so only
    the margin refuses the commit. A commit of the same limit is then
    refused at its validation, and one of a higher limit attaches."""
    scan = Scan(nch=16, nrg=1, nviews=600, phantom=axis_ratio_phantom(1.3), seed=43)
    t.heat_commits = []
    t.start(wide_limits(**HEAT_VALUES), scan)
    first = 50
    t.play(packets(scan.views(0, first)))

    probe = copy.deepcopy(t.block)
    heats = []
    for words in scan.views(first, 600 - first):
        probe.packet(words)
        heats.append(probe.hist.h)
    margin = heat_margin(t.block.regs)
    cross = 600 - 6
    limit = heats[cross - first] + margin - 1
    assert heats[cross - first - 1] + margin <= limit < heats[-1] + margin
    assert heats[-1] <= limit
    heat_commit(t, limit, first, "heat_refused")
    t.play(packets(scan.views(first, 600 - first)))
    assert [r["seq"] for r in t.block.heat_refusals] == [cross]
    expect_heat_refusal(t)

    # the same limit is refused at once, a higher one attaches
    t.write("HEAT_LIMIT", limit)
    t.command(R.CMD_COMMIT)
    t.case.poll(R.REGS["STATUS"], 0, R.ST_VBUSY, 200)
    assert t.block.arm_commit(t.block.seq) == R.REF_HEAT_BELOW
    t.read("VAL_RESULT", t.block.val_result)
    t.read("STATUS", 0, R.ST_ARMED)
    t.write("INT_STATUS", R.INT_COMMIT_REF)
    t.heat_commits.append({"margin": margin, "limit": limit,
                           "in_force": t.block.limit_in_force, "outcome": "refused"})
    heat_commit(t, 2 * limit, 600, "attached")
    t.play(packets(scan.views(600, 650)))
    t.read("COMMIT_COUNT", 1)
    assert [f["seq"] for f in t.frames if f["flags"] & FLG_COMMIT] == [600]
    t.case.cmd("check_safe", 0)
    commit_heat_expect(t)
    t.finish()


KEEP_VALUES = dict(NVIEWS=600, MA_REF=8000, GAMMA=0, HEAT_KCOOL=int(0.002 * 2 ** 32),
                   HEAT_KHEAT=3, HEAT_SHIFT=4, HEAT_INIT=10_000_000, HEAT_LIMIT=40_000_000,
                   FALLBACK=320, VIEW_PERIOD=1 << 23)


def commit_changes(t, changes, outcome, reasons=0):
    """COMMIT of the shadow writes ``changes`` after every frame so far,
    listed for the cycle-by-cycle heat check."""
    for name, value in changes.items():
        t.write(name, value)
    t.command(R.CMD_COMMIT)
    t.case.poll(R.REGS["STATUS"], 0, R.ST_VBUSY, 200)
    got = t.block.arm_commit(t.block.seq)
    assert got == reasons, "model validation 0x%x, case expects 0x%x" % (got, reasons)
    t.read("VAL_RESULT", t.block.val_result, 0x3FFFF)
    t.read("STATUS", 0 if reasons else R.ST_ARMED, R.ST_ARMED)
    t.heat_commits.append({"margin": heat_margin(t.block.regs),
                           "limit": t.block.regs["HEAT_LIMIT"],
                           "in_force": t.block.limit_in_force, "outcome": outcome})


def clear_interrupt(t, cause):
    t.read("INT_STATUS", cause, R.INT_COMMIT_DONE | R.INT_COMMIT_REF)
    t.write("INT_STATUS", cause)
    t.case.cmd("wait_cycles", 2)
    t.case.cmd("check_irq", 0)


def case_commit_heat_keep(t):
    """Commits while the heat cap binds and the heat lies within the margin
    of the limit in force. A change of MA_REF alone attaches and the frames
    follow it. A limit lowered by 100,000 is refused. A raised limit is
    cancelled, and a smaller raise then attaches although the heat plus the
    margin exceeds it, so neither the cancelled nor the refused commit
    changed the limit in force. A return to the old limit is then refused."""
    scan = Scan(nch=16, nrg=1, nviews=600, phantom=axis_ratio_phantom(1.5), seed=44)
    limit = KEEP_VALUES["HEAT_LIMIT"]
    t.heat_commits = []
    t.start(wide_limits(**KEEP_VALUES), scan)
    t.play(packets(scan.views(0, 400)))
    margin = heat_margin(t.block.regs)
    assert t.frames[-1]["setpoint"] < 8000, "heat cap never bound"
    assert t.block.hist.h + margin > limit

    # MA_REF alone, attached at the rotation start
    commit_changes(t, {"MA_REF": 3500}, "attached")
    t.play(packets(scan.views(400, 300)))
    assert [f["seq"] for f in t.frames if f["flags"] & FLG_COMMIT] == [600]
    assert all(f["mareq"] == 3500 and f["setpoint"] == 3500 for f in t.frames[600:])
    assert max(f["heat"] for f in t.frames[600:]) <= limit
    assert min(f["heat"] for f in t.frames[600:]) + margin > limit
    t.read("COMMIT_COUNT", 1)
    clear_interrupt(t, R.INT_COMMIT_DONE)

    # a small decrease is refused
    commit_changes(t, {"HEAT_LIMIT": limit - 100_000}, "refused", R.REF_HEAT_BELOW)
    clear_interrupt(t, R.INT_COMMIT_REF)

    # a raise that is cancelled leaves the limit in force
    commit_changes(t, {"HEAT_LIMIT": limit + 5_000_000}, "cancelled")
    t.command(R.CMD_CANCEL)
    assert t.block.cancel_commit()
    t.read("STATUS", 0, R.ST_ARMED | R.ST_ATTACHED)
    raised = limit + 100_000
    assert t.block.hist.h + margin > raised
    commit_changes(t, {"HEAT_LIMIT": raised}, "attached")
    t.play(packets(scan.views(700, 550)))
    assert [f["seq"] for f in t.frames if f["flags"] & FLG_COMMIT] == [600, 1200]
    assert not t.block.heat_refusals and t.block.limit_in_force == raised
    t.read("COMMIT_COUNT", 2)
    clear_interrupt(t, R.INT_COMMIT_DONE)

    # the old limit is now a decrease
    commit_changes(t, {"HEAT_LIMIT": limit}, "refused", R.REF_HEAT_BELOW)
    clear_interrupt(t, R.INT_COMMIT_REF)
    t.play(packets(scan.views(1250, 50)))
    t.case.cmd("check_safe", 0)
    commit_heat_expect(t)
    t.finish()


def case_commit_budget(t):
    """A commit that raises the budget, attached at a rotation start while
    the budget cap binds, and a cancel refused once the commit is attached."""
    scan = Scan(nch=16, nrg=1, nviews=600, phantom=axis_ratio_phantom(1.3), seed=33)
    values = wide_limits(NVIEWS=600, MA_REF=4800, BUDGET=600 * 2000, FALLBACK=320)
    t.start(values, scan)
    t.play(packets(scan.views(0, 450)))
    t.write("BUDGET", 600 * 3000)
    t.command(R.CMD_COMMIT)
    t.case.poll(R.REGS["STATUS"], R.ST_ARMED, R.ST_ARMED | R.ST_VBUSY, 200)
    assert t.block.arm_commit(450) == 0
    before = len(t.frames)
    t.play(packets(scan.views(450, 150)))
    t.play(packets(scan.views(600, 1)), wait=False)
    t.case.poll(R.REGS["STATUS"], R.ST_ATTACHED, R.ST_ATTACHED, 100)
    t.command(R.CMD_CANCEL, err=1)
    t.case.cmd("wait_das")
    t.play(packets(scan.views(601, 400)))
    t.read("COMMIT_COUNT", 1)
    binding = [f for f in t.frames[before:] if f["setpoint"] < 4800]
    assert binding, "budget cap never bound"
    t.finish(check_budget=True)


def case_watchdog_idle(t):
    """Enable and clear with a DAS that never starts."""
    scan = Scan(nch=16, nrg=1, nviews=600, seed=34)
    period = 300
    t.reset()
    t.tables(scan.table(), 16, 1)
    t.configure(wide_limits(NVIEWS=600, VIEW_PERIOD=period))
    t.enable()
    t.safe_clear(mark=2)
    total = period + period // 2
    t.case.cmd("wait_cycles", total + 40)
    t.case.cmd("check_safe_rise", 2, total, 8)
    t.case.cmd("check_safe", 1)
    t.read("STATUS", R.ST_SAFE | (1 << (8 + 1)), R.ST_SAFE | 0xFF00)
    t.finish()


# ============================================================================
# Design review cases
# ============================================================================
def case_dr1_budget(t):
    scan = Scan(nch=16, nrg=1, nviews=1200, phantom=axis_ratio_phantom(1.0, major=120), seed=27)
    values = wide_limits(NVIEWS=1200, KV0_LIMITS=(12800 << 16) | 320, MA_REF=3200,
                         BUDGET=1920000, FALLBACK=320)
    t.start(values, scan)
    t.play(packets(scan.views(0, 1500)))
    t.case.cmd("check_safe", 0)
    t.finish(check_budget=True)


def case_dr7_heat(t):
    scan = Scan(nch=16, nrg=1, nviews=600, phantom=axis_ratio_phantom(1.5), seed=28)
    values = wide_limits(NVIEWS=600, MA_REF=8000, HEAT_KCOOL=int(0.002 * 2 ** 32), HEAT_KHEAT=3,
                         HEAT_SHIFT=4, HEAT_INIT=10_000_000, HEAT_LIMIT=40_000_000,
                         FALLBACK=320, VIEW_PERIOD=1 << 23)
    t.start(values, scan)
    t.play(packets(scan.views(0, 800)))
    t.case.cmd("check_safe", 0)
    assert min(f["setpoint"] for f in t.frames[400:]) < 8000, "heat cap never bound"
    # a change of kV clears budget and slew but keeps the heat
    t.disable()
    t.write("KV_SEL", 1)
    t.enable()
    t.read("HEAT_LIM", t.block.hist.h)
    t.play(packets(scan.views(800, 200)))
    t.finish()


def case_heat_cooling(t):
    """Cooling while disabled: one step every view period, then the heat cap
    of the next views starts from the cooled heat."""
    scan = Scan(nch=16, nrg=1, nviews=600, phantom=axis_ratio_phantom(1.5), seed=37)
    period = 1000
    values = wide_limits(NVIEWS=600, MA_REF=8000, HEAT_KCOOL=int(0.002 * 2 ** 32), HEAT_KHEAT=3,
                         HEAT_SHIFT=4, HEAT_INIT=39_000_000, HEAT_LIMIT=40_000_000,
                         FALLBACK=320, VIEW_PERIOD=period)
    t.start(values, scan)
    t.play(packets(scan.views(0, 300)))
    assert min(f["setpoint"] for f in t.frames[100:]) < 8000, "heat cap never bound"

    # five steps are due 1,000 to 5,000 cycles after the disable, none near 5,500
    t.disable(cooling_steps=5)
    t.case.cmd("wait_cycles", 5500)
    t.read("HEAT_LIM", t.block.hist.h)
    t.read("HEAT_CHK", t.block.hist.h)
    t.enable()
    t.safe_clear()
    t.play(packets(scan.views(300, 200)))
    t.finish()


def case_dr8_slew(t):
    scan = Scan(nch=16, nrg=1, nviews=600, phantom=axis_ratio_phantom(2.5, off_centre=(40, 0)),
                seed=29)
    values = wide_limits(NVIEWS=600, MA_REF=3200, GAMMA=0x8000, P_REF=0x3000, SLEW_UP=8,
                         SLEW_DOWN=6, FALLBACK=320)
    t.start(values, scan)
    t.play(packets(scan.views(0, 1300)))
    t.case.cmd("check_safe", 0)
    t.finish(check_slew=True)


def case_dr6_readback(t):
    scan = Scan(nch=16, nrg=1, nviews=600, phantom=axis_ratio_phantom(2.0), seed=30)
    d = 64
    values = wide_limits(NVIEWS=600, LOOKAHEAD=d, MA_REF=3200, GAMMA=0x8000, P_REF=0x3000,
                         LOOP_LATENCY=d - 1, RB_TOL=200, RB_COUNT=3, VIEW_PERIOD=20000)
    t.start(values, scan)
    t.case.cmd("gen_apply", d - 1)
    t.case.cmd("gen_lag", 4)
    t.play(packets(scan.views(0, 1300), idle=4))
    t.case.cmd("check_safe", 0)
    t.finish()


def case_disable_drain(t):
    """Disable while an accepted view is still arriving at 1,024 x 8."""
    nch, nrg = 1024, 8
    scan = Scan(nch=nch, nrg=nrg, nviews=600, phantom=axis_ratio_phantom(1.5), seed=31)
    values = wide_limits(GEOMETRY=(nrg << 16) | nch, NVIEWS=600, VIEW_PERIOD=20000)
    t.start(values, scan)
    t.play(packets(scan.views(0, 2)))
    t.play(packets(scan.views(2, 1)), wait=False)
    t.case.cmd("wait_cycles", 1000)
    t.disable()
    t.write("GEOMETRY", (1 << 16) | 512, err=1)
    t.case.cmd("apb_write", "%04x" % (R.GTAB_BASE + 4), "00004000", 1, -1)
    t.command(R.CMD_ENABLE)
    t.case.poll(R.REGS["STATUS"], 0, R.ST_VBUSY, 200)
    t.read("VAL_RESULT", (1 << 17) | R.REF_NOT_DRAINED, 0x3FFFF)
    t.read("STATUS", 0, R.ST_ENABLED)
    t.case.cmd("wait_das")
    t.case.cmd("wait_frames", 3, 20000)
    t.read("STATUS", R.ST_DRAINED, R.ST_DRAINED | R.ST_ENABLED)
    t.write("GEOMETRY", (1 << 16) | 512)
    t.finish()


def case_zref_bad_view(t):
    scan = Scan(nch=16, nrg=2, nviews=600, phantom=axis_ratio_phantom(1.5), couch_step=50,
                seed=32)
    ztab = {i: 0x2000 + 8 * i for i in range(0, 1000)}
    values = wide_limits(GEOMETRY=(2 << 16) | 16, NVIEWS=600, LOOKAHEAD=256, SCAN_MODE=1,
                         Z_ORIGIN=0, Z_SCALE=int(round(1 << 24) / 50.0))
    t.start(values, scan, ztab)
    pk = packets(scan.views(0, 40))
    pk[11].ctrl = "C"
    t.play(pk)
    if t.build["ZREF_ON"]:
        assert t.block.zref.dz == 50
    t.finish()


def case_random_regs(t, seed):
    rng = np.random.default_rng(seed)
    nch = int(rng.choice([16, 24, 40]))
    nrg = int(rng.integers(1, 3))
    n = int(rng.integers(300, 1200)) * 2 // 2 * 2
    n = max(600, min(4800, n))
    d = int(rng.integers(1, 40))
    kv = int(rng.integers(60, 141))
    lo = int(rng.integers(160, 800))
    hi = int(rng.integers(lo, 12800))
    fb = int(rng.integers(lo, hi + 1))
    values = wide_limits(
        GEOMETRY=(nrg << 16) | nch, NVIEWS=n, LOOKAHEAD=d, SCAN_MODE=int(rng.integers(0, 4)),
        KV_SEL=int(rng.integers(0, 4)),
        BHC_C1=int(rng.integers(0x3800, 0x4800)), BHC_C2=int(rng.integers(-300, 300)) & 0xFFFF,
        BHC_C3=int(rng.integers(-60, 60)) & 0xFFFF,
        MA_REF=int(rng.integers(800, 9000)), GAMMA=int(rng.integers(0, 0x9000)),
        P_REF=int(rng.integers(0x1000, 0x5000)), BLEND=int(rng.integers(0, 0x8001)),
        ORGAN_START=int(rng.integers(0, 1 << 20)), ORGAN_WIDTH=int(rng.integers(0, 1 << 19)),
        ORGAN_RAMP=int(rng.integers(0, 1 << 16)), ORGAN_FLOOR=int(rng.integers(0, 0x9000)),
        SLEW_UP=int(rng.integers(20, 2000)), SLEW_DOWN=int(rng.integers(20, 2000)),
        FALLBACK=fb, FIT_DET_FLOOR=int(rng.integers(0, 1 << 28)))
    sel = values["KV_SEL"]
    values["KV%d" % sel] = kv
    values["KV%d_LIMITS" % sel] = (hi << 16) | lo
    values["POWER_CAP"] = kv * int(rng.integers(max(fb, hi // 2), hi + 1))
    values["BUDGET"] = n * int(rng.integers(fb, hi + 1))
    ph = axis_ratio_phantom(float(rng.uniform(1.0, 2.5)), off_centre=(float(rng.uniform(-40, 40)), 0))
    scan = Scan(nch=nch, nrg=nrg, nviews=n, phantom=ph, seed=seed,
                couch_step=int(rng.integers(0, 200)))
    # a refused set first, then the set itself
    t.reset()
    t.tables(scan.table(), nch, nrg)
    bad = dict(values)
    bad["FALLBACK"] = lo - 1
    t.configure(bad)
    t.enable(expect_reasons=R.REF_FB_RANGE)
    t.read("INT_STATUS", R.INT_ENABLE_REF, R.INT_ENABLE_REF)
    t.configure(values)
    t.enable()
    t.safe_clear()
    t.play(packets(scan.views(0, n + n // 2)))
    t.finish(check_slew=True, check_budget=True)


def start_with_weight(t, values, scan, weight):
    """As ``Top.start``, with the opposite-view correction weight written
    before the enable. A build without the opposite view is not given the
    register."""
    t.reset()
    t.tables(scan.table(), scan.nch, scan.nrg)
    t.configure(values)
    if t.build["OPPOSITE_ON"]:
        t.write("OPP_WEIGHT", weight)
    t.write("INT_ENABLE", 0x3E)
    t.enable()
    t.safe_clear()


PREDICTION_RATIOS = [1.0, 1.5, 2.0, 2.5]
PREDICTION_CENTRES = [(0.0, 0.0), (34.0, -20.0), (-28.0, 28.0)]


def case_prediction(t):
    """Prediction target on ellipses of axis ratio 1.0 to 2.5, each centred
    and at two positions about 40 mm off the axis in different directions,
    1,200 views per rotation, lookahead 8, 64 channels. Each phantom must
    reach the target in the default build. The minimum build has no opposite
    view, and its figures are reported only."""
    prediction_scans(t, 64)


def case_prediction16(t):
    """The same phantoms on a detector of 16 channels, where the 9-channel
    boxcar spans more than half the field and its maximum jumps as the
    ellipse edges cross channels. The target is required as above."""
    prediction_scans(t, 16)


def prediction_values(nch, ma_ref=1600):
    """Registers of the prediction scans. The study of the prediction forms
    (prediction_study.py) uses the same values."""
    return wide_limits(GEOMETRY=(1 << 16) | nch, NVIEWS=1200, LOOKAHEAD=8, MA_REF=ma_ref,
                       GAMMA=0x8000, P_REF=0x3000, BLEND=0x8000,
                       KV0_LIMITS=(0xFFFF << 16) | 16, FALLBACK=16, VIEW_PERIOD=20000)


def prediction_scan(nch, i, ratio, centre, seed=None):
    """Scan i of the prediction phantoms, or another phantom with its own seed."""
    return Scan(nch=nch, nrg=1, nviews=1200, phantom=axis_ratio_phantom(ratio, off_centre=centre),
                seed=40 + i if seed is None else seed, angle_start=i * 77777)


def prediction_scans(t, nch):
    phantoms = [(ratio, centre) for ratio in PREDICTION_RATIOS for centre in PREDICTION_CENTRES]
    scans = [prediction_scan(nch, i, ratio, centre) for i, (ratio, centre) in enumerate(phantoms)]
    segments = [(ratio, centre, None) for ratio, centre in phantoms]
    play_prediction(t, prediction_values(nch), scans, segments)


def play_prediction(t, values, scans, segments):
    """One enable per scan, 1,800 views each. ``segments`` gives the ratio,
    centre and label of each scan for the check."""
    t.config["prediction"] = {"window": 600, "lookahead": 8, "limit": 0.05,
                              "required": 0.95 if t.build_name == "default" else None}
    start_with_weight(t, values, scans[0], 0x8000)
    t.config["segments"] = []
    for i, scan in enumerate(scans):
        if i:
            t.disable()
            t.enable()
        start = len(t.frames)
        t.play(packets(scan.views(0, 1800)))
        ratio, centre, text = segments[i]
        segment = [start, len(t.frames), ratio, list(centre), True]
        if text:
            segment.append({"phantom": text})
        t.config["segments"].append(segment)
    t.finish()


# Semi-axes along x and y (mm), centre (mm) and I0 of the 32-channel scans
PREDICTION32_PHANTOMS = [((150.0, 60.0), (34.0, -20.0), 1 << 20),
                         ((60.0, 150.0), (34.0, -20.0), 1 << 20),
                         ((150.0, 60.0), (-28.0, 28.0), 1 << 20),
                         ((60.0, 150.0), (-28.0, 28.0), 1 << 20),
                         ((170.0, 68.0), (34.0, -20.0), 1 << 20),
                         ((68.0, 170.0), (34.0, -20.0), 1 << 20),
                         ((170.0, 68.0), (-28.0, 28.0), 1 << 20),
                         ((68.0, 170.0), (-28.0, 28.0), 1 << 20)]


def ellipse_scan(nch, axes, centre, i0, seed, **scanner):
    """Scan of a water ellipse with the given semi-axes along x and y, from
    gantry angle 0. A longer y axis is the same ellipse turned by 90 degrees.
    ``scanner`` takes the ``spacing`` and ``header_i0`` of ``Scan``."""
    major = max(axes)
    phi = math.pi / 2 if axes[1] > axes[0] else 0.0
    phantom = axis_ratio_phantom(major / min(axes), major=major, off_centre=centre, phi=phi)
    return Scan(nch=nch, nrg=1, nviews=1200, phantom=phantom, seed=seed, i0=i0, **scanner)


def ellipse_label(axes, centre, i0):
    return "%g x %g mm at (%g, %g) mm, I0 2^%d" % (axes[0], axes[1], centre[0], centre[1],
                                                   i0.bit_length() - 1)


def case_prediction32(t):
    """Off-centre ellipses of ratio 2.5, semi-axes of 150 and 170 mm along
    either axis, at I0 of 2^20 on a detector of 32 channels, with a
    reference current of 200 mA. Each phantom must reach the target in the
    default build, as in ``case_prediction``."""
    scans = [ellipse_scan(32, axes, centre, i0, 300 + i)
             for i, (axes, centre, i0) in enumerate(PREDICTION32_PHANTOMS)]
    segments = [(max(axes) / min(axes), centre, ellipse_label(axes, centre, i0))
                for axes, centre, i0 in PREDICTION32_PHANTOMS]
    play_prediction(t, prediction_values(32, ma_ref=3200), scans, segments)


LONG_LOOKAHEADS = [8, 64, 128, 256]
LONG_WEIGHTS = [0x8000, 0]
LONG_PHANTOMS = [(1.0, (34.0, -20.0)), (1.5, (-28.0, 28.0)), (2.0, (0.0, 0.0)),
                 (2.5, (34.0, -20.0))]


def case_prediction_long(t):
    """Prediction at lookaheads of 8, 64, 128 and 256 views, each with the
    correction weight at 1.0 and at 0, on four of the ellipses of
    ``case_prediction`` with their seeds and start angles. Each scan runs
    1,200 + d views, so that exactly half a rotation is measured after the
    reference-only views. The target binds at d = 8 with the weight at 1.0
    only, and every other figure is reported."""
    t.case.cmd("timeout", 4_000_000)
    t.config["prediction"] = {"window": 600, "lookahead": 8, "limit": 0.05, "required": 0.95}
    scans = []
    views = []
    for ratio, centre in LONG_PHANTOMS:
        i = PREDICTION_RATIOS.index(ratio) * len(PREDICTION_CENTRES) + PREDICTION_CENTRES.index(centre)
        scan = Scan(nch=64, nrg=1, nviews=1200, phantom=axis_ratio_phantom(ratio, off_centre=centre),
                    seed=40 + i, angle_start=i * 77777)
        scans.append(scan)
        views.append(scan.views(0, 1200 + max(LONG_LOOKAHEADS)))

    values = wide_limits(GEOMETRY=(1 << 16) | 64, NVIEWS=1200, LOOKAHEAD=LONG_LOOKAHEADS[0],
                         MA_REF=1600, GAMMA=0x8000, P_REF=0x3000, BLEND=0x8000,
                         KV0_LIMITS=(0xFFFF << 16) | 16, FALLBACK=16, VIEW_PERIOD=20000)
    start_with_weight(t, values, scans[0], LONG_WEIGHTS[0])
    segments = []
    for d in LONG_LOOKAHEADS:
        for weight in LONG_WEIGHTS:
            if segments:
                t.disable()
                t.case.poll(R.REGS["STATUS"], R.ST_DRAINED, R.ST_DRAINED, 100)
                t.write("LOOKAHEAD", d)
                t.write("OPP_WEIGHT", weight)
                t.enable()
            required = d == 8 and weight == 0x8000
            for i, (ratio, centre) in enumerate(LONG_PHANTOMS):
                if i:
                    t.disable()
                    t.enable()
                start = len(t.frames)
                t.play(packets(views[i][:1200 + d]))
                setting = {"lookahead": d, "weight": weight, "list_misses": required}
                segments.append([start, len(t.frames), ratio, list(centre), required, setting])
    t.config["segments"] = segments
    t.finish()


def corrupted_view(words, scale=40):
    """A view whose samples are divided by ``scale`` after the CRC was formed,
    so its metric is far too high and its CRC fails."""
    out = list(words)
    for i in range(4, len(out) - 1):
        out[i] = max(out[i] // scale, 1)
    return out


def record_corrections(t):
    """Seq -> whether the model's fit applied the opposite-view correction."""
    log = {}
    fit = t.block.fit
    plain_record = fit.record

    def record(seq, *args):
        result = plain_record(seq, *args)
        log[seq] = fit.corrected
        return result
    fit.record = record
    return log


def correction_if_forced(t, k, w, d, weight):
    """The corrected opposite value of record k if the validity rule were
    ignored, from the metrics of the frames, which are in sequence order."""
    m = [f["metric"] for f in t.frames]
    return opp_corr.corrected(opp_corr.limit_weight(weight), m[k + d - w], m[k], m[k - w],
                              m[k - d], m[k - d - w])


def case_dr11_opposite(t):
    """DR-11. CRC-bad views whose samples are corrupted, and one framing
    error, each read by five later records in turn as the present record, a
    correction entry and the opposite entry, one pair at the ring wrap. Then a second scan whose first
    records after the reference-only period would read entries of the first
    scan, and a third with both weights above 1.0."""
    n, w, d = 600, 300, 8
    values = wide_limits(NVIEWS=n, LOOKAHEAD=d, MA_REF=1600, GAMMA=0x8000, P_REF=0x3000,
                         BLEND=0x8000, KV0_LIMITS=(0xFFFF << 16) | 16, FALLBACK=16,
                         VIEW_PERIOD=20000)
    first = Scan(nch=16, nrg=1, nviews=n, seed=61,
                 phantom=axis_ratio_phantom(2.0, off_centre=(30.0, -25.0)))
    start_with_weight(t, values, first, 0x8000)
    corrected = record_corrections(t)

    bad = [700, 1500, 2500, 4095, 4096]
    views = first.views(0, 4500)
    pk = packets(views)
    for j in bad:
        pk[j] = Packet(corrupted_view(views[j]))
    # a framing error with a good CRC over the corrupted samples
    body = corrupted_view(views[2500])[:-1]
    pk[2500] = Packet(body + [crc32_words(body)], ctrl="L", arg=3)
    t.play(pk)

    # each bad view, and each record that reads it, takes the plain opposite entry
    roles = {"present": 0, "recent": d, "opposite": w - d, "leaving": w, "older": w + d}
    assert t.frames[2500]["flags"] & FLG_FRAME_ERR
    for j in bad:
        assert t.frames[j]["flags"] & FLG_PRED_ONLY
        for role, offset in roles.items():
            k = j + offset
            if not t.build["OPPOSITE_ON"]:
                continue
            assert not corrected[k], "correction used at %d (%s entry bad)" % (k, role)
            if role == "opposite":
                assert not t.frames[k]["flags"] & FLG_OPP_USED
                continue
            plain = t.frames[k + d - w]["metric"]
            assert t.frames[k]["ppred"] == plain
            forced = correction_if_forced(t, k, w, d, 0x8000)
            assert abs(forced - plain) > 400, "bad entry at %d not seen at %d" % (j, k)
    if t.build["OPPOSITE_ON"]:
        touched = set(j + offset for j in bad for offset in roles.values())
        for j in bad:
            for k in (j - 1, j + w + d + 1):
                assert k in touched or corrected[k], "no correction at %d" % k

    # second scan: the first records after the reference-only period would
    # read the first scan's entries as k - d - W
    t.disable()
    t.write("BLEND", 0x5000)
    if t.build["OPPOSITE_ON"]:
        t.write("OPP_WEIGHT", 0xFFFF)
    t.enable()
    second = Scan(nch=16, nrg=1, nviews=n, seed=62,
                  phantom=axis_ratio_phantom(1.2, major=60.0, off_centre=(-25.0, 10.0)))
    base = len(t.frames)
    t.play(packets(second.views(0, 700)))
    if t.build["OPPOSITE_ON"]:
        for v in range(w, w + d):
            k = base + v
            assert t.frames[k]["flags"] & FLG_OPP_USED and not corrected[k]
            forced = correction_if_forced(t, k, w, d, 0x8000)
            assert abs(forced - t.frames[k + d - w]["metric"]) > 400
        assert corrected[base + w + d]

    # third scan: weights above 1.0 act as 1.0
    t.disable()
    t.write("BLEND", 0xC000)
    if t.build["OPPOSITE_ON"]:
        t.write("OPP_WEIGHT", 0x6000)
    t.enable()
    third = Scan(nch=16, nrg=1, nviews=n, seed=63, angle_start=123456,
                 phantom=axis_ratio_phantom(2.4, off_centre=(10.0, 35.0)))
    t.play(packets(third.views(0, 700)))
    t.finish()


def case_opposite_random(t, seed):
    """Opposite-view correction with drawn geometry, lookahead up to 256,
    both weights over their whole 16-bit range, scattered CRC-bad views with
    corrupted samples, and a commit that changes both weights."""
    rng = np.random.default_rng(seed)
    nch = int(rng.choice([16, 32, 64]))
    nrg = int(rng.integers(1, 3))
    n = int(rng.integers(300, 1201)) * 2
    d = int(rng.integers(1, 257))
    values = wide_limits(
        GEOMETRY=(nrg << 16) | nch, NVIEWS=n, LOOKAHEAD=d, MA_REF=1600, GAMMA=0x8000,
        P_REF=int(rng.integers(0x2000, 0x4000)), BLEND=int(rng.integers(0, 0x10000)),
        KV0_LIMITS=(0xFFFF << 16) | 16, FALLBACK=16, VIEW_PERIOD=20000)
    centre = (float(rng.uniform(-40, 40)), float(rng.uniform(-40, 40)))
    ph = axis_ratio_phantom(float(rng.uniform(1.0, 2.5)), off_centre=centre,
                            phi=float(rng.uniform(0, np.pi)))
    scan = Scan(nch=nch, nrg=nrg, nviews=n, phantom=ph, seed=seed, jitter=2,
                angle_start=int(rng.integers(0, 1 << 20)))
    start_with_weight(t, values, scan, int(rng.integers(0, 0x10000)))

    total = 2 * n + n // 2
    views = scan.views(0, total)
    pk = packets(views)
    for j in rng.choice(np.arange(1, total), size=total // 60, replace=False):
        pk[j] = Packet(corrupted_view(views[j], int(rng.integers(2, 60))))
    first = n + n // 4
    t.play(pk[:first])

    t.write("BLEND", int(rng.integers(0, 0x10000)))
    if t.build["OPPOSITE_ON"]:
        t.write("OPP_WEIGHT", int(rng.integers(0, 0x10000)))
    t.command(R.CMD_COMMIT)
    t.case.poll(R.REGS["STATUS"], R.ST_ARMED, R.ST_ARMED | R.ST_VBUSY, 200)
    assert t.block.arm_commit(first) == 0
    t.play(pk[first:])
    t.read("COMMIT_COUNT", 1)
    t.finish(check_slew=True, check_budget=True)


def flat_view(words, level):
    """The view with every sample at ``level`` and its CRC formed again."""
    body = words[:4] + [level] * (len(words) - 5)
    return body + [crc32_words(body)]


def case_opposite_limits(t):
    """Opposite-view correction at the limits of its arithmetic: flat views
    whose metric jumps between 0 and about 15.2, so the extrapolated odd part
    saturates both ways and the corrected value clamps at both ends. W = 2d,
    so the entry k - d is also the opposite entry. One scan per weight."""
    n, w, d = 600, 300, 150
    values = wide_limits(NVIEWS=n, LOOKAHEAD=d, MA_REF=1600, GAMMA=0x0800, P_REF=0x8000,
                         BLEND=0x8000, KV0_LIMITS=(0xFFFF << 16) | 16, FALLBACK=16,
                         VIEW_PERIOD=20000)
    scan = Scan(nch=16, nrg=1, nviews=n, seed=71)
    i0 = 1 << 22
    levels = [i0, i0 * 2, 1, 2, 40, 3000, 200000]
    rng = np.random.default_rng(71)
    start_with_weight(t, values, scan, 0x2000)
    first = True
    for weight in (0x2000, 0x0001, 0x7FFF, 0x8000):
        if not first:
            t.disable()
            if t.build["OPPOSITE_ON"]:
                t.write("OPP_WEIGHT", weight)
            t.enable()
        first = False
        views = scan.views(0, 760)
        pk = [Packet(flat_view(v, int(rng.choice(levels)))) for v in views]
        t.play(pk)
    if t.build["OPPOSITE_ON"]:
        m = [f["metric"] for f in t.frames]
        assert max(m) > 0xF000 and min(m) == 0
    t.finish()


def case_apb_map(t):
    """Register map seen from APB: feature bits, reset values, refusals,
    left-out registers, table read-back and the derived constants."""
    scan = Scan(nch=16, nrg=1, nviews=600, seed=36)
    build = t.build
    t.reset()
    feature = R.FEATURE_RELEASE | sum(1 << i for i, name in enumerate(R.FEATURE_BITS) if build[name])
    t.read("FEATURE", feature)
    t.read("STATUS", R.ST_FIRST | R.ST_SAFE | R.ST_DRAINED | (1 << (8 + 6)))
    for name in ("VAL_RESULT", "INT_STATUS", "INT_ENABLE", "SEQ", "COMMIT_COUNT", "EVT_DROPS",
                 "GEOMETRY", "NVIEWS", "MA_REF", "BUDGET", "DRV_PCAP_MA", "DRV_WINDOW"):
        t.read(name, 0)

    # refusals: read-only, unmapped, statistics range, strobe
    t.write("FEATURE", 0, err=1)
    t.write("STATUS", 0, err=1)
    t.read(0x1000, 0, err=1)
    t.read(0x0450, 0, err=1)
    t.read(0x0FFC, 0, err=1)
    t.case.cmd("apb_write", "%04x" % R.REGS["CMD"], "00000003", 1, -1)   # two commands
    t.case.cmd("apb_write", "%04x" % R.REGS["CMD"], "00000008", 1, -1)   # cancel, nothing armed

    # left-out features read as zero and ignore writes without an error; the
    # read-only registers of a present feature refuse them and read zero here
    for name, feat in sorted(R.FEATURE_OF.items()):
        if name in R.READ_ONLY:
            t.write(name, 0x1234, err=1 if build[feat] else 0)
            t.read(name, 0)
            continue
        t.write(name, 0x1234)
        t.read(name, 0x1234 & FIELD_MASKS.get(name, 0xFFFFFFFF) if build[feat] else 0)

    # tables
    t.case.cmd("apb_write", "%04x" % (R.GTAB_BASE + 4 * 5), "8123abcd", 0, -1)
    t.read(R.GTAB_BASE + 4 * 5, 0x8123ABCD)
    if build["ZREF_ON"]:
        t.case.cmd("apb_write", "%04x" % (R.ZTAB_BASE + 4 * 7), "ffff5678", 0, -1)
        t.read(R.ZTAB_BASE + 4 * 7, 0x5678)
    else:
        t.read(R.ZTAB_BASE + 4 * 7, 0, err=1)

    # derived constants after enable, static writes refused while enabled
    t.tables(scan.table(), 16, 1)
    values = wide_limits(NVIEWS=1000, KV0=110, POWER_CAP=110 * 4000 + 37, HEAT_KHEAT=3)
    t.configure(values)
    t.enable()
    t.read("DRV_PCAP_MA", 4000)
    recip = (1 << 40) // (110 * 3)
    t.read("DRV_HEAT_RECIP_LO", recip & 0xFFFFFFFF)
    t.read("DRV_HEAT_RECIP_HI", recip >> 32)
    t.read("DRV_NOM_INCR", (1 << 32) // 1000)
    t.read("DRV_WINDOW", 500)
    t.write("NVIEWS", 1200, err=1)
    t.read(R.GTAB_BASE, 0, err=1)
    t.write("MA_REF", 1234)
    t.read("MA_REF", 1234)
    t.read("STATUS", R.ST_ENABLED | R.ST_HIST_KEPT, R.ST_ENABLED | R.ST_HIST_KEPT | R.ST_FIRST)
    t.safe_clear()
    t.play(packets(scan.views(0, 20)))
    t.read("SEQ", (20 << 16) | 20)
    t.finish()


def case_short(t):
    """Sixteen channels, one row group and 48 views, small enough for the
    synthesized netlist."""
    ph = axis_ratio_phantom(1.8, off_centre=(20.0, -15.0), phi=0.3)
    scan = Scan(nch=16, nrg=1, nviews=600, phantom=ph, seed=16, jitter=3)
    values = wide_limits(NVIEWS=600, LOOKAHEAD=8, MA_REF=3200, GAMMA=0x6000, P_REF=0x3000,
                         BLEND=0x5000, FIT_DET_FLOOR=0)
    t.start(values, scan)
    t.play(packets(scan.views(0, 48), bubble=5))
    t.finish()


CASES = {
    "axial": case_axial,
    "helical": case_helical,
    "large": case_large,
    "errors": case_errors,
    "ring_wrap": case_ring_wrap,
    "lookahead_wrap": case_lookahead_wrap,
    "ack_deadline": case_ack_deadline,
    "safe_backward": case_safe_backward,
    "cap_fault": case_cap_fault,
    "safe_watchdog": case_safe_watchdog,
    "safe_readback": case_safe_readback,
    "halt_timeout": case_halt_timeout,
    "halt_disable": case_halt_disable,
    "drain_heat": case_drain_heat,
    "commit_heat": case_commit_heat,
    "commit_heat_pass": case_commit_heat_pass,
    "commit_heat_late": case_commit_heat_late,
    "commit_heat_keep": case_commit_heat_keep,
    "safe_ack": case_safe_ack,
    "safe_overflow": case_safe_overflow,
    "safe_queue": case_safe_queue,
    "safe_queue_gap": case_safe_queue_gap,
    "reset_traffic": case_reset_traffic,
    "enable_disable": case_enable_disable,
    "commit": case_commit,
    "commit_budget": case_commit_budget,
    "watchdog_idle": case_watchdog_idle,
    "dr1_budget": case_dr1_budget,
    "dr6_readback": case_dr6_readback,
    "dr7_heat": case_dr7_heat,
    "dr8_slew": case_dr8_slew,
    "heat_cooling": case_heat_cooling,
    "disable_drain": case_disable_drain,
    "zref_bad_view": case_zref_bad_view,
    "apb_map": case_apb_map,
    "random1": lambda t: case_random_regs(t, 101),
    "random2": lambda t: case_random_regs(t, 202),
    "random3": lambda t: case_random_regs(t, 303),
    "prediction": case_prediction,
    "prediction16": case_prediction16,
    "prediction32": case_prediction32,
    "prediction_long": case_prediction_long,
    "dr11_opposite": case_dr11_opposite,
    "opposite_random1": lambda t: case_opposite_random(t, 404),
    "opposite_random2": lambda t: case_opposite_random(t, 505),
    "opposite_limits": case_opposite_limits,
    "short": case_short,
}


from stats_cases import STATS_CASES  # noqa: E402

CASES.update(STATS_CASES)

from safe_cases import SAFE_CASES  # noqa: E402

CASES.update(SAFE_CASES)

from event_cases import EVENT_CASES  # noqa: E402

CASES.update(EVENT_CASES)

from ecg_cases import ECG_CASES  # noqa: E402

CASES.update(ECG_CASES)


def main():
    if len(sys.argv) != 4 or sys.argv[1] not in CASES or sys.argv[2] not in ("default", "minimum"):
        print("usage: cases.py CASE default|minimum FOLDER; cases: " + " ".join(sorted(CASES)))
        return 2
    name, build, folder = sys.argv[1:]
    top = Top(folder, build)
    top.config["case"] = name
    CASES[name](top)
    return 0


if __name__ == "__main__":
    sys.exit(main())
