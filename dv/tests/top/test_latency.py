# ============================================================================
# test_latency.py
# Trigger latency per shape and for the worst legal landing cases
# ============================================================================

import random

import cocotb
from cocotb.triggers import RisingEdge

from ofgmodel.ensemble import Ensemble, Tree, shape_depth, shape_trees
from ofgmodel.feed import Quote, build_body
from ofgmodel.image import build_image
from ofgmodel.profile import ROLE_PRICE, ROLE_SIZE, MessageType, derived_entry, field_entry
from ofgmodel.profiles import PRICE_BASE, all_buy_profile
from ofgmodel.vectors import random_quote
from ofgtb import Testbench
from tbx_host import engine_light, latency_limit, measure
from tbx_profiles import key_entry, make_profile, rows_queued, tiled_fields

KEYS = [0x00E0_0000 + index for index in range(8)]


async def send_alone(tb, frame):
    """One frame at a time from an idle source, so it starts in lane 0."""
    while not tb.xgmii.empty() or tb.xgmii.active:
        await RisingEdge(tb.dut.clk)
    for _ in range(30):
        await RisingEdge(tb.dut.clk)
    tb.send(frame, lane4=False)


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


def bottom_level_ensemble(shape, seed, late_features, early_features, late_range, early_range):
    """Upper levels on early features, the level above the leaves mostly on late ones.

    Each late feature gets eight nodes of that level per group, one row, and
    the rest of the level goes to early features. Rows of eight sort first in
    the image builder's placement, so the late rows spread over the lane banks.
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
    queued = rows_queued(placement, set(LAST_FIELDS))
    tb.log.info("rows of the last-word features in one lane bank: %d", queued)
    assert queued <= 3, f"setup: {queued} rows in one lane bank, more than two queued ahead"
    await engine_light(tb, profile, KEYS)

    # one message per datagram, lane 0: body bytes 28 to 35 share one receive word
    for index in range(24):
        body = build_body(tb.rng, profile, 0, length, Quote(tb.rng.choice(KEYS)), tb.model.feed)
        await send_alone(tb, tb.datagram(0x200 + index, [body]))
    await tb.drain()
    for latency, message in tb.board.latencies:
        timing = tb.board.frames[message.stamp & ((1 << 39) - 1)][1]
        assert timing.lane == 0, "setup: frame started in lane 4"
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
    queued = rows_queued(placement, set(DERIVED))
    tb.log.info("rows of the derived features in one lane bank: %d", queued)
    assert queued <= 3, f"setup: {queued} rows in one lane bank, more than two queued ahead"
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
