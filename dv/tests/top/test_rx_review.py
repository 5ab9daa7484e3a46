# ============================================================================
# test_rx_review.py
# Receive-side cases around the late-input logic
# ============================================================================

import cocotb
from cocotb.triggers import RisingEdge

from ofgmodel import host
from ofgmodel import params as p
from ofgmodel.feed import FeedConfig, build_payload
from ofgmodel.frames import DROP_FILTER, truncated, udp_frame, with_fcs
from ofgmodel.profiles import all_buy_profile
from ofgtb import Testbench
from tbx_frames import install_vlan_filter
from tbx_host import counter_delta, describe, engine_light, read_counters
from tbx_profiles import offset_profile

KEYS = [0x00C0_0000 + index for index in range(6)]
TYPE_AT = 15
BODY = 40
LONG_BODY = 200
FCS_BYTES = 4
OVERRUNS = (0, 1, 7, 8, 9, 16)
PARTIAL_BODIES = (0, 1, 14, 15, 16)


# ============================================================================
# Helpers
# ============================================================================
async def idle_source(tb):
    while not tb.xgmii.empty() or tb.xgmii.active:
        await RisingEdge(tb.dut.clk)
    await RisingEdge(tb.dut.clk)


async def write_then_send(tb, address, value, frame, update, lane4=False):
    """Queue a frame in the cycle after the write's bvalid rises, so its
    start character is the first one after the edge at which the write
    takes effect."""
    write = cocotb.start_soon(tb.write(address, value))
    while True:
        await RisingEdge(tb.dut.clk)
        if tb.dut.s_axil_bvalid.value.is_resolvable and int(tb.dut.s_axil_bvalid.value):
            break
    edge = tb.cycle
    started = len(tb.frame_results)
    update()
    tb.send(frame, lane4=lane4)
    await write
    await tb.wait_until(lambda: len(tb.frame_results) > started, 50, "frame start")
    start = max(timing.start_cycle for timing in tb.timings.values())
    assert start - edge <= 4, f"start character {start - edge} cycles after the write edge"


def frame_drops(tb, first):
    return [result.drop for result in tb.frame_results[first:]]


# ============================================================================
# Held message at the datagram end
# ============================================================================
@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_held_message_at_datagram_end(dut):
    """The type byte lies 17 bytes behind each prefix, so every message is held
    in the framer until it arrives. The last message's length runs 0 to 16
    bytes past the UDP payload, or its body stops short of the type byte,
    while the payload ends in every lane of its last word."""
    tb = Testbench(dut, seed=801)
    tb.model.feed = FeedConfig(header_length=16, type_offset=TYPE_AT)
    await tb.start()
    profile = offset_profile(3, 801, TYPE_AT, length=BODY)
    await engine_light(tb, profile, KEYS)
    before = await read_counters(tb, [8, 9, 10])

    seq = 0x8_0000
    sent = 0
    for lead in range(8):
        lane4 = lead % 2 == 1
        cases = [(BODY, BODY + overrun) for overrun in OVERRUNS]
        cases += [(present, BODY) for present in PARTIAL_BODIES]
        for present, length in cases:
            keys = [tb.rng.choice(KEYS) for _ in range(3)]
            bodies = tb.bodies(profile, keys[:1], length=BODY + lead)
            bodies += tb.bodies(profile, keys[1:2], length=BODY)
            bodies += [tb.bodies(profile, keys[2:], length=BODY)[0][:present]]
            payload = build_payload(seq, bodies, tb.model.feed, lengths=[None, None, length])
            tb.send(with_fcs(udp_frame(payload, tb.model.rx)), lane4=lane4)
            seq += 3
            sent += 3
        await tb.drain(100)
    await tb.drain()

    delta = counter_delta(before, await read_counters(tb, [8, 9, 10]))
    aborted = sum(message.aborted for message in tb.board.order)
    candidates = sum(message.candidate for message in tb.board.order)
    tb.log.info("counters: %s, model aborted %d, candidates %d", describe(delta), aborted,
                candidates)
    assert delta[10] == aborted, f"aborted counter {delta[10]}, model {aborted}"
    assert len(tb.board.triggers) == candidates, \
        f"{len(tb.board.triggers)} triggers, model {candidates}"
    await tb.finish()


