# ============================================================================
# scoreboard.py
# Trigger, confirm and cancel records against the model
# ============================================================================

from dataclasses import dataclass, field

from ofgmodel import params as p
from ofgmodel.regulator import window_violations
from ofgmodel.stats import early_bounds

STAMP_MASK = (1 << p.OFG_STAMP_W) - 1
# A trigger presented in the halt's first cycle was loaded before the halt
# acted, and none may be newly presented after it.
HALT_SLACK = 0


def _signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


@dataclass
class Record:
    kind: int
    side: int
    early: int
    slot: int
    seq: int
    score: int
    epoch: int
    stamp: int
    valid_cycle: int = 0
    ready_cycle: int = 0

    @classmethod
    def decode(cls, data, valid_cycle, ready_cycle):
        def take(lsb, width):
            return (data >> lsb) & ((1 << width) - 1)
        return cls(kind=take(p.OFG_REC_KIND_LSB, 2), side=take(p.OFG_REC_SIDE_LSB, 2),
                   early=take(p.OFG_REC_EARLY_BIT, 1), slot=take(p.OFG_REC_SLOT_LSB, 12),
                   seq=take(p.OFG_REC_SEQ_LSB, 32),
                   score=_signed(take(p.OFG_REC_SCORE_LSB, 24), 24),
                   epoch=take(p.OFG_REC_EPOCH_LSB, 16), stamp=take(p.OFG_REC_STAMP_LSB, 39),
                   valid_cycle=valid_cycle, ready_cycle=ready_cycle)

    @property
    def key(self):
        return (self.stamp, self.seq)

    def __str__(self):
        kind = {1: "trigger", 2: "confirm", 3: "cancel"}.get(self.kind, f"kind{self.kind}")
        return (f"{kind} side={self.side} early={self.early} slot={self.slot} seq={self.seq:#x} "
                f"score={self.score} epoch={self.epoch} stamp={self.stamp:#x} "
                f"cycle={self.valid_cycle}/{self.ready_cycle}")


@dataclass
class Outstanding:
    trigger: Record
    message: object
    order: int = 0
    frame_ok: bool = None
    halted: bool = False
    closed: Record = None


