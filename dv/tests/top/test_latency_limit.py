# ============================================================================
# test_latency_limit.py
# Trigger latency with features at the 512-node limit
# ============================================================================

import random
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from ofgmodel.ensemble import (GROUPS, Ensemble, Tree, shape_depth, shape_group_nodes,
                               shape_trees_per_group)
from ofgmodel.feed import build_body
from ofgmodel.image import LD_OK, build_image, load_code
from ofgmodel.profile import (FEATURES, ROLE_PRICE, ROLE_SIZE, MessageType, constant_entry,
                              derived_entry, field_entry, random_quantizer)
from ofgmodel.profiles import KEY_FEATURE, PRICE_BASE
from ofgmodel.vectors import random_quote
from ofgtb import Testbench
from tbx_host import engine_light, latency_limit, measure
from tbx_profiles import KEY_WIDTH, key_entry, make_profile

KEYS = [0x00E4_0000 + index for index in range(8)]
NODE_LIMIT = 512
WATCHDOG = 600_000

# Body byte b of the first message of a datagram is payload byte 18 + b, so
# data items hold body bytes 8k - 2 to 8k + 5.
FIRST_BODY_AT = 18
ITEM_BYTES = 8

DERIVED_QUANTIZERS = {
    0: (PRICE_BASE, 6),
    1: (1 << 19, 4),
    2: (PRICE_BASE, 6),
    3: (0, 4),
    4: (0, 4),
    5: (1 << 16, 4),
}
PRICE_QUANTIZER = (PRICE_BASE, 6)
SIZE_QUANTIZER = (1 << 19, 4)
WIDE_SPAN = 20000
BYTE_SPAN = 128
LEAVES = (-2000, 2000)

LINE_RATE_DATAGRAMS = 6
LINE_RATE_SHORTEST = 32
LINE_RATE_LONGEST = 60
PAYLOAD_LIMIT = 1472


# ============================================================================
# Measurement
# ============================================================================
@dataclass
class Sample:
    latency: int
    profile: int
    seq: int
    body_at: int
    needed_byte: int
    lane: int
    trigger_cycle: int


@dataclass
class Runs:
    case: str
    shape: int
    samples: list = field(default_factory=list)
    profiles: list = field(default_factory=list)


def collect(tb, runs, index):
    """Latencies of the profile just run, with what a miss report needs."""
    for latency, message in tb.board.latencies:
        trigger = tb.board.triggers[message.key].trigger
        timing = tb.timings[trigger.stamp]
        runs.samples.append(Sample(latency, index, message.seq, message.body_at,
                                   message.needed_byte, timing.lane, trigger.valid_cycle))


def report(tb, runs):
    limit = latency_limit(runs.shape)
    assert runs.samples, f"{runs.case}: no trigger latency measured"
    for index, layout in enumerate(runs.profiles):
        own = [sample for sample in runs.samples if sample.profile == index]
        slowest = max(own, key=lambda sample: sample.latency)
        measure(tb, "latency_profile", shape=runs.shape, case=runs.case, profile=index,
                worst=slowest.latency, count=len(own), limit=limit,
                over=sum(sample.latency > limit for sample in own), seq=f"{slowest.seq:#x}",
                body_at=slowest.body_at, needed_byte=slowest.needed_byte, lane=slowest.lane,
                **layout)
    latencies = [sample.latency for sample in runs.samples]
    worst = max(runs.samples, key=lambda sample: sample.latency)
    measure(tb, "latency", shape=runs.shape, case=runs.case, worst=worst.latency,
            best=min(latencies), mean=f"{sum(latencies) / len(latencies):.2f}", limit=limit,
            count=len(latencies), profiles=len(runs.profiles))
    slow = [sample for sample in runs.samples if sample.latency > limit]
    if slow:
        measure(tb, "latency_miss", shape=runs.shape, case=runs.case, over=len(slow),
                profile=worst.profile, seq=f"{worst.seq:#x}", body_at=worst.body_at,
                needed_byte=worst.needed_byte, lane=worst.lane,
                word_cycle=worst.trigger_cycle - worst.latency, tvalid_cycle=worst.trigger_cycle,
                latency=worst.latency)
    assert not slow, f"{runs.case}: {len(slow)} of {len(latencies)} triggers over {limit} " \
                     f"cycles, worst {worst.latency} (profile {worst.profile}, seq {worst.seq:#x})"


