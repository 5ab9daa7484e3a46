# ============================================================================
# test_msg_fields.py
# Field widths, byte orders, signs and quantizer limits
# ============================================================================

import random

import cocotb

from ofgmodel.feed import FeedConfig, Quote, build_body
from ofgmodel.profile import MessageType, message_features
from ofgtb import Testbench
from tbx_host import map_keys
from tbx_profiles import key_entry, make_profile, probe_ensemble, tiled_fields

KEYS = [0x0050_0000 + index for index in range(4)]
INT64_MIN = -(1 << 63)
INT64_MAX = (1 << 63) - 1
BODY_LENGTH = 77
MESSAGES_PER_TYPE = 24
PER_DATAGRAM = 12


# ----------------------------------------------------------------------------
# Two types with the same 16 fields, signed and unsigned
# ----------------------------------------------------------------------------
def feature_of(width, little):
    return 2 * (width - 1) + int(little)


def field_types():
    types = []
    for code, signed in ((0x51, True), (0x52, False)):
        specs = [dict(width=width, feature=feature_of(width, little), signed=signed, little=little)
                 for width in range(1, 9) for little in (False, True)]
        fields, end = tiled_fields(5, specs)
        assert end == BODY_LENGTH
        types.append(MessageType(code, [key_entry(1)] + fields))
    return types


def field_range(width, signed):
    if signed:
        return -(1 << (8 * width - 1)), (1 << (8 * width - 1)) - 1
    return 0, (1 << (8 * width)) - 1


def raw_value(rng, width, signed, offset, shift):
    low, high = field_range(width, signed)
    pick = rng.random()
    if pick < 0.25:
        value = rng.choice([low, high, 0, 1, low + 1, high - 1, -1 if signed else high >> 1,
                            1 << (8 * width - 1) if not signed else -(1 << (8 * width - 2))])
    elif pick < 0.45:
        value = rng.randint(low, high)
    else:
        value = offset + (rng.randint(-30000, 30000) << shift)
    return max(low, min(high, value))


def plan_messages(rng, types, quantizers, keys):
    """Bodies of both types and the feature values the model expects of them."""
    from ofgmodel.feed import FeedConfig

    profile = make_profile(None, types, quantizers)
    plans = []
    for type_index, message_type in enumerate(types):
        for _ in range(MESSAGES_PER_TYPE):
            fill = {}
            for entry in message_type.entries[1:]:
                offset, shift = quantizers[entry.feature]
                fill[entry.feature] = raw_value(rng, entry.width, entry.signed, offset, shift)
            quote = Quote(key=rng.choice(keys), fill=fill)
            body = build_body(rng, profile, type_index, BODY_LENGTH, quote, FeedConfig())
            features = message_features(profile, message_type.entries, body, len(body), None, 0)
            plans.append((body, features.values))
    rng.shuffle(plans)
    return plans


def probed_profile(shape, seed, types, quantizers, plans):
    values = {}
    for _body, features in plans:
        for feature, value in features.items():
            values.setdefault(feature, []).append(value)
    ensemble = probe_ensemble(shape, seed, values)
    return make_profile(ensemble, types, quantizers)


async def run_phase(tb, bank, profile, plans, seq):
    await tb.load(bank, profile)
    await tb.commit(bank)
    for start in range(0, len(plans), PER_DATAGRAM):
        bodies = [body for body, _values in plans[start:start + PER_DATAGRAM]]
        tb.send(tb.datagram(seq, bodies))
        seq += len(bodies)
    await tb.drain()
    await tb.check_deferred()
    return seq


def value_spread(plans):
    saturated_high = sum(value == 32767 for _b, values in plans for value in values.values())
    saturated_low = sum(value == -32768 for _b, values in plans for value in values.values())
    return saturated_high, saturated_low


