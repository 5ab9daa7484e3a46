# ============================================================================
# test_soak.py
# Seeded random soak of every feature at once
# ============================================================================

import copy
import random

import cocotb
from cocotb.triggers import ClockCycles, Lock

from ofgmodel import params as p
from ofgmodel.canary import passing_vectors
from ofgmodel.ensemble import random_ensemble
from ofgmodel.feed import build_body
from ofgmodel.instruments import MAP, Crowding
from ofgmodel.log import RECORD_BYTES, LogRecord
from ofgmodel.profile import Profile
from ofgmodel.profiles import _quantizers, random_template, tuned_thresholds
from ofgmodel.stats import early_bounds, log_fields
from ofgmodel.vectors import canary_rows, random_quote
from ofgtb import Testbench
from tbx_host import canary, check_accounting
from tbx_profiles import with_ensemble
from test_halt_random import (ACTIONS_HALTED, ACTIONS_RUNNING, GLOBAL, HALT, LOG_BASE, LOG_SIZE,
                              RESUME, HaltBench)

# ============================================================================
# Instruments and message layouts
# ============================================================================
TRAFFIC_KEYS = [0x00A7_0000 + 0x101 * index for index in range(8)]
TRAFFIC_GROUPS = [1, 1, 1, 2, 2, 5, 6, 7]
FIRST_SLOT = 21
DISABLED_KEY = 0x00A7_8000
DISABLED_SLOT = 60
UNMAPPED_KEY = 0x00A7_9000
NEW_SLOT = 200
MOVE_TARGET = 0x0051_D2F4
CROWD_SLOTS = 1000
RESIDENTS_IN_TRAFFIC = 3

LENGTHS = (16, 24, 32, 40, 64)
SHORT_LIMIT = 32
FIELDS = 4
DERIVED = ((0, 4), (3, 5), (5, 6))
CONSTANT_FEATURE = 7
MAX_FRAME = 1518
MOST_MESSAGES = 42
CANARY_VECTORS = 8
MASK32 = 0xFFFF_FFFF

FIELD_NAMES = ("seq", "score", "epoch", "slot", "decision", "canary", "unmapped", "abort",
               "unknown", "no_model")

# ============================================================================
# Styles
# ============================================================================
# ready weights: open, hold, pulse, random
STYLES = {
    "mixed": dict(seed=5101, shape=2, second=0, early=False, rounds=10, frames=(10, 16),
                  tight=0.6, ready=(4, 2, 3, 2), doorbell_gap=(80, 700), aimed=0.3, short=0.15,
                  filler=0.15, corrupt=0.08, line=0.4,
                  plan=(("add", "swap"), ("move", "delete"), ("rollback", "repoint"),
                        ("swap", "add"), ("delete",), ("rollback",))),
    "line_rate": dict(seed=5202, shape=0, second=1, early=True, rounds=9, frames=(14, 22),
                      tight=0.5, ready=(5, 1, 2, 2), doorbell_gap=(120, 900), aimed=0.2,
                      short=0.05, filler=0.1, corrupt=0.05, line=0.85,
                      plan=(("swap", "move"), ("add", "delete"), ("rollback",),
                            ("repoint", "swap"), ("rollback", "add"))),
    "held_stream": dict(seed=5303, shape=3, second=2, early=False, rounds=9, frames=(8, 14),
                        tight=0.4, ready=(2, 4, 4, 1), doorbell_gap=(60, 400), aimed=0.8,
                        short=0.5, filler=0.2, corrupt=0.1, line=0.3,
                        plan=(("move", "swap"), ("repoint",), ("rollback", "delete"),
                              ("add", "swap"), ("rollback",))),
    "tight_edits": dict(seed=5404, shape=1, second=3, early=True, rounds=10, frames=(10, 16),
                        tight=0.9, ready=(3, 3, 3, 2), doorbell_gap=(30, 300), aimed=0.4,
                        short=0.25, filler=0.2, corrupt=0.1, line=0.5,
                        plan=(("add", "delete", "swap"), ("move", "repoint"),
                              ("rollback", "add"), ("delete", "swap"), ("repoint",),
                              ("rollback",))),
}


