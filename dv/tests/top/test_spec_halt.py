# ============================================================================
# test_spec_halt.py
# Halt against held records, cycle by cycle
# ============================================================================

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge, Timer

from ofgmodel import host
from ofgmodel import params as p
from ofgmodel.feed import Quote, build_body
from ofgmodel.image import build_image
from ofgmodel.log import RECORD_BYTES, LogRecord
from ofgmodel.profiles import all_buy_profile
from ofgmodel.regulator import TokenBucket
from ofgmodel.trigger import TABLE_ENTRIES, Offer, TriggerUnit
from ofgtb import Testbench
from scoreboard import STAMP_MASK
from tbx_host import bit, counter_delta, engine_light, read_counters, stage
from test_abort import KEYS as PAIRED_KEYS
from test_abort import (LATE_AT, LEFT, QUICK_FEATURE, QUICK_LENGTH, RIGHT, SLOW_FEATURE,
                        paired_lanes_profile)

KEYS = [0x000A_1000 + index for index in range(4)]
GLOBAL = 64
SHORT_BODY = 16
FILLER_BODY = 1200
LOG_BASE = 0x7_4000_0000
LOG_SIZE = 4096
MASK32 = 0xFFFF_FFFF
BURST = 12
COUNT_BOUND = 4

TRIGGER, CONFIRM, CANCEL = p.OFG_REC_TRIGGER, p.OFG_REC_CONFIRM, p.OFG_REC_CANCEL
SENT, HALTED, BUSY, TABLE_FULL, CANCELS = (p.OFG_STAT_TRIGGER, p.OFG_STAT_SUP_HALTED,
                                           p.OFG_STAT_SUP_BUSY, p.OFG_STAT_SUP_TABLE,
                                           p.OFG_STAT_CANCEL)
CONFIRMS = p.OFG_STAT_CONFIRM
OUTCOME_COUNTERS = list(range(SENT, CANCELS + 1)) + [CONFIRMS]
HALTED_COUNTER = p.OFG_REG_STATS + 4 * HALTED

# tready modes
OPEN, HOLD = "open", "hold"


def expect(tb, holds, text):
    if not holds:
        tb.board.error(text)


def kind_name(kind):
    return {TRIGGER: "trigger", CONFIRM: "confirm", CANCEL: "cancel"}.get(kind, f"kind {kind}")


