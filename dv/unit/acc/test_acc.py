# ============================================================================
# test_acc.py
# Unit tests of ofg_acc: exits in, bounds and decisions out
# ============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

GROUPS = 16
POS_W = 7
DEPTH_MIN = 4
CTX = 8
SCORE_W = 24
TBL_NODE = 4
TBL_LEAF = 5
RET_DECISION = 0
RET_FRAME_END = 1
DEC_NONE, DEC_BUY, DEC_SELL = 0, 1, 2
FLAG_NO_MODEL, FLAG_UNKNOWN, FLAG_ABORT = 1, 2, 4
BOUND_DELAY = 4  # exit cycle to the first cycle with the bounds updated


def signed(value, width):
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


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.banks = {}
        self.beats = []
        self.buy = {0: 0, 1: 0}
        self.sell = {0: -1, 1: -1}
        self.ctx = {}  # ctx -> dict(bank, pending, score, last, alloc)
        self.exit_cycles = {}  # cycle -> set of contexts
        self.retired = []  # expected acc_trg beats, in order
        self.ret_queue = []
        self.checked = 0
        self.config = {}

    async def reset(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2560, unit="ps").start())
        dut.rst_n.value = 0
        for name in ["mdl_cfg_shape", "mdl_cfg_early", "mdl_cfg_buy", "mdl_cfg_sell",
                     "mdl_cfg_lsum", "mdl_cfg_usum", "fsb_ctx_alloc_valid",
                     "fsb_ctx_alloc_ctx", "fsb_ctx_alloc_bank", "fsb_ctx_alloc_live",
                     "cmp_acc_slot_valid", "cmp_acc_slot_ctx", "cmp_acc_exit_valid",
                     "cmp_acc_exit_slot", "cmp_acc_exit_leaf", "fsb_acc_ret_valid",
                     "fsb_acc_ret_kind", "fsb_acc_ret_ctx", "fsb_acc_ret_bank",
                     "fsb_acc_ret_seq", "fsb_acc_ret_slot", "fsb_acc_ret_rgroup",
                     "fsb_acc_ret_mapped", "fsb_acc_ret_enable", "fsb_acc_ret_flags",
                     "fsb_acc_ret_epoch", "fsb_acc_ret_stamp", "fsb_acc_ret_frame",
                     "fsb_acc_ret_ok", "mdl_pw_valid", "mdl_pw_table", "mdl_pw_bank",
                     "mdl_pw_addr", "mdl_pw_data"]:
            getattr(dut, name).value = 0
        for _ in range(4):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        assert int(dut.acc_pw_ready.value) == 0, "pw ready during reset"
        assert int(dut.acc_trg_valid.value) == 0, "trg valid during reset"
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)

    def configure(self):
        dut = self.dut
        shape = lsum = usum = buy = sell = 0
        mask = (1 << SCORE_W) - 1
        for b, leaves in self.banks.items():
            shape |= leaves.shape << (2 * b)
            lsum |= (leaves.lsum & mask) << (SCORE_W * b)
            usum |= (leaves.usum & mask) << (SCORE_W * b)
        for b in range(2):
            buy |= (self.buy[b] & mask) << (SCORE_W * b)
            sell |= (self.sell[b] & mask) << (SCORE_W * b)
        # applied at the next falling edge, outside the read-only phase
        self.config = dict(mdl_cfg_shape=shape, mdl_cfg_lsum=lsum, mdl_cfg_usum=usum,
                           mdl_cfg_buy=buy, mdl_cfg_sell=sell)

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
    async def step(self, alloc=None, exits=None, ret=None):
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
        else:
            dut.fsb_ctx_alloc_valid.value = 0

        slot_valid = slot_ctx = valid = slots = leaves = 0
        if exits:
            order, ports = exits
            for s, ctx in enumerate(order):
                slot_valid |= 1 << s
                slot_ctx |= ctx << (3 * s)
            for port, (slot, leaf) in ports.items():
                valid |= 1 << port
                slots |= slot << port
                leaves |= leaf << (POS_W * port)
                self.exit_cycles.setdefault(cycle, set()).add(order[slot])
        dut.cmp_acc_slot_valid.value = slot_valid
        dut.cmp_acc_slot_ctx.value = slot_ctx
        dut.cmp_acc_exit_valid.value = valid
        dut.cmp_acc_exit_slot.value = slots
        dut.cmp_acc_exit_leaf.value = leaves

        if ret is not None:
            dut.fsb_acc_ret_valid.value = 1
            for key, value in ret.items():
                getattr(dut, "fsb_acc_ret_" + key).value = value
        else:
            dut.fsb_acc_ret_valid.value = 0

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

        await ReadOnly()
        if beat is not None and int(dut.acc_pw_ready.value):
            self.beats.pop(0)

        # busy and done
        busy = int(dut.acc_fsb_busy.value)
        done = int(dut.acc_fsb_done.value)
        for ctx, state in self.ctx.items():
            expect_busy = any(ctx in self.exit_cycles.get(cycle - d, ()) for d in (1, 2, 3))
            assert (busy >> ctx) & 1 == int(expect_busy), \
                f"cycle {cycle}: ctx {ctx} busy {(busy >> ctx) & 1}, expected {int(expect_busy)}"
            if state["alloc"] == cycle:
                continue
            expect_done = state["live"] and not state["pending"] and \
                cycle >= state["last"] + BOUND_DELAY
            assert (done >> ctx) & 1 == int(expect_done), \
                f"cycle {cycle}: ctx {ctx} done {(done >> ctx) & 1}, expected {int(expect_done)}"

        # decision beats, one cycle after each retire beat
        if int(dut.acc_trg_valid.value):
            assert self.retired, f"cycle {cycle}: unexpected trg beat"
            expect = self.retired.pop(0)
            for key, value in expect.items():
                got = int(getattr(dut, "acc_trg_" + key).value)
                assert got == value, f"cycle {cycle}: trg {key} {got}, expected {value}"
            self.checked += 1
        if ret is not None:
            self.retired.append(self.expected_beat(ret))
        self.cycle += 1

    def expected_beat(self, ret):
        beat = {k: v for k, v in ret.items() if k not in ("ctx", "bank")}
        if ret["kind"] == RET_FRAME_END or ret["flags"] & 7:
            beat["decision"] = DEC_NONE
            beat["score"] = 0
        else:
            score = self.ctx[ret["ctx"]]["score"]
            if score >= self.buy[ret["bank"]]:
                beat["decision"] = DEC_BUY
            elif score <= self.sell[ret["bank"]]:
                beat["decision"] = DEC_SELL
            else:
                beat["decision"] = DEC_NONE
            beat["score"] = score & ((1 << SCORE_W) - 1)
        return beat

    # ------------------------------------------------------------------------
    # Message stream
    # ------------------------------------------------------------------------
    def new_context(self, ctx, bank, live=True):
        leaves = self.banks[bank]
        pending = []
        score = 0
        if live:
            for g in range(GROUPS):
                for t in range(leaves.trees):
                    leaf = (t << leaves.depth) | self.rng.randrange(1 << leaves.depth)
                    pending.append((g, leaf))
                    score += leaves.value[(g, leaf)][0]
        self.rng.shuffle(pending)
        self.ctx[ctx] = dict(bank=bank, pending=pending, score=score, last=-99,
                             alloc=self.cycle, live=live, flags=0)

    def pick_exits(self, active, density):
        """Up to two contexts and one exit per group and memory."""
        ready = [c for c in active if self.ctx[c]["pending"] and
                 self.ctx[c]["alloc"] < self.cycle]
        if not ready or self.rng.random() > density:
            return None
        order = ready[:2]
        ports = {}
        for slot, ctx in enumerate(order):
            state = self.ctx[ctx]
            leaves = self.banks[state["bank"]]
            keep = []
            for g, leaf in state["pending"]:
                port = 2 * g + leaves.memory(leaf)
                if port not in ports and self.rng.random() < 0.8:
                    ports[port] = (slot, leaf)
                    state["last"] = self.cycle
                else:
                    keep.append((g, leaf))
            state["pending"] = keep
        if not ports:
            return None
        used = sorted({s for s, _ in ports.values()})
        if used == [1]:
            # a lone slot 1 would not be the oldest context with exits
            order = [order[1]]
            ports = {p: (0, leaf) for p, (_, leaf) in ports.items()}
        return order, ports

    async def run(self, count, banks=(0,), density=1.0, flags_rate=0.0, frame_rate=0.0,
                  max_cycles=40000):
        active = []
        retire_queue = []
        next_ctx = 0
        started = 0
        start = self.cycle
        seq = 0
        while started < count or active or retire_queue:
            assert self.cycle - start < max_cycles, "messages did not finish"
            alloc = None
            if started < count and next_ctx not in active and len(active) < CTX:
                bank = banks[started % len(banks)]
                live = self.rng.random() >= flags_rate / 2
                self.new_context(next_ctx, bank, live)
                if not live:
                    self.ctx[next_ctx]["flags"] = FLAG_NO_MODEL
                elif self.rng.random() < flags_rate:
                    self.ctx[next_ctx]["flags"] = self.rng.choice([FLAG_UNKNOWN, FLAG_ABORT])
                alloc = (next_ctx, bank, int(live))
                active.append(next_ctx)
                started += 1
                next_ctx = (next_ctx + 1) % CTX
            exits = self.pick_exits(active, density)

            # retire the oldest context once acc has added every tree
            ret = None
            if retire_queue:
                ret = retire_queue.pop(0)
            elif active:
                ctx = active[0]
                state = self.ctx[ctx]
                finished = not state["pending"] and self.cycle >= state["last"] + BOUND_DELAY \
                    and state["alloc"] < self.cycle
                if finished:
                    active.pop(0)
                    seq += 1
                    ret = dict(kind=RET_DECISION, ctx=ctx, bank=state["bank"], seq=seq,
                               slot=self.rng.randrange(4096), rgroup=self.rng.randrange(64),
                               mapped=1, enable=1, flags=state["flags"],
                               epoch=self.rng.randrange(1 << 16),
                               stamp=self.rng.randrange(1 << 39), frame=seq & 255, ok=1)
                    if self.rng.random() < frame_rate:
                        retire_queue.append(dict(kind=RET_FRAME_END, ctx=0, bank=0, seq=0,
                                                 slot=0, rgroup=0, mapped=0, enable=0,
                                                 flags=0, epoch=0, stamp=0,
                                                 frame=seq & 255, ok=self.rng.randrange(2)))
            await self.step(alloc=alloc, exits=exits, ret=ret)
        for _ in range(3):
            await self.step()
        assert not self.retired, "decision beats missing"