# ============================================================================
# Profiles
# ============================================================================
def soak_profile(seed, shape, early):
    """Five types of 16 to 64 bytes over the same four fields, three derived
    features and a constant, with about 90 % of messages buy or sell."""
    rng = random.Random(seed)
    fields = list(range(FIELDS))
    constants = [(rng.randint(-300, 300), CONSTANT_FEATURE)]
    types = [random_template(rng, 0x41 + index, length, fields, DERIVED, constants)
             for index, length in enumerate(LENGTHS)]
    quantizers = _quantizers(rng, types)
    features = fields + [feature for _select, feature in DERIVED] + [CONSTANT_FEATURE]
    ensemble = random_ensemble(shape, seed * 7919 + shape, features)
    profile = Profile(ensemble=ensemble, types=types + [None] * (16 - len(types)),
                      quantizers=quantizers, early=early, ewma_k=3)
    profile.buy, profile.sell = tuned_thresholds(profile, seed, 0.45, 0.45)
    return profile


def standby_profile(first, seed, shape):
    """Same templates and EWMA setting, another ensemble and shape."""
    features = sorted(first.ensemble.used_features())
    profile = with_ensemble(first, random_ensemble(shape, seed, features))
    profile.buy, profile.sell = tuned_thresholds(profile, seed, 0.45, 0.45)
    return profile


