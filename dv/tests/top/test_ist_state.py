# ============================================================================
# test_ist_state.py
# Slot state, derived features, unmapped keys, full buckets
# ============================================================================

import random

import cocotb

from ofgmodel import params as p
from ofgmodel.engine import Engine
from ofgmodel.ensemble import random_ensemble
from ofgmodel.feed import FeedConfig, Quote, build_body, build_payload
from ofgmodel.frames import udp_frame, with_fcs
from ofgmodel.image import build_image
from ofgmodel.instruments import SlotState, ZERO_STATE, same_buckets
from ofgmodel.profile import (ROLE_KEY, ROLE_PRICE, ROLE_SIZE, MessageType, derived_entry,
                              field_entry, quantize)
from ofgmodel.profiles import PRICE_BASE, all_buy_profile, wide_depth6_profile
from ofgtb import Testbench
from tbx_host import counter_delta, engine_light, open_groups, read_counters
from tbx_profiles import key_entry, make_profile, probe_ensemble

EWMA_K = 2
BODY_LENGTH = 24
PRICE_FEATURE = 6
SIZE_FEATURE = 7
AGE_FEATURE = 5


# ----------------------------------------------------------------------------
# Template with price, size and all six derived features
# ----------------------------------------------------------------------------
def state_type():
    entries = [key_entry(1),
               field_entry(5, 8, feature=PRICE_FEATURE, role=ROLE_PRICE, signed=True),
               field_entry(13, 4, feature=SIZE_FEATURE, role=ROLE_SIZE)]
    entries += [derived_entry(select, select) for select in range(6)]
    return MessageType(0x61, entries)


def state_quantizers():
    quantizers = [(0, 0)] * 64
    quantizers[0] = (PRICE_BASE, 4)
    quantizers[1] = (0, 0)
    quantizers[2] = (PRICE_BASE, 15)
    quantizers[3] = (0, 4)
    quantizers[4] = (0, 15)
    quantizers[AGE_FEATURE] = (0, 8)
    quantizers[PRICE_FEATURE] = (PRICE_BASE, 4)
    quantizers[SIZE_FEATURE] = (0, 0)
    return quantizers


def expected_values(plan, quantizers, mapped):
    """Feature values of every planned message except the age, state in message order."""
    states = {}
    values = {}
    for key, price, size in plan:
        state = states.setdefault(key, SlotState()) if key in mapped else ZERO_STATE
        for select in range(5):
            raw = state.derived(select, price, 0)
            values.setdefault(select, []).append(quantize(raw, *quantizers[select]))
        values.setdefault(PRICE_FEATURE, []).append(quantize(price, *quantizers[PRICE_FEATURE]))
        values.setdefault(SIZE_FEATURE, []).append(quantize(size, *quantizers[SIZE_FEATURE]))
        if key in mapped:
            state.update(0, price, size, EWMA_K)
    values[AGE_FEATURE] = list(range(0, 240, 3))
    return values


