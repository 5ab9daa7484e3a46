# ============================================================================
# test_regulators.py
# Regulator sweep and sigma changes on the stream
# ============================================================================

import cocotb
from cocotb.triggers import ClockCycles

from ofgmodel import params as p
from ofgmodel.profiles import all_buy_profile
from ofgmodel.regulator import SWEEP, TokenBucket
from ofgmodel.trigger import Offer, TriggerUnit
from ofgtb import Testbench
from tbx_host import counter_delta, read_counters

MESSAGES_PER_DATAGRAM = 42
KEY_BASE = 0x0005_0000


def throttle(seed):
    """tready pattern: low about a third of the cycles, in short runs."""
    import random
    rng = random.Random(seed)
    while True:
        yield rng.random() < 0.35


async def sweep(dut, throttled):
    tb = Testbench(dut, seed=31 + throttled, strict=False)
    await tb.start()
    profile = all_buy_profile(3, seed=31)
    await tb.load(0, profile)
    await tb.reg_set(64, 255, 255, 255)
    for index, (sigma, num, den) in enumerate(SWEEP):
        await tb.reg_set(index + 1, sigma, num, den)
        await tb.inst_map(KEY_BASE + index, index + 1, index + 1)
    await tb.commit(0)
    if throttled:
        tb.sink.set_pause_generator(throttle(7))

    seq = 0x100
    for index, (sigma, num, den) in enumerate(SWEEP):
        await ClockCycles(dut.clk, sigma * den // num + 8)
        for _ in range(2):
            keys = [KEY_BASE + index] * MESSAGES_PER_DATAGRAM
            tb.send(tb.datagram(seq, tb.bodies(profile, keys)))
            seq += MESSAGES_PER_DATAGRAM
        await tb.traffic_idle(50)
    await tb.drain()

    for index, (sigma, num, den) in enumerate(SWEEP):
        sent = tb.board.check_regulator("group", index + 1, sigma, num, den)
        tb.log.info("group %d sigma %d rho %d/%d: %d triggers", index + 1, sigma, num, den, sent)
        floor = sigma if not throttled else 1
        assert sent >= floor, f"group {index + 1} sent {sent} triggers, sigma {sigma}"
    await tb.finish()


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_regulator_sweep(dut):
    await sweep(dut, throttled=False)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_regulator_sweep_throttled(dut):
    await sweep(dut, throttled=True)


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_sigma_lowered_below_tokens(dut):
    tb = Testbench(dut, seed=33, strict=False)
    await tb.start()
    profile = all_buy_profile(3, seed=33)
    await tb.load(0, profile)
    await tb.reg_set(64, 255, 255, 255)
    await tb.reg_set(5, 16, 1, 1)
    await tb.inst_map(KEY_BASE, 9, 5)
    await tb.commit(0)
    await ClockCycles(dut.clk, 100)

    # bucket full at 16, then sigma 2 with a slow refill
    await tb.reg_set(5, 2, 1, 40)
    changed = tb.cycle
    keys = [KEY_BASE] * MESSAGES_PER_DATAGRAM
    tb.send(tb.datagram(0x2000, tb.bodies(profile, keys)))
    await tb.drain()
    after = sorted(cycle for cycle in tb.board.handshakes.get(("group", 5), []) if cycle > changed)
    span = (after[-1] - changed + 1) if after else 0
    assert 2 <= len(after) <= 2 + span // 40, f"{len(after)} triggers in {span} cycles after sigma 2"
    await tb.finish()


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_sigma_closed_while_presented(dut):
    tb = Testbench(dut, seed=34, strict=False)
    await tb.start()
    profile = all_buy_profile(3, seed=34)
    await tb.load(0, profile)
    await tb.reg_set(64, 255, 255, 255)
    await tb.reg_set(6, 8, 1, 1)
    await tb.inst_map(KEY_BASE + 1, 10, 6)
    await tb.commit(0)
    await ClockCycles(dut.clk, 50)

    # one trigger presented with tready low, then the group is closed
    tb.sink.pause = True
    tb.send(tb.datagram(0x3000, tb.bodies(profile, [KEY_BASE + 1])))
    await tb.wait_until(lambda: int(dut.m_axis_tvalid.value) == 1, 3000, "trigger tvalid")
    await tb.reg_set(6, 0, 1, 1)
    closed = tb.cycle
    tb.sink.pause = False
    await ClockCycles(dut.clk, 100)

    keys = [KEY_BASE + 1] * 20
    tb.send(tb.datagram(0x3001, tb.bodies(profile, keys)))
    await tb.drain()
    late = [entry.trigger for entry in tb.board.triggers.values()
            if entry.trigger.valid_cycle > closed + 2]
    assert not late, f"closed group sent {len(late)} triggers, first {late[0]}"
    await tb.finish()


# ============================================================================
# Global and group buckets taken apart
# ============================================================================
GLOBAL = 64
TOKEN_KEYS = (KEY_BASE + 0x40, KEY_BASE + 0x41)
TOKEN_SLOTS = (21, 22)
TOKEN_COUNTERS = (16, 18, 19, 20, 21, 22)


async def filled(tb, buckets, sigmas):
    """Fill each bucket to sigma at rho 1/1, then stop its refill with rho 0."""
    for index, sigma in sigmas.items():
        await tb.reg_set(index, sigma, 1, 1)
        buckets[index].set(sigma, 1, 1)
    await ClockCycles(tb.dut.clk, max(sigmas.values()) + 16)
    for index, sigma in sigmas.items():
        for _ in range(sigma):
            buckets[index].tick()
        await tb.reg_set(index, sigma, 0, 1)
        buckets[index].set(sigma, 0, 1)


def admitted(buckets, groups):
    """Triggers and suppressions per reason for buys offered in this order."""
    outcome = {16: 0, 19: 0, 20: 0}
    for group in groups:
        if buckets[group].tokens == 0:
            outcome[19] += 1
        elif buckets[GLOBAL].tokens == 0:
            outcome[20] += 1
        else:
            buckets[group].take()
            buckets[GLOBAL].take()
            outcome[16] += 1
    return outcome


async def token_phase(tb, profile, buckets, seq, groups):
    before = await read_counters(tb, TOKEN_COUNTERS)
    expected = admitted(buckets, groups)
    for group in groups:
        tb.send(tb.datagram(seq, tb.bodies(profile, [TOKEN_KEYS[group]])))
        seq += 1
        await tb.traffic_idle(60)
    await tb.drain(200)
    delta = counter_delta(before, await read_counters(tb, TOKEN_COUNTERS))
    seen = {index: delta[index] for index in expected}
    tb.log.info("buys in groups %s: triggers and suppressions %s, expected %s", groups, seen,
                expected)
    assert seen == expected, f"triggers, no group token, no global token {seen}, " \
                             f"expected {expected}"
    others = {index: delta[index] for index in (18, 21, 22) if delta[index]}
    assert not others, f"suppressions for other reasons: {others}"
    return seq


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_global_and_group_tokens(dut):
    tb = Testbench(dut, seed=35, strict=False)
    await tb.start()
    profile = all_buy_profile(3, seed=35)
    await tb.load(0, profile)
    for group, key in enumerate(TOKEN_KEYS):
        await tb.inst_map(key, TOKEN_SLOTS[group], group)
    await tb.commit(0)
    buckets = {index: TokenBucket() for index in (0, 1, GLOBAL)}

    # a tight global bucket stops buys that their group would pass
    await filled(tb, buckets, {GLOBAL: 2, 0: 8, 1: 8})
    seq = await token_phase(tb, profile, buckets, 0x5000, [0] * 5)

    # spending group 0 leaves group 1 its own tokens
    await filled(tb, buckets, {GLOBAL: 8, 0: 3, 1: 3})
    await token_phase(tb, profile, buckets, seq, [0] * 4 + [1])
    await tb.finish()


# ============================================================================
# Trigger behind a held confirm
# ============================================================================
HELD_KEY = KEY_BASE + 0x42
HELD_GROUP = 7
STAGE_COUNTERS = (16, 17, 18, 19, 20, 21, 22, 23)


def filler():
    """A long message of an unknown type, which puts the frame end far behind
    the decisions of the messages ahead of it."""
    body = bytearray(200)
    body[0] = 0x7F
    return bytes(body)


def presented_kind(dut):
    if not int(dut.m_axis_tvalid.value):
        return None
    return int(dut.m_axis_tdata.value) >> p.OFG_REC_KIND_LSB & 3


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_trigger_behind_held_confirm(dut):
    """A buy decided while a confirm is presented with tready low is admitted,
    waits, and leaves right after the confirm, ahead of the next confirm."""
    tb = Testbench(dut, seed=36, strict=True)
    await tb.start()
    profile = all_buy_profile(3, seed=36)
    await tb.load(0, profile)
    await tb.reg_set(GLOBAL, 255, 255, 255)
    await tb.reg_set(HELD_GROUP, 255, 255, 255)
    await tb.inst_map(HELD_KEY, 30, HELD_GROUP)
    await tb.commit(0)
    await ClockCycles(dut.clk, 300)
    before = await read_counters(tb, STAGE_COUNTERS)
    first = len(tb.records)

    # two triggers leave, then tready falls before their frame ends
    tb.send(tb.datagram(0x7000, tb.bodies(profile, [HELD_KEY] * 2) + [filler()]))
    await tb.wait_until(lambda: len(tb.board.triggers) == 2, 3000, "two triggers")
    tb.sink.pause = True
    await tb.wait_until(lambda: presented_kind(dut) == p.OFG_REC_CONFIRM, 3000, "held confirm")

    # the buy is decided with the confirm still presented
    tb.send(tb.datagram(0x7002, tb.bodies(profile, [HELD_KEY]) + [filler()]))
    await tb.traffic_idle(100)
    assert presented_kind(dut) == p.OFG_REC_CONFIRM and len(tb.records) == first + 2, \
        "the confirm was not held through the decision"
    tb.sink.pause = False
    await tb.drain()

    # reference model of the stage, stepped through the same phases
    buckets = {index: TokenBucket() for index in (HELD_GROUP, GLOBAL)}
    for bucket in buckets.values():
        bucket.set(255, 255, 255)
        bucket.tokens = 255
    unit = TriggerUnit(buckets)
    messages = [message for message in tb.board.order if message.candidate]
    assert len(messages) == 3, f"{len(messages)} candidate messages"
    frames = {result.frame: result.ok for result in tb.frame_results}
    offers = [Offer(message.key, message.group, message.frame) for message in messages]
    unit.step(offer=offers[0])
    unit.step(offer=offers[1])
    unit.run(4)
    unit.step(tready=False, frame_end=(offers[0].frame, frames[offers[0].frame]))
    unit.run(8, tready=False)
    unit.step(tready=False, offer=offers[2])
    unit.run(8, tready=False)
    unit.step(tready=False, frame_end=(offers[2].frame, frames[offers[2].frame]))
    unit.run(8, tready=False)
    unit.run(20)

    seen = [(record.kind, record.key) for record in tb.records[first:]]
    expected = unit.records()
    tb.log.info("stream %s, model %s", seen, expected)
    assert seen == expected, f"records {seen}, model {expected}"
    confirm, trigger = tb.records[first + 2], tb.records[first + 3]
    assert trigger.valid_cycle == confirm.ready_cycle + 1, \
        f"{trigger} not presented right after {confirm}"

    delta = counter_delta(before, await read_counters(tb, STAGE_COUNTERS))
    wanted = {index: unit.counts[index] for index in STAGE_COUNTERS}
    assert delta == wanted, f"counters {delta}, model {wanted}"
    await tb.finish()
