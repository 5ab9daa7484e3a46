# ============================================================================
# test_spec_audit_input.py
# Receive, framing and early-refusal rules at the ports
# ============================================================================

import cocotb
from cocotb.triggers import ClockCycles
from cocotbext.eth import XgmiiFrame

from ofgmodel import params as p
from ofgmodel.ensemble import random_ensemble
from ofgmodel.frames import PREAMBLE, received, udp_frame, with_fcs
from ofgmodel.feed import build_payload
from ofgmodel.profile import ROLE_PRICE, MessageType, field_entry
from ofgmodel.profiles import all_buy_profile
from ofgtb import XGMII_START, PendingFrame, Testbench
from tbx_frames import XGMII_ERROR, payload_offset, send_with_controls
from tbx_host import engine_light, first_switch
from tbx_profiles import make_profile, tiny_types
from test_log import LOG_BASE, LogHost, check_records

STAMP_MASK = (1 << 39) - 1
CYCLE_MASK = 0xFFFF_FFFF


def body_offsets(feed, bodies):
    """Payload offset of each length prefix."""
    offsets = []
    position = feed.header_length
    for body in bodies:
        offsets.append(position)
        position += 2 + len(body)
    return offsets


# ============================================================================
# Error character as a frame byte
# ============================================================================
ERROR_KEYS = [0xFE00_3A01, 0x0000_3AFE, 0x0031_FE02, 0x0031_0003]
ERROR_BODY = 32
ERROR_PREFIX_BODY = 0xFE


def error_profile(seed):
    """Two tiny types, the second coded 0xFE, over the same features."""
    types = [tiny_types(code=0x61), tiny_types(code=XGMII_ERROR)]
    return make_profile(random_ensemble(3, seed, [0, 1, 2, 3]), types)


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_error_character_as_frame_byte(dut):
    """An /E/ stays in the frame as one byte of value 0xFE (Interface
    Specification, section 4.1). It is sent on a key byte of a mapped key
    whose byte is 0xFE, on a type byte where the type table holds 0xFE, and on
    the low byte of a length prefix of 254. Each message must be framed,
    typed and mapped as if the byte had arrived as data, and every trigger of
    the bad frame gets a cancel."""
    tb = Testbench(dut, seed=9201, watchdog=200_000)
    await tb.start()
    profile = error_profile(9201)
    await engine_light(tb, profile, ERROR_KEYS)
    await first_switch(tb, profile, ERROR_KEYS)
    feed = tb.model.feed
    rx = tb.model.rx
    seq = 0x9200

    # key bytes, type byte and prefix byte, one case a frame and then all together
    cases = [
        ("first key byte", 0, ERROR_KEYS[0], ERROR_BODY, lambda body_at: body_at + 1),
        ("last key byte", 0, ERROR_KEYS[1], ERROR_BODY, lambda body_at: body_at + 4),
        ("inner key byte", 0, ERROR_KEYS[2], ERROR_BODY, lambda body_at: body_at + 3),
        ("type byte", 1, ERROR_KEYS[3], ERROR_BODY, lambda body_at: body_at),
        ("prefix byte", 0, ERROR_KEYS[3], ERROR_PREFIX_BODY, lambda body_at: body_at - 1),
    ]
    plans = [[case] for case in cases] + [cases]
    for round_index, plan in enumerate(plans):
        bodies = []
        marked = []
        for _name, type_index, key, length, place in plan:
            bodies += tb.bodies(profile, [ERROR_KEYS[3]], length=ERROR_BODY, types=[0])
            marked.append(len(bodies))
            bodies += tb.bodies(profile, [key], length=length, types=[type_index])
        bodies += tb.bodies(profile, [ERROR_KEYS[1]], length=ERROR_BODY, types=[0])
        frame = udp_frame(build_payload(seq, bodies, feed), rx)
        start = payload_offset(frame)
        prefixes = body_offsets(feed, bodies)
        controls = {}
        for index, (_name, _type, _key, _length, place) in zip(marked, plan):
            controls[start + place(prefixes[index] + 2)] = XGMII_ERROR
        names = ", ".join(case[0] for case in plan)
        send_with_controls(tb, frame, controls, lane4=round_index % 2 == 1, note=names)
        seq += len(bodies)
        tb.send(tb.datagram(seq, tb.bodies(profile, ERROR_KEYS[:2], types=[0])))
        seq += 2
    await tb.drain()
    await tb.check_deferred()

    # the 0xFE keys must have been mapped, so their slots triggered
    slots = {entry.trigger.slot for entry in tb.board.triggers.values()}
    wanted = {ERROR_KEYS.index(key) + 1 for key in ERROR_KEYS}
    assert wanted <= slots, f"triggers from slots {sorted(slots)}, expected {sorted(wanted)}"
    await tb.finish()


