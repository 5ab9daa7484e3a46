# ============================================================================
# test_spec_registers.py
# Register access, descriptors, log gaps and feed corners
# ============================================================================

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from ofgmodel import host
from ofgmodel import params as p
from ofgmodel.feed import FeedConfig, Quote, build_body, build_payload
from ofgmodel.frames import truncated, udp_frame, with_fcs
from ofgmodel.profiles import all_buy_profile
from ofgtb import Testbench
from test_log import LogHost, check_records, mixed_datagram, mixed_engine
from test_spec_receive import STATE_LENGTH, planned_values, state_quantizers, state_types
from test_spec_trigger import expect, outcome
from tbx_host import (counter_delta, describe, engine_light, first_switch, open_groups,
                      read_counters, stage)
from tbx_profiles import make_profile, probe_ensemble

OKAY, SLVERR = 0, 2
UNKNOWN_CODE = 0x7E
RESET_WALK = 4096
LOG_BASE = 0x7_4000_0000


async def logging_off(tb):
    await tb.write(p.OFG_REG_LOG_CTRL, 0)
    for _ in range(100):
        status, _resp = await tb.read(p.OFG_REG_LOG_STATUS)
        if not status & 1:
            return
        await ClockCycles(tb.dut.clk, 16)
    raise AssertionError(f"LOG_STATUS {status:#x} still busy with logging off")


