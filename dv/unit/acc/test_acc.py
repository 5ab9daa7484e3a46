# ============================================================================
# test_acc.py
# Unit tests of ofg_acc exits, decisions and scores
# ============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from ofgmodel.ensemble import decide

GROUPS = 16
POS_W = 7
DEPTH_MIN = 4
CTX = 8
SCORE_W = 24
SCORE_MASK = (1 << SCORE_W) - 1
TBL_NODE = 4
TBL_LEAF = 5
DEC_NONE, DEC_BUY, DEC_SELL = 0, 1, 2

# exits in cycle E update the bounds in E + 1, whose decision leaves in E + 2
UPDATE_DELAY = 1
# longest wait behind other decisions: every other context once
OUTPUT_SLACK = CTX + 2


def signed(value, width=SCORE_W):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


class Leaves:
    """Leaf table of one bank with each tree's minimum and maximum."""

    def __init__(self, shape, rng, low=-32768, high=32767):
        self.shape = shape
        self.depth = DEPTH_MIN + shape
        self.trees = 1 << (POS_W - self.depth)
        self.value = {}
        self.lsum = 0
        self.usum = 0
        for g in range(GROUPS):
            for t in range(self.trees):
                leaves = [rng.randint(low, high) for _ in range(1 << self.depth)]
                lo, hi = min(leaves), max(leaves)
                self.lsum += lo
                self.usum += hi
                for i, v in enumerate(leaves):
                    self.value[(g, (t << self.depth) | i)] = (v, v - lo, hi - v)

    def memory(self, leaf):
        bit = self.depth if self.depth < POS_W else POS_W - 1
        return (leaf >> bit) & 1

    def beats(self, bank):
        out = []
        for g in range(GROUPS):
            for pair in range(64):
                data = 0
                for half in range(2):
                    v, dmin, dmax = self.value[(g, 2 * pair + half)]
                    word = (v & 0xFFFF) | (dmin << 16) | (dmax << 32)
                    data |= word << (64 * half)
                out.append((bank, g * 64 + pair, data))
        return out


def verdict(lower, upper, buy, sell):
    """Decision the bounds already fix, from the specification's early rule."""
    if lower >= buy:
        return DEC_BUY, lower
    if upper <= sell:
        return DEC_SELL, upper
    if lower > sell and upper < buy:
        return DEC_NONE, lower
    return None


