# ============================================================================
# test_eval_scores.py
# Bit-exact scores per shape against model and onnxruntime
# ============================================================================

import cocotb

from ofgmodel.feed import FeedConfig, build_body, build_payload
from ofgmodel.frames import udp_frame, with_fcs
from ofgmodel.onnxexport import onnx_scores
from ofgmodel.profiles import all_buy_profile, standard_profile
from ofgmodel.vectors import random_quote
from ofgtb import Testbench
from tbx_host import engine_light

KEYS = [0x0060_0000 + index for index in range(8)]
DATAGRAMS = 8
PER_DATAGRAM = 10


def threshold_quote(tb, profile, message_type, key):
    """Quote whose field features sit on, or one above, node thresholds."""
    ensemble = profile.ensemble
    quote = random_quote(tb.rng, key)
    for entry in message_type.entries:
        if entry.kind != 1 or not entry.land or entry.role:
            continue
        offset, shift = profile.quantizers[entry.feature]
        thresholds = [tree.thresholds[heap] for tree in tb.rng.sample(ensemble.trees, 6)
                      for heap in range(1, 1 << tree.depth)
                      if tree.features[heap] == entry.feature]
        if not thresholds:
            continue
        target = tb.rng.choice(thresholds) + tb.rng.choice((0, 1))
        raw = offset + (target << shift)
        wide = entry.signed or entry.width == 8
        low = -(1 << (8 * entry.width - 1)) if wide else 0
        high = (1 << (8 * entry.width - int(wide))) - 1
        if low <= raw <= high:
            quote.fill[entry.feature] = raw
    return quote


def bodies_for(tb, profile, count, length=32):
    types = [index for index, entry in enumerate(profile.types) if entry]
    bodies = []
    for index in range(count):
        type_index = tb.rng.choice(types)
        key = tb.rng.choice(KEYS)
        if index % 2:
            quote = threshold_quote(tb, profile, profile.types[type_index], key)
        else:
            quote = random_quote(tb.rng, key)
        bodies.append(build_body(tb.rng, profile, type_index, length, quote, tb.model.feed))
    return bodies


def check_onnx(tb, profile):
    messages = [message for message in tb.board.order if message.candidate]
    vectors = [[message.values.get(feature, 0) for feature in range(64)] for message in messages]
    scores = onnx_scores(profile.ensemble, vectors)
    mismatched = [(message.seq, message.score, score)
                  for message, score in zip(messages, scores) if message.score != score]
    assert not mismatched, f"model and onnxruntime differ: {mismatched[:4]}"
    return len(messages)


async def shape_scores(dut, shape, seed):
    tb = Testbench(dut, seed=seed)
    await tb.start()
    profile = all_buy_profile(shape, seed=seed)
    await engine_light(tb, profile, KEYS)

    seq = 0x0100_0000 * (shape + 1)
    for index in range(DATAGRAMS):
        bodies = bodies_for(tb, profile, PER_DATAGRAM)
        tb.send(tb.datagram(seq, bodies), lane4=index % 2 == 1)
        seq += len(bodies)
    await tb.drain()

    compared = check_onnx(tb, profile)
    scores = {entry.trigger.score for entry in tb.board.triggers.values()}
    tb.log.info("shape %d: %d scores against onnxruntime, %d distinct on the stream",
                shape, compared, len(scores))
    assert len(tb.board.triggers) == DATAGRAMS * PER_DATAGRAM, \
        f"{len(tb.board.triggers)} triggers for {DATAGRAMS * PER_DATAGRAM} messages"
    await tb.finish()


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_scores_depth4(dut):
    await shape_scores(dut, 0, 401)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_scores_depth5(dut):
    await shape_scores(dut, 1, 402)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_scores_depth6(dut):
    await shape_scores(dut, 2, 403)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_scores_depth7(dut):
    await shape_scores(dut, 3, 404)


# ============================================================================
# Buy, sell and none at line rate, mixed layouts and lengths
# ============================================================================
async def line_rate_scores(dut, shape, seed):
    tb = Testbench(dut, seed=seed)
    tb.model.feed = FeedConfig(header_length=20)
    await tb.start()
    profile = standard_profile(shape, seed=seed, types=4)
    await engine_light(tb, profile, KEYS)

    seq = 0x0200_0000 * (shape + 1)
    for _ in range(8):
        bodies = []
        size = 20
        while True:
            length = tb.rng.choice((32, 33, 35, 40, 47, 64))
            if size + length + 2 > 1472:
                break
            bodies += bodies_for(tb, profile, 1, length)
            size += length + 2
        payload = build_payload(seq, bodies, tb.model.feed)
        tb.send(with_fcs(udp_frame(payload + bytes(1472 - len(payload)), tb.model.rx)))
        seq += len(bodies)
    await tb.drain()

    sides = {}
    for entry in tb.board.triggers.values():
        sides[entry.trigger.side] = sides.get(entry.trigger.side, 0) + 1
    decisions = {}
    for message in tb.board.order:
        decisions[message.decision] = decisions.get(message.decision, 0) + 1
    tb.log.info("shape %d: decisions %s, triggers by side %s", shape, decisions, sides)
    assert len(decisions) == 3 and len(sides) == 2, "setup: not every decision occurred"
    check_onnx(tb, profile)
    await tb.finish()


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_scores_line_rate_depth5(dut):
    await line_rate_scores(dut, 1, 405)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_scores_line_rate_depth7(dut):
    await line_rate_scores(dut, 3, 406)
