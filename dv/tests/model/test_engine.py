# ============================================================================
# test_engine.py
# Frames, messages, commits and epochs through the engine model
# ============================================================================

import random

from ofgmodel import params as p
from ofgmodel.engine import Engine, serial_reached
from ofgmodel.feed import FeedConfig, build_body, build_payload
from ofgmodel.frames import RxConfig, rx_check, truncated, udp_frame, with_fcs
from ofgmodel.image import build_image, image_crc
from ofgmodel.profiles import standard_profile
from ofgmodel.vectors import random_quote


def loaded_engine(shape=0, seed=1):
    engine = Engine()
    profile = standard_profile(shape, seed)
    image, _placement = build_image(profile)
    assert engine.load(0, image, len(image), image_crc(image)) == p.OFG_ST_OK
    return engine, profile, image


def frame_of(engine, profile, rng, seq, keys, **options):
    bodies = [build_body(rng, profile, rng.choice([0, 1, 2]), 32, random_quote(rng, key),
                         engine.feed) for key in keys]
    return with_fcs(udp_frame(build_payload(seq, bodies, engine.feed), engine.rx, **options))


def test_serial_arithmetic():
    assert serial_reached(5, 5) and serial_reached(6, 5) and not serial_reached(4, 5)
    assert serial_reached(3, 0xFFFF_FFF0) and not serial_reached(0xFFFF_FFEF, 0xFFFF_FFF0)
    assert serial_reached(0x8000_0004, 5) and not serial_reached(0x8000_0005, 5)


def test_rx_checks():
    config = RxConfig()
    good = with_fcs(udp_frame(bytes(40), config))
    assert rx_check(good, config).ok and rx_check(good, config).drop is None
    assert not rx_check(with_fcs(udp_frame(bytes(40), config), corrupt=True), config).ok
    assert rx_check(with_fcs(udp_frame(bytes(40), config, port=9)), config).drop == "filter"
    assert rx_check(with_fcs(udp_frame(bytes(40), config, group="239.9.9.9")), config).drop == "filter"
    tagged = rx_check(with_fcs(udp_frame(bytes(40), config, vlan=12)), config)
    assert tagged.tagged and tagged.payload == bytes(40) and tagged.payload_at == 46
    short = with_fcs(udp_frame(bytes(2), config))
    assert rx_check(short, config).payload == bytes(2)


def test_commit_at_sequence_with_gap_and_wrap():
    engine, profile, image = loaded_engine()
    engine.load(1, image, len(image), image_crc(image))
    rng = random.Random(3)
    engine.inst_map(0x100, 5, 2)
    assert engine.commit(0, tag=1, force=True) is None
    first = engine.frame(frame_of(engine, profile, rng, 0xFFFF_FFF0, [0x100] * 4), stamp=1000)
    assert [m.epoch for m in first.messages] == [1] * 4 and engine.take_deferred() == {1: 0}
    assert engine.commit(1, tag=2, at_seq=2, force=True) is None
    second = engine.frame(frame_of(engine, profile, rng, 0xFFFF_FFFE, [0x100] * 3), stamp=2000)
    assert [m.seq for m in second.messages] == [0xFFFF_FFFE, 0xFFFF_FFFF, 0]
    assert [m.epoch for m in second.messages] == [1, 1, 1]
    third = engine.frame(frame_of(engine, profile, rng, 7, [0x100] * 2), stamp=3000)
    assert [(m.epoch, m.bank) for m in third.messages] == [(2, 1), (2, 1)]
    assert engine.take_deferred() == {2: 0}


def test_superseded_commit_and_refusals():
    engine, profile, image = loaded_engine()
    assert engine.commit(1, tag=1, force=True) == p.OFG_ST_NOT_CLEAN
    assert engine.commit(0, tag=2) == p.OFG_ST_NO_CANARY
    assert engine.commit(0, tag=3, at_seq=1000, force=True) is None
    assert engine.commit(0, tag=4, force=True) is None
    assert engine.take_deferred() == {3: p.OFG_ST_SUPERSEDED}


def test_state_carries_across_messages_of_one_instrument():
    engine, profile, _image = loaded_engine(shape=3)
    rng = random.Random(5)
    engine.inst_map(0xABCD, 17, 1)
    engine.commit(0, tag=1, force=True)
    result = engine.frame(frame_of(engine, profile, rng, 50, [0xABCD] * 3 + [0x999]), stamp=5000)
    mapped = [m.mapped for m in result.messages]
    assert mapped == [True, True, True, False]
    assert engine.map.slots[17].last_time == 5000
    assert all(m.needed_byte is not None for m in result.messages)


def test_rollback_returns_to_previous_bank():
    engine, profile, image = loaded_engine()
    engine.load(1, image, len(image), image_crc(image))
    rng = random.Random(9)
    assert engine.rollback(tag=1) == p.OFG_ST_NO_PREVIOUS
    engine.commit(0, tag=2, force=True)
    engine.frame(frame_of(engine, profile, rng, 1, [0x1]), stamp=100)
    engine.commit(1, tag=3, force=True)
    engine.frame(frame_of(engine, profile, rng, 2, [0x1]), stamp=200)
    assert engine.rollback(tag=4) is None
    result = engine.frame(frame_of(engine, profile, rng, 3, [0x1]), stamp=300)
    assert (result.messages[0].bank, result.messages[0].epoch) == (0, 3)
    assert engine.take_deferred() == {2: 0, 3: 0, 4: 0}
    assert engine.load(0, image, len(image), image_crc(image)) == p.OFG_ST_BUSY


