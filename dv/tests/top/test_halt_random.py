# ============================================================================
# test_halt_random.py
# Seeded random stress of halt, resume and tready
# ============================================================================

import math
import os
import random
from collections import Counter, defaultdict
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from ofgmodel import host
from ofgmodel import params as p
from ofgmodel.ensemble import decide, random_ensemble
from ofgmodel.feed import build_body
from ofgmodel.log import RECORD_BYTES, LogRecord
from ofgmodel.profile import Profile, message_features
from ofgmodel.profiles import _quantizers, random_template, tuned_thresholds
from ofgmodel.regulator import TokenBucket, window_violations
from ofgmodel.vectors import random_quote
from ofgtb import Testbench
from scoreboard import STAMP_MASK
from tbx_host import bit, counter_delta, read_counters

# Setting OFG_HALT_SEED runs every test of the module on that one seed, and
# OFG_HALT_TRACE names a file that takes every record and doorbell by cycle.
SEED_OVERRIDE = os.environ.get("OFG_HALT_SEED")
TRACE_FILE = os.environ.get("OFG_HALT_TRACE")

TRIGGER, CONFIRM, CANCEL = p.OFG_REC_TRIGGER, p.OFG_REC_CONFIRM, p.OFG_REC_CANCEL
HALT, RESUME = p.OFG_OP_ENG_HALT, p.OFG_OP_ENG_RESUME
SENT = p.OFG_STAT_TRIGGER
HALTED = p.OFG_STAT_SUP_HALTED
DISABLED = p.OFG_STAT_SUP_DISABLED
NO_GROUP_TOKEN = p.OFG_STAT_SUP_GROUP
NO_GLOBAL_TOKEN = p.OFG_STAT_SUP_GLOBAL
OUTPUT_BUSY = p.OFG_STAT_SUP_BUSY
TABLE_FULL = p.OFG_STAT_SUP_TABLE
CANCELS = p.OFG_STAT_CANCEL
CONFIRMS = p.OFG_STAT_CONFIRM
OUTCOMES = [SENT, HALTED, DISABLED, NO_GROUP_TOKEN, NO_GLOBAL_TOKEN, OUTPUT_BUSY, TABLE_FULL,
            CANCELS, CONFIRMS]
LOG_LOSSES = [p.OFG_STAT_ADMIT_DROP, p.OFG_STAT_LOG_RING_FULL, p.OFG_STAT_LOG_FIFO_FULL]
COUNTER_NAMES = {SENT: "triggers", HALTED: "halted", DISABLED: "disabled",
                 NO_GROUP_TOKEN: "no group token", NO_GLOBAL_TOKEN: "no global token",
                 OUTPUT_BUSY: "output busy", TABLE_FULL: "table full", CANCELS: "cancels",
                 CONFIRMS: "confirms"}

# ----------------------------------------------------------------------------
# Instruments, regulators and message layouts
# ----------------------------------------------------------------------------
ENABLED_KEYS = [0x00D1_0000 + index for index in range(6)]
ENABLED_GROUPS = [1, 2, 3, 1, 2, 3]
FIRST_SLOT = 11
DISABLED_KEY = 0x00D1_0040
DISABLED_SLOT = 30
UNMAPPED_KEY = 0x00D1_0080
GROUPS = (1, 2, 3)
GLOBAL = 64
REGULATORS = GROUPS + (GLOBAL,)
OPEN = (255, 255, 255)
SWEEP = ([(sigma, sigma, 5 * sigma) for sigma in (1, 2, 4, 8, 16)]
         + [(sigma, sigma, 2 * sigma) for sigma in (1, 2, 4, 8, 16)])

LONG_TYPE, SHORT_TYPE = 0, 1
LONG_BODY = 32
SHORT_BODY = 16
FIELDS = 4
MAX_FRAME = 1518
TABLE_ENTRIES = 64
PROBE_MESSAGES = 72

LOG_BASE = 0x7_8000_0000
LOG_SIZE = 4096
MASK32 = 0xFFFF_FFFF

# replay limits
STATE_LIMIT = 64
REFUSED_MEMORY = 32

# ----------------------------------------------------------------------------
# Styles
# ----------------------------------------------------------------------------
# ready weights: open, hold, pulse, random
STYLES = {
    "mixed": dict(seed=4101, shape=3, rounds=5, frames=(6, 10), tight=0.5,
                  ready=(4, 2, 3, 2), doorbell_gap=(60, 600), aimed=0.3, short=0.15,
                  filler=0.25, corrupt=0.1),
    "held_stream": dict(seed=4202, shape=1, rounds=5, frames=(5, 9), tight=0.3,
                        ready=(2, 4, 4, 1), doorbell_gap=(60, 400), aimed=0.8, short=0.1,
                        filler=0.35, corrupt=0.1),
    "tight_tokens": dict(seed=4303, shape=2, rounds=5, frames=(6, 10), tight=0.9,
                         ready=(5, 1, 2, 2), doorbell_gap=(100, 700), aimed=0.3, short=0.2,
                         filler=0.2, corrupt=0.1),
    "doorbell_bursts": dict(seed=4404, shape=0, rounds=5, frames=(5, 9), tight=0.4,
                            ready=(3, 3, 3, 2), doorbell_gap=(6, 150), aimed=0.3, short=0.15,
                            filler=0.25, corrupt=0.1),
    "short_messages": dict(seed=4505, shape=3, rounds=5, frames=(4, 7), tight=0.5,
                           ready=(3, 2, 3, 3), doorbell_gap=(40, 500), aimed=0.4, short=0.8,
                           filler=0.2, corrupt=0.1),
}