@dataclass
class Scoreboard:
    log: object
    strict: bool = False
    errors: list = field(default_factory=list)
    messages: dict = field(default_factory=dict)
    frames: dict = field(default_factory=dict)
    order: list = field(default_factory=list)
    triggers: dict = field(default_factory=dict)
    handshakes: dict = field(default_factory=dict)
    latencies: list = field(default_factory=list)
    closed_frames: set = field(default_factory=set)
    halt_cycle: int = None
    resume_cycle: int = None
    last_index: int = -1
    last_closed: int = -1
    confirms: int = 0
    cancels: int = 0

    def error(self, text):
        self.log.error(text)
        self.errors.append(text)

    # expected side -----------------------------------------------------------
    def add_frame(self, result, timing):
        self.frames[result.stamp & STAMP_MASK] = (result, timing)
        # the early-bit check counts landing cycles from the start character
        result.timing = timing
        for message in result.messages:
            message.order = len(self.order)
            self.order.append(message)
            self.messages[message.key] = message

    def reset(self):
        self.messages.clear()
        self.frames.clear()
        self.order.clear()
        self.triggers.clear()
        self.handshakes.clear()
        self.closed_frames.clear()
        self.latencies.clear()
        self.last_index = -1
        self.last_closed = -1
        self.halt_cycle = None
        self.resume_cycle = None

    def halted(self, cycle):
        self.halt_cycle = cycle
        self.resume_cycle = None
        for entry in self.triggers.values():
            if entry.closed is None:
                entry.halted = True

    def resumed(self, cycle):
        self.resume_cycle = cycle

    def _halt_active(self, cycle):
        if self.halt_cycle is None:
            return False
        if self.resume_cycle is not None and cycle > self.resume_cycle + HALT_SLACK:
            return False
        return cycle > self.halt_cycle + HALT_SLACK

    # observed side -----------------------------------------------------------
    def record(self, record):
        if record.kind == p.OFG_REC_TRIGGER:
            self._trigger(record)
        elif record.kind in (p.OFG_REC_CONFIRM, p.OFG_REC_CANCEL):
            self._close(record)
        else:
            self.error(f"record of unknown kind: {record}")

    def _trigger(self, record):
        message = self.messages.get(record.key)
        if message is None:
            self.error(f"trigger for no known message: {record}")
            return
        if record.key in self.triggers:
            self.error(f"second trigger for one message: {record}")
            return
        self.triggers[record.key] = Outstanding(record, message, order=len(self.triggers))
        expected = (message.decision, message.slot, message.epoch & 0xFFFF)
        seen = (record.side, record.slot, record.epoch)
        if not message.candidate:
            self.error(f"trigger for a message that must not trigger: {record}; model {message}")
        elif expected != seen:
            self.error(f"trigger fields (side, slot, epoch) {seen} expected {expected}: {record}")
        if record.early:
            self._early(record, message)
        elif record.score != message.score:
            self.error(f"score {record.score} expected {message.score}: {record}")
        elif early_bounds(message)[0]:
            self.error(f"early bit clear on a decision the bounds fixed early: {record}")
        # decisions may leave out of message order, but never after their frame's end
        if record.stamp in self.closed_frames:
            self.error(f"trigger after a confirm or cancel of its frame: {record}")
        self.last_index = max(self.last_index, message.order)
        if self._halt_active(record.valid_cycle):
            self.error(f"trigger presented after eng_halt at cycle {self.halt_cycle}: {record}")
        # A trigger presented by the halt's first cycle has left and gets a
        # cancel, also when its handshake comes after eng_resume.
        if self.halt_cycle is not None and (self.resume_cycle is None
                                            or record.valid_cycle <= self.halt_cycle):
            self.triggers[record.key].halted = True
        self.handshakes.setdefault(("group", message.group), []).append(record.ready_cycle)
        self.handshakes.setdefault(("global", 64), []).append(record.ready_cycle)

    def _early(self, record, message):
        # the record carries the deciding bound: L for buy, U for sell
        if not early_bounds(message)[1]:
            self.error(f"early bit set on a decision the bounds do not fix early: {record}")
        elif message.full_byte is not None:
            bound_holds = (record.score <= message.score if record.side == 1
                           else record.score >= message.score)
            if not bound_holds:
                self.error(f"early score {record.score} is not a bound of the full score "
                           f"{message.score}: {record}")

    def _close(self, record):
        entry = self.triggers.get(record.key)
        if entry is None:
            self.error(f"{record} without a trigger")
            return
        if entry.closed is not None:
            self.error(f"second confirm or cancel: {record}")
            return
        entry.closed = record
        if not entry.halted:
            self.closed_frames.add(record.stamp)
        trigger = entry.trigger
        fields = (record.side, record.slot, record.epoch)
        if fields != (trigger.side, trigger.slot, trigger.epoch) or record.score or record.early:
            self.error(f"{record} does not carry the fields of {trigger}")
        if record.ready_cycle < trigger.ready_cycle:
            self.error(f"{record} ahead of its trigger")
        frame, timing = self.frames.get(record.stamp, (None, None))
        if entry.order <= self.last_closed:
            self.error(f"{record} out of trigger order")
        self.last_closed = max(self.last_closed, entry.order)
        if entry.halted:
            # only a confirm presented by the halt's first cycle is kept
            wanted = p.OFG_REC_CANCEL
            if record.kind == p.OFG_REC_CONFIRM and frame is not None and frame.ok \
                    and record.valid_cycle <= self.halt_cycle:
                wanted = p.OFG_REC_CONFIRM
        else:
            wanted = p.OFG_REC_CONFIRM if frame is not None and frame.ok else p.OFG_REC_CANCEL
        if record.kind != wanted:
            self.error(f"{record}: expected {'confirm' if wanted == 2 else 'cancel'}")
        if record.kind == p.OFG_REC_CONFIRM:
            self.confirms += 1
        else:
            self.cancels += 1

    # end of test -------------------------------------------------------------
    def open_triggers(self):
        return [entry.trigger for entry in self.triggers.values() if entry.closed is None]

    def check_complete(self, candidates_only_after=None):
        for trigger in self.open_triggers():
            self.error(f"trigger without confirm or cancel: {trigger}")
        if self.strict:
            for message in self.order:
                # a message cut near its frame end may or may not have been decided
                if message.candidate and not message.uncertain and message.key not in self.triggers:
                    self.error(f"no trigger for candidate message seq={message.seq:#x} "
                               f"stamp={message.stamp:#x} score={message.score}")

    def check_stage(self, what, records, unit, delta):
        """Records and counters 16, 17 and 23 against a trigger unit model
        stepped through the same phases."""
        seen = [(record.kind, record.key) for record in records]
        expected = unit.records()
        if seen != expected:
            self.error(f"{what}: records {seen}, model {expected}")
        for counter in (p.OFG_STAT_TRIGGER, p.OFG_STAT_SUP_HALTED, p.OFG_STAT_CANCEL):
            if delta[counter] != unit.counts[counter]:
                self.error(f"{what}: counter {counter} rose by {delta[counter]}, model "
                           f"{unit.counts[counter]}")

    def check_regulator(self, name, index, sigma, num, den):
        cycles = sorted(self.handshakes.get((name, index), []))
        for first, last in window_violations(cycles, sigma, num, den):
            self.error(f"{name} regulator {index} passed {last - first + 1} triggers in "
                       f"{cycles[last] - cycles[first] + 1} cycles (sigma {sigma} rho {num}/{den})")
            break
        return len(cycles)