def plan_quotes(rng, keys, datagrams, per_datagram):
    """Quotes in send order; the last key of each datagram opens the next one."""
    prices = {key: PRICE_BASE + rng.randint(-200_000, 200_000) for key in keys}
    plan = []
    for datagram in range(datagrams):
        row = [rng.choice(keys) for _ in range(per_datagram)]
        if datagram:
            row[0] = plan[-1][0]
        row[3] = row[2]
        for key in row:
            prices[key] += rng.randint(-40_000, 40_000)
            plan.append((key, prices[key], rng.randint(0, 30_000)))
    return plan


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_state_across_datagrams(dut):
    tb = Testbench(dut, seed=431)
    await tb.start()
    rng = random.Random(431)
    keys = [0x0090_0000 + index for index in range(4)]
    disabled = 0x0090_0010
    unmapped = 0x0090_0020
    message_type = state_type()
    quantizers = state_quantizers()
    plan = plan_quotes(rng, keys + [disabled, unmapped], 8, 10)
    values = expected_values(plan, quantizers, set(keys) | {disabled})
    profile = make_profile(probe_ensemble(0, 4311, values), [message_type], quantizers,
                           ewma_k=EWMA_K)
    await engine_light(tb, profile, keys)
    await open_groups(tb, [5])
    await tb.inst_map(disabled, 20, 5, enable=False)

    # back to back, so a slot's last message of one datagram meets its first of the next
    seq = 0x100
    for start in range(0, len(plan), 10):
        bodies = []
        for key, price, size in plan[start:start + 10]:
            quote = Quote(key=key, price=price, size=size)
            bodies.append(build_body(tb.rng, profile, 0, BODY_LENGTH, quote, tb.model.feed))
        tb.send(tb.datagram(seq, bodies))
        seq += len(bodies)
    await tb.drain()
    candidates = sum(message.candidate for message in tb.board.order)
    assert len(tb.board.triggers) == candidates, f"{len(tb.board.triggers)} of {candidates}"

    # re-enabled slot keeps what its messages wrote while disabled
    await tb.inst_map(disabled, 20, 5, enable=True, reset_state=False)
    tail = [(disabled, plan[-1][1] + 1000, 77), (disabled, plan[-1][1] - 5000, 99)]
    bodies = [build_body(tb.rng, profile, 0, BODY_LENGTH, Quote(key, price, size), tb.model.feed)
              for key, price, size in tail]
    tb.send(tb.datagram(seq, bodies))
    await tb.drain()
    reenabled = [entry for entry in tb.board.triggers.values() if entry.trigger.slot == 20]
    assert len(reenabled) == 2, f"{len(reenabled)} triggers from the re-enabled slot"
    await tb.finish()


# ============================================================================
# Unmapped and disabled keys, both buckets full
# ============================================================================
@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_unmapped_and_full_buckets(dut):
    tb = Testbench(dut, seed=432)
    await tb.start()
    profile = all_buy_profile(3, seed=432)
    await tb.load(0, profile)
    await open_groups(tb, range(9))
    await tb.commit(0)
    base = 0x1234_5678
    colliding = [base] + same_buckets(base, 8)
    assert len(set(colliding)) == 9

    # eight keys fill both buckets, the ninth is refused
    for slot, key in enumerate(colliding[:8]):
        status = await tb.inst_map(key, 100 + slot, slot % 64)
        way = tb.model.map.placement(key)[0]
        assert status.detail & 1 == way, f"key {key:#x}: way {status.detail & 1}, model {way}"
    await tb.inst_map(colliding[8], 108, 8)
    await tb.inst_map(colliding[7], 107, 7, enable=False, reset_state=False)
    await tb.inst_unmap(0x0DEA_D000)
    before = await read_counters(tb, [16, 18])

    seq = 0x2000
    for _ in range(3):
        keys = colliding + [0x0DEA_D000]
        tb.rng.shuffle(keys)
        tb.send(tb.datagram(seq, tb.bodies(profile, keys)))
        seq += len(keys)
    await tb.drain()

    # a freed entry takes the ninth key
    await tb.inst_unmap(colliding[2])
    await tb.inst_unmap(colliding[2])
    status = await tb.inst_map(colliding[8], 108, 8)
    assert status.detail & 1 == tb.model.map.placement(colliding[8])[0]
    tb.send(tb.datagram(seq, tb.bodies(profile, colliding)))
    await tb.drain()
    delta = counter_delta(before, await read_counters(tb, [16, 18]))

    refused = sum(message.decision != 0 and not (message.mapped and message.enabled)
                  for message in tb.board.order)
    triggered = sum(message.candidate for message in tb.board.order)
    tb.log.info("triggers %d, suppressed unmapped or disabled %d", delta[16], delta[18])
    assert delta[16] == triggered == len(tb.board.triggers), f"trigger counter {delta[16]}"
    assert delta[18] == refused, f"unmapped or disabled counter {delta[18]}, model {refused}"
    assert tb.model.map.lookup(colliding[2]) is None
    await tb.finish()