# ============================================================================
# Port probe and tready driver
# ============================================================================
class Ports:
    """Register writes, reads and stream records by cycle, and tready.

    Cycle c ends at the rising edge the testbench counts as c. The ports are
    read in the read-only phase after edge c - 1, which shows what edge c
    will sample, and tready is set just after, so it can rise in the cycle
    of a write handshake.
    """

    def __init__(self, tb):
        self.tb = tb
        self.mode = OPEN
        self.release_cycle = None
        self.release_on_doorbell = False
        self.response_lag = None
        self.ready = 0
        self.ready_changes = [(0, 0)]
        self.current = None
        self.presented = []
        self.handshakes = []
        self.writes = []
        self.responses = []
        self.reads = []
        self.halts = []
        self.address_pending = None
        self.data_pending = False
        self.bvalid = 0

        # The sink stops driving tready once paused, and the probe owns it from then on.
        tb.sink.pause = True
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.tb.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            now = self.tb.cycle + 1

            # register port
            if bit(dut.s_axil_awvalid) and bit(dut.s_axil_awready):
                self.address_pending = int(dut.s_axil_awaddr.value)
            if bit(dut.s_axil_wvalid) and bit(dut.s_axil_wready):
                self.data_pending = True
            completed = None
            if self.address_pending is not None and self.data_pending:
                completed = self.address_pending
                self.writes.append((now, completed))
                self.address_pending = None
                self.data_pending = False
            bvalid = bit(dut.s_axil_bvalid)
            if bvalid and not self.bvalid:
                self.responses.append(now)
            self.bvalid = bvalid
            if bit(dut.s_axil_arvalid) and bit(dut.s_axil_arready):
                self.reads.append((now, int(dut.s_axil_araddr.value)))

            # tready for this cycle
            if completed == p.OFG_REG_DOORBELL and self.release_on_doorbell:
                self.release_on_doorbell = False
                self.release_cycle = now + self.response_lag - 1
            if self.release_cycle is not None and now >= self.release_cycle:
                self.mode = OPEN
                self.release_cycle = None
            valid = bit(dut.m_axis_tvalid)
            record = None
            if valid:
                data = int(dut.m_axis_tdata.value)
                record = (now, data >> p.OFG_REC_KIND_LSB & 3, data >> p.OFG_REC_SEQ_LSB & MASK32,
                          data >> p.OFG_REC_STAMP_LSB & STAMP_MASK)
            if self.mode == OPEN:
                ready = 1
            else:
                ready = int(record is not None and record[1] == TRIGGER)

            # stream records
            if record is None:
                self.current = None
            else:
                if self.current is None:
                    self.current = record
                    self.presented.append(record)
                if ready:
                    self.handshakes.append(record)
                    self.current = None
            if ready != self.ready:
                self.ready_changes.append((now, ready))
                self.ready = ready

            # No write is allowed in the read-only phase, so tready goes 1 ps later.
            await Timer(1, unit="ps")
            dut.m_axis_tready.value = ready

    # ------------------------------------------------------------------------
    # Queries
    # ------------------------------------------------------------------------
    def ready_in(self, cycle):
        value = 0
        for start, level in self.ready_changes:
            if start > cycle:
                break
            value = level
        return value

    def held(self, kind):
        """A record of this kind presented and not yet taken."""
        return self.current is not None and self.current[1] == kind

    def presentations(self, key):
        return [record for record in self.presented if (record[3], record[2]) == key]

    def closes(self, key):
        return [record for record in self.handshakes
                if (record[3], record[2]) == key and record[1] != TRIGGER]

    # ------------------------------------------------------------------------
    # Timed register access
    # ------------------------------------------------------------------------
    async def edge(self, cycle):
        """Return at the rising edge counted as cycle, so a call made there
        has the timing of the calibration's."""
        clock = self.tb.dut.clk
        if self.tb.cycle > cycle - 4:
            raise AssertionError(f"setup: edge {cycle} wanted at cycle {self.tb.cycle}, too late")
        while True:
            await RisingEdge(clock)
            await ReadOnly()
            if self.tb.cycle >= cycle - 1:
                break
        await RisingEdge(clock)

    async def ring(self, op, tag, edge=None):
        """Doorbell of a staged eng_halt or eng_resume. Returns the edge of the
        call, the cycle of the write and the first cycle with BVALID high."""
        tb = self.tb
        if edge is not None:
            await self.edge(edge)
        count = len(self.writes)
        if op == p.OFG_OP_ENG_HALT:
            tb.model.halt()
        else:
            tb.model.resume()
        response = await tb.write(p.OFG_REG_DOORBELL, 1)
        tb.rung.append((tag, op, response))
        assert response == 0, f"doorbell of tag {tag} answered bresp {response}"
        done = next(cycle for cycle, address in self.writes[count:]
                    if address == p.OFG_REG_DOORBELL)
        first = next(cycle for cycle in self.responses if cycle > done)
        return edge, done, first


