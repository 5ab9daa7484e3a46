# ============================================================================
# test_ist_edits.py
# Map edits racing messages on one key and slot
# ============================================================================

import copy
import logging
import random

import cocotb
from cocotb.triggers import ClockCycles

from ofgmodel import host
from ofgmodel import params as p
from ofgmodel.engine import Engine
from ofgmodel.ensemble import random_ensemble
from ofgmodel.feed import Quote, build_body
from ofgmodel.frames import PREAMBLE
from ofgmodel.image import build_image
from ofgmodel.profile import ROLE_PRICE, ROLE_SIZE, MessageType, derived_entry, field_entry
from ofgmodel.profiles import PRICE_BASE, all_buy_profile
from ofgtb import Testbench
from tbx_host import engine_light, open_groups, ring, stage
from tbx_profiles import key_entry, make_profile, probe_ensemble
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


# ============================================================================
# Reset edit between a message's key and its late price
# ============================================================================
LATE_KEY = 0x00B0_0001
LATE_SLOT = 1
LATE_GROUP = 5
LATE_PRICE_AT = 1200
LATE_LENGTH = LATE_PRICE_AT + 16
PRICE_FEATURE = 6
SIZE_FEATURE = 7
AGE_FEATURE = 5

# bytes ahead of the UDP payload on the wire: preamble, Ethernet, IPv4, UDP
WIRE_HEADER = len(PREAMBLE) + 14 + 20 + 8


def late_price_type():
    """Key first, price and size at the end of a long body, all six derived selects."""
    entries = [key_entry(1),
               field_entry(LATE_PRICE_AT, 8, feature=PRICE_FEATURE, role=ROLE_PRICE, signed=True),
               field_entry(LATE_PRICE_AT + 8, 4, feature=SIZE_FEATURE, role=ROLE_SIZE)]
    entries += [derived_entry(select, select) for select in range(6)]
    return MessageType(0x64, entries)


def late_price_quantizers():
    quantizers = [(0, 0)] * 64
    quantizers[0] = (PRICE_BASE, 4)
    quantizers[2] = (0, 16)
    quantizers[3] = (0, 4)
    quantizers[4] = (0, 16)
    quantizers[AGE_FEATURE] = (0, 10)
    quantizers[PRICE_FEATURE] = (PRICE_BASE, 4)
    return quantizers


def late_price_values(profile, tb, frames, cuts, edit):
    """Feature values of the frames with the edit ahead of each message in cuts."""
    values = {}
    for cut in cuts:
        engine = Engine(feed=tb.model.feed, rx=tb.model.rx)
        image, _placement = build_image(profile)
        assert engine.load(0, image) == p.OFG_ST_OK
        engine.commit(0, tag=1, force=True)
        engine.inst_map(LATE_KEY, LATE_SLOT, 0)
        count = 0
        for frame in frames:
            if count == cut:
                edit(engine)
            for message in engine.frame(frame, stamp=0).messages:
                count += 1
                for feature, value in message.values.items():
                    values.setdefault(feature, set()).add(value)
    # the age depends on the frame times, which are not known here
    values[AGE_FEATURE] = set(range(100)) | {32767}
    return values


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_reset_between_key_and_late_price(dut):
    tb = Testbench(dut, seed=442)
    await tb.start()
    rng = random.Random(442)
    quantizers = late_price_quantizers()
    shell = make_profile(random_ensemble(0, 1, list(range(8))), [late_price_type()], quantizers)
    prices = [PRICE_BASE + rng.randint(-50_000, 50_000) for _ in range(3)]
    bodies = [build_body(tb.rng, shell, 0, LATE_LENGTH,
                         Quote(key=LATE_KEY, price=price, size=rng.randint(1, 30_000)),
                         tb.model.feed) for price in prices]
    frames = [tb.datagram(0x300 + index, [body]) for index, body in enumerate(bodies)]

    words = host.inst_map(tb.next_tag(), LATE_KEY, LATE_SLOT, LATE_GROUP, enable=True,
                          reset_state=True)
    tag = words[0] >> p.OFG_CMD_TAG_LSB & 0xFF

    def edit(engine):
        return engine.inst_map(LATE_KEY, LATE_SLOT, LATE_GROUP, True, True)

    # The ensemble pins every derived value of the edit ahead of the second
    # message, between the second and the third, and behind the third.
    values = late_price_values(shell, tb, frames, (1, 2, 3), edit)
    profile = make_profile(probe_ensemble(0, 442, values), [late_price_type()], quantizers)
    await engine_light(tb, profile, [LATE_KEY])
    await open_groups(tb, [LATE_GROUP])

    # the first message leaves state in the slot
    tb.send(frames[0])
    await tb.drain()

    errors_before = len(tb.board.errors)
    board_log = tb.board.log
    tb.board.log = logging.getLogger("cocotb.tb.race")
    tb.board.log.setLevel(logging.CRITICAL)
    log = FrameLog(tb)
    expected = edit(copy.deepcopy(log.snapshot))
    await stage(tb, words)

    # ring while the second message is between its key and its price
    tb.send(frames[1])
    await tb.wait_until(lambda: log.frames, 4000, "frame of the late price")
    start = tb.timings[log.frames[0][1] & ((1 << 39) - 1)].start_cycle
    key_cycle = start + (WIRE_HEADER + tb.model.feed.header_length + 2 + 5) // 8
    price_cycle = start + (WIRE_HEADER + tb.model.feed.header_length + 2 + LATE_PRICE_AT + 8) // 8
    await ClockCycles(dut.clk, (price_cycle - start) // 2)
    rung = tb.cycle
    await ring(tb)
    status = await tb.wait_status(tag)
    tb.send(frames[2])
    await tb.drain()

    cuts, total, first_errors = log.consistent_cuts(edit)
    del tb.board.errors[errors_before:]
    tb.board.log = board_log
    tb.log.info("key at cycle %d, doorbell at %d, price at %d, consistent before message %s "
                "of %d", key_cycle, rung, price_cycle, cuts, total)
    assert status.code == expected, f"status {status.code:#04x}, expected {expected:#04x}"
    assert key_cycle + 30 < rung < price_cycle - 30, "doorbell not between the key and the price"
    assert cuts == [1], f"the edit must follow the message whose key it came after; " \
                        f"consistent before message {cuts} of {total}, first mismatch with " \
                        f"the edit ahead of that message: {first_errors[:2]}"
    log.adopt(1, edit)
    await tb.finish()
