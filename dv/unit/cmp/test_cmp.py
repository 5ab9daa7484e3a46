# ============================================================================
# test_cmp.py
# Unit tests of ofg_cmp against the tree model
# ============================================================================

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from tree_model import (DEPTH_MIN, EXIT_DELAY, GROUPS, IST_LAND, LANES, MSG_LAND, POS_W,
                        Ensemble, ExitSchedule, nodes_per_group, trees_per_group)

TBL_NODE = 4
TBL_LEAF = 5
CTX = 8
PORTS = 2
REC_W = 7
LEN_W = 8
FEAT_W = 16
DONE_LIMIT = 400  # cycles from a message's last landing to its last exit


def field(word, index, width):
    return (word >> (index * width)) & ((1 << width) - 1)


# ----------------------------------------------------------------------------
# Messages
# ----------------------------------------------------------------------------
class Message:
    """One message: its values and its landing beats. beats holds the port 0
    beats in landing order, derived the one port 1 beat; a beat is a list of
    (feature slot, feature)."""

    def __init__(self, ident, bank, ens, values, beats, derived, ist_delay):
        self.ident = ident
        self.bank = bank
        self.ens = ens
        self.values = values
        self.beats = deque(beats)
        self.derived = derived
        self.ist_delay = ist_delay
        self.ctx = None
        self.alloc_cycle = None
        self.owed = len(beats) + (1 if derived else 0)
        self.landed = {}  # feature -> landing cycle
        self.last_push = None
        self.exits = {}  # (group, tree) -> (leaf, cycle)
        self.expect = {}  # (group, tree) -> (leaf, path features)
        for g in range(GROUPS):
            for t in range(trees_per_group(ens.shape)):
                leaf, path = ens.exit_leaf(g, t, values)
                self.expect[(g, t)] = (leaf, {f for f, _heap in path})
        self.remaining = {key: set(feats) for key, (_leaf, feats) in self.expect.items()}

    def features(self):
        feats = [f for beat in self.beats for _i, f in beat]
        if self.derived:
            feats += [f for _i, f in self.derived]
        return feats


def group_beats(rng, feats, width, spread=True):
    """Splits features into beats of 1 to width features in random slots."""
    beats = []
    index = 0
    while index < len(feats):
        size = rng.randint(1, width) if spread else width
        chunk = feats[index:index + size]
        index += size
        slots = rng.sample(range(width), len(chunk))
        beats.append(list(zip(slots, chunk)))
    return beats