async def wait_count(tb, address, value, cycles=2000):
    for _ in range(cycles // 8):
        seen, _resp = await tb.read(address)
        if seen == value:
            return seen
        await ClockCycles(tb.dut.clk, 8)
    return seen


# ============================================================================
# Read-only registers, DOORBELL reads, STATUS writes, reserved bits
# ============================================================================
READ_ONLY = {
    "ID": 0x0000, "VERSION": 0x0004, "ENGINE": 0x0020, "BANKS": 0x0024, "CYCLE_HI": 0x002C,
    "CANARY_INDEX": 0x0030, "CANARY_EXPECTED": 0x0034, "CANARY_SCORE": 0x0038,
    "CANARY_CHECKED": 0x003C, "STATUS_CNT": 0x012C, "LOG_STATUS": 0x0304,
    "LOG_WR_INDEX": 0x0314, "STATS0": 0x0400, "STATS7": 0x041C, "STATS24": 0x0460,
    "STATS63": 0x04FC,
}

# name, address, value written, value read back
RESERVED_WRITES = [
    ("IRQ_MASK", 0x0014, 0xFFFF_FFFF, 0x0000_007F),
    ("FEED", 0x0200, 0x00F4_0010, 0x0004_0010),
    ("UDP_PORT", 0x0204, 0xFFFF_FFFF, 0x0000_FFFF),
    ("VLAN", 0x0208, 0xFFFF_FFFF, 0x0FFF_0007),
    ("GROUP_EN", 0x0210, 0xFFFF_FFFF, 0x0000_00FF),
    ("LOG_CTRL", 0x0300, 0xFFFF_FFFE, 0x0000_0000),
    ("LOG_BASE_LO", 0x0308, 0xFFFF_FFFF, 0xFFFF_FFF0),
    ("LOG_SIZE", 0x0310, 0xFFFF_FFFF, 0x00FF_FFFF),
    ("LOG_RD_INDEX", 0x0318, 0xFF00_0005, 0x0000_0005),
]

# name, address, mask of the bits that the register table names
NAMED_BITS = [
    ("IRQ_STATUS", 0x0010, 0x0000_007F),
    ("ENGINE", 0x0020, 0xFFFF_000F),
    ("BANKS", 0x0024, 0x0000_7F7F),
    ("CANARY_INDEX", 0x0030, 0x8000_FFFF),
    ("CANARY_CHECKED", 0x003C, 0x0000_FFFF),
    ("CREDIT", 0x0124, 0x0000_011F),
    ("STATUS_CNT", 0x012C, 0x0000_001F),
    ("LOG_STATUS", 0x0304, 0x0000_0007),
    ("LOG_WR_INDEX", 0x0314, 0x00FF_FFFF),
]


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_read_only_doorbell_status_and_reserved_bits(dut):
    tb = Testbench(dut, seed=3101, watchdog=150_000)
    await tb.start()
    profile = all_buy_profile(3, seed=3101)
    keys = [0x0071_0000 + index for index in range(3)]
    await engine_light(tb, profile, keys)
    await first_switch(tb, profile, keys)
    wrong = []

    # a read of DOORBELL returns 0 and pushes the staged command nowhere
    await stage(tb, host.reg_set(tb.next_tag(), 5, 4, 1, 2))
    value, response = await tb.read(p.OFG_REG_DOORBELL)
    await ClockCycles(dut.clk, 64)
    count, _resp = await tb.read(p.OFG_REG_STATUS_CNT)
    credit, _resp = await tb.read(p.OFG_REG_CREDIT)
    if (value, response, count, credit) != (0, OKAY, 0, 16):
        wrong.append(f"DOORBELL read {value:#x} resp {response}, then STATUS_CNT {count} "
                     f"CREDIT {credit:#x}")

    # a write of STATUS pops nothing
    tags = [await tb.reg_set(6 + index, 4, 1, 2, wait=False) for index in range(2)]
    count = await wait_count(tb, p.OFG_REG_STATUS_CNT, 2)
    response = await tb.write(p.OFG_REG_STATUS, 0xFFFF_FFFF)
    after, _resp = await tb.read(p.OFG_REG_STATUS_CNT)
    if (count, response, after) != (2, OKAY, 2):
        wrong.append(f"STATUS write resp {response}: STATUS_CNT {count} became {after}")
    for tag in tags:
        await tb.wait_status(tag)

    # read-only registers answer OKAY and keep their value
    for name, address in READ_ONLY.items():
        before, _resp = await tb.read(address)
        response = await tb.write(address, 0 if before else 0xFFFF_FFFF)
        seen, _resp = await tb.read(address)
        if response != OKAY or seen != before:
            wrong.append(f"{name} write resp {response}, {before:#x} became {seen:#x}")
    response = await tb.write(p.OFG_REG_CYCLE_LO, 0)
    if response != OKAY:
        wrong.append(f"CYCLE_LO write resp {response}")

    # reserved bits read 0 and take no write
    for name, address, value, kept in RESERVED_WRITES:
        response = await tb.write(address, value)
        seen, _resp = await tb.read(address)
        if (response, seen) != (OKAY, kept):
            wrong.append(f"{name} wrote {value:#x} resp {response}, read {seen:#x}, "
                         f"expected {kept:#x}")
    await tb.write(p.OFG_REG_IRQ_STATUS, 0xFFFF_FF80)
    for name, address, named in NAMED_BITS:
        seen, _resp = await tb.read(address)
        if seen & ~named:
            wrong.append(f"{name} {seen:#x} has reserved bits set ({seen & ~named:#x})")
    engine, _resp = await tb.read(p.OFG_REG_ENGINE)
    if engine >> 16 == 0 or not engine & 2:
        wrong.append(f"setup: ENGINE {engine:#x} shows no active bank")

    # back to the test configuration
    await tb.write(p.OFG_REG_IRQ_MASK, 0)
    await tb.write(p.OFG_REG_VLAN, 0x0000_0003)
    await tb.write(p.OFG_REG_LOG_RD_INDEX, 0)
    await tb.write(p.OFG_REG_LOG_SIZE, 0)
    await tb.configure()
    tb.send(tb.datagram(0x200, tb.bodies(profile, keys)))
    await tb.drain(100)
    assert not wrong, f"{len(wrong)} register rules broken: {wrong}"
    await tb.finish()


# ============================================================================
# LOG_RD_INDEX at or above LOG_SIZE
# ============================================================================
@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_log_read_index_range(dut):
    tb = Testbench(dut, seed=3102, watchdog=40_000)
    await tb.start()
    wrong = []

    # no ring yet, so even slot 0 is outside it
    seen_response = await tb.write(p.OFG_REG_LOG_RD_INDEX, 0)
    if seen_response != SLVERR:
        wrong.append(f"LOG_RD_INDEX write 0 with LOG_SIZE 0: resp {seen_response}")
    await tb.write(p.OFG_REG_LOG_SIZE, 16)

    # value written, response, index after
    steps = [(3, OKAY, 3), (16, SLVERR, 3), (0x0100_0002, OKAY, 2), (0x00FF_FFFF, SLVERR, 2),
             (17, SLVERR, 2), (15, OKAY, 15)]
    for value, response, index in steps:
        seen_response = await tb.write(p.OFG_REG_LOG_RD_INDEX, value)
        seen, _resp = await tb.read(p.OFG_REG_LOG_RD_INDEX)
        if (seen_response, seen) != (response, index):
            wrong.append(f"LOG_RD_INDEX write {value:#x}: resp {seen_response}, index {seen}, "
                         f"expected resp {response}, index {index}")

    # a new size empties the ring
    await tb.write(p.OFG_REG_LOG_SIZE, 8)
    seen, _resp = await tb.read(p.OFG_REG_LOG_RD_INDEX)
    if seen != 0:
        wrong.append(f"LOG_RD_INDEX {seen} after a LOG_SIZE write, expected 0")
    seen_response = await tb.write(p.OFG_REG_LOG_RD_INDEX, 8)
    if seen_response != SLVERR:
        wrong.append(f"LOG_RD_INDEX write 8 with LOG_SIZE 8: resp {seen_response}")
    assert not wrong, f"LOG_RD_INDEX range: {wrong}"


# ============================================================================
# Descriptor bits outside the command's fields
# ============================================================================
SPARE_KEYS = [0x0072_0000 + index for index in range(3)]
SPARE_KEY = 0x0072_0100
SPARE_SLOT = 0x123
SPARE_GROUP = 5
SPARE_WORD0 = 0xFFE0_0000 | (1 << p.OFG_CMD_BANK_BIT) | (1 << p.OFG_CMD_FORCE_BIT) | \
    (1 << p.OFG_CMD_NEXT_BIT)


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_descriptor_spare_bits_ignored(dut):
    tb = Testbench(dut, seed=3103, strict=False, watchdog=150_000)
    await tb.start()
    profile = all_buy_profile(3, seed=3103)
    await engine_light(tb, profile, SPARE_KEYS)
    await open_groups(tb, [SPARE_GROUP])
    await first_switch(tb, profile, SPARE_KEYS)

    async def command(words, op, detail):
        tag = words[0] >> p.OFG_CMD_TAG_LSB & 0xFF
        await tb.doorbell(words)
        status = await tb.wait_status(tag)
        assert (status.op, status.code, status.detail) == (op, p.OFG_ST_OK, detail), \
            f"spare-bit command {op}: op {status.op} code {status.code:#04x} detail " \
            f"{status.detail}, expected code 0 detail {detail}"

    # inst_map with every spare bit of DESC0 and DESC2 set and DESC3 to DESC7 filled
    expected = tb.model.inst_map(SPARE_KEY, SPARE_SLOT, SPARE_GROUP, True, True)
    assert expected == p.OFG_ST_OK
    words = host.inst_map(tb.next_tag(), SPARE_KEY, SPARE_SLOT, SPARE_GROUP, True, True)
    words[0] |= SPARE_WORD0
    words[2] |= 0xFFC0_F000
    words[3:] = [0xA5A5_0000 + index for index in range(5)]
    await command(words, p.OFG_OP_INST_MAP, tb.model.map.placement(SPARE_KEY)[0])

    # reg_set closing group 5 through an index with bits 31:7 set
    tb.model.reg_set(SPARE_GROUP, 0, 0, 1)
    words = host.reg_set(tb.next_tag(), SPARE_GROUP, 0, 0, 1)
    words[0] |= SPARE_WORD0 | (1 << p.OFG_CMD_ENABLE_BIT) | (1 << p.OFG_CMD_RESET_BIT)
    words[1] |= 0xFFFF_FF80
    words[2] |= 0xFF00_0000
    words[3:] = [0x5A5A_0000 + index for index in range(5)]
    await command(words, p.OFG_OP_REG_SET, SPARE_GROUP)
    seq, delta = await outcome(tb, profile, 0x300, [SPARE_KEY] * 3)
    expect(delta, "group 5 closed by a spare-bit reg_set", no_group=3)

    # The group is reopened the same way, and the triggers carry the slot of
    # DESC2 bits 11:0.
    tb.model.reg_set(SPARE_GROUP, 255, 255, 255)
    words = host.reg_set(tb.next_tag(), SPARE_GROUP, 255, 255, 255)
    words[1] |= 0x1234_5680
    await command(words, p.OFG_OP_REG_SET, SPARE_GROUP)
    seq, delta = await outcome(tb, profile, seq, [SPARE_KEY] * 3 + SPARE_KEYS)
    expect(delta, "group 5 reopened", triggers=6)
    slots = sorted({entry.trigger.slot for entry in tb.board.triggers.values()})
    assert SPARE_SLOT in slots, f"triggers from slots {slots}"
    await tb.finish()


# ============================================================================
# eng_halt while halted, eng_resume while running
# ============================================================================
HALT_KEYS = [0x0073_0000 + index for index in range(4)]


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_halt_and_resume_repeated(dut):
    tb = Testbench(dut, seed=3104, strict=False, watchdog=150_000)
    await tb.start()
    profile = all_buy_profile(3, seed=3104)
    await engine_light(tb, profile, HALT_KEYS)
    await first_switch(tb, profile, HALT_KEYS)

    async def engine_state(what, halted):
        engine, _resp = await tb.read(p.OFG_REG_ENGINE)
        count, _resp = await tb.read(p.OFG_REG_STATUS_CNT)
        credit, _resp = await tb.read(p.OFG_REG_CREDIT)
        assert (engine & 1, count, credit) == (halted, 0, 16), \
            f"{what}: ENGINE {engine:#x}, STATUS_CNT {count}, CREDIT {credit:#x}"

    # a second halt while triggers of a frame are still open
    tb.send(tb.datagram(0x300, tb.bodies(profile, HALT_KEYS * 2)))
    await tb.wait_until(lambda: tb.records, 4000, "first trigger")
    await tb.halt()
    await tb.halt()
    await tb.drain(100)
    await engine_state("halted twice", 1)
    seq, delta = await outcome(tb, profile, 0x308, HALT_KEYS)
    expect(delta, "while halted", halted=4)
    await tb.halt()
    seq, delta = await outcome(tb, profile, seq, HALT_KEYS)
    expect(delta, "after a third halt", halted=4)
    await engine_state("halted three times", 1)

    # resume twice, the second while running
    await tb.resume()
    await engine_state("resumed", 0)
    seq, delta = await outcome(tb, profile, seq, HALT_KEYS)
    expect(delta, "after the resume", triggers=4)
    await tb.resume()
    await engine_state("resumed while running", 0)
    seq, delta = await outcome(tb, profile, seq, HALT_KEYS)
    expect(delta, "after the second resume", triggers=4)
    await tb.finish()


# ============================================================================
# Gap bit after logging was off and after a new ring size
# ============================================================================
@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_log_gap_after_disable_and_resize(dut):
    tb = Testbench(dut, seed=3105, watchdog=300_000)
    await tb.start()
    profile = await mixed_engine(tb, 3105)
    before = await read_counters(tb, [p.OFG_STAT_LOG_RING_FULL, p.OFG_STAT_LOG_FIFO_FULL])
    seq = 0x100

    async def batch(count):
        nonlocal seq
        first = len(tb.board.order)
        tb.send(mixed_datagram(tb, profile, seq, count))
        seq += count
        await tb.drain(100)
        return tb.board.order[first:]

    # messages released while logging is off are no drops
    ring = LogHost(tb, LOG_BASE, 16)
    await ring.start()
    logged = await batch(4)
    await ring.collect()
    await tb.write(p.OFG_REG_LOG_CTRL, 0)
    await batch(5)
    await tb.write(p.OFG_REG_LOG_CTRL, 1)
    logged += await batch(4)
    await ring.collect()
    check_records(tb, ring, logged)
    drops = counter_delta(before, await read_counters(tb, list(before)))
    assert drops == {index: 0 for index in before}, f"drops counted with logging off: {drops}"

    # a ring-full drop, then a new size: the first record of the new ring has the gap
    full = await batch(10)
    full += await batch(10)
    await ring.collect()
    check_records(tb, ring, logged + full[:15])
    await logging_off(tb)
    resized = LogHost(tb, LOG_BASE + 0x1000, 32)
    await resized.start()
    after = await batch(4)
    await resized.collect()
    check_records(tb, resized, after, gaps=(0,))

    # a new size with no drop since the last record: no gap
    await logging_off(tb)
    again = LogHost(tb, LOG_BASE + 0x2000, 16)
    await again.start()
    last = await batch(4)
    await again.collect()
    check_records(tb, again, last)
    drops = counter_delta(before, await read_counters(tb, list(before)))
    assert drops[p.OFG_STAT_LOG_RING_FULL] == 5, f"ring-full drops {drops}"
    await tb.finish()


# ============================================================================
# New ring size over records not yet read
# ============================================================================
@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_log_size_over_unread_records(dut):
    tb = Testbench(dut, seed=3107, watchdog=200_000)
    await tb.start()
    profile = await mixed_engine(tb, 3107)
    seq = 0x100

    async def batch(count):
        nonlocal seq
        first = len(tb.board.order)
        tb.send(mixed_datagram(tb, profile, seq, count))
        seq += count
        await tb.drain(100)
        return tb.board.order[first:]

    # six records written, two of them read and freed
    ring = LogHost(tb, LOG_BASE, 16)
    await ring.start()
    await batch(6)
    written = await ring.write_index()
    assert written == 6, f"setup: LOG_WR_INDEX {written} after six messages"
    await tb.write(p.OFG_REG_LOG_RD_INDEX, 2)
    await logging_off(tb)

    # the new size leaves an empty ring at slot 0
    wrong = []
    await tb.write(p.OFG_REG_LOG_SIZE, 8)
    for name, address in (("LOG_WR_INDEX", p.OFG_REG_LOG_WR_INDEX),
                          ("LOG_RD_INDEX", p.OFG_REG_LOG_RD_INDEX)):
        seen, _resp = await tb.read(address)
        if seen != 0:
            wrong.append(f"{name} {seen} after the LOG_SIZE write, expected 0")
    status, _resp = await tb.read(p.OFG_REG_LOG_STATUS)
    if status & 2:
        wrong.append(f"LOG_STATUS {status:#x} shows the new ring full")
    assert not wrong, f"LOG_SIZE over unread records: {wrong}"

    # the next records start at slot 0 with phase 1 and no gap
    resized = LogHost(tb, LOG_BASE, 8)
    await resized.start()
    after = await batch(5)
    await resized.collect()
    check_records(tb, resized, after)
    await tb.finish()


# ============================================================================
# Unknown type in a cut frame
# ============================================================================
CUT_KEYS = [0x0074_0000 + index for index in range(4)]
CUT_COUNTERS = [8, 9, 10, 24, 25, 26, 28]


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_unknown_type_cut_after_type_byte(dut):
    tb = Testbench(dut, seed=3106, watchdog=150_000)
    await tb.start()
    profile = all_buy_profile(3, seed=3106)
    await engine_light(tb, profile, CUT_KEYS)
    await first_switch(tb, profile, CUT_KEYS)
    ring = LogHost(tb, LOG_BASE + 0x4000, 64)
    await ring.start()
    before = await read_counters(tb, CUT_COUNTERS)
    first = len(tb.board.order)

    # last body 32 bytes, frames cut 12 bytes before their end: type byte 0 arrived
    unknown = bytes([UNKNOWN_CODE]) + bytes(tb.rng.getrandbits(8) for _ in range(31))
    bodies = tb.bodies(profile, CUT_KEYS[:2]) + [unknown]
    tb.send(truncated(tb.datagram(0x400, bodies), 12))
    await tb.traffic_idle(60)
    tb.send(truncated(tb.datagram(0x410, tb.bodies(profile, CUT_KEYS[:3])), 12))
    await tb.drain(100)
    delta = counter_delta(before, await read_counters(tb, CUT_COUNTERS))
    await ring.collect()
    logged = tb.board.order[first:]
    seen = [(record.seq, record.unknown, record.abort) for record, _phase in ring.records]
    planned = [(message.seq, int(message.unknown), int(message.aborted)) for message in logged]
    tb.log.info("counters %s, (seq, unknown, abort) per record %s", describe(delta), seen)
    assert seen == planned, f"records {seen}, model {planned}"
    flags = [(unknown, abort) for _seq, unknown, abort in seen]
    assert flags[2] == (1, 0), f"cut message of unknown type: (unknown, abort) {flags[2]}"
    assert flags[5] == (0, 1), f"cut message of a known type: (unknown, abort) {flags[5]}"
    wanted = {8: 6, 9: 1, 10: 1, 24: 6, 25: 1, 26: 1, 28: 1}
    assert delta == wanted, f"counters {delta}, expected {wanted}"
    await tb.finish()


# ============================================================================
# Slot 0 against unmapped, refused messages look no key up
# ============================================================================
ZERO_KEY = 0x0075_0000
OTHER_KEY = 0x0075_0001
LOST_KEY = 0x0BAD_7500
REFUSED_LENGTH = 12
PRICES = [1 << 40, 3 << 44, -(1 << 41), 5 << 43, 7 << 42]


def quote_frame(tb, shell, seq, quotes):
    """quotes: (key, price, length) per message of the state template, length None
    for the whole body."""
    bodies = []
    for key, price, length in quotes:
        body = build_body(tb.rng, shell, 0, STATE_LENGTH, Quote(key, price, 17), tb.model.feed)
        bodies.append(body if length is None else body[:length])
    return with_fcs(udp_frame(build_payload(seq, bodies, tb.model.feed), tb.model.rx))


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_slot_zero_and_refused_not_mapped(dut):
    tb = Testbench(dut, seed=3107, watchdog=150_000)
    await tb.start()
    types = state_types()[:1]
    quantizers = state_quantizers()
    shell = make_profile(None, types, quantizers)
    seq = 0x500

    def frame(quotes):
        nonlocal seq
        data = quote_frame(tb, shell, seq, quotes)
        seq += len(quotes)
        return ("send", data)

    # the refused message carries its key inside its 12 bytes and a price that
    # must not reach the slot
    steps = [("map", ZERO_KEY, 0, 1), ("map", OTHER_KEY, 9, 2),
             frame([(ZERO_KEY, PRICES[0], None), (LOST_KEY, PRICES[1], None)]),
             frame([(ZERO_KEY, PRICES[2], REFUSED_LENGTH), (OTHER_KEY, PRICES[3], None)]),
             frame([(ZERO_KEY, PRICES[4], None), (ZERO_KEY, PRICES[0], None)])]
    values = planned_values(tb, types, quantizers, 3, steps)
    profile = make_profile(probe_ensemble(0, 3107, values), types, quantizers)
    await tb.load(0, profile)
    await open_groups(tb, [1, 2])
    await tb.commit(0)
    ring = LogHost(tb, LOG_BASE + 0x5000, 64)
    await ring.start()
    before = await read_counters(tb, [24, 28])
    first = len(tb.board.order)
    for step in steps:
        if step[0] == "map":
            await tb.inst_map(*step[1:])
        else:
            tb.send(step[1])
            await tb.traffic_idle(60)
    await tb.drain(100)
    await tb.check_deferred()
    await ring.collect()
    logged = tb.board.order[first:]
    check_records(tb, ring, logged)
    delta = counter_delta(before, await read_counters(tb, [24, 28]))

    seen = [(record.slot, record.unmapped, record.abort) for record, _phase in ring.records]
    wanted = [(0, 0, 0), (0, 1, 0), (0, 1, 1), (9, 0, 0), (0, 0, 0), (0, 0, 0)]
    tb.log.info("(slot, unmapped, abort) per record %s, counters %s", seen, describe(delta))
    assert seen == wanted, f"(slot, unmapped, abort) {seen}, expected {wanted}"
    assert delta == {24: 6, 28: 2}, f"counters {delta}"
    slots = sorted({entry.trigger.slot for entry in tb.board.triggers.values()})
    assert slots == [0, 9], f"triggers from slots {slots}"
    await tb.finish()


# ============================================================================
# Keys sharing a slot, a disabled slot keeps its state current
# ============================================================================
SHARED_KEYS = [0x0079_0001, 0x0079_0002]
SHARED_SLOT = 7
SHARED_PRICES = [1 << 40, 3 << 43, -(1 << 42), 9 << 41, 5 << 44]


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_shared_slot_and_disabled_updates(dut):
    tb = Testbench(dut, seed=3111, strict=False, watchdog=200_000)
    await tb.start()
    types = state_types()[:1]
    quantizers = state_quantizers()
    shell = make_profile(None, types, quantizers)
    first, second = SHARED_KEYS
    price = SHARED_PRICES
    seq = 0x600

    def frame(keys_prices, **outcome_counts):
        nonlocal seq
        data = quote_frame(tb, shell, seq, [(key, value, None) for key, value in keys_prices])
        seq += len(keys_prices)
        return ("send", data, outcome_counts, seq - len(keys_prices))

    # Group 2 stays closed from reset, and the map edits go through either key.
    steps = [("map", first, SHARED_SLOT, 1), ("map", second, SHARED_SLOT, 1, True, False),
             frame([(first, price[0]), (second, price[1]), (first, price[2])], triggers=3),
             ("map", second, SHARED_SLOT, 2, True, False),
             frame([(first, price[3]), (second, price[4])], no_group=2),
             ("map", first, SHARED_SLOT, 1, False, False),
             frame([(second, price[0]), (first, price[1])], disabled=2),
             ("map", second, SHARED_SLOT, 1, True, False),
             frame([(first, price[2]), (second, price[3])], triggers=2)]
    values = planned_values(tb, types, quantizers, 3, [step[:2] if step[0] == "send" else step
                                                        for step in steps])
    profile = make_profile(probe_ensemble(0, 3111, values), types, quantizers)
    await tb.load(0, profile)
    await open_groups(tb, [1])
    await tb.commit(0)
    await first_switch(tb, profile, [first])
    ring = LogHost(tb, LOG_BASE + 0x6000, 64)
    await ring.start()
    for step in steps:
        if step[0] == "map":
            await tb.traffic_idle(60)
            await tb.inst_map(*step[1:])
            continue
        before = await read_counters(tb, list(range(16, 24)))
        tb.send(step[1])
        await tb.drain(80)
        delta = counter_delta(before, await read_counters(tb, list(range(16, 24))))
        expect(delta, f"frame from seq {step[3]:#x}", **step[2])
    await tb.check_deferred()
    await ring.collect()
    check_records(tb, ring, tb.board.order[ring.first:])
    await tb.finish()


# ============================================================================
# Sequence fields that run past the feed header, short payloads
# ============================================================================
LAYOUT_KEYS = [0x0076_0000 + index for index in range(3)]

# header length, sequence offset, sequence width field
LAYOUTS = [(6, 4, 4), (3, 1, 0), (4, 4, 2), (2, 5, 1), (0, 0, 4), (9, 1, 0)]
SHORT_COUNTERS = [7, 8, 9, 10, 11, 12, 13, 24]


def header_sequence(payload, header_length, offset, width):
    """Header sequence from the bytes of the field that lie inside the header."""
    width = width or 8
    field = payload[offset:min(offset + width, header_length)] if offset < header_length else b""
    return int.from_bytes(field, "big") & 0xFFFF_FFFF


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_feed_layout_corners(dut):
    tb = Testbench(dut, seed=3108, watchdog=200_000)
    await tb.start()
    profile = all_buy_profile(1, seed=3108)
    await engine_light(tb, profile, LAYOUT_KEYS)
    await first_switch(tb, profile, LAYOUT_KEYS)
    expected = []
    setup = set(tb.board.triggers)

    for header_length, offset, width in LAYOUTS:
        await tb.traffic_idle(50)
        feed = FeedConfig(header_length=header_length, seq_offset=offset, seq_width=width)
        value = host.feed_register(feed)
        response = await tb.write(p.OFG_REG_FEED, value)
        seen, _resp = await tb.read(p.OFG_REG_FEED)
        assert (response, seen) == (OKAY, value), \
            f"FEED write {value:#x}: resp {response}, FEED {seen:#x}"
        tb.model.feed = feed
        for _ in range(3):
            keys = [tb.rng.choice(LAYOUT_KEYS) for _ in range(3)]
            payload = bytearray(tb.rng.getrandbits(8) for _ in range(header_length))
            for body in tb.bodies(profile, keys):
                payload += len(body).to_bytes(2, "big") + body
            data = with_fcs(udp_frame(bytes(payload), tb.model.rx))
            header = header_sequence(payload, header_length, offset, width)
            expected += [(header + index) & 0xFFFF_FFFF for index in range(len(keys))]
            tb.send(data)
        await tb.drain(100)
    seqs = sorted(entry.trigger.seq for key, entry in tb.board.triggers.items()
                  if key not in setup)
    assert seqs == sorted(expected), \
        f"trigger sequences {[hex(seq) for seq in seqs]}, expected " \
        f"{[hex(seq) for seq in sorted(expected)]}"

    # a payload shorter than the header: admitted and framed, nothing more
    await tb.traffic_idle(50)
    feed = FeedConfig(header_length=40)
    await tb.write(p.OFG_REG_FEED, host.feed_register(feed))
    tb.model.feed = feed
    before = await read_counters(tb, SHORT_COUNTERS)
    body = tb.bodies(profile, LAYOUT_KEYS[:1])[0]
    payload = len(body).to_bytes(2, "big") + body[:28]
    tb.send(with_fcs(udp_frame(payload, tb.model.rx)))
    await tb.drain(100)
    delta = counter_delta(before, await read_counters(tb, SHORT_COUNTERS))
    wanted = {index: int(index in (7, 13)) for index in SHORT_COUNTERS}
    assert delta == wanted, f"short payload: counters {delta}, expected {wanted}"
    tb.model.feed = FeedConfig()
    await tb.write(p.OFG_REG_FEED, host.feed_register(tb.model.feed))
    await tb.finish()


# ============================================================================
# Counter 13 counts datagrams as the framer starts them
# ============================================================================
FRAMED_KEYS = [0x0077_0000 + index for index in range(3)]


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_datagram_framed_counter(dut):
    tb = Testbench(dut, seed=3109, watchdog=120_000)
    profile = all_buy_profile(3, seed=3109)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 8)
    dut.rst_n.value = 1
    tb.forget()
    await tb.configure()

    # the walk holds the framer, so admitted datagrams wait unstarted
    for index in range(3):
        tb.send(tb.datagram(0x100 + 8 * index, tb.bodies(profile, FRAMED_KEYS * 2)))
    await tb.traffic_idle(100)
    during = await read_counters(tb, [7, 13])
    walked = tb.cycle
    assert walked < RESET_WALK, f"setup: read at cycle {walked}, after the walk"
    assert during[7] == 3 and during[13] < during[7], f"during the walk: {describe(during)}"

    # datagrams of every kind once the walk is over
    await ClockCycles(dut.clk, RESET_WALK)
    await engine_light(tb, profile, FRAMED_KEYS)
    await first_switch(tb, profile, FRAMED_KEYS)
    rx = tb.model.rx
    feed = tb.model.feed
    datagrams = [build_payload(0x200, tb.bodies(profile, FRAMED_KEYS), feed), b"",
                 bytes(feed.header_length - 4), build_payload(0x210, [], feed, tail=bytes(2)),
                 build_payload(0x220, tb.bodies(profile, FRAMED_KEYS[:1]), feed)]
    before = await read_counters(tb, [7, 13])
    for payload in datagrams:
        tb.send(with_fcs(udp_frame(payload, rx)))
    tb.send(with_fcs(udp_frame(datagrams[0], rx, port=rx.udp_port + 1)))
    await tb.drain(100)
    delta = counter_delta(before, await read_counters(tb, [7, 13]))
    admitted = sum(1 for result, _timing in list(tb.board.frames.values())[-6:]
                   if result.drop is None)
    assert admitted == len(datagrams), f"setup: model admits {admitted}"
    assert delta == {7: admitted, 13: admitted}, f"after the walk: {describe(delta)}"
    await tb.finish()


