# ============================================================================
# test_log_error_window.py
# Log records released around a write error response
# ============================================================================

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from ofgmodel import params as p
from ofgmodel.ensemble import random_ensemble
from ofgmodel.feed import Quote, build_body
from ofgmodel.profile import MessageType, field_entry
from ofgmodel.stats import log_fields
from ofgtb import Testbench
from tbx_host import (WriteErrors, bit, counter_delta, describe, engine_light, first_switch,
                      read_counters)
from tbx_profiles import key_entry, make_profile
from test_log import FIELDS, LogHost

LOG_BASE = 0x7_D000_0000
LOG_SLOTS = 4096
LOG_COUNTERS = [p.OFG_STAT_LOG_WRITTEN, p.OFG_STAT_LOG_RING_FULL, p.OFG_STAT_LOG_FIFO_FULL,
                p.OFG_STAT_LOG_ERROR]
LOG_BUSY = 1 << p.OFG_LOG_ST_BUSY
FIRST_LENGTH = 32
SECOND_LENGTH = 32
UNMAPPED = 0x0BAD_0036
FEATURES = [0, 1, 2]
# write-response latency, from the wlast handshake to the bresp handshake
LATENCIES = range(5, 16)
# Cycles from the error response's handshake to the second record's burst in
# the same frame without the error. Every latency must reach each covered one,
# and the second record cannot come earlier than two cycles ahead.
OFFSETS = range(-3, 11)
COVERED = range(-2, 11)
EXTRA_STEP = 4
EXTRA_LIMIT = 240


# ----------------------------------------------------------------------------
# Write channels by cycle, and a held write response
# ----------------------------------------------------------------------------
class WritePorts:
    """AW, wlast and B handshakes on m_axi, by cycle counted from the
    testbench's own start. The write response of every burst is held for
    delay cycles before the memory model presents it."""

    def __init__(self, tb):
        self.tb = tb
        self.cycle = 0
        self.addresses = []
        self.lasts = []
        self.responses = []
        self.delay = 0
        channel = tb.ram.write_if.b_channel
        self._send = channel.send
        channel.send = self._held_send
        cocotb.start_soon(self._run())

    async def _held_send(self, transaction):
        if self.delay:
            await ClockCycles(self.tb.dut.clk, self.delay)
        return await self._send(transaction)

    async def _run(self):
        dut = self.tb.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            if bit(dut.m_axi_awvalid) and bit(dut.m_axi_awready):
                self.addresses.append((self.cycle, int(dut.m_axi_awaddr.value)))
            if bit(dut.m_axi_wvalid) and bit(dut.m_axi_wready) and bit(dut.m_axi_wlast):
                self.lasts.append(self.cycle)
            if bit(dut.m_axi_bvalid) and bit(dut.m_axi_bready):
                self.responses.append((self.cycle, int(dut.m_axi_bresp.value)))

    def mark(self):
        return len(self.addresses), len(self.lasts), len(self.responses)

    def since(self, mark):
        return (self.addresses[mark[0]:], self.lasts[mark[1]:], self.responses[mark[2]:])


# ----------------------------------------------------------------------------
# One datagram of two messages
# ----------------------------------------------------------------------------
def short_fields_profile(seed):
    """One type whose fields all end by body byte 10, so a message is
    decided early and released at its end."""
    entries = [key_entry(1)] + [field_entry(5 + 2 * index, 2, feature=feature, signed=True)
                                for index, feature in enumerate(FEATURES)]
    return make_profile(random_ensemble(3, seed, FEATURES), [MessageType(0x63, entries)])


