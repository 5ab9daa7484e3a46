# ============================================================================
# test_requirements.py
# Requirements that earlier tests reach only in part
# ============================================================================

import random

import cocotb
from cocotb.triggers import ClockCycles

import ofgtb
from ofgmodel import host
from ofgmodel import params as p
from ofgmodel.ensemble import random_ensemble
from ofgmodel.feed import build_body
from ofgmodel.frames import DROP_FILTER
from ofgmodel.profile import MessageType
from ofgmodel.profiles import _quantizers, all_buy_profile, standard_profile
from ofgmodel.vectors import random_quote
from ofgtb import Testbench
from tbx_host import counter_delta, engine_light, engine_word, first_switch, read_counters
from tbx_profiles import key_entry, make_profile, tiled_fields
from test_log import LogHost, check_records

MASK = 0xFFFF_FFFF
GLOBAL = 64
GROUPS = 64
STATUS_BATCH = 12
BODY_LENGTH = 32
OUTCOMES = list(range(p.OFG_STAT_TRIGGER, p.OFG_STAT_CANCEL + 1))
LOG_BASE = 0x7_4000_0000
LOG_SLOTS = 256


# ----------------------------------------------------------------------------
# Helpers
# ----------------------------------------------------------------------------
def typed_bodies(tb, profile, keys, type_indices):
    return [build_body(tb.rng, profile, type_index, BODY_LENGTH, random_quote(tb.rng, key),
                       tb.model.feed) for key, type_index in zip(keys, type_indices)]


def with_type_byte(body, code, feed):
    edited = bytearray(body)
    edited[feed.type_offset] = code
    return bytes(edited)


async def batch_reg_set(tb, settings):
    """reg_set for (index, sigma, num, den) in batches that fit the credits."""
    for start in range(0, len(settings), STATUS_BATCH):
        tags = [await tb.reg_set(*setting, wait=False)
                for setting in settings[start:start + STATUS_BATCH]]
        for tag in tags:
            status = await tb.wait_status(tag)
            assert status.code == p.OFG_ST_OK, f"reg_set tag {tag}: code {status.code:#04x}"


async def outcome(tb, frames):
    """Counters 16 to 23 moved by these frames once they have drained."""
    before = await read_counters(tb, OUTCOMES)
    for frame in frames:
        tb.send(frame)
    await tb.drain(200)
    return counter_delta(before, await read_counters(tb, OUTCOMES))


def expect(delta, what, triggers=0, no_group=0, no_global=0):
    seen = {name: delta[index] for name, index in (
        ("triggers", p.OFG_STAT_TRIGGER), ("halted", p.OFG_STAT_SUP_HALTED),
        ("disabled", p.OFG_STAT_SUP_DISABLED), ("no_group", p.OFG_STAT_SUP_GROUP),
        ("no_global", p.OFG_STAT_SUP_GLOBAL), ("busy", p.OFG_STAT_SUP_BUSY),
        ("table", p.OFG_STAT_SUP_TABLE))}
    wanted = dict(triggers=triggers, halted=0, disabled=0, no_group=no_group,
                  no_global=no_global, busy=0, table=0)
    assert seen == wanted, f"{what}: counters {seen}, expected {wanted}"


def banks_by_seq(tb, first_seq, count):
    by_seq = {message.seq: message for message in tb.board.order}
    return [by_seq[(first_seq + index) & MASK].bank for index in range(count)]


# ============================================================================
# Sixteen message types in one profile
# ============================================================================
@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_sixteen_message_types(dut):
    """Every entry of the type table valid, each type with its own layout,
    messages of all sixteen types mixed in datagrams with an unknown type
    among them. Triggers, log records and counters follow the model."""
    tb = Testbench(dut, seed=4101, watchdog=200_000)
    await tb.start()
    profile = standard_profile(1, 4101, early=True, types=16)
    assert all(profile.types), "setup: a type table entry left empty"
    codes = [message_type.code for message_type in profile.types]
    assert len(set(codes)) == 16, f"setup: type bytes {codes}"
    keys = [0x0041_0000 + index for index in range(8)]
    await engine_light(tb, profile, keys)
    await first_switch(tb, profile, keys)
    log = LogHost(tb, LOG_BASE, LOG_SLOTS)
    await log.start()

    seq = 0x1000
    for round_index in range(4):
        order = list(range(16))
        tb.rng.shuffle(order)
        chosen = [tb.rng.choice(keys) for _ in order]
        bodies = typed_bodies(tb, profile, chosen, order)
        bodies.insert(5 + round_index, with_type_byte(bodies[0], 0x30 + round_index,
                                                      tb.model.feed))
        tb.send(tb.datagram(seq, bodies))
        seq += len(bodies)
    await tb.drain()

    live = [message for message in tb.board.order if message.seq >= 0x1000]
    unknown = sum(message.unknown for message in live)
    evaluated = sum(message.plan is not None for message in live)
    assert unknown == 4, f"setup: model found {unknown} unknown messages"
    assert evaluated == 64, f"setup: model evaluated {evaluated} messages"
    sides = {message.decision for message in live if not message.unknown}
    tb.log.info("sixteen types: %d messages, decisions %s", len(live), sorted(sides))
    await log.collect()
    check_records(tb, log, tb.board.order[log.first:])
    await tb.finish()


