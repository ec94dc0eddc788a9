# ============================================================================
# tbfiles.py : stimulus and expectation files for the testbench
# ============================================================================
"""Files that the top-level testbench reads from its case folder.

``script.txt`` is the command list run by the testbench, one command a line.
A view file holds packets, each a line ``V ctrl arg idle bubble seq mark``,
its beats in hex, one a line, and a closing ``E``. The DAS applies ``ctrl``
as it loads the packet:

====  =========================================================
ctrl  Packet sent
====  =========================================================
N     as written
C     with bit 0 of the CRC word inverted
T     cut to ``arg`` beats, TLAST on the last one
L     lengthened by ``arg`` filler beats before TLAST
H     the first ``arg`` beats, no TLAST, then the DAS halts
B     angle stepped back by ``arg`` counts, CRC formed again
====  =========================================================

``idle`` is the number of idle cycles before the first beat, ``bubble`` the
percentage of later beats preceded by one idle cycle. ``seq`` is the sequence
number the view is expected to take (-1 when it takes none) and ``mark`` a
testbench mark set on the packet's last beat (-1 for none). A packet placed
against two earlier marks carries them as two more fields, ``cal_last
cal_first``, and the DAS then waits ``idle`` plus the cycles from the first
mark to the second (``idle`` may then be negative). A packet placed in a
given cycle carries two fields more, ``at_mark at_offset``, after the
calibration fields (-1 -1 when unused), and its first beat is offered in
cycle ``at_mark + at_offset``.

``expected.txt`` starts with ``P fallback deadline`` and lists one frame a
line as ``F <32 hex digits> <mode>``, mode X for a byte-exact comparison and
S for a comparison of sequence and target only.
"""

import os

from packets import MASK32


class Packet:
    """One packet as the DAS will send it."""

    def __init__(self, words, ctrl="N", arg=0, idle=0, bubble=0, seq=-1, mark=-1,
                 calibration=None, at=None):
        self.words = list(words)
        self.ctrl = ctrl
        self.arg = arg
        self.idle = idle
        self.bubble = bubble
        self.seq = seq
        self.mark = mark
        self.calibration = calibration
        self.at = at

    def sent_beats(self):
        """The beats that reach the port, as the DAS applies ``ctrl``."""
        from packets import crc32_words
        words = list(self.words)
        if self.ctrl == "C":
            words[-1] ^= 1
        elif self.ctrl == "B":
            words[1] = (words[1] - self.arg) & 0xFFFFF
            words[-1] = crc32_words(words[:-1])
        elif self.ctrl in ("T", "H"):
            words = words[: self.arg]
        elif self.ctrl == "L":
            words = words + [(0xA5A50000 | i) & MASK32 for i in range(self.arg)]
        return words

    def has_tlast(self):
        """A halted packet ends at the view timeout with the beats sent, so it
        is judged like a packet of that length."""
        return True


def write_views(path, packets):
    with open(path, "w") as f:
        for p in packets:
            line = "V %s %d %d %d %d %d" % (p.ctrl, p.arg, p.idle, p.bubble, p.seq, p.mark)
            if p.calibration is not None or p.at is not None:
                line += " %d %d" % (p.calibration or (-1, -1))
            if p.at is not None:
                line += " %d %d" % p.at
            f.write(line + "\n")
            f.write("".join("%08x\n" % (w & MASK32) for w in p.words))
            f.write("E\n")


def write_expected(path, frames, fallback, deadline):
    """``frames`` is a list of (16 bytes, mode)."""
    with open(path, "w") as f:
        f.write("P %d %d\n" % (fallback, deadline))
        for data, mode in frames:
            f.write("F %s %s\n" % (bytes(data).hex(), mode))


class Case:
    """Collects a case's script and files and writes them to a folder."""

    def __init__(self, out_dir):
        self.out_dir = out_dir
        self.lines = []
        os.makedirs(out_dir, exist_ok=True)

    def cmd(self, *words):
        self.lines.append(" ".join(str(w) for w in words))

    def write(self, *words):
        self.cmd("apb_write", "%04x" % words[0], "%08x" % (words[1] & MASK32),
                 *(words[2:] if len(words) > 2 else ()))

    def read(self, addr, value, mask=MASK32, err=0):
        self.cmd("apb_read", "%04x" % addr, "%08x" % (value & MASK32), "%08x" % mask, err)

    def poll(self, addr, value, mask=MASK32, tries=100):
        self.cmd("apb_poll", "%04x" % addr, "%08x" % (value & MASK32), "%08x" % mask, tries)

    def views(self, name, packets):
        write_views(os.path.join(self.out_dir, name), packets)
        self.cmd("das_load", name)

    def expect(self, name, frames, fallback, deadline):
        write_expected(os.path.join(self.out_dir, name), frames, fallback, deadline)
        self.cmd("expect", name)

    def finish(self):
        self.cmd("end")
        with open(os.path.join(self.out_dir, "script.txt"), "w") as f:
            f.write("\n".join(self.lines) + "\n")
