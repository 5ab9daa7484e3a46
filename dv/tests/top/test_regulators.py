# ============================================================================
# test_regulators.py
# Regulator sweep and sigma changes on the stream
# ============================================================================

import cocotb
from cocotb.triggers import ClockCycles

from ofgmodel.profiles import all_buy_profile
from ofgtb import Testbench

SWEEP = [(1, 1, 5), (2, 2, 10), (4, 4, 20), (8, 8, 40), (16, 16, 80),
         (1, 1, 2), (2, 2, 4), (4, 4, 8), (8, 8, 16), (16, 16, 32)]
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
