# ============================================================================
# safe_timing.py : safe-state cycles and record stages in time
# ============================================================================
"""Where timing decides the safe-state outcome of a record, a case places
every safe entry, every clear and every record in cycles, and the model reads
the outcome from this timeline.

Cycles are counted as the testbench counts them at the ports. A record that
leaves the checker in cycle r was in the limiter's loop stage s5 in r - 9,
entered the checker in r - 6 and was in stage c3 in r - 3. Its frame starts
in r + 1 on an idle link. A COMMIT record's fallback is loaded at the edge
that ends its entry cycle.
"""

LOOP_TO_LEAVE = 9
ENTRY_TO_LEAVE = 6

# the safe setpoint takes the checker's reference of stage c3
SETPOINT_TO_LEAVE = 3

# last sample beat to the record leaving the checker (registers 11.5.1)
LEAVE_AFTER_LAST_SAMPLE = {"default": 87, "minimum": 83}


class Timeline:
    """Safe state of the checker by cycle. An entry at cycle e is high from
    e, and a clear in cycle t lowers it from t + 1."""

    def __init__(self, safe=False):
        self.initial = safe
        self.events = []

    def rise(self, cycle):
        self.events.append((cycle, 1))
        self.events.sort()

    def model_rises(self):
        return [at for at, value in self.events if value]

    def clear(self, cycle):
        self.events.append((cycle + 1, 0))
        self.events.sort()

    def high(self, cycle):
        state = self.initial
        for at, value in self.events:
            if at > cycle:
                break
            state = bool(value)
        return state

    def any_high(self, first, last):
        """True when safe state is high in any cycle from first to last."""
        if last < first:
            return False
        if self.high(first):
            return True
        return any(first < at <= last and value for at, value in self.events)


class Loads:
    """Cycles in which limiter, checker and link take a new fallback."""

    def __init__(self):
        self.loads = []

    def load(self, cycle, fallback):
        self.loads.append((cycle, fallback))
        self.loads.sort()

    def at(self, cycle):
        value = None
        for at, fallback in self.loads:
            if at > cycle:
                break
            value = fallback
        return value

    def lowest(self, timeline, first, last):
        """The lowest fallback in force in a safe cycle from first to last,
        or None when no cycle in that span is safe."""
        low = None
        cuts = [first] + [at for at, _ in self.loads if first < at <= last]
        for i, start in enumerate(cuts):
            end = cuts[i + 1] - 1 if i + 1 < len(cuts) else last
            if timeline.any_high(start, end):
                value = self.at(start)
                low = value if low is None else min(low, value)
        return low