# ============================================================================
# One template of 32 entries, 31 of them 8-byte fields
# ============================================================================
WIDE_CODE = 0x5A
WIDE_FIELDS = 31
WIDE_BODY = 1 + 4 + 8 * WIDE_FIELDS


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_template_of_32_wide_fields(dut):
    """A key and 31 landing fields of eight bytes in every mix of sign and
    byte order fill the 32 entries of one template, and all 31 features
    drive nodes of 32 trees of depth 6. Messages of 253 bytes, several to a
    datagram, must score exactly as the model."""
    tb = Testbench(dut, seed=4106, watchdog=300_000)
    await tb.start()
    rng = random.Random(4106)
    specs = [dict(width=8, feature=index, signed=index % 2 == 0, little=index % 4 >= 2)
             for index in range(WIDE_FIELDS)]
    fields, end = tiled_fields(5, specs)
    assert end == WIDE_BODY, f"setup: body of {end} bytes"
    wide = MessageType(WIDE_CODE, [key_entry(1)] + fields)
    assert len(wide.entries) == 32, f"setup: {len(wide.entries)} entries"
    quantizers = _quantizers(rng, [wide])
    ensemble = random_ensemble(2, 4106, range(WIDE_FIELDS))
    profile = make_profile(ensemble, [wide], quantizers)
    keys = [0x0046_0000 + index for index in range(4)]
    await engine_light(tb, profile, keys)

    seq = 0x100
    for count in (1, 5, 5, 3, 5, 2, 5):
        chosen = [tb.rng.choice(keys) for _ in range(count)]
        bodies = [build_body(tb.rng, profile, 0, WIDE_BODY, random_quote(tb.rng, key),
                             tb.model.feed) for key in chosen]
        tb.send(tb.datagram(seq, bodies))
        seq += count
    await tb.drain()
    await tb.check_deferred()
    scored = sum(message.plan is not None for message in tb.board.order)
    assert scored == seq - 0x100, f"setup: model scored {scored} of {seq - 0x100} messages"
    assert len(tb.board.triggers) == scored, f"{len(tb.board.triggers)} triggers for {scored}"
    await tb.finish()


# ============================================================================
# Shape, thresholds, early flag and templates change with the bank
# ============================================================================
@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_profile_modes_swap_under_traffic(dut):
    """Bank 0 runs 128 trees of depth 4 with three types and no early
    decision. A commit at a sequence inside the third of six back-to-back
    datagrams switches to 16 trees of depth 7 with early decision, other
    thresholds and two types laid out differently, so the third type turns
    unknown. The drained bank is then reloaded with 64 trees of depth 5 and
    committed at the next message, and a rollback returns to depth 7. The
    log record of every message gives its bank's epoch and score."""
    tb = Testbench(dut, seed=4102, watchdog=400_000)
    await tb.start()
    first = all_buy_profile(0, seed=4102, types=3)
    second = standard_profile(3, 4103, early=True, types=2)
    third = standard_profile(1, 4104, early=True, types=3)
    keys = [0x0042_0000 + index for index in range(8)]
    await tb.load(1, second)
    await engine_light(tb, first, keys)
    await first_switch(tb, first, keys)
    log = LogHost(tb, LOG_BASE, LOG_SLOTS)
    await log.start()

    # commit at a target inside the third datagram
    per_datagram = 20
    start = 0x0020_0000
    target = start + 2 * per_datagram + 7
    await tb.commit(1, at_seq=target)
    for index in range(6):
        chosen = [tb.rng.choice(keys) for _ in range(per_datagram)]
        tb.send(tb.datagram(start + index * per_datagram, tb.bodies(first, chosen)))
    await tb.drain()
    await tb.check_deferred()
    banks = banks_by_seq(tb, start, 6 * per_datagram)
    expected = [0] * (target - start) + [1] * (start + 6 * per_datagram - target)
    assert banks == expected, f"banks by sequence {banks}"
    switched = [message for message in tb.board.order if message.seq >= target]
    assert any(message.unknown for message in switched), "setup: no type unknown to bank 1"
    assert any(message.early_decision is not None for message in switched), \
        "setup: no early decision under bank 1"
    await tb.check_engine()

    # reload the drained bank with another shape, switch at the next message
    await tb.load(0, third)
    await tb.commit(0)
    seq = start + 6 * per_datagram
    for _ in range(3):
        chosen = [tb.rng.choice(keys) for _ in range(per_datagram)]
        tb.send(tb.datagram(seq, tb.bodies(first, chosen)))
        seq += per_datagram
    await tb.drain()
    await tb.check_deferred()
    assert banks_by_seq(tb, start + 6 * per_datagram, 3 * per_datagram) == \
        [0] * (3 * per_datagram)

    # rollback to the depth-7 bank
    await tb.rollback()
    mark = seq
    for _ in range(2):
        chosen = [tb.rng.choice(keys) for _ in range(per_datagram)]
        tb.send(tb.datagram(seq, tb.bodies(first, chosen)))
        seq += per_datagram
    await tb.drain()
    await tb.check_deferred()
    assert banks_by_seq(tb, mark, 2 * per_datagram) == [1] * (2 * per_datagram)
    word = await engine_word(tb)
    assert (word["bank"], word["epoch"]) == (1, 4), f"ENGINE {word}"
    await log.collect()
    check_records(tb, log, tb.board.order[log.first:])
    await tb.finish()


