# ============================================================================
# test_latency.py
# Trigger latency per shape and worst legal landings
# ============================================================================

import random

import cocotb

from ofgmodel.ensemble import (INT16_MAX, Ensemble, Tree, dealt_ensemble, even_deal,
                               shape_depth, shape_group_nodes, shape_trees,
                               shape_trees_per_group)
from ofgmodel.feed import Quote, build_body
from ofgmodel.image import build_image
from ofgmodel.profile import ROLE_PRICE, ROLE_SIZE, MessageType, derived_entry, field_entry
from ofgmodel.profiles import BYTE_QUANTIZER, PRICE_BASE, all_buy_profile
from ofgmodel.vectors import random_quote
from ofgtb import Testbench
from tbx_frames import send_alone
from tbx_host import counter_delta, engine_light, latency_limit, measure, read_counters
from tbx_profiles import gap_counts, key_entry, make_profile, stacked_placement, tiled_fields

KEYS = [0x00E0_0000 + index for index in range(8)]
STAMP_MASK = (1 << 39) - 1


def report(tb, case, shape):
    limit = latency_limit(shape)
    latencies = [latency for latency, _message in tb.board.latencies]
    assert latencies, f"{case}: no trigger latency measured"
    worst = max(latencies)
    measure(tb, "latency", shape=shape, case=case, worst=worst, best=min(latencies),
            mean=f"{sum(latencies) / len(latencies):.2f}", limit=limit, count=len(latencies))
    slow = sorted(((latency, message.seq) for latency, message in tb.board.latencies
                   if latency > limit), reverse=True)
    assert not slow, f"{case}: {len(slow)} triggers over {limit} cycles, worst (cycles, seq) " \
                     f"{slow[0]}"


def assert_lane0(tb):
    for _latency, message in tb.board.latencies:
        timing = tb.board.frames[message.stamp & STAMP_MASK][1]
        assert timing.lane == 0, "setup: frame started in lane 4"


def bottom_level_ensemble(shape, seed, late_features, early_features, late_range, early_range):
    """Upper levels on early features, the level above the leaves mostly on late ones.

    Each late feature gets eight nodes of that level per group, and the rest
    of the level goes to early features.
    """
    rng = random.Random(seed)
    depth = shape_depth(shape)
    per_group = shape_trees(shape) // 16
    bottom = per_group << (depth - 1)
    trees = []
    for _group in range(16):
        deal = [feature for feature in late_features for _ in range(8)][:bottom]
        deal += [rng.choice(early_features) for _ in range(bottom - len(deal))]
        rng.shuffle(deal)
        for _tree in range(per_group):
            features = [0]
            thresholds = [0]
            for heap in range(1, 1 << depth):
                if heap >= 1 << (depth - 1):
                    feature = deal.pop()
                    features.append(feature)
                    late = feature in late_features
                    thresholds.append(rng.randint(*(late_range if late else early_range)))
                else:
                    features.append(rng.choice(early_features))
                    thresholds.append(rng.randint(*early_range))
            leaves = [rng.randint(-2000, 2000) for _ in range(1 << depth)]
            trees.append(Tree(depth, features, thresholds, leaves))
    return Ensemble(shape, trees)


# ============================================================================
# Every shape, random ensembles
# ============================================================================
async def shape_latency(dut, shape, seed):
    tb = Testbench(dut, seed=seed)
    await tb.start()
    profile = all_buy_profile(shape, seed=seed)
    await engine_light(tb, profile, KEYS)

    seq = 0x100
    for index in range(16):
        count = (1, 2, 5, 12)[index % 4]
        keys = [tb.rng.choice(KEYS) for _ in range(count)]
        tb.send(tb.datagram(seq, tb.bodies(profile, keys)), lane4=index % 3 == 0)
        seq += count
        if index % 4 == 3:
            await tb.traffic_idle(40)
    await tb.drain()
    report(tb, "random", shape)
    await tb.finish()


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_latency_depth4(dut):
    await shape_latency(dut, 0, 501)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_latency_depth5(dut):
    await shape_latency(dut, 1, 502)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_latency_depth6(dut):
    await shape_latency(dut, 2, 503)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_latency_depth7(dut):
    await shape_latency(dut, 3, 504)