# ============================================================================
# Bench: engine, decision log and calibrations
# ============================================================================
class Bench:
    def __init__(self, tb, ports, profile, keys, groups):
        self.tb = tb
        self.ports = ports
        self.profile = profile
        self.keys = keys
        self.groups = groups
        self.cycle_offset = None
        self.log_index = 0
        self.decided = {}
        self.call_lag = None
        self.seq = 0x100

    def next_seq(self, count=0x40):
        seq = self.seq
        self.seq += count
        return seq

    def buys(self, count):
        keys = [self.keys[index % len(self.keys)] for index in range(count)]
        return self.tb.bodies(self.profile, keys, length=SHORT_BODY)

    def unit(self):
        """Trigger unit model with the regulators of the test opened, full."""
        buckets = {index: TokenBucket() for index in set(self.groups) | {GLOBAL}}
        for bucket in buckets.values():
            bucket.set(255, 255, 255)
            bucket.tokens = 255
        return TriggerUnit(buckets)

    # ------------------------------------------------------------------------
    # Frames
    # ------------------------------------------------------------------------
    async def send(self, bodies, seq=None):
        """Queue one datagram; returns the model's frame and its start timing
        once the start character is on XGMII."""
        tb = self.tb
        seq = self.next_seq() if seq is None else seq
        count = len(tb.frame_results)
        tb.send(tb.datagram(seq, bodies))
        await tb.wait_until(lambda: len(tb.frame_results) > count, 4000, f"start of {seq:#x}")
        result = tb.frame_results[count]
        _result, timing = tb.board.frames[result.stamp & STAMP_MASK]
        return result, timing

    # ------------------------------------------------------------------------
    # Decision log
    # ------------------------------------------------------------------------
    async def start_log(self):
        tb = self.tb
        await tb.write(p.OFG_REG_LOG_BASE_LO, LOG_BASE & MASK32)
        await tb.write(p.OFG_REG_LOG_BASE_HI, LOG_BASE >> 32)
        await tb.write(p.OFG_REG_LOG_SIZE, LOG_SIZE)
        await tb.write(p.OFG_REG_LOG_CTRL, 1)

        # CYCLE_LO read at address handshake c returns the count of cycle c
        count = len(self.ports.reads)
        value, _resp = await tb.read(p.OFG_REG_CYCLE_LO)
        handshake = next(cycle for cycle, address in self.ports.reads[count:]
                         if address == p.OFG_REG_CYCLE_LO)
        self.cycle_offset = handshake - value

    async def decisions(self):
        """Testbench cycle of every logged decision, by message sequence."""
        tb = self.tb
        written, _resp = await tb.read(p.OFG_REG_LOG_WR_INDEX)
        assert written < LOG_SIZE - 1, "setup: decision log ring wrapped"
        while self.log_index < written:
            data = tb.ram.read(LOG_BASE + RECORD_BYTES * self.log_index, RECORD_BYTES)
            record = LogRecord.decode(data)
            self.decided[record.seq] = record.cycle + self.cycle_offset
            self.log_index += 1
        return self.decided

    async def decision_of(self, message):
        decided = await self.decisions()
        assert message.seq in decided, f"setup: no log record for seq {message.seq:#x}"
        return decided[message.seq]

    # ------------------------------------------------------------------------
    # Calibration
    # ------------------------------------------------------------------------
    async def calibrate_doorbell(self, rounds=3):
        """Edge of the call to the doorbell write, and doorbell write to the
        first BVALID cycle, from eng_resume while running (no effect)."""
        tb, ports = self.tb, self.ports
        calls, lags = set(), set()
        for _round in range(rounds):
            tag = tb.next_tag()
            await stage(tb, host.eng_resume(tag))
            await ClockCycles(tb.dut.clk, 4)
            edge, done, first = await ports.ring(p.OFG_OP_ENG_RESUME, tag, tb.cycle + 6)
            calls.add(done - edge)
            lags.add(first - done)
        assert len(calls) == 1 and len(lags) == 1, \
            f"setup: doorbell timing varies, call to write {calls}, write to BVALID {lags}"
        self.call_lag = calls.pop()
        ports.response_lag = lags.pop()
        tb.log.info("doorbell write %d cycles after the call, BVALID high %d cycle(s) later",
                    self.call_lag, ports.response_lag)

    async def decision_lag(self, bodies):
        """Cycles from the start character to each message's decision, with
        the stream open and the output stage idle."""
        tb, ports = self.tb, self.ports
        result, timing = await self.send(bodies)
        await tb.drain(100)
        decided = await self.decisions()
        lags = [decided[message.seq] - timing.start_cycle for message in result.messages]

        # an unobstructed trigger is presented in the cycle after its decision
        first = result.messages[0]
        shown = ports.presentations(first.key)
        assert shown and shown[0][0] == decided[first.seq] + 1, \
            f"setup: log cycle {decided[first.seq]} of seq {first.seq:#x} does not precede " \
            f"its trigger's first cycle {shown[0][0] if shown else None}"
        tb.log.info("decision lags from /S/ in lane %d: %s", timing.lane, lags)
        return timing.lane, lags

    def align_call(self, start, decision_lag, write_cycle):
        """Call edge that puts the doorbell write in the cycle the decision is
        taken (write_cycle 0) or in the cycle before it (-1)."""
        decided = start + decision_lag
        return decided + write_cycle - (self.ports.response_lag - 1) - self.call_lag

    # ------------------------------------------------------------------------
    # Held confirm with the stream open for triggers
    # ------------------------------------------------------------------------
    async def hold_confirm(self, count=1):
        """count buys of one frame leave, and the first confirm is held."""
        tb, ports = self.tb, self.ports
        ports.mode = HOLD
        result, _timing = await self.send(self.buys(count))
        await tb.wait_until(lambda: ports.held(CONFIRM), 6000, "held confirm")
        await tb.traffic_idle(40)
        assert ports.held(CONFIRM), "setup: the confirm was not held"
        messages = [message for message in result.messages if message.candidate]
        assert len(messages) == count, f"setup: {len(messages)} candidates of {count} buys"
        return result, messages, ports.current

    async def check_waiting(self, message, held, write_cycle):
        """The message was decided while the held record was presented, and
        before the doorbell write."""
        decided = await self.decision_of(message)
        assert held[0] <= decided < write_cycle, \
            f"setup: seq {message.seq:#x} decided in cycle {decided}, the confirm is presented " \
            f"from {held[0]} and the halt is written in {write_cycle}"
        return decided

    # ------------------------------------------------------------------------
    # Checks shared by every test
    # ------------------------------------------------------------------------
    def check_quiet_while_halted(self):
        """No trigger record is newly presented from the cycle after the
        halt's first until the resume's first."""
        for first, resumed in self.ports.halts:
            end = resumed if resumed is not None else self.tb.cycle + 1
            late = [record for record in self.ports.presented
                    if record[1] == TRIGGER and first + 1 <= record[0] <= end]
            if late:
                self.tb.board.error(f"trigger records newly presented while halted (first cycle "
                                    f"{first}, resumed {resumed}): (cycle, kind, seq, stamp) "
                                    f"{late}")

    def check_model(self, what, records, unit, delta, counters=(SENT, HALTED, CANCELS)):
        seen = [(record.kind, record.key) for record in records]
        expected = unit.records()
        if seen != expected:
            self.tb.board.error(f"{what}: records (kind, key) {seen}, model {expected}")
        for counter in counters:
            if delta[counter] != unit.counts[counter]:
                self.tb.board.error(f"{what}: counter {counter} rose by {delta[counter]}, model "
                                    f"{unit.counts[counter]}")

    async def finish(self):
        self.check_quiet_while_halted()
        await self.tb.finish()