class Context:
    def __init__(self, bank, live, early, leaves, rng, cycle, buy, sell):
        self.bank = bank
        self.live = live
        self.early_on = early
        self.buy = buy
        self.sell = sell
        self.alloc = cycle
        self.pending = []
        self.score = 0
        if live:
            for g in range(GROUPS):
                for t in range(leaves.trees):
                    leaf = (t << leaves.depth) | rng.randrange(1 << leaves.depth)
                    self.pending.append((g, leaf))
                    self.score += leaves.value[(g, leaf)][0]
        rng.shuffle(self.pending)
        self.lower = leaves.lsum
        self.upper = leaves.usum
        self.remaining = len(self.pending)
        self.open = live
        self.expect = None  # (decision, early, score, ready cycle)
        self.expect_score = None  # ready cycle of the score
        self.dec_seen = None
        self.score_seen = None
        self.abort = None  # abort cycle
        self.stop_exits = False

    def apply(self, exits, leaves, cycle):
        """Bound update of one cycle, in the cycle after the exits."""
        for g, leaf in exits:
            _v, dmin, dmax = leaves.value[(g, leaf)]
            self.lower += dmin
            self.upper -= dmax
            self.remaining -= 1
        done = self.remaining == 0
        if done:
            assert self.lower == self.upper == self.score, "model bounds do not meet"
            self.expect_score = cycle + 1
        if not self.open or (self.abort is not None and self.abort <= cycle):
            return
        fixed = verdict(self.lower, self.upper, self.buy, self.sell)
        if done or (self.early_on and fixed is not None):
            self.expect = (fixed[0], int(not done), fixed[1], cycle + 1)
            self.open = False

    def finished(self):
        if not self.live:
            return True
        decided = self.dec_seen is not None or self.abort is not None
        scored = self.score_seen is not None or self.abort is not None
        drained = not self.pending or self.stop_exits
        return decided and scored and drained


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.banks = {}
        self.beats = []
        self.buy = {0: 0, 1: 0}
        self.sell = {0: -1, 1: -1}
        self.early = {0: 0, 1: 0}
        self.ctx = {}
        self.updates = {}  # cycle -> list of (ctx, exits)
        self.exit_at = {}  # cycle -> set of contexts with exits
        self.config = {}
        self.decisions = 0
        self.early_decisions = 0
        self.scores = 0
        self.kinds = set()
        self.history = []

    async def reset(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2560, unit="ps").start())
        dut.rst_n.value = 0
        for name in ["mdl_cfg_shape", "mdl_cfg_early", "mdl_cfg_buy", "mdl_cfg_sell",
                     "mdl_cfg_lsum", "mdl_cfg_usum", "fsb_ctx_alloc_valid",
                     "fsb_ctx_alloc_ctx", "fsb_ctx_alloc_bank", "fsb_ctx_alloc_live",
                     "cmp_acc_slot_valid", "cmp_acc_slot_ctx", "cmp_acc_exit_valid",
                     "cmp_acc_exit_slot", "cmp_acc_exit_leaf", "fsb_acc_abort_valid",
                     "fsb_acc_abort_ctx", "mdl_pw_valid", "mdl_pw_table", "mdl_pw_bank",
                     "mdl_pw_addr", "mdl_pw_data"]:
            getattr(dut, name).value = 0
        for _ in range(4):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        for name in ["acc_pw_ready", "acc_fsb_dec_valid", "acc_fsb_score_valid"]:
            assert int(getattr(dut, name).value) == 0, f"{name} high during reset"
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)

    def configure(self):
        shape = lsum = usum = buy = sell = early = 0
        for b, leaves in self.banks.items():
            shape |= leaves.shape << (2 * b)
            lsum |= (leaves.lsum & SCORE_MASK) << (SCORE_W * b)
            usum |= (leaves.usum & SCORE_MASK) << (SCORE_W * b)
        for b in range(2):
            buy |= (self.buy[b] & SCORE_MASK) << (SCORE_W * b)
            sell |= (self.sell[b] & SCORE_MASK) << (SCORE_W * b)
            early |= self.early[b] << b
        # applied at the next falling edge, outside the read-only phase
        self.config = dict(mdl_cfg_shape=shape, mdl_cfg_lsum=lsum, mdl_cfg_usum=usum,
                           mdl_cfg_buy=buy, mdl_cfg_sell=sell, mdl_cfg_early=early)

    def thresholds(self, bank, buy, sell, early):
        self.buy[bank] = buy
        self.sell[bank] = sell
        self.early[bank] = early
        self.configure()

    def random_thresholds(self, bank, early):
        """Thresholds inside the bank's bound range, so decisions vary."""
        leaves = self.banks[bank]
        span = leaves.usum - leaves.lsum
        centre = (leaves.lsum + leaves.usum) // 2
        width = max(1, span // self.rng.choice([8, 20, 60]))
        a = centre + self.rng.randint(-width, width)
        b = centre + self.rng.randint(-width, width)
        sell, buy = min(a, b), max(a, b)
        if sell == buy:
            buy += 1
        self.thresholds(bank, buy, sell, early)

    async def load(self, bank, leaves, background=False):
        # the loader sets the shape from the image header before the leaves
        self.banks[bank] = leaves
        self.configure()
        self.beats = leaves.beats(bank)
        if not background:
            while self.beats:
                await self.step()
            # the last beat's two words are still in the write buffer
            for _ in range(3):
                await self.step()

    # ------------------------------------------------------------------------
    # One clock cycle
    # ------------------------------------------------------------------------
    async def step(self, alloc=None, exits=None, abort=None):
        dut = self.dut
        await FallingEdge(dut.clk)
        cycle = self.cycle
        for name, value in self.config.items():
            getattr(dut, name).value = value
        self.config = {}

        if alloc is not None:
            ctx, bank, live = alloc
            dut.fsb_ctx_alloc_valid.value = 1
            dut.fsb_ctx_alloc_ctx.value = ctx
            dut.fsb_ctx_alloc_bank.value = bank
            dut.fsb_ctx_alloc_live.value = live
            self.ctx[ctx] = Context(bank, live, self.early[bank], self.banks[bank], self.rng,
                                    cycle, self.buy[bank], self.sell[bank])
            self.history.append(self.ctx[ctx])
        else:
            dut.fsb_ctx_alloc_valid.value = 0

        slot_valid = slot_ctx = valid = slots = leaves = 0
        if exits:
            order, ports = exits
            for s, ctx in enumerate(order):
                slot_valid |= 1 << s
                slot_ctx |= ctx << (3 * s)
            taken = {}
            for port, (slot, leaf) in ports.items():
                valid |= 1 << port
                slots |= slot << port
                leaves |= leaf << (POS_W * port)
                taken.setdefault(order[slot], []).append((port // 2, leaf))
            self.exit_at[cycle] = set(taken)
            self.updates[cycle + UPDATE_DELAY] = list(taken.items())
        dut.cmp_acc_slot_valid.value = slot_valid
        dut.cmp_acc_slot_ctx.value = slot_ctx
        dut.cmp_acc_exit_valid.value = valid
        dut.cmp_acc_exit_slot.value = slots
        dut.cmp_acc_exit_leaf.value = leaves

        if abort is not None:
            dut.fsb_acc_abort_valid.value = 1
            dut.fsb_acc_abort_ctx.value = abort
            self.ctx[abort].abort = cycle
        else:
            dut.fsb_acc_abort_valid.value = 0

        beat = self.beats[0] if self.beats else None
        if beat is not None:
            dut.mdl_pw_valid.value = 1
            dut.mdl_pw_table.value = TBL_LEAF
            dut.mdl_pw_bank.value = beat[0]
            dut.mdl_pw_addr.value = beat[1]
            dut.mdl_pw_data.value = beat[2]
        else:
            dut.mdl_pw_valid.value = 0
            dut.mdl_pw_table.value = TBL_NODE

        # the model's bound update of this cycle
        for ctx, taken in self.updates.pop(cycle, []):
            self.ctx[ctx].apply(taken, self.banks[self.ctx[ctx].bank], cycle)

        await ReadOnly()
        if beat is not None and int(dut.acc_pw_ready.value):
            self.beats.pop(0)
        self.check_outputs(cycle)
        self.cycle += 1

    def check_outputs(self, cycle):
        dut = self.dut
        if int(dut.acc_fsb_dec_valid.value):
            ctx = int(dut.acc_fsb_dec_ctx.value)
            got = (int(dut.acc_fsb_dec_decision.value), int(dut.acc_fsb_dec_early.value),
                   signed(int(dut.acc_fsb_dec_score.value)))
            state = self.ctx.get(ctx)
            assert state is not None and state.live, f"cycle {cycle}: decision for idle ctx {ctx}"
            assert state.dec_seen is None, f"cycle {cycle}: second decision for ctx {ctx}"
            assert state.abort is None or state.abort >= cycle, \
                f"cycle {cycle}: decision for ctx {ctx} after its abort in {state.abort}"
            assert state.expect is not None, f"cycle {cycle}: ctx {ctx} decided {got} too soon"
            decision, early, score, ready = state.expect
            assert got == (decision, early, score), \
                f"cycle {cycle}: ctx {ctx} decision {got}, expected {(decision, early, score)}"
            assert ready <= cycle <= ready + OUTPUT_SLACK, \
                f"cycle {cycle}: ctx {ctx} decision ready in {ready}"
            # every decision agrees with the model's full score
            assert decision == decide(state.score, state.buy, state.sell), \
                f"cycle {cycle}: ctx {ctx} decision {decision} disagrees with score {state.score}"
            state.dec_seen = cycle
            self.decisions += 1
            self.early_decisions += early
            self.kinds.add((decision, early))

        if int(dut.acc_fsb_score_valid.value):
            ctx = int(dut.acc_fsb_score_ctx.value)
            got = signed(int(dut.acc_fsb_score.value))
            state = self.ctx.get(ctx)
            assert state is not None and state.live, f"cycle {cycle}: score for idle ctx {ctx}"
            assert state.score_seen is None, f"cycle {cycle}: second score for ctx {ctx}"
            assert state.expect_score is not None, f"cycle {cycle}: ctx {ctx} score too soon"
            assert state.expect_score <= cycle <= state.expect_score + OUTPUT_SLACK, \
                f"cycle {cycle}: ctx {ctx} score ready in {state.expect_score}"
            assert got == state.score, f"cycle {cycle}: ctx {ctx} score {got}, expected {state.score}"
            state.score_seen = cycle
            self.scores += 1

        # busy covers the read cycle after an exit and anything waiting
        busy = int(dut.acc_fsb_busy.value)
        for ctx, state in self.ctx.items():
            in_pipe = ctx in self.exit_at.get(cycle - 1, ())
            waiting = False
            if state.expect is not None and state.dec_seen is None and \
                    state.expect[3] <= cycle and (state.abort is None or state.abort >= cycle):
                waiting = True
            if state.expect_score is not None and state.score_seen is None and \
                    state.expect_score <= cycle:
                waiting = True
            got = (busy >> ctx) & 1
            if in_pipe:
                assert got, f"cycle {cycle}: ctx {ctx} not busy with exits in flight"
            elif not waiting:
                assert not got, f"cycle {cycle}: ctx {ctx} busy with nothing in flight"

    def report(self):
        self.dut._log.info(f"{self.decisions} decisions ({self.early_decisions} early), "
                           f"{self.scores} scores, kinds {sorted(self.kinds)}")

    # ------------------------------------------------------------------------
    # Message stream
    # ------------------------------------------------------------------------
    def pick_exits(self, active, density):
        """Up to two contexts and one exit per group and memory."""
        ready = [c for c in active if self.ctx[c].pending and not self.ctx[c].stop_exits
                 and self.ctx[c].alloc < self.cycle]
        if not ready or self.rng.random() > density:
            return None
        order = ready[:2] if self.rng.random() < 0.7 else self.rng.sample(ready, min(2, len(ready)))
        ports = {}
        for slot, ctx in enumerate(order):
            state = self.ctx[ctx]
            leaves = self.banks[state.bank]
            keep = []
            for g, leaf in state.pending:
                port = 2 * g + leaves.memory(leaf)
                if port not in ports and self.rng.random() < 0.8:
                    ports[port] = (slot, leaf)
                else:
                    keep.append((g, leaf))
            state.pending = keep
        if not ports:
            return None
        used = sorted({s for s, _ in ports.values()})
        if used == [1]:
            order = [order[1]]
            ports = {p: (0, leaf) for p, (_, leaf) in ports.items()}
        return order, ports

    async def run(self, count, banks=(0,), density=1.0, dead_rate=0.0, abort_rate=0.0,
                  max_cycles=40000):
        active = []
        next_ctx = 0
        started = 0
        start = self.cycle
        while started < count or active:
            assert self.cycle - start < max_cycles, "messages did not finish"

            # release in allocation order, as fsb does
            busy = int(self.dut.acc_fsb_busy.value)
            while active and self.ctx[active[0]].finished() and \
                    not (busy >> active[0]) & 1 and \
                    self.cycle - 1 not in self.updates and self.cycle not in self.updates:
                active.pop(0)

            alloc = None
            if started < count and next_ctx not in active and len(active) < CTX:
                bank = banks[started % len(banks)]
                live = int(self.rng.random() >= dead_rate)
                alloc = (next_ctx, bank, live)
                active.append(next_ctx)
                started += 1
                next_ctx = (next_ctx + 1) % CTX

            abort = None
            candidates = [c for c in active if (alloc is None or c != alloc[0])
                          and self.ctx[c].live and self.ctx[c].abort is None]
            if candidates and self.rng.random() < abort_rate:
                abort = self.rng.choice(candidates)
            exits = self.pick_exits([c for c in active if alloc is None or c != alloc[0]],
                                    density)
            await self.step(alloc=alloc, exits=exits, abort=abort)
            if abort is not None and self.rng.random() < 0.5:
                # some aborted messages never resolve their remaining trees
                self.ctx[abort].stop_exits = True
        for _ in range(4):
            await self.step()
        for ctx, state in self.ctx.items():
            if state.live and state.abort is None:
                assert state.dec_seen is not None, f"ctx {ctx} never decided"
                assert state.score_seen is not None, f"ctx {ctx} never scored"


# ============================================================================
# Tests
# ============================================================================
@cocotb.test()
async def test_shapes(dut):
    """All four shapes, full-score decisions, two slots per cycle."""
    bench = Bench(dut, 21)
    await bench.reset()
    for shape in range(4):
        bank = shape & 1
        await bench.load(bank, Leaves(shape, bench.rng))
        bench.thresholds(bank, 40000, -40000, 0)
        await bench.run(24, banks=(bank,))
    assert bench.decisions == 96 and bench.scores == 96
    bench.report()


@cocotb.test()
async def test_thresholds(dut):
    """Scores on and around the thresholds, dead contexts, sparse exits."""
    bench = Bench(dut, 22)
    await bench.reset()
    await bench.load(0, Leaves(3, bench.rng, low=-3, high=3))
    await bench.load(1, Leaves(0, bench.rng, low=-2, high=2))
    for buy, sell in [(0, -1), (5, -5), (1, 0), (-8388608 + 1, -8388608), (8388607, 8388606)]:
        for early in (0, 1):
            for bank in (0, 1):
                bench.thresholds(bank, buy, sell, early)
            await bench.run(16, banks=(0, 1), density=0.7, dead_rate=0.2)
    assert bench.kinds >= {(DEC_BUY, 0), (DEC_SELL, 0), (DEC_NONE, 0)}
    bench.report()


@cocotb.test()
async def test_extremes(dut):
    """Every leaf at a rail, 128 trees, bounds near the 24-bit range."""
    bench = Bench(dut, 23)
    await bench.reset()
    for low, high in [(32767, 32767), (-32768, -32768), (-32768, 32767)]:
        await bench.load(0, Leaves(0, bench.rng, low=low, high=high))
        for early in (0, 1):
            bench.thresholds(0, 4000000, -4000000, early)
            await bench.run(8)
            bench.thresholds(0, 8388607, -8388608, early)
            await bench.run(8)
    bench.report()


@cocotb.test()
async def test_loader_race(dut):
    """Bank 1 leaves load while bank 0 exits read every memory."""
    bench = Bench(dut, 24)
    await bench.reset()
    await bench.load(0, Leaves(0, bench.rng))
    bench.random_thresholds(0, 1)
    leaves1 = Leaves(3, bench.rng)
    await bench.load(1, leaves1, background=True)
    while bench.beats:
        await bench.run(8, banks=(0,))
    for _ in range(3):
        await bench.step()
    bench.random_thresholds(1, 1)
    await bench.run(16, banks=(1, 0))
    bench.report()


@cocotb.test()
async def test_early_random(dut):
    """Random profiles of every shape with early decision, checked against the full score."""
    bench = Bench(dut, 25)
    await bench.reset()
    for round_index in range(12):
        shape = round_index % 4
        bank = round_index & 1
        low = bench.rng.choice([-32768, -2000, -50])
        high = bench.rng.choice([32767, 2000, 50])
        await bench.load(bank, Leaves(shape, bench.rng, low=low, high=high))
        bench.random_thresholds(bank, 1)
        banks = (bank,)
        if bank ^ 1 in bench.banks:
            # the other bank keeps its leaves and may decide on the full score
            bench.random_thresholds(bank ^ 1, bench.rng.randrange(2))
            banks = (bank, bank ^ 1)
        await bench.run(40, banks=banks, density=bench.rng.choice([0.3, 0.7, 1.0]))
    assert bench.early_decisions > 100, f"only {bench.early_decisions} early decisions"
    assert {(DEC_BUY, 1), (DEC_SELL, 1), (DEC_NONE, 1)} <= bench.kinds, bench.kinds
    bench.report()


@cocotb.test()
async def test_early_same_as_full(dut):
    """One profile with early decision off and on gives the same decisions."""
    bench = Bench(dut, 26)
    await bench.reset()
    for shape in range(4):
        await bench.load(0, Leaves(shape, bench.rng, low=-1000, high=1000))
        bench.random_thresholds(0, 0)
        buy, sell = bench.buy[0], bench.sell[0]
        outcomes = []
        for early in (0, 1):
            bench.rng = random.Random(100 + shape)
            bench.thresholds(0, buy, sell, early)
            bench.history = []
            await bench.run(24)
            outcomes.append([(state.score, state.expect[0], state.dec_seen is not None)
                             for state in bench.history])
        assert outcomes[0] == outcomes[1]
    bench.report()


@cocotb.test()
async def test_early_from_start(dut):
    """Starting bounds that already clear a threshold decide at the first exit."""
    bench = Bench(dut, 27)
    await bench.reset()
    leaves = Leaves(1, bench.rng, low=-100, high=100)
    await bench.load(0, leaves)
    for buy, sell in [(leaves.lsum, leaves.lsum - 1), (leaves.usum + 1, leaves.usum),
                      (leaves.usum + 1, leaves.lsum - 1)]:
        bench.thresholds(0, buy, sell, 1)
        before = bench.early_decisions
        await bench.run(16, density=0.5)
        assert bench.early_decisions - before == 16
    bench.report()


@cocotb.test()
async def test_abort(dut):
    """Aborts before, during and after the decision; no decision after an abort."""
    bench = Bench(dut, 28)
    await bench.reset()
    for shape in (0, 3):
        await bench.load(0, Leaves(shape, bench.rng, low=-500, high=500))
        for early in (0, 1):
            bench.random_thresholds(0, early)
            await bench.run(48, density=0.6, abort_rate=0.08)
    aborted = [s for s in bench.ctx.values() if s.abort is not None]
    assert aborted
    bench.report()


@cocotb.test()
async def test_abort_edges(dut):
    """Abort in the update cycle, while the decision waits, and in its output cycle."""
    bench = Bench(dut, 29)
    await bench.reset()
    leaves = Leaves(3, bench.rng, low=-50, high=50)
    await bench.load(0, leaves)
    bench.thresholds(0, 100000, -100000, 0)
    for offset, stands in ((0, False), (1, False), (2, True)):
        await bench.step(alloc=(0, 0, 1))
        await bench.step(alloc=(1, 0, 1))
        await bench.step()
        first, second = bench.ctx[0], bench.ctx[1]
        # one tree per group: all but one exit per context, then both last exits together
        for ctx, state in ((0, first), (1, second)):
            state.pending.sort()
            keep = state.pending.pop(ctx)
            ports = {2 * g + leaves.memory(leaf): (0, leaf) for g, leaf in state.pending}
            state.pending = [keep]
            await bench.step(exits=([ctx], ports))
        ports = {}
        for slot, ctx in enumerate((0, 1)):
            g, leaf = bench.ctx[ctx].pending.pop()
            ports[2 * g + leaves.memory(leaf)] = (slot, leaf)
        await bench.step(exits=([0, 1], ports))
        update = bench.cycle
        while bench.cycle < update + offset:
            await bench.step()
        await bench.step(abort=1)
        for _ in range(OUTPUT_SLACK):
            await bench.step()
        assert first.dec_seen == update + 1, f"first decision in {first.dec_seen}"
        if stands:
            assert second.dec_seen == update + 2 == second.abort
        else:
            assert second.dec_seen is None, f"decision in {second.dec_seen} after abort"
        assert first.score_seen is not None and second.score_seen is not None
    bench.report()
