# ============================================================================
# test_ist.py
# Instrument state unit testbench
# ============================================================================

import copy
import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from ofgmodel.instruments import (  # noqa: E402
    DETAIL_MOVED,
    MAP,
    Crowding,
    InstrumentMap,
    MapEdit,
    SlotState,
    hash0,
    hash1,
    key_for,
    pair_keys,
    partners,
    same_buckets,
    sext,
    wrap64,
)
from ofgmodel.profile import quantize  # noqa: E402

CLOCK_NS = 2.56
WALK_CYCLES = 4096
OP_MAP = 5
OP_UNMAP = 6
ST_OK = 0x00
ST_BAD_OPCODE = 0x02
ST_MAP_FULL = 0x40
ST_NOT_MAPPED = 0x41
TABLE_QUANT = 2
FLAG_NO_MODEL = 0
MASK64 = (1 << 64) - 1
PRICE_SELECTS = 0b011000
EVENTS = ("start", "key", "price", "size", "end")

# Designed latency, in clock edges, from the key's acceptance to the map
# result, the derived landing and done, and from the start of a message that
# looks no key up to its map result.
KEY_TO_MAP = 4
KEY_TO_LAND = 4
KEY_TO_DONE = 5
START_TO_MAP = 2

# cycles a command, its status or a message bundle may wait before the test
# gives up
STATUS_WAIT = 200
BUNDLE_WAIT = 2000


# ----------------------------------------------------------------------------
# Expected values
# ----------------------------------------------------------------------------
def derived_raw(state, select, price, time):
    # Difference selects are 64-bit values before quantization.
    value = state.derived(select, price, time)
    if select in (3, 4):
        value = wrap64(value)
    return value


class Expect:
    """Applies messages and edits in the order they enter the map-read stage."""

    def __init__(self, quant, ewma_k):
        self.map = InstrumentMap()
        self.quant = quant
        self.ewma_k = ewma_k

    def message(self, msg):
        values, done = self.predict(msg)
        self.apply(msg)
        return values, done

    def apply(self, msg):
        looked_up = msg.has_key and not msg.no_model and "key" not in msg.dropped
        slot = self.map.lookup(msg.key) if looked_up else None
        if slot is not None and not msg.dropped:
            self.map.slots[slot].update(msg.time, msg.price if msg.has_price else None,
                                        msg.size if msg.has_size else None,
                                        self.ewma_k[msg.bank])

    def predict(self, msg):
        keyed = msg.has_key and not msg.no_model
        looked_up = keyed and "key" not in msg.dropped
        slot = self.map.lookup(msg.key) if looked_up else None
        state = self.map.slots[slot] if slot is not None else SlotState()
        price = msg.price if msg.has_price else 0

        # every derived feature lands in one beat once the key and, for the
        # price selects, the price are in
        waits_price = msg.has_price and msg.dmask & PRICE_SELECTS
        beat = looked_up and msg.dmask and not (waits_price and "price" in msg.dropped)
        values = {}
        if beat:
            for select in range(6):
                if (msg.dmask >> select) & 1:
                    feature = msg.dfeat[select]
                    offset, shift = self.quant[msg.bank][feature]
                    values[feature] = quantize(derived_raw(state, select, price, msg.time),
                                               offset, shift)
        done = dict(
            count=len(values),
            slot=slot if slot is not None else 0,
            mapped=int(slot is not None),
            enable=int(state.enable) if slot is not None else 0,
            group=state.group if slot is not None else 0,
        )
        return values, done


def mismatch(msg, values, done):
    """What differs between a message's landings and map result and the expected ones."""
    if msg.done is None:
        return "no done for key 0x%08x" % msg.key
    if sorted(msg.lands) != sorted(values.items()):
        return "derived values of key 0x%08x: got %s expected %s" % (msg.key, msg.lands, values)
    for field in ("count", "slot", "mapped", "enable", "group"):
        if msg.done[field] != done[field]:
            return "key 0x%08x %s: got %d expected %d" % (msg.key, field, msg.done[field],
                                                          done[field])
    return None


class Message:
    def __init__(self, rng, key, bank=0, has_price=True, has_size=True):
        self.key = key
        self.bank = bank
        self.no_model = False
        self.has_key = True
        self.has_price = has_price
        self.has_size = has_size
        self.dmask = rng.randrange(1, 64)
        self.dfeat = rng.sample(range(64), 6)
        self.time = rng.getrandbits(32)
        self.price = rng.getrandbits(40) if rng.random() < 0.9 else rng.getrandbits(64)
        self.size = rng.getrandbits(64)
        # field order and spacing in cycles
        order = ["key", "price", "size"]
        rng.shuffle(order)
        self.fields = [(name, rng.choice([0, 0, 1, 2])) for name in order
                       if name == "key" or getattr(self, "has_" + name)]
        self.abort_at = None
        self.dropped = set()
        self.ctx = None
        self.accepted = {}
        self.ended = False
        self.map = None
        self.map_edge = None
        self.done = None
        self.done_edge = None
        self.lands = []
        self.land_edges = []
        self.expected = None

    def abort_after(self, index):
        self.abort_at = index
        self.dropped = {name for name, _ in self.fields[index:]}
        self.fields = self.fields[:index]

    def without_key(self):
        self.has_key = False
        self.fields = [field for field in self.fields if field[0] != "key"]
        return self