async def halt(bench):
    tb = bench.tb
    tag = tb.next_tag()
    await stage(tb, host.eng_halt(tag))
    return await halt_staged(bench, tag)


async def halt_staged(bench, tag, edge=None):
    tb, ports = bench.tb, bench.ports
    call, _done, first = await ports.ring(p.OFG_OP_ENG_HALT, tag, edge)
    ports.halts.append([first, None])
    tb.board.halted(first)
    tb.log.info("eng_halt: call at edge %s, write in cycle %d, halt's first cycle %d", call,
                first - 1, first)
    return first


async def resume(bench):
    tb, ports = bench.tb, bench.ports
    tag = tb.next_tag()
    await stage(tb, host.eng_resume(tag))
    _call, _done, first = await ports.ring(p.OFG_OP_ENG_RESUME, tag)
    ports.halts[-1][1] = first
    tb.board.resumed(first)
    tb.log.info("eng_resume: first cycle %d", first)
    return first


async def bench_for(dut, seed):
    tb = Testbench(dut, seed=seed, strict=False, watchdog=400_000)
    await tb.start()
    ports = Ports(tb)
    profile = all_buy_profile(0, seed=seed, length=SHORT_BODY, fields=4, derived_count=0)
    bench = Bench(tb, ports, profile, KEYS, [slot % 64 for slot in range(len(KEYS))])
    await bench.start_log()
    await engine_light(tb, profile, KEYS)
    return await warm(bench)


async def warm(bench):
    tb = bench.tb

    # first datagram takes the armed commit
    await bench.send(bench.buys(2))
    await tb.drain(100)
    await tb.check_deferred()
    await bench.calibrate_doorbell()
    return bench


def offer(message):
    return Offer(message.key, message.group, message.frame)


