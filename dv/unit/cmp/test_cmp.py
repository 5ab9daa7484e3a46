# ============================================================================
# test_cmp.py
# Unit tests of ofg_cmp against the tree model
# ============================================================================

import random
from collections import Counter, deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from tree_model import (EXIT_DELAY, GROUPS, LANE_BANKS_PER_GROUP, POS_W, ROWS,
                        Ensemble, ExitSchedule, trees_per_group)

TBL_NODE = 4
TBL_LEAF = 5
CTX = 8
LANE_BANKS = GROUPS * LANE_BANKS_PER_GROUP
LAND_PER_CYCLE = 4
MASK128 = (1 << 128) - 1


def pack(values, width):
    word = 0
    for i, v in enumerate(values):
        word |= (v & ((1 << width) - 1)) << (i * width)
    return word


def field(word, index, width):
    return (word >> (index * width)) & ((1 << width) - 1)


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.banks = {}
        self.sched = ExitSchedule()
        self.queues = [deque() for _ in range(LANE_BANKS)]
        self.queued = Counter()  # ctx -> rows waiting in the queues
        self.issued = {}  # cycle -> set of contexts with rows issued
        self.paths = {}  # ctx -> {(group, tree): [exit leaf, path heaps not issued, cycle]}
        self.ctx_bank = {}
        self.ctx_values = {}
        self.ctx_live = set()
        self.exits_seen = {}
        self.beats = deque()
        self.shapes = None
        self.driven = {}  # input -> value last written
        self.handles = {}

    def drive(self, name, value):
        """Write an input only when its value changes."""
        if self.driven.get(name) != value:
            if name not in self.handles:
                self.handles[name] = getattr(self.dut, name)
            self.handles[name].value = value
            self.driven[name] = value

    async def reset(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2560, unit="ps").start())
        for name in ["rst_n", "mdl_cfg_shape", "fsb_cmp_row_valid", "fsb_cmp_row_ctx",
                     "fsb_cmp_row_bank", "fsb_cmp_row_addr", "fsb_cmp_row_value",
                     "fsb_ctx_alloc_valid", "fsb_ctx_alloc_ctx", "fsb_ctx_alloc_bank",
                     "fsb_ctx_alloc_live", "mdl_pw_valid", "mdl_pw_table", "mdl_pw_bank",
                     "mdl_pw_addr", "mdl_pw_data"]:
            self.drive(name, 0)
        for _ in range(4):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        assert int(dut.cmp_pw_ready.value) == 0, "pw ready during reset"
        self.drive("rst_n", 1)
        await RisingEdge(dut.clk)

    # ------------------------------------------------------------------------
    # Profile
    # ------------------------------------------------------------------------
    def use_bank(self, bank, ensemble):
        self.banks[bank] = ensemble
        shapes = 0
        for b, ens in self.banks.items():
            shapes |= ens.shape << (2 * b)
        # applied at the next falling edge, outside the read-only phase
        self.shapes = shapes

    def node_beats(self, bank, ensemble, full=False):
        beats = deque()
        for lb in range(LANE_BANKS):
            count = ROWS if full else len(ensemble.rows[lb])
            for row in range(count):
                word = ensemble.row_word(lb, row)
                addr = (lb * ROWS + row) * 2
                beats.append((bank, addr, word & MASK128))
                beats.append((bank, addr + 1, word >> 128))
        return beats

    async def load(self, bank, ensemble, full=False):
        self.beats = self.node_beats(bank, ensemble, full)
        while self.beats:
            await self.step()
        self.use_bank(bank, ensemble)

    # ------------------------------------------------------------------------
    # Messages
    # ------------------------------------------------------------------------
    def message(self, bank, order=None):
        ens = self.banks[bank]
        feats = sorted({f for (f, _lb) in ens.directory})
        values = {f: self.rng.randint(-2500, 2500) for f in range(64)}
        if order is None:
            order = feats[:]
            self.rng.shuffle(order)
        return dict(bank=bank, values=values, order=list(order))

    def land(self, ctx, feat):
        ens = self.banks[self.ctx_bank[ctx]]
        value = self.ctx_values[ctx][feat]
        for lb, row in ens.feature_rows.get(feat, []):
            self.queues[lb].append((ctx, self.ctx_bank[ctx], row, value))
            self.queued[ctx] += 1

    def alloc_model(self, ctx, bank, msg):
        self.sched.alloc(ctx)
        self.ctx_bank[ctx] = bank
        self.ctx_values[ctx] = msg["values"]
        self.paths[ctx] = {}
        self.exits_seen[ctx] = set()
        self.ctx_live.add(ctx)

    def note_issue(self, lb, ctx, row, cycle):
        """A tree resolves EXIT_DELAY cycles after the last node on its
        path issues."""
        ens = self.banks[self.ctx_bank[ctx]]
        group = lb // LANE_BANKS_PER_GROUP
        paths = self.paths[ctx]
        for tree, heap in ens.row_nodes[(lb, row)]:
            state = paths.get((group, tree))
            if state is None:
                leaf, path = ens.exit_leaf(group, tree, self.ctx_values[ctx])
                state = paths[(group, tree)] = [leaf, set(path), cycle]
            waiting = state[1]
            if heap in waiting:
                waiting.discard(heap)
                state[2] = max(state[2], cycle)
                if not waiting:
                    self.sched.resolvable(ctx, group, tree, state[2] + EXIT_DELAY, state[0],
                                          ens.memory(tree, state[0]))

    def total_trees(self, ctx):
        return GROUPS * trees_per_group(self.banks[self.ctx_bank[ctx]].shape)

    # ------------------------------------------------------------------------
    # One clock cycle
    # ------------------------------------------------------------------------
    async def step(self, alloc=None, lands=()):
        dut = self.dut
        await FallingEdge(dut.clk)
        cycle = self.cycle
        if self.shapes is not None:
            self.drive("mdl_cfg_shape", self.shapes)
            self.shapes = None

        if alloc is not None:
            ctx, bank, msg = alloc
            self.drive("fsb_ctx_alloc_valid", 1)
            self.drive("fsb_ctx_alloc_ctx", ctx)
            self.drive("fsb_ctx_alloc_bank", bank)
            self.drive("fsb_ctx_alloc_live", 1)
        else:
            self.drive("fsb_ctx_alloc_valid", 0)

        for ctx, feat in lands:
            self.land(ctx, feat)

        # row fields of idle lane banks are left as they were
        valid = ctxs = banks = addrs = values = 0
        issued_ctx = set()
        for lb, queue in enumerate(self.queues):
            if queue:
                ctx, bank, row, value = queue.popleft()
                self.queued[ctx] -= 1
                valid |= 1 << lb
                ctxs |= ctx << (3 * lb)
                banks |= bank << lb
                addrs |= row << (5 * lb)
                values |= (value & 0xFFFF) << (16 * lb)
                self.note_issue(lb, ctx, row, cycle)
                issued_ctx.add(ctx)
        self.issued[cycle] = issued_ctx
        self.issued.pop(cycle - 3, None)
        self.drive("fsb_cmp_row_valid", valid)
        if valid:
            self.drive("fsb_cmp_row_ctx", ctxs)
            self.drive("fsb_cmp_row_bank", banks)
            self.drive("fsb_cmp_row_addr", addrs)
            self.drive("fsb_cmp_row_value", values)

        beat = self.beats[0] if self.beats else None
        if beat is not None:
            bank, addr, data = beat
            self.drive("mdl_pw_valid", 1)
            self.drive("mdl_pw_table", TBL_NODE)
            self.drive("mdl_pw_bank", bank)
            self.drive("mdl_pw_addr", addr)
            self.drive("mdl_pw_data", data)
        else:
            self.drive("mdl_pw_valid", 0)
            # a beat of another table must not disturb the node memories
            self.drive("mdl_pw_table", TBL_LEAF)

        if alloc is not None:
            self.alloc_model(alloc[0], alloc[1], alloc[2])

        await ReadOnly()

        # loader handshake
        if beat is not None:
            ready = int(dut.cmp_pw_ready.value)
            lb = (beat[1] >> 6) & 63
            expect = 0 if (beat[1] & 1) and (valid >> lb) & 1 else 1
            assert ready == expect, f"cycle {cycle}: pw ready {ready}, expected {expect}"
            if ready:
                self.beats.popleft()

        # exits
        order, exits = self.sched.step(cycle)
        slot_valid = int(dut.cmp_acc_slot_valid.value)
        expect_slot_valid = (1 if len(order) > 0 else 0) | (2 if len(order) > 1 else 0)
        assert slot_valid == expect_slot_valid, \
            f"cycle {cycle}: slot valid {slot_valid:02b}, expected {expect_slot_valid:02b}"
        if order:
            slot_ctx = int(dut.cmp_acc_slot_ctx.value)
            for s, ctx in enumerate(order):
                got = field(slot_ctx, s, 3)
                assert got == ctx, f"cycle {cycle}: slot {s} ctx {got}, expected {ctx}"
        exit_valid = int(dut.cmp_acc_exit_valid.value)
        expect_valid = sum(1 << port for port in exits)
        if exit_valid != expect_valid:
            for port in range(2 * GROUPS):
                got_valid = (exit_valid >> port) & 1
                assert got_valid or port not in exits, \
                    f"cycle {cycle}: port {port} missing exit {exits.get(port)}"
                assert not got_valid or port in exits, \
                    f"cycle {cycle}: port {port} unexpected exit"
        if exits:
            exit_slot = int(dut.cmp_acc_exit_slot.value)
            exit_leaf = int(dut.cmp_acc_exit_leaf.value)
            for port, (slot, leaf) in exits.items():
                got = ((exit_slot >> port) & 1, field(exit_leaf, port, POS_W))
                assert got == (slot, leaf), \
                    f"cycle {cycle}: port {port} exit {got}, expected {(slot, leaf)}"
                self.exits_seen[order[slot]].add((port // 2, leaf))

        # busy
        busy = int(dut.cmp_fsb_busy.value)
        recent = self.issued.get(cycle - 1, set()) | self.issued.get(cycle - 2, set())
        for ctx in range(CTX):
            expect = ctx in recent or ctx in order or \
                (ctx in self.sched.count and self.sched.pending(ctx, cycle) > 0)
            assert ((busy >> ctx) & 1) == int(expect), \
                f"cycle {cycle}: ctx {ctx} busy {(busy >> ctx) & 1}, expected {int(expect)}"
        self.cycle += 1

    # ------------------------------------------------------------------------
    # Message stream
    # ------------------------------------------------------------------------
    def ctx_free(self, ctx):
        if ctx not in self.ctx_live:
            return True
        if not self.sched.done(ctx, self.total_trees(ctx)):
            return False
        if self.queued[ctx]:
            return False
        recent = self.issued.get(self.cycle - 1, set()) | self.issued.get(self.cycle - 2, set())
        return ctx not in recent

    async def run(self, messages, fill_first=False, max_cycles=20000):
        """Allocate in order over eight contexts, land four features per
        cycle, oldest message first."""
        waiting = list(messages)
        active = []  # [ctx, msg, next feature index, alloc cycle]
        next_ctx = 0
        finished = 0
        start = self.cycle
        while finished < len(messages) or active:
            assert self.cycle - start < max_cycles, "messages did not finish"
            alloc = None
            if waiting and self.ctx_free(next_ctx) and \
                    not any(a[0] == next_ctx for a in active):
                msg = waiting.pop(0)
                alloc = (next_ctx, msg["bank"], msg)
                active.append([next_ctx, msg, 0, self.cycle])
                next_ctx = (next_ctx + 1) % CTX
            hold = fill_first and waiting and len(active) < CTX
            lands = []
            if not hold:
                for entry in active:
                    ctx, msg, index, when = entry
                    while index < len(msg["order"]) and len(lands) < LAND_PER_CYCLE \
                            and when < self.cycle:
                        lands.append((ctx, msg["order"][index]))
                        index += 1
                    entry[2] = index
                    if fill_first and lands:
                        break
            await self.step(alloc=alloc, lands=lands)
            for entry in list(active):
                ctx, msg, index, _ = entry
                if index == len(msg["order"]) and self.sched.done(ctx, self.total_trees(ctx)):
                    active.remove(entry)
                    finished += 1
                    self.check_exits(ctx, msg)
        for _ in range(EXIT_DELAY + 2):
            await self.step()
        assert int(self.dut.cmp_fsb_busy.value) == 0, "busy after drain"

    def check_exits(self, ctx, msg):
        ens = self.banks[msg["bank"]]
        expect = set()
        for g in range(GROUPS):
            for t in range(trees_per_group(ens.shape)):
                expect.add((g, ens.exit_leaf(g, t, msg["values"])[0]))
        assert self.exits_seen[ctx] == expect, f"ctx {ctx}: exit leaves differ"


# ============================================================================
# Tests
# ============================================================================
@cocotb.test()
async def test_shapes(dut):
    """All four shapes, random ensembles and arrival orders."""
    bench = Bench(dut, 11)
    await bench.reset()
    for shape in range(4):
        bank = shape & 1
        ens = Ensemble(shape, bench.rng)
        await bench.load(bank, ens)
        msgs = [bench.message(bank) for _ in range(12)]
        await bench.run(msgs)


@cocotb.test()
async def test_arrival_orders(dut):
    """One ensemble and one value set in reversed, sorted and random orders."""
    bench = Bench(dut, 12)
    await bench.reset()
    ens = Ensemble(1, bench.rng, features=12)
    await bench.load(0, ens)
    base = bench.message(0)
    orders = [sorted(base["order"]), sorted(base["order"], reverse=True)]
    for _ in range(6):
        order = base["order"][:]
        bench.rng.shuffle(order)
        orders.append(order)
    msgs = [dict(bank=0, values=base["values"], order=o) for o in orders]
    await bench.run(msgs)


@cocotb.test()
async def test_feature_127_nodes(dut):
    """Depth 7, every node of group 0 on one feature."""
    bench = Bench(dut, 13)
    await bench.reset()
    rng = bench.rng

    def feature_of(group, tree, heap):
        return 9 if group == 0 else rng.randrange(64)

    ens = Ensemble(3, rng, feature_of=feature_of)
    assert sum(len(v) for (f, lb), v in ens.directory.items()
               if f == 9 and lb < LANE_BANKS_PER_GROUP) == 16
    await bench.load(0, ens)
    await bench.run([bench.message(0) for _ in range(6)])


@cocotb.test()
async def test_eight_contexts(dut):
    """Eight contexts allocated before any feature lands."""
    bench = Bench(dut, 14)
    await bench.reset()
    ens = Ensemble(0, bench.rng, features=16)
    await bench.load(0, ens)
    await bench.run([bench.message(0) for _ in range(16)], fill_first=True)


@cocotb.test()
async def test_both_banks(dut):
    """Messages of two banks with different shapes in flight together."""
    bench = Bench(dut, 15)
    await bench.reset()
    await bench.load(0, Ensemble(0, bench.rng, features=16))
    await bench.load(1, Ensemble(3, bench.rng, features=16))
    await bench.run([bench.message(i % 2) for i in range(16)])


@cocotb.test()
async def test_loader_race(dut):
    """Bank 1 loads every row while bank 0 messages issue rows."""
    bench = Bench(dut, 16)
    await bench.reset()
    await bench.load(0, Ensemble(0, bench.rng, features=16))
    ens1 = Ensemble(2, bench.rng, features=24)
    bench.beats = bench.node_beats(1, ens1, full=True)
    while bench.beats:
        await bench.run([bench.message(0) for _ in range(8)])
    bench.use_bank(1, ens1)
    await bench.run([bench.message(1) for _ in range(8)] + [bench.message(0) for _ in range(4)])