# ============================================================================
# Destination filter over all eight GROUP registers and UDP_PORT
# ============================================================================
ADDRESSES = ["239.1.1.1", "239.10.0.2", "239.20.3.4", "224.0.1.129",
             "239.255.0.1", "232.1.2.3", "239.128.64.32", "225.7.7.7"]
OUTSIDE = "239.1.1.2"
NEW_PORT = 31337


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_every_multicast_group_and_port(dut):
    """Each GROUP register holds its own address and GROUP_EN enables a
    subset. A datagram to every address and to one outside the table is
    admitted only for an enabled register. The mask is then inverted, and
    last UDP_PORT is moved so the old port is filtered."""
    tb = Testbench(dut, seed=4103, watchdog=200_000)
    await tb.start()
    profile = all_buy_profile(3, seed=4103)
    keys = [0x0043_0000 + index for index in range(4)]
    await engine_light(tb, profile, keys)
    await first_switch(tb, profile, keys)

    rx = tb.model.rx
    rx.groups = list(ADDRESSES)
    for index, address in enumerate(ADDRESSES):
        await tb.write(p.OFG_REG_GROUP0 + 4 * index, host.ipv4_word(address))
    seq = 0x3000

    async def sweep(mask, port=None):
        nonlocal seq
        rx.group_enable = mask
        await tb.write(p.OFG_REG_GROUP_EN, mask)
        before = await read_counters(tb, [0, 5, 7])
        first = len(tb.frame_results)
        for address in ADDRESSES + [OUTSIDE]:
            chosen = [tb.rng.choice(keys) for _ in range(3)]
            tb.send(tb.datagram(seq, tb.bodies(profile, chosen), group=address, port=port))
            seq += 3
        await tb.drain(200)
        delta = counter_delta(before, await read_counters(tb, [0, 5, 7]))
        results = tb.frame_results[first:]
        filtered = sum(result.drop == DROP_FILTER for result in results)
        enabled = bin(mask).count("1")
        wanted = len(ADDRESSES) + 1 - enabled if port is None else len(ADDRESSES) + 1
        assert filtered == wanted, f"setup: model filtered {filtered} of mask {mask:#04x}"
        assert (delta[0], delta[5], delta[7]) == (9, filtered, 9 - filtered), \
            f"GROUP_EN {mask:#04x} port {port}: frames {delta[0]}, filtered {delta[5]}, " \
            f"admitted {delta[7]}, expected 9, {filtered}, {9 - filtered}"

    await sweep(0b1010_0101)
    await sweep(0b0101_1010)
    await sweep(0xFF)

    old_port = rx.udp_port
    rx.udp_port = NEW_PORT
    await tb.write(p.OFG_REG_UDP_PORT, NEW_PORT)
    await sweep(0xFF, port=old_port)
    await sweep(0xFF)
    await tb.finish()