class Bench:
    def __init__(self, tb, ports, host, profile):
        self.tb = tb
        self.ports = ports
        self.host = host
        self.profile = profile
        self.seq = 0x9000
        self.first = self.body(FIRST_LENGTH)
        self.second = self.body(SECOND_LENGTH + EXTRA_LIMIT)

    def body(self, length):
        return build_body(self.tb.rng, self.profile, 0, length, Quote(UNMAPPED), self.tb.model.feed)

    async def idle(self):
        tb = self.tb
        await tb.traffic_idle(40)
        for _ in range(400):
            status, _resp = await tb.read(p.OFG_REG_LOG_STATUS)
            if not status & LOG_BUSY:
                return status
            await ClockCycles(tb.dut.clk, 8)
        raise AssertionError(f"LOG_STATUS {status:#x} still busy")

    async def pair(self, extra):
        """Send the two messages into an idle receive side, so the frame
        starts in lane 0; returns the start cycle, the port events and the
        counter steps."""
        tb = self.tb
        while not tb.xgmii.empty() or tb.xgmii.active:
            await RisingEdge(tb.dut.clk)
        await ClockCycles(tb.dut.clk, 8)
        before = await read_counters(tb, LOG_COUNTERS)
        mark = self.ports.mark()
        start = self.ports.cycle
        tb.send(tb.datagram(self.seq, [self.first, self.second[:SECOND_LENGTH + extra]]),
                lane4=False)
        self.seq += 2
        await self.idle()
        delta = counter_delta(before, await read_counters(tb, LOG_COUNTERS))
        return start, self.ports.since(mark), delta

    async def reference(self, extra):
        """Second record's burst against the first one's, with no error."""
        start, (addresses, _lasts, _responses), delta = await self.pair(extra)
        await self.host.collect()
        if delta[p.OFG_STAT_LOG_WRITTEN] != 2 or len(addresses) not in (1, 2):
            raise AssertionError(f"setup: reference of {extra} extra bytes, counters "
                                 f"{describe(delta)}, {len(addresses)} bursts")
        if len(addresses) == 1:
            return None
        return addresses[1][0] - addresses[0][0], addresses[0][0] - start