def node_counts(ensemble):
    counts = {}
    for tree in ensemble.trees:
        for feature in tree.features[1:]:
            counts[feature] = counts.get(feature, 0) + 1
    return counts


async def send_isolated(tb, frame, lane4=False):
    """One frame from an idle source, 40 cycles after the last one ended."""
    while not tb.xgmii.empty() or tb.xgmii.active:
        await RisingEdge(tb.dut.clk)
    await ClockCycles(tb.dut.clk, 40)
    tb.send(frame, lane4=lane4)


def send_line_rate(tb, profile, seq):
    """Datagrams of back-to-back messages, all queued at once so the source
    sends them with the minimum gap. Returns the number of messages."""
    messages = 0
    for _datagram in range(LINE_RATE_DATAGRAMS):
        room = tb.rng.randint(400, PAYLOAD_LIMIT) - tb.model.feed.header_length
        bodies = []
        while True:
            length = tb.rng.randint(LINE_RATE_SHORTEST, LINE_RATE_LONGEST)
            room -= 2 + length
            if room < 0:
                break
            bodies.append(build_body(tb.rng, profile, 0, length,
                                     random_quote(tb.rng, tb.rng.choice(KEYS)), tb.model.feed))
        tb.send(tb.datagram(seq + messages, bodies))
        messages += len(bodies)
    return messages


async def finish_profile(tb, runs, index, messages):
    await tb.drain()
    assert len(tb.board.triggers) == messages, \
        f"{len(tb.board.triggers)} triggers of {messages} messages"
    collect(tb, runs, index)
    await tb.finish()

    # a reset of the block leaves the testbench's latency list alone
    tb.board.latencies.clear()


# ============================================================================
# Four derived features of 504 nodes on a key in the type byte's item
# ============================================================================
DERIVED_SELECTS = (0, 1, 2, 5)
DERIVED_FEATURES = (0, 1, 2, 3)
KEY_AT = 1
PRICE_AT = 5
PRICE_WIDTH = 4


def derived_on_key_type():
    entries = [key_entry(KEY_AT),
               field_entry(PRICE_AT, PRICE_WIDTH, feature=KEY_FEATURE, land=False,
                           role=ROLE_PRICE, signed=True)]
    entries += [derived_entry(select, feature)
                for select, feature in zip(DERIVED_SELECTS, DERIVED_FEATURES)]
    return MessageType(0x78, entries)


def derived_on_key_ensemble(seed):
    """32 trees of depth 6, tree i testing only derived feature i mod 4."""
    rng = random.Random(seed)
    depth = shape_depth(2)
    trees = []
    for index in range(32):
        feature = DERIVED_FEATURES[index % len(DERIVED_FEATURES)]
        features = [0] + [feature] * ((1 << depth) - 1)
        thresholds = [0] + [rng.randint(-WIDE_SPAN, WIDE_SPAN) for _ in range((1 << depth) - 1)]
        leaves = [rng.randint(*LEAVES) for _ in range(1 << depth)]
        trees.append(Tree(depth, features, thresholds, leaves))
    return Ensemble(2, trees)


