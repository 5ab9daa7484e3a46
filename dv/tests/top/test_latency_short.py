# ============================================================================
# test_latency_short.py
# Trigger latency of messages shorter than 32 bytes
# ============================================================================

import cocotb

from ofgmodel import params as p
from ofgmodel.profiles import all_buy_profile
from ofgtb import Testbench
from tbx_host import counter_delta, engine_light, measure, read_counters
from test_latency_limit import (PAYLOAD_LIMIT, WATCHDOG, Runs, finish_profile, report,
                                send_isolated)

KEYS = [0x00E8_0000 + index for index in range(8)]
STALL_COUNTERS = [p.OFG_STAT_ADMIT_DROP, p.OFG_STAT_TPL_HELD, p.OFG_STAT_PAYLOAD_STALL]


async def short_engine(tb, shape, seed, length):
    profile = all_buy_profile(shape, seed, length=length)
    await tb.start()
    await engine_light(tb, profile, KEYS)
    return profile


def print_stalls(tb, runs, delta):
    measure(tb, "latency_stalls", shape=runs.shape, case=runs.case,
            admit_drop=delta[p.OFG_STAT_ADMIT_DROP],
            entry_held_cycles=delta[p.OFG_STAT_TPL_HELD],
            payload_stall_cycles=delta[p.OFG_STAT_PAYLOAD_STALL])


# ============================================================================
# Ten 23-byte messages back to back, 128 trees of depth 4
# ============================================================================
BURST_LENGTH = 23
BURST_MESSAGES = 10
BURST_DATAGRAMS = 6


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_latency_short_burst_depth4(dut):
    tb = Testbench(dut, seed=601)
    profile = await short_engine(tb, 0, 601, BURST_LENGTH)
    runs = Runs("ten_23_byte_back_to_back", 0, profiles=[dict(length=BURST_LENGTH)])
    before = await read_counters(tb, STALL_COUNTERS)

    seq = 0xB00
    for index in range(BURST_DATAGRAMS):
        keys = [tb.rng.choice(KEYS) for _ in range(BURST_MESSAGES)]
        bodies = tb.bodies(profile, keys, length=BURST_LENGTH)
        await send_isolated(tb, tb.datagram(seq, bodies), lane4=index % 2 == 1)
        seq += BURST_MESSAGES
    await tb.drain()

    print_stalls(tb, runs, counter_delta(before, await read_counters(tb, STALL_COUNTERS)))
    await finish_profile(tb, runs, 0, BURST_DATAGRAMS * BURST_MESSAGES)
    report(tb, runs)


# ============================================================================
# Full datagrams of 21-byte messages, 16 trees of depth 7
# ============================================================================
STALL_LENGTH = 21
STALL_DATAGRAMS = 3


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_latency_short_stalls_depth7(dut):
    tb = Testbench(dut, seed=602, watchdog=WATCHDOG)
    profile = await short_engine(tb, 3, 602, STALL_LENGTH)
    runs = Runs("full_datagrams_of_21_byte", 3, profiles=[dict(length=STALL_LENGTH)])
    before = await read_counters(tb, STALL_COUNTERS)

    # Send each datagram after the one before has drained. A datagram holds 63 of
    # these messages, and two back to back fill the 64-entry trigger table, whose
    # suppressions the scoreboard does not expect.
    per_datagram = (PAYLOAD_LIMIT - tb.model.feed.header_length) // (STALL_LENGTH + 2)
    seq = 0xC00
    for index in range(STALL_DATAGRAMS):
        keys = [tb.rng.choice(KEYS) for _ in range(per_datagram)]
        tb.send(tb.datagram(seq, tb.bodies(profile, keys, length=STALL_LENGTH)),
                lane4=index % 2 == 1)
        seq += per_datagram
        await tb.drain()

    delta = counter_delta(before, await read_counters(tb, STALL_COUNTERS))
    print_stalls(tb, runs, delta)
    assert delta[p.OFG_STAT_ADMIT_DROP] == 0, "setup: a datagram was dropped by admission"
    assert delta[p.OFG_STAT_PAYLOAD_STALL], "setup: the payload stream never stalled"
    await finish_profile(tb, runs, 0, STALL_DATAGRAMS * per_datagram)
    report(tb, runs)