# ============================================================================
# All 64 group regulators, the global one and a live change of group
# ============================================================================
@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_every_group_regulator(dut):
    """One key per group, every group at sigma 1 and rho 1/255. Two buys per
    key back to back pass one trigger per group and find no group token for
    the other, and 300 cycles later each bucket holds one token again. Then
    the global regulator is held at ten tokens without refill, and finally a
    key is moved by inst_map between a closed and an open group."""
    tb = Testbench(dut, seed=4104, strict=False, watchdog=600_000)
    await tb.start()
    profile = all_buy_profile(3, seed=4104)
    keys = [0x0044_0000 + group for group in range(GROUPS)]
    await tb.load(0, profile)
    for group, key in enumerate(keys):
        await tb.inst_map(key, group + 1, group)
    await tb.commit(0)
    await batch_reg_set(tb, [(GLOBAL, 255, 255, 255)]
                        + [(group, 1, 1, 255) for group in range(GROUPS)])
    await ClockCycles(dut.clk, 300)

    # each group passes exactly one of its two buys, twice over
    seq = 0x5000
    for round_index in range(2):
        seen = len(tb.records)
        frames = []
        for start in range(0, GROUPS, 16):
            pairs = [key for key in keys[start:start + 16] for _ in range(2)]
            frames.append(tb.datagram(seq, tb.bodies(profile, pairs)))
            seq += len(pairs)
        delta = await outcome(tb, frames)
        expect(delta, f"round {round_index}", triggers=GROUPS, no_group=GROUPS)
        slots = sorted(record.slot for record in tb.records[seen:]
                       if record.kind == p.OFG_REC_TRIGGER)
        assert slots == list(range(1, GROUPS + 1)), f"round {round_index}: trigger slots {slots}"
        await ClockCycles(dut.clk, 300)
    await tb.check_deferred()

    # global bucket of ten without refill behind open groups
    await batch_reg_set(tb, [(group, 255, 255, 255) for group in range(16)])
    await batch_reg_set(tb, [(GLOBAL, 10, 0, 1)])
    await ClockCycles(dut.clk, 300)
    pairs = [key for key in keys[:16] for _ in range(2)]
    delta = await outcome(tb, [tb.datagram(seq, tb.bodies(profile, pairs))])
    seq += len(pairs)
    expect(delta, "global sigma 10 without refill", triggers=10, no_global=22)

    # a key moved from a closed group into an open one, and back
    await batch_reg_set(tb, [(GLOBAL, 255, 255, 255), (41, 0, 1, 1)])
    await ClockCycles(dut.clk, 300)
    moving = keys[41]
    delta = await outcome(tb, [tb.datagram(seq, tb.bodies(profile, [moving] * 2))])
    seq += 2
    expect(delta, "key in closed group 41", no_group=2)
    await tb.inst_map(moving, 42, 0, enable=True, reset_state=False)
    delta = await outcome(tb, [tb.datagram(seq, tb.bodies(profile, [moving] * 2))])
    seq += 2
    expect(delta, "key moved to open group 0", triggers=2)
    await tb.inst_map(keys[0], 1, 41, enable=True, reset_state=False)
    delta = await outcome(tb, [tb.datagram(seq, tb.bodies(profile, [keys[0]] * 2))])
    expect(delta, "group-0 key moved to closed group 41", no_group=2)
    for index in range(GROUPS + 1):
        cycles = tb.board.handshakes.get(("group", index), [])
        tb.log.info("group %d: %d triggers", index, len(cycles))
    await tb.finish()


# ============================================================================
# Time of day with its upper bits set and a wrap of the stamp
# ============================================================================
TOD_HIGH = 0xA5C3_0000_0000_0000
TOD_WRAP_CYCLE = 15625


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_time_of_day_upper_bits(dut):
    """tod_ns runs with bits 63:40 set and crosses a multiple of 2^39, where
    the 39-bit stamp and tod_ns[31:0] both wrap. Triggers, confirms and the
    age feature must follow tod_ns[38:0] and tod_ns[31:0] on both sides."""
    saved = ofgtb.TOD_BASE
    ofgtb.TOD_BASE = TOD_HIGH + (1 << 39) - TOD_WRAP_CYCLE * ofgtb.CLOCK_PS // 1000
    try:
        tb = Testbench(dut, seed=4105, watchdog=200_000)
        await tb.start()
        profile = all_buy_profile(2, seed=4105)
        keys = [0x0045_0000 + index for index in range(4)]
        await engine_light(tb, profile, keys)
        await first_switch(tb, profile, keys)
        assert tb.cycle < TOD_WRAP_CYCLE - 400, f"setup: cycle {tb.cycle} too close to the wrap"

        while tb.cycle < TOD_WRAP_CYCLE - 300:
            await ClockCycles(dut.clk, 16)
        seq = 0x7000
        while tb.cycle < TOD_WRAP_CYCLE + 300:
            chosen = [tb.rng.choice(keys) for _ in range(4)]
            tb.send(tb.datagram(seq, tb.bodies(profile, chosen)))
            seq += 4
            await tb.traffic_idle(tb.rng.randrange(0, 40))
        await tb.drain()

        stamps = [message.stamp for message in tb.board.order if message.seq >= 0x7000]
        before = sum(stamp < TOD_HIGH + (1 << 39) for stamp in stamps)
        assert 0 < before < len(stamps), f"setup: {before} of {len(stamps)} frames before the wrap"
        triggers = [record for record in tb.records if record.kind == p.OFG_REC_TRIGGER
                    and record.seq >= 0x7000]
        small = sum(record.stamp < (1 << 20) for record in triggers)
        assert small, "no trigger stamped after the wrap"
        await tb.finish()
    finally:
        ofgtb.TOD_BASE = saved
