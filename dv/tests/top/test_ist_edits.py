# ============================================================================
# test_ist_edits.py
# Map edits racing messages on the same key and slot
# ============================================================================

import copy
import logging

import cocotb
from cocotb.triggers import ClockCycles

from ofgmodel import host
from ofgmodel import params as p
from ofgmodel.profiles import all_buy_profile
from ofgtb import Testbench
from tbx_host import engine_light, open_groups, ring, stage
from tbx_replay import FrameLog

KEYS = [0x00A0_0000 + index for index in range(4)]
DATAGRAMS = 4
PER_DATAGRAM = 12


async def race(tb, profile, name, words, edit, seq):
    """Ring an edit while four datagrams run, then find where it landed.

    The live scoreboard still expects the state before the edit, so its
    complaints inside the window are muted and dropped; the replay judges it.
    """
    errors_before = len(tb.board.errors)
    board_log = tb.board.log
    tb.board.log = logging.getLogger("cocotb.tb.race")
    tb.board.log.setLevel(logging.CRITICAL)
    log = FrameLog(tb)
    tag = words[0] >> p.OFG_CMD_TAG_LSB & 0xFF
    expected = edit(copy.deepcopy(log.snapshot))
    await stage(tb, words)

    for _ in range(DATAGRAMS):
        keys = [tb.rng.choice(KEYS) for _ in range(PER_DATAGRAM)]
        tb.send(tb.datagram(seq, tb.bodies(profile, keys)))
        seq += PER_DATAGRAM
    await tb.wait_until(lambda: len(log.frames) >= 2, 4000, "second datagram")
    await ClockCycles(tb.dut.clk, 25)
    await ring(tb)
    status = await tb.wait_status(tag)
    await tb.drain()

    cuts, total, first_errors = log.consistent_cuts(edit)
    del tb.board.errors[errors_before:]
    tb.board.log = board_log
    tb.log.info("%s: status %#04x, consistent before message %s of %d", name, status.code,
                cuts, total)
    assert status.code == expected, f"{name}: status {status.code:#04x}, expected {expected:#04x}"
    assert cuts, f"{name}: no single point in the message stream explains the records, " \
                 f"first mismatch with the edit ahead of every message: {first_errors[:2]}"
    assert 0 < cuts[0] < total, f"{name}: edit landed outside the traffic (cut {cuts[0]})"
    log.adopt(cuts[0], edit)
    return seq


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_edits_racing_messages(dut):
    tb = Testbench(dut, seed=441)
    await tb.start()
    profile = all_buy_profile(3, seed=441)
    await engine_light(tb, profile, KEYS[:3])
    await open_groups(tb, [4, 9])
    seq = 0x100

    # slots 1, 2, 3 hold keys 0, 1, 2 in groups 0, 1, 2
    edits = [
        ("disable", host.inst_map(tb.next_tag(), KEYS[0], 1, 0, enable=False, reset_state=False),
         lambda engine: engine.inst_map(KEYS[0], 1, 0, False, False)),
        ("reset state", host.inst_map(tb.next_tag(), KEYS[1], 2, 1, enable=True, reset_state=True),
         lambda engine: engine.inst_map(KEYS[1], 2, 1, True, True)),
        ("unmap", host.inst_unmap(tb.next_tag(), KEYS[2]),
         lambda engine: engine.inst_unmap(KEYS[2])),
        ("second key on a slot",
         host.inst_map(tb.next_tag(), KEYS[3], 2, 4, enable=True, reset_state=True),
         lambda engine: engine.inst_map(KEYS[3], 2, 4, True, True)),
        ("map again", host.inst_map(tb.next_tag(), KEYS[2], 9, 9, enable=True, reset_state=False),
         lambda engine: engine.inst_map(KEYS[2], 9, 9, True, False)),
        ("enable", host.inst_map(tb.next_tag(), KEYS[0], 1, 0, enable=True, reset_state=False),
         lambda engine: engine.inst_map(KEYS[0], 1, 0, True, False)),
    ]
    for name, words, edit in edits:
        seq = await race(tb, profile, name, words, edit, seq)

    # after the last edit the model and the design agree on every slot
    for _ in range(2):
        tb.send(tb.datagram(seq, tb.bodies(profile, KEYS * 3)))
        seq += 12
    await tb.drain()
    await tb.finish()
