# ============================================================================
# test_errors.py
# Frame errors, header errors and filters
# ============================================================================

import cocotb

from ofgmodel.ensemble import random_ensemble
from ofgmodel.feed import Quote, build_body, build_payload
from ofgmodel.frames import no_padding_fcs, truncated, udp_frame, with_fcs
from ofgmodel.profile import MessageType
from ofgmodel.profiles import all_buy_profile
from ofgtb import Testbench
from tbx_host import engine_light
from tbx_profiles import key_entry, make_profile, tiled_fields

KEYS = [0x0000_1000 + index for index in range(8)]
LATE_KEY_AT = 120
LATE_KEY_LENGTH = 128


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_bad_fcs_after_trigger(dut):
    tb = Testbench(dut, seed=21)
    await tb.start()
    profile = all_buy_profile(3, seed=21)
    await tb.engine_with(profile, KEYS)
    rx = tb.model.rx
    seq = 500

    # the long unknown-type message keeps the frame open well after the trigger
    for corrupt in (False, True, True, False):
        bodies = tb.bodies(profile, [KEYS[0], KEYS[1]]) + [tb.unknown_body(200)]
        tb.send(tb.datagram(seq, bodies, corrupt=corrupt))
        seq += 3

    # trigger from the frame's last message, decided on the full score
    for corrupt in (True, False):
        tb.send(tb.datagram(seq, tb.bodies(profile, [KEYS[2]]), corrupt=corrupt))
        seq += 1

    # error character in the tail behind a zero prefix
    payload = build_payload(seq, tb.bodies(profile, [KEYS[3], KEYS[4]]), tb.model.feed,
                            tail=bytes(2) + bytes(40))
    frame = with_fcs(udp_frame(payload, rx))
    tb.send(frame, error_at=len(frame) - 20)
    seq += 2
    await tb.drain()

    cancelled = [entry for entry in tb.board.triggers.values()
                 if entry.closed is not None and entry.closed.kind == 3]
    assert len(cancelled) >= 5, f"{len(cancelled)} cancels"
    await tb.finish()


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_frame_and_header_errors(dut):
    tb = Testbench(dut, seed=22)
    await tb.start()
    profile = all_buy_profile(2, seed=22)
    await tb.engine_with(profile, KEYS)
    rx = tb.model.rx
    seq = 0x7000

    def payload(count):
        nonlocal seq
        data = build_payload(seq, tb.bodies(profile, [tb.rng.choice(KEYS) for _ in range(count)]),
                             tb.model.feed)
        seq += count
        return data

    tb.send(with_fcs(udp_frame(payload(3), rx)), note="good")
    tb.send(with_fcs(udp_frame(payload(3), rx, vlan=100)), note="tagged")
    tb.send(with_fcs(udp_frame(payload(3), rx, chksum=0x1234)), note="ip checksum")
    tb.send(with_fcs(udp_frame(payload(3), rx, flags="MF")), note="fragment")
    tb.send(with_fcs(udp_frame(payload(3), rx, frag=8)), note="fragment offset")
    tb.send(with_fcs(udp_frame(payload(3), rx, proto=6, udp=False)), note="not udp")
    tb.send(with_fcs(udp_frame(payload(3), rx, port=rx.udp_port + 1)), note="port")
    tb.send(with_fcs(udp_frame(payload(3), rx, group="239.9.9.9")), note="group")
    tb.send(with_fcs(udp_frame(payload(3), rx, version=6)), note="version")
    tb.send(no_padding_fcs(udp_frame(payload(0), rx)), note="runt")
    tb.send(with_fcs(udp_frame(payload(3), rx)), note="good")

    # oversize: 1,519 bytes on the wire without the tag
    oversize = build_payload(seq, tb.bodies(profile, [KEYS[1]] * 40), tb.model.feed)
    seq += 40
    oversize += bytes(1473 - len(oversize))
    tb.send(with_fcs(udp_frame(oversize, rx)), note="oversize")

    # frame ends before the IP total length: last message cut, frame bad
    cut = build_payload(seq, tb.bodies(profile, [KEYS[2]] * 6), tb.model.feed)
    seq += 6
    tb.send(truncated(with_fcs(udp_frame(cut, rx)), 20), note="cut short")
    tb.send(with_fcs(udp_frame(payload(4), rx)), lane4=True, note="good, lane 4")
    await tb.drain()

    dropped = [result for result in tb.frame_results if result.drop]
    assert len(dropped) == 7, [result.drop for result in tb.frame_results]
    for result in dropped:
        for message in result.messages:
            assert message.key not in tb.board.triggers
    await tb.finish()


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_message_framing(dut):
    tb = Testbench(dut, seed=23)
    await tb.start()
    profile = all_buy_profile(1, seed=23)
    await tb.engine_with(profile, KEYS)
    rx = tb.model.rx
    seq = 0x9000

    # zero prefix ends the messages, unknown types, messages cut by the datagram end
    bodies = tb.bodies(profile, KEYS[:3])
    tail = bytes(2) + b"\x00\x20" + bytes(32)
    tb.send(with_fcs(udp_frame(build_payload(seq, bodies, tb.model.feed, tail=tail), rx)))
    seq += 3
    bodies = tb.bodies(profile, KEYS[3:5]) + [tb.unknown_body(30)] + tb.bodies(profile, KEYS[5:6])
    tb.send(tb.datagram(seq, bodies))
    seq += 4
    bodies = tb.bodies(profile, KEYS[:2])
    cut = build_payload(seq, bodies, tb.model.feed)[:-10]
    tb.send(with_fcs(udp_frame(cut, rx)))
    seq += 2

    # varied message lengths straddling receive words
    for length in (32, 33, 37, 40, 47, 63):
        keys = [tb.rng.choice(KEYS) for _ in range(5)]
        bodies = tb.bodies(profile, keys, length=length)
        tb.send(tb.datagram(seq, bodies))
        seq += 5
    await tb.drain()
    await tb.finish()


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_cut_after_decision(dut):
    tb = Testbench(dut, seed=24)
    await tb.start()
    profile = all_buy_profile(0, seed=24)
    await engine_light(tb, profile, KEYS)
    rx = tb.model.rx
    seq = 0xA000

    # Long messages are decided on their first bytes, and frames are cut inside
    # the last one's tail, then inside its fields. There are more cut frames than
    # contexts.
    for index in range(12):
        bodies = tb.bodies(profile, [tb.rng.choice(KEYS) for _ in range(2)], length=400)
        frame = with_fcs(udp_frame(build_payload(seq, bodies, tb.model.feed), rx))
        drop = 40 if index % 3 else 390
        tb.send(truncated(frame, drop), note=f"cut {drop} bytes short")
        seq += len(bodies)
    for _ in range(3):
        tb.send(tb.datagram(seq, tb.bodies(profile, KEYS)))
        seq += len(KEYS)
    await tb.drain()

    cut = [message for result in tb.frame_results if not result.ok for message in result.messages
           if message.cut_byte is not None]
    decided = [message for message in cut if message.candidate and not message.uncertain]
    undecided = [message for message in cut if message.decision == 0]
    tb.log.info("cut messages %d: %d decided before the cut, %d never decided", len(cut),
                len(decided), len(undecided))
    assert len(decided) == 8 and len(undecided) == 4, "setup: cut messages not as planned"
    for message in decided:
        entry = tb.board.triggers.get(message.key)
        assert entry is not None, f"seq {message.seq:#x}: decision before the cut lost"
        assert entry.closed is not None and entry.closed.kind == 3, f"seq {message.seq:#x}"
    good = [result for result in tb.frame_results if result.ok]
    assert all(message.key in tb.board.triggers for result in good for message in result.messages)
    await tb.finish()


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_cut_before_late_key(dut):
    tb = Testbench(dut, seed=25)
    await tb.start()
    fields, _end = tiled_fields(5, [dict(width=2, feature=feature, signed=True)
                                    for feature in range(6)])
    message_type = MessageType(0x78, fields + [key_entry(LATE_KEY_AT)])
    ensemble = random_ensemble(2, 25, range(6), thresholds=(-20000, 20000))
    profile = make_profile(ensemble, [message_type])
    await engine_light(tb, profile, KEYS)
    rx = tb.model.rx
    seq = 0xB000

    # the trees resolve on the first 17 bytes, the frame ends before the key
    for index in range(10):
        bodies = [build_body(tb.rng, profile, 0, LATE_KEY_LENGTH, Quote(tb.rng.choice(KEYS)),
                             tb.model.feed) for _ in range(2)]
        frame = with_fcs(udp_frame(build_payload(seq, bodies, tb.model.feed), rx))
        tb.send(truncated(frame, 80 + index))
        seq += len(bodies)
    for _ in range(2):
        bodies = [build_body(tb.rng, profile, 0, LATE_KEY_LENGTH, Quote(key), tb.model.feed)
                  for key in KEYS]
        tb.send(tb.datagram(seq, bodies))
        seq += len(bodies)
    await tb.drain()

    cut = [message for message in tb.board.order if message.cut_byte is not None]
    assert len(cut) == 10 and all(message.decision and not message.mapped for message in cut)
    assert len(tb.board.triggers) == 10 + 2 * len(KEYS), f"{len(tb.board.triggers)} triggers"
    await tb.finish()


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_cut_at_every_byte(dut):
    tb = Testbench(dut, seed=26)
    await tb.start()
    profile = all_buy_profile(1, seed=26)
    keys = KEYS[:2]
    await engine_light(tb, profile, keys)
    rx = tb.model.rx
    seq = 0xC000

    # The last message loses 1 to 40 bytes. The first four losses leave the FCS
    # bytes in its body, so it still completes. The good frame behind reads its
    # state.
    for drop in range(1, 41):
        bodies = tb.bodies(profile, [keys[drop % 2], keys[drop % 2]])
        frame = with_fcs(udp_frame(build_payload(seq, bodies, tb.model.feed), rx))
        tb.send(truncated(frame, drop), note=f"cut {drop}")
        seq += len(bodies)
        tb.send(tb.datagram(seq, tb.bodies(profile, keys)))
        seq += len(keys)
    await tb.drain()

    cut = [result for result in tb.frame_results if not result.ok]
    aborted = sum(message.aborted for result in cut for message in result.messages)
    tb.log.info("%d cut frames, %d aborted messages", len(cut), aborted)
    assert len(cut) == 40, "setup: cut frames not as planned"
    assert all(result.messages[-1].candidate for result in cut[:4]), \
        "setup: the first four cut frames should end in a whole message"
    await tb.finish()