# ============================================================================
# Eight one-byte fields completing in the message's last receive word
# ============================================================================
LAST_WORD = 28
LAST_FIELDS = list(range(8))
EARLY_FIELDS = [8, 9, 10, 11]


def last_word_type():
    early, _end = tiled_fields(5, [dict(width=2, feature=feature, signed=True)
                                   for feature in EARLY_FIELDS])
    late, end = tiled_fields(LAST_WORD, [dict(width=1, feature=feature)
                                         for feature in LAST_FIELDS])
    return MessageType(0x71, [key_entry(1)] + early + late), end


async def last_word_latency(dut, shape, seed):
    tb = Testbench(dut, seed=seed)
    await tb.start()
    message_type, length = last_word_type()
    ensemble = bottom_level_ensemble(shape, seed, LAST_FIELDS, EARLY_FIELDS, (0, 255),
                                     (-20000, 20000))
    profile = make_profile(ensemble, [message_type])
    _image, placement = build_image(profile)
    stacked = placement.lane_load(LAST_FIELDS)
    tb.log.info("records of the last-word features on one lane: %d", stacked)
    assert stacked <= 2, f"setup: {stacked} last-word records on one lane"
    await engine_light(tb, profile, KEYS)

    # one message per datagram, lane 0: body bytes 28 to 35 share one receive word
    for index in range(24):
        body = build_body(tb.rng, profile, 0, length, Quote(tb.rng.choice(KEYS)), tb.model.feed)
        await send_alone(tb, tb.datagram(0x200 + index, [body]))
    await tb.drain()
    assert_lane0(tb)
    for _latency, message in tb.board.latencies:
        assert message.needed_byte >= LAST_WORD, f"needed byte {message.needed_byte}"
    report(tb, "eight_fields_last_word", shape)
    await tb.finish()


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_latency_last_word_depth4(dut):
    await last_word_latency(dut, 0, 511)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_latency_last_word_depth6(dut):
    await last_word_latency(dut, 2, 512)


# ============================================================================
# Six derived features behind a key field that ends the message
# ============================================================================
DERIVED = list(range(6))
PRICE_FEATURE = 6
SIZE_FEATURE = 7
FILL_FEATURES = [8, 9, 10]


def key_last_type():
    price = field_entry(1, 8, feature=PRICE_FEATURE, role=ROLE_PRICE, signed=True)
    size = field_entry(9, 4, feature=SIZE_FEATURE, role=ROLE_SIZE)
    fill, end = tiled_fields(13, [dict(width=2, feature=feature) for feature in FILL_FEATURES])
    key = key_entry(end)
    entries = [price, size] + fill + [key] + [derived_entry(select, select) for select in DERIVED]
    return MessageType(0x72, entries), end + 4


def derived_quantizers():
    quantizers = [(0, 0)] * 64
    quantizers[0] = (PRICE_BASE, 6)
    quantizers[1] = (1 << 19, 4)
    quantizers[2] = (PRICE_BASE, 6)
    quantizers[3] = (0, 4)
    quantizers[4] = (0, 4)
    quantizers[5] = (0, 6)
    quantizers[PRICE_FEATURE] = (PRICE_BASE, 6)
    quantizers[SIZE_FEATURE] = (1 << 19, 4)
    return quantizers


