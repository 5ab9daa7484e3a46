# ============================================================================
# test_msg_long_tail.py
# Frame status arriving long after the last decision
# ============================================================================

import cocotb

from ofgmodel import params as p
from ofgmodel.feed import build_payload
from ofgmodel.frames import udp_frame, with_fcs
from ofgmodel.profiles import all_buy_profile
from ofgtb import Testbench
from tbx_host import counter_delta, describe, engine_light, read_counters

KEYS = [0x0080_0000 + index for index in range(4)]
FIELDS_END = 25
TAIL_BODY = 200
FRAMES = 66


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_fcs_after_last_decision(dut):
    tb = Testbench(dut, seed=421)
    await tb.start()
    profile = all_buy_profile(2, seed=421, length=FIELDS_END)
    last_byte = max(entry.last_byte for message_type in profile.types if message_type
                    for entry in message_type.entries if entry.kind == 1)
    assert last_byte < FIELDS_END
    await engine_light(tb, profile, KEYS)
    rx = tb.model.rx
    before = await read_counters(tb, [1, 16, 22, 23])

    # the last message carries 175 bytes after its last field, or a zero prefix does
    seq = 0x100
    for index in range(FRAMES):
        key = KEYS[index % len(KEYS)]
        if index % 3 == 2:
            bodies = tb.bodies(profile, [key], length=32)
            payload = build_payload(seq, bodies, tb.model.feed, tail=bytes(2) + bytes(176))
        else:
            bodies = tb.bodies(profile, [key], length=TAIL_BODY)
            payload = build_payload(seq, bodies, tb.model.feed)
        frame = with_fcs(udp_frame(payload, rx), corrupt=index % 2 == 1)
        tb.send(frame)
        seq += 1
    await tb.drain()
    delta = counter_delta(before, await read_counters(tb, [1, 16, 22, 23]))
    tb.log.info("counters: %s", describe(delta))

    # one trigger per frame, each closed once by the record its FCS calls for
    assert len(tb.board.triggers) == FRAMES, f"{len(tb.board.triggers)} triggers, {FRAMES} frames"
    assert tb.board.cancels == FRAMES // 2, f"{tb.board.cancels} cancels"
    assert tb.board.confirms == FRAMES - FRAMES // 2, f"{tb.board.confirms} confirms"
    assert delta[22] == 0, f"{delta[22]} triggers suppressed with the table full"
    assert delta[23] == FRAMES // 2, f"cancel counter {delta[23]}"
    cancel_records = [record for record in tb.records if record.kind == p.OFG_REC_CANCEL]
    assert len(cancel_records) == FRAMES // 2

    # the case only bites if the trigger leaves before the frame ends
    late = {"long body": 0, "zero prefix": 0}
    for entry in tb.board.triggers.values():
        kind = "zero prefix" if (entry.trigger.seq - 0x100) % 3 == 2 else "long body"
        margin = tb.timings[entry.trigger.stamp].end_cycle - entry.trigger.valid_cycle
        late[kind] += margin <= 0
    tb.log.info("triggers at or after their frame's /T/: %s", late)
    assert not any(late.values()), f"triggers waited for the frame end: {late}"
    await tb.finish()