# ============================================================================
# Start character inside a frame
# ============================================================================
RESTART_KEYS = [0x00D2_0000 + index for index in range(4)]
RESTART_MESSAGES = 8


def restarted(first, cut, second):
    """One source frame: first up to cut, then /S/ and the second frame.

    The start lane of the source frame is 0 or 4, so a cut at a multiple of
    four bytes puts the inner /S/ in lane 0 or 4 as well.
    """
    data = bytearray(PREAMBLE + first[:cut])
    control = [0] * len(data)
    data += bytes([XGMII_START]) + PREAMBLE[1:] + second
    control += [1] + [0] * (len(PREAMBLE) - 1) + [0] * len(second)
    return XgmiiFrame(bytes(data), control)


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_start_inside_frame(dut):
    """A /S/ in lane 0 or lane 4 inside a frame ends that frame as a bad one
    at that character and starts the next frame in the same word, which is
    received like any other (Interface Specification, section 4.1). The cut
    falls in the UDP header, in the feed header, inside a message and on a
    length prefix, from both start lanes. Messages of the cut frame follow
    the model and their triggers are cancelled, and every message of the
    second frame is confirmed."""
    tb = Testbench(dut, seed=9202, watchdog=300_000)
    await tb.start()
    profile = all_buy_profile(2, seed=9202)
    await engine_light(tb, profile, RESTART_KEYS)
    await first_switch(tb, profile, RESTART_KEYS)
    feed = tb.model.feed
    seq = 0x9300

    confirmed = []
    for lane4 in (False, True):
        for where in ("udp header", "feed header", "message", "prefix"):
            bodies = tb.bodies(profile, [tb.rng.choice(RESTART_KEYS)
                                         for _ in range(RESTART_MESSAGES)])
            first = tb.datagram(seq, bodies)
            seq += RESTART_MESSAGES
            start = payload_offset(first)
            prefixes = [start + offset for offset in body_offsets(feed, bodies)]
            cut = {"udp header": start - 4,
                   "feed header": start + 8,
                   "message": prefixes[5] + 16,
                   "prefix": prefixes[6]}[where]
            cut -= (len(PREAMBLE) + cut) % 4
            second = tb.datagram(seq, tb.bodies(profile, RESTART_KEYS[:3]))
            seq += 3
            taken, error = received(first, {cut: XGMII_START})
            assert error and len(taken) == cut, "setup: cut frame"
            tb.pending += [PendingFrame(taken, True, f"cut at {where}"), PendingFrame(second)]
            tb.xgmii.force_offset_start = lane4
            tb.xgmii.send_nowait(restarted(first, cut, second))
            confirmed.append(seq - 1)
            await tb.traffic_idle(100)
    await tb.drain()
    await tb.check_deferred()

    starts = sorted(timing.start_cycle for _result, timing in tb.board.frames.values())
    assert len(starts) == 1 + 16, f"{len(starts)} frames seen, expected 17"
    closed = {entry.trigger.seq: entry.closed.kind for entry in tb.board.triggers.values()
              if entry.closed is not None}
    for last in confirmed:
        kind = closed.get(last)
        assert kind == p.OFG_REC_CONFIRM, \
            f"last message of a second frame (seq {last:#x}) closed by {kind}"
    await tb.finish()


# ============================================================================
# Messages refused at their start are decided before their end
# ============================================================================
REFUSE_KEYS = [0x00D3_0000 + index for index in range(4)]
REFUSE_LONG = 600
REFUSE_PRESENT = 400
REFUSE_CLAIMED = 1000
REFUSE_PRICE_AT = 700
UNUSED_CODE = 0x7C
DECISION_MARGIN = 8
RESET_WALK = 4096


