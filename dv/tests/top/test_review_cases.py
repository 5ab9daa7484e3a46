# ============================================================================
# test_review_cases.py
# Design review cases completed at the block ports
# ============================================================================

import cocotb
from cocotb.triggers import ClockCycles

from ofgmodel import params as p
from ofgmodel.canary import VECTOR_BYTES, spoil
from ofgmodel.ensemble import dealt_ensemble, even_deal, shape_group_nodes
from ofgmodel.feed import FeedConfig, build_body, build_payload
from ofgmodel.frames import udp_frame, with_fcs
from ofgmodel.image import build_image
from ofgmodel.profile import ROLE_PRICE, MessageType, derived_entry, field_entry
from ofgmodel.profiles import BUY_ALWAYS, BYTE_QUANTIZER, KEY_FEATURE, SELL_NEVER, standard_profile
from ofgmodel.vectors import random_quote
from ofgtb import Testbench
from tbx_host import (Ports, SlowReads, canary_command, check_canary_registers, commit_command,
                      counter_delta, describe, engine_light, expect_written, first_switch,
                      latency_limit, load_command, measure, post, read_counters,
                      rollback_command)
from tbx_profiles import key_entry, make_profile, tiled_fields
from test_canary_stop import (IMAGE_WINDOW, check_reads_after, datagram, epochs_after, finish,
                              serve, vectors_for)

STAMP_MASK = (1 << 39) - 1
TRIGGER = p.OFG_REC_TRIGGER

# ============================================================================
# Trigger delay after a payload stall
# ============================================================================
STALL_KEYS = [0x00C1_0000 + index for index in range(16)]
UNKNOWN_TYPE = 0x7F
SHORT_KEY = 0x0BAD_C100
SHORT_BYTES = 7
PAYLOAD = 1472
HEADER = 20
LENGTH = 32
DATAGRAMS = 6
STALLED_DATAGRAM = 2
BURST_AFTER = 16
BOUNDARY_CYCLES = 5
ADMIT_DROPS = 6
ADMITTED = 7
BACK_PRESSURE = 14
STALLED = 15
STALL_COUNTERS = [ADMIT_DROPS, ADMITTED, BACK_PRESSURE, STALLED]


def stall_profile(seed):
    """Sixteen landed fields and a constant, and no derived feature, so a
    message scores and resolves the same whenever it arrives."""
    return standard_profile(0, seed, buy=BUY_ALWAYS, sell=SELL_NEVER, types=2, fields=15,
                            derived_count=0, constants=1)