# doorbell actions, weighted by whether the engine is halted
ACTIONS_RUNNING = [((HALT,), 5), ((HALT, RESUME), 2), ((HALT, HALT), 2), ((RESUME,), 1),
                   ((RESUME, HALT), 1), ((HALT, RESUME, HALT), 1)]
ACTIONS_HALTED = [((RESUME,), 5), ((RESUME, HALT), 2), ((RESUME, RESUME), 1), ((HALT,), 2),
                  ((HALT, RESUME), 1)]


def op_name(op):
    return "eng_halt" if op == HALT else "eng_resume"


# ============================================================================
# Profile
# ============================================================================
def halt_profile(seed, shape):
    """A 32-byte and a 16-byte type over the same four fields and a constant,
    with thresholds that make about 90 % of messages buy or sell.

    There are no derived features, so a decision does not depend on slot
    state and the probe frame can be picked ahead."""
    rng = random.Random(seed)
    fields = list(range(FIELDS))
    constants = [(rng.randint(-300, 300), FIELDS)]
    types = [random_template(rng, 0x41, LONG_BODY, fields, (), constants),
             random_template(rng, 0x42, SHORT_BODY, fields, (), constants)]
    quantizers = _quantizers(rng, types)
    ensemble = random_ensemble(shape, seed * 7919 + shape, fields + [FIELDS])
    profile = Profile(ensemble=ensemble, types=types + [None] * 14, quantizers=quantizers,
                      early=False, ewma_k=3)
    profile.buy, profile.sell = tuned_thresholds(profile, seed, 0.45, 0.45)
    return profile


def body_decision(profile, type_index, body):
    entries = profile.types[type_index].entries
    features = message_features(profile, entries, body, len(body), None, 0)
    return decide(profile.ensemble.score(features.values), profile.buy, profile.sell)


# ============================================================================
# tready patterns
# ============================================================================
def ready_pattern(rng, weights, held, opened):
    """Sink pause values, one per cycle: open runs, long holds, single-cycle
    tready pulses and random runs. held() forces tready low and opened()
    forces it high."""
    for pause in _pattern(rng, weights):
        yield (pause or held()) and not opened()


def _pattern(rng, weights):
    modes = ("open", "hold", "pulse", "random")
    while True:
        mode = rng.choices(modes, weights)[0]
        if mode == "open":
            for _ in range(rng.randint(10, 300)):
                yield False
        elif mode == "hold":
            for _ in range(rng.randint(40, 700)):
                yield True
        elif mode == "pulse":
            spacing = rng.randint(2, 30)
            for index in range(rng.randint(50, 400)):
                yield index % spacing != 0
        else:
            chance = rng.uniform(0.2, 0.85)
            for _ in range(rng.randint(30, 300)):
                yield rng.random() < chance


# ============================================================================
# Admission replay
# ============================================================================
class Diverged(Exception):
    def __init__(self, cycle, text):
        super().__init__(text)
        self.cycle = cycle
        self.text = text


@dataclass
class Offer:
    key: tuple
    seq: int
    group: int
    allowed: bool
    frame_ok: bool
    decided: int
    order: int

    @property
    def signature(self):
        return (self.allowed, self.group if self.allowed else None)


@dataclass
class Slot:
    offer: Offer
    admitted: int
    shown: bool = False
    sent: bool = False
    close_shown: bool = False
    cancel_due: bool = False
    withdrawn: bool = False
    waited: bool = False

    def copy(self):
        return Slot(self.offer, self.admitted, self.shown, self.sent, self.close_shown,
                    self.cancel_due, self.withdrawn, self.waited)


@dataclass
class StageState:
    halted: bool
    buckets: dict
    entries: dict = field(default_factory=dict)
    waiting: Slot = None
    due: Slot = None
    pending: list = field(default_factory=list)
    refused: list = field(default_factory=list)
    counts: Counter = field(default_factory=Counter)
    uncounted: int = 0
    waited: int = 0
    withdrawals: list = field(default_factory=list)
    timings: Counter = field(default_factory=Counter)

    def clone(self):
        entries = {key: slot.copy() for key, slot in self.entries.items()}

        def mapped(slot):
            return None if slot is None else entries.get(slot.offer.key, slot.copy())
        buckets = {}
        for index, bucket in self.buckets.items():
            twin = TokenBucket(bucket.sigma, bucket.num, bucket.den)
            twin.tokens, twin.fraction = bucket.tokens, bucket.fraction
            buckets[index] = twin
        return StageState(self.halted, buckets, entries, mapped(self.waiting), mapped(self.due),
                          list(self.pending), list(self.refused), Counter(self.counts),
                          self.uncounted, self.waited, list(self.withdrawals),
                          Counter(self.timings))

    def signature(self):
        entries = tuple((key, slot.shown, slot.sent, slot.close_shown, slot.cancel_due,
                         slot.withdrawn) for key, slot in self.entries.items())
        buckets = tuple((index, bucket.tokens, bucket.fraction)
                        for index, bucket in sorted(self.buckets.items()))
        return (self.halted, entries, self.waiting and self.waiting.offer.key,
                self.due and self.due.offer.key, tuple(offer.key for offer in self.pending),
                buckets, tuple(sorted(self.counts.items())), self.uncounted)