# ============================================================================
# tready rises in the cycle of the doorbell write
# ============================================================================
@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_release_in_write_cycle_sends_waiting_trigger(dut):
    """The held confirm completes in the cycle of the eng_halt write, so the
    trigger waiting behind it is presented in the halt's first cycle. It has
    left, completes its handshake and gets a cancel."""
    bench = await bench_for(dut, 51)
    tb, ports = bench.tb, bench.ports
    before = await read_counters(tb, OUTCOME_COUNTERS)
    first_record = len(tb.records)

    # confirm held, a buy waiting behind it
    _frame, [left], held = await bench.hold_confirm()
    waiting_frame, _timing = await bench.send(bench.buys(1))
    [waiting] = [message for message in waiting_frame.messages if message.candidate]
    await tb.traffic_idle(60)
    assert ports.held(CONFIRM) and ports.current == held, "setup: confirm no longer held"

    # halt with tready rising in the write cycle
    ports.release_on_doorbell = True
    first = await halt(bench)
    write_cycle = first - 1
    await tb.drain(100)
    await resume(bench)
    await tb.drain(100)

    # alignment reached
    await bench.check_waiting(waiting, held, write_cycle)
    taken = ports.closes(left.key)
    assert taken and taken[0][0] == write_cycle, \
        f"setup: held confirm taken in cycle {taken[0][0] if taken else None}, the write is " \
        f"in {write_cycle}"
    assert ports.ready_in(write_cycle - 1) == 0 and ports.ready_in(write_cycle) == 1, \
        f"setup: tready did not rise in the write cycle {write_cycle}"

    # waiting trigger leaves in the halt's first cycle
    shown = ports.presentations(waiting.key)
    expect(tb, shown and shown[0][0] == first and shown[0][1] == TRIGGER,
           f"waiting trigger seq {waiting.seq:#x} presented as (cycle, kind, seq, stamp) "
           f"{shown}, expected a trigger in the halt's first cycle {first}")
    closes = ports.closes(waiting.key)
    expect(tb, [record[1] for record in closes] == [CANCEL],
           f"records closing seq {waiting.seq:#x}: {[kind_name(record[1]) for record in closes]}, "
           "expected one cancel")

    # counters and the model
    delta = counter_delta(before, await read_counters(tb, OUTCOME_COUNTERS))
    frames = {result.frame: result.ok for result in tb.frame_results}
    unit = bench.unit()
    unit.step(offer=offer(left))
    unit.run(4)
    unit.step(tready=False, frame_end=(left.frame, frames[left.frame]))
    unit.run(8, tready=False)
    unit.step(tready=False, offer=offer(waiting))
    unit.run(8, tready=False)
    unit.step(tready=False, frame_end=(waiting.frame, frames[waiting.frame]))
    unit.run(8, tready=False)
    unit.step(tready=True)
    unit.halt()
    unit.run(40)
    bench.check_model("release in the write cycle", tb.records[first_record:], unit, delta)
    expected = {SENT: 2, HALTED: 0, CANCELS: 1, CONFIRMS: 1, BUSY: 0, TABLE_FULL: 0}
    seen = {counter: delta[counter] for counter in expected}
    expect(tb, seen == expected, f"counter deltas {seen}, expected {expected}")
    await bench.finish()


# ============================================================================
# Decision admitted in the cycle of the doorbell write
# ============================================================================
@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_admitted_in_write_cycle_is_withdrawn(dut):
    """A buy decided in the cycle of the eng_halt write, with a confirm held
    by tready, is admitted into the waiting position and withdrawn in the
    halt's first cycle. It is never presented, gets no confirm or cancel and
    counts once as halted."""
    bench = await bench_for(dut, 52)
    tb, ports = bench.tb, bench.ports
    body = bench.buys(1)
    lane, lags = await bench.decision_lag(body)

    before = await read_counters(tb, OUTCOME_COUNTERS)
    first_record = len(tb.records)
    _frame, [left], held = await bench.hold_confirm()
    tag = tb.next_tag()
    await stage(tb, host.eng_halt(tag))

    # doorbell write placed on the decision's cycle
    waiting_frame, timing = await bench.send(body)
    assert timing.lane == lane, f"setup: frame started in lane {timing.lane}, calibrated {lane}"
    [waiting] = [message for message in waiting_frame.messages if message.candidate]
    call = bench.align_call(timing.start_cycle, lags[0], 0)
    first = await halt_staged(bench, tag, call)
    write_cycle = first - 1
    ports.release_cycle = first + 20
    await tb.drain(100)

    # alignment reached
    decided = await bench.decision_of(waiting)
    assert decided == write_cycle, \
        f"setup: seq {waiting.seq:#x} decided in cycle {decided}, the write is in {write_cycle}"
    taken = ports.closes(left.key)
    assert held[0] < write_cycle and ports.ready_in(write_cycle) == 0 and taken \
        and taken[0][0] > first, \
        f"setup: the confirm was not held through the halt's first cycle {first}"

    await resume(bench)
    await tb.drain(100)

    # never presented, no close
    shown = ports.presentations(waiting.key)
    expect(tb, not shown, f"withdrawn trigger seq {waiting.seq:#x} presented as (cycle, kind, "
                          f"seq, stamp) {shown}")
    delta = counter_delta(before, await read_counters(tb, OUTCOME_COUNTERS))
    frames = {result.frame: result.ok for result in tb.frame_results}
    unit = bench.unit()
    unit.step(offer=offer(left))
    unit.run(4)
    unit.step(tready=False, frame_end=(left.frame, frames[left.frame]))
    unit.run(8, tready=False)
    unit.step(tready=False, offer=offer(waiting))
    unit.halt()
    unit.run(20, tready=False)
    unit.step(tready=False, frame_end=(waiting.frame, frames[waiting.frame]))
    unit.run(40)
    bench.check_model("admitted in the write cycle", tb.records[first_record:], unit, delta)
    expected = {SENT: 1, HALTED: 1, CANCELS: 0, CONFIRMS: 1, BUSY: 0, TABLE_FULL: 0}
    seen = {counter: delta[counter] for counter in expected}
    expect(tb, seen == expected, f"counter deltas {seen}, expected {expected}")
    await bench.finish()


