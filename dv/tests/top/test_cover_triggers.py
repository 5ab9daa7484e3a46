# ============================================================================
# test_cover_triggers.py
# Outstanding-trigger table limit and halt against frame ends
# ============================================================================

import cocotb
from cocotb.triggers import ClockCycles

from ofgmodel import host
from ofgmodel import params as p
from ofgmodel.profiles import all_buy_profile
from ofgtb import Testbench

KEYS = [0x000C_0000 + index for index in range(4)]
SHORT_BODY = 16
MAX_FRAME = 1518
TABLE_ENTRIES = 64


def longest_datagram(tb, profile, seq):
    """The most short messages that one frame of at most 1,518 bytes holds."""
    count = 1
    while True:
        keys = [KEYS[index % len(KEYS)] for index in range(count + 1)]
        bodies = tb.bodies(profile, keys, length=SHORT_BODY)
        if len(tb.datagram(seq, bodies)) > MAX_FRAME:
            break
        count += 1
    keys = [KEYS[index % len(KEYS)] for index in range(count)]
    return tb.datagram(seq, tb.bodies(profile, keys, length=SHORT_BODY)), count


# ----------------------------------------------------------------------------
# Table full
# ----------------------------------------------------------------------------
@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_table_full(dut):
    """A frame with more buys than table entries: the first 64 leave, the rest are refused."""
    tb = Testbench(dut, seed=71, strict=False)
    await tb.start()
    profile = all_buy_profile(0, seed=71, length=SHORT_BODY, fields=4, derived_count=2)
    await tb.engine_with(profile, KEYS)

    # every decision of a frame is offered before its status, so the table fills
    frame, count = longest_datagram(tb, profile, 0x4000)
    assert count > TABLE_ENTRIES, f"only {count} messages fit one frame"
    tb.send(frame)
    await tb.drain()
    stats = await tb.stats()
    candidates = sum(1 for message in tb.board.order if message.candidate)
    triggers = len(tb.board.triggers)
    tb.log.info("%d messages, %d candidates, %d triggers, table full %d", count, candidates,
                triggers, stats["table_full"])
    assert candidates == count, f"{candidates} of {count} messages are candidates"
    assert triggers == TABLE_ENTRIES, f"{triggers} triggers from one frame"
    assert stats["table_full"] == candidates - TABLE_ENTRIES, \
        f"table full counted {stats['table_full']}, expected {candidates - TABLE_ENTRIES}"

    # the confirms free the table for the next frame
    tb.send(tb.datagram(0x4000 + count, tb.bodies(profile, KEYS, length=SHORT_BODY)))
    await tb.drain()
    assert len(tb.board.triggers) == TABLE_ENTRIES + len(KEYS), "table not freed by the confirms"
    await tb.finish()


# ----------------------------------------------------------------------------
# Halt against the frame end
# ----------------------------------------------------------------------------
@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_halt_sweep_over_frame_end(dut):
    """eng_halt written at every cycle from a frame's first trigger past its frame-end beat."""
    tb = Testbench(dut, seed=72, strict=False)
    await tb.start()
    profile = all_buy_profile(0, seed=72)
    await tb.engine_with(profile, KEYS)

    # the same bodies every time, so only the halt moves against the frame end
    bodies = tb.bodies(profile, KEYS)
    seq = 0x5000
    for offset in range(24):
        # the descriptor is staged first, so the halt acts one register write
        # after the chosen cycle
        for index, word in enumerate(host.eng_halt(tb.next_tag())):
            await tb.write(p.OFG_REG_DESC0 + 4 * index, word)

        first = len(tb.records)
        tb.send(tb.datagram(seq, bodies))
        seq += len(KEYS)
        await tb.wait_until(lambda: len(tb.records) > first, 3000, "first trigger")
        await ClockCycles(dut.clk, offset)
        tb.model.halt()
        await tb.write(p.OFG_REG_DOORBELL, 1)
        halted_at = tb.cycle
        tb.board.halted(halted_at)
        await tb.drain(200)

        # a confirm leaves only when it was presented before the halt acted
        records = tb.records[first:]
        triggers = [r for r in records if r.kind == p.OFG_REC_TRIGGER]
        closes = [r for r in records if r.kind != p.OFG_REC_TRIGGER]
        assert triggers, f"offset {offset}: no trigger"
        assert sorted(r.key for r in closes) == sorted(r.key for r in triggers), \
            f"offset {offset}: {len(triggers)} triggers, {len(closes)} confirms and cancels"
        for record in closes:
            if record.kind == p.OFG_REC_CONFIRM:
                assert record.valid_cycle <= halted_at, \
                    f"offset {offset}: confirm presented at {record.valid_cycle} after the halt " \
                    f"at {halted_at}"
        await tb.resume()
        await ClockCycles(dut.clk, 20)

    tb.board.check_complete()
    assert not [e for e in tb.board.errors if "confirm or cancel" in e or "second" in e], \
        tb.board.errors[0]