class AdmissionReplay:
    """Admission of every offered decision, replayed cycle by cycle against the
    stream seen at the port.

    Offers are taken from the decision log, one per cycle. Regulators, the
    waiting position, the outstanding table and the halt are kept here, and
    the record presented in each cycle and its handshake come from the port.
    Where two offers of different outcome could take a cycle in either order,
    both orders are followed and states that end alike are merged."""

    def __init__(self, start, end, offers, records, doorbells, buckets, halted):
        self.start = start
        self.end = end
        self.decided_at = defaultdict(list)
        for offer in sorted(offers, key=lambda item: (item.decided, item.order)):
            self.decided_at[offer.decided].append(offer)
        self.new_at = {}
        self.shown_at = {}
        for record in records:
            self.new_at[record.valid_cycle] = record
            for cycle in range(record.valid_cycle, record.ready_cycle + 1):
                self.shown_at[cycle] = record
        self.doorbells = dict(doorbells)
        self.initial = StageState(halted, buckets)
        self.outside = [offer for offer in offers if not start <= offer.decided <= end]
        self.failure = None
        self.widest = 1

    # one cycle ---------------------------------------------------------------
    def _choices(self, state, cycle):
        candidates = state.pending + self.decided_at.get(cycle, [])
        firsts = []
        seen = set()
        for index, offer in enumerate(candidates):
            if offer.signature not in seen:
                seen.add(offer.signature)
                firsts.append(index)
        return candidates, firsts or [None]

    def _reason(self, state, offer, shown, handshake):
        if state.halted:
            return HALTED
        if not offer.allowed:
            return DISABLED
        pending = state.waiting
        if shown is not None and shown.kind == TRIGGER:
            pending = state.entries.get(shown.key)

        def owed(index):
            if pending is None:
                return 0
            return int(index == GLOBAL or index == pending.offer.group)
        if state.buckets[offer.group].tokens - owed(offer.group) < 1:
            return NO_GROUP_TOKEN
        if state.buckets[GLOBAL].tokens - owed(GLOBAL) < 1:
            return NO_GLOBAL_TOKEN
        trigger_held = shown is not None and shown.kind == TRIGGER and not handshake
        if state.waiting is not None or trigger_held:
            return OUTPUT_BUSY
        if len(state.entries) >= TABLE_ENTRIES:
            return TABLE_FULL
        return None

    def _swap(self, state, slot, key):
        """Two offers that admission cannot tell apart (same group, both
        allowed) may have taken their cycles in the other order, and the
        stream shows which one was admitted."""
        for position, offer in enumerate(state.pending):
            if offer.key == key and offer.signature == slot.offer.signature \
                    and offer.decided <= slot.admitted:
                state.pending[position] = slot.offer
                break
        else:
            for position, (cycle, offer) in enumerate(state.refused):
                if offer.key == key and offer.signature == slot.offer.signature \
                        and offer.decided <= slot.admitted and slot.offer.decided <= cycle:
                    state.refused[position] = (cycle, slot.offer)
                    break
            else:
                return False
        del state.entries[slot.offer.key]
        slot.offer = offer
        state.entries[key] = slot
        return True

    def step(self, state, cycle, candidates, choice):
        state.pending = list(candidates)
        offer = state.pending.pop(choice) if choice is not None else None
        shown = self.shown_at.get(cycle)
        new = self.new_at.get(cycle)
        handshake = shown is not None and shown.ready_cycle == cycle

        # records newly presented
        if state.due is not None:
            slot, state.due = state.due, None
            if new is None or new.kind != TRIGGER:
                raise Diverged(cycle, f"trigger seq {slot.offer.seq:#x} admitted in cycle "
                                      f"{slot.admitted} is due on the stream in cycle {cycle}, "
                                      f"which shows {self._describe(new)}")
            if new.key != slot.offer.key and not self._swap(state, slot, new.key):
                raise Diverged(cycle, f"trigger seq {slot.offer.seq:#x} admitted in cycle "
                                      f"{slot.admitted} is due in cycle {cycle}, the stream "
                                      f"presents {self._describe(new)}")
            slot.shown = True
        elif new is not None and new.kind == TRIGGER:
            where = ("the engine is halted" if state.halted else
                     f"a trigger waits since cycle {state.waiting.admitted}"
                     if state.waiting is not None else "no trigger is admitted")
            raise Diverged(cycle, f"{self._describe(new)} newly presented in cycle {cycle}, "
                                  f"when {where}")
        if new is not None and new.kind != TRIGGER:
            slot = state.entries.get(new.key)
            if slot is None or not slot.sent:
                raise Diverged(cycle, f"{self._describe(new)} presented in cycle {cycle} for "
                                      "no trigger that has left")
            slot.close_shown = True

        # doorbell from its first BVALID cycle
        acting = False
        op = self.doorbells.get(cycle)
        if op == HALT and not state.halted:
            state.halted = True
            acting = True
        elif op == RESUME:
            state.halted = False

        # admission
        reason = None
        admitted = None
        if offer is not None:
            reason = self._reason(state, offer, shown, handshake)
            if reason is None:
                admitted = Slot(offer, cycle)
                state.entries[offer.key] = admitted
            else:
                state.counts[reason] += 1
                state.refused = (state.refused + [(cycle, offer)])[-REFUSED_MEMORY:]

        for key in [key for key, slot in state.entries.items() if slot.withdrawn]:
            del state.entries[key]

        # halt's first cycle
        if acting:
            if new is not None and new.kind == TRIGGER:
                slot = state.entries[new.key]
                state.timings["waiting trigger left in the halt's first cycle" if slot.waited
                              else "trigger presented in the halt's first cycle"] += 1
            if state.waiting is not None and handshake:
                state.timings["withdrawn as its close completed in the halt's first cycle"] += 1
            if state.waiting is not None:
                state.waiting.withdrawn = True
                state.withdrawals.append((cycle, state.waiting.offer.seq))
                state.waiting = None
                state.uncounted += 1
            for slot in state.entries.values():
                if not slot.withdrawn and not slot.close_shown:
                    slot.cancel_due = True
        if state.uncounted and reason != HALTED:
            state.counts[HALTED] += state.uncounted
            state.uncounted = 0

        for bucket in state.buckets.values():
            bucket.tick()

        # handshake
        if handshake and shown.kind == TRIGGER:
            slot = state.entries.get(shown.key)
            if slot is None:
                raise Diverged(cycle, f"{self._describe(shown)} completed in cycle {cycle} "
                                      "without an admission")
            slot.sent = True
            state.buckets[slot.offer.group].take()
            state.buckets[GLOBAL].take()
            state.counts[SENT] += 1
        elif handshake:
            slot = state.entries.pop(shown.key)
            wanted = CANCEL if slot.cancel_due or not slot.offer.frame_ok else CONFIRM
            if shown.kind != wanted:
                why = ("a halt acted before it was presented" if slot.cancel_due else
                       "the frame is bad" if not slot.offer.frame_ok else "the frame is good")
                raise Diverged(cycle, f"{self._describe(shown)} completed in cycle {cycle}, "
                                      f"expected a {'cancel' if wanted == CANCEL else 'confirm'} "
                                      f"because {why}")
            state.counts[CANCELS if shown.kind == CANCEL else CONFIRMS] += 1

        # output stage for the next cycle
        free = shown is None or handshake
        if free and state.waiting is not None:
            state.due, state.waiting = state.waiting, None
        elif free and admitted is not None:
            state.due = admitted
        elif admitted is not None:
            state.waiting = admitted
            state.waiting.waited = True
            state.waited += 1

    @staticmethod
    def _describe(record):
        if record is None:
            return "no new record"
        kind = {TRIGGER: "trigger", CONFIRM: "confirm", CANCEL: "cancel"}.get(record.kind)
        return f"{kind} seq {record.seq:#x}"

    # whole window ------------------------------------------------------------
    def run(self):
        """Final states that match the port; None with the failure otherwise."""
        if self.outside:
            offer = self.outside[0]
            self.failure = Diverged(offer.decided, f"setup: seq {offer.seq:#x} decided in cycle "
                                                   f"{offer.decided}, outside the window")
            return None
        states = [self.initial]
        for cycle in range(self.start, self.end + 1):
            following = {}
            for state in states:
                candidates, choices = self._choices(state, cycle)
                for position, choice in enumerate(choices):
                    variant = state if position == len(choices) - 1 else state.clone()
                    try:
                        self.step(variant, cycle, candidates, choice)
                    except Diverged as error:
                        if self.failure is None or error.cycle >= self.failure.cycle:
                            self.failure = error
                        continue
                    alone = len(states) == 1 and len(choices) == 1
                    following.setdefault(id(variant) if alone else variant.signature(), variant)
            states = list(following.values())[:STATE_LIMIT]
            self.widest = max(self.widest, len(states))
            if not states:
                return None

        finished = []
        for state in states:
            if state.uncounted:
                state.counts[HALTED] += state.uncounted
                state.uncounted = 0
            left = [slot.offer.seq for slot in state.entries.values()]
            if state.due is not None or state.waiting is not None or left or state.pending:
                self.failure = Diverged(self.end, f"at the end of the window the table holds "
                                                  f"{len(left)} entries (seqs "
                                                  f"{[hex(seq) for seq in left[:6]]}), "
                                                  f"{len(state.pending)} offers were never made")
                continue
            finished.append(state)
        return finished or None


