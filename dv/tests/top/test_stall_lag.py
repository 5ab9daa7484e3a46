# ============================================================================
# test_stall_lag.py
# Framer lag by cause, against counter 15
# ============================================================================

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from ofgmodel import params as p
from ofgmodel.feed import FeedConfig, build_payload
from ofgmodel.frames import udp_frame, with_fcs
from ofgmodel.image import build_image
from ofgmodel.profile import MessageType, constant_entry, field_entry
from ofgmodel.profiles import BUY_ALWAYS, SELL_NEVER, standard_profile
from ofgmodel.stats import log_fields, offered
from ofgtb import Testbench
from tbx_host import counter_delta, describe, engine_light, first_switch, measure, read_counters
from tbx_profiles import key_entry
from test_log import FIELDS, LogHost

KEYS = [0x00C3_0000 + index for index in range(16)]
UNMAPPED = 0x0BAD_C300
FRESH_KEY = 0x00C3_F000
FRESH_SLOT = 200
STAMP_MASK = (1 << 39) - 1
LOG_BASE = 0x7_4000_0000
LOG_SLOTS = 2048
WATCHDOG = 200_000

# ============================================================================
# Frame geometry
# ============================================================================
PAYLOAD = 1472
HEADER = 20
LENGTH = 32
DATAGRAMS = 6
BURST_AFTER = 12
PREAMBLE_BYTES = 8
UDP_HEADER_END = PREAMBLE_BYTES + 14 + 20 + 8 - 1
END_DELAY = 4
LANE0_DATAGRAM = 1
LANE4_DATAGRAM = 2
PAUSE_CYCLES = 240
POLL_CYCLES = 3
COUNT_DELAY = 4
LANDING_DELAY = 2

# ============================================================================
# Counters
# ============================================================================
ADMIT_DROPS = 6
ADMITTED = 7
BACK_PRESSURE = 14
STALLED = 15
TRIGGERS = 16
OFFER_OUTCOMES = range(16, 23)
COUNTERS = [ADMIT_DROPS, ADMITTED, BACK_PRESSURE, STALLED, *OFFER_OUTCOMES]

# ============================================================================
# Message types of the causes
# ============================================================================
UNKNOWN_TYPE = 0x7F
LANDING_CODE = 0x62
CONTEXT_CODE = 0x63
LANDING_FIELDS = range(0, 7)
LANDING_CONSTANTS = range(7, 31)
LANDING_BODY = 16
CONTEXT_FIELDS = range(0, 8)
CONTEXT_CONSTANTS = range(8, 16)
CONTEXT_BODY = 13
BURSTS = {"records": 24, "contexts": 16, "landing": 10}
LANDING_CAUSES = ("contexts", "landing")
LANE_RECORDS = 4


def short_type(code, fields, constants):
    """Key, then one-byte fields behind it. Load check 0x1A wants every
    driving feature in every template, so the rest come as constants."""
    entries = [constant_entry(17 * feature - 300, feature) for feature in constants]
    entries.append(key_entry(1))
    entries += [field_entry(5 + index, 1, feature=feature) for index, feature in enumerate(fields)]
    return MessageType(code, entries)


def lag_profile(seed):
    """Fifteen landed fields and a constant, no derived feature, plus the
    short types of the landing and context causes."""
    profile = standard_profile(0, seed, buy=BUY_ALWAYS, sell=SELL_NEVER, types=2, fields=15,
                               derived_count=0, constants=1)

    # three constant beats and a field beat in 18 bytes on the wire
    profile.types[2] = short_type(LANDING_CODE, LANDING_FIELDS, LANDING_CONSTANTS)

    # two beats in 15 bytes, then a full evaluation that holds a context
    profile.types[3] = short_type(CONTEXT_CODE, CONTEXT_FIELDS, CONTEXT_CONSTANTS)
    return profile


def burst_bodies(tb, cause):
    count = BURSTS.get(cause, 0)
    key = UNMAPPED.to_bytes(4, "big")
    bodies = []
    for _ in range(count):
        if cause == "records":
            bodies.append(bytes([UNKNOWN_TYPE]))
        elif cause == "landing":
            tail = bytes(tb.rng.getrandbits(8) for _ in range(LANDING_BODY - 5))
            bodies.append(bytes([LANDING_CODE]) + key + tail)
        else:
            tail = bytes(tb.rng.getrandbits(8) for _ in range(CONTEXT_BODY - 5))
            bodies.append(bytes([CONTEXT_CODE]) + key + tail)
    return bodies