# ============================================================================
# Bench
# ============================================================================
class SoakBench(HaltBench):
    """The halt bench with several message types, more instruments and
    groups, line-rate bursts, and map edits, swaps and rollbacks meeting the
    traffic.

    Admission is replayed per round as in the halt bench. Every command that
    decides which messages see an edit or a bank is rung where the model can
    place it exactly: map edits on keys that no message in flight carries,
    commits at a sequence ahead of every frame built, and rollbacks once
    every message sent has retired."""

    def __init__(self, tb, seed, style):
        super().__init__(tb, seed, style)
        self.profile = soak_profile(seed, style["shape"], style["early"])
        self.profiles = (self.profile, standby_profile(self.profile, seed + 77, style["second"]))
        self.lock = Lock()
        self.active_keys = list(TRAFFIC_KEYS)
        self.groups = sorted(set(TRAFFIC_GROUPS))
        self.regulator_list = self.groups + [GLOBAL]
        self.settings = {index: None for index in self.regulator_list}
        self.next_slot = NEW_SLOT
        self.paused = False
        self.acting = False
        self.crowding = None
        self.loaded = {0: 0}
        self.round_index = 0
        self.moved = False
        self.canary_running = False
        self.host_done = True
        self.records = {}
        self.host_log = []
        self._wrap_doorbell()

    def _wrap_doorbell(self):
        # Descriptor writes of two commands must not interleave, and the
        # kill switch rings from its own task.
        tb = self.tb
        plain = tb.doorbell

        async def doorbell(words):
            async with self.lock:
                return await plain(words)
        tb.doorbell = doorbell

    async def ring(self, op, release=None):
        async with self.lock:
            await super().ring(op, release)

    # ------------------------------------------------------------------------
    # Setup
    # ------------------------------------------------------------------------
    async def setup(self):
        tb = self.tb
        await tb.start()
        await self.start_log()
        await tb.load(0, self.profile)

        # crowded buckets for the move
        self.crowding = Crowding(MOVE_TARGET, {0: (1,)}, seed=self.seed, slot_base=CROWD_SLOTS)
        for op, key, slot in self.crowding.edits:
            if op == MAP:
                await tb.inst_map(key, slot, slot & 63)
            else:
                await tb.inst_unmap(key)
        for index, (key, slot, _other) in enumerate(self.crowding.residents
                                                    [:RESIDENTS_IN_TRAFFIC]):
            await tb.inst_map(key, slot, self.groups[index % len(self.groups)])
            self.active_keys.append(key)

        # traffic instruments
        for index, key in enumerate(TRAFFIC_KEYS):
            await tb.inst_map(key, FIRST_SLOT + index, TRAFFIC_GROUPS[index])
        await tb.inst_map(DISABLED_KEY, DISABLED_SLOT, self.groups[0], enable=False)
        await tb.commit(0)

        # first datagram takes the armed commit
        tb.send(tb.datagram(self.seq, [self.body(2, TRAFFIC_KEYS[0])]))
        self.seq += 1
        await tb.drain(100)
        await tb.check_deferred()
        await self.decisions(len(tb.board.order))

    # ------------------------------------------------------------------------
    # Traffic
    # ------------------------------------------------------------------------
    def key(self):
        draw = self.rng.random()
        if draw < 0.06:
            return DISABLED_KEY
        if draw < 0.12:
            return UNMAPPED_KEY
        return self.rng.choice(self.active_keys)

    def body(self, type_index, key):
        return build_body(self.rng, self.profile, type_index, LENGTHS[type_index],
                          random_quote(self.rng, key), self.tb.model.feed)

    def message_type(self, line):
        short = [index for index, length in enumerate(LENGTHS) if length < SHORT_LIMIT]
        long = [index for index, length in enumerate(LENGTHS) if length >= SHORT_LIMIT]
        if not line and self.rng.random() < self.style["short"]:
            return self.rng.choice(short)
        return self.rng.choice(long)

    def build(self, line):
        """One datagram of mixed types and the cycles to leave after it.

        Messages shorter than 32 bytes arrive faster than they are evaluated,
        so each one adds two idle cycles to keep the payload FIFO from
        dropping a datagram.
        """
        style = self.style
        count = MOST_MESSAGES if line else self.rng.randint(1, MOST_MESSAGES)
        types = [self.message_type(line) for _ in range(count)]
        bodies = [self.body(type_index, self.key()) for type_index in types]
        if not line and self.rng.random() < style["filler"]:
            body = self.tb.unknown_body(self.rng.randint(60, 500), self.rng)
            bodies.insert(self.rng.randint(0, len(bodies)), body)
            types.append(None)
        while len(bodies) > 1 and len(self.tb.datagram(self.seq, bodies)) > MAX_FRAME:
            bodies.pop()
        corrupt = self.rng.random() < style["corrupt"]
        frame = self.tb.datagram(self.seq, bodies, corrupt=corrupt)
        self.seq = (self.seq + len(bodies)) & MASK32
        short = sum(1 for body in bodies if len(body) < SHORT_LIMIT)
        return frame, 2 * short

    def frame(self):
        return self.build(False)

    async def traffic(self, count):
        """Frames until count are sent, the host commands of the round have
        ended and no switch is left armed."""
        tb = self.tb
        line = False
        sent = 0
        while sent < count or not self.host_done or tb.model.armed is not None:
            sent += 1
            while len(tb.pending) > 2 or self.paused:
                await ClockCycles(tb.dut.clk, 16)

            # bursts of full datagrams back to back, or sparse frames
            if self.rng.random() < 0.3:
                line = self.rng.random() < self.style["line"]
            line = line and not self.canary_running
            frame, settle = self.build(line)
            tb.send(frame)

            # A canary vector runs only in receive idle time, so a running canary
            # gets a gap after every frame.
            if self.canary_running:
                await self.frame_sent(frames=len(tb.frame_results) + len(tb.pending))
                await ClockCycles(tb.dut.clk, settle + self.rng.randint(60, 400))
            elif settle or (not line and self.rng.random() < 0.5):
                await ClockCycles(tb.dut.clk, settle + self.rng.randint(10, 500))
        await tb.traffic_idle(self.rng.randint(20, 300))

    async def frame_sent(self, frames):
        tb = self.tb
        await tb.wait_until(lambda: len(tb.frame_results) >= frames, 40000, "frame start")
        timing = tb.board.frames and list(tb.board.frames.values())[-1][1]
        while timing and tb.cycle < timing.end_cycle:
            await ClockCycles(tb.dut.clk, 8)

    # ------------------------------------------------------------------------
    # Kill switch and host commands
    # ------------------------------------------------------------------------
    async def kill_switch(self):
        tb = self.tb
        host = cocotb.start_soon(self.host_actions())
        low, high = self.style["doorbell_gap"]
        while not self.stop:
            await ClockCycles(tb.dut.clk, self.rng.randint(low, high))
            while self.paused and not self.stop:
                await ClockCycles(tb.dut.clk, 16)
            if self.stop:
                break
            self.acting = True
            table = ACTIONS_HALTED if self.halted else ACTIONS_RUNNING
            action = self.rng.choices([ops for ops, _ in table], [w for _, w in table])[0]
            if action[0] == HALT and not self.halted and self.rng.random() < self.style["aimed"]:
                await self.aimed_halt()
                action = action[1:]
            for op in action:
                await self.ring(op)
            self.acting = False
        await host

    async def host_actions(self):
        plan = self.style["plan"]
        actions = list(plan[self.round_index % len(plan)])
        self.rng.shuffle(actions)
        for name in actions:
            await ClockCycles(self.tb.dut.clk, self.rng.randint(100, 1500))
            await getattr(self, f"do_{name}")()
        self.host_done = True

    async def quiesce(self, what):
        """Until every message of every frame sent so far has retired."""
        tb = self.tb
        frames = len(tb.frame_results) + len(tb.pending)
        await tb.wait_until(lambda: len(tb.frame_results) >= frames, 40000,
                            f"{what}: frames sent before it")
        wanted = len(tb.board.order)
        for _ in range(800):
            retired, _resp = await tb.read(p.OFG_REG_STATS + 4 * p.OFG_STAT_RETIRED)
            if retired >= wanted:
                return
            await ClockCycles(tb.dut.clk, 20)
        tb.board.error(f"{what}: {retired} of {wanted} messages retired")

    def note(self, text):
        self.host_log.append((self.tb.cycle, text))
        self.tb.log.info("cycle %d: %s", self.tb.cycle, text)

    async def do_add(self):
        key = (0x00B0_0000 + self.rng.getrandbits(16)) | 1
        if key in self.active_keys or self.tb.model.map.lookup(key) is not None:
            return

        # keep the free entry that the planned move needs
        target = self.crowding.target
        scratch = copy.deepcopy(self.tb.model.map)
        scratch.map(key, self.next_slot, 0, True, True)
        if not self.moved:
            plan = scratch.plan_move(target)
            if plan is None or plan.resident != self.crowding.residents[0][0]:
                return
        slot = self.next_slot
        self.next_slot += 1
        group = self.rng.choice(self.groups)
        enable = self.rng.random() < 0.85
        self.note(f"inst_map {key:#010x} slot {slot} group {group} enable {int(enable)}")
        want = copy.deepcopy(self.tb.model.map).edit_map(key, slot, group, enable, True)
        status = await self.tb.inst_map(key, slot, group, enable=enable)
        if want.code == p.OFG_ST_OK and status.detail != want.detail:
            self.tb.board.error(f"inst_map {key:#010x}: detail {status.detail:#x}, model "
                                f"{want.detail:#x}")
        self.active_keys.append(key)

    def editable(self):
        # Residents stay mapped, so that both buckets of the move target stay full.
        residents = {key for key, _slot, _other in self.crowding.residents}
        return [key for key in self.active_keys[1:] if key not in residents]

    async def do_delete(self):
        keys = self.editable()
        if not keys:
            return
        key = self.rng.choice(keys)
        self.active_keys.remove(key)
        await self.quiesce(f"inst_unmap {key:#010x}")
        self.note(f"inst_unmap {key:#010x}")
        await self.tb.inst_unmap(key)

    async def do_repoint(self):
        keys = self.editable()
        if not keys:
            return
        key = self.rng.choice(keys)
        self.active_keys.remove(key)
        await self.quiesce(f"inst_map {key:#010x} to a new slot")
        slot = self.next_slot
        self.next_slot += 1
        group = self.rng.choice(self.groups)
        self.note(f"inst_map {key:#010x} to slot {slot} group {group}")
        await self.tb.inst_map(key, slot, group, reset_state=self.rng.random() < 0.5)
        self.active_keys.append(key)

    async def do_move(self):
        # The resident that moves stays in the traffic, because a lookup must
        # find it at every step of the move.
        tb = self.tb
        target = self.crowding.target
        if self.moved:
            return
        self.moved = True
        plan = tb.model.map.plan_move(target)
        if plan is None or plan.resident != self.crowding.residents[0][0]:
            tb.board.error(f"setup: no move of the resident in traffic for {target:#010x}")
            return
        slot = self.next_slot
        self.next_slot += 1
        group = self.rng.choice(self.groups)
        want = copy.deepcopy(tb.model.map).edit_map(target, slot, group, True, True)
        self.note(f"inst_map {target:#010x} moves {plan.resident:#010x}")
        status = await tb.inst_map(target, slot, group)
        if status.detail != want.detail or want.move is None:
            tb.board.error(f"inst_map {target:#010x}: detail {status.detail:#x}, model "
                           f"{want.detail:#x} with move {want.move}")
        self.active_keys.append(target)

    async def do_swap(self):
        tb = self.tb
        model = tb.model
        if model.armed is not None or model.active is None:
            return
        standby = 1 - model.active
        choice = 1 - self.loaded[model.active]
        profile = self.profiles[choice]
        self.loaded[standby] = choice
        self.note(f"mdl_load bank {standby}")
        await tb.load(standby, profile)
        vectors = passing_vectors(profile, canary_rows(profile, self.rng, CANARY_VECTORS))
        self.note(f"mdl_canary bank {standby}")
        self.canary_running = True
        await canary(tb, standby, vectors, p.OFG_ST_OK, slot=standby)
        self.canary_running = False

        # ahead of every frame built, so the model and the design switch at one message
        target = (self.seq + self.rng.randint(20, 120)) & MASK32
        self.note(f"mdl_commit bank {standby} at_seq {target:#x}")
        await tb.commit(standby, at_seq=target, force=False)

    async def do_rollback(self):
        tb = self.tb
        self.paused = True
        while self.acting:
            await ClockCycles(tb.dut.clk, 8)
        await self.quiesce("mdl_rollback")
        self.note("mdl_rollback with every message retired")
        await tb.rollback()
        self.paused = False

    # ------------------------------------------------------------------------
    # Rounds and checks
    # ------------------------------------------------------------------------
    async def round(self, index, **options):
        self.round_index = index
        self.host_done = False
        result = await super().round(index, **options)
        await self.tb.check_deferred()
        return result

    async def decisions(self, messages):
        """Log records by sequence, kept whole for the field check."""
        tb = self.tb
        start = self.log_index
        decided = await super().decisions(messages)
        index = start
        while index != self.log_index:
            data = tb.ram.read(LOG_BASE + RECORD_BYTES * index, RECORD_BYTES)
            record = LogRecord.decode(data)
            self.records[record.seq] = record
            index = (index + 1) % LOG_SIZE
        return decided

    def offers(self, index, messages):
        tb = self.tb
        for message in messages:
            record = self.records.get(message.seq)
            if record is None:
                continue
            expected = log_fields(message)
            seen = record.fields(FIELD_NAMES)
            if seen != expected:
                tb.board.error(f"seed {self.seed} round {index}: log record {seen}, model "
                               f"{expected}")
                continue
            self.totals["log records checked"] += 1
            must, may = early_bounds(message)
            if not must <= record.early <= may:
                tb.board.error(f"seed {self.seed} round {index}: log record of seq "
                               f"{message.seq:#x} early {record.early}, model allows "
                               f"{int(must)} to {int(may)}")
        return super().offers(index, messages)

    async def run(self):
        tb = self.tb
        await self.setup()
        for index in range(self.style["rounds"]):
            await self.round(index)
        if self.halted:
            await self.ring(RESUME)
        await tb.drain()
        await tb.check_deferred()
        await tb.check_engine()
        await check_accounting(tb)
        tb.log.info("seed %d host commands: %s", self.seed,
                    "; ".join(f"{cycle} {text}" for cycle, text in self.host_log))
        tb.log.info("seed %d totals: %s", self.seed,
                    ", ".join(f"{name} {value}" for name, value in sorted(self.totals.items())))
        tb.log.info("model switches (seq, bank, epoch): %s",
                    [(hex(seq), bank, epoch) for seq, bank, epoch in tb.model.switches])
        for error in tb.board.errors[:12]:
            tb.log.error("failure: %s", error)
        await tb.finish()


async def run_style(dut, name):
    style = STYLES[name]
    tb = Testbench(dut, seed=style["seed"], strict=False, watchdog=2_000_000)
    tb.log.info("test_soak %s: seed %d", name, style["seed"])
    await SoakBench(tb, style["seed"], style).run()


# ============================================================================
# Tests
# ============================================================================
@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_soak_mixed(dut):
    """Every feature at once, sparse and line-rate traffic in equal parts."""
    await run_style(dut, "mixed")


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_soak_line_rate(dut):
    """Mostly full datagrams back to back on 128 trees, with early decision."""
    await run_style(dut, "line_rate")


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_soak_held_stream(dut):
    """Short messages and tready held long, halts aimed at held confirms."""
    await run_style(dut, "held_stream")


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_soak_tight_edits(dut):
    """Regulators from the sweep and map edits close together, early decision."""
    await run_style(dut, "tight_edits")