# ----------------------------------------------------------------------------
# Bench
# ----------------------------------------------------------------------------
class Bench:
    def __init__(self, dut, seed, delays=(1, 2, 3), gap=0.0, exact=False):
        self.dut = dut
        self.rng = random.Random(seed)
        self.delays = delays
        self.gap = gap
        self.cycle = 0
        self.banks = {}
        self.shapes = None
        self.driven = {}
        self.handles = {}
        self.pw_beats = deque()
        # The loader holds a node beat while fsb is not ready, so cmp can see it
        # in several cycles. The hold draws come from their own generator.
        self.pw_rng = random.Random(seed + 1)
        # the canary choice of port 0 and the values of the source it does
        # not take come from a third generator, so the messages stay the same
        self.source_rng = random.Random(seed + 2)
        self.pw_shown = 0
        self.pw_stay = 1
        self.waiting = deque()
        self.active = deque()  # messages in allocation order
        self.ctx_msg = [None] * CTX
        self.next_ctx = 0
        self.next_ident = 0
        self.scheduled = [dict() for _ in range(PORTS)]  # port -> cycle -> (msg, beat)
        self.last_scheduled = [-1] * PORTS
        self.busy_expect = {}  # cycle -> contexts that must be busy
        self.ready_low = 0
        self.finished = []
        self.exact = ExitSchedule() if exact else None

    def drive(self, name, value):
        if self.driven.get(name) != value:
            if name not in self.handles:
                self.handles[name] = getattr(self.dut, name)
            self.handles[name].value = value
            self.driven[name] = value

    async def reset(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2560, unit="ps").start())
        for name in ["rst_n", "mdl_cfg_shape", "fsb_cmp_push_valid", "fsb_cmp_push_ctx",
                     "fsb_cmp_push_bank", "fsb_cmp_push_cny", "fsb_cmp_push_start",
                     "fsb_cmp_push_len", "msg_cmp_land_value", "ist_cmp_land_value",
                     "mdl_cmp_cny_land_value", "fsb_ctx_alloc_valid", "fsb_ctx_alloc_ctx",
                     "fsb_ctx_alloc_bank", "fsb_ctx_alloc_live", "mdl_pw_valid",
                     "mdl_pw_table", "mdl_pw_bank", "mdl_pw_addr", "mdl_pw_data"]:
            self.drive(name, 0)
        for _ in range(4):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        self.drive("rst_n", 1)
        await ReadOnly()
        # first cycle out of reset: nothing busy, nothing ready, no exit
        assert int(dut.cmp_fsb_busy.value) == 0, "busy in the first cycle after reset"
        assert int(dut.cmp_fsb_ready.value) == 0, "ready in the first cycle after reset"
        assert int(dut.cmp_acc_exit_valid.value) == 0, "exit after reset"
        await RisingEdge(dut.clk)

    # ------------------------------------------------------------------------
    # Profiles
    # ------------------------------------------------------------------------
    def queue_load(self, bank, ens):
        for addr, word in ens.node_beats():
            self.pw_beats.append((bank, addr, word))

    def use_bank(self, bank, ens):
        self.banks[bank] = ens
        shapes = 0
        for b, e in self.banks.items():
            shapes |= e.shape << (2 * b)
        self.shapes = shapes

    async def load(self, bank, ens):
        self.queue_load(bank, ens)
        while self.pw_beats:
            await self.step()
        self.use_bank(bank, ens)

    # ------------------------------------------------------------------------
    # Message stream
    # ------------------------------------------------------------------------
    def message(self, bank, values=None, order=None, beats=None, derived=None,
                ist_share=0.2, ist_delay=None, spread=True):
        """A message over the bank's driving features. A share of them is
        carried by the derived beat."""
        ens = self.banks[bank]
        rng = self.rng
        if values is None:
            values = {f: rng.randint(-2500, 2500) for f in range(64)}
        if beats is None:
            feats = list(order) if order is not None else ens.driving()
            if order is None:
                rng.shuffle(feats)
            ist_count = min(IST_LAND, sum(1 for _ in feats if rng.random() < ist_share))
            ist_feats, msg_feats = feats[:ist_count], feats[ist_count:]
            beats = group_beats(rng, msg_feats, MSG_LAND, spread)
            if ist_feats:
                derived = list(zip(rng.sample(range(IST_LAND), len(ist_feats)), ist_feats))
        if ist_delay is None:
            ist_delay = rng.randint(0, 14)
        msg = Message(self.next_ident, bank, ens, values, beats, derived, ist_delay)
        self.next_ident += 1
        return msg

    def submit(self, messages):
        self.waiting.extend(messages)

    def try_alloc(self):
        if not self.waiting or self.ctx_msg[self.next_ctx] is not None:
            return None
        msg = self.waiting.popleft()
        msg.ctx = self.next_ctx
        msg.alloc_cycle = self.cycle
        self.ctx_msg[msg.ctx] = msg
        self.next_ctx = (self.next_ctx + 1) % CTX
        self.active.append(msg)
        if self.exact:
            self.exact.alloc(msg.ctx)
        return msg

    def next_beat(self, port):
        """Oldest message with a beat for this port that may be announced."""
        for msg in self.active:
            if msg.alloc_cycle >= self.cycle:
                continue
            if port == 0:
                if msg.beats:
                    return msg
                continue
            if msg.derived and self.cycle >= msg.alloc_cycle + msg.ist_delay:
                return msg
            if msg.derived:
                return None
        return None

    def announce(self, ready):
        for port in range(PORTS):
            if not ready or self.rng.random() < self.gap:
                continue
            msg = self.next_beat(port)
            if msg is None:
                continue
            choices = [d for d in self.delays if self.cycle + d > self.last_scheduled[port]]
            if not choices:
                continue
            when = self.cycle + self.rng.choice(choices)
            if port == 0:
                beat = msg.beats.popleft()
            else:
                beat, msg.derived = msg.derived, None
            self.scheduled[port][when] = (msg, beat)
            self.last_scheduled[port] = when

    def source_noise(self, slots):
        return self.source_rng.getrandbits(FEAT_W * slots)

    def push_fields(self):
        valid = ctxs = banks = values = starts = lens = 0
        for port in range(PORTS):
            item = self.scheduled[port].pop(self.cycle, None)
            if item is None:
                continue
            msg, beat = item
            ens = msg.ens
            valid |= 1 << port
            ctxs |= msg.ctx << (3 * port)
            banks |= msg.bank << port
            used = dict(beat)
            covered = False
            for i in range(MSG_LAND):
                slot = port * MSG_LAND + i
                feat = used.get(i)
                value = msg.values[feat] if feat is not None else self.rng.randint(-32768, 32767)
                values |= (value & 0xFFFF) << (FEAT_W * slot)
                for g in range(GROUPS):
                    start, length = ens.directory.get((feat, g), (0, 0)) \
                        if feat is not None else (0, 0)
                    if length == 0:
                        start = self.rng.randrange(128)
                    covered |= length > 0
                    n = slot * GROUPS + g
                    starts |= start << (REC_W * n)
                    lens |= length << (LEN_W * n)
            for _i, feat in beat:
                msg.landed[feat] = self.cycle
                self.note_landing(msg, feat)
            msg.owed -= 1
            msg.last_push = self.cycle
            if covered:
                self.busy_expect.setdefault(self.cycle + 1, set()).add(msg.ctx)
        return valid, ctxs, banks, values, starts, lens

    def land_sources(self, valid, values):
        """Splits a beat into the three landing sources. Port 0 lands from msg or
        from the canary vector, and the source not taken carries noise, as do
        the sources of a port without a push."""
        width = FEAT_W * MSG_LAND
        main = values & ((1 << width) - 1)
        derived = (values >> width) & ((1 << (FEAT_W * IST_LAND)) - 1)
        msg = self.source_noise(MSG_LAND)
        canary = self.source_noise(MSG_LAND)
        use_canary = self.source_rng.random() < 0.25
        if valid & 1:
            if use_canary:
                canary = main
            else:
                msg = main
        if not valid & 2:
            derived = self.source_noise(IST_LAND)
        return int(use_canary and bool(valid & 1)), msg, derived, canary

    def note_landing(self, msg, feat):
        for key, feats in msg.remaining.items():
            if feat in feats:
                feats.discard(feat)
                if not feats and self.exact:
                    g, t = key
                    leaf = msg.expect[key][0]
                    self.exact.resolvable(msg.ctx, g, t, self.cycle + EXIT_DELAY, leaf,
                                          msg.ens.memory(t, leaf & ((1 << msg.ens.depth) - 1)))

    # ------------------------------------------------------------------------
    # One clock cycle
    # ------------------------------------------------------------------------
    async def step(self, allow_alloc=True):
        dut = self.dut
        await FallingEdge(dut.clk)
        cycle = self.cycle
        if self.shapes is not None:
            self.drive("mdl_cfg_shape", self.shapes)
            self.shapes = None

        alloc = self.try_alloc() if allow_alloc else None
        if alloc is not None:
            self.drive("fsb_ctx_alloc_valid", 1)
            self.drive("fsb_ctx_alloc_ctx", alloc.ctx)
            self.drive("fsb_ctx_alloc_bank", alloc.bank)
            self.drive("fsb_ctx_alloc_live", 1)
        else:
            self.drive("fsb_ctx_alloc_valid", 0)

        valid, ctxs, banks, values, starts, lens = self.push_fields()
        use_canary, msg_value, ist_value, canary_value = self.land_sources(valid, values)
        self.drive("fsb_cmp_push_valid", valid)
        self.drive("fsb_cmp_push_cny", use_canary)
        self.drive("msg_cmp_land_value", msg_value)
        self.drive("ist_cmp_land_value", ist_value)
        self.drive("mdl_cmp_cny_land_value", canary_value)
        if valid:
            self.drive("fsb_cmp_push_ctx", ctxs)
            self.drive("fsb_cmp_push_bank", banks)
            self.drive("fsb_cmp_push_start", starts)
            self.drive("fsb_cmp_push_len", lens)

        beat = self.pw_beats[0] if self.pw_beats else None
        if beat is not None:
            bank, addr, data = beat
            self.drive("mdl_pw_valid", 1)
            self.drive("mdl_pw_table", TBL_NODE)
            self.drive("mdl_pw_bank", bank)
            self.drive("mdl_pw_addr", addr)
            self.drive("mdl_pw_data", data)
        else:
            self.drive("mdl_pw_valid", 0)
            # a beat of another table must not disturb the node records
            self.drive("mdl_pw_table", TBL_LEAF)

        await ReadOnly()

        if beat is not None:
            assert int(dut.cmp_pw_ready.value) == 1, f"cycle {cycle}: node write refused"
            if self.pw_shown == 0:
                self.pw_stay = self.pw_rng.choice((1, 1, 1, 2, 3))
            self.pw_shown += 1
            if self.pw_shown == self.pw_stay:
                self.pw_beats.popleft()
                self.pw_shown = 0

        ready = int(dut.cmp_fsb_ready.value)
        if not ready:
            self.ready_low += 1
        busy = int(dut.cmp_fsb_busy.value)
        for ctx in self.busy_expect.pop(cycle, ()):
            assert (busy >> ctx) & 1, f"cycle {cycle}: ctx {ctx} not busy after a landing"

        self.check_exits(cycle, busy)
        self.retire(cycle, busy)
        self.announce(ready)
        self.cycle += 1

    def check_exits(self, cycle, busy):
        dut = self.dut
        slot_valid = int(dut.cmp_acc_slot_valid.value)
        slot_ctx = int(dut.cmp_acc_slot_ctx.value)
        exit_valid = int(dut.cmp_acc_exit_valid.value)
        exit_slot = int(dut.cmp_acc_exit_slot.value)
        exit_leaf = int(dut.cmp_acc_exit_leaf.value)

        if self.exact:
            order, exits = self.exact.step(cycle)
            expect_valid = (1 if order else 0) | (2 if len(order) > 1 else 0)
            assert slot_valid == expect_valid, \
                f"cycle {cycle}: slot valid {slot_valid:02b}, expected {expect_valid:02b}"
            for s, ctx in enumerate(order):
                assert field(slot_ctx, s, 3) == ctx, \
                    f"cycle {cycle}: slot {s} ctx {field(slot_ctx, s, 3)}, expected {ctx}"
            got = {p: ((exit_slot >> p) & 1, field(exit_leaf, p, POS_W))
                   for p in range(2 * GROUPS) if (exit_valid >> p) & 1}
            assert got == exits, f"cycle {cycle}: exits {got}, expected {exits}"

        for port in range(2 * GROUPS):
            if not (exit_valid >> port) & 1:
                continue
            slot = (exit_slot >> port) & 1
            assert (slot_valid >> slot) & 1, f"cycle {cycle}: exit on empty slot {slot}"
            ctx = field(slot_ctx, slot, 3)
            msg = self.ctx_msg[ctx]
            assert msg is not None, f"cycle {cycle}: exit of free ctx {ctx}"
            assert (busy >> ctx) & 1, f"cycle {cycle}: exit of ctx {ctx} while not busy"
            group = port // 2
            leaf = field(exit_leaf, port, POS_W)
            tree = leaf >> msg.ens.depth
            key = (group, tree)
            assert key in msg.expect, f"cycle {cycle}: exit of no tree {key}"
            assert key not in msg.exits, f"cycle {cycle}: second exit of {key}, msg {msg.ident}"
            want, feats = msg.expect[key]
            assert leaf == want, \
                f"cycle {cycle}: msg {msg.ident} tree {key} leaf {leaf}, expected {want}"
            missing = [f for f in feats if f not in msg.landed]
            assert not missing, f"cycle {cycle}: msg {msg.ident} tree {key} exit before {missing}"
            earliest = max(msg.landed[f] for f in feats) + EXIT_DELAY
            assert cycle >= earliest, \
                f"cycle {cycle}: msg {msg.ident} tree {key} exit before cycle {earliest}"
            msg.exits[key] = (leaf, cycle)

    def retire(self, cycle, busy):
        """Contexts are released in message order, as the scoreboard does."""
        for msg in self.active:
            if msg.owed == 0 and msg.last_push is not None:
                assert len(msg.exits) == len(msg.expect) or \
                    cycle - msg.last_push < DONE_LIMIT, \
                    f"msg {msg.ident}: {len(msg.exits)} of {len(msg.expect)} exits " \
                    f"{DONE_LIMIT} cycles after its last landing"
        while self.active:
            msg = self.active[0]
            done = msg.owed == 0 and len(msg.exits) == len(msg.expect) and \
                not (busy >> msg.ctx) & 1
            if not done:
                break
            self.active.popleft()
            self.ctx_msg[msg.ctx] = None
            self.finished.append(msg)

    async def run(self, messages, max_cycles=40000):
        self.submit(messages)
        start = self.cycle
        while self.waiting or self.active:
            assert self.cycle - start < max_cycles, "messages did not finish"
            await self.step()
        for _ in range(8):
            await self.step()
        assert int(self.dut.cmp_fsb_busy.value) == 0, "busy after drain"
        assert int(self.dut.cmp_fsb_ready.value) == 1, "not ready after drain"


