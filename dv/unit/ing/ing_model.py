# ============================================================================
# ing_model.py : cycle reference model of the ingest unit
# ============================================================================
"""Reference model of mbt_ing, written from the ingest specification.

The model takes the per-cycle inputs of the unit and returns the log lines
that the testbench writes, with the same cycle numbers."""

import zlib

MIN_BEATS = 21
TOK_LAT = 6
SMP_WAIT = 5
REC_LAT = 1
LEN_MAX = 0xFFFF

KIND_I0, KIND_SAMPLE, KIND_CLOSE, KIND_END = 0, 1, 2, 3
EVT_CRC_FAIL, EVT_FRAME_ERR, EVT_RUNT = 0x01, 0x02, 0x03
FLG_PRED_ONLY, FLG_CRC_BAD, FLG_FRAME_ERR = 0, 6, 7
REC_SEQ, REC_VIEW, REC_ANGLE, REC_COUCH, REC_FLAGS = 0, 16, 80, 152, 280

NONE, CAND, SKIP, CUT = range(4)


def crc_step(crc, word):
    """Register after absorbing one word, from zlib alone."""
    data = (word & 0xFFFFFFFF).to_bytes(4, "little")
    return (~zlib.crc32(data, (~crc) & 0xFFFFFFFF)) & 0xFFFFFFFF


def correct(raw, word):
    offset = (word >> 16) & 0x7FFF
    gain = word & 0xFFFF
    d = max(raw - offset, 0)
    q = (d * gain + (1 << 13)) >> 14
    return min(max(q, 1), (1 << 24) - 1)


class Inputs:
    __slots__ = ("rst", "en", "to", "tv", "tl", "td", "req", "we", "addr",
                 "wdata", "nch", "nrg")

    def __init__(self, rst=1, en=0, to=0, tv=0, tl=0, td=0, req=0, we=0,
                 addr=0, wdata=0, nch=16, nrg=1):
        self.rst, self.en, self.to, self.tv, self.tl = rst, en, to, tv, tl
        self.td, self.req, self.we, self.addr = td, req, we, addr
        self.wdata, self.nch, self.nrg = wdata, nch, nrg


