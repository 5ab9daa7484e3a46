# ============================================================================
# engine.py
# Transaction model of the whole engine
# ============================================================================

from dataclasses import dataclass, field

from . import params as p
from .canary import CanaryRun, Outcome
from .ensemble import decide, early_decision_step, resolution_steps
from .feed import FeedConfig, split_datagram
from .frames import RxConfig, rx_check
from .image import IMAGE_BYTES, LoadError, parse_image
from .instruments import InstrumentMap
from .profile import message_features
from .timeline import Plan, Timeline

DEC_NONE = 0
DEC_BUY = 1
DEC_SELL = 2
GLOBAL_REGULATOR = 64
EPOCH_MASK = 0xFFFF

# A decision taken this many body bytes ahead of the end of a cut frame was
# certainly taken before the abort. A later one may or may not have been.
CUT_MARGIN = 32 * 8


def serial_reached(seq, target):
    return ((seq - target) & 0xFFFF_FFFF) < (1 << 31)


# ----------------------------------------------------------------------------
# Results
# ----------------------------------------------------------------------------
@dataclass
class MessageResult:
    frame: int
    stamp: int
    index: int
    seq: int
    body_at: int
    bank: int = None
    epoch: int = 0
    no_model: bool = False
    unknown: bool = False
    aborted: bool = False
    mapped: bool = False
    enabled: bool = False
    slot: int = 0
    group: int = 0
    score: int = 0
    decision: int = DEC_NONE
    candidate: bool = False
    values: dict = field(default_factory=dict)
    key_byte: int = None
    full_byte: int = None
    needed_byte: int = None
    early_byte: int = None
    early_decision: int = None
    early_bound: int = None
    refused: bool = False
    cut_byte: int = None
    uncertain: bool = False
    plan: object = field(default=None, repr=False, compare=False)
    outcome: object = field(default=None, repr=False, compare=False)
    timeline: object = field(default=None, repr=False, compare=False)

    @property
    def key(self):
        return (self.stamp & ((1 << 39) - 1), self.seq)


@dataclass
class FrameResult:
    frame: int
    stamp: int
    ok: bool
    drop: str = None
    payload_at: int = 0
    header_seq: int = None
    messages: list = field(default_factory=list)
    timing: object = field(default=None, repr=False, compare=False)


@dataclass
class Bank:
    profile: object = None
    clean: bool = False
    canary: bool = False


@dataclass
class Command:
    """A model command as mdl takes it from the queue."""
    op: int
    tag: int
    bank: int = 0
    force: bool = False
    at_seq: int = None
    image: bytes = None
    length: int = None
    crc: int = None
    vectors: list = None
    count: int = None
    source: int = 0

    @property
    def urgent(self):
        return self.op == p.OFG_OP_MDL_ROLLBACK or (self.op == p.OFG_OP_MDL_COMMIT and self.force)


@dataclass
class Written:
    tag: int
    op: int
    code: int
    detail: int = 0


@dataclass
class Regulator:
    sigma: int = 0
    num: int = 0
    den: int = 1