# ============================================================================
# Profiles
# ============================================================================
def run_profile(rng, shape, features, spans):
    """Trees over the given features, each group's list made of runs of the
    given lengths in that order (the lengths add up to the node count)."""
    ens_nodes = nodes_per_group(shape)
    assert sum(spans) == ens_nodes
    owner = []
    for f, span in zip(features, spans):
        owner += [f] * span
    taken = {}

    def feature_of(group, tree, heap):
        index = taken.get(group, 0)
        taken[group] = index + 1
        return owner[index]

    def run_order(group, order):
        return [f for f in features if f in order]

    return Ensemble(shape, rng, feature_of=feature_of, run_order=run_order)


# ============================================================================
# Tests
# ============================================================================
@cocotb.test()
async def test_reset_idle(dut):
    """Nothing busy, ready or exiting right after reset."""
    bench = Bench(dut, 10)
    await bench.reset()
    for _ in range(3):
        await bench.step()
        assert int(dut.cmp_fsb_busy.value) == 0, "busy while idle"
    assert int(dut.cmp_fsb_ready.value) == 1, "not ready while idle"


@cocotb.test()
async def test_shapes(dut):
    """All four shapes, 32 driving features, random runs, beats and orders."""
    bench = Bench(dut, 11)
    await bench.reset()
    for shape in range(4):
        bank = shape & 1
        await bench.load(bank, Ensemble(shape, bench.rng))
        await bench.run([bench.message(bank) for _ in range(10)])