def refuse_profile(seed):
    """Type 0 is tiny. Type 1 carries a price at byte 700, so a message of
    type 1 shorter than 708 bytes is refused by the field check."""
    plain = tiny_types(code=0x61)
    far = tiny_types(code=0x62)
    far = MessageType(far.code, far.entries + [field_entry(REFUSE_PRICE_AT, 8, land=False,
                                                           role=ROLE_PRICE)])
    return make_profile(random_ensemble(3, seed, [0, 1, 2, 3]), [plain, far])


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_refusal_decided_before_message_end(dut):
    """A message without an active bank, of unknown type or refused by a
    check is decided none once the check has fixed the outcome, which can be
    before its last byte arrives (Interface Specification, section 6.3).
    Each case is a message of several hundred bytes, so a decision held to
    the message end shows in the decision cycle of its log record."""
    tb = Testbench(dut, seed=9203, watchdog=300_000)
    await tb.start()
    host = LogHost(tb, LOG_BASE, 64)
    await host.start()
    profile = refuse_profile(9203)
    feed = tb.model.feed
    seq = 0x9400
    long_messages = {}

    def send(case, bodies, long_index, lengths=None):
        nonlocal seq
        payload = build_payload(seq, bodies, feed, lengths=lengths)
        tb.send(with_fcs(udp_frame(payload, tb.model.rx)), note=case)
        long_messages[seq + long_index] = (case, len(bodies[long_index]))
        seq += len(bodies)

    def short(key):
        return tb.bodies(profile, [key], length=32, types=[0])[0]

    # no active bank, sent once the reset walk no longer holds the framer
    await ClockCycles(dut.clk, max(0, RESET_WALK + 64 - tb.cycle))
    long_body = tb.bodies(profile, [REFUSE_KEYS[0]], length=REFUSE_LONG, types=[0])[0]
    send("no model", [long_body, short(REFUSE_KEYS[1])], 0)
    await tb.drain(100)

    await engine_light(tb, profile, REFUSE_KEYS)
    await first_switch(tb, profile, REFUSE_KEYS)

    # unknown type
    unknown = bytearray(tb.bodies(profile, [REFUSE_KEYS[0]], length=REFUSE_LONG, types=[0])[0])
    unknown[feed.type_offset] = UNUSED_CODE
    send("unknown", [short(REFUSE_KEYS[1]), bytes(unknown), short(REFUSE_KEYS[2])], 1)

    # template field past L
    far = tb.bodies(profile, [REFUSE_KEYS[1]], length=REFUSE_LONG, types=[1])[0]
    send("field past length", [short(REFUSE_KEYS[2]), far, short(REFUSE_KEYS[3])], 1)

    # length past the UDP payload, which ends 400 bytes into the body
    overrun = tb.bodies(profile, [REFUSE_KEYS[2]], length=REFUSE_PRESENT, types=[0])[0]
    send("length past payload", [short(REFUSE_KEYS[3]), overrun], 1,
         lengths=[None, REFUSE_CLAIMED])
    await tb.drain()
    await tb.check_deferred()
    await host.collect()
    check_records(tb, host, tb.board.order[host.first:])

    wrong = []
    records = {record.seq: record for record, _phase in host.records}
    messages = {message.seq: message for message in tb.board.order}
    for message_seq, (case, present) in long_messages.items():
        record = records.get(message_seq)
        message = messages.get(message_seq)
        if record is None or message is None:
            wrong.append(f"{case}: record {record is not None}, message {message is not None}")
            continue
        result, timing = tb.board.frames[message.stamp & STAMP_MASK]
        last_byte = len(PREAMBLE) + result.payload_at + message.body_at + present - 1
        last_cycle = timing.start_cycle + (timing.lane + last_byte) // 8
        decided = (record.cycle - host.cycle_offset) & CYCLE_MASK
        tb.log.info("%s: decided in cycle %d, last body byte in cycle %d", case, decided,
                    last_cycle)
        if record.decision != p.OFG_DEC_NONE:
            wrong.append(f"{case}: decision {record.decision}")
        if decided >= last_cycle - DECISION_MARGIN:
            wrong.append(f"{case}: decided in cycle {decided}, last body byte in cycle "
                         f"{last_cycle}")
    for line in wrong:
        tb.log.error(line)
    assert not wrong, f"{len(wrong)} faults, first: {wrong[0]}"
    await tb.finish()