# ----------------------------------------------------------------------------
# Testbench
# ----------------------------------------------------------------------------
class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.pw_rng = random.Random(seed + 1)
        self.ready_prob = 1.0
        self.edge = 0
        self.owner = {}
        self.free_ctx = list(range(8))
        self.statuses = []
        self.status_edges = []
        self.command_edges = []
        self.rereads = 0
        self.forwards = 0
        self.start_stalls = 0
        self.quant = [[(0, 0)] * 64 for _ in range(2)]
        self.ewma_k = [3, 7]

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        for name in ("msg_ist_start_valid", "msg_ist_key_valid", "msg_ist_price_valid",
                     "msg_ist_size_valid", "msg_ist_end_valid", "csr_ist_cmd_valid",
                     "mdl_pw_valid", "fsb_ist_ann_ready", "csr_ist_sts_ready"):
            getattr(dut, name).value = 0
        for name in ("msg_ist_start_ctx", "msg_ist_start_bank", "msg_ist_start_flags",
                     "msg_ist_start_has_key", "msg_ist_start_has_price", "msg_ist_start_has_size",
                     "msg_ist_start_dmask", "msg_ist_start_dfeat", "msg_ist_start_time",
                     "msg_ist_key_ctx", "msg_ist_key", "msg_ist_price_ctx", "msg_ist_price",
                     "msg_ist_size_ctx", "msg_ist_size", "msg_ist_end_ctx", "msg_ist_end_abort",
                     "csr_cmd_desc", "mdl_pw_table", "mdl_pw_bank", "mdl_pw_addr", "mdl_pw_data"):
            getattr(dut, name).value = 0
        dut.mdl_cfg_ewma_k.value = self.ewma_k[0] | (self.ewma_k[1] << 4)
        dut.rst_n.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.count_edges())
        cocotb.start_soon(self.fsb())
        cocotb.start_soon(self.csr_status())
        for _ in range(WALK_CYCLES + 4):
            await RisingEdge(dut.clk)
        assert int(dut.ist_msg_ready.value) == 1, "ready after the reset walk"

    async def count_edges(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.edge += 1

    def release(self, msg):
        """fsb frees a context once its done and its end are both in."""
        if msg.done is not None and msg.ended and self.owner.get(msg.ctx) is msg:
            del self.owner[msg.ctx]
            self.free_ctx.append(msg.ctx)

    # Every monitor samples in the read-only phase before a rising edge, so
    # an event is tagged with the edge that takes it.
    async def fsb(self):
        dut = self.dut
        pending = []
        while True:
            await FallingEdge(dut.clk)
            dut.fsb_ist_ann_ready.value = int(self.rng.random() < self.ready_prob)
            await ReadOnly()
            edge = self.edge + 1
            if int(dut.ist_fsb_land_valid.value):
                ctx = int(dut.ist_fsb_land_ctx.value)
                mask = int(dut.ist_fsb_land_mask.value)
                assert pending and pending[0][0] == edge - 2, "land two cycles after announce"
                _, actx, amask, feats = pending.pop(0)
                assert (ctx, mask) == (actx, amask)
                msg = self.owner[ctx]
                values = int(dut.ist_fsb_land_value.value)
                for lane in range(6):
                    if (mask >> lane) & 1:
                        raw = (values >> (16 * lane)) & 0xFFFF
                        msg.lands.append(((feats >> (6 * lane)) & 63, sext(raw, 16)))
                msg.land_edges.append(edge)
            if int(dut.ist_fsb_ann_valid.value) and int(dut.fsb_ist_ann_ready.value):
                pending.append((edge, int(dut.ist_fsb_ann_ctx.value),
                                int(dut.ist_fsb_ann_mask.value), int(dut.ist_fsb_ann_feat.value)))
            self.rereads += int(dut.s2_wasted_q.value)
            self.forwards += int(dut.u_calc.forward.value) & int(dut.s3_valid_q.value) & int(
                dut.s3_reads_q.value)
            if int(dut.ist_fsb_map_valid.value):
                msg = self.owner[int(dut.ist_fsb_map_ctx.value)]
                assert msg.map is None, "one map result per message"
                msg.map = dict(
                    slot=int(dut.ist_fsb_map_slot.value),
                    mapped=int(dut.ist_fsb_map_mapped.value),
                    enable=int(dut.ist_fsb_map_enable.value),
                    group=int(dut.ist_fsb_map_rgroup.value),
                )
                msg.map_edge = edge
            if int(dut.ist_fsb_done_valid.value):
                msg = self.owner[int(dut.ist_fsb_done_ctx.value)]
                assert msg.done is None, "one done per message"
                assert msg.map is not None, "done no earlier than the map result"
                msg.done = dict(count=int(dut.ist_fsb_done_count.value), **msg.map)
                msg.done_edge = edge
                self.release(msg)

    async def csr_status(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            dut.csr_ist_sts_ready.value = 1
            await ReadOnly()
            if int(dut.ist_csr_sts_valid.value):
                self.statuses.append(int(dut.ist_csr_sts_word.value))
                self.status_edges.append(self.edge + 1)

    # profile
    async def load_quantizers(self):
        dut = self.dut
        for bank in range(2):
            for feature in range(64):
                offset = self.rng.getrandbits(64)
                offset = sext(offset, 64) >> self.rng.randrange(0, 40)
                shift = self.rng.randrange(0, 48)
                self.quant[bank][feature] = (offset, shift)
                await FallingEdge(dut.clk)
                dut.mdl_pw_valid.value = 1
                dut.mdl_pw_table.value = TABLE_QUANT
                dut.mdl_pw_bank.value = bank
                dut.mdl_pw_addr.value = feature
                dut.mdl_pw_data.value = (offset & MASK64) | (shift << 64)
                # The beat stays on the bus until a cycle in which ist is ready,
                # and the loader can hold it longer while msg is not ready.
                while not int(dut.ist_pw_ready.value):
                    await FallingEdge(dut.clk)
                for _ in range(self.pw_rng.choice((0, 0, 0, 1, 2))):
                    await FallingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.mdl_pw_valid.value = 0

    # map edits
    async def command(self, op, key, slot=0, group=0, enable=1, reset_state=0, tag=None,
                      patience=STATUS_WAIT):
        dut = self.dut
        tag = self.rng.randrange(256) if tag is None else tag
        word0 = op | (tag << 8) | (enable << 19) | (reset_state << 20)
        desc = word0 | (key << 32) | ((slot | (group << 16)) << 64)
        await FallingEdge(dut.clk)
        for _ in range(patience):
            if int(dut.ist_csr_cmd_ready.value):
                break
            await FallingEdge(dut.clk)
        assert int(dut.ist_csr_cmd_ready.value), "command not taken"
        dut.csr_ist_cmd_valid.value = 1
        dut.csr_cmd_desc.value = desc
        self.command_edges.append(self.edge + 1)
        await FallingEdge(dut.clk)
        dut.csr_ist_cmd_valid.value = 0
        return tag

    async def edit(self, op, key, **kwargs):
        count = len(self.statuses)
        tag = await self.command(op, key, **kwargs)
        for _ in range(STATUS_WAIT):
            if len(self.statuses) > count:
                break
            await RisingEdge(self.dut.clk)
        assert len(self.statuses) > count, "no status for the edit"
        word = self.statuses[-1]
        assert (word >> 31) & 1 and ((word >> 24) & 15) == op and ((word >> 16) & 255) == tag
        return (word >> 8) & 255, word & 255

    # messages
    def schedule(self, messages, gap=0):
        """Per-cycle pulses for messages that follow each other."""
        cycles = []
        start = 0
        for msg in messages:
            while len(cycles) <= start + 8:
                cycles.append({})
            cycles[start]["start"] = msg
            at = start + 1
            for name, spacing in msg.fields:
                at += spacing
                while name in cycles[at] or len(cycles) <= at + 4:
                    if name in cycles[at]:
                        at += 1
                    while len(cycles) <= at + 4:
                        cycles.append({})
                cycles[at][name] = msg
            end_at = at + self.rng.choice([0, 0, 1])
            while "end" in cycles[end_at]:
                end_at += 1
            cycles[end_at]["end"] = msg
            start = max(start + 1, at - self.rng.choice([0, 0, 1, 2])) + gap
            if start <= at and any(n == "key" for n, _ in msg.fields):
                start = max(start, at)
        return cycles

    def start_allowed(self, pulses):
        msg = pulses.get("start")
        if msg is None:
            return True
        if msg.ctx is None:
            if not self.free_ctx:
                return False
            msg.ctx = self.free_ctx.pop(0)
        old = self.owner.get(msg.ctx)
        if old is not None and old is not msg:
            # the previous message's end may share this cycle
            if old.done is None or not (old.ended or pulses.get("end") is old):
                return False
        self.owner[msg.ctx] = msg
        return True

    def apply(self, pulses):
        dut = self.dut
        for name in EVENTS:
            msg = pulses.get(name)
            getattr(dut, "msg_ist_%s_valid" % name).value = int(msg is not None)
            if msg is None:
                continue
            getattr(dut, "msg_ist_%s_ctx" % name).value = msg.ctx
            if name == "start":
                dut.msg_ist_start_bank.value = msg.bank
                dut.msg_ist_start_flags.value = (1 << FLAG_NO_MODEL) if msg.no_model else 0
                dut.msg_ist_start_has_key.value = int(msg.has_key)
                dut.msg_ist_start_has_price.value = int(msg.has_price)
                dut.msg_ist_start_has_size.value = int(msg.has_size)
                dut.msg_ist_start_dmask.value = msg.dmask
                dut.msg_ist_start_dfeat.value = sum(f << (6 * i) for i, f in enumerate(msg.dfeat))
                dut.msg_ist_start_time.value = msg.time
            elif name == "key":
                dut.msg_ist_key.value = msg.key
            elif name == "price":
                dut.msg_ist_price.value = msg.price & MASK64
            elif name == "size":
                dut.msg_ist_size.value = msg.size & MASK64
            elif name == "end":
                dut.msg_ist_end_abort.value = int(msg.abort_at is not None)

    def idle(self):
        for name in EVENTS:
            getattr(self.dut, "msg_ist_%s_valid" % name).value = 0

    async def drive(self, cycles):
        """Presents each cycle's pulses as one bundle and holds it until taken."""
        dut = self.dut
        for pulses in cycles:
            for _ in range(BUNDLE_WAIT):
                await FallingEdge(dut.clk)
                if not self.start_allowed(pulses):
                    self.idle()
                    continue
                self.apply(pulses)
                await ReadOnly()
                if int(dut.ist_msg_ready.value):
                    break
                if "start" in pulses and int(dut.ready_q.value):
                    self.start_stalls += 1
            else:
                assert False, "bundle not taken in %d cycles" % BUNDLE_WAIT
            edge = self.edge + 1
            for name, msg in pulses.items():
                msg.accepted[name] = edge
            msg = pulses.get("end")
            if msg is not None:
                msg.ended = True
                self.release(msg)
        await FallingEdge(dut.clk)
        self.idle()

    async def settle(self, messages):
        for _ in range(300):
            await RisingEdge(self.dut.clk)
            if all(msg.done is not None for msg in messages) and not self.owner:
                break

    async def run_cycles(self, cycles, messages, expect):
        """Drives prepared pulses and checks every landing and done."""
        for msg in messages:
            msg.expected = expect.message(msg)
        await self.drive(cycles)
        await self.settle(messages)
        for msg in messages:
            values, done = msg.expected
            assert msg.done is not None, "no done for key 0x%08x" % msg.key
            assert len(msg.land_edges) <= 1, "one derived beat per message"
            assert sorted(msg.lands) == sorted(values.items()), (
                "derived values of key 0x%08x: got %s expected %s (selects %s, fields %s, abort %s)" % (
                    msg.key, msg.lands, values,
                    [(s, msg.dfeat[s]) for s in range(6) if (msg.dmask >> s) & 1], msg.fields,
                    msg.abort_at))
            for field in ("count", "slot", "mapped", "enable", "group"):
                assert msg.done[field] == done[field], "%s: got %d expected %d" % (
                    field, msg.done[field], done[field])
            if msg.land_edges:
                assert msg.done_edge > msg.land_edges[0], "done after the derived beat"
                assert msg.map_edge <= msg.land_edges[0], "map result never waits for the beat"
            if "key" in msg.accepted and not msg.no_model:
                assert msg.map_edge >= msg.accepted["key"] + KEY_TO_MAP, "map result after the lookup"

    async def run_messages(self, messages, expect, gap=0):
        await self.run_cycles(self.schedule(list(messages), gap), messages, expect)


async def setup(dut, seed):
    bench = Bench(dut, seed)
    await bench.start()
    await bench.load_quantizers()
    return bench, Expect(bench.quant, bench.ewma_k)


def fixed_fields(msg, fields):
    msg.fields = list(fields)
    return msg


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
@cocotb.test()
async def test_first_message_no_key(dut):
    """The first message after reset, with no key field, is unmapped and disabled."""
    bench, expect = await setup(dut, 100)
    msg = Message(bench.rng, 0).without_key()
    msg.dmask = 0
    await bench.run_messages([msg], expect)
    assert (msg.done["mapped"], msg.done["enable"]) == (0, 0)
    assert (msg.done["count"], msg.done["slot"], msg.done["group"], msg.lands) == (0, 0, 0, [])


async def map_random_keys(dut, seed):
    """Maps 4,096 random keys of one seed and compares every status with the model."""
    bench, expect = await setup(dut, seed)
    keys = random.Random(seed).sample(range(1 << 32), 4096)
    failed = []
    moves = []
    for slot, key in enumerate(keys):
        want = expect.map.edit_map(key, slot, slot & 63, 1, 1)
        code, detail = await bench.edit(OP_MAP, key, slot=slot, group=slot & 63, reset_state=1)
        assert (code, detail) == (want.code, want.detail), (
            "key %d of 4096: got 0x%02x/0x%02x expected 0x%02x/0x%02x" % (
                slot, code, detail, want.code, want.detail))
        if code != ST_OK:
            failed.append(key)
        if want.move is not None:
            moves.append(want.move)
    dut._log.info("seed %d: %d moves, %d of 4096 keys refused with MAP_FULL", seed, len(moves),
                  len(failed))
    moved = [move.resident for move in moves]
    chosen = bench.rng.sample(keys, 60) + failed + moved
    await bench.run_messages([Message(bench.rng, key) for key in chosen], expect)
    return len(moves), len(failed)


@cocotb.test()
async def test_map_4096_keys_seed0(dut):
    """Seed 0: the model maps every one of 4,096 random keys without a move."""
    assert await map_random_keys(dut, 0) == (0, 0)


@cocotb.test()
async def test_map_4096_keys_seed1(dut):
    """Seed 1: one of 4,096 random keys needs a move."""
    assert await map_random_keys(dut, 1) == (1, 0)


@cocotb.test()
async def test_map_4096_keys_seed8776(dut):
    """Seed 8776: two keys need a move."""
    assert await map_random_keys(dut, 8776) == (2, 0)


@cocotb.test()
async def test_map_4096_keys_seed6370(dut):
    """Seed 6370: two keys need a move."""
    assert await map_random_keys(dut, 6370) == (2, 0)


@cocotb.test()
async def test_map_full_and_unmap(dut):
    """A key whose two buckets are full fails, unmap and update behave."""
    bench, expect = await setup(dut, 102)
    base = 0x0001D2F4
    keys = [base] + same_buckets(base, 8)
    assert all(hash0(k) == hash0(base) and hash1(k) == hash1(base) for k in keys)
    for index, key in enumerate(keys[:8]):
        code, detail = await bench.edit(OP_MAP, key, slot=100 + index)
        assert code == ST_OK and (detail & 1) == index % 2
    code, _ = await bench.edit(OP_MAP, keys[8], slot=200)
    assert code == ST_MAP_FULL
    code, _ = await bench.edit(OP_UNMAP, keys[8])
    assert code == ST_NOT_MAPPED
    code, _ = await bench.edit(OP_UNMAP, keys[3])
    assert code == ST_OK
    code, detail = await bench.edit(OP_MAP, keys[8], slot=200)
    assert code == ST_OK and (detail & 1) == 1
    code, detail = await bench.edit(OP_MAP, keys[0], slot=300, group=5, enable=0)
    assert code == ST_OK and (detail & 1) == 0
    await bench.command(7, 0)
    for _ in range(6):
        await RisingEdge(dut.clk)
    assert (bench.statuses[-1] >> 8) & 255 == ST_BAD_OPCODE
    for key, slot in ((keys[0], 300), (keys[8], 200), (keys[1], 101)):
        expect.map.map(key, slot, 5 if slot == 300 else 0, 0 if slot == 300 else 1, 0)
    msgs = [Message(bench.rng, k) for k in (keys[0], keys[8], keys[1], keys[3])]
    await bench.run_messages(msgs, expect)


@cocotb.test()
async def test_derived_random(dut):
    """Random messages on few slots, fsb back-pressure, both banks, aborts."""
    bench, expect = await setup(dut, 103)
    keys = bench.rng.sample(range(1 << 32), 12)
    for slot, key in enumerate(keys[:10]):
        group = bench.rng.randrange(64)
        await bench.edit(OP_MAP, key, slot=slot * 7, group=group, reset_state=1)
        expect.map.map(key, slot * 7, group, 1, 1)
    for ready in (1.0, 0.6, 0.25):
        bench.ready_prob = ready
        messages = []
        for _ in range(150):
            msg = Message(bench.rng, bench.rng.choice(keys), bank=bench.rng.randrange(2),
                          has_price=bench.rng.random() < 0.9, has_size=bench.rng.random() < 0.8)
            if bench.rng.random() < 0.08:
                msg.abort_after(bench.rng.randrange(len(msg.fields)))
            messages.append(msg)
        await bench.run_messages(messages, expect)


@cocotb.test()
async def test_forwarding_back_to_back(dut):
    """Same-slot messages with every field in one cycle, back to back."""
    bench, expect = await setup(dut, 104)
    key = 0x12345678
    await bench.edit(OP_MAP, key, slot=517, group=3, reset_state=1)
    expect.map.map(key, 517, 3, 1, 1)
    messages = []
    for _ in range(40):
        msg = Message(bench.rng, key)
        msg.fields = [(name, 0) for name, _ in msg.fields]
        msg.dmask = 63
        messages.append(msg)
    await bench.run_messages(messages, expect, gap=0)
    # messages whose fields share a cycle with the next key
    spread = []
    for _ in range(40):
        msg = Message(bench.rng, key)
        msg.fields = [(name, bench.rng.choice([0, 1])) for name, _ in msg.fields]
        spread.append(msg)
    await bench.run_messages(spread, expect, gap=0)
    dut._log.info("slot rereads %d, forwards %d", bench.rereads, bench.forwards)
    assert bench.rereads > 0 and bench.forwards > 0, "both forwarding paths exercised"


@cocotb.test()
async def test_unmapped_and_no_model(dut):
    """Unmapped, keyless and no-model messages use a zero state and update nothing."""
    bench, expect = await setup(dut, 105)
    key = 0xCAFEF00D
    await bench.edit(OP_MAP, key, slot=4095, group=63, reset_state=1)
    expect.map.map(key, 4095, 63, 1, 1)
    messages = [Message(bench.rng, key)]
    messages.append(Message(bench.rng, 0x0BADBEEF))
    no_model = Message(bench.rng, key)
    no_model.no_model = True
    messages.append(no_model)
    messages.append(Message(bench.rng, key))
    nokey = Message(bench.rng, key).without_key()
    nokey.dmask = 0
    messages.append(nokey)
    messages.append(Message(bench.rng, key))
    await bench.run_messages(messages, expect)
    assert no_model.done["count"] == 0 and no_model.done["mapped"] == 0


async def after(cycles, coroutine):
    for _ in range(cycles):
        await FallingEdge(cocotb.top.clk)
    return await coroutine


@cocotb.test()
async def test_edit_races(dut):
    """Edits and messages on one key and one slot apply in map-read order."""
    bench, expect = await setup(dut, 106)
    key = 0x00C0FFEE
    other = 0x7777AAAA
    await bench.edit(OP_MAP, key, slot=9, group=1, reset_state=1)
    expect.map.map(key, 9, 1, 1, 1)
    await bench.run_messages([Message(bench.rng, key) for _ in range(3)], expect)

    edits = [
        ("remap key", OP_MAP, key, dict(slot=10, group=2, enable=0, reset_state=1)),
        ("map slot", OP_MAP, other, dict(slot=9, group=3, enable=1, reset_state=1)),
        ("unmap key", OP_UNMAP, key, {}),
        ("map key back", OP_MAP, key, dict(slot=9, group=4, enable=1, reset_state=0)),
    ]
    for name, op, edit_key, args in edits:
        for offset in (-1, 0, 1, 2, 3):
            # offset counts the cycles from the command handshake to the
            # message key. The key wins the map-read stage up to 1.
            msg = Message(bench.rng, key)
            msg.fields = [(field, 0) for field, _ in msg.fields]

            def apply():
                if op == OP_MAP:
                    return expect.map.map(edit_key, args["slot"], args["group"],
                                          args["enable"], args["reset_state"])
                return expect.map.unmap(edit_key)

            edit_first = offset >= 2
            code = apply() if edit_first else None
            command = cocotb.start_soon(after(max(0, 1 - offset), bench.command(op, edit_key, **args)))
            for _ in range(max(0, offset - 1)):
                await FallingEdge(dut.clk)
            count = len(bench.statuses)
            await bench.run_messages([msg], expect)
            await command
            if not edit_first:
                code = apply()
            for _ in range(STATUS_WAIT):
                if len(bench.statuses) > count:
                    break
                await RisingEdge(dut.clk)
            assert (bench.statuses[-1] >> 8) & 255 == code, "%s at offset %d" % (name, offset)
            await bench.run_messages([Message(bench.rng, key), Message(bench.rng, other)], expect)
            # restore the starting map
            for restore_key in (key, other):
                if expect.map.lookup(restore_key) is not None:
                    await bench.edit(OP_UNMAP, restore_key)
                    expect.map.unmap(restore_key)
            await bench.edit(OP_MAP, key, slot=9, group=1, reset_state=0)
            expect.map.map(key, 9, 1, 1, 0)


@cocotb.test()
async def test_latency(dut):
    """The map result and the derived beat come four edges after the key, done one later."""
    bench, expect = await setup(dut, 107)
    key = 0x00ABCDEF
    await bench.edit(OP_MAP, key, slot=33, reset_state=1)
    expect.map.map(key, 33, 0, 1, 1)

    # key last, six derived features
    derived = fixed_fields(Message(bench.rng, key), [("price", 0), ("size", 0), ("key", 0)])
    derived.dmask = 63
    # price selects behind a late price
    late_price = fixed_fields(Message(bench.rng, key), [("key", 0), ("size", 0), ("price", 6)])
    late_price.dmask = 0b011001
    # no derived feature
    plain = fixed_fields(Message(bench.rng, key), [("key", 0), ("price", 0), ("size", 0)])
    plain.dmask = 0
    for msg in (derived, late_price, plain):
        await bench.run_messages([msg], expect)
    for msg, source in ((derived, "key"), (late_price, "price")):
        land = msg.land_edges[0] - msg.accepted[source]
        done = msg.done_edge - msg.accepted[source]
        dut._log.info("%s to derived landing %d edges, to map result %d", source, land, done)
        assert (land, done) == (KEY_TO_LAND, KEY_TO_DONE)
    for msg in (derived, late_price, plain):
        assert msg.map_edge - msg.accepted["key"] == KEY_TO_MAP
    assert plain.done_edge - plain.accepted["key"] == KEY_TO_DONE


@cocotb.test()
async def test_done_before_end(dut):
    """The map result leaves long before a message with a long tail ends."""
    bench, expect = await setup(dut, 108)
    key = 0x5EED0001
    await bench.edit(OP_MAP, key, slot=77, group=9, enable=1, reset_state=1)
    expect.map.map(key, 77, 9, 1, 1)
    messages = []
    for dmask in (0, 0b100111, 63):
        msg = fixed_fields(Message(bench.rng, key), [("price", 0), ("key", 1), ("size", 0)])
        msg.dmask = dmask
        messages.append(msg)
    cycles = []
    for msg in messages:
        cycles += [{"start": msg}, {"price": msg}, {}, {"key": msg, "size": msg}]
        cycles += [{} for _ in range(30)] + [{"end": msg}]
    await bench.run_cycles(cycles, messages, expect)
    for msg in messages:
        assert msg.map_edge - msg.accepted["key"] == KEY_TO_MAP
        assert msg.done_edge - msg.accepted["key"] == KEY_TO_DONE
        assert msg.done_edge < msg.accepted["end"]


@cocotb.test()
async def test_map_result_at_lookup(dut):
    """The map result leaves four edges after the key, whatever the derived beat waits for."""
    bench, expect = await setup(dut, 110)
    key = 0x0DEC1DE5
    await bench.edit(OP_MAP, key, slot=2047, group=41, enable=1, reset_state=1)
    expect.map.map(key, 2047, 41, 1, 1)
    disabled = 0x0DEC1DE6
    await bench.edit(OP_MAP, disabled, slot=12, group=7, enable=0, reset_state=1)
    expect.map.map(disabled, 12, 7, 0, 1)

    # price selects behind a price that comes long after the key
    late = []
    cycles = []
    for dmask, on_key, gap in ((0b011000, key, 30), (0b001000, disabled, 12),
                               (0b111111, 0x0BADF00D, 20), (0b010001, key, 3)):
        msg = fixed_fields(Message(bench.rng, on_key), [("key", 0), ("size", 0), ("price", gap)])
        msg.dmask = dmask
        late.append(msg)
        cycles += [{"start": msg}, {"key": msg, "size": msg}] + [{} for _ in range(gap)]
        cycles += [{"price": msg}, {}, {"end": msg}]
    await bench.run_cycles(cycles, late, expect)

    # no key field, and a message that ends before its key arrives
    nokey = Message(bench.rng, key).without_key()
    nokey.dmask = 0b011000
    cut = fixed_fields(Message(bench.rng, key), [("price", 0), ("key", 0)])
    cut.abort_after(1)
    for msg in (nokey, cut):
        await bench.run_messages([msg], expect)

    for msg in late:
        lookup = msg.map_edge - msg.accepted["key"]
        beat = msg.land_edges[0] - msg.accepted["key"]
        dut._log.info("key 0x%08x: map result %d edges after the key, derived beat %d", msg.key,
                      lookup, beat)
        assert lookup == KEY_TO_MAP
        assert beat >= msg.accepted["price"] - msg.accepted["key"] + KEY_TO_LAND
    assert nokey.map_edge - nokey.accepted["start"] == START_TO_MAP
    assert (nokey.done["mapped"], nokey.done["enable"], nokey.done["slot"]) == (0, 0, 0)
    assert cut.map_edge > cut.accepted["end"] and cut.done["mapped"] == 0


@cocotb.test()
async def test_context_reuse(dut):
    """A context comes back after its done while its end or an update is still due."""
    bench, expect = await setup(dut, 109)
    key = 0x0C0C0C0C
    await bench.edit(OP_MAP, key, slot=1234, group=17, enable=1, reset_state=1)
    expect.map.map(key, 1234, 17, 1, 1)

    def on(ctx, fields, dmask):
        msg = fixed_fields(Message(bench.rng, key), fields)
        msg.ctx = ctx
        msg.dmask = dmask
        return msg

    # the end of one message and the start of the next share a cycle
    first = on(0, [("key", 0), ("price", 0), ("size", 0)], 0b000111)
    second = on(0, [("key", 0), ("price", 0), ("size", 0)], 63)
    # a message aborted in the cycle of its own start, after the previous end
    aborted = on(0, [("key", 0)], 63)
    aborted.abort_after(0)
    # a late size update is still in the pipeline when the context returns
    updating = on(0, [("key", 0), ("price", 0), ("size", 0)], 0b100001)
    after_update = on(0, [("key", 0), ("price", 0), ("size", 0)], 63)

    cycles = [{"start": first}, {"key": first, "price": first}, {}, {}, {}, {}, {}, {},
              {"size": first}, {}, {}, {}, {}, {},
              {"end": first, "start": second}, {"key": second, "price": second, "size": second},
              {}, {}, {}, {}, {}, {}, {}, {"end": second},
              {"start": aborted, "end": aborted}, {}, {}, {}, {},
              {"start": updating}, {"key": updating, "price": updating}, {}, {}, {}, {}, {}, {},
              {"size": updating}, {"end": updating, "start": after_update},
              {"key": after_update, "price": after_update, "size": after_update}, {},
              {"end": after_update}]
    messages = [first, second, aborted, updating, after_update]
    await bench.run_cycles(cycles, messages, expect)
    assert first.done_edge < first.accepted["end"]
    assert aborted.done["count"] == 0 and aborted.done["mapped"] == 0
    dut._log.info("starts held back by a pass in flight: %d cycles", bench.start_stalls)
    assert bench.start_stalls > 0, "a start waited for the previous message's update pass"


# ----------------------------------------------------------------------------
# Moves
# ----------------------------------------------------------------------------
MOVE_TARGET = 0x0001D2F4
LINE_MESSAGES = 200

# cycles a command may wait for the command port while a move runs under
# back-to-back lookups
MOVE_WAIT = 4000

# Edges from the command handshake to the status on an idle unit, and the
# bound of a move at the line rate of 32-byte messages. That bound runs from
# the move's first read, which follows the edit's own bucket read, and that
# read can wait up to one message time of 4.25 cycles, so the test allows
# the plain edit's latency and five cycles on top of it.
EDIT_EDGES = 3
MOVE_EDGES = 11
MOVE_LINE_RATE = 40
MOVE_LINE_RATE_EDGES = MOVE_LINE_RATE + EDIT_EDGES + 5


class MapCommand:
    def __init__(self, op, key, slot=0, group=0, enable=1, reset_state=0):
        self.op = op
        self.key = key
        self.args = dict(slot=slot, group=group, enable=enable, reset_state=reset_state)

    def apply(self, table):
        if self.op == OP_MAP:
            args = self.args
            return table.edit_map(self.key, args["slot"], args["group"], args["enable"],
                                  args["reset_state"])
        return MapEdit(table.unmap(self.key))

    def __repr__(self):
        name = "map" if self.op == OP_MAP else "unmap"
        return "%s 0x%08x slot %d" % (name, self.key, self.args["slot"])


async def run_edits(bench, expect, commands):
    """One command at a time, status and detail against the model."""
    results = []
    for command in commands:
        want = command.apply(expect.map)
        code, detail = await bench.edit(command.op, command.key, **command.args)
        assert (code, detail) == (want.code, want.detail), "%r: got 0x%02x/0x%02x expected " \
            "0x%02x/0x%02x" % (command, code, detail, want.code, want.detail)
        results.append(want)
    return results


async def shape(bench, expect, crowding):
    await run_edits(bench, expect, [MapCommand(OP_MAP if op == MAP else OP_UNMAP, key, slot=slot,
                                               group=slot & 63, reset_state=1)
                                    for op, key, slot in crowding.edits])


async def check_keys(bench, expect, keys):
    """One message per key; its map result shows the entry the model holds."""
    await bench.run_messages([Message(bench.rng, key) for key in keys], expect)


async def probe_room(bench, expect, way, bucket, partner, slot):
    """Inserts into one bucket, beside a full partner bucket, until one is not plain.

    The count of plain inserts is the bucket's free entries, which shows at
    the ports which resident a move took.
    """
    pair = (partner, bucket) if way == 1 else (bucket, partner)
    plain = 0
    for key in pair_keys(*pair, 6, random.Random(slot))[1:]:
        edit, = await run_edits(bench, expect, [MapCommand(OP_MAP, key, slot=slot + plain)])
        if (edit.code, edit.detail) != (ST_OK, way):
            break
        plain += 1
    return plain


async def clear_map(bench, expect):
    mapped = [entry[0] for way in expect.map.ways for bucket in way for entry in bucket if entry]
    await run_edits(bench, expect, [MapCommand(OP_UNMAP, key) for key in mapped])


def line_rate(bench, keys, count):
    """Messages with every field in the cycle after their start."""
    messages = []
    for index in range(count):
        msg = Message(bench.rng, keys[index % len(keys)])
        msg.fields = [(name, 0) for name, _ in msg.fields]
        msg.dmask = 63
        messages.append(msg)
    return messages


def back_to_back(messages, hole_every=None):
    """A key in every cycle, or a cycle left free after every hole_every keys."""
    cycles = [{}]
    for index, msg in enumerate(messages):
        cycles[-1]["start"] = msg
        cycles.append({name: msg for name, _ in msg.fields})
        cycles[-1]["end"] = msg
        if hole_every and index % hole_every == hole_every - 1:
            cycles.append({})
    return cycles


def paced_32_byte(messages):
    """Fields one a cycle, a message every 4.25 cycles as 32-byte messages arrive."""
    cycles = []
    start = 0
    for index, msg in enumerate(messages):
        while len(cycles) < start + 6:
            cycles.append({})
        cycles[start]["start"] = msg
        for offset, (name, _spacing) in enumerate(msg.fields):
            cycles[start + 1 + offset][name] = msg
        cycles[start + 4]["end"] = msg
        start += 5 if index % 4 == 3 else 4
    return cycles


async def race(bench, expect, messages, commands, lead=24, hole_every=None, paced=False):
    """Messages back to back with the commands rung after lead cycles.

    The commands are checked in order against the model. Each message must
    then match the model with some prefix of the commands applied, and the
    prefix never shrinks from one message to the next. An edit that touches a
    message's key or slot changes what that message sees, so the first prefix
    that matches is the one to carry on with. Returns the message index at
    which each command took effect and the edges from each command to its
    status.
    """
    dut = bench.dut
    wanted = []
    scratch = copy.deepcopy(expect.map)
    for command in commands:
        wanted.append(command.apply(scratch))
    count = len(bench.statuses)
    first_edge = len(bench.command_edges)
    tags = []

    async def ring():
        for _ in range(lead):
            await FallingEdge(dut.clk)
        for command in commands:
            tags.append(await bench.command(command.op, command.key, patience=MOVE_WAIT,
                                            **command.args))

    ringer = cocotb.start_soon(ring())
    await bench.drive(paced_32_byte(messages) if paced else back_to_back(messages, hole_every))
    await ringer
    await bench.settle(messages)
    for _ in range(MOVE_WAIT):
        if len(bench.statuses) >= count + len(commands):
            break
        await RisingEdge(dut.clk)
    words = bench.statuses[count:]
    assert len(words) == len(commands), "%d statuses for %d commands" % (len(words),
                                                                         len(commands))
    for command, tag, want, word in zip(commands, tags, wanted, words):
        seen = ((word >> 24) & 15, (word >> 16) & 255, (word >> 8) & 255, word & 255)
        assert seen == (command.op, tag, want.code, want.detail), (
            "%r: status (op, tag, code, detail) %s expected %s" % (
                command, seen, (command.op, tag, want.code, want.detail)))
    durations = [status - command for command, status in
                 zip(bench.command_edges[first_edge:], bench.status_edges[count:])]

    cuts = []
    for index, msg in enumerate(messages):
        while True:
            values, done = expect.predict(msg)
            error = mismatch(msg, values, done)
            if error is None:
                break
            assert len(cuts) < len(commands), "message %d of %d: %s, with every edit " \
                "applied (edits took effect at %s)" % (index, len(messages), error, cuts)
            commands[len(cuts)].apply(expect.map)
            cuts.append(index)
        expect.apply(msg)
    for command in commands[len(cuts):]:
        command.apply(expect.map)
    dut._log.info("edits took effect before messages %s of %d, command to status %s edges",
                  cuts, len(messages), durations)
    return cuts, durations


@cocotb.test()
async def test_move_each_place(dut):
    """The first resident with room moves to the lowest free entry, for each place in the order."""
    bench, expect = await setup(dut, 120)
    cases = [{0: (0,)}, {1: (3,), 2: (0,)}, {2: (1, 2)}, {3: (2,), 7: (0,)},
             {4: (3,)}, {5: (0, 3), 6: (1,)}, {6: (2,)}, {7: (1,)}]
    for case, movable in enumerate(cases):
        crowding = Crowding(MOVE_TARGET + case, movable, seed=case)
        await shape(bench, expect, crowding)
        position = min(movable)
        resident, slot, other = crowding.residents[position]
        target = crowding.target
        edit, = await run_edits(bench, expect, [MapCommand(OP_MAP, target, slot=7, group=case)])
        edges = bench.status_edges[-1] - bench.command_edges[-1]
        assert edges == MOVE_EDGES, "move status %d edges after the command" % edges
        way = position // 4
        assert edit.detail == DETAIL_MOVED | way and edit.move.resident == resident
        assert expect.map.placement(resident) == other + (min(movable[position]),)
        assert expect.map.placement(target) == (way, (hash0, hash1)[way](target), position % 4)
        await check_keys(bench, expect, [target] + crowding.keys())

        # Room is left behind every resident that had some. A probe that finds
        # no room can start a move of its own, which the model follows.
        for place, entries in sorted(movable.items()):
            assert 4 - expect.map.used(*crowding.residents[place][2]) == (
                len(entries) - (place == position))
        for place in sorted(movable):
            other_way, other_bucket = crowding.residents[place][2]
            partner = (hash0, hash1)[1 - other_way](target)
            await probe_room(bench, expect, other_way, other_bucket, partner, 3000 + 8 * place)

        # a plain insert beside the crowd
        edit, = await run_edits(bench, expect, [MapCommand(OP_MAP, 0x0BAD0000 + case, slot=8)])
        edges = bench.status_edges[-1] - bench.command_edges[-1]
        assert edit.move is None and edges == EDIT_EDGES, "insert status %d edges" % edges
        await clear_map(bench, expect)


@cocotb.test()
async def test_move_no_room(dut):
    """Eight keys of one bucket pair leave no move for a ninth, and a crowd with no room fails."""
    bench, expect = await setup(dut, 121)
    keys = pair_keys(hash0(MOVE_TARGET), hash1(MOVE_TARGET), 9, random.Random(121))
    await run_edits(bench, expect, [MapCommand(OP_MAP, key, slot=40 + index, group=index)
                                    for index, key in enumerate(keys[:8])])
    assert expect.map.plan_move(keys[8]) is None

    # a key already on the refused edit's slot shows that slot's state unchanged
    owner = 0x0BAD0001
    await run_edits(bench, expect, [MapCommand(OP_MAP, owner, slot=48, group=3, reset_state=1)])
    await check_keys(bench, expect, [owner, owner])
    before = copy.deepcopy((expect.map.ways, expect.map.slots))
    edit, = await run_edits(bench, expect, [MapCommand(OP_MAP, keys[8], slot=48, group=8,
                                                       enable=0, reset_state=1)])
    assert edit.code == ST_MAP_FULL and (expect.map.ways, expect.map.slots) == before
    await check_keys(bench, expect, keys + [owner])
    await clear_map(bench, expect)

    crowding = Crowding(MOVE_TARGET + 9, {}, seed=9)
    await shape(bench, expect, crowding)
    await run_edits(bench, expect, [MapCommand(OP_MAP, owner, slot=7, group=4, reset_state=1)])
    await check_keys(bench, expect, [owner])
    before = copy.deepcopy((expect.map.ways, expect.map.slots))
    edit, = await run_edits(bench, expect, [MapCommand(OP_MAP, crowding.target, slot=7,
                                                       group=9, enable=0, reset_state=1)])
    assert edit.code == ST_MAP_FULL and (expect.map.ways, expect.map.slots) == before
    mapped = [entry[0] for way in expect.map.ways for bucket in way for entry in bucket if entry]
    await check_keys(bench, expect, [crowding.target] + mapped)


@cocotb.test()
async def test_move_lookups_line_rate(dut):
    """The moving key and the new key looked up back to back through a move."""
    bench, expect = await setup(dut, 122)
    rounds = [
        ({1: (2,)}, "resident", None),
        ({1: (2,)}, "resident neighbour", 3),
        ({6: (0, 1)}, "resident target neighbour", 3),
        ({6: (0, 1)}, "resident target", None),
        ({0: (3,)}, "resident target neighbour", "paced"),
        ({5: (1,)}, "resident neighbour", "paced"),
    ]
    for case, (movable, names, hole_every) in enumerate(rounds):
        crowding = Crowding(MOVE_TARGET + 16 + case, movable, seed=16 + case)
        await shape(bench, expect, crowding)
        resident, slot, _other = crowding.residents[min(movable)]
        target = crowding.target
        assert expect.map.plan_move(target).resident == resident
        neighbour = crowding.residents[min(movable) ^ 1][0]
        named = dict(resident=resident, target=target, neighbour=neighbour)

        # Same-slot messages in every cycle can hold the edit back until they
        # stop, so only a stream with free cycles must show the move inside it.
        messages = line_rate(bench, [named[name] for name in names.split()], LINE_MESSAGES)
        commands = [MapCommand(OP_MAP, target, slot=300 + case, group=33, enable=1)]
        paced = hole_every == "paced"
        cuts, durations = await race(bench, expect, messages, commands,
                                     hole_every=None if paced else hole_every, paced=paced)
        for msg in messages:
            if msg.key == resident:
                assert (msg.done["mapped"], msg.done["slot"]) == (1, slot)
        if hole_every and "target" in names:
            assert cuts and 0 < cuts[0] < len(messages), "move outside the traffic"
        if paced:
            assert durations[0] <= MOVE_LINE_RATE_EDGES, (
                "move at the line rate of 32-byte messages: status %d edges after the command"
                % durations[0])
        await clear_map(bench, expect)


@cocotb.test()
async def test_move_slot_updates(dut):
    """Messages of the moving key update its slot through a move, and the new key takes that slot."""
    bench, expect = await setup(dut, 123)
    crowding = Crowding(MOVE_TARGET + 24, {3: (1,)}, seed=24)
    await shape(bench, expect, crowding)
    resident, slot, _other = crowding.residents[3]
    target = crowding.target

    neighbour = crowding.residents[2][0]

    # updates of the moving key only
    messages = line_rate(bench, [resident, neighbour], LINE_MESSAGES)
    cuts, _durations = await race(bench, expect, messages,
                                  [MapCommand(OP_MAP, target, slot=900, group=5)], hole_every=3)
    assert expect.map.slots[slot].last_time == messages[-2].time & 0xFFFF_FFFF
    await clear_map(bench, expect)
    await shape(bench, expect, Crowding(MOVE_TARGET + 24, {3: (1,)}, seed=24))

    # The new key is mapped onto the moving key's slot with its state cleared.
    # The clear lands at one point of the message stream.
    messages = line_rate(bench, [resident, neighbour], LINE_MESSAGES)
    cuts, _durations = await race(bench, expect, messages, [
        MapCommand(OP_MAP, target, slot=slot, group=61, enable=0, reset_state=1)], hole_every=3)
    assert cuts and 0 < cuts[0] < len(messages), "clear outside the traffic"
    await check_keys(bench, expect, [resident, target])


@cocotb.test()
async def test_edits_queued_behind_move(dut):
    """A map into the bucket a move fills, an unmap of the moving key and a second map of the
    same buckets, queued behind the move, with lookups of the moving key every cycle."""
    bench, expect = await setup(dut, 124)
    crowding = Crowding(MOVE_TARGET + 32, {2: (3,)}, seed=32)
    await shape(bench, expect, crowding)
    resident, slot, other = crowding.residents[2]
    target = crowding.target
    assert expect.map.used(*other) == 3

    # a key whose insert would take the last free entry of the bucket the move
    # fills, read before the move has written it
    rng = random.Random(124)
    way0_bucket = rng.choice([b for b in partners(other[1], 1)
                              if expect.map.used(0, b) == 0 and b != hash0(target)])
    blockers = pair_keys(way0_bucket, rng.choice([b for b in partners(way0_bucket, 0)
                                                  if expect.map.used(1, b) == 0]), 8, rng)
    await run_edits(bench, expect, [MapCommand(OP_MAP, key, slot=2000 + index, group=1)
                                    for index, key in enumerate(blockers)])
    await run_edits(bench, expect, [MapCommand(OP_UNMAP, key) for key in blockers
                                    if expect.map.placement(key)[0] == 1])
    assert expect.map.used(0, way0_bucket) == 4
    crowder = key_for(way0_bucket, other[1])
    scratch = copy.deepcopy(expect.map)
    assert scratch.edit_map(crowder, 1, 0, 1, 0).detail == 1, "inserts into the move's bucket"
    second = pair_keys(hash0(target), hash1(target), 2, rng)[1]

    commands = [
        MapCommand(OP_MAP, target, slot=3000, group=10),
        MapCommand(OP_MAP, crowder, slot=3001, group=11),
        MapCommand(OP_UNMAP, resident),
        MapCommand(OP_MAP, second, slot=3002, group=12),
        MapCommand(OP_MAP, resident, slot=slot, group=13),
    ]
    neighbour = crowding.residents[0][0]
    messages = line_rate(bench, [resident, neighbour], LINE_MESSAGES)
    cuts, durations = await race(bench, expect, messages, commands, lead=16, hole_every=3)
    dut._log.info("queued edits: effect at messages %s, command to status %s", cuts, durations)
    mapped = [entry[0] for way in expect.map.ways for bucket in way for entry in bucket if entry]
    await check_keys(bench, expect, sorted(set(mapped + [resident, target, crowder, second])))


@cocotb.test()
async def test_move_lowest_free_entry(dut):
    """The moved resident's entry decides a later move, which a probe then shows."""
    bench, expect = await setup(dut, 125)
    table = expect.map
    crowding = Crowding(MOVE_TARGET + 40, {1: (0, 2)}, seed=40)
    await shape(bench, expect, crowding)
    resident, _slot, (_way, other) = crowding.residents[1]
    target = crowding.target
    bucket0 = hash0(target)
    rng = random.Random(125)

    # a full way-0 bucket paired with the bucket the move fills
    spare = rng.choice([b for b in partners(other, 1) if table.used(0, b) == 0 and b != bucket0])
    fresh = rng.choice([b for b in partners(spare, 0) if table.used(1, b) == 0])
    fillers = pair_keys(spare, fresh, 8, rng)
    await run_edits(bench, expect, [MapCommand(OP_MAP, key, slot=3100 + index)
                                    for index, key in enumerate(fillers)])
    await run_edits(bench, expect, [MapCommand(OP_UNMAP, key) for key in fillers
                                    if table.placement(key)[0] == 1])

    # the move puts the resident in entry 0, a key that can move later takes entry 2
    await run_edits(bench, expect, [MapCommand(OP_MAP, target, slot=3200)])
    assert table.placement(resident) == (1, other, 0)
    later = pair_keys(spare, other, 2, rng)[1]
    await run_edits(bench, expect, [MapCommand(OP_MAP, later, slot=3201),
                                    MapCommand(OP_UNMAP, fillers[0])])
    assert table.placement(later) == (1, other, 2)

    # A key of the target's way-0 bucket and the filled bucket finds every
    # way-0 resident stuck, so the first entry of the other bucket that can
    # move decides. Entry 0 holds the resident, which cannot, and entry 1 a
    # filler of the crowd. Had the resident gone to entry 2, the later key in
    # entry 0 would move and take the spare bucket's free entry, and the probe
    # below would find no room there.
    third = pair_keys(bucket0, other, 3, rng)[2]
    edit, = await run_edits(bench, expect, [MapCommand(OP_MAP, third, slot=3202)])
    assert edit.move is not None and edit.move.source == (1, other, 1)
    probe = pair_keys(spare, other, 4, rng)[3]
    edit, = await run_edits(bench, expect, [MapCommand(OP_MAP, probe, slot=3203)])
    assert (edit.code, edit.detail) == (ST_OK, 0)
    await check_keys(bench, expect, [resident, target, later, third, probe])


@cocotb.test()
async def test_edit_between_key_and_price(dut):
    """An edit taken between a message's key and its late price follows the whole message."""
    bench, expect = await setup(dut, 110)
    key = 0x0D15EA5E
    await bench.edit(OP_MAP, key, slot=321, group=5, enable=1, reset_state=1)
    expect.map.map(key, 321, 5, 1, 1)
    await bench.run_messages([Message(bench.rng, key)], expect)

    # The key is looked up at once and the price selects wait for a price ten
    # cycles later. The remap with reset_state enters the map lookup between
    # the two, so the message is ahead of the edit.
    late = fixed_fields(Message(bench.rng, key), [("key", 0), ("price", 0), ("size", 0)])
    late.dmask = 63
    cycles = [{"start": late}, {"key": late}] + [{} for _ in range(10)]
    cycles += [{"price": late, "size": late}, {"end": late}]
    late.expected = expect.message(late)
    expect.map.map(key, 321, 6, 0, 1)
    count = len(bench.statuses)
    command = cocotb.start_soon(after(3, bench.command(OP_MAP, key, slot=321, group=6, enable=0,
                                                      reset_state=1)))
    await bench.drive(cycles)
    await command
    await bench.settle([late])
    for _ in range(STATUS_WAIT):
        if len(bench.statuses) > count:
            break
        await RisingEdge(dut.clk)
    assert len(bench.statuses) > count and (bench.statuses[count] >> 8) & 255 == ST_OK
    assert late.accepted["key"] < bench.command_edges[-1] < late.accepted["price"]

    # the edit's reset follows the message, so the next message sees a clear slot
    after_edit = fixed_fields(Message(bench.rng, key), [("key", 0), ("price", 0), ("size", 0)])
    after_edit.dmask = 63
    after_edit.expected = expect.message(after_edit)
    await bench.run_cycles(bench.schedule([after_edit]), [], expect)
    await bench.settle([after_edit])

    errors = []
    for name, msg in (("message ahead of the edit", late), ("message after the edit", after_edit)):
        values, done = msg.expected
        error = mismatch(msg, values, done)
        if error is not None:
            selects = {msg.dfeat[s]: s for s in range(6) if (msg.dmask >> s) & 1}
            got = dict(msg.lands)
            wrong = ["select %d got %d expected %d" % (selects[f], got.get(f, 0), v)
                     for f, v in sorted(values.items()) if got.get(f) != v]
            errors.append("%s: %s (%s)" % (name, error, ", ".join(wrong)))
    assert not errors, "; ".join(errors)


def telling_features(bench, msg, before, after):
    """A feature per select whose quantized value differs between two slot states."""
    taken = []
    for select in range(6):
        price = msg.price if msg.has_price else 0
        pick = None
        for feature in range(64):
            if feature in taken:
                continue
            offset, shift = bench.quant[msg.bank][feature]
            values = [quantize(derived_raw(state, select, price, msg.time), offset, shift)
                      for state in (before, after)]
            if values[0] != values[1]:
                pick = feature
                break
        if pick is None:
            pick = next(feature for feature in range(64) if feature not in taken)
        taken.append(pick)
    return taken


@cocotb.test()
async def test_edit_around_key_with_late_price(dut):
    """A reset edit of the key or of its slot, rung from one cycle before to three after a key
    whose price comes late."""
    bench, expect = await setup(dut, 111)
    key = 0x05EE_D1E5
    other = 0x0A11_0C8E
    slot = 1234
    for edit_key in (key, other):
        for offset in (-1, 0, 1, 2, 3):
            await edit_around_key(bench, expect, key, edit_key, slot, offset)


async def edit_around_key(bench, expect, key, edit_key, slot, offset):
    dut = bench.dut
    group = 8 + offset

    # state built by earlier messages
    if expect.map.lookup(edit_key) is not None and edit_key != key:
        await bench.edit(OP_UNMAP, edit_key)
        expect.map.unmap(edit_key)
    await bench.edit(OP_MAP, key, slot=slot, group=7, enable=1, reset_state=1)
    expect.map.map(key, slot, 7, 1, 1)
    await bench.run_messages([Message(bench.rng, key) for _ in range(2)], expect)

    # offset counts the cycles from the command handshake to the key. The key
    # wins the map-read stage up to 1.
    late = fixed_fields(Message(bench.rng, key), [("key", 0), ("price", 0), ("size", 0)])
    late.dmask = 63
    cleared = copy.deepcopy(expect.map.slots[slot])
    cleared.clear()
    late.dfeat = telling_features(bench, late, expect.map.slots[slot], cleared)
    cycles = [{"start": late}, {"key": late}] + [{} for _ in range(10)]
    cycles += [{"price": late, "size": late}, {"end": late}]
    edit_first = offset >= 2
    if edit_first:
        expect.map.map(edit_key, slot, group, 0, 1)
    late.expected = expect.message(late)
    if not edit_first:
        expect.map.map(edit_key, slot, group, 0, 1)

    count = len(bench.statuses)
    command = cocotb.start_soon(after(max(0, 1 - offset), bench.command(
        OP_MAP, edit_key, slot=slot, group=group, enable=0, reset_state=1)))
    for _ in range(max(0, offset - 1)):
        await FallingEdge(dut.clk)
    await bench.drive(cycles)
    await command
    await bench.settle([late])
    for _ in range(STATUS_WAIT):
        if len(bench.statuses) > count:
            break
        await RisingEdge(dut.clk)
    assert len(bench.statuses) > count and (bench.statuses[count] >> 8) & 255 == ST_OK
    lead = late.accepted["key"] - bench.command_edges[-1]
    assert lead == offset, "key %d edges after the command, wanted %d" % (lead, offset)

    following = fixed_fields(Message(bench.rng, key), [("key", 0), ("price", 0), ("size", 0)])
    following.dmask = 63
    following.expected = expect.message(following)
    await bench.run_cycles(bench.schedule([following]), [], expect)
    await bench.settle([following])
    for name, msg in (("message with the late price", late), ("next message", following)):
        error = mismatch(msg, *msg.expected)
        assert error is None, "edit of key 0x%08x at offset %d, %s: %s" % (
            edit_key, offset, name, error)
