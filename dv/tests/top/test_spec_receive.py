# ============================================================================
# test_spec_receive.py
# Receive path and instrument state against the specification
# ============================================================================

import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge
from cocotbext.eth import XgmiiFrame

from ofgmodel import host
from ofgmodel import params as p
from ofgmodel.engine import Engine, FrameResult
from ofgmodel.ensemble import random_ensemble
from ofgmodel.feed import FeedConfig, Quote, build_body, build_payload
from ofgmodel.frames import DROP_FILTER, DROP_HEADER, no_padding_fcs, truncated, udp_frame, with_fcs
from ofgmodel.image import build_image
from ofgmodel.instruments import ST_MAP_FULL, same_buckets
from ofgmodel.profile import (ROLE_PRICE, ROLE_SIZE, MessageType, constant_entry, derived_entry,
                              field_entry, message_features, template_extent)
from ofgmodel.profiles import all_buy_profile
from ofgtb import IMAGE_BASE, PendingFrame, Testbench
from tbx_frames import (XGMII_ERROR, install_vlan_filter, patch_udp_length, payload_offset,
                        send_with_controls)
from tbx_host import counter_delta, describe, engine_light, first_switch, load_expect, \
    map_keys, open_groups, read_counters
from tbx_profiles import key_entry, landed_features, make_profile, offset_profile, \
    probe_ensemble

RESET_WALK = 4096
FIFO_ITEMS = 512
ITEM_BYTES = 8
MESSAGE_BYTES = 34
UNKNOWN_CODE = 0x7E


def padded_datagram(tb, profile, seq, payload_bytes, keys):
    """One datagram of 32-byte messages, its payload zero-filled to payload_bytes."""
    feed = tb.model.feed
    count = (payload_bytes - feed.header_length) // MESSAGE_BYTES
    bodies = tb.bodies(profile, [keys[index % len(keys)] for index in range(count)])
    payload = build_payload(seq, bodies, feed)
    payload += bytes(payload_bytes - len(payload))
    return with_fcs(udp_frame(payload, tb.model.rx)), count


