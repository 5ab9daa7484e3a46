# ============================================================================
# test_release_edges.py
# Frame ends, truncation, log recovery and admission at their edges
# ============================================================================

import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge
from cocotbext.eth import XgmiiFrame

from ofgmodel import host
from ofgmodel import params as p
from ofgmodel.ensemble import Ensemble, Tree
from ofgmodel.feed import Quote, build_body, build_payload
from ofgmodel.frames import PREAMBLE, fcs, udp_frame
from ofgmodel.profile import ROLE_KEY, ROLE_PRICE, MessageType, derived_entry, field_entry
from ofgmodel.profiles import KEY_FEATURE, PRICE_BASE, SELL_NEVER, _quantizers, all_buy_profile
from ofgmodel.stats import log_fields
from ofgtb import PendingFrame, Testbench
from tbx_host import (counter_delta, describe, engine_light, first_switch, latency_limit,
                      measure, read_counters)
from tbx_profiles import make_profile
from test_log import FIELDS, LogHost
from test_log_error_window import short_fields_profile
from test_rx_edges import admitted, expected_counts, not_an_fcs
from test_spec_admission import service

STAMP_MASK = (1 << p.OFG_STAMP_W) - 1
FRAME_COUNTERS = [0, 1, 2, 3, 4, 5, 6, 7, 43, 44]
ABORTED = 10
RETIRED = 24
ETH_HEADER = 14
VLAN_TAG = 4
IP_UDP = 20 + 8
FCS_BYTES = 4
WORD_BYTES = 8
# counters include a frame at most seven cycles after its end word
COUNT_SETTLE = 16


def bit(signal):
    value = signal.value
    return int(value) if value.is_resolvable else 0


async def source_idle(tb):
    """Wait for an idle source, so the next frame starts in the lane asked for."""
    while not tb.xgmii.empty() or tb.xgmii.active:
        await RisingEdge(tb.dut.clk)
    await RisingEdge(tb.dut.clk)


def merge(*steps):
    total = {}
    for step in steps:
        for index, value in step.items():
            total[index] = total.get(index, 0) + value
    return total


# ============================================================================
# Frames that end in or right after the start word (Interface Specification,
# sections 4.1 and 8.1)
# ============================================================================
RX_KEYS = [0x00B7_0000 + index for index in range(4)]
# /T/ after the /S/ and this many of the following preamble and SFD bytes
CUT_PREAMBLES = range(0, 7)
SHORT_BYTES = range(0, 25)
# a frame with a bad preamble counts only as received and as a header error
BAD_PREAMBLE_COUNTS = {0: 1, 4: 1}


def short_frames(tb):
    """(name, wire bytes or None, frame bytes) of every short frame: /T/
    inside the preamble and SFD, then 0 to 24 frame bytes behind a good
    preamble, with a wrong FCS and, from four bytes on, with a right one."""
    frames = []
    for count in CUT_PREAMBLES:
        frames.append((f"/T/ after {count} preamble bytes", PREAMBLE[:count + 1], b""))
    for length in SHORT_BYTES:
        data = not_an_fcs(bytes(tb.rng.getrandbits(8) for _ in range(length)))
        frames.append((f"{length} bytes, wrong FCS", None, data))
        if length >= FCS_BYTES:
            body = bytes(tb.rng.getrandbits(8) for _ in range(length - FCS_BYTES))
            frames.append((f"{length} bytes, right FCS", None, body + fcs(body)))
    return frames


def send_short(tb, wire, frame, lane4):
    if wire is None:
        tb.send(frame, lane4=lane4)
        return
    # the source turns the first 0x55 into /S/ and appends /T/
    tb.pending.append(PendingFrame(b"", False, "cut preamble"))
    tb.xgmii.force_offset_start = lane4
    tb.xgmii.send_nowait(XgmiiFrame(wire))


