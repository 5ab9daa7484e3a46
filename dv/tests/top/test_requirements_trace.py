# ============================================================================
# test_requirements_trace.py
# Requirements not reached in full by other modules
# ============================================================================

import random

import cocotb
from cocotb.triggers import ClockCycles

from ofgmodel import params as p
from ofgmodel.canary import passing_vectors
from ofgmodel.instruments import MAP_BUCKETS, hash0, hash1, pair_keys, same_buckets
from ofgmodel.profiles import all_buy_profile
from ofgmodel.regulator import SWEEP, window_violations
from ofgmodel.vectors import canary_rows
from ofgtb import Testbench
from tbx_host import (canary, counter_delta, engine_light, engine_word, first_switch, open_groups,
                      read_counters)
from tbx_profiles import twin_profiles
from test_ist_move import MapCommand, check_statuses, ring_all
from test_log import LogHost

MASK = 0xFFFF_FFFF
GLOBAL = 64
PER_DATAGRAM = 42
SUPPRESSED = list(range(p.OFG_STAT_TRIGGER, p.OFG_STAT_CANCEL + 1))

# command examples of the requirements
EXAMPLE_KEY = 0x0001_D2F4
EXAMPLE_SLOT = 517
EXAMPLE_GROUP = 3
EXAMPLE_SIGMA = 8
EXAMPLE_RHO = (8, 40)
EXAMPLE_LENGTH = 98_304
EXAMPLE_CANARY_SOURCE = 0x4_8100_0000
EXAMPLE_CANARY_COUNT = 256
EXAMPLE_TARGET = 88_412_730

# key map
MAP_WAYS = 2
BUCKET_ENTRIES = 4
MAP_ENTRIES = MAP_WAYS * MAP_BUCKETS * BUCKET_ENTRIES
SLOTS = 4096
MAP_BATCH = 12

# decision log
LOG_BASE = 0x7_6000_0000
SMALL_RING = 16
LARGE_RING = 4096
FEED_COUNTERS = [p.OFG_STAT_ADMIT_DROP, p.OFG_STAT_TPL_HELD, p.OFG_STAT_PAYLOAD_STALL,
                 p.OFG_STAT_RETIRED, p.OFG_STAT_LOG_WRITTEN, p.OFG_STAT_LOG_RING_FULL,
                 p.OFG_STAT_LOG_FIFO_FULL]
LOG_DATAGRAMS = 4


# ----------------------------------------------------------------------------
# Helpers
# ----------------------------------------------------------------------------
def banks_by_seq(tb, first_seq, count):
    by_seq = {message.seq: message for message in tb.board.order}
    return [by_seq[(first_seq + index) & MASK].bank for index in range(count)]


def triggers_since(tb, mark):
    return [record for record in tb.records[mark:] if record.kind == p.OFG_REC_TRIGGER]


async def burst(tb, profile, seq, keys, datagrams):
    """Datagrams queued at once, so they leave back to back, and their
    counters 16 to 23 once drained."""
    before = await read_counters(tb, SUPPRESSED)
    for _ in range(datagrams):
        chosen = [tb.rng.choice(keys) for _ in range(PER_DATAGRAM)]
        tb.send(tb.datagram(seq, tb.bodies(profile, chosen)))
        seq = (seq + PER_DATAGRAM) & MASK
    await tb.drain(200)
    return seq, counter_delta(before, await read_counters(tb, SUPPRESSED))


def check_regulator(cycles, sigma, num, den, what):
    violations = window_violations(sorted(cycles), sigma, num, den)
    assert not violations, f"{what}: {len(violations)} windows over sigma + rho t, first " \
                           f"from handshake {violations[0][0]} to {violations[0][1]}"


def full_map_commands():
    """Eight keys on each of the 1,024 bucket pairs (b, rot5(b)).

    Key b itself hashes to b in way 0 and to its 5-bit rotation in way 1, so
    the pairs cover every bucket of both ways once. The eight keys of a pair
    alternate between its buckets and fill both.
    """
    rng = random.Random(4201)
    commands = []
    for bucket in range(MAP_BUCKETS):
        assert (hash0(bucket), hash1(bucket)) == \
            (bucket, ((bucket & 0x1F) << 5) | (bucket >> 5)), "setup: hash pair of key b"
        for key in pair_keys(hash0(bucket), hash1(bucket), 2 * BUCKET_ENTRIES, rng):
            slot = len(commands) % SLOTS
            commands.append(MapCommand("map", key, slot, slot & 63, reset_state=True))
    return commands