def derived_on_key_profile(seed):
    ensemble = derived_on_key_ensemble(seed)
    quantizers = [(0, 0)] * FEATURES
    for select, feature in zip(DERIVED_SELECTS, DERIVED_FEATURES):
        quantizers[feature] = DERIVED_QUANTIZERS[select]
    drives = node_counts(ensemble)
    assert drives == {feature: 504 for feature in DERIVED_FEATURES}, f"setup: {drives}"
    return make_profile(ensemble, [derived_on_key_type()], quantizers, buy=ensemble.lower_sum)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_latency_derived_on_key_depth6(dut):
    tb = Testbench(dut, seed=571)
    await tb.start()
    profile = derived_on_key_profile(571)
    await engine_light(tb, profile, KEYS)

    runs = Runs("four_derived_on_key", 2, profiles=[dict(selects="0,1,2,5", nodes=504)])
    for index in range(24):
        length = tb.rng.randint(10, 60)
        body = build_body(tb.rng, profile, 0, length, random_quote(tb.rng, tb.rng.choice(KEYS)),
                          tb.model.feed)
        await send_isolated(tb, tb.datagram(0x800 + index, [body]))
    await finish_profile(tb, runs, 0, 24)
    key_last = KEY_AT + KEY_WIDTH - 1
    assert all(sample.needed_byte == key_last and sample.lane == 0 for sample in runs.samples)
    report(tb, runs)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_latency_derived_on_key_line_rate_depth6(dut):
    tb = Testbench(dut, seed=572)
    await tb.start()
    profile = derived_on_key_profile(572)
    await engine_light(tb, profile, KEYS)

    runs = Runs("four_derived_on_key_line_rate", 2,
                profiles=[dict(selects="0,1,2,5", nodes=504)])
    messages = send_line_rate(tb, profile, 0x880)
    await finish_profile(tb, runs, 0, messages)
    report(tb, runs)


# ============================================================================
# Random profiles at the node limit
# ============================================================================
def item_end(byte):
    """Last body byte in the data item of body byte byte, for a datagram's first message."""
    return (FIRST_BODY_AT + byte) // ITEM_BYTES * ITEM_BYTES + ITEM_BYTES - 1 - FIRST_BODY_AT


@dataclass
class Layout:
    entries: list
    quantizers: list
    spans: dict
    derived: list
    item_fields: list
    fillers: list
    extent: int


def limit_layout(rng, mode, extent_limit):
    """Template with a derived beat on the key and a beat of fields in one item.

    The key ends in the type byte's data item. Modes item and both may add a
    select on the price, and the derived modes keep the derived beat on the
    key alone, all_derived with all four selects that need no price.
    """
    features = iter(range(FEATURES - 1))
    quantizers = [(0, 0)] * FEATURES
    spans = {}
    fillers = []
    entries = [key_entry(rng.choice((1, 2)))]
    position = entries[0].arg + KEY_WIDTH

    # price and size
    has_price = rng.random() < 0.8
    roles = [(ROLE_PRICE, rng.randint(4, 8), PRICE_QUANTIZER)] if has_price else []
    if rng.random() < 0.5:
        roles.append((ROLE_SIZE, rng.randint(3, 4), SIZE_QUANTIZER))
    for role, width, quantizer in roles:
        land = rng.random() < 0.5
        feature = next(features) if land else KEY_FEATURE
        entries.append(field_entry(position, width, feature=feature, land=land, role=role,
                                   signed=role == ROLE_PRICE))
        if land:
            quantizers[feature] = quantizer
            spans[feature] = WIDE_SPAN
            fillers.append(feature)
        position += width

    # derived beat
    if mode == "all_derived":
        selects = list(DERIVED_SELECTS)
    else:
        selects = rng.sample(DERIVED_SELECTS, rng.randint(3 if mode == "derived" else 2, 4))
    if has_price and mode in ("item", "both") and rng.random() < 0.3:
        selects.append(rng.choice((3, 4)))
    derived = []
    for select in selects:
        feature = next(features)
        derived.append(feature)
        quantizers[feature] = DERIVED_QUANTIZERS[select]
        spans[feature] = WIDE_SPAN
        entries.insert(rng.randint(1, len(entries)), derived_entry(select, feature))

    # fields ending in one data item
    if item_end(position) - position < 2 or rng.random() < 0.5:
        position = item_end(position) + 1
    end = item_end(position)
    item_fields = []
    while position <= end and len(item_fields) < 6:
        width = min(rng.choice((1, 1, 2)), end - position + 1)
        feature = next(features)
        signed = rng.random() < 0.5
        entries.append(field_entry(position, width, feature=feature, signed=signed))
        quantizers[feature] = random_quantizer(rng, width, signed)
        spans[feature] = BYTE_SPAN if width == 1 else WIDE_SPAN
        item_fields.append(feature)
        position += width

    # later fields and a constant
    while position < extent_limit:
        width = min(rng.randint(1, 4), extent_limit - position)
        land = rng.random() < 0.8
        feature = next(features) if land else KEY_FEATURE
        signed = rng.random() < 0.5
        entries.append(field_entry(position, width, feature=feature, land=land, signed=signed,
                                   little=rng.random() < 0.5))
        if land:
            quantizers[feature] = random_quantizer(rng, width, signed)
            spans[feature] = BYTE_SPAN if width == 1 else WIDE_SPAN
            fillers.append(feature)
        position += width
    constant = next(features)
    value = rng.randint(-300, 300)
    entries.insert(rng.randint(1, len(entries)), constant_entry(value, constant))
    spans[constant] = 400
    fillers.append(constant)
    return Layout(entries, quantizers, spans, derived, item_fields, fillers, position)


