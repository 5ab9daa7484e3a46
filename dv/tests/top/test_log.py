# ============================================================================
# test_log.py
# Decision log records, ring, drops and write errors
# ============================================================================

import cocotb
from cocotb.triggers import ClockCycles

from ofgmodel import params as p
from ofgmodel.log import RECORD_BYTES, LogRecord, Ring
from ofgmodel.profiles import standard_profile
from ofgmodel.stats import early_bounds, log_fields
from ofgtb import Testbench
from tbx_host import (WriteErrors, counter_delta, engine_light, first_switch, irq_status,
                      map_keys, read_counters)

KEYS = [0x00C8_0000 + index for index in range(8)]
UNMAPPED = [0x0DEA_0000 + index for index in range(3)]
LOG_BASE = 0x7_0000_0000
CYCLE_SLACK = 16
DECISION_WINDOW = 400
LOG_COUNTERS = [24, p.OFG_STAT_LOG_WRITTEN, p.OFG_STAT_LOG_RING_FULL,
                p.OFG_STAT_LOG_FIFO_FULL, p.OFG_STAT_LOG_ERROR]
FIELDS = ("seq", "score", "epoch", "slot", "decision", "canary", "unmapped", "abort", "unknown",
          "no_model")


# ----------------------------------------------------------------------------
# Host side of the ring
# ----------------------------------------------------------------------------
class LogHost:
    def __init__(self, tb, base, size):
        self.tb = tb
        self.ring = Ring(base, size)
        self.records = []
        self.cycle_offset = None

    async def start(self):
        tb = self.tb
        await tb.write(p.OFG_REG_LOG_BASE_LO, self.ring.base & 0xFFFF_FFFF)
        await tb.write(p.OFG_REG_LOG_BASE_HI, self.ring.base >> 32)
        await tb.write(p.OFG_REG_LOG_SIZE, self.ring.size)
        await tb.write(p.OFG_REG_LOG_RD_INDEX, 0)
        await tb.write(p.OFG_REG_LOG_CTRL, 1)
        cycle, _resp = await tb.read(p.OFG_REG_CYCLE_LO)
        self.cycle_offset = cycle - tb.cycle
        self.first = len(tb.board.order)

    async def write_index(self):
        value, _resp = await self.tb.read(p.OFG_REG_LOG_WR_INDEX)
        return value

    async def collect(self, free=True):
        """Read every record up to LOG_WR_INDEX, and free the slots when told."""
        written = await self.write_index()
        taken = []
        while self.ring.read_index != written:
            address = self.ring.address(self.ring.read_index)
            record = LogRecord.decode(self.tb.ram.read(address, RECORD_BYTES))
            taken.append((record, self.ring.phase()))
            self.ring.advance()
        if free:
            await self.tb.write(p.OFG_REG_LOG_RD_INDEX, self.ring.read_index)
        self.records += taken
        return taken

    async def follow(self, done, period=48):
        while not done():
            await self.collect()
            await ClockCycles(self.tb.dut.clk, period)
        await self.collect()


def check_records(tb, host, messages, gaps=()):
    """Every record against its message: fields, early bit, phase, gap, cycle."""
    records = host.records
    if len(records) != len(messages):
        tb.board.error(f"{len(records)} log records for {len(messages)} messages")
    for index, ((record, phase), message) in enumerate(zip(records, messages)):
        expected = log_fields(message)
        seen = record.fields(FIELDS)
        if seen != expected:
            tb.board.error(f"log record {index}: {seen}, expected {expected}")
            continue
        must, may = early_bounds(message)
        if record.early < must or record.early > may:
            tb.board.error(f"log record {index} seq {message.seq:#x}: early {record.early}")
        if (record.phase, record.gap, record.reserved) != (phase, int(index in gaps), 0):
            tb.board.error(f"log record {index}: phase {record.phase} gap {record.gap} "
                           f"reserved {record.reserved}, expected phase {phase} gap "
                           f"{int(index in gaps)}")
        timing = tb.board.frames[message.stamp & ((1 << 39) - 1)][1]
        decided = (record.cycle - host.cycle_offset) & 0xFFFF_FFFF
        if not timing.start_cycle - CYCLE_SLACK <= decided <= timing.end_cycle + DECISION_WINDOW:
            tb.board.error(f"log record {index}: decision cycle {decided} outside the frame's "
                           f"cycles {timing.start_cycle} to {timing.end_cycle}")


async def mixed_engine(tb, seed, early=True):
    profile = standard_profile(1, seed, early=early)
    await engine_light(tb, profile, KEYS)
    await first_switch(tb, profile, KEYS)
    return profile


def mixed_datagram(tb, profile, seq, count=10):
    keys = [tb.rng.choice(KEYS + UNMAPPED) for _ in range(count)]
    return tb.datagram(seq, tb.bodies(profile, keys))


