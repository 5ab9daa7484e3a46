# ============================================================================
# test_halt.py
# Kill switch with the stream stalled
# ============================================================================

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from ofgmodel import host
from ofgmodel import params as p
from ofgmodel.profiles import all_buy_profile
from ofgmodel.regulator import TokenBucket
from ofgmodel.trigger import TABLE_ENTRIES, TABLE_FULL, Offer, TriggerUnit
from ofgtb import Testbench
from tbx_host import bit, counter_delta, engine_light, read_counters

KEYS = [0x0006_0000 + index for index in range(4)]


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_halt_with_tready_low(dut):
    tb = Testbench(dut, seed=41, strict=False)
    await tb.start()
    profile = all_buy_profile(3, seed=41)
    await tb.engine_with(profile, KEYS)

    # triggers that have left and wait for their frame end
    body = bytearray(200)
    body[0] = 0x7F
    tb.send(tb.datagram(0x100, tb.bodies(profile, KEYS[:3]) + [bytes(body)]))
    tb.sink.pause = True
    await tb.wait_until(lambda: int(dut.m_axis_tvalid.value) == 1, 3000, "trigger tvalid")
    await ClockCycles(dut.clk, 3)
    await tb.halt()
    halted_at = tb.cycle
    await ClockCycles(dut.clk, 20)
    tb.sink.pause = False

    tb.send(tb.datagram(0x104, tb.bodies(profile, KEYS * 3)))
    await tb.drain()
    assert tb.board.triggers, "no trigger was presented before the halt"
    for entry in tb.board.triggers.values():
        assert entry.trigger.valid_cycle <= halted_at + 2, f"trigger after halt: {entry.trigger}"
        assert entry.closed is not None and entry.closed.kind == 3, f"not cancelled: {entry.trigger}"

    await tb.resume()
    tb.send(tb.datagram(0x200, tb.bodies(profile, KEYS)))
    await tb.drain()
    resumed = [entry for entry in tb.board.triggers.values() if entry.trigger.seq >= 0x200]
    assert len(resumed) == len(KEYS), f"{len(resumed)} triggers after eng_resume"
    await tb.finish()


# ============================================================================
# Trigger waiting behind a held confirm
# ============================================================================
HELD_KEYS = [0x0007_0000 + index for index in range(4)]
SHORT_BODY = 16
FILLER_BODY = 400
GLOBAL = 64
MASK32 = 0xFFFF_FFFF
STAGE_COUNTERS = list(range(p.OFG_STAT_TRIGGER, p.OFG_STAT_CANCEL + 1)) + [p.OFG_STAT_CONFIRM]