# ============================================================================
# Withdrawal against halted refusals
# ============================================================================
async def poll(tb, ports, cycles, samples):
    """Counter 17 read back to back; each sample is (address handshake, value)."""
    end = tb.cycle + cycles
    while tb.cycle < end:
        count = len(ports.reads)
        value, _resp = await tb.read(HALTED_COUNTER)
        handshake = next(cycle for cycle, address in ports.reads[count:]
                         if address == HALTED_COUNTER)
        samples.append((handshake, value))


def offer_cycles(decided):
    """One offer per cycle, a later decision of a shared cycle goes next."""
    cycles = []
    for cycle in sorted(decided):
        cycles.append(max(cycle, cycles[-1] + 1) if cycles else cycle)
    return cycles


class PairedBench(Bench):
    """Quick and slow message types whose decisions can fall in adjacent
    cycles, from the back-to-back trigger test."""

    def body(self, type_index, length, quick, slow):
        quote = Quote(self.tb.rng.choice(self.keys), fill={QUICK_FEATURE: quick,
                                                           SLOW_FEATURE: slow})
        return build_body(self.tb.rng, self.profile, type_index, length, quote,
                          self.tb.model.feed)

    def buys(self, count):
        return [self.body(0, QUICK_LENGTH, LEFT, self.tb.rng.getrandbits(8))
                for _ in range(count)]

    def pair(self, index):
        return [self.body(index + 1, LATE_AT[index] + 1, RIGHT, 0)] + self.buys(1)


async def paired_bench_for(dut, seed):
    tb = Testbench(dut, seed=seed, strict=False, watchdog=400_000)
    await tb.start()
    ports = Ports(tb)
    profile, placement = paired_lanes_profile(seed)
    groups = list(range(len(PAIRED_KEYS)))
    bench = PairedBench(tb, ports, profile, PAIRED_KEYS, groups)
    await bench.start_log()
    image, _placement = build_image(profile, placement=placement)
    await engine_light(tb, profile, PAIRED_KEYS, image=image)
    return await warm(bench)


async def adjacent_pair(bench):
    """A slow and a quick message decided in adjacent cycles, found over the
    byte alignments of the slow message's key. Returns its bodies, lane and
    decision lags."""
    tb, ports = bench.tb, bench.ports
    seen = []
    for index in range(len(LATE_AT)):
        bodies = bench.pair(index)
        result, timing = await bench.send(bodies)
        await tb.drain(100)
        decided = await bench.decisions()
        taken = [decided[message.seq] for message in result.messages]
        shown = [ports.presentations(message.key)[0][0] - 1 for message in result.messages]
        seen.append((LATE_AT[index], taken, shown))
        if sorted(shown) == offer_cycles(taken) and abs(shown[0] - shown[1]) == 1:
            tb.log.info("slow key ending at byte %d: decisions %s, offers %s", LATE_AT[index],
                        taken, shown)
            return bodies, timing.lane, [cycle - timing.start_cycle for cycle in taken]
    raise AssertionError(f"setup: no pair offered in adjacent cycles, (key end, taken, offered) "
                         f"{seen}")