# ============================================================================
# One record per message in message order, around the ring several times
# ============================================================================
@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_log_records_and_wrap(dut):
    tb = Testbench(dut, seed=1501, watchdog=300_000)
    await tb.start()
    profile = await mixed_engine(tb, 1501)
    host = LogHost(tb, LOG_BASE, 37)
    await host.start()
    before = await read_counters(tb, LOG_COUNTERS)

    seq = 0x100
    for _ in range(10):
        tb.send(mixed_datagram(tb, profile, seq))
        seq += 10
    running = [True]
    follower = cocotb.start_soon(host.follow(lambda: not running[0]))
    await tb.drain(200)
    running[0] = False
    await follower
    delta = counter_delta(before, await read_counters(tb, LOG_COUNTERS))

    logged = tb.board.order[host.first:]
    check_records(tb, host, logged)
    tb.log.info("%d records over %d passes, counters %s", len(host.records), host.ring.passes,
                delta)
    assert host.ring.passes >= 2, "the ring did not wrap twice"
    assert delta[p.OFG_STAT_LOG_WRITTEN] == len(logged) == delta[24]
    assert delta[p.OFG_STAT_LOG_RING_FULL] == delta[p.OFG_STAT_LOG_FIFO_FULL] == 0
    status, _resp = await tb.read(p.OFG_REG_LOG_STATUS)
    assert status == 0, f"LOG_STATUS {status:#x} with the log idle"
    await tb.finish()


# ============================================================================
# Ring full: drops counted, the feed unaffected, the gap bit after
# ============================================================================
@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_log_ring_full(dut):
    """The host reads nothing, so a ring of 16 slots keeps the first 15
    records and drops every later one as ring full. Frames run back to back
    and every message must still be evaluated. Once the host frees the ring
    the next record carries the gap bit."""
    tb = Testbench(dut, seed=1502, watchdog=300_000)
    await tb.start()
    profile = await mixed_engine(tb, 1502)
    host = LogHost(tb, LOG_BASE + 0x1000, 16)
    await host.start()
    await tb.write(p.OFG_REG_IRQ_STATUS, 0x7F)
    before = await read_counters(tb, LOG_COUNTERS + [6])

    seq = 0x200
    for _ in range(10):
        tb.send(mixed_datagram(tb, profile, seq, 4))
        seq += 4
    await tb.drain(200)
    delta = counter_delta(before, await read_counters(tb, LOG_COUNTERS + [6]))
    total = len(tb.board.order) - host.first
    tb.log.info("ring full: counters %s", delta)
    assert delta[6] == 0, f"{delta[6]} datagrams dropped by admission"
    assert delta[p.OFG_STAT_LOG_WRITTEN] == 15, f"{delta[p.OFG_STAT_LOG_WRITTEN]} written"
    assert delta[p.OFG_STAT_LOG_RING_FULL] == total - 15, "ring-full drops"
    status, _resp = await tb.read(p.OFG_REG_LOG_STATUS)
    assert status & (1 << p.OFG_LOG_ST_FULL), f"LOG_STATUS {status:#x} not full"
    assert (await irq_status(tb)) >> p.OFG_IRQ_LOG_FULL & 1, "cause 5 not set"

    # host frees the ring, next record reports the loss
    await host.collect()
    first = len(tb.board.order)
    tb.send(mixed_datagram(tb, profile, seq, 4))
    await tb.drain(200)
    await host.collect()
    kept = tb.board.order[host.first:host.first + 15]
    check_records(tb, host, kept + tb.board.order[first:], gaps=(15,))
    await tb.finish()


