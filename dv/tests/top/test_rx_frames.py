# ============================================================================
# test_rx_frames.py
# Start lanes, VLAN filter, header checks and frame errors
# ============================================================================

import cocotb
from scapy.layers.inet import IPOption

from ofgmodel import params as p
from ofgmodel.ensemble import random_ensemble
from ofgmodel.feed import FeedConfig, build_payload
from ofgmodel.frames import DROP_FILTER, DROP_HEADER, PREAMBLE, no_padding_fcs, rx_check, \
    truncated, udp_frame, with_fcs
from ofgmodel.profiles import all_buy_profile
from ofgtb import Testbench
from tbx_frames import (XGMII_ERROR, XGMII_IDLE, XGMII_SEQUENCE, install_vlan_filter,
                        padded_fcs, patch_ethertype, patch_udp_length, payload_offset,
                        send_alone, send_with_controls)
from tbx_host import counter_delta, describe, engine_light, read_counters
from tbx_profiles import make_profile, tiny_types

KEYS = [0x0010_0000 + index for index in range(6)]
GROUP_TWO = "239.2.2.2"


def phase_results(tb, first):
    return tb.frame_results[first:]


# ============================================================================
# Start and terminate lanes
# ============================================================================
@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_start_and_terminate_lanes(dut):
    tb = Testbench(dut, seed=301)
    await tb.start()
    profile = all_buy_profile(3, seed=301)
    await engine_light(tb, profile, KEYS)

    # frame lengths step by one byte, so /T/ visits every lane from both starts
    seq = 0x1000
    sent = []
    for lane4 in (False, True):
        for extra in range(8):
            bodies = tb.bodies(profile, KEYS[:1], length=32 + extra) + \
                tb.bodies(profile, KEYS[1:2])
            frame = tb.datagram(seq, bodies)
            seq += 2
            await send_alone(tb, frame, lane4=lane4, gap=1)
            sent.append(len(frame))
    await tb.drain()

    lanes = {}
    for result in tb.frame_results:
        timing = tb.board.frames[result.stamp & ((1 << 39) - 1)][1]
        terminate = (timing.lane + len(PREAMBLE) + sent[result.frame]) % 8
        lanes.setdefault(timing.lane, set()).add(terminate)
    tb.log.info("terminate lanes seen per start lane: %s", lanes)
    assert set(lanes) == {0, 4}, f"start lanes {sorted(lanes)}"
    for start, terminates in lanes.items():
        assert len(terminates) == 8, f"start lane {start}: terminate lanes {sorted(terminates)}"
    await tb.finish()


# ============================================================================
# VLAN acceptance and VID match
# ============================================================================
@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_vlan_filter(dut):
    tb = Testbench(dut, seed=302)
    await tb.start()
    profile = all_buy_profile(3, seed=302)
    await engine_light(tb, profile, KEYS)
    rx = tb.model.rx
    seq = 0x2000

    def frame(vlan=None, priority=0):
        nonlocal seq
        payload = build_payload(seq, tb.bodies(profile, KEYS[:3]), tb.model.feed)
        seq += 3
        data = bytearray(udp_frame(payload, rx, vlan=vlan))
        if vlan is not None:
            data[14] |= priority << 5
        return with_fcs(bytes(data))

    settings = [
        (True, False, None, [None, 100, None]),
        (False, True, None, [None, 5, 4095, None]),
        (False, True, 0x123, [0x123, 0x124, None, (0x123, 5)]),
        (True, True, 0x123, [None, 0x123, 0x321, (0x123, 7), None]),
        (True, True, None, [None, 7, 0x321]),
    ]
    for untagged, tagged, vid, frames in settings:
        register = install_vlan_filter(tb, untagged, tagged, vid)
        await tb.write(p.OFG_REG_VLAN, register)
        before = await read_counters(tb, [0, 4, 5, 7])
        first = len(tb.frame_results)
        for item in frames:
            vlan, priority = item if isinstance(item, tuple) else (item, 0)
            tb.send(frame(vlan, priority))
        await tb.drain(200)
        delta = counter_delta(before, await read_counters(tb, [0, 4, 5, 7]))
        results = phase_results(tb, first)
        filtered = sum(result.drop == DROP_FILTER for result in results)
        tb.log.info("VLAN %#010x: %s", register, describe(delta))
        assert delta[0] == len(frames), f"VLAN {register:#x}: {delta[0]} frames counted"
        assert delta[5] == filtered, \
            f"VLAN {register:#x}: filter count {delta[5]}, model {filtered}"
        assert delta[7] == len(frames) - filtered, f"VLAN {register:#x}: admitted {delta[7]}"
    await tb.finish()