async def start_word_frames(dut, lane4, seed):
    """Every short frame is followed by a good datagram of one buy. The short
    frame must count once under every check it fails and nothing else, and
    the datagram behind it must be received, evaluated and confirmed as if
    it came alone. Every second pair is sent with no idle byte between the
    /T/ of the short frame and the next start lane."""
    tb = Testbench(dut, seed=seed, watchdog=200_000)
    await tb.start()
    profile = all_buy_profile(3, seed=seed)
    await engine_light(tb, profile, RX_KEYS)
    await first_switch(tb, profile, RX_KEYS)
    wrong = []
    lanes = set()
    seq = 0x7100
    frames = short_frames(tb)
    for number, (name, wire, frame) in enumerate(frames):
        follower = tb.datagram(seq, tb.bodies(profile, [RX_KEYS[number % len(RX_KEYS)]]))
        seq += 1
        if wire is None:
            wanted, _result = expected_counts(tb, frame)
        else:
            wanted = dict.fromkeys(FRAME_COUNTERS, 0) | BAD_PREAMBLE_COUNTS
        wanted = merge(wanted, expected_counts(tb, follower)[0])

        before = await read_counters(tb, FRAME_COUNTERS)
        await source_idle(tb)
        tb.xgmii.ifg = 0 if number % 2 else 12
        first = len(tb.timings)
        send_short(tb, wire, frame, lane4)
        tb.send(follower, lane4=lane4)
        await tb.traffic_idle(COUNT_SETTLE)
        seen = counter_delta(before, await read_counters(tb, FRAME_COUNTERS))
        timings = list(tb.timings.values())[first:]
        if len(timings) != 2:
            wrong.append(f"{name}: {len(timings)} start characters seen for two frames")
            continue
        lanes.add(timings[0].lane)
        tb.log.info("%s from lane %d, next start %d cycles later in lane %d: %s", name,
                    timings[0].lane, timings[1].start_cycle - timings[0].start_cycle,
                    timings[1].lane, describe(seen))
        if seen != wanted:
            wrong.append(f"{name} from lane {timings[0].lane}, then a good datagram: counters "
                         f"{describe(seen)}, expected {describe(wanted)}")
    tb.xgmii.ifg = 12
    await tb.drain(100)
    measure(tb, "start_word_frames", lane=4 if lane4 else 0, pairs=len(frames),
            wrong=len(wrong), confirms=tb.board.confirms)
    for line in wrong:
        tb.board.error(line)
    assert lanes == {4 if lane4 else 0}, f"setup: short frames started in lanes {sorted(lanes)}"
    await tb.finish()


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_start_word_frames_lane0(dut):
    await start_word_frames(dut, False, 7701)


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_start_word_frames_lane4(dut):
    await start_word_frames(dut, True, 7702)


# ============================================================================
# Complete and cut frames around 2,048 bytes and up to 65,535 (Interface
# Specification, sections 4.1 and 8.1)
# ============================================================================
LONG_KEYS = [0x00B8_0000 + index for index in range(4)]
UNMAPPED = 0x0BAD_00B8
LONG_MESSAGE = 120
MAPPED_EVERY = 4
VLAN_ID = 7
IP_TOTAL_MAX = 65535
# UDP payloads whose frames end from 2,032 to 2,055 bytes, untagged
NEAR_PAYLOADS = range(1986, 2010)
# frame ends after the IP total length: 0 to 3 leave no room for the FCS
PAST_TOTAL = range(0, 8)
PAST_PAYLOAD = 1994
PADDING = 1000


