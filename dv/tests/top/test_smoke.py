# ============================================================================
# test_smoke.py
# Smoke and bit-exact scores for every shape
# ============================================================================

import cocotb

from ofgmodel.profiles import all_buy_profile, standard_profile
from ofgtb import Testbench

KEYS = [0x0001_D2F4, 0x0000_0001, 0xFFFF_FFFF, 0x1234_5678, 0x8000_0000, 0x00AB_CDEF]
UNMAPPED = 0x0BAD_0BAD


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_smoke(dut):
    tb = Testbench(dut, seed=1)
    await tb.start()
    identity, _resp = await tb.read(0x0000)
    assert identity == 0x4F46_4731, f"ID register {identity:#x}"

    profile = all_buy_profile(0, seed=1)
    await tb.engine_with(profile, KEYS)

    seq = 1000
    for count in (1, 3, 8, 12):
        keys = [tb.rng.choice(KEYS + [UNMAPPED]) for _ in range(count)]
        tb.send(tb.datagram(seq, tb.bodies(profile, keys)))
        seq += count
    await tb.drain()
    await tb.check_deferred()
    await tb.finish()
    assert tb.board.triggers, "no trigger seen"


async def shape_run(dut, shape, seed):
    tb = Testbench(dut, seed=seed)
    await tb.start()
    profile = all_buy_profile(shape, seed=seed)
    await tb.engine_with(profile, KEYS)
    seq = 0x10_0000 * (shape + 1)
    for index in range(6):
        keys = [tb.rng.choice(KEYS) for _ in range(1 + 4 * index)]
        tb.send(tb.datagram(seq, tb.bodies(profile, keys)), lane4=index % 2 == 1)
        seq += len(keys)
    await tb.drain()
    scored = len(tb.board.triggers)
    assert scored >= 60, f"only {scored} scores compared"

    # thresholds in the score range, so buy, sell and none all occur
    mixed = standard_profile(shape, seed=seed + 50)
    await tb.load(1, mixed)
    await tb.commit(1)
    for index in range(4):
        keys = [tb.rng.choice(KEYS) for _ in range(10)]
        tb.send(tb.datagram(seq, tb.bodies(mixed, keys)))
        seq += len(keys)
    await tb.drain()
    await tb.check_deferred()
    sides = {entry.trigger.side for entry in tb.board.triggers.values()}
    tb.log.info("shape %d: %d triggers, sides %s", shape, len(tb.board.triggers), sides)
    await tb.finish()


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_shape_depth4(dut):
    await shape_run(dut, 0, 11)


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_shape_depth5(dut):
    await shape_run(dut, 1, 12)


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_shape_depth6(dut):
    await shape_run(dut, 2, 13)


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_shape_depth7(dut):
    await shape_run(dut, 3, 14)
