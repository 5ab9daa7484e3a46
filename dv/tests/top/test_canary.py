# ============================================================================
# test_canary.py
# Canary runs, refusals and frames meeting the vectors
# ============================================================================

import cocotb
from cocotb.triggers import ClockCycles

from ofgmodel import params as p
from ofgmodel.canary import passing_vectors, spoil
from ofgmodel.ensemble import random_ensemble
from ofgmodel.feed import FeedConfig, build_payload
from ofgmodel.frames import udp_frame, with_fcs
from ofgmodel.vectors import canary_rows
from ofgtb import Testbench
from tbx_host import bank_flags, canary, check_canary_result, engine_light, first_switch
from tbx_profiles import make_profile, tiny_types, twin_profiles, with_ensemble

KEYS = [0x00E0_0000 + index for index in range(6)]
MASK = 0xFFFF_FFFF
CANARY_RUNNING_BIT = 6


def vectors_for(tb, profile, count):
    return passing_vectors(profile, canary_rows(profile, tb.rng, count))


async def canary_running(tb, bank):
    word, _resp = await tb.read(p.OFG_REG_BANKS)
    return (word >> (8 * bank + CANARY_RUNNING_BIT)) & 1


async def datagram(tb, profile, seq, count=6):
    keys = [tb.rng.choice(KEYS) for _ in range(count)]
    tb.send(tb.datagram(seq, tb.bodies(profile, keys)))
    return (seq + count) & MASK


async def serve_engine(tb, shape, seed, **options):
    """Bank 0 active with the first profile, the second loaded clean in bank 1."""
    first, second = twin_profiles(shape, seed, **options)
    await engine_light(tb, first, KEYS)
    await first_switch(tb, first, KEYS)
    await tb.load(1, second)
    return first, second


# ============================================================================
# Pass, refusals and commit without force
# ============================================================================
@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_canary_pass_and_refusals(dut):
    tb = Testbench(dut, seed=1401, watchdog=200_000)
    await tb.start()
    first, second = twin_profiles(2, 1401)

    # unclean bank, then the active bank
    await canary(tb, 1, vectors_for(tb, second, 2), p.OFG_ST_NOT_CLEAN)
    await engine_light(tb, first, KEYS)
    await first_switch(tb, first, KEYS)
    await canary(tb, 0, vectors_for(tb, first, 2), p.OFG_ST_ACTIVE)

    # arguments: count 0 and a source off the 16-byte grid
    await tb.load(1, second)
    vectors = vectors_for(tb, second, 8)
    await canary(tb, 1, vectors, p.OFG_ST_BAD_ARG, count=0)
    await canary(tb, 1, vectors, p.OFG_ST_BAD_ARG, source=0x6_0000_0008)

    # no canary yet: a commit without force is refused
    await tb.commit(1, force=False)
    flags = await bank_flags(tb, 1)
    assert flags.clean and not flags.canary, f"bank 1 before the canary: {flags}"

    await canary(tb, 1, vectors, p.OFG_ST_OK)
    flags = await bank_flags(tb, 1)
    assert flags.canary and not flags.active, f"bank 1 after a passed canary: {flags}"
    assert not await canary_running(tb, 1), "canary still shown running after its status"

    # commit without force, then traffic scored under bank 1
    await tb.commit(1, force=False)
    seq = await datagram(tb, first, 0x100, 10)
    await tb.drain(100)
    await tb.check_deferred()
    await tb.check_engine()
    assert {message.bank for message in tb.board.order if message.seq >= 0x100} == {1}

    # a load clears the flag of the bank it writes
    await tb.load(0, first)
    await canary(tb, 0, vectors_for(tb, first, 4), p.OFG_ST_OK, slot=1)
    assert (await bank_flags(tb, 0)).canary, "bank 0 canary flag not set by its pass"
    await tb.load(0, first)
    flags = await bank_flags(tb, 0)
    assert flags.clean and not flags.canary, f"bank 0 after its load: {flags}"
    await tb.commit(0, force=False)
    await datagram(tb, second, seq, 6)
    await tb.drain(100)
    await tb.finish()


# ============================================================================
# First mismatch: index, both scores and the flag left clear
# ============================================================================
@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_canary_first_mismatch(dut):
    tb = Testbench(dut, seed=1402, watchdog=200_000)
    await tb.start()
    first, second = await serve_engine(tb, 1, 1402)

    vectors = vectors_for(tb, second, 12)
    spoiled = spoil(spoil(vectors, 9, -3), 5, 1 << 12)
    await canary(tb, 1, spoiled, p.OFG_ST_MISMATCH)
    flags = await bank_flags(tb, 1)
    assert not flags.canary, f"canary flag set after a mismatch: {flags}"
    await tb.commit(1, force=False)

    # expected score 0x7FFFFF against the model's score, sign and width included
    spoiled = list(vectors)
    spoiled[0] = type(vectors[0])(vectors[0].values, 0x7F_FFFF)
    await canary(tb, 1, spoiled, p.OFG_ST_MISMATCH, slot=1)

    # a later pass clears the result registers
    await canary(tb, 1, vectors, p.OFG_ST_OK, slot=2)
    await tb.commit(1, force=False)
    await datagram(tb, first, 0x200, 6)
    await tb.drain(100)
    await tb.check_deferred()
    await tb.finish()