# ============================================================================
# Held message cut by the frame end
# ============================================================================
@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_held_message_cut_by_frame_end(dut):
    """The frame ends 0 to 23 body bytes into a long last message, on both
    sides of its type byte at body byte 15, from both start lanes."""
    tb = Testbench(dut, seed=802)
    tb.model.feed = FeedConfig(header_length=16, type_offset=TYPE_AT)
    await tb.start()
    profile = offset_profile(3, 802, TYPE_AT, length=BODY)
    await engine_light(tb, profile, KEYS)
    before = await read_counters(tb, [10, 44])

    seq = 0x9_0000
    frames = 0
    for lane4 in (False, True):
        for cut_into in range(24):
            keys = [tb.rng.choice(KEYS) for _ in range(3)]
            bodies = tb.bodies(profile, keys[:2], length=BODY)
            bodies += tb.bodies(profile, keys[2:], length=LONG_BODY)
            frame = with_fcs(udp_frame(build_payload(seq, bodies, tb.model.feed), tb.model.rx))
            tb.send(truncated(frame, LONG_BODY - cut_into + FCS_BYTES), lane4=lane4)
            seq += 3
            frames += 1
        await tb.drain(100)
    await tb.drain()

    delta = counter_delta(before, await read_counters(tb, [10, 44]))
    aborted = sum(message.aborted for message in tb.board.order)
    tb.log.info("counters: %s, model aborted %d", describe(delta), aborted)
    assert delta[44] == frames, f"cut-frame counter {delta[44]}, sent {frames}"
    assert delta[10] == aborted, f"aborted counter {delta[10]}, model {aborted}"
    await tb.finish()


# ============================================================================
# UDP_PORT written just ahead of a frame
# ============================================================================
@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_udp_port_write_ahead_of_frame(dut):
    """A frame whose start character follows the UDP_PORT write edge is
    received with the new port, from either start lane and for both
    directions of the change."""
    tb = Testbench(dut, seed=803)
    await tb.start()
    profile = all_buy_profile(3, seed=803)
    await engine_light(tb, profile, KEYS)
    rx = tb.model.rx
    ports = [rx.udp_port, rx.udp_port ^ 0x0101]
    before = await read_counters(tb, [5, 7])

    seq = 0xA_0000
    first = len(tb.frame_results)
    expected = []
    for index in range(8):
        new_port = ports[(index + 1) % 2]
        old_port = ports[index % 2]
        lane4 = index % 4 >= 2
        target = new_port if index % 3 != 2 else old_port
        payload = build_payload(seq, tb.bodies(profile, KEYS[:2]), tb.model.feed)
        frame = with_fcs(udp_frame(payload, rx, port=target))
        seq += 2

        def update(port=new_port):
            rx.udp_port = port

        await idle_source(tb)
        await write_then_send(tb, p.OFG_REG_UDP_PORT, new_port, frame, update, lane4=lane4)
        expected.append(target == new_port)
        await tb.drain(100)
    await tb.drain()

    drops = frame_drops(tb, first)
    admitted = [drop is None for drop in drops]
    delta = counter_delta(before, await read_counters(tb, [5, 7]))
    tb.log.info("counters: %s, admitted per frame %s", describe(delta), admitted)
    assert admitted == expected, f"model admitted {admitted}, intended {expected}"
    assert delta[7] == sum(expected), f"admitted counter {delta[7]}, expected {sum(expected)}"
    assert delta[5] == len(expected) - sum(expected), \
        f"filter counter {delta[5]}, expected {len(expected) - sum(expected)}"
    assert all(drop in (None, DROP_FILTER) for drop in drops), f"drops {drops}"
    await tb.finish()


# ============================================================================
# GROUP_EN and VLAN written just ahead of a frame
# ============================================================================
@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_filter_writes_ahead_of_frame(dut):
    """A frame whose start character follows a GROUP_EN or VLAN write edge
    is filtered by the new value."""
    tb = Testbench(dut, seed=806)
    await tb.start()
    profile = all_buy_profile(3, seed=806)
    await engine_light(tb, profile, KEYS)
    rx = tb.model.rx
    before = await read_counters(tb, [5, 7])

    seq = 0xD_0000
    first = len(tb.frame_results)
    expected = []
    for index in range(8):
        enabled = index % 2 == 1
        payload = build_payload(seq, tb.bodies(profile, KEYS[:2]), tb.model.feed)
        frame = with_fcs(udp_frame(payload, rx))
        seq += 2
        await idle_source(tb)
        if index < 4:
            def update(enabled=enabled):
                rx.group_enable = int(enabled)

            await write_then_send(tb, p.OFG_REG_GROUP_EN, int(enabled), frame, update,
                                  lane4=index % 4 >= 2)
        else:
            def update(enabled=enabled):
                install_vlan_filter(tb, enabled, True)

            await write_then_send(tb, p.OFG_REG_VLAN, int(enabled) | 2, frame, update,
                                  lane4=index % 4 >= 2)
        expected.append(enabled)
        await tb.drain(100)
    await tb.drain()

    admitted = [drop is None for drop in frame_drops(tb, first)]
    delta = counter_delta(before, await read_counters(tb, [5, 7]))
    tb.log.info("counters: %s, admitted per frame %s", describe(delta), admitted)
    assert admitted == expected, f"model admitted {admitted}, intended {expected}"
    assert delta[7] == sum(expected), f"admitted counter {delta[7]}, expected {sum(expected)}"
    assert delta[5] == len(expected) - sum(expected), \
        f"filter counter {delta[5]}, expected {len(expected) - sum(expected)}"
    await tb.finish()


