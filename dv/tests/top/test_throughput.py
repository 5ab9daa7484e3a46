# ============================================================================
# test_throughput.py
# Line rate of short messages, largest profiles
# ============================================================================

import cocotb

from ofgmodel.feed import FeedConfig, build_payload
from ofgmodel.frames import PREAMBLE, udp_frame, with_fcs
from ofgmodel.image import build_image
from ofgmodel.profiles import (byte_fields_profile, throughput_profile, wide_depth4_profile,
                               wide_depth6_profile, wide_depth7_profile)
from ofgtb import Testbench
from tbx_host import (COUNTER_NAMES, counter_delta, describe, engine_light, frame_summary, measure,
                      read_counters)
from tbx_profiles import landed_features

KEYS = [0x00F0_0000 + index for index in range(16)]
BYTE_KEYS = [0x11 + 7 * index for index in range(16)]
DATAGRAMS = 16
PAYLOAD = 1472
HEADER = 20
IFG = 12
RETIRED = 24
BUY = 29
COUNTERS = sorted(COUNTER_NAMES) + [RETIRED, BUY]


async def line_rate(tb, profile, keys, datagrams, length, name, **setup):
    """Back-to-back 1,500-byte datagrams of back-to-back messages, every one
    deciding buy; checks no drop, a trigger per message and the pace."""
    await engine_light(tb, profile, keys)
    before = await read_counters(tb, COUNTERS)
    per_datagram = (PAYLOAD - HEADER) // (length + 2)

    # all datagrams queued at once: the source sends them with the minimum gap
    seq = 0x1000
    for _ in range(datagrams):
        chosen = [tb.rng.choice(keys) for _ in range(per_datagram)]
        payload = build_payload(seq, tb.bodies(profile, chosen, length=length), tb.model.feed)
        payload += bytes(PAYLOAD - len(payload))
        tb.send(with_fcs(udp_frame(payload, tb.model.rx)))
        seq += per_datagram
    await tb.drain()
    delta = counter_delta(before, await read_counters(tb, COUNTERS))
    tb.log.info("counters: %s", describe(delta))
    for line in frame_summary(tb):
        tb.log.info("%s", line)

    starts = sorted(timing.start_cycle for _result, timing in tb.board.frames.values())
    wire = (starts[-1] - starts[0]) / (len(starts) - 1)
    triggers = sorted(entry.trigger.valid_cycle for entry in tb.board.triggers.values())
    messages = datagrams * per_datagram
    evaluated = (triggers[-1] - triggers[0]) / max(1, len(triggers) - 1)
    arrival = wire / per_datagram
    worst = max((latency for latency, _message in tb.board.latencies), default=None)
    bytes_on_wire = len(PREAMBLE) + 1518 + IFG
    measure(tb, "throughput", profile=name, messages=messages, datagrams=datagrams,
            cycles_per_datagram=f"{wire:.1f}", expected_cycles=f"{bytes_on_wire / 8:.2f}",
            cycles_per_message_arriving=f"{arrival:.2f}",
            cycles_per_message_decided=f"{evaluated:.2f}", admit_drops=delta[6],
            worst_latency=worst, **setup)
    assert delta[6] == 0, f"{delta[6]} datagrams dropped by admission"
    assert delta[7] == datagrams, f"{delta[7]} datagrams admitted of {datagrams}"
    assert len(tb.board.triggers) == messages, f"{len(tb.board.triggers)} of {messages} decided"
    assert delta[RETIRED] == delta[BUY] == messages, \
        f"retired {delta[RETIRED]}, buy {delta[BUY]}, messages {messages}"
    assert evaluated <= arrival + 0.05, \
        f"decisions every {evaluated:.2f} cycles, messages arrive every {arrival:.2f}"
    await tb.finish()


def lane_load(profile):
    _image, placement = build_image(profile)
    return placement.lane_load(profile.ensemble.used_features())


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_line_rate_no_drops(dut):
    tb = Testbench(dut, seed=531)
    tb.model.feed = FeedConfig(header_length=HEADER)
    await tb.start()
    profile = throughput_profile(seed=531)
    landed = {len(landed_features(message_type)) for message_type in profile.types if message_type}
    load = lane_load(profile)
    tb.log.info("landed features per message %s, records per lane %d", landed, load)
    assert landed == {16} and load <= 4, "setup: profile outside the throughput budget"
    await line_rate(tb, profile, KEYS, DATAGRAMS, 32, "depth4_16_features")


# ============================================================================
# Largest profiles: 32 driving features, templates of 32 entries
# ============================================================================
async def largest(dut, seed, make, name):
    tb = Testbench(dut, seed=seed)
    tb.model.feed = FeedConfig(header_length=HEADER)
    await tb.start()
    profile = make(seed=seed)
    _image, placement = build_image(profile)
    driving = {feature for feature, _group in placement.directory}
    entries = {len(message_type.entries) for message_type in profile.types if message_type}
    nodes = sum((1 << tree.depth) - 1 for tree in profile.ensemble.trees)
    tb.log.info("%s: %d trees, %d nodes, %d driving features, template entries %s", name,
                len(profile.ensemble.trees), nodes, len(driving), entries)
    assert len(driving) == 32 and entries == {32}, "setup: not a largest profile"
    await line_rate(tb, profile, BYTE_KEYS, 12, 32, name, nodes=nodes)


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_line_rate_depth4_32_features(dut):
    await largest(dut, 533, wide_depth4_profile, "depth4_32_features")


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_line_rate_depth7_nine_node_runs(dut):
    await largest(dut, 534, wide_depth7_profile, "depth7_nine_node_runs")


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_line_rate_depth6_short_runs(dut):
    await largest(dut, 535, wide_depth6_profile, "depth6_short_runs")


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_line_rate_32_byte_fields(dut):
    tb = Testbench(dut, seed=536)
    tb.model.feed = FeedConfig(header_length=HEADER)
    await tb.start()
    profile = byte_fields_profile(0, seed=536)
    entries = {len(message_type.entries) for message_type in profile.types if message_type}
    assert entries == {32}
    await line_rate(tb, profile, BYTE_KEYS, 12, 33, "depth4_32_one_byte_fields")