# ============================================================================
# One instrument across back-to-back datagrams at line rate
# ============================================================================
LINE_KEYS = [0x31, 0x32, 0x33]


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_same_instrument_across_datagrams_line_rate(dut):
    tb = Testbench(dut, seed=433)
    tb.model.feed = FeedConfig(header_length=20)
    await tb.start()
    profile = wide_depth6_profile(seed=433)
    await engine_light(tb, profile, LINE_KEYS)
    before = await read_counters(tb, [6, 7])

    # the first message of each datagram is on the key of the one before it
    seq = 0x5000
    last = LINE_KEYS[0]
    for _ in range(8):
        keys = [last] + [tb.rng.choice(LINE_KEYS) for _ in range(41)]
        payload = build_payload(seq, tb.bodies(profile, keys), tb.model.feed)
        payload += bytes(1472 - len(payload))
        tb.send(with_fcs(udp_frame(payload, tb.model.rx)))
        seq += len(keys)
        last = keys[-1]
    await tb.drain()
    delta = counter_delta(before, await read_counters(tb, [6, 7]))
    assert delta[6] == 0 and delta[7] == 8, f"admission drops {delta[6]}, admitted {delta[7]}"
    assert len(tb.board.triggers) == 8 * 42, f"{len(tb.board.triggers)} triggers of {8 * 42}"
    await tb.finish()


# ============================================================================
# Back-to-back short messages on two instruments, derived features pinned
# ============================================================================
BURST_KEYS = [0x21, 0x22]
BURST_PRICE = 6


def burst_type():
    """Type byte, a one-byte key and a one-byte price: five bytes a message."""
    entries = [field_entry(1, 1, feature=7, land=False, role=ROLE_KEY),
               field_entry(2, 1, feature=BURST_PRICE, role=ROLE_PRICE)]
    entries += [derived_entry(select, select) for select in range(5)]
    return MessageType(0x63, entries)


def burst_values(profile, payloads, feed, rx):
    """Feature values of every message, from a throw-away engine."""
    engine = Engine(feed=feed, rx=rx)
    image, _placement = build_image(profile)
    assert engine.load(0, image) == p.OFG_ST_OK
    engine.commit(0, tag=1, force=True)
    for slot, key in enumerate(BURST_KEYS):
        engine.inst_map(key, slot + 1, slot)
    values = {}
    for payload in payloads:
        for message in engine.frame(with_fcs(udp_frame(payload, rx)), stamp=0).messages:
            for feature, value in message.values.items():
                values.setdefault(feature, []).append(value)
    return values


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_short_message_burst_forwarding(dut):
    tb = Testbench(dut, seed=434)
    await tb.start()
    message_type = burst_type()
    shell = make_profile(random_ensemble(0, 1, [0, 1, 2, 3, 4, BURST_PRICE]), [message_type],
                         ewma_k=EWMA_K)
    payloads = []
    seq = 0x7000
    for _ in range(4):
        bodies = [bytes([0x63, tb.rng.choice(BURST_KEYS), tb.rng.getrandbits(8)])
                  for _ in range(30)]
        payloads.append(build_payload(seq, bodies, tb.model.feed))
        seq += len(bodies)
    values = burst_values(shell, payloads, tb.model.feed, tb.model.rx)
    profile = make_profile(probe_ensemble(0, 434, values), [message_type], ewma_k=EWMA_K)
    await engine_light(tb, profile, BURST_KEYS)

    for payload in payloads:
        tb.send(with_fcs(udp_frame(payload, tb.model.rx)))
    await tb.drain()
    assert len(tb.board.triggers) == 120, f"{len(tb.board.triggers)} triggers of 120"
    await tb.finish()