# ============================================================================
# IPv4 and UDP header checks, destination filter
# ============================================================================
@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_header_and_filter_errors(dut):
    tb = Testbench(dut, seed=303)
    tb.model.rx.groups = [tb.model.rx.groups[0], GROUP_TWO]
    tb.model.rx.group_enable = 0b01
    await tb.start()
    profile = all_buy_profile(3, seed=303)
    await engine_light(tb, profile, KEYS)
    rx = tb.model.rx
    seq = 0x3000

    def payload(count=3):
        nonlocal seq
        keys = [tb.rng.choice(KEYS) for _ in range(count)]
        data = build_payload(seq, tb.bodies(profile, keys), tb.model.feed)
        seq += count
        return data

    nop_word = [IPOption(b"\x01\x01\x01\x00")]
    long_options = [IPOption(b"\x01" * 39 + b"\x00")]
    cases = [
        ("good", with_fcs(udp_frame(payload(), rx))),
        ("version 6", with_fcs(udp_frame(payload(), rx, version=6))),
        ("ihl 4", with_fcs(udp_frame(payload(), rx, ihl=4))),
        ("ihl 6 with options", with_fcs(udp_frame(payload(), rx, options=nop_word))),
        ("ihl 15 with options", with_fcs(udp_frame(payload(), rx, options=long_options))),
        ("checksum", with_fcs(udp_frame(payload(), rx, chksum=0xBEEF))),
        ("more fragments", with_fcs(udp_frame(payload(), rx, flags="MF"))),
        ("fragment offset", with_fcs(udp_frame(payload(), rx, flags=0, frag=185))),
        ("protocol tcp", with_fcs(udp_frame(payload(), rx, proto=6, udp=False))),
        ("ethertype", with_fcs(patch_ethertype(udp_frame(payload(), rx), 0x86DD))),
        ("total below header", with_fcs(udp_frame(payload(), rx, len=24))),
        ("udp length short", with_fcs(patch_udp_length(udp_frame(payload(), rx), -2))),
        ("udp length long", with_fcs(patch_udp_length(udp_frame(payload(), rx), 8))),
        ("port", with_fcs(udp_frame(payload(), rx, port=rx.udp_port ^ 0x100))),
        ("group unknown", with_fcs(udp_frame(payload(), rx, group="239.9.9.9"))),
        ("group disabled", with_fcs(udp_frame(payload(), rx, group=GROUP_TWO))),
        ("unicast", with_fcs(udp_frame(payload(), rx, group="10.1.2.3"))),
        ("good tagged with options", with_fcs(udp_frame(payload(), rx, vlan=9,
                                                         options=nop_word))),
    ]
    before = await read_counters(tb)
    first = len(tb.frame_results)
    for name, frame in cases:
        tb.send(frame, note=name)
        tb.send(with_fcs(udp_frame(payload(1), rx)), note="good")
    await tb.drain(200)

    # second group enabled: the same destination is now accepted
    tb.model.rx.group_enable = 0b11
    await tb.write(p.OFG_REG_GROUP_EN, 0b11)
    tb.send(with_fcs(udp_frame(payload(), rx, group=GROUP_TWO)), note="group enabled")
    await tb.drain(200)
    delta = counter_delta(before, await read_counters(tb))

    results = phase_results(tb, first)
    names = [name for name, _frame in cases for name in (name, "good")] + ["group enabled"]
    for name, result in zip(names, results):
        tb.log.info("%-26s drop=%s", name, result.drop)
    header = sum(result.drop == DROP_HEADER for result in results)
    filtered = sum(result.drop == DROP_FILTER for result in results)
    tb.log.info("counters: %s", describe(delta))
    assert header == 10 and filtered == 4, f"model verdicts header {header} filter {filtered}"
    assert delta[0] == len(results), f"frame counter {delta[0]}, sent {len(results)}"
    assert delta[4] == header, f"header counter {delta[4]}, expected {header}"
    assert delta[5] == filtered, f"filter counter {delta[5]}, expected {filtered}"
    assert delta[7] == len(results) - header - filtered, f"admitted counter {delta[7]}"
    assert delta[1] == delta[2] == delta[3] == delta[6] == 0, describe(delta)
    await tb.finish()