# ============================================================================
# Tests
# ============================================================================
@cocotb.test()
async def test_shapes(dut):
    """All four shapes, two slots per cycle, scores against the model."""
    bench = Bench(dut, 21)
    await bench.reset()
    for shape in range(4):
        bank = shape & 1
        await bench.load(bank, Leaves(shape, bench.rng))
        bench.buy[bank] = 40000
        bench.sell[bank] = -40000
        bench.configure()
        await bench.run(24, banks=(bank,))
    assert bench.checked > 0


@cocotb.test()
async def test_thresholds(dut):
    """Scores on and around the thresholds, flags and frame ends."""
    bench = Bench(dut, 22)
    await bench.reset()
    await bench.load(0, Leaves(3, bench.rng, low=-3, high=3))
    await bench.load(1, Leaves(0, bench.rng, low=-2, high=2))
    for buy, sell in [(0, -1), (5, -5), (1, 0), (-8388608, -8388608), (8388607, 8388606)]:
        bench.buy = {0: buy, 1: buy}
        bench.sell = {0: sell, 1: sell}
        bench.configure()
        await bench.run(16, banks=(0, 1), density=0.7, flags_rate=0.3, frame_rate=0.3)


@cocotb.test()
async def test_extremes(dut):
    """Every leaf at a rail, 128 trees, score near the 24-bit range."""
    bench = Bench(dut, 23)
    await bench.reset()
    for low, high in [(32767, 32767), (-32768, -32768), (-32768, 32767)]:
        await bench.load(0, Leaves(0, bench.rng, low=low, high=high))
        bench.buy[0] = 4000000
        bench.sell[0] = -4000000
        bench.configure()
        await bench.run(8)


@cocotb.test()
async def test_loader_race(dut):
    """Bank 1 leaves load while bank 0 exits read every memory."""
    bench = Bench(dut, 24)
    await bench.reset()
    await bench.load(0, Leaves(0, bench.rng))
    leaves1 = Leaves(3, bench.rng)
    await bench.load(1, leaves1, background=True)
    while bench.beats:
        await bench.run(8, banks=(0,))
    for _ in range(3):
        await bench.step()
    await bench.run(16, banks=(1, 0))