async def derived_latency(dut, shape, seed):
    tb = Testbench(dut, seed=seed)
    await tb.start()
    message_type, length = key_last_type()
    ensemble = bottom_level_ensemble(shape, seed, DERIVED,
                                     [PRICE_FEATURE, SIZE_FEATURE] + FILL_FEATURES,
                                     (-3000, 3000), (-20000, 20000))
    profile = make_profile(ensemble, [message_type], derived_quantizers())
    _image, placement = build_image(profile)
    stacked = placement.lane_load(DERIVED)
    tb.log.info("records of the derived features on one lane: %d", stacked)
    assert stacked <= 2, f"setup: {stacked} derived records on one lane"
    await engine_light(tb, profile, KEYS)

    for index in range(24):
        quote = random_quote(tb.rng, tb.rng.choice(KEYS))
        body = build_body(tb.rng, profile, 0, length, quote, tb.model.feed)
        await send_alone(tb, tb.datagram(0x300 + index, [body]))
    await tb.drain()
    for _latency, message in tb.board.latencies:
        assert message.needed_byte == length - 1, f"needed byte {message.needed_byte}"
    report(tb, "six_derived_behind_key", shape)
    await tb.finish()


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_latency_derived_depth4(dut):
    await derived_latency(dut, 0, 521)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_latency_derived_depth6(dut):
    await derived_latency(dut, 2, 522)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_latency_derived_depth7(dut):
    await derived_latency(dut, 3, 523)


# ============================================================================
# Four records of one lane, all needed, landing in one beat
# ============================================================================
STACKED = [20, 21, 22, 23]
STACKED_LANE = 7
STACKED_AT = 28
STACKED_LENGTH = 32