# ============================================================================
# Widths 1 to 8 in both byte orders and signs
# ============================================================================
@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_field_widths_orders_signs(dut):
    tb = Testbench(dut, seed=341, watchdog=150_000)
    await tb.start()
    rng = random.Random(341)
    types = field_types()
    await map_keys(tb, KEYS)
    seq = 0x100

    # low bytes: shift 0 and an offset inside the field range
    quantizers = [(0, 0)] * 64
    for width in range(1, 9):
        for little in (False, True):
            low, high = field_range(width, True)
            quantizers[feature_of(width, little)] = (rng.randint(low // 2, high // 2), 0)
    plans = plan_messages(rng, types, quantizers, KEYS)
    seq = await run_phase(tb, 0, probed_profile(0, 3411, types, quantizers, plans), plans, seq)

    # high bytes and the sign: a shift that keeps the top 14 bits
    quantizers = [(0, 0)] * 64
    for width in range(1, 9):
        for little in (False, True):
            quantizers[feature_of(width, little)] = (0, max(0, 8 * width - 14))
    plans = plan_messages(rng, types, quantizers, KEYS)
    seq = await run_phase(tb, 1, probed_profile(0, 3412, types, quantizers, plans), plans, seq)
    assert len(tb.board.triggers) == 4 * MESSAGES_PER_TYPE, f"{len(tb.board.triggers)} triggers"
    await tb.finish()


# ============================================================================
# Saturation at both ends and the exact 65-bit subtraction
# ============================================================================
EXTREME_QUANTIZERS = [
    (INT64_MAX, 0), (INT64_MIN, 0), (INT64_MIN, 63), (INT64_MAX, 63), (INT64_MAX, 62),
    (INT64_MIN, 48), (-40000, 0), (40000, 0), (1 << 62, 1), (-(1 << 62), 47), (0, 63),
    (32767, 0), (-32768, 0), (-1, 15), (1, 16), (INT64_MIN + 1, 62),
]


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_quantizer_saturation(dut):
    tb = Testbench(dut, seed=342, watchdog=150_000)
    await tb.start()
    rng = random.Random(342)
    types = field_types()
    await map_keys(tb, KEYS)
    seq = 0x200

    for phase, bank in ((0, 0), (1, 1)):
        quantizers = [(0, 0)] * 64
        chosen = EXTREME_QUANTIZERS[:]
        rng.shuffle(chosen)
        for feature in range(16):
            quantizers[feature] = chosen[feature]
        plans = plan_messages(rng, types, quantizers, KEYS)
        high, low = value_spread(plans)
        tb.log.info("phase %d: %d features at 32767, %d at -32768", phase, high, low)
        assert high > 20 and low > 20, "plan does not reach both saturation limits"
        profile = probed_profile(0, 3420 + phase, types, quantizers, plans)
        seq = await run_phase(tb, bank, profile, plans, seq)
    assert len(tb.board.triggers) == 4 * MESSAGES_PER_TYPE, f"{len(tb.board.triggers)} triggers"
    await tb.finish()


# ============================================================================
# Eight-byte fields ending in the next receive word, at every alignment
# ============================================================================
WIDE_LENGTH = 37


def wide_field_types():
    types = []
    for code, signed in ((0x53, True), (0x54, False)):
        specs = [dict(width=8, feature=index, signed=signed, little=index % 2 == 1)
                 for index in range(4)]
        fields, end = tiled_fields(5, specs)
        assert end == WIDE_LENGTH
        types.append(MessageType(code, [key_entry(1)] + fields))
    return types


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_eight_byte_fields_across_words(dut):
    tb = Testbench(dut, seed=343, watchdog=150_000)
    await tb.start()
    rng = random.Random(343)
    types = wide_field_types()
    await map_keys(tb, KEYS)

    # 39 bytes a message, so eight messages in a row start at every byte of a word
    quantizers = [(0, 0)] * 64
    for feature in range(4):
        quantizers[feature] = (rng.randint(-(1 << 40), 1 << 40), 46 + feature)
    profile = make_profile(None, types, quantizers)
    plans = []
    for type_index, message_type in enumerate(types):
        for _ in range(2 * MESSAGES_PER_TYPE):
            fill = {entry.feature: raw_value(rng, 8, entry.signed, *quantizers[entry.feature])
                    for entry in message_type.entries[1:]}
            body = build_body(rng, profile, type_index, WIDE_LENGTH,
                              Quote(key=rng.choice(KEYS), fill=fill), FeedConfig())
            features = message_features(profile, message_type.entries, body, len(body), None, 0)
            plans.append((body, features.values))
    rng.shuffle(plans)
    probed = probed_profile(0, 3430, types, quantizers, plans)
    await run_phase(tb, 0, probed, plans, 0x300)
    assert len(tb.board.triggers) == len(plans), f"{len(tb.board.triggers)} triggers"
    await tb.finish()