@cocotb.test()
async def test_arrival_orders(dut):
    """One value set in sorted, reversed and random orders and groupings."""
    bench = Bench(dut, 12)
    await bench.reset()
    await bench.load(0, Ensemble(1, bench.rng, features=20))
    base = bench.message(0)
    feats = base.ens.driving()
    orders = [sorted(feats), sorted(feats, reverse=True)]
    for _ in range(6):
        order = feats[:]
        bench.rng.shuffle(order)
        orders.append(order)
    msgs = [bench.message(0, values=base.values, order=o, spread=(i % 2 == 0))
            for i, o in enumerate(orders)]
    await bench.run(msgs)


@cocotb.test()
async def test_both_banks(dut):
    """Contexts of two banks with different shapes in flight together."""
    bench = Bench(dut, 15)
    await bench.reset()
    await bench.load(0, Ensemble(0, bench.rng))
    await bench.load(1, Ensemble(3, bench.rng))
    await bench.run([bench.message(i % 2) for i in range(16)])


@cocotb.test()
async def test_four_records_one_beat(dut):
    """Every lane holds four records of four features that land together.
    The lane takes one per cycle, so the last is evaluated three cycles
    after the first."""
    bench = Bench(dut, 16, delays=(2,))
    await bench.reset()
    for shape, bank in ((0, 0), (2, 1)):
        nodes = nodes_per_group(shape)
        spans = [LANES, LANES, LANES, nodes - 3 * LANES]
        feats = [3, 17, 40, 58]
        ens = run_profile(bench.rng, shape, feats, spans)
        assert all(max(ens.lane_records(g, feats).values()) == 4 for g in range(GROUPS))
        await bench.load(bank, ens)
        msgs = []
        for _ in range(4):
            beat = list(zip(bench.rng.sample(range(MSG_LAND), 4), feats))
            msgs.append(bench.message(bank, beats=[beat], derived=None))
        for msg in msgs:
            await bench.run([msg])
            last = max(cycle for _leaf, cycle in msg.exits.values())
            drain = trees_per_group(shape) // 2
            assert last <= msg.last_push + EXIT_DELAY + 3 + drain, \
                f"last exit at {last - msg.last_push} cycles after landing"