def items_of(payload_bytes):
    return 2 + -(-payload_bytes // ITEM_BYTES)


async def until_cycle(tb, cycle):
    while tb.cycle < cycle:
        await RisingEdge(tb.dut.clk)


async def settled_counters(tb, indices, quiet=200, cycles=8000):
    """Counters once none has moved for quiet cycles."""
    values = await read_counters(tb, indices)
    for _ in range(cycles // quiet):
        await ClockCycles(tb.dut.clk, quiet)
        later = await read_counters(tb, indices)
        if later == values:
            return values
        values = later
    raise AssertionError(f"counters {indices} still moving after {cycles} cycles")


async def ring_map(tb, key, slot, group, enable=True, reset_state=True):
    """inst_map rung without waiting; the model takes it at the doorbell."""
    expected = tb.model.inst_map(key, slot, group, enable, reset_state)
    words = host.inst_map(tb.next_tag(), key, slot, group, enable, reset_state)
    tag = await tb.command(words, None, p.OFG_OP_INST_MAP, wait=False)
    return tag, key, expected


# ============================================================================
# Map commands and messages wait for the reset walk
# ============================================================================
WALK_KEYS = [0x0061_0000 + index for index in range(4)]


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_reset_walk_holds_commands_and_messages(dut):
    tb = Testbench(dut, seed=2101, watchdog=80_000)
    profile = all_buy_profile(3, seed=2101)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 8)
    dut.rst_n.value = 1
    released = tb.cycle
    tb.forget()
    await tb.configure()

    # two full datagrams and one that fills the payload FIFO to exactly 512 items,
    # then one that cannot fit while the walk holds the framer
    third = (FIFO_ITEMS - 2 * items_of(1472) - 2) * ITEM_BYTES
    sizes = [1472, 1472, third, 1472]
    assert sum(items_of(size) for size in sizes[:3]) == FIFO_ITEMS, "setup: FIFO not filled"
    seq = 0x100
    counts = []
    for size in sizes:
        frame, count = padded_datagram(tb, profile, seq, size, WALK_KEYS)
        tb.send(frame)
        counts.append(count)
        seq += count

    # map commands rung early and late in the walk
    rung = []
    for index, key in enumerate(WALK_KEYS[:2]):
        rung.append(await ring_map(tb, key, index + 1, index))
    await until_cycle(tb, released + 1500)
    rung.append(await ring_map(tb, WALK_KEYS[2], 3, 2))

    # nothing may leave ist before the walk ends
    await until_cycle(tb, released + 3000)
    waiting, _resp = await tb.read(p.OFG_REG_STATUS_CNT)
    early = await read_counters(tb, [6, 7, 24])
    tb.log.info("cycle %d after release: STATUS_CNT %d, %s", tb.cycle - released, waiting,
                describe(early))
    await until_cycle(tb, released + 3800)
    rung.append(await ring_map(tb, WALK_KEYS[3], 4, 3))

    # after the walk every command has its status and the admitted datagrams drain
    await until_cycle(tb, released + RESET_WALK + 64)
    for tag, key, expected in rung:
        status = await tb.wait_status(tag)
        placement = tb.model.map.placement(key)
        if status.code != expected or status.detail & 1 != placement[0]:
            tb.board.error(f"inst_map {key:#x} rung in the walk: code {status.code:#04x} detail "
                           f"{status.detail}, expected {expected:#04x} way {placement[0]}")
    after = await settled_counters(tb, [6, 7, 8, 11, 24])
    tb.log.info("after the walk: %s", describe(after))
    assert waiting == 0, f"{waiting} status words written during the reset walk"
    assert early[24] == 0, f"{early[24]} messages retired during the reset walk"
    assert (after[7], after[6]) == (3, 1), \
        f"admitted {after[7]}, dropped {after[6]}: expected the 512-item datagram admitted " \
        f"and the fourth dropped"
    admitted = sum(counts[:3])
    assert after[8] == after[11] == after[24] == admitted, \
        f"started {after[8]}, no bank {after[11]}, retired {after[24]}, expected {admitted}"

    # the keys mapped during the walk are found
    await tb.load(0, profile)
    await open_groups(tb, range(len(WALK_KEYS)))
    await tb.commit(0)
    tb.send(tb.datagram(seq, tb.bodies(profile, WALK_KEYS * 2)))
    await tb.drain()
    await tb.check_deferred()
    triggered = {entry.trigger.slot for entry in tb.board.triggers.values()}
    assert triggered == {1, 2, 3, 4}, f"triggers from slots {sorted(triggered)}"
    await tb.finish()


# ============================================================================
# Regulators closed after reset
# ============================================================================
CLOSED_KEYS = [0x0062_0000 + index for index in range(4)]
CLOSED_UNMAPPED = [0x0BAD_6200, 0x0BAD_6201]


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_regulators_closed_after_reset(dut):
    tb = Testbench(dut, seed=2102, strict=False, watchdog=80_000)
    await tb.start()
    profile = all_buy_profile(3, seed=2102)
    await tb.load(0, profile)
    for slot, key in enumerate(CLOSED_KEYS):
        await tb.inst_map(key, slot + 1, slot)
    await tb.commit(0)
    await first_switch(tb, profile, CLOSED_UNMAPPED)
    seq = 0x100

    async def phase(name):
        nonlocal seq
        before = await read_counters(tb, [16, 18, 19, 20])
        first = len(tb.board.order)
        keys = CLOSED_KEYS * 2 + CLOSED_UNMAPPED
        tb.send(tb.datagram(seq, tb.bodies(profile, keys)))
        seq += len(keys)
        await tb.drain(200)
        delta = counter_delta(before, await read_counters(tb, [16, 18, 19, 20]))
        tb.log.info("%s: %s", name, describe(delta))
        return delta, tb.board.order[first:]

    # reset state: sigma 0 and no tokens in every regulator
    delta, _messages = await phase("after reset")
    mapped = 2 * len(CLOSED_KEYS)
    assert delta[16] == 0, f"{delta[16]} triggers with every regulator closed"
    assert (delta[18], delta[19], delta[20]) == (2, mapped, 0), describe(delta)

    # group regulators open, the global one still closed
    for index in range(len(CLOSED_KEYS)):
        await tb.reg_set(index, 255, 255, 255)
    delta, _messages = await phase("groups open")
    assert delta[16] == 0, f"{delta[16]} triggers with the global regulator closed"
    assert (delta[18], delta[19], delta[20]) == (2, 0, mapped), describe(delta)

    # global open as well
    await tb.reg_set(64, 255, 255, 255)
    delta, messages = await phase("all open")
    candidates = [message for message in messages if message.candidate]
    missing = [message.seq for message in candidates if message.key not in tb.board.triggers]
    assert delta[16] == mapped == len(candidates) and not missing, \
        f"{delta[16]} triggers, {len(candidates)} candidates, missing {missing}"
    await tb.finish()


# ============================================================================
# Frame counters: good, cut, bad preamble and the counter identity
# ============================================================================
FRAME_KEYS = [0x0063_0000 + index for index in range(4)]
GOOD = 43
CUT = 44
FRAMED = 13
FRAME_COUNTERS = [0, 1, 2, 3, 4, 5, 6, 7, FRAMED, GOOD, CUT]

# counters each kind of frame must move, read from the receive rules
FRAME_KINDS = {
    "good": (0, GOOD, 7, FRAMED),
    "bad fcs": (0, 1, 7, FRAMED),
    "cut": (0, CUT, 7, FRAMED),
    "cut, bad fcs": (0, 1, CUT, 7, FRAMED),
    "ends in the IP header": (0, 3, 4),
    "bad preamble byte": (0, 4),
    "bad SFD": (0, 4),
    "filtered, cut": (0, 5, GOOD),
    "header error, cut": (0, 4, GOOD),
    "error character": (0, 2, 7, FRAMED),
    "oversize": (0, 3, 7, FRAMED),
    "runt": (0, 3, 7, FRAMED),
}
BAD_KINDS = {"bad fcs", "cut", "cut, bad fcs", "ends in the IP header", "error character",
             "oversize", "runt"}
PREAMBLES = {"bad preamble byte": bytes([0x55, 0x55, 0x55, 0x57, 0x55, 0x55, 0x55, 0xD5]),
             "bad SFD": bytes([0x55] * 7 + [0xD4])}


def ignore_frames(tb, ignored):
    """The model sees a frame with a bad preamble as a header error with no datagram."""
    model = tb.model
    original = model.__class__.frame.__get__(model)

    def frame(data, stamp, error_character=False):
        if bytes(data) in ignored:
            number = model.frames
            model.frames += 1
            return FrameResult(number, stamp, False, DROP_HEADER)
        return original(data, stamp, error_character)

    model.frame = frame


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_frame_counters_good_cut_preamble(dut):
    tb = Testbench(dut, seed=2103, watchdog=80_000)
    await tb.start()
    profile = all_buy_profile(3, seed=2103)
    await engine_light(tb, profile, FRAME_KEYS)
    await first_switch(tb, profile, FRAME_KEYS)
    rx = tb.model.rx
    feed = tb.model.feed
    ignored = set()
    ignore_frames(tb, ignored)
    seq = 0x1000

    def payload(count=3, length=48):
        nonlocal seq
        keys = [tb.rng.choice(FRAME_KEYS) for _ in range(count)]
        data = build_payload(seq, tb.bodies(profile, keys, length=length), feed)
        seq += count
        return data

    def corrupt(frame):
        return frame[:-1] + bytes([frame[-1] ^ 0x10])

    before = await read_counters(tb, FRAME_COUNTERS)
    sent = []
    for kind in FRAME_KINDS:
        sent.append(kind)
        if kind == "good":
            tb.send(with_fcs(udp_frame(payload(), rx)), note=kind)
        elif kind == "bad fcs":
            tb.send(with_fcs(udp_frame(payload(), rx), corrupt=True), note=kind)
        elif kind == "cut":
            tb.send(truncated(with_fcs(udp_frame(payload(), rx)), 30), note=kind)
        elif kind == "cut, bad fcs":
            tb.send(corrupt(truncated(with_fcs(udp_frame(payload(), rx)), 30)), note=kind)
        elif kind == "ends in the IP header":
            tb.send(no_padding_fcs(udp_frame(payload(), rx)[:26]), note=kind)
        elif kind in PREAMBLES:
            frame = with_fcs(udp_frame(payload(), rx))
            ignored.add(frame)
            tb.pending.append(PendingFrame(frame, False, kind))
            tb.xgmii.force_offset_start = False
            tb.xgmii.send_nowait(XgmiiFrame(PREAMBLES[kind] + frame))
        elif kind == "filtered, cut":
            frame = with_fcs(udp_frame(payload(), rx, port=rx.udp_port + 1))
            tb.send(truncated(frame, 30), note=kind)
        elif kind == "header error, cut":
            frame = with_fcs(udp_frame(payload(), rx, chksum=0x1234))
            tb.send(truncated(frame, 30), note=kind)
        elif kind == "error character":
            frame = udp_frame(payload(), rx)
            send_with_controls(tb, frame, {payload_offset(frame) + feed.header_length - 3:
                                           XGMII_ERROR}, note=kind)
        elif kind == "oversize":
            data = payload(40, 32)
            data += bytes(1473 - len(data))
            tb.send(with_fcs(udp_frame(data, rx)), note=kind)
        elif kind == "runt":
            data = build_payload(seq, [], feed, tail=b"\x00")
            tb.send(no_padding_fcs(udp_frame(data, rx)), note=kind)
        await tb.traffic_idle(40)
    await tb.drain(200)
    delta = counter_delta(before, await read_counters(tb, FRAME_COUNTERS))

    expected = {index: 0 for index in FRAME_COUNTERS}
    for kind in sent:
        for index in FRAME_KINDS[kind]:
            expected[index] += 1
    tb.log.info("counters seen:     %s", describe(delta))
    tb.log.info("counters expected: %s", describe(expected))
    wrong = {index: (delta[index], expected[index]) for index in FRAME_COUNTERS
             if delta[index] != expected[index]}
    bad = sum(kind in BAD_KINDS for kind in sent)
    preamble = sum(kind in PREAMBLES for kind in sent)
    identity = delta[0] == delta[GOOD] + bad + preamble
    assert not wrong, f"counters (seen, expected): {wrong}"
    assert identity, f"frames {delta[0]} against good {delta[GOOD]} + bad {bad} + bad " \
                     f"preamble {preamble}"
    await tb.finish()


# ============================================================================
# Datagrams that fail two checks
# ============================================================================
FAULT_KEYS = [0x006C_0000 + index for index in range(2)]
VLAN_ID = 5


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_datagram_with_two_faults(dut):
    tb = Testbench(dut, seed=2112, watchdog=120_000)
    await tb.start()
    profile = all_buy_profile(3, seed=2112)
    await engine_light(tb, profile, FAULT_KEYS)
    await first_switch(tb, profile, FAULT_KEYS)
    rx = tb.model.rx
    seq = 0x100

    def frame(**fields):
        nonlocal seq
        data = build_payload(seq, tb.bodies(profile, FAULT_KEYS), tb.model.feed)
        seq += len(FAULT_KEYS)
        udp_length = fields.pop("udp_length", 0)
        built = udp_frame(data, rx, **fields)
        return with_fcs(patch_udp_length(built, udp_length) if udp_length else built)

    # (untagged accepted, tagged accepted), then the frames of that setting
    phases = [
        ((True, False), [
            ("tagged refused", dict(vlan=VLAN_ID)),
            ("tagged refused, IP checksum", dict(vlan=VLAN_ID, chksum=0x1234)),
            ("tagged refused, UDP length", dict(vlan=VLAN_ID, udp_length=4)),
            ("tagged refused, fragment", dict(vlan=VLAN_ID, flags="MF")),
            ("IP checksum", dict(chksum=0x1234)),
            ("port, UDP length", dict(port=rx.udp_port + 1, udp_length=4)),
            ("group, IP checksum", dict(group="239.9.9.9", chksum=0x1234)),
        ]),
        ((False, True), [
            ("untagged refused, IP checksum", dict(chksum=0x1234)),
            ("tagged, IP checksum", dict(vlan=VLAN_ID, chksum=0x1234)),
        ]),
    ]
    wrong = []
    for (untagged, tagged), cases in phases:
        await tb.write(p.OFG_REG_VLAN, install_vlan_filter(tb, untagged, tagged))
        for name, fields in cases:
            before = await read_counters(tb, [4, 5, 7])
            tb.send(frame(**fields), note=name)
            await tb.drain(60)
            delta = counter_delta(before, await read_counters(tb, [4, 5, 7]))
            drop = tb.frame_results[-1].drop
            expected = (int(drop == DROP_HEADER), int(drop == DROP_FILTER), int(drop is None))
            seen = (delta[4], delta[5], delta[7])
            tb.log.info("%-32s header, filter, admitted %s, model %s", name, seen, expected)
            if seen != expected:
                wrong.append(f"{name}: {seen}, model {expected}")
    assert not wrong, "counters 4, 5, 7 against the model: " + "; ".join(wrong)
    await tb.finish()


# ============================================================================
# Message check order when two checks apply
# ============================================================================
CHECK_KEYS = [0x0064_0000 + index for index in range(4)]
TYPE_AT = 3
PRECEDENCE_COUNTERS = [8, 9, 10, 11, 25, 26, 27]


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_message_check_precedence(dut):
    tb = Testbench(dut, seed=2104, watchdog=120_000)
    tb.model.feed = FeedConfig(header_length=16, type_offset=TYPE_AT)
    await tb.start()
    profile = offset_profile(1, seed=2104, type_offset=TYPE_AT)
    feed = tb.model.feed
    rx = tb.model.rx
    extent = template_extent(profile.types[0].entries)
    assert TYPE_AT + 1 < extent <= 32, f"setup: template extent {extent}"
    seq = 0x100
    outcomes = []

    def normal():
        outcomes.append("ok")
        return None, tb.bodies(profile, [tb.rng.choice(CHECK_KEYS)], types=[0])[0]

    def unknown(length, prefix=None):
        body = bytearray(tb.rng.getrandbits(8) for _ in range(length))
        if length > TYPE_AT:
            body[TYPE_AT] = UNKNOWN_CODE
        return prefix, bytes(body)

    def known(length, prefix=None):
        body = tb.bodies(profile, [tb.rng.choice(CHECK_KEYS)], types=[0])[0]
        return prefix, body[:length]

    def send(items, outcome_list, tail=b"", cut=None):
        nonlocal seq
        bodies = [body for _prefix, body in items]
        lengths = [prefix for prefix, _body in items]
        frame = with_fcs(udp_frame(build_payload(seq, bodies, feed, tail=tail, lengths=lengths),
                                   rx))
        tb.send(truncated(frame, cut) if cut else frame)
        outcomes.extend(outcome_list)
        seq += len(items) + (1 if tail else 0)

    # no bank: NO_MODEL ahead of every other check
    before = await read_counters(tb, PRECEDENCE_COUNTERS)
    first = len(outcomes)
    send([known(32), known(2), unknown(32), known(32), known(30, 200)], ["no model"] * 5)
    await tb.drain(100)
    await engine_light(tb, profile, CHECK_KEYS)

    # one datagram per case that needs the payload end
    send([normal(), known(TYPE_AT), normal(), unknown(TYPE_AT + 1), unknown(TYPE_AT),
          known(TYPE_AT + 1), normal(), unknown(32), known(extent - 1), unknown(extent - 1),
          unknown(30, 200)],
         ["abort", "unknown", "abort", "abort", "unknown", "abort", "unknown", "unknown"])
    send([normal(), normal(), known(2, 60)], ["abort"])
    send([normal(), unknown(2, 60)], ["abort"])
    send([normal()], ["abort"], tail=(40).to_bytes(2, "big"))

    # frame ends two bytes into the last body, before its type byte
    send([normal(), normal(), known(32)], ["abort"], cut=34)
    send([normal(), normal(), normal()], [])
    await tb.drain()
    delta = counter_delta(before, await read_counters(tb, PRECEDENCE_COUNTERS))

    outcomes = outcomes[first:]
    expected = {8: len(outcomes), 9: outcomes.count("unknown"), 10: outcomes.count("abort"),
                11: outcomes.count("no model")}
    expected[25], expected[26], expected[27] = expected[10], expected[9], expected[11]
    model = [("no model" if message.no_model else "unknown" if message.unknown
              else "abort" if message.aborted else "ok") for message in tb.board.order]
    tb.log.info("outcomes planned %s", outcomes)
    tb.log.info("outcomes of the model %s", model)
    tb.log.info("counters seen %s, expected %s", describe(delta), describe(expected))
    wrong = {index: (delta[index], expected[index]) for index in expected
             if delta[index] != expected[index]}
    assert not wrong, f"counters (seen, expected): {wrong}"
    await tb.finish()


# ============================================================================
# Twelve constants and 32-entry templates
# ============================================================================
CONSTANT_KEYS = [0x0065_0000 + index for index in range(4)]
FIELD_COUNT = 19
CONSTANT_COUNT = 12
CONSTANT_BASE = 20
CONSTANT_VALUES = [-32768, -301, -1, 0, 1, 255, 4660, 32767]
FIELD_VALUES = [0, 1, 2, 63, 64, 127, 128, 200, 254, 255]
CONSTANT_LAYOUTS = [(0x71, 24, 5), (0x72, 24, 5), (0x73, 60, 41)]


def constant_types(rng):
    """Key, 19 one-byte fields and 12 constants spread over the entry list."""
    types = []
    for code, _length, start in CONSTANT_LAYOUTS:
        features = list(range(FIELD_COUNT))
        rng.shuffle(features)
        entries = [key_entry(1)] + [field_entry(start + index, 1, feature=feature)
                                    for index, feature in enumerate(features)]
        for index in range(CONSTANT_COUNT):
            entries.insert(rng.randint(0, len(entries)),
                           constant_entry(rng.choice(CONSTANT_VALUES), CONSTANT_BASE + index))
        assert len(entries) == 32
        types.append(MessageType(code, entries))
    return types


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_constants_beyond_eight(dut):
    tb = Testbench(dut, seed=2105, watchdog=120_000)
    await tb.start()
    rng = random.Random(2105)
    types = constant_types(rng)
    shell = make_profile(None, types)

    # bodies and the feature values the model gives them
    plans = []
    values = {}
    for _ in range(30):
        for type_index, (_code, length, _start) in enumerate(CONSTANT_LAYOUTS):
            fill = {feature: rng.choice(FIELD_VALUES) for feature in range(FIELD_COUNT)}
            quote = Quote(key=rng.choice(CONSTANT_KEYS), fill=fill)
            body = build_body(rng, shell, type_index, length, quote, tb.model.feed)
            features = message_features(shell, types[type_index].entries, body, length, None, 0)
            for feature, value in features.values.items():
                values.setdefault(feature, []).append(value)
            plans.append(body)
    rng.shuffle(plans)
    assert len(values) == FIELD_COUNT + CONSTANT_COUNT
    profile = make_profile(probe_ensemble(0, 2105, values), types)
    await engine_light(tb, profile, CONSTANT_KEYS)

    seq = 0x100
    for start in range(0, len(plans), 15):
        chunk = plans[start:start + 15]
        tb.send(tb.datagram(seq, chunk))
        seq += len(chunk)
    await tb.drain()
    await tb.check_deferred()
    assert len(tb.board.triggers) == len(plans), f"{len(tb.board.triggers)} of {len(plans)}"
    await tb.finish()


# ============================================================================
# Slot state with 64-bit prices and sizes and mixed templates
# ============================================================================
PRICE_FEATURE = 6
SIZE_FEATURE = 7
STATE_LENGTH = 24
STATE_FEATURES = [0, 1, 2, 3, 4, PRICE_FEATURE, SIZE_FEATURE]
INT64_MAX = (1 << 63) - 1
INT64_MIN = -(1 << 63)
WIDE_PRICES = [INT64_MAX, INT64_MIN, (1 << 47) - 1, 1 << 47, -(1 << 47), -(1 << 47) - 1,
               (1 << 48) + 5, -(1 << 48) - 7, 1 << 62, -(1 << 62), 123_456_789, -5]
WIDE_SIZES = [(1 << 64) - 1, 1 << 63, (1 << 32) - 1, 1 << 32, (1 << 32) + 9, 0, 17,
              0x8000_0000, 0xDEAD_BEEF_0000_0001]


def state_entries(price, size, selects):
    entries = [key_entry(1)]
    if price:
        entries.append(field_entry(5, 8, feature=PRICE_FEATURE, role=ROLE_PRICE, signed=True))
    if size:
        entries.append(field_entry(13, 8, feature=SIZE_FEATURE, role=ROLE_SIZE))
    entries += [derived_entry(select, select) for select in selects]
    delivered = {entry.feature for entry in entries if entry.kind != 1 or entry.land}
    for feature in STATE_FEATURES:
        if feature not in delivered:
            entries.append(constant_entry(100 + feature, feature))
    return entries


def state_types():
    """Key with price and size, size only, key only, price only, on shared slots."""
    return [MessageType(0x61, state_entries(True, True, range(5))),
            MessageType(0x62, state_entries(False, True, range(3))),
            MessageType(0x63, state_entries(False, False, range(3))),
            MessageType(0x64, state_entries(True, False, range(5)))]


def state_quantizers():
    quantizers = [(0, 0)] * 64
    quantizers[0] = (0, 33)
    quantizers[1] = (1 << 31, 17)
    quantizers[2] = (0, 33)
    quantizers[3] = (0, 49)
    quantizers[4] = (0, 49)
    quantizers[PRICE_FEATURE] = (0, 49)
    quantizers[SIZE_FEATURE] = (0, 49)
    return quantizers


def planned_values(tb, types, quantizers, ewma_k, steps):
    """Feature values of every message of the steps, from a throw-away engine."""
    engine = Engine(feed=tb.model.feed, rx=tb.model.rx)
    scratch = make_profile(random_ensemble(0, 1, landed_features(types[0])), types, quantizers,
                           ewma_k=ewma_k)
    image, _placement = build_image(scratch)
    assert engine.load(0, image) == p.OFG_ST_OK
    engine.commit(0, tag=1, force=True)
    values = {}
    for step in steps:
        if step[0] == "map":
            engine.inst_map(*step[1:])
        else:
            for message in engine.frame(step[1], stamp=0).messages:
                for feature, value in message.values.items():
                    values.setdefault(feature, []).append(value)
    return values


async def run_steps(tb, steps):
    """Steps on the block, every map edit between frames; returns the map statuses."""
    statuses = []
    for step in steps:
        if step[0] == "map":
            await tb.traffic_idle(100)
            statuses.append((step[1], await tb.inst_map(*step[1:])))
        else:
            tb.send(step[1])
    await tb.drain()
    return statuses


def state_frame(tb, shell, seq, quotes):
    """quotes: (type index, key, price, size) per message."""
    bodies = [build_body(tb.rng, shell, type_index, STATE_LENGTH, Quote(key, price, size),
                         tb.model.feed) for type_index, key, price, size in quotes]
    return with_fcs(udp_frame(build_payload(seq, bodies, tb.model.feed), tb.model.rx))


WIDE_KEYS = [0x0066_0000 + index for index in range(3)]
WIDE_UNMAPPED = 0x0BAD_6600
WIDE_EWMA_K = 3


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_state_wide_values_mixed_templates(dut):
    tb = Testbench(dut, seed=2106, watchdog=120_000)
    await tb.start()
    rng = random.Random(2106)
    types = state_types()
    quantizers = state_quantizers()
    shell = make_profile(None, types, quantizers, ewma_k=WIDE_EWMA_K)

    steps = [("map", key, 11 + index, 1 + index) for index, key in enumerate(WIDE_KEYS)]
    seq = 0x100
    for _ in range(6):
        quotes = [(rng.randrange(len(types)), rng.choice(WIDE_KEYS + [WIDE_UNMAPPED]),
                   rng.choice(WIDE_PRICES), rng.choice(WIDE_SIZES)) for _ in range(10)]
        steps.append(("send", state_frame(tb, shell, seq, quotes)))
        seq += len(quotes)
    values = planned_values(tb, types, quantizers, WIDE_EWMA_K, steps)
    profile = make_profile(probe_ensemble(0, 2106, values), types, quantizers,
                           ewma_k=WIDE_EWMA_K)
    await tb.load(0, profile)
    await open_groups(tb, [1, 2, 3])
    await tb.commit(0)
    await run_steps(tb, steps)
    await tb.check_deferred()
    candidates = sum(message.candidate for message in tb.board.order)
    assert len(tb.board.triggers) == candidates, f"{len(tb.board.triggers)} of {candidates}"
    await tb.finish()


# ============================================================================
# Key and slot extremes, a shared slot, MAP_FULL on a slot in use
# ============================================================================
EDGE_KEYS = [0x0000_0000, 0xFFFF_FFFF]
SHARED_KEYS = [0x0067_0001, 0x0067_0002]
SHARED_SLOT = 7
CROWD_BASE = 0x0067_5A5A


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_key_slot_extremes_and_shared_slot(dut):
    tb = Testbench(dut, seed=2107, watchdog=150_000)
    await tb.start()
    rng = random.Random(2107)
    types = state_types()[:1]
    quantizers = state_quantizers()
    shell = make_profile(None, types, quantizers, ewma_k=WIDE_EWMA_K)
    first, second = SHARED_KEYS
    crowd = [CROWD_BASE] + same_buckets(CROWD_BASE, 8)
    seq = 0x100

    def frame(keys):
        nonlocal seq
        quotes = [(0, key, rng.choice(WIDE_PRICES), rng.choice(WIDE_SIZES)) for key in keys]
        data = state_frame(tb, shell, seq, quotes)
        seq += len(quotes)
        return ("send", data)

    steps = [("map", EDGE_KEYS[0], 0, 63), ("map", EDGE_KEYS[1], 4095, 62),
             ("map", first, SHARED_SLOT, 1)]
    steps += [("map", key, 200 + index, 10) for index, key in enumerate(crowd[:8])]
    steps += [frame([rng.choice(EDGE_KEYS + [first]) for _ in range(12)])]

    # a second key on the slot keeps its state and takes its group
    steps += [("map", second, SHARED_SLOT, 2, True, False),
              frame([first, second] * 5)]

    # the ninth key of a full bucket pair, refused, must leave the slot alone
    steps += [("map", crowd[8], SHARED_SLOT, 3, False, True),
              frame([second, first] * 4)]

    # disabling through either key disables the slot, which keeps updating
    steps += [("map", second, SHARED_SLOT, 2, False, False),
              frame([first, second] * 3),
              ("map", first, SHARED_SLOT, 1, True, False),
              frame([second, first, EDGE_KEYS[0], EDGE_KEYS[1]] * 2),
              ("map", first, SHARED_SLOT, 1, True, True),
              frame([first, second, first])]
    values = planned_values(tb, types, quantizers, WIDE_EWMA_K, steps)
    profile = make_profile(probe_ensemble(0, 2107, values), types, quantizers,
                           ewma_k=WIDE_EWMA_K)
    await tb.load(0, profile)
    await open_groups(tb, [1, 2, 3, 10, 62, 63])
    await tb.commit(0)
    statuses = await run_steps(tb, steps)
    await tb.check_deferred()
    refused = [status.code for key, status in statuses if key == crowd[8]]
    assert refused == [ST_MAP_FULL], f"ninth key of the pair answered {refused}"
    slots = {entry.trigger.slot for entry in tb.board.triggers.values()}
    candidates = sum(message.candidate for message in tb.board.order)
    tb.log.info("triggers %d of %d candidates, slots %s", len(tb.board.triggers), candidates,
                sorted(slots))
    assert {0, 4095, SHARED_SLOT} <= slots, f"triggers from slots {sorted(slots)}"
    assert len(tb.board.triggers) == candidates
    await tb.finish()


# ============================================================================
# Header sequence of every width, short and long feed headers
# ============================================================================
SEQ_KEYS = [0x0068_0000 + index for index in range(4)]
SEQ_LAYOUTS = [(1, 0, 1), (3, 0, 3), (3, 1, 2), (4, 0, 4), (7, 2, 5), (6, 0, 6), (12, 5, 7),
               (255, 247, 8), (9, 1, 0)]
SEQ_STARTS = [0xFFFF_FFFE, 0x0000_00FD, 0x7FFF_FFFF]


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_feed_header_every_seq_width(dut):
    tb = Testbench(dut, seed=2108, watchdog=150_000)
    await tb.start()
    profile = all_buy_profile(1, seed=2108)
    await engine_light(tb, profile, SEQ_KEYS)
    sent = 0
    for header_length, seq_offset, seq_width in SEQ_LAYOUTS:
        feed = FeedConfig(header_length=header_length, seq_offset=seq_offset,
                          seq_width=seq_width)
        await tb.traffic_idle(50)
        tb.model.feed = feed
        await tb.write(p.OFG_REG_FEED, host.feed_register(feed))
        width = feed.seq_bytes
        for start in SEQ_STARTS:
            start &= (1 << (8 * width)) - 1
            keys = [tb.rng.choice(SEQ_KEYS) for _ in range(4)]
            payload = bytearray(build_payload(start, tb.bodies(profile, keys), feed))

            # every header byte outside the sequence field is noise, and so are the
            # bytes above its low 32 bits
            for index in range(header_length):
                if not seq_offset <= index < seq_offset + width:
                    payload[index] = tb.rng.getrandbits(8)
            for index in range(seq_offset, seq_offset + width - 4):
                payload[index] = tb.rng.getrandbits(8)
            tb.send(with_fcs(udp_frame(bytes(payload), tb.model.rx)))
            sent += len(keys)
        await tb.drain(100)
    await tb.check_deferred()
    seqs = sorted(entry.trigger.seq for entry in tb.board.triggers.values())
    assert len(seqs) == sent, f"{len(seqs)} triggers of {sent}"
    assert 0 in seqs and 0xFFFF_FFFF in seqs, "setup: sequence wrap not sent"
    await tb.finish()


# ============================================================================
# Age of the slot state across the 32-bit wrap of the time of day
# ============================================================================
AGE_KEYS = [0x0069_0000 + index for index in range(3)]
AGE_FEATURE = 5
AGE_PINNED = 896
AGE_LENGTH = 8
TOD_WRAP_CYCLE = 15625


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_age_across_tod_wrap(dut):
    tb = Testbench(dut, seed=2109, watchdog=150_000)
    await tb.start()
    message_type = MessageType(0x61, [key_entry(1), derived_entry(5, AGE_FEATURE)])

    # every age from 0 to 895 ns gives its own score
    ensemble = probe_ensemble(0, 2109, {AGE_FEATURE: list(range(AGE_PINNED))})
    profile = make_profile(ensemble, [message_type])
    await engine_light(tb, profile, AGE_KEYS)
    await first_switch(tb, profile, AGE_KEYS)

    # frames at random gaps on both sides of the cycle where tod_ns[31:0] wraps
    assert tb.cycle < TOD_WRAP_CYCLE - 400, f"setup: cycle {tb.cycle} too close to the wrap"
    await until_cycle(tb, TOD_WRAP_CYCLE - 300)
    seq = 0x100
    while tb.cycle < TOD_WRAP_CYCLE + 300:
        keys = [tb.rng.choice(AGE_KEYS) for _ in range(3)]
        tb.send(tb.datagram(seq, tb.bodies(profile, keys, length=AGE_LENGTH)))
        seq += len(keys)
        await tb.traffic_idle(tb.rng.randrange(0, 60))
    await tb.drain()

    # the model's ages, from the frame stamps
    last = {}
    across = 0
    ages = []
    for message in tb.board.order:
        if message.seq < 0x100 or not message.mapped:
            continue
        stamp = message.stamp & 0xFFFF_FFFF
        if message.slot in last:
            ages.append((stamp - last[message.slot]) & 0xFFFF_FFFF)
            across += stamp < last[message.slot]
        last[message.slot] = stamp
    tb.log.info("%d ages, %d across the wrap, largest %d ns", len(ages), across, max(ages))
    assert across, "setup: no slot update straddles the wrap"
    assert max(ages) < AGE_PINNED, "setup: an age beyond the pinned range"
    candidates = sum(message.candidate for message in tb.board.order)
    assert len(tb.board.triggers) == candidates, f"{len(tb.board.triggers)} of {candidates}"
    await tb.finish()


# ============================================================================
# A reset in mid-run clears the map, the slot state and the registers
# ============================================================================
RESET_KEYS = [0x006A_0000 + index for index in range(3)]
RESET_SLOTS = [21, 22, 23]
RESET_VALUES = [(p.OFG_REG_ENGINE, 0), (p.OFG_REG_BANKS, 0), (p.OFG_REG_IRQ_STATUS, 0),
                (p.OFG_REG_IRQ_MASK, 0), (p.OFG_REG_CREDIT, 16), (p.OFG_REG_STATUS_CNT, 0),
                (p.OFG_REG_FEED, 0x0004_0010), (p.OFG_REG_UDP_PORT, 0), (p.OFG_REG_VLAN, 3),
                (p.OFG_REG_GROUP_EN, 0), (p.OFG_REG_GROUP0, 0), (p.OFG_REG_LOG_CTRL, 0)]


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_reset_clears_map_state_and_registers(dut):
    tb = Testbench(dut, seed=2110, watchdog=150_000)
    await tb.start()
    rng = random.Random(2110)
    types = state_types()[:1]
    quantizers = state_quantizers()
    shell = make_profile(None, types, quantizers, ewma_k=WIDE_EWMA_K)
    seq = 0x100

    def frame(keys):
        nonlocal seq
        quotes = [(0, key, rng.choice(WIDE_PRICES), rng.choice(WIDE_SIZES)) for key in keys]
        data = state_frame(tb, shell, seq, quotes)
        seq += len(quotes)
        return ("send", data)

    # State is built before the reset. After it one key is mapped again onto its
    # old slot without reset_state, one onto a new slot, and one not at all.
    before = [("map", key, slot, index + 1) for index, (key, slot) in
              enumerate(zip(RESET_KEYS, RESET_SLOTS))]
    before += [frame(RESET_KEYS * 4), frame(RESET_KEYS * 3)]
    after = [("map", RESET_KEYS[0], RESET_SLOTS[0], 1, True, False),
             ("map", RESET_KEYS[1], 40, 2, True, False),
             frame(RESET_KEYS * 4)]
    values = planned_values(tb, types, quantizers, WIDE_EWMA_K, before)
    for feature, items in planned_values(tb, types, quantizers, WIDE_EWMA_K, after).items():
        values.setdefault(feature, []).extend(items)
    profile = make_profile(probe_ensemble(0, 2110, values), types, quantizers,
                           ewma_k=WIDE_EWMA_K)
    await tb.load(0, profile)
    await open_groups(tb, [1, 2, 3])
    await tb.commit(0)
    await run_steps(tb, before)
    await tb.check_deferred()
    assert len(tb.board.triggers) == 21, f"{len(tb.board.triggers)} triggers before the reset"
    await tb.finish()

    # leave a bank armed, a halt, interrupt causes and other receive settings behind
    await tb.load(1, profile)
    await tb.commit(1, at_seq=0x4000_0000)
    await tb.write(p.OFG_REG_IRQ_MASK, 0x7F)
    await tb.write(p.OFG_REG_FEED, 0x0208_0414)
    await tb.write(p.OFG_REG_VLAN, 1)
    await tb.halt()
    engine, _resp = await tb.read(p.OFG_REG_ENGINE)
    assert engine & 0b1011 == 0b1011, f"setup: ENGINE {engine:#x} before the reset"

    # every register at its reset value, every counter at 0
    await tb.reset()
    released = tb.cycle - 4
    wrong = []
    for address, value in RESET_VALUES:
        seen, _resp = await tb.read(address)
        if seen != value:
            wrong.append(f"{address:#06x}: {seen:#x}, reset value {value:#x}")
    counters = await read_counters(tb, [0, 7, 8, 16, 24, 38, 42])
    wrong += [f"counter {index}: {value}" for index, value in counters.items() if value]
    assert not wrong, "after reset: " + ", ".join(wrong)

    # the map and the slot state come back empty
    await until_cycle(tb, released + RESET_WALK + 64)
    await tb.configure()
    await tb.load(0, profile)
    await open_groups(tb, [1, 2])
    await tb.commit(0)
    await run_steps(tb, after)
    await tb.check_deferred()
    slots = sorted({entry.trigger.slot for entry in tb.board.triggers.values()})
    assert slots == [RESET_SLOTS[0], 40], f"triggers from slots {slots} after the reset"
    assert len(tb.board.triggers) == 8, f"{len(tb.board.triggers)} triggers after the reset"
    await tb.finish()


# ============================================================================
# Manager read and stream port rules
# ============================================================================
PORT_KEYS = [0x006B_0000 + index for index in range(4)]
PORT_READ_LIMIT = 16
PORT_STALL = 400
PAGE = 4096
BEAT_BYTES = 16


class PortRules:
    """Reads on m_axi and beats on m_axis against the port rules, every cycle."""

    def __init__(self, tb):
        self.tb = tb
        self.errors = []
        self.reads = 0
        self.outstanding = 0
        self.most = 0
        self.beats = 0
        self.task = cocotb.start_soon(self._run())

    def _bit(self, name):
        value = getattr(self.tb.dut, name).value
        return int(value) if value.is_resolvable else 0

    def error(self, text):
        if len(self.errors) < 10:
            self.errors.append(f"cycle {self.tb.cycle}: {text}")

    async def _run(self):
        dut = self.tb.dut
        while True:
            await RisingEdge(dut.clk)
            if self._bit("m_axi_arvalid") and self._bit("m_axi_arready"):
                address = int(dut.m_axi_araddr.value)
                length = int(dut.m_axi_arlen.value) + 1
                size = int(dut.m_axi_arsize.value)
                burst = int(dut.m_axi_arburst.value)
                if size != 4 or burst != 1:
                    self.error(f"read at {address:#x}: arsize {size}, arburst {burst}")
                if address % PAGE + length * BEAT_BYTES > PAGE:
                    self.error(f"read at {address:#x} of {length} beats crosses 4 KB")
                self.reads += 1
                self.outstanding += 1
            if self._bit("m_axi_rvalid") and self._bit("m_axi_rready") and self._bit("m_axi_rlast"):
                self.outstanding -= 1
            self.most = max(self.most, self.outstanding)
            if self.outstanding > PORT_READ_LIMIT:
                self.error(f"{self.outstanding} reads in flight")
            if self._bit("m_axis_tvalid") and self._bit("m_axis_tready"):
                self.beats += 1
                if not self._bit("m_axis_tlast"):
                    self.error("stream beat with tlast 0")


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_manager_and_stream_port_rules(dut):
    tb = Testbench(dut, seed=2111, strict=False, watchdog=150_000)
    await tb.start()
    rules = PortRules(tb)
    profile = all_buy_profile(2, seed=2111)
    second = all_buy_profile(1, seed=2112)

    # images placed off the 4 KB grid, the first with read data held back
    for bank, item, offset, hold in ((0, profile, 0xF10, True), (1, second, 0x1FF0, False)):
        image, _placement = build_image(item)
        expected = tb.model.load(bank, image)
        if hold:
            tb.ram.read_if.ar_channel.queue_occupancy_limit = PORT_READ_LIMIT
            tb.ram.read_if.r_channel.pause = True
        address = IMAGE_BASE + 0x40_0000 * (bank + 1) + offset
        load = cocotb.start_soon(load_expect(tb, bank, image, expected, address=address))
        if hold:
            await ClockCycles(dut.clk, PORT_STALL)
            tb.ram.read_if.r_channel.pause = False
        await load

    # Triggers from both banks go to a throttled sink. A decision that meets a
    # trigger waiting for tready is suppressed as output busy.
    await map_keys(tb, PORT_KEYS)
    before = await read_counters(tb, [21])
    tb.sink.set_pause_generator(iter(lambda: tb.rng.random() < 0.4, None))
    seq = 0x100
    for bank, item in ((0, profile), (1, second)):
        await tb.commit(bank)
        for _ in range(3):
            tb.send(tb.datagram(seq, tb.bodies(item, PORT_KEYS * 3)))
            seq += 3 * len(PORT_KEYS)
        await tb.drain()
        await tb.check_deferred()
    tb.sink.clear_pause_generator()
    busy = counter_delta(before, await read_counters(tb, [21]))[21]
    candidates = sum(message.candidate for message in tb.board.order)
    assert len(tb.board.triggers) + busy == candidates, \
        f"{len(tb.board.triggers)} triggers and {busy} output busy for {candidates} candidates"
    tb.log.info("%d read bursts, at most %d in flight, %d stream beats", rules.reads, rules.most,
                rules.beats)
    assert not rules.errors, "; ".join(rules.errors)
    assert rules.most == PORT_READ_LIMIT, f"setup: at most {rules.most} reads in flight"
    assert rules.beats == len(tb.records) > 0
    await tb.finish()