# ============================================================================
# Command examples of the requirements
# ============================================================================
@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_command_examples(dut):
    """The host commands with the argument values the requirements give.
    inst_map of key 0x0001d2f4 to slot 517 in group 3, reg_set of group 3 to
    sigma 8 and rho 8/40 under a burst of buys, mdl_load of 98,304 bytes, a
    canary of 256 vectors from 0x4_8100_0000, mdl_commit at sequence
    88412730 with traffic across it, mdl_rollback, inst_unmap, eng_halt and
    eng_resume. Every status word and record follows the model."""
    tb = Testbench(dut, seed=4201, strict=False, watchdog=500_000)
    await tb.start()
    first, second = twin_profiles(2, 4201)
    key = [EXAMPLE_KEY]

    # bank 0 serving the example instrument
    await tb.load(0, first)
    await open_groups(tb, [EXAMPLE_GROUP])
    status = await tb.inst_map(EXAMPLE_KEY, EXAMPLE_SLOT, EXAMPLE_GROUP, True, True)
    assert status.code == p.OFG_ST_OK, f"inst_map: code {status.code:#04x}"
    await tb.commit(0)
    await first_switch(tb, first, key)
    slots = {record.slot for record in tb.records if record.kind == p.OFG_REC_TRIGGER}
    assert slots == {EXAMPLE_SLOT}, f"trigger slots {slots}"

    # group 3 at sigma 8, rho 8/40, filled before the burst
    await tb.reg_set(EXAMPLE_GROUP, EXAMPLE_SIGMA, *EXAMPLE_RHO)
    await ClockCycles(dut.clk, EXAMPLE_SIGMA * EXAMPLE_RHO[1] // EXAMPLE_RHO[0] + 40)
    mark = len(tb.records)
    seq, delta = await burst(tb, first, 0x2000, key, 3)
    cycles = [record.ready_cycle for record in triggers_since(tb, mark)]
    check_regulator(cycles, EXAMPLE_SIGMA, *EXAMPLE_RHO, "group 3")
    sent = delta[p.OFG_STAT_TRIGGER]
    refused = delta[p.OFG_STAT_SUP_GROUP]
    tb.log.info("group 3 burst: %d triggers, %d without a group token", sent, refused)
    assert sent == len(cycles), f"counter 16 rose by {sent}, stream carried {len(cycles)}"
    assert sent >= EXAMPLE_SIGMA, f"{sent} triggers from a full bucket of {EXAMPLE_SIGMA}"
    others = {index: value for index, value in delta.items()
              if index not in (p.OFG_STAT_TRIGGER, p.OFG_STAT_SUP_GROUP, p.OFG_STAT_CANCEL)
              and value}
    assert sent + refused == 3 * PER_DATAGRAM and not others, \
        f"burst of {3 * PER_DATAGRAM} buys: counters {delta}"
    await tb.reg_set(EXAMPLE_GROUP, 255, 255, 255)

    # the example length is not the image length
    await tb.load(1, second, length=EXAMPLE_LENGTH)
    await tb.load(1, second)

    # canary of 256 vectors at the example source
    vectors = passing_vectors(second, canary_rows(second, tb.rng, EXAMPLE_CANARY_COUNT))
    await canary(tb, 1, vectors, p.OFG_ST_OK, source=EXAMPLE_CANARY_SOURCE)
    checked, _resp = await tb.read(p.OFG_REG_CANARY_CHECKED)
    assert checked & 0xFFFF == EXAMPLE_CANARY_COUNT, f"CANARY_CHECKED {checked}"

    # commit without force at the example sequence, traffic across it
    await tb.commit(1, at_seq=EXAMPLE_TARGET, force=False)
    start = EXAMPLE_TARGET - 25
    for offset in (0, 20):
        tb.send(tb.datagram(start + offset, tb.bodies(first, key * 20)))
    await tb.drain()
    await tb.check_deferred()
    banks = banks_by_seq(tb, start, 40)
    assert banks == [0] * 25 + [1] * 15, f"banks by sequence {banks}"
    await tb.check_engine()

    # rollback to bank 0 at the next message
    await tb.rollback()
    tb.send(tb.datagram(start + 40, tb.bodies(first, key * 10)))
    await tb.drain()
    await tb.check_deferred()
    assert banks_by_seq(tb, start + 40, 10) == [0] * 10
    word = await engine_word(tb)
    assert (word["bank"], word["epoch"]) == (0, 3), f"ENGINE {word}"

    # unmap, then halt and resume
    await tb.inst_unmap(EXAMPLE_KEY)
    await tb.inst_unmap(EXAMPLE_KEY)
    seq, delta = await burst(tb, first, start + 50, key, 1)
    assert delta[p.OFG_STAT_SUP_DISABLED] == PER_DATAGRAM and not delta[p.OFG_STAT_TRIGGER], \
        f"buys on the unmapped key: counters {delta}"
    await tb.inst_map(EXAMPLE_KEY, EXAMPLE_SLOT, EXAMPLE_GROUP, True, False)
    await tb.halt()
    seq, delta = await burst(tb, first, seq, key, 1)
    assert delta[p.OFG_STAT_SUP_HALTED] == PER_DATAGRAM and not delta[p.OFG_STAT_TRIGGER], \
        f"buys while halted: counters {delta}"
    await tb.resume()
    seq, delta = await burst(tb, first, seq, key, 1)
    assert delta[p.OFG_STAT_TRIGGER] == PER_DATAGRAM, f"buys after eng_resume: counters {delta}"
    await tb.finish()


# ============================================================================
# Regulator sweep on the global regulator
# ============================================================================
@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_global_regulator_sweep(dut):
    """The global regulator takes each setting of the regulator sweep in turn
    while eight open groups draw on it. Each setting starts from a full
    bucket, and two datagrams of 42 buys follow. The triggers of every
    setting stay within sigma + rho t, a full bucket passes at least sigma,
    and every buy is either sent or refused for want of a global token."""
    tb = Testbench(dut, seed=4202, strict=False, watchdog=500_000)
    await tb.start()
    profile = all_buy_profile(3, seed=4202)
    keys = [0x0047_0000 + index for index in range(8)]
    await engine_light(tb, profile, keys)
    await first_switch(tb, profile, keys)

    seq = 0x8000
    for sigma, num, den in SWEEP:
        await tb.reg_set(GLOBAL, sigma, num, den)
        await ClockCycles(dut.clk, sigma * den // num + 40)
        mark = len(tb.records)
        seq, delta = await burst(tb, profile, seq, keys, 2)
        cycles = [record.ready_cycle for record in triggers_since(tb, mark)]
        what = f"global sigma {sigma} rho {num}/{den}"
        check_regulator(cycles, sigma, num, den, what)
        sent = delta[p.OFG_STAT_TRIGGER]
        refused = delta[p.OFG_STAT_SUP_GLOBAL]
        tb.log.info("%s: %d triggers, %d without a global token, %d output busy", what, sent,
                    refused, delta[p.OFG_STAT_SUP_BUSY])
        assert sent == len(cycles), f"{what}: counter 16 rose by {sent}, stream {len(cycles)}"
        assert sent >= sigma, f"{what}: {sent} triggers from a full bucket"
        wrong = {index: delta[index] for index in (p.OFG_STAT_SUP_HALTED, p.OFG_STAT_SUP_DISABLED,
                                                   p.OFG_STAT_SUP_GROUP, p.OFG_STAT_SUP_TABLE)
                 if delta[index]}
        assert not wrong, f"{what}: counters {wrong}"
        assert sent + refused + delta[p.OFG_STAT_SUP_BUSY] == 2 * PER_DATAGRAM, \
            f"{what}: counters {delta}"
    await tb.finish()


# ============================================================================
# Key map with all 8,192 entries in use
# ============================================================================
@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_key_map_every_entry(dut):
    """8,192 keys fill every entry of both ways, each one mapped without a
    move. A further key then finds both buckets full and no resident free to
    move, so it is refused with MAP_FULL. Messages on keys drawn from every
    part of the map, the refused key among them, find the slots the model
    gives."""
    tb = Testbench(dut, seed=4203, watchdog=2_000_000)
    await tb.start()
    profile = all_buy_profile(3, seed=4203)
    commands = full_map_commands()
    assert len(commands) == MAP_ENTRIES, f"setup: {len(commands)} keys"
    await tb.load(0, profile)
    await open_groups(tb, range(64))

    for start in range(0, len(commands), MAP_BATCH):
        await check_statuses(tb, await ring_all(tb, commands[start:start + MAP_BATCH]))
    used = sum(tb.model.map.used(way, bucket)
               for way in range(MAP_WAYS) for bucket in range(MAP_BUCKETS))
    assert used == MAP_ENTRIES, f"setup: model holds {used} keys"
    assert all(tb.model.map.lookup(command.key) == command.slot for command in commands)

    mapped = {command.key for command in commands}
    refused = next(key for key in same_buckets(commands[0].key, 64) if key not in mapped)
    await tb.inst_map(refused, 1000, 7)
    assert tb.model.map.lookup(refused) is None, "setup: model placed the ninth key"

    await tb.commit(0)
    rng = random.Random(4205)
    chosen = [command.key for command in rng.sample(commands, 200)] + \
        [command.key for command in commands[-8:]] + [refused]
    rng.shuffle(chosen)
    seq = 0x10
    for start in range(0, len(chosen), PER_DATAGRAM):
        part = chosen[start:start + PER_DATAGRAM]
        tb.send(tb.datagram(seq, tb.bodies(profile, part)))
        seq += len(part)
    await tb.drain()
    await tb.check_deferred()
    unmapped = [message for message in tb.board.order if not message.mapped]
    assert len(unmapped) == chosen.count(refused), \
        f"setup: model left {len(unmapped)} messages unmapped"
    await tb.finish()


# ============================================================================
# Log drops against the feed path
# ============================================================================
async def timed_run(tb, seq, bodies):
    """Trigger cycles after their frame's start character, by message, and
    the feed counters moved by one run of back-to-back datagrams."""
    before = await read_counters(tb, FEED_COUNTERS)
    mark = len(tb.records)
    for index, part in enumerate(bodies):
        tb.send(tb.datagram(seq + PER_DATAGRAM * index, part))
    await tb.drain(300)
    delta = counter_delta(before, await read_counters(tb, FEED_COUNTERS))
    offsets = {}
    for record in triggers_since(tb, mark):
        _result, timing = tb.board.frames[record.stamp]
        offsets[(record.seq - seq) & MASK] = record.valid_cycle - timing.start_cycle
    return offsets, delta


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_log_drops_never_stall_feed(dut):
    """Four datagrams of 42 buys of 32 bytes each, back to back on 128 trees,
    run three times with the same bodies: with logging off, into a ring of
    16 slots that the host never frees, and into a large ring with the
    write data channel held. Records are dropped as ring full and as FIFO
    full in the last two runs, and every trigger must still leave in the
    same cycle after its start character, with the same stall counters and
    no datagram dropped."""
    tb = Testbench(dut, seed=4206, watchdog=500_000)
    await tb.start()
    profile = all_buy_profile(0, seed=4206)
    keys = [0x0048_0000 + index for index in range(8)]
    await engine_light(tb, profile, keys)
    await first_switch(tb, profile, keys)
    bodies = [tb.bodies(profile, [tb.rng.choice(keys) for _ in range(PER_DATAGRAM)])
              for _ in range(LOG_DATAGRAMS)]
    messages = LOG_DATAGRAMS * PER_DATAGRAM

    reference, quiet = await timed_run(tb, 0x1000, bodies)
    assert len(reference) == messages, f"setup: {len(reference)} triggers for {messages} buys"
    assert quiet[p.OFG_STAT_ADMIT_DROP] == 0, f"logging off: counters {quiet}"

    await LogHost(tb, LOG_BASE, SMALL_RING).start()
    ring_full, delta = await timed_run(tb, 0x2000, bodies)
    tb.log.info("ring full: counters %s", delta)
    assert delta[p.OFG_STAT_LOG_RING_FULL] == messages - (SMALL_RING - 1), \
        f"setup: ring of {SMALL_RING}, counters {delta}"
    for index in (p.OFG_STAT_ADMIT_DROP, p.OFG_STAT_TPL_HELD, p.OFG_STAT_PAYLOAD_STALL):
        assert delta[index] == quiet[index], f"ring full: counter {index} rose by " \
                                             f"{delta[index]}, {quiet[index]} with logging off"
    assert ring_full == reference, "ring full: trigger cycles differ from the run with " \
        f"logging off at {sorted(k for k in reference if ring_full.get(k) != reference[k])}"

    await tb.write(p.OFG_REG_LOG_CTRL, 0)
    await tb.drain(100)
    await LogHost(tb, LOG_BASE, LARGE_RING).start()
    tb.ram.write_if.w_channel.pause = True
    fifo_full, delta = await timed_run(tb, 0x3000, bodies)
    tb.log.info("write data held: counters %s", delta)
    assert delta[p.OFG_STAT_LOG_FIFO_FULL] > 0, f"setup: no FIFO-full drop, counters {delta}"
    for index in (p.OFG_STAT_ADMIT_DROP, p.OFG_STAT_TPL_HELD, p.OFG_STAT_PAYLOAD_STALL):
        assert delta[index] == quiet[index], f"FIFO full: counter {index} rose by " \
                                             f"{delta[index]}, {quiet[index]} with logging off"
    assert fifo_full == reference, "FIFO full: trigger cycles differ from the run with " \
        f"logging off at {sorted(k for k in reference if fifo_full.get(k) != reference[k])}"
    tb.ram.write_if.w_channel.pause = False
    await tb.drain(300)
    await tb.finish()