@cocotb.test()
async def test_long_runs(dut):
    """One feature drives every node of a group, so every lane has four
    records of one run, mixed with short runs in other groups."""
    bench = Bench(dut, 17)
    await bench.reset()
    rng = bench.rng
    for shape in (3, 0):

        def feature_of(group, tree, heap):
            return 9 if group % 2 == 0 else rng.choice([9, 21, 33, 44, 50])

        ens = Ensemble(shape, rng, feature_of=feature_of)
        assert ens.directory[(9, 0)] == (0, nodes_per_group(shape))
        await bench.load(0, ens)
        await bench.run([bench.message(0) for _ in range(8)])


@cocotb.test()
async def test_queue_full(dut):
    """Beats pushed back to back on both ports while every lane has four
    records per beat: the queues fill, ready falls and nothing is lost."""
    bench = Bench(dut, 18, delays=(1, 2, 3))
    await bench.reset()
    nodes = nodes_per_group(1)
    feats = [5, 12, 29, 30, 41, 63]
    spans = [64, 40, 5, 5, 5, 5]
    assert sum(spans) == nodes
    ens = run_profile(bench.rng, 1, feats, spans)
    await bench.load(0, ens)
    msgs = []
    for _ in range(24):
        beats = [[(0, 5)], [(3, 12)], [(1, 29), (2, 30)]]
        derived = [(0, 41), (5, 63)]
        msgs.append(bench.message(0, beats=beats, derived=derived, ist_delay=0))
    await bench.run(msgs)
    assert bench.ready_low > 0, "the queues never filled"