# ============================================================================
# Write error response
# ============================================================================
@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_log_write_error(dut):
    """Slots 20 to 23 answer SLVERR. Logging stops with LOG_CTRL.enable clear,
    the write index stays at the first slot of the failed burst, cause 6 and
    LOG_STATUS bit 2 are set; after the re-enable the next record is written
    over the failed slots with its gap bit."""
    tb = Testbench(dut, seed=1503, watchdog=300_000)
    await tb.start()
    profile = await mixed_engine(tb, 1503)
    base = LOG_BASE + 0x2000
    host = LogHost(tb, base, 64)
    await host.start()
    await tb.write(p.OFG_REG_IRQ_STATUS, 0x7F)
    errors = WriteErrors(tb.ram, base + 20 * RECORD_BYTES, base + 24 * RECORD_BYTES)
    before = await read_counters(tb, LOG_COUNTERS)

    seq = 0x300
    for _ in range(4):
        tb.send(mixed_datagram(tb, profile, seq, 10))
        seq += 10
    await tb.drain(200)
    delta = counter_delta(before, await read_counters(tb, LOG_COUNTERS))
    index = await host.write_index()
    control, _resp = await tb.read(p.OFG_REG_LOG_CTRL)
    status, _resp = await tb.read(p.OFG_REG_LOG_STATUS)
    cause = await irq_status(tb)
    tb.log.info("after the error: counters %s, WR_INDEX %d, CTRL %#x, STATUS %#x, hits %d",
                delta, index, control, status, errors.hits)
    assert errors.hits, "no write reached the error window"
    assert delta[p.OFG_STAT_LOG_ERROR] >= 1, "write error not counted"
    assert control & 1 == 0, "LOG_CTRL.enable still set after the error"
    assert status & (1 << p.OFG_LOG_ST_ERROR), f"LOG_STATUS {status:#x}"
    assert cause >> p.OFG_IRQ_LOG_ERROR & 1, "cause 6 not set"
    assert index <= 20, f"write index {index} moved past the failed burst"
    written = index
    await host.collect()

    # nothing is written while stopped
    tb.send(mixed_datagram(tb, profile, seq, 5))
    seq += 5
    await tb.drain(200)
    assert await host.write_index() == written, "records written while stopped"

    # re-enable: writes resume at the failed slot with the gap bit
    errors.remove()
    await tb.write(p.OFG_REG_LOG_CTRL, 1)
    status, _resp = await tb.read(p.OFG_REG_LOG_STATUS)
    assert not status & (1 << p.OFG_LOG_ST_ERROR), f"LOG_STATUS {status:#x} after re-enable"
    first = len(tb.board.order)
    tb.send(mixed_datagram(tb, profile, seq, 6))
    await tb.drain(200)
    await host.collect()
    kept = tb.board.order[host.first:host.first + written]
    check_records(tb, host, kept + tb.board.order[first:], gaps=(written,))
    await tb.finish()


# ============================================================================
# Log writes racing an image load on the manager port
# ============================================================================
@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_log_during_image_load(dut):
    """Traffic logs records while bank 1 loads; the load ends OK, every record
    is written, and traffic after the commit is scored under the new image."""
    tb = Testbench(dut, seed=1504, watchdog=300_000)
    await tb.start()
    profile = await mixed_engine(tb, 1504)
    host = LogHost(tb, LOG_BASE + 0x8000, 512)
    await host.start()

    seq = 0x400
    for _ in range(12):
        tb.send(mixed_datagram(tb, profile, seq, 10))
        seq += 10
    second = standard_profile(1, 1505, early=True)
    await tb.load(1, second)
    await tb.drain(200)
    await tb.commit(1)
    tb.send(mixed_datagram(tb, second, seq, 10))
    await tb.drain(200)
    await tb.check_deferred()
    await host.collect()
    check_records(tb, host, tb.board.order[host.first:])
    await tb.finish()


# ============================================================================
# Messages that look no key up
# ============================================================================
UNKNOWN_CODE = 0x7E
REFUSED_LENGTH = 8


def unlooked_bodies(tb, profile, kind, count):
    """Bodies of one kind that end without a map lookup: no bank, unknown type,
    or refused by the length checks with the key bytes inside the body."""
    if kind == "unknown":
        return [bytes([UNKNOWN_CODE]) + bytes(tb.rng.getrandbits(8) for _ in range(31))
                for _ in range(count)]
    if kind == "refused":
        return [body[:REFUSED_LENGTH] for body in tb.bodies(profile, KEYS[:count])]
    return tb.bodies(profile, UNMAPPED * 3)[:count]


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_log_messages_without_lookup(dut):
    """Every context first carries a mapped message, then one that is never
    mapped, so the record of the second must not keep the first one's slot."""
    tb = Testbench(dut, seed=1506, watchdog=300_000)
    await tb.start()
    host = LogHost(tb, LOG_BASE + 0xC000, 256)
    await host.start()
    profile = standard_profile(1, 1506, early=True)

    # no active bank yet
    await tb.load(0, profile)
    tb.send(tb.datagram(0x100, tb.bodies(profile, KEYS[:6])))
    await tb.drain(100)
    await map_keys(tb, KEYS)
    await tb.commit(0)
    await first_switch(tb, profile, KEYS)

    seq = 0x200
    for kind in ("unknown", "refused", "unmapped", "unknown", "refused"):
        bodies = tb.bodies(profile, KEYS) + unlooked_bodies(tb, profile, kind, len(KEYS))
        tb.send(tb.datagram(seq, bodies))
        seq += len(bodies)
        await tb.traffic_idle(60)
    await tb.drain(200)
    await tb.check_deferred()
    await host.collect()
    logged = tb.board.order[host.first:]
    kinds = {"no bank": sum(message.no_model for message in logged),
             "unknown": sum(message.unknown for message in logged),
             "refused": sum(message.refused for message in logged)}
    tb.log.info("%d records, %s", len(host.records), kinds)
    assert all(kinds.values()), f"stimulus lacks a kind: {kinds}"
    check_records(tb, host, logged)
    await tb.finish()