class HaltProbe:
    """Register writes, stream records and tready releases, all handled in one
    coroutine so that their cycles compare.

    The AXI4-Lite master puts a write on the bus one or two cycles after it
    is called, so a tready release is timed from the doorbell's AW handshake.
    """

    def __init__(self, tb):
        self.tb = tb
        self.cycle = 0
        self.address_handshakes = []
        self.bvalid_rises = []
        self.presented = []
        self.handshakes = []
        self.response_latency = {}
        self.release_latency = None
        self.release_offset = None
        self.release_cycle = None
        self.released = None
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.tb.dut
        bvalid = 0
        since = None
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            if bit(dut.s_axil_awvalid) and bit(dut.s_axil_awready):
                self.address_handshakes.append(self.cycle)
                if self.release_offset is not None:
                    self.release_cycle = (self.cycle + self.response_latency[p.OFG_REG_DOORBELL]
                                          + self.release_offset - self.release_latency)
                    self.release_offset = None
            if self.release_cycle is not None and self.cycle >= self.release_cycle:
                self.tb.sink.pause = False
                self.released = self.cycle
                self.release_cycle = None
            now = bit(dut.s_axil_bvalid)
            if now and not bvalid:
                self.bvalid_rises.append(self.cycle)
            bvalid = now
            if bit(dut.m_axis_tvalid):
                data = int(dut.m_axis_tdata.value)
                record = (self.cycle, data >> p.OFG_REC_KIND_LSB & 3,
                          data >> p.OFG_REC_SEQ_LSB & MASK32)
                if since is None:
                    since = self.cycle
                    self.presented.append(record)
                if bit(dut.m_axis_tready):
                    self.handshakes.append(record)
                    since = None

    def presented_kind(self):
        if not bit(self.tb.dut.m_axis_tvalid):
            return None
        return int(self.tb.dut.m_axis_tdata.value) >> p.OFG_REC_KIND_LSB & 3

    async def at(self, cycle):
        while self.cycle < cycle:
            await RisingEdge(self.tb.dut.clk)

    async def write(self, address, value):
        """Register write; returns the cycle of its BVALID rise."""
        await self.at(self.cycle + 2)
        accepted = len(self.address_handshakes)
        count = len(self.bvalid_rises)
        response = await self.tb.write(address, value)
        assert response == 0, f"write of {address:#x} answered bresp {response}"
        rise = self.bvalid_rises[count]
        latency = rise - self.address_handshakes[accepted]
        known = self.response_latency.setdefault(address, latency)
        assert latency == known, \
            f"setup: write of {address:#x} took {latency} cycles from AW to BVALID, before {known}"
        return rise

    async def stage(self, words):
        for index, word in enumerate(words):
            await self.write(p.OFG_REG_DESC0 + 4 * index, word)

    def release(self, cycle=None, offset=None):
        """tready rises in a cycle, or so that the held record's handshake falls
        offset cycles after the BVALID rise of the next write."""
        self.released = None
        self.release_cycle = cycle
        self.release_offset = offset

    async def wait_released(self, cycles=200):
        for _ in range(cycles):
            if self.released is not None:
                return self.released
            await RisingEdge(self.tb.dut.clk)
        raise AssertionError("setup: tready was never released")

    def handshake_of(self, record):
        """Handshake cycle of a record seen presented."""
        return next(cycle for cycle, kind, seq in self.handshakes
                    if (kind, seq) == record[1:] and cycle >= record[0])

    async def calibrate(self, profile, seq):
        """Doorbell latency from an eng_resume while running, which has no
        effect, and cycles from a tready release to the handshake of a held
        trigger."""
        tb = self.tb
        tag = tb.next_tag()
        await self.stage(host.eng_resume(tag))
        await self.write(p.OFG_REG_DOORBELL, 1)
        tb.rung.append((tag, p.OFG_OP_ENG_RESUME, 0))

        tb.sink.pause = True
        count = len(self.presented)
        tb.send(tb.datagram(seq, tb.bodies(profile, HELD_KEYS[:1], length=SHORT_BODY)))
        await tb.wait_until(lambda: len(self.presented) > count, 3000, "calibration trigger")
        await ClockCycles(tb.dut.clk, 10)
        held = self.presented[count]
        self.release(cycle=self.cycle + 2)
        released = await self.wait_released()
        await tb.drain(100)
        self.release_latency = self.handshake_of(held) - released
        tb.log.info("doorbell AW to BVALID %d cycles, tready release to handshake %d cycles",
                    self.response_latency[p.OFG_REG_DOORBELL], self.release_latency)


def short_profile(seed):
    return all_buy_profile(0, seed=seed, length=SHORT_BODY, fields=4, derived_count=2)


async def held_engine(tb, seed):
    await tb.start()
    profile = short_profile(seed)
    await engine_light(tb, profile, HELD_KEYS)
    tb.send(tb.datagram(0x10, tb.bodies(profile, HELD_KEYS[:2], length=SHORT_BODY)))
    await tb.drain(100)
    await tb.check_deferred()
    probe = HaltProbe(tb)
    await probe.calibrate(profile, 0x40)
    return profile, probe


def open_unit():
    """Trigger unit model with the regulators engine_light opens."""
    groups = [slot % 64 for slot in range(len(HELD_KEYS))] + [GLOBAL]
    buckets = {index: TokenBucket() for index in groups}
    for bucket in buckets.values():
        bucket.set(255, 255, 255)
        bucket.tokens = 255
    return TriggerUnit(buckets)


def candidates(tb, first, count, records=()):
    """Candidate messages of a range of sequences. Decisions are taken out of
    message order, so those with a trigger in records come first, in the
    order their triggers left."""
    order = {record.key: index for index, record in enumerate(records)
             if record.kind == p.OFG_REC_TRIGGER}
    messages = [message for message in tb.board.order
                if message.candidate and first <= message.seq < first + count]
    return sorted(messages, key=lambda message: order.get(message.key, count + message.order))


