# ============================================================================
# test_rollback.py
# Rollback to the previous bank and its refusals
# ============================================================================

import cocotb

from ofgmodel.image import build_image, image_crc
from ofgtb import Testbench
from tbx_host import bank_flags, engine_light, engine_word, first_switch
from tbx_profiles import twin_profiles

KEYS = [0x00F0_0000 + index for index in range(6)]
MASK = 0xFFFF_FFFF


async def run(tb, profile, seq, count=8):
    keys = [tb.rng.choice(KEYS) for _ in range(count)]
    tb.send(tb.datagram(seq, tb.bodies(profile, keys)))
    await tb.drain(100)
    return (seq + count) & MASK


def banks_of(tb, first_seq, count):
    by_seq = {message.seq: message for message in tb.board.order}
    return [(by_seq[(first_seq + index) & MASK].bank, by_seq[(first_seq + index) & MASK].epoch)
            for index in range(count)]


async def two_banks(tb, shape, seed):
    """Bank 0 active with the first profile, then a commit to bank 1."""
    first, second = twin_profiles(shape, seed)
    await tb.load(1, second)
    await engine_light(tb, first, KEYS)
    await first_switch(tb, first, KEYS)
    await tb.commit(1)
    await run(tb, second, 0x100, 4)
    await tb.check_deferred()
    return first, second


# ============================================================================
# Back to the previous bank after a commit
# ============================================================================
@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_rollback_after_commit(dut):
    tb = Testbench(dut, seed=1501, watchdog=200_000)
    await tb.start()
    first, second = await two_banks(tb, 2, 1501)
    flags = await bank_flags(tb, 0)
    assert flags.intact and not flags.active, f"bank 0 after the commit: {flags}"

    await tb.rollback()
    seq = await run(tb, first, 0x200, 8)
    await tb.check_deferred()
    await tb.check_engine()
    assert banks_of(tb, 0x200, 8) == [(0, 3)] * 8, f"after rollback {banks_of(tb, 0x200, 8)}"

    # and back again: bank 1 is now the intact previous bank
    assert (await bank_flags(tb, 1)).intact
    await tb.rollback()
    await run(tb, second, seq, 8)
    await tb.check_deferred()
    assert banks_of(tb, seq, 8) == [(1, 4)] * 8
    await tb.finish()


# ============================================================================
# Refused once a load into the previous bank has started
# ============================================================================
@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_rollback_refused_after_load(dut):
    """A load clears the previous-bank mark at its start whatever its outcome,
    so a failed load refuses the rollback as well as a good one."""
    tb = Testbench(dut, seed=1502, watchdog=200_000)
    await tb.start()
    first, second = await two_banks(tb, 3, 1502)

    image, _placement = build_image(first)
    await tb.load(0, image=image, crc=image_crc(image) ^ 1)
    assert not (await bank_flags(tb, 0)).intact
    await tb.rollback()
    await tb.load(0, first)
    await tb.rollback()
    word = await engine_word(tb)
    assert (word["bank"], word["epoch"], word["armed"]) == (1, 2, 0), f"ENGINE {word}"

    # a commit to the reloaded bank brings back a previous bank to return to
    await tb.commit(0)
    seq = await run(tb, first, 0x300, 4)
    await tb.check_deferred()
    await tb.rollback()
    await run(tb, second, seq, 4)
    await tb.check_deferred()
    assert banks_of(tb, seq, 4) == [(1, 4)] * 4
    await tb.finish()


# ============================================================================
# Rollback against an armed commit
# ============================================================================
@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_rollback_while_commit_armed(dut):
    """Bank 0 active, bank 1 the intact previous bank, a commit of bank 1 armed
    at a sequence far ahead: the rollback supersedes it and switches to bank 1
    at the next message. Then with bank 1 reloaded there is no previous bank,
    the rollback is refused and the armed commit still switches at its target."""
    tb = Testbench(dut, seed=1503, watchdog=200_000)
    await tb.start()
    first, second = await two_banks(tb, 1, 1503)
    await tb.commit(0)
    seq = await run(tb, first, 0x400, 4)
    await tb.check_deferred()

    await tb.commit(1, at_seq=0x4000_0000)
    await tb.rollback()
    seq = await run(tb, second, seq, 6)
    await tb.check_deferred()
    assert banks_of(tb, seq - 6, 6) == [(1, 4)] * 6, f"{banks_of(tb, seq - 6, 6)}"

    # rollback is refused while the commit to a freshly loaded bank stays armed
    await tb.rollback()
    await tb.rollback()
    await run(tb, first, seq, 2)
    await tb.check_deferred()
    await tb.load(1, second)
    await tb.commit(1, at_seq=0x900)
    await tb.rollback()
    assert tb.model.armed is not None
    word = await engine_word(tb)
    assert word["armed"], f"refused rollback disarmed the commit: {word}"
    await run(tb, first, 0x8FC, 8)
    await tb.check_deferred()
    assert [bank for bank, _epoch in banks_of(tb, 0x8FC, 8)] == [0] * 4 + [1] * 4
    await tb.finish()