async def refusal_round(bench, burst, lane, lags, adjacent=1):
    """A trigger waits behind a held confirm, and the burst's decisions are
    offered from the halt's first cycle on, the first adjacent ones in
    consecutive cycles. Counter 17 must end at the refusals plus one, with
    the withdrawal counted in the first later cycle without a refusal."""
    tb, ports = bench.tb, bench.ports
    before = await read_counters(tb, OUTCOME_COUNTERS)
    first_record = len(tb.records)
    _frame, [left], held = await bench.hold_confirm()
    waiting_frame, _timing = await bench.send(bench.buys(1))
    [waiting] = [message for message in waiting_frame.messages if message.candidate]
    await tb.traffic_idle(60)
    tag = tb.next_tag()
    await stage(tb, host.eng_halt(tag))
    base = (await read_counters(tb, [HALTED]))[HALTED]

    # first offer of the burst in the halt's first cycle
    burst_frame, timing = await bench.send(burst)
    assert timing.lane == lane, f"setup: frame started in lane {timing.lane}, calibrated {lane}"
    samples = []
    poller = cocotb.start_soon(poll(tb, ports, 160, samples))
    call = bench.align_call(timing.start_cycle, min(lags), -1)
    first = await halt_staged(bench, tag, call)
    await poller
    await tb.drain(100)

    # alignment reached
    await bench.check_waiting(waiting, held, first - 1)
    decided = await bench.decisions()
    refused = [message for message in burst_frame.messages if message.decision]
    assert len(refused) == len(burst), f"setup: {len(refused)} buy decisions in the burst"
    taken = sorted(decided[message.seq] for message in refused)
    assert [cycle - timing.start_cycle for cycle in taken] == sorted(lags), \
        f"setup: burst decided in cycles {taken} from /S/ in {timing.start_cycle}, calibrated " \
        f"lags {sorted(lags)}"
    offered = offer_cycles(taken)
    assert offered[:adjacent + 1] == list(range(first, first + adjacent + 1)), \
        f"setup: halted refusals offered in cycles {offered}, the halt's first cycle is {first}"
    counted = next(cycle for cycle in range(first + 1, offered[-1] + 2) if cycle not in offered)
    tb.log.info("halted refusals offered in cycles %s, withdrawal due in %d, %d reads of "
                "counter 17", offered, counted, len(samples))

    # counter 17 against the cycles of its events
    for handshake, value in samples:
        raised = (value - base) & MASK32
        high = sum(1 for cycle in offered if cycle <= handshake) + (counted <= handshake)
        low = (sum(1 for cycle in offered if cycle + COUNT_BOUND < handshake)
               + (counted + COUNT_BOUND < handshake))
        expect(tb, low <= raised <= high,
               f"counter 17 read at cycle {handshake} rose by {raised}, expected {low} to "
               f"{high} (refusals in {offered}, withdrawal due in {counted})")

    # final count, then release and resume
    ports.mode = OPEN
    await tb.drain(100)
    await resume(bench)
    await tb.drain(100)
    delta = counter_delta(before, await read_counters(tb, OUTCOME_COUNTERS))
    expect(tb, delta[HALTED] == len(refused) + 1,
           f"counter 17 rose by {delta[HALTED]}, expected {len(refused)} refusals and one "
           "withdrawal")

    frames = {result.frame: result.ok for result in tb.frame_results}
    unit = bench.unit()
    unit.step(offer=offer(left))
    unit.run(4)
    unit.step(tready=False, frame_end=(left.frame, frames[left.frame]))
    unit.run(8, tready=False)
    unit.step(tready=False, offer=offer(waiting))
    unit.run(8, tready=False)
    unit.halt()
    unit_first = unit.cycle + 1
    for cycle in range(first, offered[-1] + 1):
        message = refused[offered.index(cycle)] if cycle in offered else None
        unit.step(tready=False, offer=offer(message) if message else None)
    unit.run(8, tready=False)
    unit.run(40)
    bench.check_model("withdrawal with halted refusals", tb.records[first_record:], unit, delta)
    model_counted = [first + cycle - unit_first for cycle, counter in unit.events
                     if counter == HALTED]
    expected = {SENT: 1, HALTED: len(refused) + 1, CANCELS: 0, CONFIRMS: 1, BUSY: 0,
                TABLE_FULL: 0}
    seen = {counter: delta[counter] for counter in expected}
    expect(tb, seen == expected, f"counter deltas {seen}, expected {expected}")
    expect(tb, counted in model_counted,
           f"model counts counter 17 in cycles {model_counted}, the withdrawal is due in "
           f"{counted}")


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_withdrawal_counted_after_adjacent_refusals(dut):
    """Two decisions offered in the halt's first cycle and the next, both
    refused as halted, so the withdrawal of that first cycle is counted in
    the third."""
    bench = await paired_bench_for(dut, 55)
    burst, lane, lags = await adjacent_pair(bench)
    await refusal_round(bench, burst, lane, lags, adjacent=1)
    await bench.finish()


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_withdrawal_counted_after_refusal_burst(dut):
    """A datagram of buys decided from the halt's first cycle on, every one
    refused as halted. The withdrawal is counted in the cycle after the
    first refusal."""
    bench = await bench_for(dut, 53)
    burst = bench.buys(BURST)
    lane, lags = await bench.decision_lag(burst)
    await refusal_round(bench, burst, lane, lags, adjacent=0)
    await bench.finish()