class IngModel:
    def __init__(self):
        self.table = {}
        self.lines = []
        self.reset_state()

    def reset_state(self):
        self.cls = NONE
        self.length = 0
        self.crc = 0xFFFFFFFF
        self.hdr = [0, 0, 0]
        self.seq = 0
        self.pend = None
        self.busy = 0
        self.rdata = 0
        self.rd_pipe = []
        self.tokens = []  # current reset epoch: (slot, kind, value, bad, ch, rg)

    # ------------------------------------------------------------------
    # Framing, one cycle
    # ------------------------------------------------------------------
    def step(self, k, x):
        out = []
        if not x.rst:
            if self.cls is not None:
                self.flush_epoch(k)
                self.lines = [l for l in self.lines if int(l.split()[1]) < k]
            self.reset_state()
            self.cls = None  # reset held, nothing in flight
            return out
        if self.cls is None:
            self.cls = NONE
        n = x.nch * x.nrg
        trailer = 4 + n
        token = None
        end = None  # (accepted, flags, evt)

        if self.pend is not None:
            token = (self.pend, 0, 0, 0, 0)
            self.pend = None

        timeout = x.to and self.cls == CAND
        if timeout:
            ln = self.length
            runt = ln < MIN_BEATS
            if self.length <= trailer:
                token = (KIND_END if runt else KIND_CLOSE, 0, 0, 0, 0)
            end = self.judge(k, runt, True, None, ln, x)
            self.cls = NONE if (x.tv and x.tl) else CUT
            self.length = 0
        elif x.tv:
            if self.cls == NONE:
                self.cls = CAND if x.en else SKIP
                self.length = 0
                self.crc = 0xFFFFFFFF
            if self.cls == CAND:
                pos = self.length
                if pos < 4:
                    if pos == 0:
                        self.hdr = [x.td, 0, 0]
                    elif pos == 1:
                        self.hdr[1] = x.td & 0xFFFFF
                    elif pos == 2:
                        self.hdr[2] = x.td
                    else:
                        token = (KIND_I0, x.td & 0xFFFFFF, 0, 0, 0)
                    self.crc = crc_step(self.crc, x.td)
                elif pos < trailer:
                    s = pos - 4
                    ch, rg = s % x.nch, s // x.nch
                    word = self.table.get(rg * 1024 + ch)
                    if word is None:
                        raise RuntimeError("cycle %d reads unwritten table word" % k)
                    assert not x.req, "cycle %d: table request meets a sample read" % k
                    token = (KIND_SAMPLE, correct(x.td & 0xFFFFFF, word),
                             (word >> 31) & 1, ch, rg)
                    self.crc = crc_step(self.crc, x.td)
                elif pos == trailer:
                    token = (KIND_CLOSE, 0, 0, 0, 0)
                self.length = min(self.length + 1, LEN_MAX)
                if x.tl:
                    ln = self.length
                    runt = ln < MIN_BEATS
                    end = self.judge(k, runt, pos != trailer,
                                     x.td if pos == trailer else None, ln, x)
                    if pos < trailer:
                        self.pend = KIND_END if runt else KIND_CLOSE
                    self.cls = NONE
                    self.length = 0
            else:
                if x.tl:
                    if self.cls == SKIP and x.en:
                        out.append("K %d" % (k + REC_LAT))
                    self.cls = NONE

        if token is not None:
            self.tokens.append((k,) + token)

        # table port: reads see the table before a write of the same cycle
        if x.req:
            if x.we:
                self.table[x.addr] = x.wdata
            else:
                self.rd_pipe.append((k + 2, self.table.get(x.addr, 0)))
        self.busy = 1 if self.cls == CAND else 0
        return out

    def judge(self, k, runt, frame_err, trailer_word, ln, x):
        seq = self.seq
        if runt:
            self.lines.append("E %d %02x %04x %08x" % (k + REC_LAT, EVT_RUNT, seq, ln))
            return
        crc_bad = (not frame_err) and trailer_word != ((~self.crc) & 0xFFFFFFFF)
        flags = 0
        if frame_err:
            flags |= (1 << FLG_FRAME_ERR) | (1 << FLG_PRED_ONLY)
            self.lines.append("E %d %02x %04x %08x" % (k + REC_LAT, EVT_FRAME_ERR, seq, ln))
        elif crc_bad:
            flags |= (1 << FLG_CRC_BAD) | (1 << FLG_PRED_ONLY)
            self.lines.append("E %d %02x %04x %08x" % (k + REC_LAT, EVT_CRC_FAIL, seq, trailer_word))
        rec = ((seq << REC_SEQ) | (self.hdr[0] << REC_VIEW) | (self.hdr[1] << REC_ANGLE)
               | (self.hdr[2] << REC_COUCH) | (flags << REC_FLAGS))
        self.lines.append("R %d %074x" % (k + REC_LAT, rec))
        self.seq = (self.seq + 1) & 0xFFFF

    # ------------------------------------------------------------------
    # Sample stream of one reset epoch
    # ------------------------------------------------------------------
    def flush_epoch(self, reset_cycle):
        toks = self.tokens
        left = None  # (value, good) of the previous sample
        prev = 1
        for i, (slot, kind, value, bad, ch, rg) in enumerate(toks):
            if kind == KIND_SAMPLE:
                nxt = toks[i + 1] if i + 1 < len(toks) else None
                if nxt is None:
                    continue  # cut by reset while waiting
                when = nxt[0] + SMP_WAIT
                outv = value
                if bad:
                    lok = ch != 0 and left is not None and left[1]
                    rok = nxt[1] == KIND_SAMPLE and nxt[5] == rg and not nxt[3]
                    if lok and rok:
                        outv = (left[0] + nxt[2] + 1) >> 1
                    elif lok:
                        outv = left[0]
                    elif rok:
                        outv = nxt[2]
                    else:
                        outv = prev
                left = (value, not bad)
                prev = outv
                line = (when, "S %d %d %06x %d %d" % (when, KIND_SAMPLE, outv, ch, rg))
            elif kind == KIND_I0:
                prev = value if value else 1
                when = slot + TOK_LAT
                line = (when, "S %d %d %06x 0 0" % (when, KIND_I0, value))
            elif kind == KIND_CLOSE:
                when = slot + TOK_LAT
                line = (when, "S %d %d %06x 0 0" % (when, KIND_CLOSE, 0))
            else:
                continue
            if reset_cycle is None or when < reset_cycle:
                self.lines.append(line[1])
        self.tokens = []

    # ------------------------------------------------------------------
    # Whole run
    # ------------------------------------------------------------------
    def run(self, stim, log_from=2):
        state_lines = []
        last = None
        for k, x in enumerate(stim):
            # registered state seen in cycle k is the state after cycle k-1
            if k >= log_from:
                while self.rd_pipe and self.rd_pipe[0][0] <= k:
                    self.rdata = self.rd_pipe.pop(0)[1]
                now = (self.busy, self.seq, self.rdata) if x.rst else (0, 0, 0)
                if not x.rst:
                    self.rd_pipe = []
                    self.rdata = 0
                names = ("B %d %d", "Q %d %04x", "G %d %08x")
                for j in range(3):
                    if last is None or now[j] != last[j]:
                        state_lines.append(names[j] % (k, now[j]))
                last = now
            extra = self.step(k, x)
            self.lines.extend(extra)
        self.flush_epoch(None)
        return self.lines + state_lines


def sort_key(line):
    parts = line.split()
    return (int(parts[1]), parts[0], line)


def compare(expected, actual, limit=20):
    exp = sorted(expected, key=sort_key)
    act = sorted(actual, key=sort_key)
    errors = []
    if exp != act:
        es, as_ = set(exp), set(act)
        missing = [l for l in exp if l not in as_]
        extra = [l for l in act if l not in es]
        for l in missing[:limit]:
            errors.append("expected, not seen: " + l)
        for l in extra[:limit]:
            errors.append("seen, not expected: " + l)
        if not errors:
            errors.append("line multiplicity differs")
    return errors
