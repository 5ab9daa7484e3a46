# ============================================================================
# trigger.py
# Trigger admission, output stage and record order
# ============================================================================

from collections import Counter
from dataclasses import dataclass

from .regulator import TokenBucket

GLOBAL_REGULATOR = 64
TABLE_ENTRIES = 64
TRIGGER, CONFIRM, CANCEL = 1, 2, 3

# statistics counters
SENT = 16
HALTED = 17
DISABLED = 18
NO_GROUP_TOKEN = 19
NO_GLOBAL_TOKEN = 20
OUTPUT_BUSY = 21
TABLE_FULL = 22
CANCELS = 23


@dataclass
class Offer:
    """A buy or sell offered for admission."""
    key: object
    group: int
    frame: int
    allowed: bool = True


@dataclass
class Entry:
    offer: Offer
    sent: bool = False
    outcome: int = None
    presented: bool = False
    withdrawn: bool = False


class TriggerUnit:
    """Cycle model of admission and the trigger stream.

    Each call of step() is one cycle. The stage presents one record, and a
    trigger admitted while a confirm or cancel is presented and not taken
    waits behind it. A resolved confirm or cancel can be presented from the
    next cycle, which is earlier than the design's table read, so a test
    compares cycles only where that latency does not decide the outcome.
    The first step after halt() is the halt's first cycle.
    """

    def __init__(self, buckets=None):
        self.buckets = buckets or {index: TokenBucket() for index in range(65)}
        self.presented = None
        self.waiting = None
        self.entries = []
        self.halted = False
        self.halt_acting = False
        self.withdrawn = []
        self.uncounted = 0
        self.counts = Counter()
        self.events = []
        self.stream = []
        self.cycle = 0

    # commands ---------------------------------------------------------------
    def halt(self):
        """eng_halt: admission closes from the next cycle, which is the halt's
        first, and a waiting trigger is withdrawn there. Every trigger without
        a presented confirm or cancel gets a cancel."""
        if self.halted:
            return
        self.halted = True
        self.halt_acting = True
        for entry in self.entries:
            if not entry.presented:
                entry.outcome = CANCEL

    def resume(self):
        self.halted = False
        self.halt_acting = False

    def _count(self, counter, number=1):
        self.counts[counter] += number
        self.events += [(self.cycle, counter)] * number

    # one cycle --------------------------------------------------------------
    def _owed(self, index):
        """Tokens of a regulator held by the trigger without its handshake."""
        pending = self.waiting
        if self.presented is not None and self.presented[0] == TRIGGER:
            pending = self.presented[1]
        if pending is None:
            return 0
        return int(index == GLOBAL_REGULATOR or index == pending.offer.group)

    def _reason(self, offer, handshake):
        if self.halted:
            return HALTED
        if not offer.allowed:
            return DISABLED
        if self.buckets[offer.group].tokens - self._owed(offer.group) < 1:
            return NO_GROUP_TOKEN
        if self.buckets[GLOBAL_REGULATOR].tokens - self._owed(GLOBAL_REGULATOR) < 1:
            return NO_GLOBAL_TOKEN
        trigger_held = (self.presented is not None and self.presented[0] == TRIGGER
                        and not handshake)
        if self.waiting is not None or trigger_held:
            return OUTPUT_BUSY
        if len(self.entries) >= TABLE_ENTRIES:
            return TABLE_FULL
        return None

    def _next_close(self):
        for entry in self.entries:
            if entry.withdrawn:
                continue
            if not entry.presented:
                if entry.sent and entry.outcome is not None:
                    return entry
                return None
        return None

    def step(self, tready=True, offer=None, frame_end=None):
        """One cycle; frame_end is (frame, ok). Returns the suppression
        reason of the offer, or None when it is admitted or absent."""
        self.cycle += 1
        handshake = self.presented is not None and tready

        reason = None
        admitted = None
        if offer is not None:
            reason = self._reason(offer, handshake)
            if reason is None:
                admitted = Entry(offer)
                self.entries.append(admitted)
            else:
                self._count(reason)

        # a withdrawn entry is freed in the cycle after the halt's first
        self.entries = [entry for entry in self.entries if not entry.withdrawn]

        # halt's first cycle
        if self.halt_acting:
            self.halt_acting = False
            if self.waiting is not None:
                self.waiting.withdrawn = True
                self.withdrawn.append((self.cycle, self.waiting.offer.key))
                self.waiting = None
                self.uncounted += 1

        # A withdrawal is counted in the first cycle from the halt's first
        # that refuses no decision as halted.
        if self.uncounted and reason != HALTED:
            self._count(HALTED, self.uncounted)
            self.uncounted = 0

        # regulators refill on the count at the start of the cycle
        for bucket in self.buckets.values():
            bucket.tick()

        if handshake:
            kind, entry = self.presented
            self.stream.append((self.cycle, kind, entry.offer.key))
            if kind == TRIGGER:
                entry.sent = True
                self.buckets[entry.offer.group].take()
                self.buckets[GLOBAL_REGULATOR].take()
                self._count(SENT)
            else:
                self.entries.remove(entry)
                if kind == CANCEL:
                    self._count(CANCELS)
            self.presented = None

        if frame_end is not None and not self.halted:
            frame, ok = frame_end
            for entry in self.entries:
                if entry.outcome is None and entry.offer.frame == frame and entry is not admitted:
                    entry.outcome = CONFIRM if ok else CANCEL

        # triggers take the stage ahead of confirm and cancel records
        if self.presented is None:
            if self.waiting is not None:
                self.presented, self.waiting = (TRIGGER, self.waiting), None
            elif admitted is not None:
                self.presented = (TRIGGER, admitted)
            else:
                close = self._next_close()
                if close is not None:
                    close.presented = True
                    self.presented = (close.outcome, close)
        elif admitted is not None:
            self.waiting = admitted
        return reason

    def run(self, cycles, tready=True):
        for _ in range(cycles):
            self.step(tready)

    def records(self):
        """Kind and key of every record in handshake order."""
        return [(kind, key) for _cycle, kind, key in self.stream]