# ============================================================================
# Canary then load behind it (first draft's status came before every vector)
# ============================================================================
@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_canary_status_before_load(dut):
    """A load queued right behind a mismatching canary starts only after every
    vector has returned; the bank then serves traffic with the model's scores."""
    tb = Testbench(dut, seed=1403, watchdog=200_000)
    await tb.start()
    first, second = await serve_engine(tb, 3, 1403)

    vectors = spoil(vectors_for(tb, second, 4), 0, 7)
    tag = await canary(tb, 1, vectors, p.OFG_ST_MISMATCH, wait=False)
    await tb.load(1, second)
    status = await tb.wait_status(tag)
    assert (status.op, status.code) == (p.OFG_OP_MDL_CANARY, p.OFG_ST_MISMATCH), \
        f"canary status op {status.op} code {status.code:#04x}"
    await check_canary_result(tb, status)

    await tb.commit(1)
    await datagram(tb, second, 0x300, 12)
    await tb.drain(100)
    await tb.check_deferred()
    assert {message.bank for message in tb.board.order if message.seq >= 0x300} == {1}
    await tb.finish()


# ============================================================================
# Canary refused while a switch is armed
# ============================================================================
@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_canary_refused_while_armed(dut):
    tb = Testbench(dut, seed=1404, watchdog=200_000)
    await tb.start()
    first, second = await serve_engine(tb, 2, 1404)

    await tb.commit(1, at_seq=0x5000)
    await canary(tb, 1, vectors_for(tb, second, 3), p.OFG_ST_BUSY)
    assert (await bank_flags(tb, 1)).clean

    await datagram(tb, first, 0x4FFC, 8)
    await tb.drain(100)
    await tb.check_deferred()
    epochs = [message.epoch for message in tb.board.order if message.seq >= 0x4FFC]
    assert epochs == [1] * 4 + [2] * 4, f"epochs around the target {epochs}"
    await tb.finish()


# ============================================================================
# Frame starts swept over the vectors' first landings
# ============================================================================
@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_canary_frame_start_sweep(dut):
    """A one-message datagram with a four-byte feed header starts at a
    different cycle after each canary doorbell, so its start character meets
    every phase of the first vectors, including their first landing. Every
    canary must pass, and live scores and epochs follow the model."""
    tb = Testbench(dut, seed=1405, watchdog=400_000)
    tb.model.feed = FeedConfig(header_length=4)
    await tb.start()
    message_type = tiny_types()
    first = make_profile(random_ensemble(3, 1405, [0, 1, 2, 3]), [message_type])
    second = with_ensemble(first, random_ensemble(3, 1406, [0, 1, 2, 3]))
    await engine_light(tb, first, KEYS)

    def tiny(count):
        return [bytes([message_type.code]) + tb.rng.choice(KEYS).to_bytes(4, "big")
                for _ in range(count)]

    tb.send(tb.datagram(0x10, tiny(2)))
    await tb.drain(100)
    await tb.check_deferred()
    await tb.load(1, second)

    seq = 0x100
    vectors = vectors_for(tb, second, 4)
    for offset in range(40):
        tag = await canary(tb, 1, vectors, p.OFG_ST_OK, wait=False, slot=offset % 4)
        await ClockCycles(dut.clk, offset)
        tb.send(tb.datagram(seq, tiny(1)))
        seq += 1
        status = await tb.wait_status(tag)
        assert status.code == p.OFG_ST_OK, f"offset {offset}: canary code {status.code:#04x}"
        await tb.traffic_idle(60)
    await tb.drain(100)
    assert len([message for message in tb.board.order if message.seq >= 0x100]) == 40
    await tb.finish()


# ============================================================================
# Sustained traffic: no progress, then the canary finishes
# ============================================================================
def padded(tb, profile, seq, count, pad):
    """Datagram of count messages, then a zero prefix and pad ignored bytes."""
    keys = [tb.rng.choice(KEYS) for _ in range(count)]
    bodies = tb.bodies(profile, keys)
    payload = build_payload(seq, bodies, tb.model.feed) + bytes(2 + pad)
    return with_fcs(udp_frame(payload, tb.model.rx))


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_canary_under_sustained_traffic(dut):
    """Frames back to back never leave rx idle for four cycles, so the canary
    runs no vector; vector 0 has a wrong expected score, and the canary must
    still answer MISMATCH at index 0 once traffic stops (an abandoned vector
    is never counted as done)."""
    tb = Testbench(dut, seed=1407, watchdog=400_000)
    await tb.start()
    first, second = await serve_engine(tb, 2, 1407)

    vectors = spoil(vectors_for(tb, second, 3), 0, 11)
    seq = 0x1000
    for _ in range(6):
        tb.send(padded(tb, first, seq, 2, 300))
        seq += 2
    await ClockCycles(dut.clk, 40)
    tag = await canary(tb, 1, vectors, p.OFG_ST_MISMATCH, wait=False)
    for _ in range(30):
        tb.send(padded(tb, first, seq, 2, 300))
        seq += 2
    await ClockCycles(dut.clk, 400)
    assert await canary_running(tb, 1), "BANKS shows no canary running under traffic"

    # still running while the queued frames play out
    while tb.xgmii.count() > 2:
        await ClockCycles(dut.clk, 64)
        assert tag not in tb.statuses
        status = await tb.poll_status()
        assert not status.valid, f"canary status {status} while frames were back to back"
    status = await tb.wait_status(tag)
    assert status.code == p.OFG_ST_MISMATCH, f"canary code {status.code:#04x}"
    await check_canary_result(tb, status)

    # the same vectors pass once the spoiled one is fixed, with traffic in bursts
    good = vectors_for(tb, second, 3)
    tag = await canary(tb, 1, good, p.OFG_ST_OK, wait=False, slot=1)
    for _ in range(4):
        tb.send(padded(tb, first, seq, 3, 40))
        seq += 3
    status = await tb.wait_status(tag)
    assert status.code == p.OFG_ST_OK, f"canary code {status.code:#04x}"
    await tb.drain(100)
    await tb.finish()