def filler_body(tb, bodies):
    """One unknown-type message over the bytes of a burst."""
    return tb.unknown_body(sum(len(body) + 2 for body in bodies) - 2)


# ============================================================================
# Datagrams and item cycles
# ============================================================================
class Layout:
    """Regular 32-byte messages of every datagram and the burst that goes
    behind the first BURST_AFTER of them in datagram `cause_at`."""

    def __init__(self, tb, profile, cause, cause_at):
        self.cause_at = cause_at
        self.burst = burst_bodies(tb, cause)
        self.filler = [filler_body(tb, self.burst)] if self.burst else []
        inserted = sum(len(body) + 2 for body in self.burst)
        self.regular = []
        for datagram in range(DATAGRAMS):
            room = PAYLOAD - HEADER - (inserted if datagram == cause_at else 0)
            keys = [tb.rng.choice(KEYS) for _ in range(room // (LENGTH + 2))]
            self.regular.append(tb.bodies(profile, keys, length=LENGTH, types=[0, 1]))

    def bodies(self, datagram, caused):
        regular = self.regular[datagram]
        if datagram != self.cause_at:
            return list(regular), []
        inserted = self.burst if caused else self.filler
        return regular[:BURST_AFTER] + inserted + regular[BURST_AFTER:], inserted

    def frames(self, tb, seq, caused):
        frames = []
        for datagram in range(DATAGRAMS):
            bodies, _inserted = self.bodies(datagram, caused)
            payload = build_payload(seq, bodies, tb.model.feed)
            payload += bytes(PAYLOAD - len(payload))
            frames.append(with_fcs(udp_frame(payload, tb.model.rx)))
            seq += len(bodies)
        return frames


def word_cycle(timing, frame_byte):
    return timing.start_cycle + (timing.lane + frame_byte) // 8


def data_cycle(timing, item):
    return word_cycle(timing, UDP_HEADER_END + 8 * item + 8) + 1


def start_cycle(timing):
    return word_cycle(timing, UDP_HEADER_END) + 1


def end_cycle(timing, frame_length):
    end_byte = PREAMBLE_BYTES + frame_length
    late = timing.lane == 4 and (timing.lane + end_byte) % 8 >= 5
    return word_cycle(timing, end_byte) + END_DELAY + late


def lag_after_boundary(lag, timing, next_timing, frame_length):
    """Items still held at the next start item. One falls away in every cycle
    without an item, and the end item takes a cycle of its own."""
    last = data_cycle(timing, -(-PAYLOAD // 8) - 1)
    end = end_cycle(timing, frame_length)
    lag = max(0, lag - (end - last - 1))
    return max(0, lag - (start_cycle(next_timing) - end - 1))


# ============================================================================
# One run of the datagrams
# ============================================================================
async def frames_started(tb, count):
    while len(tb.frame_results) < count:
        await RisingEdge(tb.dut.clk)


async def poll_stalls(tb, samples):
    while True:
        stalled, _resp = await tb.read(p.OFG_REG_STATS + 4 * STALLED)
        held, _resp = await tb.read(p.OFG_REG_STATS + 4 * BACK_PRESSURE)
        samples.append((tb.cycle, stalled, held))
        await ClockCycles(tb.dut.clk, POLL_CYCLES)


async def pause_output(tb, frame_count):
    await frames_started(tb, frame_count)
    tb.sink.pause = True
    await ClockCycles(tb.dut.clk, PAUSE_CYCLES)
    tb.sink.pause = False


async def edit_map(tb, frame_count, edits):
    """Map edits while the datagram arrives: a key of the traffic mapped again
    as it is, and a fresh key mapped and removed."""
    await frames_started(tb, frame_count)
    slot = KEYS.index(KEYS[0]) + 1
    for _ in range(2):
        await tb.inst_map(KEYS[0], slot, (slot - 1) % 64, reset_state=False)
        edits.append(tb.cycle)
        await tb.inst_map(FRESH_KEY, FRESH_SLOT, 0)
        edits.append(tb.cycle)
        await tb.inst_unmap(FRESH_KEY)
        edits.append(tb.cycle)


class Run:
    """Observations of one run, indexed by (datagram, regular position)."""

    def __init__(self, name):
        self.name = name
        self.decided = {}
        self.triggered = {}
        self.messages = {}
        self.timings = []
        self.lengths = []
        self.samples = []
        self.delta = None
        self.edits = []


async def run_layout(tb, host, layout, seq, caused, external, paused):
    run = Run(f"{'cause' if caused else 'plain'}{'+pause' if paused else ''}")
    known = len(tb.frame_results)
    before = await read_counters(tb, COUNTERS)
    poller = cocotb.start_soon(poll_stalls(tb, run.samples))
    helpers = []
    if paused:
        helpers.append(cocotb.start_soon(pause_output(tb, known + layout.cause_at + 1)))
    if caused and external == "map_edit":
        helpers.append(cocotb.start_soon(edit_map(tb, known + layout.cause_at + 1, run.edits)))

    frames = layout.frames(tb, seq, caused)
    run.lengths = [len(frame) for frame in frames]
    for frame in frames:
        tb.send(frame)
    await tb.drain()
    for helper in helpers:
        await helper
    poller.cancel()
    run.delta = counter_delta(before, await read_counters(tb, COUNTERS))
    await host.collect()

    # observations by message identity
    results = tb.frame_results[known:]
    run.timings = [tb.timings[result.stamp & STAMP_MASK] for result in results]
    logged = {record.seq: record for record, _phase in host.records}
    host.records.clear()
    for datagram, result in enumerate(results):
        _bodies, inserted = layout.bodies(datagram, caused)
        for index, message in enumerate(result.messages):
            if datagram == layout.cause_at and BURST_AFTER <= index < BURST_AFTER + len(inserted):
                place = (datagram, "burst", index - BURST_AFTER)
            elif datagram == layout.cause_at and index >= BURST_AFTER + len(inserted):
                place = (datagram, index - len(inserted))
            else:
                place = (datagram, index)
            run.messages[place] = message
            record = logged.get(message.seq)
            if record is None:
                tb.board.error(f"{run.name}: no log record for seq {message.seq:#x}")
                continue
            seen = record.fields(FIELDS)
            if seen != log_fields(message):
                tb.board.error(f"{run.name}: log record {seen}, model {log_fields(message)}")
            decided = (record.cycle - host.cycle_offset) & 0xFFFF_FFFF
            run.decided[place] = decided - run.timings[0].start_cycle
            entry = tb.board.triggers.get(message.key)
            if entry is not None:
                run.triggered[place] = entry.trigger.valid_cycle - run.timings[0].start_cycle
    tb.log.info("%s: counters %s", run.name, describe(run.delta))
    return run


# ============================================================================
# Expected shifts
# ============================================================================
def message_items(layout, datagram, caused):
    """First and last data item of every regular message, by place."""
    bodies, inserted = layout.bodies(datagram, caused)
    items = {}
    position = HEADER
    for index, body in enumerate(bodies):
        first, last = position // 8, (position + 2 + len(body) - 1) // 8
        if datagram == layout.cause_at and index >= BURST_AFTER + len(inserted):
            items[datagram, index - len(inserted)] = (first, last)
        elif datagram != layout.cause_at or index < BURST_AFTER:
            items[datagram, index] = (first, last)
        position += 2 + len(body)
    return items


def rises(samples, column):
    """Cycle windows in which a sampled counter rose. A counter includes its
    event up to four cycles late, so each window opens before the sample
    that still showed the old value."""
    return [(earlier[0] - COUNT_DELAY, later[0]) for earlier, later in zip(samples, samples[1:])
            if later[column] != earlier[column]]


def expected_shifts(layout, run, stalls, lane_work):
    """(least, most) shift of every regular message. Messages ahead of the
    burst keep their cycles. Behind it every item is held by the stall cycles
    of counter 15, and each frame boundary takes its idle cycles off. The
    messages the stall reaches while it lasts are held only to the bound.
    A message whose landings meet back-pressure (counter 14) may land later
    by up to the cycles that counter rose in the run, and one behind a burst
    that lands features may wait in the comparator lanes for its records."""
    cause_at = layout.cause_at
    stall_windows = rises(run.samples, 1)
    held_windows = rises(run.samples, 2)
    held = run.delta[BACK_PRESSURE]
    last_stall = stall_windows[-1][1] if stall_windows else None
    burst_item = (HEADER + sum(len(body) + 2 for body in layout.regular[cause_at][:BURST_AFTER])) // 8
    timing = run.timings[cause_at]
    lag = stalls
    lag_by = {}
    expected = {}
    for datagram in range(DATAGRAMS):
        for place, (first, last) in message_items(layout, datagram, True).items():
            if datagram < cause_at:
                bounds = (0, 0)
            elif datagram > cause_at:
                bounds = (lag_by[datagram], lag_by[datagram])
            elif place[1] < BURST_AFTER:
                bounds = (0, 0) if last < burst_item or not stalls else (0, stalls)
            elif last_stall is None or data_cycle(timing, first) + stalls > last_stall:
                bounds = (stalls, stalls + lane_work)
            else:
                bounds = (0, stalls + lane_work)

            # landing window of the message, with the most it can be held
            own = run.timings[datagram]
            opens = data_cycle(own, first) + bounds[0]
            closes = data_cycle(own, last) + bounds[1] + LANDING_DELAY + held
            if any(start <= closes and end >= opens for start, end in held_windows):
                bounds = (bounds[0], bounds[1] + held)
            expected[place] = bounds
        if datagram == cause_at:
            lag_by = {cause_at: stalls}
        if datagram >= cause_at and datagram + 1 < DATAGRAMS:
            lag = lag_after_boundary(lag, run.timings[datagram], run.timings[datagram + 1],
                                     run.lengths[datagram])
            lag_by[datagram + 1] = lag
    return expected, last_stall, lag_by


def compare(problems, what, plain, caused, expected):
    shifts = {}
    for place, bounds in expected.items():
        if place not in plain or place not in caused:
            continue
        shift = caused[place] - plain[place]
        shifts[place] = shift
        if not bounds[0] <= shift <= bounds[1]:
            problems.append(f"{what} {place}: moved {shift}, expected {bounds[0]} to {bounds[1]}")
    return shifts


# ============================================================================
# One cause at one start lane, alone and under an m_axis_tready stall
# ============================================================================
async def lag_pair(tb, host, profile, cause, cause_at, seq, problems, figures):
    external = cause if cause in ("map_edit", "held_trigger") else None
    layout = Layout(tb, profile, cause, cause_at)
    pauses = (False,) if cause == "held_trigger" else (False, True)
    alone = {}
    for paused in pauses:
        plain = await run_layout(tb, host, layout, seq, False, external,
                                 paused and cause != "held_trigger")
        await ClockCycles(tb.dut.clk, 200)
        caused = await run_layout(tb, host, layout, seq + 0x1000, True, external,
                                  paused or cause == "held_trigger")
        await ClockCycles(tb.dut.clk, 200)
        seq += 0x2000
        label = f"{cause} lane {caused.timings[cause_at].lane}{' pause' if paused else ''}"

        # setup of the pair
        starts = [(timing.start_cycle - plain.timings[0].start_cycle, timing.lane)
                  for timing in plain.timings]
        assert starts == [(timing.start_cycle - caused.timings[0].start_cycle, timing.lane)
                          for timing in caused.timings], f"setup: {label}: frame starts differ"
        for run in (plain, caused):
            assert run.delta[ADMIT_DROPS] == 0 and run.delta[ADMITTED] == DATAGRAMS, \
                f"{label} {run.name}: datagrams dropped, {describe(run.delta)}"
            total = offered(list(run.messages.values()))
            outcomes = sum(run.delta[index] for index in OFFER_OUTCOMES)
            if total is not None and outcomes != total:
                problems.append(f"{label} {run.name}: {outcomes} offers counted of {total}")
        assert plain.delta[STALLED] == 0, \
            f"setup: {label}: {plain.delta[STALLED]} stall cycles without the cause"
        stalls = caused.delta[STALLED]
        if external:
            if stalls:
                problems.append(f"{label}: {stalls} stall cycles counted, expected none")
        else:
            assert stalls > 0, f"setup: {label}: the burst did not stall the payload stream"

        # Every burst message lands each driving feature once, and the
        # profile puts at most LANE_RECORDS records of them on one lane.
        lane_work = LANE_RECORDS * len(layout.burst) if cause in LANDING_CAUSES else 0
        expected, last_stall, lag_by = expected_shifts(layout, caused, stalls, lane_work)

        # every stall cycle falls inside the datagram with the cause
        timing = caused.timings[cause_at]
        limit = end_cycle(timing, caused.lengths[cause_at]) + stalls + 8
        if last_stall is not None and not timing.start_cycle <= last_stall <= limit:
            problems.append(f"{label}: stall counted at cycle {last_stall}, outside datagram "
                            f"{cause_at} (cycles {timing.start_cycle} to {limit})")

        # decisions move with the items, triggers with the decisions
        decisions = compare(problems, f"{label} decision", plain.decided, caused.decided, expected)
        if not paused and cause != "held_trigger":
            for run in (plain, caused):
                missing = [place for place, message in run.messages.items()
                           if message.candidate and place not in run.triggered]
                if missing:
                    problems.append(f"{label} {run.name}: no trigger for {missing[:4]}")

            # A lookup can wait behind an edit, and its trigger with it.
            bounds = expected
            if cause == "map_edit":
                bounds = {place: (0, 1 << 20) for place in expected}
            triggers = compare(problems, f"{label} trigger", plain.triggered, caused.triggered,
                               bounds)
        else:
            triggers = {}

        # a held output adds no lag of its own
        if paused:
            before = alone[cause]
            if stalls != before[0]:
                problems.append(f"{label}: {stalls} stall cycles, {before[0]} with tready high")
            moved = [place for place in before[1] if place in caused.decided
                     and caused.decided[place] != before[1][place]]
            if moved:
                problems.append(f"{label}: decisions {moved[:4]} at other cycles than with "
                                f"tready high")
        else:
            alone[cause] = (stalls, dict(caused.decided))

        def relative(windows):
            if not windows:
                return None
            return f"{windows[0][0] - timing.start_cycle}-{windows[-1][1] - timing.start_cycle}"

        by_datagram = [sorted({shift for place, shift in decisions.items() if place[0] == index})
                       for index in range(DATAGRAMS)]
        figures.append(measure(
            tb, "stall_lag", cause=cause, lane=timing.lane, paused=int(paused),
            stall_cycles=stalls, back_pressure=caused.delta[BACK_PRESSURE],
            back_pressure_plain=plain.delta[BACK_PRESSURE],
            stall_from=relative(rises(caused.samples, 1)),
            back_pressure_from=relative(rises(caused.samples, 2)),
            lag_by_datagram=",".join(str(lag_by.get(index, 0)) for index in range(DATAGRAMS)),
            decision_shifts=";".join(",".join(map(str, values)) for values in by_datagram),
            trigger_shift_max=max(triggers.values(), default=0),
            beyond_stall=max((shift - stalls for place, shift in decisions.items()
                              if place[0] == cause_at and place[1] >= BURST_AFTER), default=0),
            suppressed_busy=caused.delta[21], edits=len(caused.edits)))
    return seq, timing.lane


async def lag_case(dut, seed, cause):
    tb = Testbench(dut, seed=seed, watchdog=WATCHDOG)
    tb.model.feed = FeedConfig(header_length=HEADER)
    tb.board.strict = False
    await tb.start()
    profile = lag_profile(seed)
    _image, placement = build_image(profile)
    load = placement.lane_load(profile.ensemble.used_features())
    assert load <= LANE_RECORDS, f"setup: {load} records on one lane"
    await engine_light(tb, profile, KEYS)
    await first_switch(tb, profile, KEYS)
    host = LogHost(tb, LOG_BASE, LOG_SLOTS)
    await host.start()
    host.records.clear()

    problems = []
    figures = []
    seq = 0x10000
    for cause_at, lane in ((LANE0_DATAGRAM, 0), (LANE4_DATAGRAM, 4)):
        seq, seen = await lag_pair(tb, host, profile, cause, cause_at, seq, problems, figures)
        assert seen == lane, f"setup: datagram {cause_at} started in lane {seen}, not {lane}"
    for line in problems:
        tb.log.error(line)
    await tb.finish()
    assert not problems, f"{len(problems)} shifts off the specification, first: {problems[:3]}"


# ============================================================================
# Tests
# ============================================================================
@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_lag_record_rate(dut):
    """Twenty-four 3-byte messages of an unknown type, more message records
    than words, against one unknown-type message over the same bytes."""
    await lag_case(dut, 2201, "records")


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_lag_contexts(dut):
    """Sixteen 15-byte messages of eight fields and eight constants, each
    holding a context until its full score, against one unknown-type
    message. The burst also holds landings under back-pressure (counter 14)."""
    await lag_case(dut, 2202, "contexts")


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_lag_landing_beats(dut):
    """Ten 18-byte messages of 24 constants, a key and seven fields, which
    need four landing beats each, against one unknown-type message."""
    await lag_case(dut, 2203, "landing")


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_lag_map_edit(dut):
    """Map edits on a key of the traffic and on a fresh key while the
    datagram arrives. No stall cycle is expected and no decision moves."""
    await lag_case(dut, 2204, "map_edit")


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_lag_held_trigger(dut):
    """m_axis_tready low for 240 cycles from the datagram's start. A held
    trigger suppresses later offers and holds nothing upstream."""
    await lag_case(dut, 2205, "held_trigger")