# ----------------------------------------------------------------------------
# Engine
# ----------------------------------------------------------------------------
class Engine:
    def __init__(self, feed=None, rx=None):
        self.feed = feed or FeedConfig()
        self.rx = rx or RxConfig()
        self.reset()

    def reset(self):
        self.banks = [Bank(), Bank()]
        self.active = None
        self.previous = None
        self.epoch = 0
        self.armed = None
        self.map = InstrumentMap()
        self.regulators = [Regulator() for _ in range(65)]
        self.halted = False
        self.frames = 0
        self.switches = []
        self.deferred = {}
        self.queue = []
        self.urgent = 0
        self.running = None
        self.written = []
        self.armed_ops = {}
        self.canary_outcome = None
        self.timeline = Timeline()

    # commands ---------------------------------------------------------------
    def load(self, bank, image, length=None, crc=None, source=0):
        """Status of an mdl_load; a refused load leaves every bank flag alone."""
        length = len(image) if length is None else length
        if length != IMAGE_BYTES:
            return p.OFG_LD_LENGTH
        if source & 0xF:
            return p.OFG_ST_BAD_ARG
        if self.active == bank or self.armed is not None:
            return p.OFG_ST_BUSY
        self.banks[bank] = Bank()
        if self.previous == bank:
            self.previous = None
        try:
            profile = parse_image(image, length, crc)
        except LoadError as error:
            return error.code
        self.banks[bank] = Bank(profile=profile, clean=True)
        return p.OFG_ST_OK

    def commit(self, bank, tag, at_seq=None, force=False):
        """Status now, or None when the status comes at the switch."""
        if not self.banks[bank].clean:
            return p.OFG_ST_NOT_CLEAN
        if not (self.banks[bank].canary or force):
            return p.OFG_ST_NO_CANARY
        if self.active == bank:
            return p.OFG_ST_ACTIVE
        self._arm(bank, at_seq, tag, p.OFG_OP_MDL_COMMIT)
        return None

    def inst_map(self, key, slot, group, enable=True, reset_state=True):
        return self.map.map(key, slot, group, enable, reset_state)

    def inst_unmap(self, key):
        return self.map.unmap(key)

    def reg_set(self, index, sigma, num, den):
        if index > GLOBAL_REGULATOR or sigma > 255 or den == 0 or num > den or den > 255:
            return p.OFG_ST_REG_ARG
        self.regulators[index] = Regulator(sigma, num, den)
        return p.OFG_ST_OK

    def rollback(self, tag):
        """Status now, or None when the status comes at the switch.

        A rollback replaces an armed switch, and a refused one leaves it armed.
        """
        if self.previous is None:
            return p.OFG_ST_NO_PREVIOUS
        self._arm(self.previous, None, tag, p.OFG_OP_MDL_ROLLBACK)
        return None

    def _arm(self, bank, at_seq, tag, op):
        if self.armed is not None:
            replaced = self.armed[2]
            self.deferred[replaced] = p.OFG_ST_SUPERSEDED
            self._write(replaced, self.armed_ops.pop(replaced, None), p.OFG_ST_SUPERSEDED)
        self.armed = (bank, at_seq, tag)
        self.armed_ops[tag] = op

    def canary_refusal(self, bank, count, source=0):
        if not 0 < count <= 0xFFFF or source & 0xF:
            return p.OFG_ST_BAD_ARG
        if not self.banks[bank].clean:
            return p.OFG_ST_NOT_CLEAN
        if self.active == bank:
            return p.OFG_ST_ACTIVE
        if self.armed is not None:
            return p.OFG_ST_BUSY
        return None

    def canary(self, bank, vectors, count=None, source=0):
        """Status code and the first mismatch (index, expected, score) or None,
        for a canary that runs to its end."""
        count = len(vectors) if count is None else count
        refusal = self.canary_refusal(bank, count, source)
        if refusal is not None:
            return refusal, None
        self.banks[bank].canary = False
        outcome = CanaryRun.of(self.banks[bank].profile, vectors[:count], bank, None).finished()
        self._canary_result(bank, outcome)
        return outcome.code, outcome.mismatch

    def _canary_result(self, bank, outcome):
        self.canary_outcome = outcome
        if outcome.passed:
            self.banks[bank].canary = True

    def canary_registers(self):
        """CANARY_CHECKED, CANARY_INDEX, CANARY_EXPECTED and CANARY_SCORE after
        the last canary; None where the specification leaves the value open.

        After a mismatch the vector context behind the mismatching one may
        still be compared, so CANARY_CHECKED is open there.
        """
        outcome = self.canary_outcome
        if outcome is None:
            return 0, 0, 0, 0
        if outcome.mismatch is None:
            return outcome.checked, 0, 0, 0
        mismatch = outcome.mismatch
        return (None, 0x8000_0000 | mismatch.index, mismatch.expected & 0xFFFF_FFFF,
                mismatch.score & 0xFFFF_FFFF)

    def halt(self):
        self.halted = True

    def resume(self):
        self.halted = False

    def take_deferred(self):
        deferred, self.deferred = self.deferred, {}
        return deferred

    # queued model commands ---------------------------------------------------
    def post(self, command, compared=0):
        """Doorbell of a model command; mdl takes the queue in order.

        An urgent command counts from its doorbell, refused later or not, and
        stops a running canary. compared is the number of that canary's vectors
        compared by the stop cycle, which only the scenario knows.
        """
        self.queue.append(command)
        if command.urgent:
            self.urgent += 1
            if self.running is not None:
                self._end_canary(self.running.stopped(compared))
        self._dispatch()

    def canary_ends(self):
        """The running canary reaches its own end, with no stop."""
        if self.running is None:
            raise RuntimeError("no canary running")
        self._end_canary(self.running.finished())
        self._dispatch()

    def take_written(self):
        written, self.written = self.written, []
        return written

    def _write(self, tag, op, code, detail=0):
        self.written.append(Written(tag, op, code, detail))

    def _end_canary(self, outcome):
        run, self.running = self.running, None
        self._canary_result(run.bank, outcome)
        self._write(run.tag, p.OFG_OP_MDL_CANARY, outcome.code, outcome.detail)

    def _dispatch(self):
        while self.queue and self.running is None:
            command = self.queue.pop(0)
            if command.urgent:
                self.urgent -= 1
            self._take(command)

    def _take(self, command):
        op, tag, bank = command.op, command.tag, command.bank
        code = None
        if op == p.OFG_OP_MDL_LOAD:
            code = self.load(bank, command.image, command.length, command.crc, command.source)
        elif op == p.OFG_OP_MDL_CANARY:
            count = len(command.vectors) if command.count is None else command.count
            code = self.canary_refusal(bank, count, command.source)
            if code is None:
                self.banks[bank].canary = False
                # a canary that meets a queued urgent command ends at once
                if self.urgent:
                    self.running = CanaryRun(bank, tag, count)
                    self._end_canary(Outcome(p.OFG_ST_STOPPED, 0, 0))
                else:
                    self.running = CanaryRun.of(self.banks[bank].profile,
                                                command.vectors[:count], bank, tag)
                return
        elif op == p.OFG_OP_MDL_COMMIT:
            code = self.commit(bank, tag, command.at_seq, command.force)
        elif op == p.OFG_OP_MDL_ROLLBACK:
            code = self.rollback(tag)
        else:
            raise ValueError(f"not a model command: {op}")
        if code is not None:
            self._write(tag, op, code)

    # message start -----------------------------------------------------------
    def _start(self, seq):
        if self.armed is not None:
            bank, target, tag = self.armed
            if target is None or serial_reached(seq, target):
                if self.active != bank:
                    self.previous = self.active
                self.active = bank
                self.epoch = (self.epoch + 1) & EPOCH_MASK
                self.armed = None
                self.deferred[tag] = p.OFG_ST_OK
                self._write(tag, self.armed_ops.pop(tag, None), p.OFG_ST_OK)
                self.switches.append((seq, bank, self.epoch))
        return self.active, self.epoch

    # frames ------------------------------------------------------------------
    def frame(self, frame, stamp, error_character=False):
        """Outcome of one frame; stamp is tod_ns at its /S/ cycle."""
        number = self.frames
        self.frames += 1
        rx = rx_check(frame, self.rx, error_character)
        result = FrameResult(number, stamp, rx.ok, rx.drop, rx.payload_at)
        if rx.drop:
            return result
        header_seq, messages = split_datagram(rx.payload, self.feed, rx.declared)
        result.header_seq = header_seq
        for raw in messages:
            result.messages.append(self._message(number, stamp, raw))
        self.timeline.add(result)
        return result

    def _message(self, number, stamp, raw):
        message = MessageResult(number, stamp, raw.index, raw.seq, raw.body_at)
        bank, epoch = self._start(raw.seq)
        message.bank, message.epoch = bank, epoch
        if bank is None:
            message.no_model = True
            return message
        profile = self.banks[bank].profile

        type_at = self.feed.type_offset
        if type_at >= raw.length or type_at >= len(raw.body):
            message.aborted = True
            return message
        _index, message_type = profile.find_type(raw.body[type_at])
        if message_type is None:
            message.unknown = True
            return message

        # length checks refuse the message before its first landing
        if raw.overrun:
            message.aborted = message.refused = True
            return message
        time = stamp & 0xFFFF_FFFF
        features = message_features(profile, message_type.entries, raw.body, raw.length, None, time)
        if features.refused:
            message.aborted = message.refused = True
            return message

        # map lookup, derived features from the state before the update
        slot = self.map.lookup(features.key) if features.key is not None else None
        state = self.map.slots[slot] if slot is not None else None
        if state is not None:
            features = message_features(profile, message_type.entries, raw.body, raw.length, state,
                                        time)
            message.mapped = True
            message.slot = slot
            message.enabled = state.enable
            message.group = state.group
            if features.update_byte is not None:
                state.update(time, features.price, features.size, profile.ewma_k)
        message.values = features.values
        message.aborted = features.aborted
        message.plan = Plan(profile, message_type.entries, features.values, raw.body_at, type_at,
                            len(raw.body))
        if features.key_byte is not None:
            message.key_byte = max(features.key_byte, type_at)
        if raw.cut:
            message.cut_byte = len(raw.body)
        self._decide(message, profile, features, type_at)
        return message

    def _decide(self, message, profile, features, type_at):
        """Decision taken, and the body byte from which it was possible.

        A message cut by its frame end is decided only when its trees resolve
        on what landed before the cut, or the bounds decide it early.
        """
        ensemble = profile.ensemble
        values = features.values
        arrival = {feature: max(byte, type_at) for feature, byte in features.ready.items()}
        steps = resolution_steps(ensemble, values, arrival)

        taken = None
        if None not in steps:
            message.score = ensemble.score(values)
            message.full_byte = max(steps)
            taken = (message.full_byte, decide(message.score, profile.buy, profile.sell))
        if profile.early:
            step, decision = early_decision_step(ensemble, values, steps, profile.buy,
                                                 profile.sell)
            # starting bounds that fix the decision decide at the first exit, so a
            # message whose trees never exit is not decided
            if step == -1:
                exits = [exit_step for exit_step in steps if exit_step is not None]
                step = max(min(exits), type_at) if exits else None
                decision = decision if exits else None
            if decision is not None:
                message.early_byte = step
                message.early_decision = decision
                taken = (message.early_byte, decision)
        if taken is None:
            return

        byte, message.decision = taken
        message.needed_byte = byte if message.key_byte is None else max(byte, message.key_byte)
        message.candidate = message.decision != DEC_NONE and message.mapped and message.enabled
        if message.cut_byte is not None and message.cut_byte - message.needed_byte < CUT_MARGIN:
            message.uncertain = True
