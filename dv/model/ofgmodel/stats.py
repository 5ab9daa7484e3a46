# ============================================================================
# stats.py
# Expected statistics counters and log record fields
# ============================================================================

from dataclasses import dataclass

from . import params as p
from .frames import DROP_FILTER, DROP_HEADER

DEC_BUY = 1
DEC_SELL = 2
DEC_NONE = 0
COUNTER_MASK = 0xFFFF_FFFF


# ----------------------------------------------------------------------------
# Per-message outcome as the retire stream carries it
# ----------------------------------------------------------------------------
def early_bounds(message):
    """(must, may) for the early bit of a message's decision.

    The cycle model places every landing and exit of the message, with the
    records and exits of the messages around it, and the bit is fixed where
    those cycles are. Both values are allowed where the interface leaves a
    cycle open.
    """
    if message.early_decision is None or message.refused or message.no_model or message.unknown:
        return False, False
    outcome = message.timeline.outcome(message)
    return outcome.must, outcome.may


def unmapped(message):
    """UNMAPPED applies to every message that is not mapped, also one of
    unknown type, without an active bank or refused by its length checks."""
    return not message.mapped


def log_fields(message):
    """Record fields the model fixes: everything but cycle, early, gap and phase."""
    decided = message.decision if not (message.no_model or message.unknown) else DEC_NONE
    score = message.score if message.full_byte is not None else 0
    return dict(seq=message.seq, score=score, epoch=message.epoch & 0xFFFF,
                slot=message.slot if message.mapped else 0, decision=decided,
                canary=0, unmapped=int(unmapped(message)), abort=int(message.aborted),
                unknown=int(message.unknown), no_model=int(message.no_model))


# ----------------------------------------------------------------------------
# Counters
# ----------------------------------------------------------------------------
@dataclass
class Expected:
    """Counter value, or a range when the model cannot pin it."""
    low: int
    high: int

    def holds(self, value):
        return self.low <= value <= self.high

    def __str__(self):
        return str(self.low) if self.low == self.high else f"{self.low}..{self.high}"


def exact(value):
    return Expected(value, value)


def frame_counts(frames, admission_drops=0):
    """Receive counters. Bad frames may count under more than one reason, so
    the reason counters are fixed only when every frame was good."""
    counts = {0: exact(len(frames))}
    counts[7] = exact(sum(1 for frame in frames if frame.drop is None) - admission_drops)
    if all(frame.ok for frame in frames):
        for index in (1, 2, 3):
            counts[index] = exact(0)
        counts[4] = exact(sum(1 for frame in frames if frame.drop == DROP_HEADER))
        counts[5] = exact(sum(1 for frame in frames if frame.drop == DROP_FILTER))
    return counts


def message_counts(messages):
    """Message counters 8 to 11 and the retire stream counters 24 to 32.

    A message cut near its frame end (uncertain) may or may not have been
    decided, so decision counters then get a range.
    """
    counts = {
        8: len(messages),
        9: sum(1 for message in messages if message.unknown),
        10: sum(1 for message in messages if message.aborted),
        11: sum(1 for message in messages if message.no_model),
        p.OFG_STAT_RETIRED: len(messages),
        p.OFG_STAT_RET_ABORT: sum(1 for message in messages if message.aborted),
        p.OFG_STAT_RET_UNKNOWN: sum(1 for message in messages if message.unknown),
        p.OFG_STAT_RET_NO_MODEL: sum(1 for message in messages if message.no_model),
        p.OFG_STAT_RET_UNMAPPED: sum(1 for message in messages if unmapped(message)),
    }
    expected = {index: exact(value) for index, value in counts.items()}

    sides = {DEC_BUY: [0, 0], DEC_SELL: [0, 0], DEC_NONE: [0, 0]}
    early = [0, 0]
    for message in messages:
        must, may = early_bounds(message)
        early[0] += must
        early[1] += may
        if message.uncertain:
            sides[message.decision][1] += 1
            sides[DEC_NONE][1] += 1
            early[0] -= must
        else:
            sides[message.decision][0] += 1
            sides[message.decision][1] += 1
    expected[p.OFG_STAT_BUY] = Expected(*sides[DEC_BUY])
    expected[p.OFG_STAT_SELL] = Expected(*sides[DEC_SELL])
    expected[p.OFG_STAT_NONE] = Expected(*sides[DEC_NONE])
    expected[p.OFG_STAT_EARLY] = Expected(*early)
    return expected


def offered(messages):
    """Buy and sell decisions offered for admission, or None when a message
    was cut, refused or aborted, because its offer then depends on timing."""
    if any(message.aborted or message.refused or message.uncertain for message in messages):
        return None
    return sum(1 for message in messages
               if message.decision != DEC_NONE and not (message.no_model or message.unknown))


def stream_counts(records):
    counts = {16: 0, 23: 0, p.OFG_STAT_CONFIRM: 0}
    for record in records:
        if record.kind == p.OFG_REC_TRIGGER:
            counts[16] += 1
        elif record.kind == p.OFG_REC_CANCEL:
            counts[23] += 1
        elif record.kind == p.OFG_REC_CONFIRM:
            counts[p.OFG_STAT_CONFIRM] += 1
    return {index: exact(value) for index, value in counts.items()}


def status_counts(codes):
    """Counters 38 to 40 from the result codes of the status words written."""
    ok = sum(1 for code in codes if code == p.OFG_ST_OK)
    load = sum(1 for code in codes if 0x10 <= code <= 0x1F)
    return {p.OFG_STAT_CMD_OK: exact(ok), p.OFG_STAT_CMD_LOAD_FAIL: exact(load),
            p.OFG_STAT_CMD_FAIL: exact(len(codes) - ok - load)}


def compare(expected, seen):
    """Lines naming every counter outside its expected value."""
    return [f"counter {index}: {seen[index]}, expected {expected[index]}"
            for index in sorted(expected) if not expected[index].holds(seen[index])]
