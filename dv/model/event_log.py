# ============================================================================
# event_log.py : event log and safe state read back through APB
# ============================================================================
"""Checks the event log that software popped during a run against the rules
of the checker's events (checker section 10.9.7) and the register unit's
event FIFO (registers section 11.8), from the APB and safe-state trace that
the testbench writes (``apb_trace.txt``).

Trace lines, cycles counted as the testbench counts them:

====================================  ==========================================
Line                                  Meaning
====================================  ==========================================
``X cycle``                           ``mbt_rst_n`` released
``A decision write addr data err``    an APB transfer, write or read data
``S cycle value``                     ``mbt_safe_state`` from this cycle on
``M cycle quiet``, ``quiet_end``      a quiet check of the testbench
====================================  ==========================================
"""

import os

import regs as R

CHECKER_CODES = (R.EVT_SAFE_ENTRY, R.EVT_SAFE_CLEAR, R.EVT_CHK_FAIL)
CAUSE_CAP = 0
CAUSE_RESET = 6
CAUSE_BITS = 0x3F
QUIET_READS = ["EVT_STATUS", "EVT_DROPS", "INT_STATUS", "STATUS", "EVT_HEAD"]
NAMES = {R.EVT_SAFE_ENTRY: "SAFE_ENTRY", R.EVT_SAFE_CLEAR: "SAFE_CLEAR",
         R.EVT_CHK_FAIL: "CHK_FAIL"}


class Epoch:
    """Everything between one release of reset and the next."""

    def __init__(self, start):
        self.start = start
        self.accesses = []
        self.safe = [(start, 1)]
        self.quiet = []

    def safe_at(self, cycle):
        value = 1
        for at, v in self.safe:
            if at > cycle:
                break
            value = v
        return value


def read_trace(path, fail):
    epochs = []
    open_quiet = None
    for number, line in enumerate(open(path), 1):
        words = line.split()
        if not words:
            continue
        kind = words[0]
        try:
            if kind == "X":
                epochs.append(Epoch(int(words[1])))
            elif not epochs:
                fail("apb_trace.txt line %d before the first reset" % number)
            elif kind == "A":
                epochs[-1].accesses.append({"cycle": int(words[1]), "write": words[2] == "1",
                                            "addr": int(words[3], 16), "data": int(words[4], 16),
                                            "err": words[5] == "1"})
            elif kind == "S":
                epochs[-1].safe.append((int(words[1]), int(words[2])))
            elif kind == "M" and words[2] == "quiet":
                open_quiet = {"first": len(epochs[-1].accesses)}
            elif kind == "M" and words[2] == "quiet_end" and open_quiet is not None:
                open_quiet["last"] = len(epochs[-1].accesses)
                epochs[-1].quiet.append(open_quiet)
                open_quiet = None
            else:
                fail("apb_trace.txt line %d not understood: %s" % (number, line.strip()))
        except (IndexError, ValueError):
            fail("apb_trace.txt line %d not understood: %s" % (number, line.strip()))
    if open_quiet is not None:
        fail("a quiet check without its end in apb_trace.txt")
    return epochs


def pops(epoch, fail):
    """Events popped, each with the index of its EVT_DATA read. EVT_DATA may
    only follow a valid EVT_HEAD, or its event would go unseen."""
    out = []
    head = None
    for index, a in enumerate(epoch.accesses):
        if a["write"] or a["err"]:
            continue
        if a["addr"] == R.REGS["EVT_HEAD"]:
            head = a["data"]
        elif a["addr"] == R.REGS["EVT_DATA"]:
            if head is None or not head >> 31:
                fail("cycle %d: EVT_DATA read without a valid EVT_HEAD before it" % a["cycle"])
            else:
                out.append({"index": index, "cycle": a["cycle"], "code": head & 0xFF,
                            "seq": (head >> 8) & 0xFFFF, "data": a["data"]})
            head = None
    return out


def clears(epoch):
    """SAFE_CLEAR commands that took effect, with their pulse cycle (the cycle
    after the decision) and the safe state in that cycle and the next."""
    out = []
    for index, a in enumerate(epoch.accesses):
        if a["write"] and a["addr"] == R.REGS["CMD"] and a["data"] == R.CMD_SAFE_CLEAR \
                and not a["err"]:
            pulse = a["cycle"] + 1
            out.append({"index": index, "pulse": pulse, "found": epoch.safe_at(pulse),
                        "kept": epoch.safe_at(pulse + 1)})
    return out


def describe(event):
    return "%s seq %d data %08x" % (NAMES.get(event["code"], "code %02x" % event["code"]),
                                    event["seq"], event["data"])


def replay(events, fail):
    """Cause set in the log after each checker event, from the reset cause
    on."""
    causes = 1 << CAUSE_RESET
    after = []
    last_seq = None
    for position, e in enumerate(events):
        code, data = e["code"], e["data"]
        where = "event %d of the checker (%s, popped in cycle %d)" % (position, describe(e),
                                                                     e["cycle"])
        if last_seq is not None and e["seq"] < last_seq:
            fail("%s: sequence field below the %d of the event before" % (where, last_seq))
        last_seq = e["seq"]
        if code == R.EVT_SAFE_ENTRY:
            if data == 0 or data & ~CAUSE_BITS:
                fail("%s: cause bits %02x, expected new bits among 5:0" % (where, data))
            if data & causes:
                fail("%s: bits %02x already set in the log" % (where, data & causes))
            causes |= data
        elif code == R.EVT_SAFE_CLEAR:
            if data != causes or not data:
                fail("%s: clears %02x, the log holds %02x" % (where, data, causes))
            causes = 0
        elif code == R.EVT_CHK_FAIL:
            following = events[position + 1] if position + 1 < len(events) else None
            if not causes >> CAUSE_CAP & 1 and (
                    following is None or following["code"] != R.EVT_SAFE_ENTRY
                    or not following["data"] >> CAUSE_CAP & 1):
                fail("%s: not followed by its safe entry of CAP" % where)
        after.append(causes)
    return after