async def held_round(tb, probe, profile, seq, release, waiting=True):
    """Two buys of a long frame leave and tready holds the first one's
    confirm. With waiting set, a buy of the next frame is admitted behind it.
    eng_halt then acts, and tready rises so that the held confirm completes
    release cycles after the halt's first cycle (0 for the same cycle).

    Returns the trigger unit model stepped through the same phases."""
    what = f"halt, {'trigger waiting, ' if waiting else ''}confirm taken {release} cycles later"
    tag = tb.next_tag()
    await probe.stage(host.eng_halt(tag))
    before = await read_counters(tb, STAGE_COUNTERS)
    first = len(tb.records)
    shown = len(probe.presented)

    # two triggers leave, then tready falls before their frame ends
    tb.send(tb.datagram(seq, tb.bodies(profile, HELD_KEYS[:2], length=SHORT_BODY)
                        + [tb.unknown_body(FILLER_BODY)]))
    await tb.wait_until(lambda: len(tb.records) >= first + 2, 3000, "two triggers")
    tb.sink.pause = True
    await tb.wait_until(lambda: probe.presented_kind() == p.OFG_REC_CONFIRM, 4000,
                        "held confirm")

    # a buy of the next frame is decided with the confirm still presented
    if waiting:
        tb.send(tb.datagram(seq + 3, tb.bodies(profile, HELD_KEYS[2:3], length=SHORT_BODY)))
    await tb.traffic_idle(100)
    held = probe.presented[-1]
    assert held[1:] == (p.OFG_REC_CONFIRM, seq) or held[1:] == (p.OFG_REC_CONFIRM, seq + 1), \
        f"setup: {held} is not the confirm of the long frame"
    assert probe.presented_kind() == p.OFG_REC_CONFIRM and len(tb.records) == first + 2, \
        "setup: the confirm was not held through the decision"

    # halt doorbell and tready release placed against the halt's first cycle
    probe.release(offset=release)
    tb.model.halt()
    halt_first = await probe.write(p.OFG_REG_DOORBELL, 1)
    tb.rung.append((tag, p.OFG_OP_ENG_HALT, 0))
    tb.board.halted(tb.cycle)
    await probe.wait_released()
    await tb.drain(100)

    taken = probe.handshake_of(held)
    tb.log.info("%s: halt's first cycle %d, held confirm taken in %d", what, halt_first, taken)
    assert taken - halt_first == release, \
        f"setup: held confirm taken {taken - halt_first} cycles after the halt, wanted {release}"
    late = [record for record in probe.presented[shown:]
            if record[1] == p.OFG_REC_TRIGGER and record[0] > halt_first]
    if late:
        tb.board.error(f"{what}: trigger records presented from the halt's second cycle "
                       f"{halt_first + 1}: (cycle, kind, seq) {late}")

    # model of the stage through the same phases
    messages = candidates(tb, seq, 4, tb.records[first:])
    assert len(messages) == 2 + waiting, f"setup: {len(messages)} candidate messages"
    frames = {result.frame: result.ok for result in tb.frame_results}
    offers = [Offer(message.key, message.group, message.frame) for message in messages]
    unit = open_unit()
    unit.step(offer=offers[0])
    unit.step(offer=offers[1])
    unit.run(4)
    unit.step(tready=False, frame_end=(offers[0].frame, frames[offers[0].frame]))
    unit.run(8, tready=False)
    if waiting:
        unit.step(tready=False, offer=offers[2])
        unit.run(8, tready=False)
        unit.step(tready=False, frame_end=(offers[2].frame, frames[offers[2].frame]))
        unit.run(8, tready=False)
    unit.halt()
    unit.run(release, tready=False)
    unit.run(40)

    delta = counter_delta(before, await read_counters(tb, STAGE_COUNTERS))
    tb.board.check_stage(what, tb.records[first:], unit, delta)
    others = {index: (delta[index], unit.counts[index])
              for index in range(p.OFG_STAT_SUP_DISABLED, p.OFG_STAT_SUP_TABLE + 1)
              if delta[index] != unit.counts[index]}
    if others:
        tb.board.error(f"{what}: suppression counters (seen, model) {others}")
    return unit


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_halt_withdraws_waiting_trigger(dut):
    """A buy admitted behind a confirm held by tready is withdrawn by eng_halt.
    tready rises 40, 2 and 1 cycles after the halt's first cycle. The confirm
    completes, the second trigger of its frame gets a cancel, and the waiting
    trigger is never presented and counts once as halted."""
    tb = Testbench(dut, seed=43, strict=False, watchdog=200_000)
    profile, probe = await held_engine(tb, 43)
    seq = 0x100
    for release in (40, 2, 1):
        await held_round(tb, probe, profile, seq, release)
        await tb.resume()
        seq += 0x10
    await tb.finish()


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_halt_in_cycle_of_held_handshake(dut):
    """The held confirm completes its handshake in the halt's first cycle. The
    halt wins, so the trigger waiting behind the confirm is withdrawn."""
    tb = Testbench(dut, seed=44, strict=False, watchdog=200_000)
    profile, probe = await held_engine(tb, 44)
    await held_round(tb, probe, profile, 0x100, 0)
    await tb.resume()
    await tb.finish()


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_halt_without_waiting_trigger(dut):
    """A confirm held by tready with no trigger behind it. The halt lets it
    complete and turns the queued confirm of the second trigger into a
    cancel."""
    tb = Testbench(dut, seed=45, strict=False, watchdog=200_000)
    profile, probe = await held_engine(tb, 45)
    await held_round(tb, probe, profile, 0x100, 2, waiting=False)
    await tb.resume()
    await tb.finish()


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_resume_after_withdrawn_trigger(dut):
    """eng_resume after a withdrawn trigger. A new trigger is confirmed, and
    a frame of as many buys as the table holds is admitted without a
    table-full refusal, so the withdrawn entry was freed."""
    tb = Testbench(dut, seed=46, strict=False, watchdog=200_000)
    profile, probe = await held_engine(tb, 46)
    unit = await held_round(tb, probe, profile, 0x100, 2)
    await tb.resume()
    unit.resume()

    # one trigger and its confirm
    seq = 0x200
    before = await read_counters(tb, STAGE_COUNTERS)
    first = len(tb.records)
    tb.send(tb.datagram(seq, tb.bodies(profile, HELD_KEYS[:1], length=SHORT_BODY)))
    await tb.drain(100)
    frames = {result.frame: result.ok for result in tb.frame_results}
    [message] = candidates(tb, seq, 1)
    unit.stream.clear()
    unit.counts.clear()
    unit.step(offer=Offer(message.key, message.group, message.frame))
    unit.run(4)
    unit.step(frame_end=(message.frame, frames[message.frame]))
    unit.run(4)
    delta = counter_delta(before, await read_counters(tb, STAGE_COUNTERS))
    tb.board.check_stage("first trigger after eng_resume", tb.records[first:], unit, delta)
    closes = [record.kind for record in tb.records[first:] if record.kind != p.OFG_REC_TRIGGER]
    assert closes == [p.OFG_REC_CONFIRM], f"closes after eng_resume: {closes}"

    # a full table from one frame
    seq += 1
    before = await read_counters(tb, STAGE_COUNTERS)
    first = len(tb.records)
    keys = [HELD_KEYS[index % len(HELD_KEYS)] for index in range(TABLE_ENTRIES)]
    tb.send(tb.datagram(seq, tb.bodies(profile, keys, length=SHORT_BODY)))
    await tb.drain(100)
    messages = candidates(tb, seq, TABLE_ENTRIES, tb.records[first:])
    assert len(messages) == TABLE_ENTRIES, f"setup: {len(messages)} candidate messages"
    frames = {result.frame: result.ok for result in tb.frame_results}
    unit.stream.clear()
    unit.counts.clear()
    for message in messages:
        unit.step(offer=Offer(message.key, message.group, message.frame))
    unit.step(frame_end=(messages[0].frame, frames[messages[0].frame]))
    unit.run(2 * TABLE_ENTRIES)
    delta = counter_delta(before, await read_counters(tb, STAGE_COUNTERS))
    tb.board.check_stage("full table after eng_resume", tb.records[first:], unit, delta)
    assert unit.counts[TABLE_FULL] == 0 and not unit.entries, "model: table not empty"
    assert delta[p.OFG_STAT_SUP_TABLE] == 0, \
        f"{delta[p.OFG_STAT_SUP_TABLE]} table-full refusals with the table empty before the frame"
    assert delta[p.OFG_STAT_TRIGGER] == TABLE_ENTRIES, \
        f"{delta[p.OFG_STAT_TRIGGER]} triggers from {TABLE_ENTRIES} buys"
    await tb.finish()