# ============================================================================
# FEED written just ahead of a frame
# ============================================================================
@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_feed_write_ahead_of_frame(dut):
    """A frame whose start character follows the FEED write edge is framed
    with the new header length and sequence field."""
    tb = Testbench(dut, seed=804)
    await tb.start()
    profile = all_buy_profile(3, seed=804)
    await engine_light(tb, profile, KEYS)
    layouts = [FeedConfig(header_length=16, seq_offset=0, seq_width=4),
               FeedConfig(header_length=8, seq_offset=2, seq_width=6),
               FeedConfig(header_length=0, seq_offset=0, seq_width=4),
               FeedConfig(header_length=23, seq_offset=15, seq_width=8)]

    seq = 0xB_0000
    for index in range(8):
        feed = layouts[(index + 1) % len(layouts)]
        payload = build_payload(seq, tb.bodies(profile, KEYS[:3]), feed)
        frame = with_fcs(udp_frame(payload, tb.model.rx))
        seq += 3

        def update(feed=feed):
            tb.model.feed = feed

        await idle_source(tb)
        await write_then_send(tb, p.OFG_REG_FEED, host.feed_register(feed), frame, update,
                              lane4=index % 2 == 1)
        await tb.drain(100)
    await tb.drain()
    await tb.finish()


# ============================================================================
# Bank switch between held messages
# ============================================================================
@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_bank_switch_between_held_messages(dut):
    """Commits armed at a sequence switch the bank inside a datagram whose
    messages are held for their type byte, with templates that differ
    between the banks, so the list rows of both banks are placed at once."""
    tb = Testbench(dut, seed=805)
    tb.model.feed = FeedConfig(header_length=16, type_offset=TYPE_AT)
    await tb.start()
    profiles = [offset_profile(3, 805, TYPE_AT, length=BODY),
                offset_profile(3, 806, TYPE_AT, length=BODY + 8)]
    await tb.load(1, profiles[1])
    await engine_light(tb, profiles[0], KEYS)

    seq = 0xC_0000
    bank = 0
    for index in range(6):
        at = 1 + index % 5
        target = 1 - bank
        await tb.commit(target, at_seq=seq + at)
        keys = [tb.rng.choice(KEYS) for _ in range(6)]
        bodies = tb.bodies(profiles[bank], keys[:at], length=BODY + 8)
        bodies += tb.bodies(profiles[target], keys[at:], length=BODY + 8)
        tb.send(tb.datagram(seq, bodies), lane4=index % 2 == 1)
        seq += len(bodies)
        await tb.drain(100)
        await tb.check_deferred()
        await tb.check_engine()
        bank = target
    await tb.drain()

    epochs = [message.epoch for message in tb.board.order]
    tb.log.info("epochs in message order: %s", epochs)
    assert len(set(epochs)) == 7, f"epochs seen {sorted(set(epochs))}"
    await tb.finish()


# ============================================================================
# Random layouts back to back
# ============================================================================
@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_random_layouts_back_to_back(dut):
    """Datagrams sent back to back, for type offsets 0 to 15, with random body
    lengths, overruns and cuts, so that records wait behind one another while
    the datagram ends and the frame ends arrive."""
    tb = Testbench(dut, seed=807)
    await tb.start()
    before = await read_counters(tb, [10, 44])
    seq = 0xE_0000
    bank = 0
    for phase, type_at in enumerate((0, 6, 11, 15)):
        await tb.traffic_idle(50)
        tb.model.feed = FeedConfig(header_length=tb.rng.choice((0, 8, 16, 21)),
                                   type_offset=type_at)
        await tb.write(p.OFG_REG_FEED, host.feed_register(tb.model.feed))
        profile = offset_profile(3, 807 + phase, type_at, length=type_at + 25)
        if phase == 0:
            await engine_light(tb, profile, KEYS)
        else:
            bank = 1 - bank
            await tb.load(bank, profile)
            await tb.commit(bank)
            await tb.drain(100)
            await tb.check_deferred()

        for index in range(24):
            count = tb.rng.randint(1, 6)
            keys = [tb.rng.choice(KEYS) for _ in range(count)]
            bodies = [tb.bodies(profile, [key], length=type_at + 25 + tb.rng.randint(0, 12))[0]
                      for key in keys]
            lengths = [None] * count
            shape = tb.rng.random()
            if shape < 0.3:
                lengths[-1] = len(bodies[-1]) + tb.rng.randint(1, 20)
            elif shape < 0.5:
                lengths[-1] = len(bodies[-1])
                bodies[-1] = bodies[-1][:tb.rng.randint(0, type_at + 2)]
            frame = with_fcs(udp_frame(build_payload(seq, bodies, tb.model.feed,
                                                     lengths=lengths), tb.model.rx))
            if shape > 0.85:
                frame = truncated(frame, tb.rng.randint(4, 24))
            tb.send(frame, lane4=tb.rng.random() < 0.5)
            seq += count
        await tb.drain(100)
    await tb.drain()

    delta = counter_delta(before, await read_counters(tb, [10, 44]))
    aborted = sum(message.aborted for message in tb.board.order)
    tb.log.info("counters: %s, model aborted %d", describe(delta), aborted)
    assert delta[10] == aborted, f"aborted counter {delta[10]}, model {aborted}"
    await tb.finish()