def check(folder, config, fail):
    """The log of the last reset epoch against the rules, and each quiet
    check against the registers read in it. ``config['event_log']`` gives
    the number of quiet checks and the least number of clears that must find
    the block in safe state."""
    setup = config["event_log"]
    path = os.path.join(folder, "apb_trace.txt")
    if not os.path.exists(path):
        fail("no apb_trace.txt")
        return
    epochs = read_trace(path, fail)
    if not epochs:
        fail("apb_trace.txt holds no reset")
        return
    epoch = epochs[-1]
    popped = pops(epoch, fail)
    checker = [e for e in popped if e["code"] in CHECKER_CODES]
    # A drop makes every later replay step fail, so the quiet checks, which
    # name the drop, are reported first.
    replay_failures = []
    causes_after = replay(checker, replay_failures.append)
    issued = clears(epoch)
    if len(epoch.quiet) != setup["quiet_checks"]:
        fail("%d quiet checks in the trace, the case runs %d" % (len(epoch.quiet),
                                                                 setup["quiet_checks"]))
    found = []
    logged = []
    for number, block in enumerate(epoch.quiet):
        accesses = epoch.accesses[block["first"]:block["last"]]
        reads = [a for a in accesses if not a["write"]]
        tail = reads[-len(QUIET_READS):]
        if [a["addr"] for a in tail] != [R.REGS[name] for name in QUIET_READS]:
            fail("quiet check %d: reads %s" % (number, [hex(a["addr"]) for a in tail]))
            continue
        value = {name: a["data"] for name, a in zip(QUIET_READS, tail)}
        status_index = block["first"] + accesses.index(tail[QUIET_READS.index("STATUS")])
        label = "quiet check %d (cycle %d)" % (number, tail[0]["cycle"])

        # drained, nothing dropped, nothing arriving
        if value["EVT_DROPS"]:
            fail("%s: EVT_DROPS %d" % (label, value["EVT_DROPS"]))
        if value["INT_STATUS"] & R.INT_EVT_OVERFLOW or value["EVT_STATUS"] & 0x100:
            fail("%s: event overflow flagged, INT_STATUS %02x EVT_STATUS %03x" % (
                label, value["INT_STATUS"], value["EVT_STATUS"]))
        if value["EVT_STATUS"] & 0x3F or value["EVT_HEAD"] >> 31:
            fail("%s: log not quiet, EVT_STATUS %03x and EVT_HEAD %08x after the drain" % (
                label, value["EVT_STATUS"], value["EVT_HEAD"]))

        # the log up to here against STATUS
        count = sum(1 for e in checker if e["index"] < status_index)
        causes = causes_after[count - 1] if count else 1 << CAUSE_RESET
        status = value["STATUS"]
        if (status >> 8) & 0xFF != causes or bool(status & R.ST_SAFE) != bool(causes):
            fail("%s: the log leaves causes %02x, STATUS %08x (SAFE %d, CAUSE %02x)" % (
                label, causes, status, bool(status & R.ST_SAFE), (status >> 8) & 0xFF))

        # one SAFE_CLEAR for each clear that found the block in safe state
        found = [c for c in issued if c["index"] < block["first"] and c["found"]]
        logged = [i for i in range(count) if checker[i]["code"] == R.EVT_SAFE_CLEAR]
        if len(logged) != len(found):
            fail("%s: %d SAFE_CLEAR events, %d clears found the block in safe state" % (
                label, len(logged), len(found)))

    for text in replay_failures:
        fail(text)

    # a clear that a cause of its own cycle overrides is followed by that
    # cause's SAFE_ENTRY, which joins the queue behind it
    for clear, position in zip(found, logged):
        after = checker[position + 1] if position + 1 < len(checker) else None
        if clear["kept"] and (after is None or after["code"] != R.EVT_SAFE_ENTRY):
            fail("the clear of cycle %d kept safe state, next checker event %s" % (
                clear["pulse"], "none" if after is None else describe(after)))

    # the FIFO itself must never fill, so that a drop points at a source queue
    counts = [a["data"] & 0x3F for a in epoch.accesses
              if not a["write"] and not a["err"] and a["addr"] == R.REGS["EVT_STATUS"]]
    largest = max(counts) if counts else 0
    if largest >= R.EVT_FIFO_DEPTH:
        fail("the event FIFO held %d events, the case pops too slowly" % largest)

    entries = sum(1 for e in checker if e["code"] == R.EVT_SAFE_ENTRY)
    print("event log: %d events popped, %d of the checker (%d SAFE_ENTRY), %d clears issued, "
          "%d found the block in safe state, %d of them kept by a cause of their cycle, "
          "largest FIFO count read %d" % (
              len(popped), len(checker), entries, len(issued), len(found),
              sum(1 for c in found if c["kept"]), largest))
    if len(found) < setup["least_clears"]:
        fail("only %d clears found the block in safe state, the case needs %d" % (
            len(found), setup["least_clears"]))