def spine_nodes(shape, count):
    """(tree in group, heap) of count nodes on the leftmost paths, bottom first."""
    depth = shape_depth(shape)
    per_group = shape_trees_per_group(shape)
    levels = -(-count // per_group)
    nodes = []
    for tree in range(per_group):
        for level in range(levels):
            nodes.append((tree, 1 << (depth - 1 - level)))
    return nodes[:count]


def stacked_ensemble(shape, seed, fillers):
    """Every path runs down the leftmost spine, and the stacked features sit on it.

    Every node is always left (threshold 32767) except the stacked nodes of
    the bottom level, so the paths are fixed, each group needs all four stacked
    records, and the leaves under the bottom nodes vary the score.
    """
    rng = random.Random(seed)
    depth = shape_depth(shape)
    nodes = (1 << depth) - 1
    counts = gap_counts(shape, len(STACKED), STACKED_LANE)
    assert len(counts) == len(fillers), (counts, fillers)
    spine = spine_nodes(shape, len(STACKED))
    per_group = shape_trees_per_group(shape)
    trees = []
    for _group in range(16):
        pool = [feature for feature, count in zip(fillers, counts) for _ in range(count)]
        rng.shuffle(pool)
        for tree in range(per_group):
            features = [0]
            thresholds = [0]
            for heap in range(1, nodes + 1):
                if (tree, heap) in spine:
                    features.append(STACKED[spine.index((tree, heap))])
                    bottom = heap >= 1 << (depth - 1)
                    thresholds.append(rng.randint(-60, 60) if bottom else INT16_MAX)
                else:
                    features.append(pool.pop())
                    thresholds.append(INT16_MAX)
            leaves = [rng.randint(-2000, 2000) for _ in range(1 << depth)]
            trees.append(Tree(depth, features, thresholds, leaves))
    return Ensemble(shape, trees)


def stacked_type(fillers):
    early, _end = tiled_fields(5, [dict(width=2, feature=feature, signed=True)
                                   for feature in fillers])
    late, end = tiled_fields(STACKED_AT, [dict(width=1, feature=feature) for feature in STACKED])
    assert end == STACKED_LENGTH
    return MessageType(0x73, [key_entry(1)] + early + late)


async def lane_conflict_latency(dut, shape, seed):
    tb = Testbench(dut, seed=seed)
    await tb.start()
    fillers = list(range(len(gap_counts(shape, len(STACKED), STACKED_LANE))))
    ensemble = stacked_ensemble(shape, seed, fillers)
    quantizers = [(0, 0)] * 64
    for feature in STACKED:
        quantizers[feature] = BYTE_QUANTIZER
    profile = make_profile(ensemble, [stacked_type(fillers)], quantizers)
    placement = stacked_placement(ensemble, STACKED, fillers, lane=STACKED_LANE)
    image, _placement = build_image(profile, placement=placement)
    stacked = placement.lane_load(STACKED)
    tb.log.info("records of the stacked features on one lane: %d", stacked)
    assert stacked == 4, f"setup: {stacked} stacked records on one lane"
    await engine_light(tb, profile, KEYS, image=image)

    for index in range(24):
        body = build_body(tb.rng, profile, 0, STACKED_LENGTH, Quote(tb.rng.choice(KEYS)),
                          tb.model.feed)
        await send_alone(tb, tb.datagram(0x400 + index, [body]))
    await tb.drain()
    assert_lane0(tb)
    for _latency, message in tb.board.latencies:
        assert message.needed_byte == STACKED_AT + 3, f"needed byte {message.needed_byte}"
    report(tb, "four_records_one_lane", shape)
    await tb.finish()


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_latency_lane_conflict_depth6(dut):
    await lane_conflict_latency(dut, 2, 531)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_latency_lane_conflict_depth4(dut):
    await lane_conflict_latency(dut, 0, 532)


# ============================================================================
# Depth 4: every tree of a group exits in one cycle
# ============================================================================
ROOT_FEATURE = 12


def root_late_ensemble(seed):
    """128 trees whose roots all test the last-word feature."""
    rng = random.Random(seed)
    trees = []
    for _ in range(128):
        features = [0, ROOT_FEATURE] + [rng.choice(EARLY_FIELDS) for _ in range(14)]
        thresholds = [0, rng.randint(-60, 60)] + [rng.randint(-20000, 20000) for _ in range(14)]
        leaves = [rng.randint(-2000, 2000) for _ in range(16)]
        trees.append(Tree(4, features, thresholds, leaves))
    return Ensemble(0, trees)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_latency_leaf_conflict_depth4(dut):
    tb = Testbench(dut, seed=541)
    await tb.start()
    early, _end = tiled_fields(5, [dict(width=2, feature=feature, signed=True)
                                   for feature in EARLY_FIELDS])
    late, length = tiled_fields(LAST_WORD, [dict(width=1, feature=ROOT_FEATURE)])
    message_type = MessageType(0x74, [key_entry(1)] + early + late)
    quantizers = [(0, 0)] * 64
    quantizers[ROOT_FEATURE] = BYTE_QUANTIZER
    profile = make_profile(root_late_ensemble(541), [message_type], quantizers)
    await engine_light(tb, profile, KEYS)

    for index in range(24):
        body = build_body(tb.rng, profile, 0, length + 3, Quote(tb.rng.choice(KEYS)),
                          tb.model.feed)
        await send_alone(tb, tb.datagram(0x500 + index, [body]))
    await tb.drain()
    assert_lane0(tb)
    for _latency, message in tb.board.latencies:
        assert message.needed_byte == LAST_WORD, f"needed byte {message.needed_byte}"
    report(tb, "eight_exits_per_group", 0)
    await tb.finish()


# ============================================================================
# Four features of about 512 nodes each in back-to-back words of two messages
# ============================================================================
HEAVY = [0, 1, 2, 3]
HEAVY_TAIL = 28
HEAVY_LENGTH = 32


def heavy_types():
    tail, _end = tiled_fields(HEAVY_TAIL, [dict(width=1, feature=feature) for feature in HEAVY])
    head, _end = tiled_fields(5, [dict(width=1, feature=feature) for feature in HEAVY])
    return [MessageType(0x75, [key_entry(1)] + tail), MessageType(0x76, [key_entry(1)] + head)]


def heavy_ensemble(shape, seed):
    nodes = shape_group_nodes(shape)

    def counts(_group, _rng):
        base, extra = divmod(nodes, len(HEAVY))
        return {feature: base + (index < extra) for index, feature in enumerate(HEAVY)}
    return dealt_ensemble(shape, seed, even_deal(HEAVY, counts), thresholds=(-100, 100),
                          leaf_range=(-2000, 2000))


async def heavy_latency(dut, shape, seed):
    tb = Testbench(dut, seed=seed)
    await tb.start()
    quantizers = [(0, 0)] * 64
    for feature in HEAVY:
        quantizers[feature] = BYTE_QUANTIZER
    ensemble = heavy_ensemble(shape, seed)
    drives = {feature: sum(tree.features[1:].count(feature) for tree in ensemble.trees)
              for feature in HEAVY}
    tb.log.info("nodes per feature: %s", drives)
    assert max(drives.values()) <= 512
    profile = make_profile(ensemble, heavy_types(), quantizers)
    _image, placement = build_image(profile)
    assert placement.lane_load(HEAVY) == 4
    await engine_light(tb, profile, KEYS)

    # pairs: the tail of one message and the head of the next in adjacent words
    seq = 0x600
    for index in range(6):
        bodies = []
        for _pair in range(10):
            for type_index in (0, 1):
                bodies.append(build_body(tb.rng, profile, type_index, HEAVY_LENGTH,
                                         Quote(tb.rng.choice(KEYS)), tb.model.feed))
        await send_alone(tb, tb.datagram(seq, bodies))
        seq += len(bodies)
    await tb.drain()
    assert len(tb.board.triggers) == 6 * 20, f"{len(tb.board.triggers)} triggers of 120"
    report(tb, "four_512_node_features_back_to_back", shape)
    await tb.finish()


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_latency_back_to_back_depth7(dut):
    await heavy_latency(dut, 3, 551)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_latency_back_to_back_depth4(dut):
    await heavy_latency(dut, 0, 552)


# ============================================================================
# Decision long before a late key, mapped and unmapped
# ============================================================================
LATE_KEY_AT = 120
LATE_KEY_LENGTH = 128
UNMAPPED = [0x0BAD_0000 + index for index in range(4)]


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_latency_late_key(dut):
    tb = Testbench(dut, seed=561)
    await tb.start()
    fields, _end = tiled_fields(5, [dict(width=2, feature=feature, signed=True)
                                    for feature in range(6)])
    message_type = MessageType(0x77, fields + [key_entry(LATE_KEY_AT)])
    rng = random.Random(561)
    ensemble = dealt_ensemble(2, 561, lambda _g, r: [r.choice(range(6)) for _ in range(126)],
                              thresholds=(-20000, 20000), leaf_range=(-2000, 2000))
    profile = make_profile(ensemble, [message_type])
    await engine_light(tb, profile, KEYS)
    before = await read_counters(tb, [16, 18])

    seq = 0x700
    for index in range(8):
        keys = [rng.choice(KEYS + UNMAPPED) for _ in range(5)]
        bodies = [build_body(tb.rng, profile, 0, LATE_KEY_LENGTH, Quote(key), tb.model.feed)
                  for key in keys]
        tb.send(tb.datagram(seq, bodies), lane4=index % 2 == 1)
        seq += len(bodies)
    await tb.drain()
    delta = counter_delta(before, await read_counters(tb, [16, 18]))

    refused = sum(message.decision != 0 and not message.mapped for message in tb.board.order)
    early = [message for message in tb.board.order if message.full_byte is not None]
    assert refused and all(message.full_byte < 20 for message in early)
    assert all(message.needed_byte == LATE_KEY_AT + 3 for message in tb.board.order)
    tb.log.info("triggers %d, refused unmapped %d", delta[16], delta[18])
    assert delta[18] == refused, f"unmapped or disabled counter {delta[18]}, model {refused}"
    assert delta[16] == len(tb.board.triggers)
    report(tb, "decided_before_late_key", 2)
    await tb.finish()