# ============================================================================
# Second record around the error response (Interface Specification, section 8.3)
# ============================================================================
@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_record_after_error_response(dut):
    """The first record's burst is answered SLVERR after a write-response
    latency of 5 to 15 cycles, and the second message is lengthened so that
    its record reaches the log in each cycle from before the error response
    to well after it. The records of the failed burst and every record still
    queued are discarded and counted under no counter, and a record released
    with LOG_CTRL.enable clear is not counted either, so counter 36 never
    moves. After LOG_CTRL.enable is written again, the next record lands on
    the failed slot with its gap bit set. Every message is decided well ahead
    of its end, so its record is released at its end."""
    tb = Testbench(dut, seed=3601, watchdog=900_000)
    ports = WritePorts(tb)
    await tb.start()
    profile = short_fields_profile(3601)
    await engine_light(tb, profile, [])
    await first_switch(tb, profile, [UNMAPPED])
    host = LogHost(tb, LOG_BASE, LOG_SLOTS)
    await host.start()
    bench = Bench(tb, ports, host, profile)
    wrong = []
    trials = []

    # burst of the second record per length, and the unheld response latency
    references = {}
    _start, (_addresses, lasts, responses), _delta = await bench.pair(0)
    await host.collect()
    natural = responses[0][0] - lasts[0]
    for extra in range(0, EXTRA_LIMIT + 1, EXTRA_STEP):
        references[extra] = await bench.reference(extra)
    tb.log.info("response latency unheld %d; second burst after the first, first burst "
                "after the start, per extra byte count: %s", natural, references)

    async def trial(latency, extra):
        written = await host.write_index()
        errors = WriteErrors(tb.ram, LOG_BASE, LOG_BASE + 16 * LOG_SLOTS)
        ports.delay = latency - natural
        start, (addresses, lasts, responses), delta = await bench.pair(extra)
        ports.delay = 0
        errors.remove()
        control, _resp = await tb.read(p.OFG_REG_LOG_CTRL)
        index = await host.write_index()
        if not responses or not addresses:
            raise AssertionError(f"setup: latency {latency}, {extra} extra bytes: no burst")
        handshake = responses[0][0]
        seen_latency = handshake - lasts[0]
        reference = references.get(extra)
        offset = None if reference is None else addresses[0][0] + reference[0] - handshake
        if reference is not None and addresses[0][0] - start != reference[1]:
            wrong.append(f"setup: latency {latency}, {extra} extra bytes: first burst "
                         f"{addresses[0][0] - start} cycles after the start, {reference[1]} "
                         f"without the error")
        name = (f"latency {seen_latency}, {extra} extra bytes, second burst "
                f"{'in the first' if offset is None else f'{offset:+d} cycles'} from the error")
        trials.append((seen_latency, extra, offset, delta[p.OFG_STAT_LOG_FIFO_FULL]))
        tb.log.info("%s: %d bursts, counters %s", name, len(addresses), describe(delta))

        expected = {p.OFG_STAT_LOG_WRITTEN: 0, p.OFG_STAT_LOG_RING_FULL: 0,
                    p.OFG_STAT_LOG_FIFO_FULL: 0, p.OFG_STAT_LOG_ERROR: len(addresses)}
        if delta != expected:
            wrong.append(f"{name}: counters {describe(delta)}, expected {describe(expected)}")
        if control & 1 or index != written:
            wrong.append(f"{name}: LOG_CTRL {control:#x}, LOG_WR_INDEX {index} (was {written})")
        if seen_latency != latency:
            wrong.append(f"setup: {name}, latency {latency} asked for")

        # The next record after re-enable takes the failed slot with its gap bit.
        await tb.write(p.OFG_REG_LOG_CTRL, 1)
        before = await read_counters(tb, LOG_COUNTERS)
        first = len(tb.board.order)
        tb.send(tb.datagram(bench.seq, [bench.first]))
        bench.seq += 1
        await bench.idle()
        after = counter_delta(before, await read_counters(tb, LOG_COUNTERS))
        taken = await host.collect()
        messages = tb.board.order[first:]
        if len(taken) != 1 or len(messages) != 1:
            wrong.append(f"{name}: {len(taken)} records after the re-enable")
            return handshake - addresses[0][0]
        record, _phase = taken[0]
        got = (record.fields(FIELDS), record.gap, host.ring.read_index - 1,
               after[p.OFG_STAT_LOG_WRITTEN], after[p.OFG_STAT_LOG_FIFO_FULL])
        want = (log_fields(messages[0]), 1, written, 1, 0)
        if got != want:
            wrong.append(f"{name}: record after the re-enable (fields, gap, slot, counters 34 "
                         f"and 36) {got}, expected {want}")
        return handshake - addresses[0][0]

    for latency in LATENCIES:
        # the first trial of a latency places the error response after the first burst
        after_first = await trial(latency, 0)
        seen_latency = trials[-1][0]
        for extra, reference in references.items():
            if reference is None or reference[0] - after_first not in OFFSETS:
                continue
            if not any(item[0] == seen_latency and item[2] == reference[0] - after_first
                       for item in trials):
                await trial(latency, extra)

    covered = {}
    for seen_latency, _extra, offset, _count in trials:
        covered.setdefault(seen_latency, set()).add(offset)
    tb.log.info("offsets of the second burst per latency: %s",
                {latency: sorted(o for o in offsets if o is not None)
                 for latency, offsets in covered.items()})
    for latency in LATENCIES:
        if not set(COVERED) <= covered.get(latency, set()):
            wrong.append(f"setup: latency {latency} covers offsets "
                         f"{sorted(o for o in covered.get(latency, set()) if o is not None)}")
    counted = [(latency, extra, offset) for latency, extra, offset, count in trials if count]
    if counted:
        tb.log.info("counter 36 moved at (latency, extra bytes, offset): %s", counted)
    for line in wrong:
        tb.board.error(line)
    await tb.finish()
