# ============================================================================
# test_throughput.py
# Line rate of 32-byte messages in 1,500-byte datagrams, 128 trees
# ============================================================================

import cocotb

from ofgmodel.feed import FeedConfig, build_payload
from ofgmodel.frames import PREAMBLE, udp_frame, with_fcs
from ofgmodel.image import build_image
from ofgmodel.profiles import throughput_profile
from ofgtb import Testbench
from tbx_host import (counter_delta, describe, engine_light, frame_summary, measure,
                      read_counters)
from tbx_profiles import landed_features
from tbx_replay import FrameLog

KEYS = [0x00F0_0000 + index for index in range(16)]
DATAGRAMS = 16
MESSAGES = 42
PAYLOAD = 1472
HEADER = 20
IFG = 12


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_line_rate_no_drops(dut):
    tb = Testbench(dut, seed=531)
    tb.model.feed = FeedConfig(header_length=HEADER)
    await tb.start()
    profile = throughput_profile(seed=531)
    _image, placement = build_image(profile)
    landed = {len(landed_features(message_type)) for message_type in profile.types if message_type}
    rows = max(placement.rows_per_bank(profile.ensemble.used_features()))
    tb.log.info("landed features per message %s, rows per lane bank %d", landed, rows)
    assert landed == {16} and rows <= 4, "setup: profile outside the throughput budget"
    await engine_light(tb, profile, KEYS)
    before = await read_counters(tb)
    log = FrameLog(tb)

    # all datagrams queued at once: the source sends them with the minimum gap
    seq = 0x1000
    for _ in range(DATAGRAMS):
        keys = [tb.rng.choice(KEYS) for _ in range(MESSAGES)]
        payload = build_payload(seq, tb.bodies(profile, keys), tb.model.feed)
        payload += bytes(PAYLOAD - len(payload))
        tb.send(with_fcs(udp_frame(payload, tb.model.rx)))
        seq += MESSAGES
    await tb.drain()
    delta = counter_delta(before, await read_counters(tb))
    tb.log.info("counters: %s", describe(delta))
    for line in frame_summary(tb):
        tb.log.info("%s", line)
    dropped = log.judge_without_drops()

    starts = sorted(timing.start_cycle for _result, timing in tb.board.frames.values())
    wire = (starts[-1] - starts[0]) / (len(starts) - 1)
    triggers = sorted(entry.trigger.valid_cycle for entry in tb.board.triggers.values())
    messages = DATAGRAMS * MESSAGES
    evaluated = (triggers[-1] - triggers[0]) / (len(triggers) - 1)
    arrival = wire / MESSAGES
    worst = max(latency for latency, _message in tb.board.latencies)
    bytes_on_wire = len(PREAMBLE) + 1518 + IFG
    measure(tb, "throughput", messages=messages, datagrams=DATAGRAMS,
            cycles_per_datagram=f"{wire:.1f}", expected_cycles=f"{bytes_on_wire / 8:.2f}",
            cycles_per_message_arriving=f"{arrival:.2f}",
            cycles_per_message_decided=f"{evaluated:.2f}", admit_drops=delta[6],
            worst_latency=worst)
    assert delta[6] == dropped, f"admission counter {delta[6]}, datagrams without triggers {dropped}"
    assert delta[6] == 0, f"{delta[6]} datagrams dropped by admission"
    assert delta[7] == DATAGRAMS, f"{delta[7]} datagrams admitted of {DATAGRAMS}"
    assert len(tb.board.triggers) == messages, f"{len(tb.board.triggers)} of {messages} decided"
    assert evaluated <= arrival + 0.05, \
        f"decisions every {evaluated:.2f} cycles, messages arrive every {arrival:.2f}"
    await tb.finish()
