# ============================================================================
# test_rx_admission.py
# Whole-datagram admission when the payload FIFO backs up
# ============================================================================

import cocotb

from ofgmodel.ensemble import random_ensemble
from ofgmodel.feed import FeedConfig, build_payload
from ofgmodel.frames import udp_frame, with_fcs
from ofgtb import Testbench
from tbx_host import counter_delta, describe, engine_light, read_counters
from tbx_profiles import make_profile, tiny_types

KEYS = [0x0020_0000 + index for index in range(4)]
UNMAPPED = 0x0BAD_0001
DATAGRAMS = 8
PAYLOAD = 1472
MARKED = (0, 100, 200)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_admission_drops_whole_datagrams(dut):
    tb = Testbench(dut, seed=311, strict=False)
    tb.model.feed = FeedConfig(header_length=4, seq_offset=0, seq_width=4, type_offset=0)
    await tb.start()
    message_type = tiny_types()
    profile = make_profile(random_ensemble(3, 311, [0, 1, 2, 3]), [message_type])
    await engine_light(tb, profile, KEYS)

    # seven-byte messages arrive about one per cycle, far faster than contexts retire
    before = await read_counters(tb)
    seq = 0x10_0000
    count = (PAYLOAD - 4) // 7
    for datagram in range(DATAGRAMS):
        bodies = []
        for index in range(count):
            key = KEYS[datagram % len(KEYS)] if index in MARKED else UNMAPPED
            bodies.append(bytes([message_type.code]) + key.to_bytes(4, "big"))
        payload = build_payload(seq, bodies, tb.model.feed)
        payload += bytes(PAYLOAD - len(payload))
        tb.send(with_fcs(udp_frame(payload, tb.model.rx)))
        seq += count
    await tb.drain()
    delta = counter_delta(before, await read_counters(tb))
    tb.log.info("counters: %s", describe(delta))

    # every datagram shows all of its marked triggers or none
    assert delta[21] == delta[22] == 0, f"triggers suppressed: {describe(delta)}"
    complete = 0
    for result in tb.frame_results:
        marked = [message for message in result.messages if message.candidate]
        seen = [message for message in marked if message.key in tb.board.triggers]
        assert len(marked) == len(MARKED), f"frame {result.frame}: {len(marked)} marked"
        assert len(seen) in (0, len(marked)), \
            f"frame {result.frame}: {len(seen)} of {len(marked)} triggers, partial admission"
        complete += len(seen) == len(marked)
    tb.log.info("%d of %d datagrams evaluated", complete, DATAGRAMS)
    assert delta[0] == DATAGRAMS, f"frame counter {delta[0]}"
    assert delta[6] + delta[7] == DATAGRAMS, describe(delta)
    assert delta[6] >= 1, "no datagram dropped, the FIFO never filled"
    assert delta[7] == complete, f"admitted counter {delta[7]}, evaluated {complete}"
    await tb.finish()