def message_payload(tb, profile, seq, size):
    """Feed header and 120-byte messages up to size bytes, every fourth on a
    mapped key, then zero bytes behind a zero length prefix. A payload the
    FIFO cannot admit carries no message."""
    feed = tb.model.feed
    count = (size - feed.header_length) // (LONG_MESSAGE + 2) if admitted(size) else 0
    keys = [LONG_KEYS[index // MAPPED_EVERY % len(LONG_KEYS)] if index % MAPPED_EVERY == 0
            else UNMAPPED for index in range(count)]
    data = build_payload(seq, tb.bodies(profile, keys, length=LONG_MESSAGE), feed)
    return data + bytes(size - len(data)), count


def ended(datagram, past):
    """A datagram frame (no FCS) that ends past bytes after its IP total
    length: up to three bytes of an FCS, or padding and a good FCS."""
    if past < FCS_BYTES:
        return datagram + fcs(datagram)[:past]
    frame = datagram + bytes(past - FCS_BYTES)
    return frame + fcs(frame)


class LongFrames:
    def __init__(self, tb, profile):
        self.tb = tb
        self.profile = profile
        self.seq = 0x7800
        self.wrong = []
        self.rows = []

    def datagram(self, size, vlan=None):
        payload, count = message_payload(self.tb, self.profile, self.seq, size)
        self.seq += max(count, 1)
        return udp_frame(payload, self.tb.model.rx, vlan=vlan)

    async def check(self, name, frame, lane4, cut):
        """Send one frame alone. Its frame counters must step as the receive
        rules give, counter 44 only when it is cut, and every message the
        model takes from it must retire, the aborted ones under counter 10."""
        tb = self.tb
        wanted, result = expected_counts(tb, frame)
        if result.cut != cut or result.drop is not None:
            raise AssertionError(f"setup: {name} cut {result.cut}, drop {result.drop}")
        indices = FRAME_COUNTERS + [ABORTED, RETIRED]
        before = await read_counters(tb, indices)
        await source_idle(tb)
        first = len(tb.frame_results)
        tb.send(frame, lane4=lane4)
        await tb.traffic_idle(COUNT_SETTLE)
        await tb.drain(60)
        seen = counter_delta(before, await read_counters(tb, indices))
        model = tb.frame_results[first]
        timing = list(tb.timings.values())[-1]
        wanted[ABORTED] = sum(message.aborted for message in model.messages)
        wanted[RETIRED] = len(model.messages)
        end_lane = (timing.lane + len(PREAMBLE) + len(frame)) % WORD_BYTES
        label = f"{name}, {len(frame)} bytes from lane {timing.lane}, /T/ in lane {end_lane}"
        self.rows.append((len(frame), timing.lane, end_lane))
        tb.log.info("%s: %s", label, describe(seen))
        if seen != wanted:
            self.wrong.append(f"{label}: counters {describe(seen)}, expected {describe(wanted)}")

    def finish(self):
        for line in self.wrong:
            self.tb.board.error(line)


async def long_setup(dut, seed):
    tb = Testbench(dut, seed=seed, watchdog=900_000)
    await tb.start()
    profile = all_buy_profile(3, seed=seed)
    await engine_light(tb, profile, LONG_KEYS)
    await first_switch(tb, profile, LONG_KEYS)
    return tb, LongFrames(tb, profile)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_complete_frames_past_2048(dut):
    """Complete frames are never cut: UDP payloads of 1,986 to 2,009 bytes
    from both start lanes, tagged ones four bytes shorter, a payload of
    1,994 bytes ending 0 to 7 bytes after its IP total length, of which only
    the first four are cut, and IP total lengths of 65,535, tagged, padded
    and with no room for the FCS. Every frame past 1,518 bytes is oversize
    (counter 3) and every trigger of it is cancelled."""
    tb, frames = await long_setup(dut, 7703)
    for size in NEAR_PAYLOADS:
        for lane4 in (False, True):
            frame = ended(frames.datagram(size), FCS_BYTES)
            await frames.check(f"payload {size}", frame, lane4, False)
        frame = ended(frames.datagram(size - VLAN_TAG, vlan=VLAN_ID), FCS_BYTES)
        await frames.check(f"tagged payload {size - VLAN_TAG}", frame, size % 2 == 1, False)
    for past in PAST_TOTAL:
        for lane4 in (False, True):
            frame = ended(frames.datagram(PAST_PAYLOAD), past)
            await frames.check(f"payload {PAST_PAYLOAD}, {past} bytes past the IP total",
                               frame, lane4, past < FCS_BYTES)
        frame = ended(frames.datagram(PAST_PAYLOAD, vlan=VLAN_ID), past)
        await frames.check(f"tagged payload {PAST_PAYLOAD}, {past} bytes past the IP total",
                           frame, past % 2 == 1, past < FCS_BYTES)
    largest = IP_TOTAL_MAX - IP_UDP
    cases = [("IP total 65,535", None, FCS_BYTES, False),
             ("tagged IP total 65,535", VLAN_ID, FCS_BYTES, True),
             ("IP total 65,535 and padding", None, FCS_BYTES + PADDING, True),
             ("IP total 65,535 with no FCS room", None, FCS_BYTES - 1, False)]
    for name, vlan, past, lane4 in cases:
        frame = ended(frames.datagram(largest, vlan=vlan), past)
        await frames.check(name, frame, lane4, past < FCS_BYTES)
    measure(tb, "complete_frames_past_2048", frames=len(frames.rows), wrong=len(frames.wrong),
            cancels=tb.board.cancels)
    frames.finish()
    await tb.finish()


# (IP total length, frame lengths with FCS at which the frame ends)
CUT_TOTALS = [(4100, list(range(2040, 2048)) + list(range(4092, 4100))
               + [ETH_HEADER + 4100 + past for past in range(FCS_BYTES)]),
              (IP_TOTAL_MAX, list(range(2040, 2048)) + list(range(4092, 4100)))]


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_cut_frames_every_end_lane(dut):
    """Frames that end before their IP total length plus four FCS bytes, for
    totals of 4,100 (admitted, messages up to the cut) and 65,535 (dropped by
    admission), ending at eight consecutive lengths across 2,048 and 4,096
    bytes and, for 4,100, 0 to 3 bytes after the total. Every frame is sent
    from both start lanes, with a good FCS over what was sent and, every
    second frame, a wrong one. Each counts once under counter 44."""
    tb, frames = await long_setup(dut, 7704)
    for total, ends in CUT_TOTALS:
        for number, end in enumerate(ends):
            for lane4 in (False, True):
                whole = frames.datagram(total - IP_UDP)
                sent = whole[:end - FCS_BYTES]
                frame = sent + fcs(sent)
                if number % 2:
                    frame = not_an_fcs(frame)
                await frames.check(f"IP total {total}", frame, lane4, True)
    measure(tb, "cut_frames_every_end_lane", frames=len(frames.rows), wrong=len(frames.wrong),
            cancels=tb.board.cancels)
    frames.finish()
    await tb.finish()


# ============================================================================
# Log records around the re-enable after a write error (Interface
# Specification, section 8.3)
# ============================================================================
# The ring starts 16 bytes below a 4 KB boundary, so the first record is a
# burst of its own and the second one starts the next burst.
PAGE = 0x1000
LOG_BASE = 0x7_C000_0000 + PAGE - 16
LOG_SLOTS = 64
WRITTEN = p.OFG_STAT_LOG_WRITTEN
RING_FULL = p.OFG_STAT_LOG_RING_FULL
FIFO_FULL = p.OFG_STAT_LOG_FIFO_FULL
WRITE_ERRORS = p.OFG_STAT_LOG_ERROR
LOG_COUNTERS = [WRITTEN, RING_FULL, FIFO_FULL, WRITE_ERRORS]
LOG_BUSY = 1 << p.OFG_LOG_ST_BUSY
LOG_STOPPED = 1 << p.OFG_LOG_ST_ERROR
LOG_KEY = 0x0BAD_0077
FIRST_LENGTH = 32
SHORT_LENGTH = 11
LATENCIES = range(5, 16)
DISCARD_LATENCIES = (5, 10, 15)
# response of the second burst held this long behind the error response
SECOND_HOLD = 90
# the re-enable comes this long after the error response, well ahead of the
# second response
REENABLE_AFTER = 24
DISCARD_REENABLE_AFTER = 6
# burst cycle of the swept record without the error, from the re-enable or
# from the second response
AROUND_REENABLE = range(-4, 13)
AROUND_DISCARD = range(-6, 13)
SCHEDULE_LEAD = 6
LATE_RECORD_AFTER = 60


class FirstWriteFails:
    """SLVERR for the first burst written to one address, OKAY for every
    other (the RAM answers an exception in its write hook with SLVERR)."""

    def __init__(self, ram, address):
        self.write_if = ram.write_if
        self.address = address
        self.hits = 0
        self._write = self.write_if._write
        self.write_if._write = self._hooked

    async def _hooked(self, address, data):
        if address == self.address and not self.hits:
            self.hits += 1
            raise ValueError("injected write error")
        return await self._write(address, data)

    def remove(self):
        self.write_if._write = self._write


class LogWatch:
    """AW, wlast and B handshakes on m_axi by testbench cycle. The response
    of each burst waits the cycles taken in order from holds before the
    memory model presents it."""

    def __init__(self, tb):
        self.tb = tb
        self.cycle = 0
        self.addresses = []
        self.lasts = []
        self.responses = []
        self.holds = []
        channel = tb.ram.write_if.b_channel
        self._send = channel.send
        channel.send = self._held_send
        cocotb.start_soon(self._run())

    async def _held_send(self, transaction):
        hold = self.holds.pop(0) if self.holds else 0
        if hold:
            await ClockCycles(self.tb.dut.clk, hold)
        return await self._send(transaction)

    async def _run(self):
        # started before the first clock edge, so it counts as the testbench does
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
        return self.addresses[mark[0]:], self.lasts[mark[1]:], self.responses[mark[2]:]


class Recovery:
    def __init__(self, tb, watch, profile):
        self.tb = tb
        self.watch = watch
        self.profile = profile
        self.ring = LogHost(tb, LOG_BASE, LOG_SLOTS)
        self.seq = 0x7A00
        self.wrong = []
        self.boundaries = {}
        self.write_latency = None

    def frame(self, lengths):
        bodies = [build_body(self.tb.rng, self.profile, 0, length, Quote(LOG_KEY),
                             self.tb.model.feed) for length in lengths]
        frame = self.tb.datagram(self.seq, bodies)
        self.seq += len(bodies)
        return frame

    async def until(self, cycle):
        while self.tb.cycle < cycle:
            await RisingEdge(self.tb.dut.clk)

    async def send_at(self, cycle, frame):
        """Queue a frame so that its /S/ comes in the given cycle; returns its
        start cycle."""
        # the source drives /S/ two edges after the frame is queued
        await self.until(cycle - 2)
        first = len(self.tb.timings)
        self.tb.send(frame, lane4=False)
        while len(self.tb.timings) == first:
            await RisingEdge(self.tb.dut.clk)
        return list(self.tb.timings.values())[first].start_cycle

    async def enable_at(self, cycle):
        """Write LOG_CTRL.enable so that BVALID rises in the given cycle;
        returns the cycle it rose."""
        await self.until(cycle - self.write_latency)
        await self.tb.write(p.OFG_REG_LOG_CTRL, 1)
        return self.tb.bvalid_rise

    async def idle(self):
        tb = self.tb
        await tb.traffic_idle(40)
        for _ in range(400):
            status, _resp = await tb.read(p.OFG_REG_LOG_STATUS)
            if not status & LOG_BUSY:
                return status
            await ClockCycles(tb.dut.clk, 8)
        raise AssertionError(f"LOG_STATUS {status:#x} still busy")

    async def fresh_ring(self, enable=True):
        """Logging off, a new empty ring at the page end, logging on again."""
        tb = self.tb
        await tb.write(p.OFG_REG_LOG_CTRL, 0)
        await self.idle()
        await tb.write(p.OFG_REG_LOG_SIZE, LOG_SLOTS)
        self.ring.ring.read_index = 0
        self.ring.ring.passes = 0
        if enable:
            await tb.write(p.OFG_REG_LOG_CTRL, 1)

    async def reference(self):
        """Cycles of the bursts without an error: the first record's wlast and
        response from the start of its frame, and the burst of a one-message
        frame from its start."""
        tb = self.tb
        begin = tb.cycle
        await tb.write(p.OFG_REG_LOG_CTRL, 1)
        self.write_latency = tb.bvalid_rise - begin
        await self.fresh_ring()
        mark = self.watch.mark()
        start = await self.send_at(tb.cycle + SCHEDULE_LEAD, self.frame([FIRST_LENGTH,
                                                                          SHORT_LENGTH]))
        await self.idle()
        addresses, lasts, responses = self.watch.since(mark)
        if [address for _cycle, address in addresses] != [LOG_BASE, LOG_BASE + 16]:
            raise AssertionError(f"setup: bursts to {[hex(a) for _c, a in addresses]}")
        self.first_last = lasts[0] - start
        self.natural = responses[0][0] - lasts[0]
        mark = self.watch.mark()
        start = await self.send_at(tb.cycle + SCHEDULE_LEAD, self.frame([SHORT_LENGTH]))
        await self.idle()
        addresses, _lasts, _responses = self.watch.since(mark)
        self.single_burst = addresses[0][0] - start
        await self.ring.collect()
        tb.log.info("write latency %d, first wlast %d after the start, response latency %d, "
                    "one-message burst %d after the start", self.write_latency, self.first_last,
                    self.natural, self.single_burst)

    async def trial(self, family, latency, offset):
        """One frame of two records, the first answered SLVERR after latency
        cycles and the second held long after it, unless latency is None.
        The re-enable and a one-message frame are placed so that the
        message's record would burst offset cycles after the re-enable
        (family "enable" and "plain") or after the second response (family
        "discard"). A last message follows once the discard is over."""
        tb = self.tb
        watch = self.watch
        await self.fresh_ring(enable=family != "plain")
        before = await read_counters(tb, LOG_COUNTERS)
        index_before = await self.ring.write_index()
        mark = watch.mark()
        start = tb.cycle + SCHEDULE_LEAD + 2
        errors = None
        if latency is None:
            error_at = start + self.first_last + self.natural
            reenable = start + 40
            second = reenable + offset
        else:
            errors = FirstWriteFails(tb.ram, LOG_BASE)
            watch.holds = [latency - self.natural, SECOND_HOLD]
            error_at = start + self.first_last + latency
            after = REENABLE_AFTER if family == "enable" else DISCARD_REENABLE_AFTER
            reenable = error_at + after
            second = reenable + offset if family == "enable" else \
                error_at + SECOND_HOLD + offset
        pair = self.frame([FIRST_LENGTH, SHORT_LENGTH])
        swept = self.frame([SHORT_LENGTH])
        tail = self.frame([SHORT_LENGTH])
        first_sent = len(tb.board.order)
        enable_task = cocotb.start_soon(self.enable_at(reenable))
        if family == "plain":
            start = error_at = None
            swept_start = await self.send_at(second - self.single_burst, swept)
        else:
            start = await self.send_at(start, pair)
            swept_start = await self.send_at(second - self.single_burst, swept)
        rise = await enable_task
        await ClockCycles(tb.dut.clk, 8)
        if errors is not None:
            await tb.wait_until(lambda: len(watch.since(mark)[2]) >= 2, 400,
                                "both responses of the failed frame")
            errors.remove()
            if errors.hits != 1:
                self.wrong.append(f"setup: {errors.hits} writes failed for one")
        await self.until(tb.cycle + LATE_RECORD_AFTER)
        await self.send_at(tb.cycle + SCHEDULE_LEAD, tail)
        status = await self.idle()
        watch.holds = []

        addresses, lasts, responses = watch.since(mark)
        delta = counter_delta(before, await read_counters(tb, LOG_COUNTERS))
        taken = await self.ring.collect()
        messages = tb.board.order[first_sent:]
        swept_message = messages[-2]
        records = {record.seq: record for record, _phase in taken}
        swept_burst = swept_start + self.single_burst
        if family == "discard":
            anchor = responses[1][0] if len(responses) > 1 else None
        else:
            anchor = rise
        seen_offset = None if anchor is None else swept_burst - anchor
        name = (f"{family}, latency {latency}, swept record {seen_offset:+d} cycles from the "
                f"{'second response' if family == 'discard' else 're-enable'}"
                if seen_offset is not None else f"{family}, latency {latency}")

        # setup: the error and the second burst where they were placed
        if latency is not None:
            failed = [cycle for cycle, response in responses if response]
            if len(addresses) < 2 or not failed or addresses[1][0] >= failed[0] \
                    or responses[0][0] - lasts[0] != latency:
                self.wrong.append(f"setup: {name}: bursts {addresses}, responses {responses}")
                return
            error_at = failed[0]
            if not error_at + 2 <= rise < responses[1][0]:
                self.wrong.append(f"setup: {name}: re-enable at {rise - error_at} cycles "
                                  f"after the error, second response at "
                                  f"{responses[1][0] - error_at}")
                return

        # outcome of the swept record: none, counter 36, or written
        counted = delta[FIFO_FULL]
        written = swept_message.seq in records
        outcome = "written" if written else "dropped" if counted else "none"
        tb.log.info("%s: %s, counters %s", name, outcome, describe(delta))
        self.boundaries.setdefault((family, latency), []).append((seen_offset, outcome))
        expected_written = 1 + int(written)
        expected = {WRITTEN: expected_written, RING_FULL: 0, FIFO_FULL: int(outcome == "dropped"),
                    WRITE_ERRORS: 0 if latency is None else 1}
        if delta != expected or (written and counted):
            self.wrong.append(f"{name}: counters {describe(delta)}, expected "
                              f"{describe(expected)}")

        # records: the first after the discard on the failed slot with its gap bit
        wanted = [message for message in messages[2:] if message.seq in records]
        if latency is None:
            wanted = [message for message in messages if message.seq in records]
        slots = [record for record, _phase in taken]
        if [record.seq for record in slots] != [message.seq for message in wanted] \
                or len(slots) != expected_written:
            self.wrong.append(f"{name}: records of seq {[hex(r.seq) for r in slots]}, "
                              f"expected {expected_written} in message order")
            return
        gaps = [record.gap for record in slots]
        wanted_gaps = [0] * len(slots) if latency is None else [1] + [0] * (len(slots) - 1)
        fields = [record.fields(FIELDS) == log_fields(message)
                  for record, message in zip(slots, wanted)]
        if gaps != wanted_gaps or not all(fields) or index_before != 0:
            self.wrong.append(f"{name}: gap bits {gaps}, expected {wanted_gaps}, fields "
                              f"{fields}, write index {index_before} before")
        if status & LOG_STOPPED:
            self.wrong.append(f"{name}: LOG_STATUS {status:#x} after the re-enable")

    def check_boundaries(self, family, low, high):
        """The swept record's outcome changes once over the sweep, from low to
        high, and at the same offset for every latency."""
        places = {}
        for (name, latency), rows in self.boundaries.items():
            if name != family:
                continue
            rows = sorted(row for row in rows if row[0] is not None)
            outcomes = [outcome for _offset, outcome in rows]
            switch = [offset for (offset, outcome), (_o, previous) in zip(rows[1:], rows)
                      if outcome != previous]
            if outcomes[0] != low or outcomes[-1] != high or len(switch) != 1:
                self.wrong.append(f"{family}, latency {latency}: outcomes by offset {rows}, "
                                  f"expected {low} then {high}")
                continue
            places[latency] = switch[0]
        self.tb.log.info("%s: first offset with %s per latency: %s", family, high, places)
        if len(set(places.values())) > 1:
            self.wrong.append(f"{family}: the swept record changes outcome at offsets "
                              f"{places} by latency")
        return places


@cocotb.test(timeout_time=150, timeout_unit="ms")
async def test_records_around_reenable(dut):
    """A frame of two messages puts their records in two bursts, the first
    answered SLVERR after 5 to 15 cycles and the second held 90 cycles
    longer. LOG_CTRL.enable is written again 24 cycles after the error, and
    a one-message frame is placed so that its record arrives in each cycle
    from before that write to well after it. A record released before the
    write gets nothing, and one released after it and before the last
    response is dropped under counter 36. The first record after the
    discard lands on the failed slot with its gap bit. The same record is
    then swept around the second response, where it changes from dropped to
    written, and around a re-enable with no error, where it changes from
    nothing to written with no gap bit. The change must come at one offset
    for every latency."""
    tb = Testbench(dut, seed=7705, watchdog=2_000_000)
    watch = LogWatch(tb)
    await tb.start()
    profile = short_fields_profile(7705)
    await engine_light(tb, profile, [])
    await first_switch(tb, profile, [LOG_KEY])
    recovery = Recovery(tb, watch, profile)
    await recovery.ring.start()
    await recovery.reference()

    for offset in AROUND_REENABLE:
        await recovery.trial("plain", None, offset)
    for latency in LATENCIES:
        for offset in AROUND_REENABLE:
            await recovery.trial("enable", latency, offset)
    for latency in DISCARD_LATENCIES:
        for offset in AROUND_DISCARD:
            await recovery.trial("discard", latency, offset)

    plain = recovery.check_boundaries("plain", "none", "written")
    enable = recovery.check_boundaries("enable", "none", "dropped")
    discard = recovery.check_boundaries("discard", "dropped", "written")
    if set(plain.values()) != set(enable.values()):
        recovery.wrong.append(f"the re-enable takes the swept record from offset "
                              f"{sorted(set(plain.values()))} without an error and "
                              f"{sorted(set(enable.values()))} after one")
    for (family, latency), rows in recovery.boundaries.items():
        for offset, outcome in rows:
            # released before the write, or before the second response
            early = offset is not None and offset <= 0
            if family != "discard" and early and outcome != "none":
                recovery.wrong.append(f"{family}, latency {latency}: record bursting "
                                      f"{offset:+d} cycles from the re-enable was {outcome}")
            if family == "discard" and early and outcome != "dropped":
                recovery.wrong.append(f"discard, latency {latency}: record bursting "
                                      f"{offset:+d} cycles from the second response was "
                                      f"{outcome}")
    measure(tb, "records_around_reenable", trials=sum(len(rows) for rows in
                                                      recovery.boundaries.values()),
            enable_switch=sorted(set(enable.values())), plain_switch=sorted(set(plain.values())),
            discard_switch=sorted(set(discard.values())), wrong=len(recovery.wrong))
    for line in recovery.wrong:
        tb.board.error(line)
    await tb.finish()


# ============================================================================
# Offer cycle of templates with the derived features behind a late price
# (Interface Specification, sections 4.3, 4.5, 5.1, 6.3 and 7.2)
# ============================================================================
ADMIT_KEYS = [0x00B9_0000 + index for index in range(4)]
ADMIT_LENGTH = 120
ADMIT_PRICE_AT = 116
ADMIT_FIELDS = [0, 1, 2, 3]
# select 3 lands feature 8, which trees 12 to 15 test, and the rest land
# features that no node tests
ADMIT_DERIVED = [(3, 8), (4, 9), (0, 10), (1, 11), (2, 12), (5, 13)]
DERIVED_TESTED = 8
# bytes between the key's last byte and the price; 103 puts the key right
# behind the fields
KEY_GAPS = [0, 8, 16, 32, 103]
HEADER_LENGTHS = range(16, 24)
FIELD_DELAY = 2
FIRST_BEAT = 4
DERIVED_DELAY = 3
LOOKUP_DELAY = 4


def key_offset(gap):
    return ADMIT_PRICE_AT - gap - 4


def admission_type(code, gap):
    """Type byte, fields A to D at bytes 1 to 8, the key, the price in the
    last four bytes and the derived entries behind it."""
    entries = [field_entry(1 + 2 * index, 2, feature=feature, signed=True)
               for index, feature in enumerate(ADMIT_FIELDS)]
    entries.append(field_entry(key_offset(gap), 4, feature=KEY_FEATURE, land=False,
                               role=ROLE_KEY))
    entries.append(field_entry(ADMIT_PRICE_AT, 4, feature=KEY_FEATURE - 1, land=False,
                               role=ROLE_PRICE, signed=True))
    entries += [derived_entry(select, feature) for select, feature in ADMIT_DERIVED]
    return MessageType(code, entries)


def admission_profile(seed, early):
    """16 trees of depth 7, trees 0 to 11 on the fields A to D and trees 12
    to 15 on the select-3 feature, so a decision on the score waits for the
    derived beat and an early one does not. The buy threshold is one above
    the sum of the minimum leaves."""
    rng = random.Random(seed)
    trees = []
    for index in range(16):
        feature = ADMIT_FIELDS[index % 4] if index < 12 else DERIVED_TESTED
        thresholds = [0] + [rng.randint(-20000, 20000) for _ in range(127)]
        leaves = [rng.randint(-3000, 3000) for _ in range(128)]
        trees.append(Tree(7, [0] + [feature] * 127, thresholds, leaves))
    types = [admission_type(0x61 + number, gap) for number, gap in enumerate(KEY_GAPS)]
    profile = make_profile(Ensemble(3, trees), types, _quantizers(rng, types),
                           buy=sum(tree.minimum for tree in trees) + 1, sell=SELL_NEVER)
    profile.early = early
    return profile


def word_closing(timing, result, payload_byte):
    """Cycle of the XGMII word that closes the data item of a payload byte,
    counted past the payload end for the last item (section 4.5)."""
    item = payload_byte // WORD_BYTES
    frame_byte = len(PREAMBLE) + result.payload_at + WORD_BYTES * item + WORD_BYTES - 1
    return timing.start_cycle + (timing.lane + frame_byte) // WORD_BYTES


def key_cycles(tb, message, gap):
    """Lookup return and derived landing of an isolated message. A data item
    is taken in the cycle after its word and a field lands two cycles later,
    the key not ahead of the first landing beat four cycles after the type
    byte's item. The lookup returns four cycles after the key lands, and
    the derived beat comes three cycles after the later of key and price."""
    result, timing = tb.board.frames[message.stamp & STAMP_MASK]

    def landing(body_byte):
        return word_closing(timing, result, message.body_at + body_byte) + 1 + FIELD_DELAY

    key = max(landing(key_offset(gap) + 3),
              landing(tb.model.feed.type_offset) - FIELD_DELAY + FIRST_BEAT)
    derived = max(key, landing(ADMIT_PRICE_AT + 3)) + DERIVED_DELAY
    return key + LOOKUP_DELAY, derived


async def admission_sweep(dut, early, seed):
    """Each message goes alone from an idle line, for every key gap, feed
    header length (so the last bytes fall in every lane) and start lane. A
    buy is offered in the cycle it is taken when its lookup has returned, and
    otherwise in the cycle the lookup returns, whatever the derived beat
    behind the price does, and TVALID rises one cycle later."""
    tb = Testbench(dut, seed=seed, watchdog=400_000)
    profile = admission_profile(seed, early)
    admission = await service(tb, profile, ADMIT_KEYS)
    sent = []
    seq = 0x7C00
    for header in HEADER_LENGTHS:
        await tb.drain(40)
        tb.model.feed.header_length = header
        await tb.write(p.OFG_REG_FEED, host.feed_register(tb.model.feed))
        for lane4 in (False, True):
            for number, gap in enumerate(KEY_GAPS):
                quote = Quote(ADMIT_KEYS[len(sent) % len(ADMIT_KEYS)],
                              price=PRICE_BASE + tb.rng.randint(-2_000_000, 2_000_000))
                body = build_body(tb.rng, profile, number, ADMIT_LENGTH, quote, tb.model.feed)
                await source_idle(tb)
                await ClockCycles(dut.clk, 30)
                await source_idle(tb)
                tb.send(tb.datagram(seq, [body]), lane4=lane4)
                sent.append((seq, gap, header, lane4))
                seq += 1
    await tb.drain(100)
    await admission.host.collect()
    decided = {record.seq: admission.edge_of(record.cycle)
               for record, _phase in admission.host.records}

    wrong = []
    waited = taken_late = derived_later = 0
    by_seq = {message.seq: message for message in tb.board.order}
    for seq, gap, header, lane4 in sent:
        message = by_seq[seq]
        entry = next((item for key, item in tb.board.triggers.items() if key[1] == seq), None)
        label = f"seq {seq:#x}, key gap {gap}, header {header}, lane {4 if lane4 else 0}"
        if entry is None or seq not in decided:
            wrong.append(f"{label}: trigger {entry is not None}, log record {seq in decided}")
            continue
        decision = decided[seq]
        returned, derived = key_cycles(tb, message, gap)
        offer = max(decision, returned)
        waited += decision < returned
        taken_late += decision > returned
        derived_later += decision < returned < derived
        valid = entry.trigger.valid_cycle
        latency = next((latency for latency, item in tb.board.latencies if item is message), None)
        tb.log.info("%s: from the lookup return, decision %+d, derived beat %+d and TVALID %+d, "
                    "early %d, latency %s", label, decision - returned, derived - returned,
                    valid - returned, entry.trigger.early, latency)
        if valid != offer + 1:
            wrong.append(f"{label}: decision in cycle {decision}, lookup return in cycle "
                         f"{returned}, TVALID in cycle {valid}, expected {offer + 1}")
    limit = latency_limit(profile.shape)
    latencies = [latency for latency, _message in tb.board.latencies]
    slow = [latency for latency in latencies if latency > limit]
    measure(tb, "admission_late_derived", early=int(early), messages=len(sent),
            waited_for_lookup=waited, derived_after_lookup=derived_later,
            taken_after_lookup=taken_late,
            worst=max(latencies, default=None), wrong=len(wrong))
    if slow:
        wrong.append(f"{len(slow)} triggers later than {limit} cycles after the word with the "
                     f"last needed byte, worst {max(slow)}")
    if early and not derived_later:
        wrong.append("setup: no decision taken before its lookup returned with the derived "
                     "beat after the return")
    if not taken_late:
        wrong.append("setup: no decision taken after its lookup returned")
    for line in wrong:
        tb.board.error(line)
    await tb.finish()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_late_derived_offer_early(dut):
    await admission_sweep(dut, True, 7706)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_late_derived_offer_on_score(dut):
    await admission_sweep(dut, False, 7707)