# ----------------------------------------------------------------------------
# Message checks, cut frames and the needed byte
# ----------------------------------------------------------------------------
def mapped_engine(profile, keys):
    engine = Engine()
    image, _placement = build_image(profile)
    assert engine.load(0, image) == p.OFG_ST_OK
    engine.commit(0, tag=1, force=True)
    for slot, key in enumerate(keys):
        engine.inst_map(key, slot + 1, slot)
    return engine


def test_prefix_checks_refuse_before_landing():
    profile = standard_profile(2, seed=21)
    engine = mapped_engine(profile, [0x77])
    rng = random.Random(21)
    body = build_body(rng, profile, 0, 32, random_quote(rng, 0x77), engine.feed)
    extent = max(e.arg + e.width for e in profile.types[0].entries if e.kind == 1)

    # prefix shorter than the template extent, then past the UDP payload
    short = build_payload(10, [body[:extent - 1]], engine.feed)
    result = engine.frame(with_fcs(udp_frame(short, engine.rx)), stamp=100)
    (message,) = result.messages
    assert message.aborted and message.refused and not message.values and not message.mapped
    assert engine.map.slots[1].last_time == 0
    long = build_payload(11, [body], engine.feed, lengths=[40])
    result = engine.frame(with_fcs(udp_frame(long, engine.rx)), stamp=200)
    (message,) = result.messages
    assert message.aborted and message.refused and engine.map.slots[1].last_time == 0

    # a whole message updates the slot
    result = engine.frame(with_fcs(udp_frame(build_payload(12, [body], engine.feed), engine.rx)),
                          stamp=300)
    assert not result.messages[0].aborted and engine.map.slots[1].last_time == 300


def test_cut_frame_forwards_bytes_before_end():
    config = RxConfig()
    frame = with_fcs(udp_frame(bytes(range(100)), config))
    cut = truncated(frame, 20)
    result = rx_check(cut, config)
    assert not result.ok and result.cut
    assert result.payload == cut[result.payload_at:]
    assert result.declared == 100 and len(result.payload) == 100 - 20 + 4


def test_cut_message_decided_only_when_resolved():
    profile = standard_profile(0, seed=31, buy=-(1 << 23) + 1, sell=-(1 << 23))
    engine = mapped_engine(profile, [0x55])
    rng = random.Random(31)
    body = build_body(rng, profile, 0, 400, random_quote(rng, 0x55), engine.feed)

    # every field in the first 32 bytes: the trees resolve long before the cut
    frame = with_fcs(udp_frame(build_payload(5, [body], engine.feed), engine.rx))
    (message,) = engine.frame(truncated(frame, 30), stamp=10).messages
    assert message.aborted and message.decision == 1 and message.candidate
    assert not message.uncertain and message.cut_byte == 400 - 30 + 4

    # cut inside the fields: nothing resolves, no decision
    (message,) = engine.frame(truncated(frame, 380), stamp=20).messages
    assert message.aborted and message.decision == 0 and not message.candidate


def test_key_counts_as_needed():
    profile = standard_profile(1, seed=41)
    engine = mapped_engine(profile, [0x99])
    rng = random.Random(41)
    body = build_body(rng, profile, 0, 32, random_quote(rng, 0x99), engine.feed)
    frame = with_fcs(udp_frame(build_payload(5, [body], engine.feed), engine.rx))
    (message,) = engine.frame(frame, stamp=10).messages
    assert message.key_byte == 4 and message.needed_byte >= message.key_byte
    assert message.needed_byte == max(message.full_byte, message.key_byte)


def test_load_refusals_in_order_keep_the_bank():
    engine, profile, image = loaded_engine()
    assert engine.commit(0, tag=1, force=True) is None
    engine.frame(frame_of(engine, profile, random.Random(4), 10, [0x100]), stamp=100)
    engine.load(1, image, len(image), image_crc(image))
    assert engine.commit(1, tag=2, force=True) is None
    engine.frame(frame_of(engine, profile, random.Random(5), 20, [0x100]), stamp=200)
    assert (engine.active, engine.previous) == (1, 0)

    # length, then source alignment, then BUSY, and none of them clears a flag
    crc = image_crc(image)
    assert engine.load(1, image, len(image) + 16, crc, source=4) == p.OFG_LD_LENGTH
    assert engine.load(1, image, len(image), crc, source=4) == p.OFG_ST_BAD_ARG
    assert engine.load(1, image, len(image), crc) == p.OFG_ST_BUSY
    assert engine.load(0, image, len(image) - 16, crc) == p.OFG_LD_LENGTH
    assert engine.load(0, image, len(image), crc, source=8) == p.OFG_ST_BAD_ARG
    assert engine.banks[0].clean and engine.previous == 0

    # a load that starts clears the previous-bank mark whatever its checks give
    assert engine.load(0, image, len(image), crc ^ 1) == p.OFG_LD_CRC
    assert not engine.banks[0].clean and engine.previous is None
    assert engine.rollback(tag=3) == p.OFG_ST_NO_PREVIOUS