def stall_datagrams(tb, profile, burst):
    """Bodies of maximum-size datagrams of 32-byte messages, each split where
    the burst goes in the stalled datagram."""
    per_datagram = (PAYLOAD - HEADER) // (LENGTH + 2)
    datagrams = []
    for datagram in range(DATAGRAMS):
        count = per_datagram
        split = count
        if datagram == STALLED_DATAGRAM:
            count -= -(-burst * SHORT_BYTES // (LENGTH + 2))
            split = BURST_AFTER
        keys = [tb.rng.choice(STALL_KEYS) for _ in range(count)]
        bodies = tb.bodies(profile, keys, length=LENGTH)
        datagrams.append((bodies[:split], bodies[split:]))
    return datagrams


def stall_frames(tb, datagrams, seq, burst, stall):
    """The stalled datagram carries burst short messages of an unknown type,
    or in their place one unknown-type message of the same length."""
    short = bytes([UNKNOWN_TYPE]) + SHORT_KEY.to_bytes(4, "big")
    filler = tb.unknown_body(burst * SHORT_BYTES - 2)
    frames = []
    for index, (ahead, behind) in enumerate(datagrams):
        bodies = list(ahead)
        if index == STALLED_DATAGRAM:
            bodies += [short] * burst if stall else [filler]
        bodies += behind
        payload = build_payload(seq, bodies, tb.model.feed)
        payload += bytes(PAYLOAD - len(payload))
        frames.append(with_fcs(udp_frame(payload, tb.model.rx)))
        seq += len(bodies)
    return frames


async def stall_run(tb, datagrams, seq, burst, stall):
    """Trigger cycles after the first start character by (datagram, mapped
    message), frame starts and lanes, and the counter increases."""
    known = len(tb.frame_results)
    before = await read_counters(tb, STALL_COUNTERS)
    for frame in stall_frames(tb, datagrams, seq, burst, stall):
        tb.send(frame)
    await tb.drain()
    delta = counter_delta(before, await read_counters(tb, STALL_COUNTERS))
    tb.log.info("stall %s: counters %s", stall, describe(delta))
    assert delta[ADMIT_DROPS] == 0 and delta[ADMITTED] == DATAGRAMS, \
        f"setup: admission {describe(delta)}"

    results = tb.frame_results[known:]
    timings = [tb.timings[result.stamp & STAMP_MASK] for result in results]
    first = timings[0].start_cycle
    starts = [(timing.start_cycle - first, timing.lane) for timing in timings]
    cycles = {}
    for datagram, result in enumerate(results):
        mapped = [message for message in result.messages if message.mapped]
        for position, message in enumerate(mapped):
            entry = tb.board.triggers.get(message.key)
            assert entry is not None, f"seq {message.seq:#x}: no trigger"
            cycles[datagram, position] = entry.trigger.valid_cycle - first
    return cycles, starts, delta


async def stall_case(dut, seed, burst):
    tb = Testbench(dut, seed=seed)
    tb.model.feed = FeedConfig(header_length=HEADER)
    await tb.start()
    profile = stall_profile(seed)
    _image, placement = build_image(profile)
    load = placement.lane_load(profile.ensemble.used_features())
    assert load <= 4, f"setup: {load} records on one lane"
    await engine_light(tb, profile, STALL_KEYS)
    await first_switch(tb, profile, STALL_KEYS)
    datagrams = stall_datagrams(tb, profile, burst)

    # same datagrams without and with the stall
    plain, plain_starts, plain_delta = await stall_run(tb, datagrams, 0x1000, burst, False)
    await ClockCycles(dut.clk, 200)
    stalled, starts, delta = await stall_run(tb, datagrams, 0x2000, burst, True)
    stalls = delta[STALLED]
    assert plain_delta[STALLED] == 0, f"setup: {plain_delta[STALLED]} stall cycles unstalled"
    assert stalls > 0, "setup: the burst did not stall the payload stream"
    assert delta[BACK_PRESSURE] == plain_delta[BACK_PRESSURE] == 0, "setup: back-pressure"
    assert plain_starts == starts, f"setup: frame starts {plain_starts} and {starts} differ"
    assert set(plain) == set(stalled), "setup: triggers differ between the runs"

    # expected delay per trigger
    shift = {place: stalled[place] - plain[place] for place in plain}
    expected = {}
    for datagram, position in shift:
        boundaries = datagram - STALLED_DATAGRAM
        if boundaries < 0 or boundaries == 0 and position < BURST_AFTER:
            expected[datagram, position] = (0, 0)
        elif boundaries == 0:
            expected[datagram, position] = (stalls, stalls)
        else:
            expected[datagram, position] = (0, max(0, stalls - BOUNDARY_CYCLES * boundaries))
    by_datagram = [sorted({shift[place] for place in shift if place[0] == datagram})
                   for datagram in range(DATAGRAMS)]
    measure(tb, "review_stall", burst=burst, stall_cycles=stalls,
            shifts=";".join(",".join(map(str, values)) for values in by_datagram))
    wrong = [(place, shift[place], expected[place]) for place in sorted(shift)
             if not expected[place][0] <= shift[place] <= expected[place][1]]
    assert not wrong, \
        f"{stalls} stall cycles in datagram {STALLED_DATAGRAM}: {len(wrong)} triggers moved " \
        f"outside the bounds, first ((datagram, message), cycles, (least, most)) {wrong[:4]}"
    await tb.finish()


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_stall_delay_short_stall(dut):
    """Six maximum-size datagrams at line rate, sent twice. The second time,
    twelve short messages of an unknown type stall the payload stream inside
    the third datagram, and the first time one unknown-type message of the
    same length stands in their place. Triggers ahead of the stall must not
    move, every trigger behind it in its datagram must move by exactly the
    stall cycles of counter 15, and each frame boundary must take at least
    five cycles off the delay of the datagrams that follow."""
    await stall_case(dut, 2101, 12)


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_stall_delay_long_stall(dut):
    """As the short stall, with forty short messages."""
    await stall_case(dut, 2102, 40)


# ============================================================================
# Derived beat of one message behind the fields of the next
# ============================================================================
BEHIND_KEYS = [0x00C2_0000 + index for index in range(8)]
BEHIND_SHAPE = 2
HEAD_FEATURES = [0, 1, 2, 3]
DERIVED_FEATURES = [4, 5]
DERIVED_SELECTS = [3, 4]
HEAD_AT = 5
PRICE_AT = 28
PRICE_WIDTH = 4
BEHIND_LENGTHS = range(32, 40)
BEHIND_DATAGRAMS = 8
BEHIND_MESSAGES = 24


def behind_type():
    """Four one-byte fields right behind the key, the price in the last four
    bytes of the template, and two derived features that wait for it."""
    head, _end = tiled_fields(HEAD_AT, [dict(width=1, feature=feature)
                                        for feature in HEAD_FEATURES])
    price = field_entry(PRICE_AT, PRICE_WIDTH, feature=KEY_FEATURE, land=False, role=ROLE_PRICE,
                        signed=True)
    derived = [derived_entry(select, feature)
               for select, feature in zip(DERIVED_SELECTS, DERIVED_FEATURES)]
    return MessageType(0x79, [key_entry(1)] + head + [price] + derived)


def behind_profile(seed):
    features = HEAD_FEATURES + DERIVED_FEATURES
    share, rest = divmod(shape_group_nodes(BEHIND_SHAPE), len(features))

    def counts(_group, _rng):
        return {feature: share + (index < rest) for index, feature in enumerate(features)}
    ensemble = dealt_ensemble(BEHIND_SHAPE, seed, even_deal(features, counts),
                              thresholds=(-100, 100), leaf_range=(-2000, 2000))
    quantizers = [(0, 0)] * 64
    for feature in HEAD_FEATURES:
        quantizers[feature] = BYTE_QUANTIZER
    for feature in DERIVED_FEATURES:
        quantizers[feature] = (0, 4)
    return make_profile(ensemble, [behind_type()], quantizers, buy=BUY_ALWAYS, sell=SELL_NEVER)


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_derived_beat_behind_next_fields(dut):
    """Messages of 32 to 39 bytes back to back, each decided on its score.
    The derived beat of message m lands three cycles after its price in the
    last template bytes, and m+1 lands four fields right behind its key a
    few cycles later. Fields go ahead of a derived beat of the same cycle in
    every lane they share. Every trigger must leave within the latency
    target, counted from the price of its message."""
    tb = Testbench(dut, seed=2201)
    await tb.start()
    profile = behind_profile(2201)
    drives = {feature: sum(tree.features[1:].count(feature) for tree in profile.ensemble.trees)
              for feature in HEAD_FEATURES + DERIVED_FEATURES}
    assert max(drives.values()) <= 512, f"setup: nodes per feature {drives}"
    await engine_light(tb, profile, BEHIND_KEYS)
    await first_switch(tb, profile, BEHIND_KEYS)

    # one datagram at a time, so no confirm holds the output stage
    seq = 0x100
    for _datagram in range(BEHIND_DATAGRAMS):
        bodies = [build_body(tb.rng, profile, 0, tb.rng.choice(BEHIND_LENGTHS),
                             random_quote(tb.rng, tb.rng.choice(BEHIND_KEYS)), tb.model.feed)
                  for _ in range(BEHIND_MESSAGES)]
        tb.send(tb.datagram(seq, bodies))
        seq += len(bodies)
        await tb.drain(100)
    closing = [record for record in tb.records if record.kind != TRIGGER]
    for _latency, message in tb.board.latencies:
        trigger = tb.board.triggers[message.key].trigger
        held = [record for record in closing
                if record.valid_cycle < trigger.valid_cycle <= record.ready_cycle + 1]
        assert not held, f"setup: seq {message.seq:#x} behind a confirm or cancel"

    measured = [(latency, message) for latency, message in tb.board.latencies
                if message.seq >= 0x100]
    assert len(measured) == BEHIND_DATAGRAMS * BEHIND_MESSAGES, \
        f"setup: {len(measured)} latencies measured"
    late = [message for _latency, message in measured
            if message.needed_byte != PRICE_AT + PRICE_WIDTH - 1]
    assert not late, f"setup: needed byte {late[0].needed_byte} (seq {late[0].seq:#x})"
    limit = latency_limit(BEHIND_SHAPE)
    latencies = [latency for latency, _message in measured]
    measure(tb, "review_derived_behind", nodes=drives, worst=max(latencies),
            best=min(latencies), limit=limit, count=len(latencies))
    slow = sorted(((latency, message.seq) for latency, message in measured if latency > limit),
                  reverse=True)
    assert not slow, f"{len(slow)} triggers over {limit} cycles, worst (cycles, seq) {slow[:4]}"
    await tb.finish()


# ============================================================================
# Load right behind a canary stopped with reads in flight
# ============================================================================
SLOW_VECTORS = 6
SLOW_DELAY = 300


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_stopped_reads_then_load(dut):
    """Host memory holds every vector read of a canary on bank 1 for 300
    cycles. A rollback that is refused stops the canary with beats still
    owed, and a load of bank 1 is rung right behind it. The load must start
    its reads after the last old beat and pass its CRC, and a canary and
    traffic on the new image follow the model."""
    tb = Testbench(dut, seed=2301, watchdog=500_000)
    await tb.start()
    ports = Ports(tb)
    first, second, third = await serve(tb, 2301)

    # canary held by slow reads, then stopped
    old = canary_command(tb, 1, spoil(vectors_for(tb, second, SLOW_VECTORS), 0, 5), slot=1)
    window = (old.source, old.source + VECTOR_BYTES * SLOW_VECTORS)
    slow = SlowReads(tb, *window, delay=SLOW_DELAY)
    await post(tb, old, ports=ports)
    await tb.wait_until(lambda: ports.reads_in(*window), 3000, "first vector read")
    await ClockCycles(dut.clk, 10)
    owed = ports.beats_owed()
    assert owed > 0, "setup: no vector beat outstanding at the stop"
    await post(tb, rollback_command(tb), compared=0, ports=ports)

    # load of the same bank right behind the urgent command
    image, _placement = build_image(third)
    load = load_command(tb, 1, image)
    await post(tb, load, ports=ports)
    await expect_written(tb)
    await check_canary_registers(tb, 1)
    check_reads_after(tb, ports, (load.source, load.source + IMAGE_WINDOW),
                      "load after the stopped canary")
    tb.log.info("stop with %d beats owed, %d slow bursts", owed, slow.hits)
    slow.remove()
    if ports.beats_owed():
        tb.board.error(f"{ports.beats_owed()} beats owed at the end")

    # the new image passes a canary and takes traffic
    await post(tb, canary_command(tb, 1, vectors_for(tb, third, 4), slot=2), ports=ports)
    tb.model.canary_ends()
    await expect_written(tb)
    await post(tb, commit_command(tb, 1, force=False), ports=ports)
    await ClockCycles(dut.clk, 64)
    seq = await datagram(tb, first, 0x6000, 8)
    await expect_written(tb)
    assert epochs_after(tb, seq - 8) == [(1, 2)], f"after the commit {epochs_after(tb, seq - 8)}"
    await finish(tb)