# ============================================================================
# Bench
# ============================================================================
@dataclass
class RoundResult:
    index: int
    start: int
    end: int
    messages: int = 0
    offers: int = 0
    delta: dict = None


class HaltBench:
    def __init__(self, tb, seed, style):
        self.tb = tb
        self.seed = seed
        self.style = style
        self.rng = random.Random(seed * 31 + 5)
        self.profile = halt_profile(seed, style["shape"])
        self.seq = 0x1000
        self.halted = False
        self.doorbells = []
        self.stop = False
        self.hold = False
        self.opened = False
        self.released = None
        self.regulator_list = list(REGULATORS)
        self.settings = {index: None for index in self.regulator_list}
        self.cycle_offset = None
        self.log_index = 0
        self.decided = {}
        self.totals = Counter()

    # ------------------------------------------------------------------------
    # Setup
    # ------------------------------------------------------------------------
    async def setup(self):
        tb = self.tb
        await tb.start()
        await self.start_log()
        await tb.load(0, self.profile)
        for index, key in enumerate(ENABLED_KEYS):
            await tb.inst_map(key, FIRST_SLOT + index, ENABLED_GROUPS[index])
        await tb.inst_map(DISABLED_KEY, DISABLED_SLOT, GROUPS[0], enable=False)
        await tb.commit(0)

        # first datagram takes the armed commit
        tb.send(tb.datagram(self.seq, [self.body(LONG_TYPE, ENABLED_KEYS[0])]))
        self.seq += 1
        await tb.drain(100)
        await tb.check_deferred()
        await self.decisions(len(tb.board.order))

    async def start_log(self):
        tb = self.tb
        await tb.write(p.OFG_REG_LOG_BASE_LO, LOG_BASE & MASK32)
        await tb.write(p.OFG_REG_LOG_BASE_HI, LOG_BASE >> 32)
        await tb.write(p.OFG_REG_LOG_SIZE, LOG_SIZE)
        await tb.write(p.OFG_REG_LOG_CTRL, 1)

        # a CYCLE_LO read with its address handshake in cycle c returns the count of c
        watch = cocotb.start_soon(self._address_handshake(p.OFG_REG_CYCLE_LO))
        value, _resp = await tb.read(p.OFG_REG_CYCLE_LO)
        handshake = await watch
        self.cycle_offset = handshake - value

    async def _address_handshake(self, address):
        dut = self.tb.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if bit(dut.s_axil_arvalid) and bit(dut.s_axil_arready) \
                    and int(dut.s_axil_araddr.value) == address:
                return self.tb.cycle + 1

    async def decisions(self, messages):
        """Testbench cycle and decision of every logged message, by sequence,
        read once the log holds as many records as the model has messages."""
        tb = self.tb
        for _ in range(200):
            written, _resp = await tb.read(p.OFG_REG_LOG_WR_INDEX)
            held = (written - self.log_index) % LOG_SIZE
            if len(self.decided) + held >= messages:
                break
            await ClockCycles(tb.dut.clk, 50)
        while self.log_index != written:
            data = tb.ram.read(LOG_BASE + RECORD_BYTES * self.log_index, RECORD_BYTES)
            record = LogRecord.decode(data)
            if record.gap:
                tb.board.error(f"log record of seq {record.seq:#x} carries the gap bit")
            self.decided[record.seq] = (record.cycle + self.cycle_offset, record.decision)
            self.log_index = (self.log_index + 1) % LOG_SIZE
        await tb.write(p.OFG_REG_LOG_RD_INDEX, self.log_index)
        return self.decided

    # ------------------------------------------------------------------------
    # Regulators
    # ------------------------------------------------------------------------
    async def regulators(self, choose):
        tb = self.tb
        fill = 0
        tags = []
        for index in self.regulator_list:
            setting = choose(index)
            self.settings[index] = setting
            sigma, num, den = setting
            fill = max(fill, math.ceil(sigma * den / num))
            tags.append(await tb.reg_set(index, sigma, num, den, wait=False))
        for tag in tags:
            status = await tb.wait_status(tag)
            if status.code != p.OFG_ST_OK:
                tb.board.error(f"reg_set tag {tag}: code {status.code:#04x}")

        # every bucket full, so the replay starts from sigma tokens and no fraction
        await ClockCycles(tb.dut.clk, fill + 40)

    def random_setting(self, index):
        if self.rng.random() < self.style["tight"]:
            return self.rng.choice(SWEEP)
        return OPEN

    def buckets(self):
        buckets = {}
        for index, (sigma, num, den) in self.settings.items():
            bucket = TokenBucket()
            bucket.set(sigma, num, den)
            bucket.tokens = sigma
            buckets[index] = bucket
        return buckets

    # ------------------------------------------------------------------------
    # Kill switch
    # ------------------------------------------------------------------------
    async def ring(self, op, release=None):
        """Stage and ring eng_halt or eng_resume. The halt bookkeeping is done
        in the read-only phase ahead of the first BVALID cycle, so the
        scoreboard knows the halt before any record of that cycle. With
        release given, tready is let go that many cycles after the doorbell
        write is called."""
        tb = self.tb
        tag = tb.next_tag()
        words = host.eng_halt(tag) if op == HALT else host.eng_resume(tag)
        await tb.write(p.OFG_REG_DESC0, words[0])
        if release is not None:
            cocotb.start_soon(self.release_hold(release))
        watch = cocotb.start_soon(self._first_response(op))
        response = await tb.write(p.OFG_REG_DOORBELL, 1)
        await watch
        tb.rung.append((tag, op, response))
        if response != 0:
            tb.board.error(f"{op_name(op)} doorbell answered bresp {response}")

    async def _first_response(self, op):
        dut = self.tb.dut
        previous = None
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            now = bit(dut.s_axil_bvalid)
            if previous == 0 and now:
                self._doorbell(op, self.tb.cycle + 1)
                return
            previous = now

    def _doorbell(self, op, cycle):
        tb = self.tb
        effective = (op == HALT) != self.halted
        self.doorbells.append((cycle, op, effective))
        if op == HALT and effective:
            self.halted = True
            tb.model.halt()
            tb.board.halted(cycle)
        elif op == RESUME and effective:
            self.halted = False
            tb.model.resume()
            tb.board.resumed(cycle)
            dut = tb.dut
            if bit(dut.m_axis_tvalid) and \
                    int(dut.m_axis_tdata.value) >> p.OFG_REC_KIND_LSB & 3 == TRIGGER:
                self.totals["resumes with a trigger held"] += 1

    async def kill_switch(self):
        """Doorbells at random cycles until the traffic stops."""
        tb = self.tb
        low, high = self.style["doorbell_gap"]
        while not self.stop:
            await ClockCycles(tb.dut.clk, self.rng.randint(low, high))
            if self.stop:
                break
            table = ACTIONS_HALTED if self.halted else ACTIONS_RUNNING
            action = self.rng.choices([ops for ops, _ in table], [w for _, w in table])[0]

            if action[0] == HALT and not self.halted and self.rng.random() < self.style["aimed"]:
                await self.aimed_halt()
                action = action[1:]
            for op in action:
                await self.ring(op)

    async def aimed_halt(self):
        """Once confirms or cancels flow, tready is held, so the next one stays
        presented while decisions may queue a trigger behind it. The halt
        follows, with tready released at a random cycle around its doorbell
        write."""
        dut = self.tb.dut
        for _ in range(800):
            await RisingEdge(dut.clk)
            if bit(dut.m_axis_tvalid) and \
                    int(dut.m_axis_tdata.value) >> p.OFG_REC_KIND_LSB & 3 != TRIGGER:
                break
        self.hold = True
        self.tb.send(self.frame()[0])
        await ClockCycles(dut.clk, self.rng.randint(40, 240))
        count = len(self.tb.records)

        # Released 0, 1 or 2 cycles after the doorbell write is called, the held
        # record completes in the cycle of the write, in the halt's first cycle
        # or in the one after it.
        release = self.rng.choice([0, 0, 1, 1, 2, 3, self.rng.randint(4, 12)])
        await self.ring(HALT, release=release)
        while self.hold or self.opened:
            await RisingEdge(dut.clk)
        taken = [record.ready_cycle for record in self.tb.records[count:]]
        self.tb.log.info("aimed halt: release %d, halt's first cycle %d, tready let go in %d, "
                         "next handshake %s", release, self.doorbells[-1][0], self.released,
                         taken[:1])

    async def release_hold(self, cycles):
        await ClockCycles(self.tb.dut.clk, cycles)
        self.hold = False
        self.opened = True
        self.released = self.tb.cycle
        await ClockCycles(self.tb.dut.clk, 8)
        self.opened = False

    # ------------------------------------------------------------------------
    # Traffic
    # ------------------------------------------------------------------------
    def key(self):
        draw = self.rng.random()
        if draw < 0.07:
            return DISABLED_KEY
        if draw < 0.14:
            return UNMAPPED_KEY
        return self.rng.choice(ENABLED_KEYS)

    def body(self, type_index, key):
        length = LONG_BODY if type_index == LONG_TYPE else SHORT_BODY
        return build_body(self.rng, self.profile, type_index, length, random_quote(self.rng, key),
                          self.tb.model.feed)

    def frame(self):
        """One datagram and the cycles to leave after it, so that short
        messages do not fill the payload FIFO."""
        style = self.style
        type_index = SHORT_TYPE if self.rng.random() < style["short"] else LONG_TYPE
        most = 80 if type_index == SHORT_TYPE else 42
        bodies = [self.body(type_index, self.key())
                  for _ in range(self.rng.randint(1, most))]
        if self.rng.random() < style["filler"]:
            position = self.rng.randint(0, len(bodies))
            bodies.insert(position, self.tb.unknown_body(self.rng.randint(60, 700), self.rng))
        corrupt = self.rng.random() < style["corrupt"]
        while len(bodies) > 1 and len(self.tb.datagram(self.seq, bodies)) > MAX_FRAME:
            bodies.pop()
        frame = self.tb.datagram(self.seq, bodies, corrupt=corrupt)
        self.seq += len(bodies)
        return frame, 2 * len(bodies) if type_index == SHORT_TYPE else 0

    async def traffic(self, count):
        tb = self.tb
        for _ in range(count):
            while len(tb.pending) > 2:
                await ClockCycles(tb.dut.clk, 16)
            frame, settle = self.frame()
            tb.send(frame)
            if settle or self.rng.random() < 0.5:
                await ClockCycles(tb.dut.clk, settle + self.rng.randint(10, 500))
        await tb.traffic_idle(self.rng.randint(20, 300))

    # ------------------------------------------------------------------------
    # One round
    # ------------------------------------------------------------------------
    async def round(self, index, frames=None, doorbells=True, ready=True, settings=None):
        tb = self.tb
        await self.regulators(settings or self.random_setting)
        before = await read_counters(tb, OUTCOMES + LOG_LOSSES)
        first_message = len(tb.board.order)
        first_record = len(tb.records)
        first_doorbell = len(self.doorbells)
        halted = self.halted
        result = RoundResult(index, tb.cycle, 0)
        settings_text = ", ".join(f"{i}: {s[0]}/{s[1]}/{s[2]}" for i, s in self.settings.items())
        tb.log.info("round %d from cycle %d, halted %s, regulators (sigma/num/den) %s", index,
                    result.start, halted, settings_text)

        # traffic, tready and doorbells together
        if ready:
            tb.sink.set_pause_generator(ready_pattern(random.Random(self.rng.getrandbits(32)),
                                                      self.style["ready"], lambda: self.hold,
                                                      lambda: self.opened))
        self.stop = False
        switch = cocotb.start_soon(self.kill_switch()) if doorbells else None
        if frames is None:
            await self.traffic(self.rng.randint(*self.style["frames"]))
        else:
            for frame in frames:
                tb.send(frame)
            await tb.traffic_idle(100)
        self.stop = True
        if switch is not None:
            await switch
        self.hold = False
        if self.halted and self.rng.random() < 0.5:
            await self.ring(RESUME)
        tb.sink.clear_pause_generator()
        tb.sink.pause = False

        # Short messages can queue in the payload FIFO for hundreds of cycles,
        # and while halted the stream is quiet, so the window ends only once
        # every message of the round has its log record.
        await tb.drain(200)
        await self.decisions(len(tb.board.order))
        await tb.drain(100)
        result.end = tb.cycle

        after = await read_counters(tb, OUTCOMES + LOG_LOSSES)
        result.delta = counter_delta(before, after)
        messages = tb.board.order[first_message:]
        records = tb.records[first_record:]
        doorbell_list = self.doorbells[first_doorbell:]
        result.messages = len(messages)

        lost = {index: result.delta[index] for index in LOG_LOSSES if result.delta[index]}
        if lost:
            tb.board.error(f"seed {self.seed} round {index}: setup, datagrams or log records "
                           f"lost (counter: count) {lost}, so decisions cannot be replayed")
        self.trace(index, result, records, doorbell_list, messages)
        self.check_quiet(index, doorbell_list, records, halted)
        offers = self.offers(index, messages)
        result.offers = len(offers)
        self.replay(index, result, offers, records, doorbell_list, halted)
        self.check_bound(index, records)
        await tb.check_engine()
        self.totals.update({COUNTER_NAMES[index]: value for index, value in result.delta.items()
                            if index in COUNTER_NAMES})
        self.totals["messages"] += result.messages
        self.totals["offers"] += result.offers
        self.totals["frames"] += len({message.stamp for message in messages})
        self.totals["halts"] += sum(1 for _c, op, eff in doorbell_list if op == HALT and eff)
        self.totals["halts while halted"] += sum(1 for _c, op, eff in doorbell_list
                                                 if op == HALT and not eff)
        self.totals["resumes"] += sum(1 for _c, op, eff in doorbell_list if op == RESUME and eff)
        self.totals["resumes while running"] += sum(1 for _c, op, eff in doorbell_list
                                                    if op == RESUME and not eff)
        return result

    # ------------------------------------------------------------------------
    # Checks
    # ------------------------------------------------------------------------
    def offers(self, index, messages):
        """Buy and sell decisions offered for admission, from the model and the log."""
        tb = self.tb
        offers = []
        for message in messages:
            logged = self.decided.get(message.seq)
            if logged is None:
                tb.board.error(f"seed {self.seed} round {index}: no log record for seq "
                               f"{message.seq:#x}")
                continue
            cycle, decision = logged
            expected = 0 if message.unknown or message.no_model else message.decision
            if decision != expected:
                tb.board.error(f"seed {self.seed} round {index}: log record of seq "
                               f"{message.seq:#x} has decision {decision}, model {expected}")
            if expected == 0:
                continue
            frame, _timing = tb.board.frames[message.stamp & STAMP_MASK]
            offers.append(Offer(message.key, message.seq, message.group,
                                message.mapped and message.enabled and not message.aborted,
                                frame.ok, cycle, message.order))
        return offers

    def check_quiet(self, index, doorbells, records, halted):
        """No trigger newly presented from the cycle after a halt's first cycle
        up to the first cycle of the resume."""
        intervals = []
        opened = -1 if halted else None
        for cycle, op, effective in doorbells:
            if op == HALT and effective:
                opened = cycle
            elif op == RESUME and effective:
                intervals.append((opened, cycle))
                opened = None
        if opened is not None:
            intervals.append((opened, None))
        for first, resumed in intervals:
            late = [record for record in records if record.kind == TRIGGER
                    and record.valid_cycle > first
                    and (resumed is None or record.valid_cycle <= resumed)]
            for record in late:
                self.tb.board.error(
                    f"seed {self.seed} round {index}: trigger seq {record.seq:#x} presented in "
                    f"cycle {record.valid_cycle}, while halted (halt's first cycle {first}, "
                    f"resume {resumed})")

    def replay(self, index, result, offers, records, doorbells, halted):
        tb = self.tb
        replay = AdmissionReplay(result.start, result.end, offers, records,
                                 [(cycle, op) for cycle, op, _effective in doorbells],
                                 self.buckets(), halted)
        finished = replay.run()
        seen = {counter: result.delta[counter] for counter in OUTCOMES}
        driven = self.describe_doorbells(doorbells)
        if finished is None:
            failure = replay.failure
            tb.board.error(f"seed {self.seed} round {index}, cycle {failure.cycle}: "
                           f"{failure.text}, doorbells (first cycle, op) {driven}")
            return
        matching = [state for state in finished
                    if all(state.counts[counter] == seen[counter] for counter in OUTCOMES)]
        if not matching:
            model = {COUNTER_NAMES[c]: finished[0].counts[c] for c in OUTCOMES}
            counters = {COUNTER_NAMES[c]: seen[c] for c in OUTCOMES}
            tb.board.error(f"seed {self.seed} round {index} (cycles {result.start} to "
                           f"{result.end}): counters {counters}, model {model}, doorbells "
                           f"{driven}")
            return
        state = matching[0]
        self.totals["withdrawn"] += len(state.withdrawals)
        self.totals["waited behind a close"] += state.waited
        self.totals.update(state.timings)
        self.totals["replay width"] = max(self.totals["replay width"], replay.widest)
        tb.log.info("round %d: %d messages, %d offers, counters %s, %d waited behind a close, "
                    "withdrawn (cycle, seq) %s, doorbells %s", index, result.messages,
                    result.offers, {COUNTER_NAMES[c]: seen[c] for c in OUTCOMES if seen[c]},
                    state.waited, [(cycle, hex(seq)) for cycle, seq in state.withdrawals], driven)

    def check_bound(self, index, records):
        """At most sigma + rho t triggers in any t cycles, per regulator."""
        cycles = defaultdict(list)
        for record in records:
            if record.kind == TRIGGER:
                message = self.tb.board.messages.get(record.key)
                if message is not None:
                    cycles[message.group].append(record.ready_cycle)
                    cycles[GLOBAL].append(record.ready_cycle)
        for regulator, handshakes in cycles.items():
            sigma, num, den = self.settings[regulator]
            for first, last in window_violations(sorted(handshakes), sigma, num, den)[:1]:
                self.tb.board.error(f"seed {self.seed} round {index}: regulator {regulator} "
                                    f"passed {last - first + 1} triggers in a window of "
                                    f"{sorted(handshakes)[last] - sorted(handshakes)[first] + 1} "
                                    f"cycles (sigma {sigma} rho {num}/{den})")

    def trace(self, index, result, records, doorbells, messages):
        if not TRACE_FILE:
            return
        events = [(cycle, f"{op_name(op)}{'' if effective else ' (no effect)'} acts")
                  for cycle, op, effective in doorbells]
        for record in records:
            events.append((record.valid_cycle, f"presented {record}"))
        for message in messages:
            if message.seq in self.decided:
                events.append((self.decided[message.seq][0],
                               f"decided seq {message.seq:#x} decision {message.decision} "
                               f"group {message.group} mapped {message.mapped} "
                               f"enabled {message.enabled}"))
        with open(TRACE_FILE, "a") as out:
            out.write(f"seed {self.seed} round {index} cycles {result.start} to {result.end}\n")
            for cycle, text in sorted(events, key=lambda item: item[0]):
                out.write(f"{cycle:8d} {text}\n")

    @staticmethod
    def describe_doorbells(doorbells):
        return [(cycle, op_name(op) + ("" if effective else " (no effect)"))
                for cycle, op, effective in doorbells]

    # ------------------------------------------------------------------------
    # Table probe
    # ------------------------------------------------------------------------
    async def table_probe(self, index):
        """After the random rounds every entry must be free again: one frame of
        72 buys and sells with the stream open gives 64 triggers and 8
        table-full refusals."""
        tb = self.tb
        if self.halted:
            await self.ring(RESUME)
        bodies = []
        while len(bodies) < PROBE_MESSAGES:
            body = self.body(SHORT_TYPE, self.rng.choice(ENABLED_KEYS))
            if body_decision(self.profile, SHORT_TYPE, body):
                bodies.append(body)
        frame = self.tb.datagram(self.seq, bodies)
        self.seq += len(bodies)
        assert len(frame) <= MAX_FRAME, f"setup: probe frame of {len(frame)} bytes"
        result = await self.round(index, frames=[frame], doorbells=False, ready=False,
                                  settings=lambda _index: OPEN)
        wanted = {SENT: TABLE_ENTRIES, TABLE_FULL: PROBE_MESSAGES - TABLE_ENTRIES}
        seen = {counter: result.delta[counter] for counter in wanted}
        if seen != wanted:
            tb.board.error(f"seed {self.seed}: probe frame of {PROBE_MESSAGES} buys and sells "
                           f"gave (triggers, table full) {tuple(seen.values())}, expected "
                           f"{tuple(wanted.values())}, so entries stayed held after the random "
                           "rounds")

    # ------------------------------------------------------------------------
    # Whole test
    # ------------------------------------------------------------------------
    async def run(self):
        tb = self.tb
        await self.setup()
        for index in range(self.style["rounds"]):
            await self.round(index)
        await self.table_probe(self.style["rounds"])
        tb.log.info("seed %d totals: %s", self.seed,
                    ", ".join(f"{name} {value}" for name, value in sorted(self.totals.items())))
        for error in tb.board.errors[:12]:
            tb.log.error("failure: %s", error)
        await tb.finish()