def limit_counts(rng, shape, heavy, fillers):
    """Nodes per feature: each heavy feature close to the limit, the rest spread."""
    total = GROUPS * shape_group_nodes(shape)
    share = min(NODE_LIMIT, total // len(heavy))
    counts = {feature: share - rng.randint(0, 6) for feature in heavy}
    rest = total - sum(counts.values())
    room = {feature: NODE_LIMIT for feature in fillers}
    if rest > sum(room.values()):
        raise ValueError(f"{rest} nodes left for {len(fillers)} fillers")
    while rest:
        feature = rng.choice([feature for feature, left in room.items() if left])
        take = min(rest, room[feature], rng.randint(1, 64))
        counts[feature] = counts.get(feature, 0) + take
        room[feature] -= take
        rest -= take
    return counts


def limit_ensemble(rng, shape, counts, spans, clustered):
    """Trees dealt from the counts, heavy features in runs of whole groups when clustered."""
    depth = shape_depth(shape)
    nodes = (1 << depth) - 1
    per_group = shape_trees_per_group(shape)
    group_nodes = shape_group_nodes(shape)
    pool = [feature for feature, count in counts.items() for _ in range(count)]
    if not clustered:
        rng.shuffle(pool)
    chunks = [pool[start:start + group_nodes] for start in range(0, len(pool), group_nodes)]
    rng.shuffle(chunks)
    trees = []
    for chunk in chunks:
        rng.shuffle(chunk)
        for tree in range(per_group):
            features = [0] + chunk[tree * nodes:(tree + 1) * nodes]
            thresholds = [0] + [rng.randint(-spans[feature], spans[feature])
                                for feature in features[1:]]
            leaves = [rng.randint(*LEAVES) for _ in range(1 << depth)]
            trees.append(Tree(depth, features, thresholds, leaves))
    return Ensemble(shape, trees)


MODES = ("derived", "item", "both", "all_derived")


def limit_profile(shape, seed, index, extent_limit):
    """Random profile whose heavy features land in one beat, and its description."""
    rng = random.Random(seed * 1000 + index)
    mode = MODES[index % len(MODES)]
    layout = limit_layout(rng, mode, extent_limit)
    if mode in ("derived", "all_derived"):
        heavy = list(layout.derived)
    elif mode == "item" and len(layout.item_fields) >= 3:
        heavy = rng.sample(layout.item_fields, min(len(layout.item_fields), rng.randint(3, 4)))
    else:
        heavy = rng.sample(layout.derived, 2) + rng.sample(layout.item_fields,
                                                           min(len(layout.item_fields), 2))
    others = [feature for feature in layout.derived + layout.item_fields if feature not in heavy]
    counts = limit_counts(rng, shape, heavy, layout.fillers + others)
    clustered = rng.random() < 0.5
    ensemble = limit_ensemble(rng, shape, counts, layout.spans, clustered)
    message_type = MessageType(0x60 + index, layout.entries)
    profile = make_profile(ensemble, [message_type], layout.quantizers, buy=ensemble.lower_sum)
    drives = node_counts(ensemble)
    image, _placement = build_image(profile)
    assert load_code(image) == LD_OK, "setup: image refused"
    assert max(drives.values()) <= NODE_LIMIT, f"setup: {max(drives.values())} nodes"
    assert sum(drives.values()) == GROUPS * shape_group_nodes(shape)
    described = dict(mode=mode, clustered=int(clustered), key_at=layout.entries[0].arg,
                     heavy=",".join(f"{feature}:{drives[feature]}" for feature in heavy),
                     derived=len(layout.derived), item_fields=len(layout.item_fields),
                     extent=layout.extent)
    return profile, layout, described


# ============================================================================
# Isolated messages, every shape
# ============================================================================
ISOLATED_PROFILES = 6
ISOLATED_MESSAGES = 12
ISOLATED_LONGEST = 60


async def isolated_limit(dut, shape, seed):
    tb = Testbench(dut, seed=seed, watchdog=WATCHDOG)
    runs = Runs("isolated_node_limit", shape)
    seq = 0x900
    for index in range(ISOLATED_PROFILES):
        profile, layout, described = limit_profile(shape, seed, index, tb.rng.randint(12, 40))
        tb.log.info("profile %d: %s", index, described)
        runs.profiles.append(described)
        await tb.start()
        await engine_light(tb, profile, KEYS)
        for message in range(ISOLATED_MESSAGES):
            length = tb.rng.randint(max(10, layout.extent), ISOLATED_LONGEST)
            body = build_body(tb.rng, profile, 0, length,
                              random_quote(tb.rng, tb.rng.choice(KEYS)), tb.model.feed)
            await send_isolated(tb, tb.datagram(seq, [body]), lane4=message % 3 == 2)
            seq += 1
        await finish_profile(tb, runs, index, ISOLATED_MESSAGES)
    report(tb, runs)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_latency_limit_isolated_depth4(dut):
    await isolated_limit(dut, 0, 581)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_latency_limit_isolated_depth5(dut):
    await isolated_limit(dut, 1, 582)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_latency_limit_isolated_depth6(dut):
    await isolated_limit(dut, 2, 583)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_latency_limit_isolated_depth7(dut):
    await isolated_limit(dut, 3, 584)


# ============================================================================
# Messages of 32 to 60 bytes back to back at line rate, every shape
# ============================================================================
LINE_RATE_PROFILES = 4


async def line_rate_limit(dut, shape, seed):
    tb = Testbench(dut, seed=seed, watchdog=WATCHDOG)
    runs = Runs("line_rate_32_to_60_bytes", shape)
    seq = 0xA00
    for index in range(LINE_RATE_PROFILES):
        profile, _layout, described = limit_profile(shape, seed, index, LINE_RATE_SHORTEST)
        tb.log.info("profile %d: %s", index, described)
        runs.profiles.append(described)
        await tb.start()
        await engine_light(tb, profile, KEYS)

        messages = send_line_rate(tb, profile, seq)
        seq += messages
        await finish_profile(tb, runs, index, messages)
    report(tb, runs)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_latency_limit_line_rate_depth4(dut):
    await line_rate_limit(dut, 0, 591)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_latency_limit_line_rate_depth5(dut):
    await line_rate_limit(dut, 1, 592)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_latency_limit_line_rate_depth6(dut):
    await line_rate_limit(dut, 2, 593)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_latency_limit_line_rate_depth7(dut):
    await line_rate_limit(dut, 3, 594)
