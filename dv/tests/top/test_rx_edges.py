# ============================================================================
# test_rx_edges.py
# Empty, short, long and cut frames at receive
# ============================================================================

import cocotb

from ofgmodel.feed import build_payload
from ofgmodel.frames import fcs, rx_check, udp_frame, with_fcs
from ofgmodel.profiles import all_buy_profile
from ofgtb import Testbench
from tbx_frames import patch_udp_length, send_alone
from tbx_host import counter_delta, describe, engine_light, first_switch, read_counters

FRAME_COUNTERS = [0, 1, 2, 3, 4, 5, 6, 7, 43, 44]
RETIRED = 24
ETH_HEADER = 14
HEADERS = 14 + 20 + 8
FCS_BYTES = 4
# a datagram is admitted when its start, data and end items fit 512 items
ITEM_LIMIT = 512
ITEM_BYTES = 8
# counters include a frame at most seven cycles after its end word
COUNT_SETTLE = 16
MAPPED_EVERY = 8

KEYS = [0x00A4_0000 + index for index in range(4)]
UNMAPPED = 0x0BAD_00A4


# ----------------------------------------------------------------------------
# Expected counters of one frame
# ----------------------------------------------------------------------------
def admitted(payload_bytes):
    return 2 + -(-payload_bytes // ITEM_BYTES) <= ITEM_LIMIT


def expected_counts(tb, frame):
    """Counter steps of one frame with a good preamble and no control
    character, from the model's receive check and the counter table."""
    result = rx_check(frame, tb.model.rx)
    good_fcs = len(frame) >= FCS_BYTES and frame[-4:] == fcs(frame[:-4])
    counts = {index: 0 for index in FRAME_COUNTERS}
    counts[0] = 1
    counts[1] = int(not good_fcs)
    counts[3] = int(not result.length_ok)
    if result.drop == "header":
        counts[4] = 1
    elif result.drop == "filter":
        counts[5] = 1
    elif admitted(result.declared):
        counts[7] = 1
    else:
        counts[6] = 1
    counts[43] = int(result.ok)
    counts[44] = int(result.cut)
    return counts, result


async def frame_steps(tb, frame, lane4, extra=()):
    """Send one frame alone and return the steps of the frame counters and of
    the extra counters once the frame has been counted."""
    indices = FRAME_COUNTERS + list(extra)
    before = await read_counters(tb, indices)
    await send_alone(tb, frame, lane4, gap=1)
    await tb.traffic_idle(COUNT_SETTLE)
    return counter_delta(before, await read_counters(tb, indices))


def not_an_fcs(data):
    """Bytes whose last four never hold the CRC of the bytes before them."""
    data = bytearray(data)
    if len(data) >= FCS_BYTES and data[-4:] == fcs(bytes(data[:-4])):
        data[-1] ^= 0x01
    return bytes(data)


# ============================================================================
# Frames of no byte to 24 bytes (Interface Specification, sections 4.1 and 8.1)
# ============================================================================
SHORT_LENGTHS = list(range(1, 25)) + [0]


async def short_frames(dut, lane4, seed):
    """Every frame holds a good preamble and SFD and then 0 to 24 bytes, so
    it fails the FCS and length checks and ends before its UDP length field.
    Counters 0, 1, 3 and 4 each count it once and no other frame counter
    moves. The frame with no byte goes last, so a stop of the simulation on
    it leaves the other lengths checked first."""
    tb = Testbench(dut, seed=seed, watchdog=60_000)
    await tb.start()
    wrong = []
    lanes = set()
    for length in SHORT_LENGTHS:
        frame = not_an_fcs(bytes(tb.rng.getrandbits(8) for _ in range(length)))
        wanted, _result = expected_counts(tb, frame)
        seen = await frame_steps(tb, frame, lane4)
        timing = list(tb.timings.values())[-1]
        lanes.add(timing.lane)
        tb.log.info("%d bytes from lane %d: %s", length, timing.lane, describe(seen))
        if seen != wanted:
            wrong.append(f"{length} bytes from lane {timing.lane}: counters {describe(seen)}, "
                         f"expected {describe(wanted)}")
    for line in wrong:
        tb.board.error(line)
    assert lanes == {4 if lane4 else 0}, f"setup: frames started in lanes {sorted(lanes)}"
    await tb.finish()


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_short_frames_lane0(dut):
    await short_frames(dut, False, 4401)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_short_frames_lane4(dut):
    await short_frames(dut, True, 4402)


# ============================================================================
# Complete frames past 2,040 bytes (Interface Specification, sections 4.1 and 8.1)
# ============================================================================
# Frame lengths with FCS: below and across 2,040 bytes, the largest payload
# the FIFO admits, one item past it, a jumbo frame and an IP total length of
# 65,535.
LONG_FRAMES = [2032, 2039, 2040, 2041, 2048, 2100, 2560, 3000, 3500,
               HEADERS + FCS_BYTES + ITEM_BYTES * (ITEM_LIMIT - 2),
               HEADERS + FCS_BYTES + ITEM_BYTES * (ITEM_LIMIT - 2) + 1,
               9018, 65535 + ETH_HEADER + FCS_BYTES]
MESSAGE_LENGTH = 32


def long_payload(tb, profile, seq, size):
    """Feed header and 32-byte messages filling size bytes, every eighth on a
    mapped key, then zero bytes after a zero length prefix. A payload the
    FIFO cannot admit carries no message."""
    count = (size - tb.model.feed.header_length - 2) // (MESSAGE_LENGTH + 2)
    if not admitted(size):
        count = 0
    keys = [KEYS[index // MAPPED_EVERY % len(KEYS)] if index % MAPPED_EVERY == 0 else UNMAPPED
            for index in range(count)]
    data = build_payload(seq, tb.bodies(profile, keys, length=MESSAGE_LENGTH), tb.model.feed)
    return data + bytes(size - len(data)), count


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_long_complete_frames(dut):
    """Complete frames of good FCS whose datagrams pass every header check,
    from 2,032 bytes up to an IP total length of 65,535. None is cut, so
    counter 44 never moves. Frames past 1,518 bytes count as oversize under
    counter 3, and every message of an admitted datagram is decided (counter
    24) with its triggers cancelled."""
    tb = Testbench(dut, seed=4403, watchdog=400_000)
    await tb.start()
    profile = all_buy_profile(3, seed=4403)
    await engine_light(tb, profile, KEYS)
    await first_switch(tb, profile, KEYS)
    wrong = []
    seq = 0x4400
    for size in LONG_FRAMES:
        payload, count = long_payload(tb, profile, seq, size - HEADERS - FCS_BYTES)
        frame = with_fcs(udp_frame(payload, tb.model.rx))
        assert len(frame) == size, f"setup: frame of {len(frame)} bytes for {size}"
        seq += max(count, 1)
        wanted, result = expected_counts(tb, frame)
        assert not result.cut and result.drop is None, f"setup: {size} bytes {result.reason}"
        before = await read_counters(tb, [RETIRED])
        seen = await frame_steps(tb, frame, False)
        await tb.drain(100)
        decided = counter_delta(before, await read_counters(tb, [RETIRED]))[RETIRED]
        tb.log.info("frame of %d bytes: %s, %d messages, %d retired", size, describe(seen),
                    count, decided)
        if seen != wanted or decided != count:
            wrong.append(f"complete frame of {size} bytes: counters {describe(seen)}, expected "
                         f"{describe(wanted)}, {decided} of {count} messages retired")
    for line in wrong:
        tb.board.error(line)
    await tb.finish()


# ============================================================================
# Cut frames with large IP total lengths (Interface Specification, sections 4.1 and 8.1)
# ============================================================================
# (IP total length, UDP payload bytes sent): one below 2,040 bytes, then
# totals whose frame would run past 2,040 bytes, 4,096 bytes and 65,535,
# cut short of 64, of 1,518 and of 2,040 bytes and beyond.
CUT_FRAMES = [(1200, 600), (2100, 1500), (2100, 2040), (4094, 400), (4095, 2100),
              (4096, 1000), (4114, 4000), (4200, 300), (8192, 2200), (16384, 100),
              (32768, 3000), (65478, 700), (65535, 60), (65535, 2600), (65535, 9000)]
CUT_MESSAGES = 600


def cut_frame(tb, profile, seq, total, sent):
    """Frame whose IPv4 and UDP headers declare total bytes and that ends,
    with a good FCS over what was sent, after sent payload bytes. The
    messages end well before the cut, so none of them is cut, and a datagram
    too large for the FIFO carries none."""
    payload, count = long_payload(tb, profile, seq, min(sent, CUT_MESSAGES))
    if not admitted(total - HEADERS + ETH_HEADER):
        payload, count = build_payload(seq, [], tb.model.feed), 0
    payload += bytes(sent - len(payload))
    frame = udp_frame(payload, tb.model.rx, len=total)
    frame = patch_udp_length(frame, total - HEADERS + ETH_HEADER - len(payload))
    return with_fcs(frame), count


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_cut_frames_large_total(dut):
    """Cut frames whose IP total length runs from 1,200 to 65,535. Each is
    counted once under counter 44, besides counter 3 when its length is out
    of range, and its datagram is admitted or dropped on its UDP length."""
    tb = Testbench(dut, seed=4404, watchdog=300_000)
    await tb.start()
    profile = all_buy_profile(3, seed=4404)
    await engine_light(tb, profile, KEYS)
    await first_switch(tb, profile, KEYS)
    wrong = []
    seq = 0x4800
    for total, sent in CUT_FRAMES:
        frame, count = cut_frame(tb, profile, seq, total, sent)
        seq += max(count, 1)
        wanted, result = expected_counts(tb, frame)
        assert result.cut and result.drop is None, f"setup: total {total} {result.reason}"
        seen = await frame_steps(tb, frame, False)
        tb.log.info("total %d, frame of %d bytes: %s", total, len(frame), describe(seen))
        if seen != wanted:
            wrong.append(f"frame of {len(frame)} bytes with IP total length {total}: counters "
                         f"{describe(seen)}, expected {describe(wanted)}")
    await tb.drain(200)
    for line in wrong:
        tb.board.error(line)
    await tb.finish()