@cocotb.test()
async def test_bypass_latency(dut):
    """With free lanes a record is evaluated the cycle after it lands, so a
    tree exits four cycles after its last path feature lands."""
    bench = Bench(dut, 19, delays=(2,), gap=0.5, exact=True)
    await bench.reset()
    for shape in range(4):
        bank = shape & 1
        ens = Ensemble(shape, bench.rng)
        assert all(length <= LANES for (_s, length) in ens.directory.values())
        await bench.load(bank, ens)
        msgs = []
        for _ in range(3):
            feats = ens.driving()
            bench.rng.shuffle(feats)
            beats = [[(bench.rng.randrange(MSG_LAND), f)] for f in feats]
            msgs.append(bench.message(bank, beats=beats, derived=None))
        # one context, then two in flight
        await bench.run(msgs[:1])
        await bench.run(msgs[1:])


@cocotb.test()
async def test_many_contexts(dut):
    """Eight contexts with entries waiting in the same groups, late derived
    beats and slow lanes, so more contexts wait than a group updates."""
    bench = Bench(dut, 20, delays=(1,))
    await bench.reset()
    nodes = nodes_per_group(0)
    feats = [2, 7, 11, 19, 23, 37, 45, 52]
    spans = [40, 30, 20, 10, 8, 6, 4, 2]
    ens = run_profile(bench.rng, 0, feats, spans)
    assert sum(spans) == nodes
    await bench.load(0, ens)
    msgs = [bench.message(0, ist_share=0.4, ist_delay=bench.rng.randint(8, 30))
            for _ in range(24)]
    await bench.run(msgs)


@cocotb.test()
async def test_loader_race(dut):
    """Bank 1 loads while bank 0 contexts run, then both banks run."""
    bench = Bench(dut, 21)
    await bench.reset()
    await bench.load(0, Ensemble(0, bench.rng))
    ens1 = Ensemble(2, bench.rng, features=24)
    bench.queue_load(1, ens1)
    await bench.run([bench.message(0) for _ in range(12)])
    while bench.pw_beats:
        await bench.step()
    bench.use_bank(1, ens1)
    await bench.run([bench.message(1 - i % 2) for i in range(12)])