# ============================================================================
# First map command taken at the end of the reset walk
# ============================================================================
@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_reset_walk_first_command(dut):
    tb = Testbench(dut, seed=3110, watchdog=60_000)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 8)
    dut.rst_n.value = 1
    tb.forget()
    rises = {}

    async def watch():
        while len(rises) < 2:
            await RisingEdge(dut.clk)
            await ReadOnly()
            for name in ("s_axil_awready", "irq"):
                if name not in rises and getattr(dut, name).value.is_resolvable \
                        and int(getattr(dut, name).value):
                    rises[name] = tb.cycle
    watcher = cocotb.start_soon(watch())

    # awready rises one edge after the release, so the release is the edge before
    await tb.write(p.OFG_REG_IRQ_MASK, 1)
    expected = tb.model.inst_map(0x0078_0000, 12, 3)
    tag = tb.next_tag()
    await tb.doorbell(host.inst_map(tag, 0x0078_0000, 12, 3))
    await tb.wait_until(lambda: "irq" in rises, 2 * RESET_WALK, "irq of the map status")
    await watcher
    release = rises["s_axil_awready"] - 1
    status = await tb.wait_status(tag)
    tb.log.info("release at edge %d, irq high from edge %d", release, rises["irq"])
    assert status.code == expected, f"status code {status.code:#04x}"
    assert rises["irq"] - release == RESET_WALK + 5, \
        f"irq rose {rises['irq'] - release} edges after the release, expected " \
        f"{RESET_WALK + 5} (status at R + 4,100, irq one cycle later)"