async def run_style(dut, name):
    style = STYLES[name]
    seed = int(SEED_OVERRIDE, 0) if SEED_OVERRIDE else style["seed"]
    message = f"test_halt_random {name}: seed {seed} (replay with OFG_HALT_SEED={seed})"
    print(message, flush=True)
    tb = Testbench(dut, seed=seed, strict=False, watchdog=2_000_000)
    tb.log.info(message)
    bench = HaltBench(tb, seed, style)
    await bench.run()


# ============================================================================
# Tests
# ============================================================================
@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_halt_random_mixed(dut):
    """Every kind of tready pattern, regulator setting and doorbell action."""
    await run_style(dut, "mixed")


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_halt_random_held_stream(dut):
    """tready held long or pulsed, halts aimed at held confirms and cancels."""
    await run_style(dut, "held_stream")


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_halt_random_tight_tokens(dut):
    """Regulators drawn from the sweep, so tokens run out."""
    await run_style(dut, "tight_tokens")


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_halt_random_doorbell_bursts(dut):
    """Doorbells close together: back to back, halt while halted, resume while running."""
    await run_style(dut, "doorbell_bursts")


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_halt_random_short_messages(dut):
    """16-byte messages, so decisions come about every other cycle and can meet."""
    await run_style(dut, "short_messages")