# ============================================================================
# FCS, control characters, oversize and cut frames
# ============================================================================
def body_offsets(payload_at, header_length, bodies):
    """Frame byte offset of body byte 0 of each message."""
    offsets = []
    position = payload_at + header_length
    for body in bodies:
        offsets.append(position + 2)
        position += 2 + len(body)
    return offsets


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_frame_errors(dut):
    tb = Testbench(dut, seed=304)
    await tb.start()
    profile = all_buy_profile(3, seed=304)
    await engine_light(tb, profile, KEYS)
    rx = tb.model.rx
    header = tb.model.feed.header_length
    seq = 0x4000

    def bodies(count=3, length=48):
        return tb.bodies(profile, [tb.rng.choice(KEYS) for _ in range(count)], length=length)

    def plain(items):
        nonlocal seq
        frame = udp_frame(build_payload(seq, items, tb.model.feed), rx)
        seq += len(items)
        return frame

    before = await read_counters(tb)

    # bad FCS, first and last frame byte
    for corrupt in (True, False, True):
        tb.send(with_fcs(plain(bodies()), corrupt=corrupt))

    # control characters in bytes no field reads: feed header, message tail, FCS
    # (/E/ leaves the frame running, /I/ and /Q/ end it where they stand)
    controls = 0
    cut_runts = 0
    for code, place in ((XGMII_ERROR, "header"), (XGMII_ERROR, "tail"), (XGMII_IDLE, "tail"),
                        (XGMII_SEQUENCE, "header"), (XGMII_ERROR, "fcs")):
        items = bodies()
        frame = plain(items)
        start = payload_offset(frame)
        if place == "header":
            offset = start + header - 3
        elif place == "tail":
            offset = body_offsets(start, header, items)[1] + 40
        else:
            offset = len(frame) + 1
        taken = send_with_controls(tb, frame, {offset: code},
                                   note=f"control {code:#x} in {place}")
        cut_runts += not rx_check(taken, rx, error_character=True).length_ok
        controls += 1
        tb.send(with_fcs(plain(bodies(1))))

    # length limits: 1518 and 1522 tagged are good, one byte more is bad
    length_errors = 0
    for vlan, extra in ((None, 0), (None, 1), (7, 0), (7, 1)):
        items = bodies(40, 32)
        payload = build_payload(seq, items, tb.model.feed)
        seq += len(items)
        payload += bytes(1472 + extra - len(payload))
        frame = with_fcs(udp_frame(payload, rx, vlan=vlan))
        tb.send(frame, note=f"{len(frame)} bytes")
        length_errors += extra
        await tb.traffic_idle(20)

    # frame ends inside the datagram: messages before the cut still trigger
    items = bodies(5, 40)
    tb.send(truncated(with_fcs(plain(items)), 30), note="cut")
    await tb.drain()
    delta = counter_delta(before, await read_counters(tb))
    tb.log.info("counters: %s", describe(delta))

    bad = [result for result in tb.frame_results if not result.ok]
    tb.log.info("%d frames, %d bad", len(tb.frame_results), len(bad))
    assert delta[2] == controls, f"error character counter {delta[2]}, expected {controls}"
    assert 2 <= delta[1] <= 2 + controls, f"bad FCS counter {delta[1]}"
    length_errors += cut_runts
    assert delta[3] == length_errors, f"length counter {delta[3]}, expected {length_errors}"
    assert delta[6] == 0, f"{delta[6]} datagrams dropped by admission"
    cancels = sum(1 for entry in tb.board.triggers.values()
                  if entry.closed is not None and entry.closed.kind == p.OFG_REC_CANCEL)
    assert cancels >= 20, f"only {cancels} cancels"
    await tb.finish()


# ============================================================================
# Runt frames and Ethernet padding
# ============================================================================
@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_runt_and_padding(dut):
    tb = Testbench(dut, seed=305)
    tb.model.feed = FeedConfig(header_length=4, seq_offset=0, seq_width=4, type_offset=0)
    await tb.start()
    message_type = tiny_types()
    profile = make_profile(random_ensemble(3, 305, [0, 1, 2, 3]), [message_type])
    await engine_light(tb, profile, KEYS)
    rx = tb.model.rx
    feed = tb.model.feed
    code = message_type.code
    seq = 0x5000

    def body(key):
        return bytes([code]) + key.to_bytes(4, "big")

    def hidden(key):
        return b"\x00\x05" + body(key)

    before = await read_counters(tb)

    # padding that would parse as a mapped message must be ignored
    payload = build_payload(seq, [body(KEYS[0])], feed)
    tb.send(padded_fcs(udp_frame(payload, rx), hidden(KEYS[1])), note="padding 7")
    payload = build_payload(seq + 1, [], feed)
    tb.send(padded_fcs(udp_frame(payload, rx), hidden(KEYS[2]) * 2), note="padding 14")

    # runts: 57 and 63 bytes, then exactly 64
    payload = build_payload(seq + 2, [body(KEYS[3])], feed)
    tb.send(no_padding_fcs(udp_frame(payload, rx)), note="runt 57")
    payload = build_payload(seq + 3, [body(KEYS[4])], feed, tail=bytes(6))
    tb.send(no_padding_fcs(udp_frame(payload, rx)), note="runt 63")
    payload = build_payload(seq + 4, [body(KEYS[5])], feed, tail=bytes(7))
    tb.send(no_padding_fcs(udp_frame(payload, rx)), note="64 bytes")
    await tb.drain()
    delta = counter_delta(before, await read_counters(tb))
    tb.log.info("counters: %s", describe(delta))

    lengths = [len(result.messages) for result in tb.frame_results]
    assert lengths == [1, 0, 1, 1, 1], f"model messages per frame {lengths}"
    assert delta[3] == 2, f"runt counter {delta[3]}, expected 2"
    assert delta[7] == 5, f"admitted counter {delta[7]}"
    keys = {entry.trigger.seq for entry in tb.board.triggers.values()}
    assert keys == {seq, seq + 2, seq + 3, seq + 4}, f"triggers for {sorted(keys)}"
    await tb.finish()