# ============================================================================
# Resume with cancels still queued
# ============================================================================
@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_resume_reuses_withdrawn_entry(dut):
    """63 triggers have left and the first confirm is held, so a waiting
    buy fills the table. eng_halt withdraws it, and eng_resume follows with
    the cancels still queued. A buy admitted after the resume takes the freed
    entry, waits for its own frame and is confirmed behind the cancels."""
    bench = await bench_for(dut, 54)
    tb, ports = bench.tb, bench.ports
    body = bench.buys(1)
    lane, lags = await bench.decision_lag(body)

    before = await read_counters(tb, OUTCOME_COUNTERS)
    first_record = len(tb.records)
    _frame, left, held = await bench.hold_confirm(TABLE_ENTRIES - 1)
    waiting_frame, _timing = await bench.send(bench.buys(1))
    [waiting] = [message for message in waiting_frame.messages if message.candidate]
    await tb.traffic_idle(60)

    # halt, then resume at once
    first = await halt(bench)
    resumed = await resume(bench)
    quiet = [record for record in ports.handshakes if first <= record[0] <= resumed]
    assert not quiet and ports.held(CONFIRM), \
        f"setup: records taken between the halt and the resume: {quiet}"
    await bench.check_waiting(waiting, held, first - 1)

    # new buy ahead of a message that outlasts the cancels, released once decided
    late_frame, timing = await bench.send(body + [bench.tb.unknown_body(FILLER_BODY)])
    assert timing.lane == lane, f"setup: frame started in lane {timing.lane}, calibrated {lane}"
    [late] = [message for message in late_frame.messages if message.candidate]
    released = timing.start_cycle + lags[0] + 4
    ports.release_cycle = released
    await tb.drain(100)

    # alignment reached
    decided = await bench.decision_of(late)
    assert resumed <= decided < released and ports.ready_in(released - 1) == 0, \
        f"setup: seq {late.seq:#x} decided in cycle {decided}, resume from {resumed}, tready " \
        f"released in {released}"

    # stream order after the held confirm
    records = [record for record in tb.records[first_record:]
               if record.ready_cycle >= held[0]]
    got = [(kind_name(record.kind), record.seq) for record in records]
    wanted = ([("confirm", left[0].seq), ("trigger", late.seq)]
              + [("cancel", message.seq) for message in left[1:]] + [("confirm", late.seq)])
    expect(tb, got == wanted, f"records from the held confirm on: {got}, expected {wanted}")
    closing = [record for record in records if record.seq == late.seq and record.kind != TRIGGER]
    expect(tb, closing and closing[0].ready_cycle > timing.end_cycle,
           f"close of seq {late.seq:#x} {[str(record) for record in closing]}, its frame ends "
           f"in cycle {timing.end_cycle}")

    delta = counter_delta(before, await read_counters(tb, OUTCOME_COUNTERS))
    frames = {result.frame: result.ok for result in tb.frame_results}
    unit = bench.unit()
    for message in left:
        unit.step(offer=offer(message))
        unit.run(1)
    unit.run(4)
    unit.step(tready=False, frame_end=(left[0].frame, frames[left[0].frame]))
    unit.run(8, tready=False)
    unit.step(tready=False, offer=offer(waiting))
    unit.run(8, tready=False)
    unit.halt()
    unit.run(4, tready=False)
    unit.resume()
    unit.step(tready=False, offer=offer(late))
    unit.run(4)
    unit.step(frame_end=(late.frame, frames[late.frame]))
    unit.run(3 * TABLE_ENTRIES)
    bench.check_model("resume with cancels queued", tb.records[first_record:], unit, delta)
    expected = {SENT: TABLE_ENTRIES, HALTED: 1, CANCELS: TABLE_ENTRIES - 2, CONFIRMS: 2,
                BUSY: 0, TABLE_FULL: 0}
    seen = {counter: delta[counter] for counter in expected}
    expect(tb, seen == expected, f"counter deltas {seen}, expected {expected}")
    await bench.finish()
