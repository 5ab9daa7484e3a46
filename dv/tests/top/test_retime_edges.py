# ============================================================================
# test_retime_edges.py
# Group select, payload bypass and framing walks
# ============================================================================

import math
import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from ofgmodel import params as p
from ofgmodel.ensemble import random_ensemble
from ofgmodel.feed import FeedConfig, Quote, build_body, build_payload
from ofgmodel.frames import udp_frame, with_fcs
from ofgmodel.host import feed_register, reg_set
from ofgmodel.profile import KIND_FIELD
from ofgmodel.profiles import standard_profile
from ofgmodel.regulator import TokenBucket, window_violations
from ofgmodel.trigger import TRIGGER, Offer, TriggerUnit
from ofgmodel.vectors import random_quote
from ofgtb import Testbench
from tbx_frames import send_alone
from tbx_host import (counter_delta, describe, engine_light, first_switch, measure,
                      read_counters, ring, stage)
from tbx_profiles import make_profile, tiny_types
from test_log import LogHost, check_records
from test_spec_admission import CycleProbe, bit

GROUPS = 64
GLOBAL = 64
WATCHDOG = 400_000
STATUS_BATCH = 12
GROUP_KEY_BASE = 0x00E6_0000
UNMAPPED_KEY = 0x0E6D_0001
TINY_BODY = 5
WORD_BYTES = 8
LOG_BASE = 0x7_E600_0000
LOG_SLOTS = 1024
STAMP_MASK = (1 << p.OFG_STAMP_W) - 1
SHORT_FEED = FeedConfig(header_length=4, seq_offset=0, seq_width=4, type_offset=0)
OUTCOME_COUNTERS = (16, 17, 18, 19, 20, 21, 22, 23)
RECEIVE_COUNTERS = (0, 6, 7, 13, 14, 15)


# ----------------------------------------------------------------------------
# Shared setups
# ----------------------------------------------------------------------------
def key_profile(seed):
    """Type byte and key only, every mapped message a buy. Decisions come
    about every four cycles, the pace at which the comparator lanes take the
    2,032 nodes of each message."""
    return make_profile(random_ensemble(3, seed, [0, 1, 2, 3]), [tiny_types()])


def tiny(tb, profile, key, length=TINY_BODY):
    return build_body(tb.rng, profile, 0, length, Quote(key), tb.model.feed)


async def group_engine(tb, seed):
    """Key g in slot g + 1 and group g for every group, all regulators open."""
    profile = key_profile(seed)
    keys = [GROUP_KEY_BASE + group for group in range(GROUPS)]
    await engine_light(tb, profile, keys)
    await first_switch(tb, profile, keys)
    return profile


async def replay_engine(tb, seed, probe):
    """group_engine with the decision log on and its cycles calibrated."""
    profile = await group_engine(tb, seed)
    host = LogHost(tb, LOG_BASE, LOG_SLOTS)
    await host.start()
    edge_of = await probe.calibrate()
    return profile, host, edge_of


def group_datagram(tb, profile, seq, groups, length=TINY_BODY, corrupt=False):
    return tb.datagram(seq, [tiny(tb, profile, GROUP_KEY_BASE + group, length) for group in groups],
                       corrupt=corrupt)


async def reg_sets(tb, settings):
    """reg_set per (index, sigma, num, den), rung in batches."""
    for start in range(0, len(settings), STATUS_BATCH):
        tags = [await tb.reg_set(*setting, wait=False)
                for setting in settings[start:start + STATUS_BATCH]]
        for tag in tags:
            status = await tb.wait_status(tag)
            if status.code != p.OFG_ST_OK:
                tb.board.error(f"reg_set tag {tag}: code {status.code:#04x}")


async def fill_buckets(tb, sigmas):
    """Fill each bucket to sigma at rho 1/1, then stop its refill with rho 0."""
    await reg_sets(tb, [(index, sigma, 1, 1) for index, sigma in sigmas.items()])
    await ClockCycles(tb.dut.clk, max(sigmas.values()) + 16)
    await reg_sets(tb, [(index, sigma, 0, 1) for index, sigma in sigmas.items()])


async def reg_set_edge(tb, index, sigma, num, den):
    """Ring a reg_set behind an empty queue and return the cycle it takes
    effect, two cycles after the first cycle of the doorbell's bvalid."""
    tag = await tb.reg_set(index, sigma, num, den, wait=False)
    return tag, tb.bvalid_rise + 2


def group_triggers(tb, group, after=0):
    return sorted(entry.trigger.ready_cycle for entry in tb.board.triggers.values()
                  if entry.message.group == group and entry.trigger.ready_cycle > after)


def toggling(seed):
    """tready pause pattern: runs of 1 to 6 cycles low between runs of 1 to 8
    high, long enough to hold a trigger past the next offer."""
    rng = random.Random(seed)
    while True:
        for _ in range(rng.randint(1, 8)):
            yield False
        for _ in range(rng.randint(1, 6)):
            yield True


def check_delta(tb, what, delta, expected):
    seen = {index: delta[index] for index in expected}
    if seen != expected:
        tb.board.error(f"{what}: counters {seen}, expected {expected} ({describe(delta)})")


# ----------------------------------------------------------------------------
# Admission replayed on the trigger unit model
# ----------------------------------------------------------------------------
class ReadySampler:
    """m_axis_tready at every rising edge, counted as the testbench counts."""

    def __init__(self, tb):
        self.tb = tb
        self.edge = 0
        self.ready = {}
        cocotb.start_soon(self._run())

    async def _run(self):
        while True:
            await RisingEdge(self.tb.dut.clk)
            self.edge += 1
            self.ready[self.edge] = bit(self.tb.dut.m_axis_tready)


class Replay:
    """The trigger unit model stepped through every cycle of a run, with each
    buy offered in the decision cycle of its log record and tready as
    sampled. The key of every message here lands ahead of the derived
    features its decision waits for, so its lookup has returned by then.
    Each datagram is drained before the next, so no confirm shares the stage
    with a trigger, and the model frees its entries at the drain."""

    def __init__(self, tb, sampler, host, edge_of, buckets):
        self.tb = tb
        self.sampler = sampler
        self.host = host
        self.edge_of = edge_of
        self.unit = TriggerUnit(buckets)
        self.unit.cycle = tb.cycle
        self.first = len(tb.board.order)

    async def drained(self, what):
        """Replay the cycles since the last drain and compare the triggers."""
        tb = self.tb
        start = self.unit.cycle
        await self.host.collect()
        decided = {record.seq: self.edge_of(record.cycle) for record, _phase in self.host.records}
        offers = {}
        for message in tb.board.order[self.first:]:
            if not message.candidate:
                continue
            cycle = decided.get(message.seq)
            if cycle is None or cycle in offers or cycle <= start:
                tb.board.error(f"{what}: seq {message.seq:#x} decided in cycle {cycle}, which "
                               f"the replay cannot offer")
                continue
            offers[cycle] = Offer(message.key, message.group, message.frame)
        self.first = len(tb.board.order)

        stream = len(self.unit.stream)
        for cycle in range(start + 1, tb.cycle + 1):
            self.unit.step(tready=bool(self.sampler.ready.get(cycle, 1)), offer=offers.get(cycle))
        self.unit.entries.clear()

        expected = [(cycle, key) for cycle, kind, key in self.unit.stream[stream:]
                    if kind == TRIGGER]
        seen = [(record.ready_cycle, record.key) for record in tb.records
                if record.kind == p.OFG_REC_TRIGGER and start < record.ready_cycle <= tb.cycle]
        if seen != expected:
            index = next((index for index, pair in enumerate(zip(seen, expected))
                          if pair[0] != pair[1]), min(len(seen), len(expected)))
            tb.board.error(f"{what}: {len(seen)} triggers, model {len(expected)}, first "
                           f"difference at trigger {index}: (handshake, key) "
                           f"{seen[index:index + 2]} against {expected[index:index + 2]}")
        return len(offers)


def open_buckets(indices):
    buckets = {}
    for index in indices:
        buckets[index] = TokenBucket(255, 255, 255)
        buckets[index].tokens = 255
    return buckets


# ============================================================================
# Regulator groups back to back (Interface Specification, section 7)
# ============================================================================
GROUP_ORDERS = (list(range(GROUPS)), [GROUPS - 1, 0] * 24, list(range(GROUPS - 1, -1, -1)))


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_every_group_in_turn(dut):
    """Seven-byte messages back to back, one per group: all 64 groups in one
    datagram, which fills the outstanding-trigger table exactly, then groups
    63 and 0 alternating in a frame with a bad FCS, then all groups
    downwards."""
    tb = Testbench(dut, seed=6101, strict=True, watchdog=WATCHDOG)
    await tb.start()
    profile = await group_engine(tb, 6101)
    before = await read_counters(tb, OUTCOME_COUNTERS)
    first = len(tb.board.order)

    seq = 0x6100
    for index, groups in enumerate(GROUP_ORDERS):
        tb.send(group_datagram(tb, profile, seq, groups, corrupt=index == 1))
        seq += len(groups)
        await tb.drain(100)

    messages = tb.board.order[first:]
    groups = [group for order in GROUP_ORDERS for group in order]
    if [message.group for message in messages] != groups:
        tb.board.error("setup: the model puts the messages in other groups")
    delta = counter_delta(before, await read_counters(tb, OUTCOME_COUNTERS))
    sent = len(groups)
    check_delta(tb, "groups in turn", delta, {16: sent, 17: 0, 18: 0, 19: 0, 20: 0, 21: 0,
                                              22: 0, 23: len(GROUP_ORDERS[1])})
    measure(tb, "retime_groups_in_turn", messages=len(messages), triggers=delta[16])
    await tb.finish()


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_groups_with_tready_toggling(dut):
    """The same orders with m_axis_tready toggling in runs, so some offers
    find a trigger held and are refused as output busy. Every trigger and its
    handshake cycle must match the trigger unit model."""
    tb = Testbench(dut, seed=6105, strict=False, watchdog=WATCHDOG)
    probe = CycleProbe(tb)
    sampler = ReadySampler(tb)
    await tb.start()
    profile, host, edge_of = await replay_engine(tb, 6105, probe)
    tb.sink.set_pause_generator(toggling(6105))
    replay = Replay(tb, sampler, host, edge_of, open_buckets(range(GROUPS + 1)))
    before = await read_counters(tb, OUTCOME_COUNTERS)

    seq = 0x6B00
    offers = 0
    for groups in GROUP_ORDERS:
        tb.send(group_datagram(tb, profile, seq, groups))
        seq += len(groups)
        await tb.drain(100)
        offers += await replay.drained(f"groups {groups[0]}, {groups[1]} and on")

    counts = replay.unit.counts
    delta = counter_delta(before, await read_counters(tb, OUTCOME_COUNTERS))
    check_delta(tb, "tready toggling", delta, {16: counts[16], 17: 0, 18: 0, 19: 0, 20: 0,
                                               21: counts[21], 22: 0})
    if not counts[21]:
        tb.board.error("setup: no offer found the output busy")
    measure(tb, "retime_groups_tready_toggling", offers=offers, triggers=delta[16],
            output_busy=delta[21])
    await tb.finish()


def token_count(group):
    """Buckets of 0, 1 and 2 tokens in turn, with group 63 at one token so
    that it differs from both its neighbours 62 and 0."""
    return 1 if group == GROUPS - 1 else group % 3


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_one_token_next_to_none(dut):
    """Every group filled to 0, 1 or 2 tokens with no refill, then one
    message per group and round while its group has tokens left, plus one
    more. Each message triggers exactly when its group still holds a token,
    so a group select that reads a neighbour's bucket changes the outcome."""
    tb = Testbench(dut, seed=6102, strict=False, watchdog=WATCHDOG)
    await tb.start()
    profile = await group_engine(tb, 6102)
    await fill_buckets(tb, {group: token_count(group) for group in range(GROUPS)})
    before = await read_counters(tb, OUTCOME_COUNTERS)

    # one message per group and round, rounds drained apart
    expected = {}
    seq = 0x6200
    for round_index in range(3):
        groups = [group for group in [GROUPS - 1] + list(range(GROUPS - 1))
                  if token_count(group) >= round_index]
        first = len(tb.board.order)
        tb.send(group_datagram(tb, profile, seq, groups))
        seq += len(groups)
        await tb.drain(100)
        for message in tb.board.order[first:]:
            expected[message.key] = round_index < token_count(message.group)

    wrong = [f"seq {tb.board.messages[key].seq:#x} group {tb.board.messages[key].group}: "
             f"{'trigger' if key in tb.board.triggers else 'none'}, expected "
             f"{'trigger' if wanted else 'none'}"
             for key, wanted in expected.items() if (key in tb.board.triggers) != wanted]
    for line in wrong[:8]:
        tb.board.error(line)
    delta = counter_delta(before, await read_counters(tb, OUTCOME_COUNTERS))
    tokens = sum(token_count(group) for group in range(GROUPS))
    check_delta(tb, "tokens", delta, {16: tokens, 17: 0, 18: 0, 19: GROUPS, 20: 0, 21: 0, 22: 0})
    measure(tb, "retime_one_token_next_to_none", messages=len(expected), triggers=delta[16],
            no_group_token=delta[19], wrong=len(wrong))
    await tb.finish()


REG_SET_GROUP = 37
REG_SET_TOKENS = 6
REG_SET_MESSAGES = 12
# Triggers seen, then cycles waited before the doorbell, and the new sigma of
# each round. Triggers leave about four cycles apart, so the delays move the
# effect cycle across every phase between two handshakes.
REG_SET_ROUNDS = [(seen, delay, (1, 8, 2, 3)[(seen + delay) % 4])
                  for seen in (1, 2, 3) for delay in range(4)]


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_reg_set_between_triggers(dut):
    """Rounds of twelve buys back to back on a group holding six tokens with
    no refill. A staged reg_set is rung after the first few triggers, so its
    effect cycle falls between two of them or on one. Handshakes up to the effect cycle
    draw on the old bucket, and from then on exactly min(sigma, tokens left)
    triggers leave, so raising sigma adds no token and lowering it keeps
    no more than sigma."""
    tb = Testbench(dut, seed=6103, strict=False, watchdog=WATCHDOG)
    await tb.start()
    profile = await group_engine(tb, 6103)
    before = await read_counters(tb, OUTCOME_COUNTERS)

    rows = []
    seq = 0x6300
    for seen, delay, sigma in REG_SET_ROUNDS:
        await fill_buckets(tb, {REG_SET_GROUP: REG_SET_TOKENS})
        tag = tb.next_tag()
        if tb.model.reg_set(REG_SET_GROUP, sigma, 0, 1) != p.OFG_ST_OK:
            tb.board.error(f"setup: model refuses sigma {sigma}")
        await stage(tb, reg_set(tag, REG_SET_GROUP, sigma, 0, 1))
        start = tb.cycle
        tb.send(group_datagram(tb, profile, seq, [REG_SET_GROUP] * REG_SET_MESSAGES))
        seq += REG_SET_MESSAGES
        await tb.wait_until(lambda: len(group_triggers(tb, REG_SET_GROUP, start)) >= seen, 4000,
                            f"{seen} triggers")

        # the reg_set takes effect two cycles after its doorbell's bvalid rises
        await ClockCycles(dut.clk, delay)
        await ring(tb)
        effect = tb.bvalid_rise + 2
        await tb.drain(100)
        status = await tb.wait_status(tag)
        if status.code != p.OFG_ST_OK:
            tb.board.error(f"reg_set tag {tag}: code {status.code:#04x}")

        cycles = group_triggers(tb, REG_SET_GROUP, start)
        ahead = sum(1 for cycle in cycles if cycle <= effect)
        wanted = min(sigma, REG_SET_TOKENS - ahead)
        nearest = min((cycle - effect for cycle in cycles), key=abs, default=None)
        rows.append((sigma, ahead, len(cycles) - ahead, nearest))
        if len(cycles) - ahead != wanted:
            tb.board.error(f"sigma {sigma} from cycle {effect}: handshakes {cycles}, "
                           f"{len(cycles) - ahead} after it, expected {wanted}")

    delta = counter_delta(before, await read_counters(tb, OUTCOME_COUNTERS))
    triggers = sum(ahead + after for _sigma, ahead, after, _nearest in rows)
    check_delta(tb, "reg_set rounds", delta, {16: triggers, 17: 0, 18: 0,
                                              19: len(rows) * REG_SET_MESSAGES - triggers,
                                              20: 0, 21: 0, 22: 0})
    measure(tb, "retime_reg_set_between_triggers",
            rounds=" ".join(f"{sigma}:{ahead}+{after}@{nearest}"
                            for sigma, ahead, after, nearest in rows))
    await tb.finish()


GROUP_A = 20
GROUP_B = 41
RATE_SETTINGS = {GLOBAL: (4, 1, 6), GROUP_A: (3, 1, 8), GROUP_B: (2, 1, 16)}
RATE_DATAGRAMS = 6
RATE_FILL = 200
RATE_PER_DATAGRAM = 24


def bucket_outcomes(sigmas, messages):
    """Counter steps and the messages that trigger, for isolated buys in
    message order on buckets filled to sigma with no refill."""
    buckets = {index: TokenBucket(sigma, 0, 1) for index, sigma in sigmas.items()}
    for index, sigma in sigmas.items():
        buckets[index].tokens = sigma
    counts = {16: 0, 19: 0, 20: 0}
    triggered = set()
    for message in messages:
        if buckets[message.group].tokens == 0:
            counts[19] += 1
        elif buckets[GLOBAL].tokens == 0:
            counts[20] += 1
        else:
            buckets[message.group].take()
            buckets[GLOBAL].take()
            counts[16] += 1
            triggered.add(message.key)
    return counts, triggered


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_global_meets_group(dut):
    """The global bucket runs dry while one group still holds tokens, with
    m_axis_tready toggling. Isolated buys follow the buckets exactly. In a
    burst the group rates add up to more than the global rate, so both
    reasons refuse offers, and the triggers follow the trigger unit model
    cycle by cycle and keep every window bound."""
    tb = Testbench(dut, seed=6104, strict=False, watchdog=WATCHDOG)
    probe = CycleProbe(tb)
    sampler = ReadySampler(tb)
    await tb.start()
    profile, host, edge_of = await replay_engine(tb, 6104, probe)
    tb.sink.set_pause_generator(toggling(6104))

    # isolated buys, group reason ahead of global
    sigmas = {GLOBAL: 5, GROUP_A: 3, GROUP_B: 4}
    await fill_buckets(tb, sigmas)
    before = await read_counters(tb, OUTCOME_COUNTERS)
    first = len(tb.board.order)
    seq = 0x6400
    order = [GROUP_A, GROUP_B] * 4
    for group in order:
        tb.send(group_datagram(tb, profile, seq, [group]))
        seq += 1
        await tb.traffic_idle(80)
    await tb.drain(200)
    expected, triggered = bucket_outcomes(sigmas, tb.board.order[first:])
    expected.update({17: 0, 18: 0, 21: 0, 22: 0})
    delta = counter_delta(before, await read_counters(tb, OUTCOME_COUNTERS))
    check_delta(tb, "isolated buys", delta, expected)
    for message in tb.board.order[first:]:
        if (message.key in tb.board.triggers) != (message.key in triggered):
            tb.board.error(f"isolated buy seq {message.seq:#x} group {message.group}: trigger "
                           f"{message.key in tb.board.triggers}, expected "
                           f"{message.key in triggered}")

    # bursts from full buckets, group rates above the global rate
    effect = 0
    for index, (sigma, num, den) in RATE_SETTINGS.items():
        tag, effect = await reg_set_edge(tb, index, sigma, num, den)
        status = await tb.wait_status(tag)
        if status.code != p.OFG_ST_OK:
            tb.board.error(f"reg_set tag {tag}: code {status.code:#04x}")
    await ClockCycles(dut.clk, RATE_FILL)
    buckets = {}
    for index, (sigma, num, den) in RATE_SETTINGS.items():
        buckets[index] = TokenBucket(sigma, num, den)
        buckets[index].tokens = sigma
    before = await read_counters(tb, OUTCOME_COUNTERS)
    replay = Replay(tb, sampler, host, edge_of, buckets)
    offers = 0
    for _ in range(RATE_DATAGRAMS):
        groups = [GROUP_A, GROUP_B] * (RATE_PER_DATAGRAM // 2)
        tb.send(group_datagram(tb, profile, seq, groups, length=12))
        seq += len(groups)
        await tb.drain(100)
        offers += await replay.drained(f"burst at seq {seq - len(groups):#x}")
    delta = counter_delta(before, await read_counters(tb, OUTCOME_COUNTERS))
    counts = replay.unit.counts
    check_delta(tb, "burst", delta, {index: counts[index] for index in (16, 19, 20, 21, 22)})
    if not (delta[19] and delta[20]) or delta[17] or delta[18]:
        tb.board.error(f"setup: burst counters {describe(delta)}")
    for index, (sigma, num, den) in RATE_SETTINGS.items():
        if index == GLOBAL:
            cycles = sorted(entry.trigger.ready_cycle for entry in tb.board.triggers.values()
                            if entry.trigger.ready_cycle > effect)
        else:
            cycles = group_triggers(tb, index, effect)
        for low, high in window_violations(cycles, sigma, num, den)[:1]:
            tb.board.error(f"regulator {index} passed {high - low + 1} triggers in "
                           f"{cycles[high] - cycles[low] + 1} cycles (sigma {sigma} rho "
                           f"{num}/{den})")
    measure(tb, "retime_global_meets_group", isolated=len(order), burst=offers,
            triggers=delta[16], no_group_token=delta[19], no_global_token=delta[20],
            output_busy=delta[21])
    await tb.finish()


# ============================================================================
# Receive admission at the payload FIFO bypass (Interface Specification, section 4.5)
# ============================================================================
BYPASS_KEYS = [0x00E7_0000 + index for index in range(8)]
STALL_KEYS = [0x00E8_0000 + index for index in range(8)]
STALL_MESSAGES = 16
STALL_MARKED = (0, 8, 15)
RIDER_KEYS = STALL_KEYS[:3]
RIDER_BODY = 30
RIDER_COPIES = 24
MINIMUM_FRAMES = 48
UNPADDED_BODY = 12
START_LANES = (0, 4)


async def logged_engine(tb, profile, keys):
    await engine_light(tb, profile, keys)
    await first_switch(tb, profile, keys)
    host = LogHost(tb, LOG_BASE, LOG_SLOTS)
    await host.start()
    return host


async def check_log(tb, host):
    await host.collect()
    check_records(tb, host, tb.board.order[host.first:])


def latencies_by_frame(tb, start=0):
    """{frame: (start lane, {message index: trigger latency})}"""
    table = {}
    for latency, message in tb.board.latencies[start:]:
        _result, timing = tb.board.frames[message.stamp & STAMP_MASK]
        table.setdefault(message.frame, (timing.lane, {}))[1][message.index] = latency
    return table


async def references(tb, make_frame):
    """Trigger latencies of one frame sent alone from each start lane."""
    table = {}
    for lane in START_LANES:
        start = len(tb.board.latencies)
        await send_alone(tb, make_frame(), lane == 4)
        await tb.drain(100)
        frames = latencies_by_frame(tb, start)
        if len(frames) != 1:
            tb.board.error(f"setup: reference from lane {lane} gave {len(frames)} frames")
            continue
        seen_lane, latencies = next(iter(frames.values()))
        if seen_lane != lane:
            tb.board.error(f"setup: reference frame started in lane {seen_lane}, not {lane}")
        table[lane] = latencies
    return table


def compare_latencies(tb, what, frames, reference):
    """Frames whose items must all be presented in their unstalled cycles
    against the same frame sent alone."""
    wrong = []
    for frame, (lane, latencies) in sorted(frames.items()):
        if latencies != reference.get(lane):
            wrong.append(f"frame {frame} from lane {lane}: latencies {latencies}, alone "
                         f"{reference.get(lane)}")
    for line in wrong[:4]:
        tb.board.error(f"{what}: {line}")
    return len(wrong)


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_bypass_idle_every_end_lane(dut):
    """Frames sent alone, so each finds the payload FIFO empty and the framer
    ready, from both start lanes and with /T/ in every lane."""
    tb = Testbench(dut, seed=6201, strict=True, watchdog=WATCHDOG)
    profile = standard_profile(2, 6201)
    await tb.start()
    host = await logged_engine(tb, profile, BYPASS_KEYS)
    before = await read_counters(tb, RECEIVE_COUNTERS)

    ends = set()
    seq = 0x6500
    for lane in START_LANES:
        for extra in range(8):
            keys = [tb.rng.choice(BYPASS_KEYS) for _ in range(3)]
            bodies = tb.bodies(profile, keys[:2]) + tb.bodies(profile, keys[2:], length=32 + extra)
            frame = tb.datagram(seq, bodies)
            seq += len(bodies)
            await send_alone(tb, frame, lane == 4)
            await tb.traffic_idle(60)

            # /T/ follows the eight bytes of /S/, preamble and SFD, and the frame
            timing = tb.frame_results[-1].timing
            ends.add((timing.lane, (timing.lane + len(frame)) % WORD_BYTES))
    await tb.drain(100)
    await check_log(tb, host)

    missing = sorted({(lane, end) for lane in START_LANES for end in range(8)} - ends)
    if missing:
        tb.board.error(f"setup: no frame from (start lane, /T/ lane) {missing}")
    delta = counter_delta(before, await read_counters(tb, RECEIVE_COUNTERS))
    if delta[15] or delta[6]:
        tb.board.error(f"idle FIFO: counters {describe(delta)}, expected no stall or drop")
    worst = max((latency for latency, _message in tb.board.latencies), default=None)
    measure(tb, "retime_bypass_idle", frames=len(START_LANES) * 8, stalled=delta[15],
            worst_latency=worst)
    await tb.finish()


def stall_datagram(tb, profile, seq):
    """Seven-byte messages, which the framer takes slower than they arrive,
    unmapped but for a few."""
    bodies = [tiny(tb, profile, STALL_KEYS[index % len(STALL_KEYS)]
                   if index in STALL_MARKED else UNMAPPED_KEY) for index in range(STALL_MESSAGES)]
    return tb.datagram(seq, bodies)


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_framer_stalled_from_empty(dut):
    """A datagram of seven-byte messages holds the framer back from an empty
    FIFO, and short datagrams follow back to back, the first ones with items
    still held. From datagram ceil(N / 5) behind the stall of N cycles
    (counter 15) every trigger keeps the latency of its datagram sent alone."""
    tb = Testbench(dut, seed=6202, strict=True, watchdog=WATCHDOG)
    tb.model.feed = SHORT_FEED
    profile = key_profile(6202)
    await tb.start()
    host = await logged_engine(tb, profile, STALL_KEYS)
    seq = [0x6600]

    def rider():
        bodies = [tiny(tb, profile, key, RIDER_BODY) for key in RIDER_KEYS]
        seq[0] += len(bodies)
        return tb.datagram(seq[0], bodies)

    reference = await references(tb, rider)
    before = await read_counters(tb, RECEIVE_COUNTERS)
    start = len(tb.board.latencies)
    stall_frame = len(tb.frame_results)
    await send_alone(tb, stall_datagram(tb, profile, 0x6700), False)
    for _ in range(RIDER_COPIES):
        tb.send(rider())
    await tb.drain(100)
    await check_log(tb, host)

    # Counter 15 bounds the items held, and every frame boundary drains at
    # least five of them, so rider j is clear once 1 + j reaches ceil(N / 5).
    delta = counter_delta(before, await read_counters(tb, RECEIVE_COUNTERS))
    stall = delta[15]
    first_clear = max(math.ceil(stall / 5) - 1, 0)
    riders = {frame: entry for frame, entry in latencies_by_frame(tb, start).items()
              if frame > stall_frame}
    clear = {frame: entry for frame, entry in riders.items()
             if frame - stall_frame - 1 >= first_clear}
    if not stall or delta[6] or len(riders) != RIDER_COPIES:
        tb.board.error(f"setup: {len(riders)} riders, counters {describe(delta)}")
    if len(clear) < RIDER_COPIES // 2:
        tb.board.error(f"setup: stall of {stall} cycles leaves {len(clear)} riders to check")
    late = compare_latencies(tb, "behind the stall", clear, reference)
    early = [frame for frame, (lane, latencies) in riders.items()
             if any(latency < reference[lane][index] for index, latency in latencies.items())]
    if early:
        tb.board.error(f"riders {early} ahead of the latency of their frame sent alone")
    measure(tb, "retime_framer_stalled", stalled=stall, first_clear=first_clear,
            checked=len(clear), wrong=late,
            first_latencies=[riders[frame][1][0] for frame in sorted(riders)][:first_clear + 1])
    await tb.finish()


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_back_to_back_minimum_frames(dut):
    """64-byte frames back to back at the shortest gap the source makes, each
    with one seven-byte message on a key of its own, then frames of 64 to 71
    bytes, so /T/ takes every lane. No item of them is ever held, so every
    trigger keeps the latency of the 64-byte frame sent alone."""
    tb = Testbench(dut, seed=6203, strict=True, watchdog=WATCHDOG)
    tb.model.feed = SHORT_FEED
    profile = key_profile(6203)
    await tb.start()
    host = await logged_engine(tb, profile, STALL_KEYS)
    seq = [0x6800]

    def minimum(key=STALL_KEYS[0], extra=0):
        seq[0] += 1
        length = UNPADDED_BODY + extra if extra else TINY_BODY
        frame = tb.datagram(seq[0], [tiny(tb, profile, key, length)])
        if len(frame) != 64 + extra:
            raise AssertionError(f"setup: frame of {len(frame)} bytes")
        return frame

    reference = await references(tb, minimum)
    before = await read_counters(tb, RECEIVE_COUNTERS)
    start = len(tb.board.latencies)
    await send_alone(tb, minimum(), False)
    for index in range(1, 2 * MINIMUM_FRAMES):
        extra = index % WORD_BYTES if index >= MINIMUM_FRAMES else 0
        tb.send(minimum(STALL_KEYS[index % len(STALL_KEYS)], extra))
    await tb.drain(100)
    await check_log(tb, host)

    delta = counter_delta(before, await read_counters(tb, RECEIVE_COUNTERS))
    sent = 2 * MINIMUM_FRAMES
    if (delta[0], delta[7], delta[13]) != (sent,) * 3 or delta[6] or delta[15]:
        tb.board.error(f"{sent} short frames: counters {describe(delta)}")
    frames = latencies_by_frame(tb, start)
    lanes = sorted({lane for lane, _latencies in frames.values()})
    if len(frames) != sent or lanes != list(START_LANES):
        tb.board.error(f"setup: {len(frames)} frames with triggers, start lanes {lanes}")
    wrong = compare_latencies(tb, "minimum frames", frames, reference)
    starts = [result.timing.start_cycle for result in tb.frame_results[-sent:]]
    measure(tb, "retime_minimum_frames", frames=len(frames), wrong=wrong,
            shortest_period=min(later - earlier for earlier, later in zip(starts, starts[1:])))
    await tb.finish()


# ============================================================================
# Framing walks (Interface Specification, sections 4.2 and 4.3)
# ============================================================================
WALK_KEYS = [0x00E9_0000 + index for index in range(8)]
WALK_LONGEST = 40
WALK_PAYLOAD = 1400
FILLER_SHORTEST = 16
BOUNDARY_HEADERS = range(8, 16)
TAILS = ("complete", "lone prefix byte", "overrun", "zero prefix")


def short_profile(seed):
    """Templates of 14 bytes: key, three fields, two derived features and a
    constant, with thresholds that split buy, sell and none."""
    return standard_profile(2, seed, fields=3, derived_count=2, constants=1, length=14)


def template_extent(profile):
    return max(entry.arg + entry.width for message_type in profile.types if message_type
               for entry in message_type.entries if entry.kind == KIND_FIELD)


def walk_body(tb, profile, length, key):
    """A body of this length, cut from a full one when shorter than the template."""
    types = [index for index, entry in enumerate(profile.types) if entry]
    full = max(length, template_extent(profile))
    body = build_body(tb.rng, profile, tb.rng.choice(types), full, random_quote(tb.rng, key),
                      tb.model.feed)
    return body[:length]


def walk_key(tb):
    return tb.rng.choice(WALK_KEYS + [UNMAPPED_KEY])


def filler_length(position, start):
    """Length of a filler message at payload byte position that puts the next
    prefix at byte start of a data item, or 0 when it is there already."""
    if position % WORD_BYTES == start:
        return 0
    return FILLER_SHORTEST + (start - position - 2) % WORD_BYTES


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_lengths_at_every_start_byte(dut):
    """Messages of every length from 1 to 40 bytes with their length prefix at
    every byte of a data item, so the prefix and the type byte take every byte
    lane and the prefix is split across items. Fillers of 16 to 23 bytes set
    the start of the next message. Lengths below the template are refused.
    The datagrams start in lanes 0 and 4 in turn."""
    tb = Testbench(dut, seed=6301, strict=True, watchdog=WATCHDOG)
    profile = short_profile(6301)
    await tb.start()
    host = await logged_engine(tb, profile, WALK_KEYS)

    datagrams = []
    bodies = []
    position = tb.model.feed.header_length
    placed = set()
    for length in range(1, WALK_LONGEST + 1):
        for start in range(WORD_BYTES):
            filler = filler_length(position, start)
            if position + 2 + filler + 2 + length > WALK_PAYLOAD:
                datagrams.append(bodies)
                bodies = []
                position = tb.model.feed.header_length
                filler = filler_length(position, start)
            if filler:
                bodies.append(walk_body(tb, profile, filler, walk_key(tb)))
                position += 2 + filler
            placed.add((length, position % WORD_BYTES))
            bodies.append(walk_body(tb, profile, length, walk_key(tb)))
            position += 2 + length
    datagrams.append(bodies)
    if len(placed) != WALK_LONGEST * WORD_BYTES:
        tb.board.error(f"setup: {len(placed)} of {WALK_LONGEST * WORD_BYTES} placements")

    before = await read_counters(tb, RECEIVE_COUNTERS)
    seq = 0x6900
    for index, bodies in enumerate(datagrams):
        await send_alone(tb, tb.datagram(seq, bodies), index % 2 == 1)
        seq += len(bodies)
        await tb.traffic_idle(100)
    await tb.drain(100)
    await check_log(tb, host)

    delta = counter_delta(before, await read_counters(tb, RECEIVE_COUNTERS))
    if delta[6] or delta[7] != len(datagrams):
        tb.board.error(f"walk: {len(datagrams)} datagrams, counters {describe(delta)}")
    messages = tb.board.order[-sum(len(bodies) for bodies in datagrams):]
    measure(tb, "retime_length_walk", datagrams=len(datagrams), messages=len(messages),
            refused=sum(message.refused or message.aborted for message in messages),
            extent=template_extent(profile), triggers=len(tb.board.triggers))
    await tb.finish()


def boundary_datagram(tb, profile, seq, end, tail, first_key, last_key):
    """Two 20-byte messages and a last one of 14 to 21 bytes that ends the
    messages at payload length end modulo 8, then the tail."""
    header = tb.model.feed.header_length
    used = header + 2 * 22 + 2
    last = 14 + (end - used - 14) % WORD_BYTES
    bodies = [walk_body(tb, profile, 20, first_key), walk_body(tb, profile, 20, walk_key(tb)),
              walk_body(tb, profile, last, last_key)]
    lengths = None
    extra = b""
    if tail == "lone prefix byte":
        extra = bytes([0x01])
    elif tail == "overrun":
        lengths = [None, None, last + 9]
    elif tail == "zero prefix":
        extra = bytes(2) + bytes(tb.rng.getrandbits(8) for _ in range(5))
    payload = build_payload(seq, bodies, tb.model.feed, tail=extra, lengths=lengths)
    return with_fcs(udp_frame(payload, tb.model.rx))


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_datagram_boundaries(dut):
    """Datagrams back to back with every feed header length from 8 to 15, so
    the first length prefix takes every byte of a data item, and the last
    message ending at every byte of a data item. The payload then ends there,
    or with one byte of a prefix, a prefix whose body runs past it, or a zero
    prefix and padding. The last message of each datagram and the first of
    the next are on one key."""
    tb = Testbench(dut, seed=6302, strict=True, watchdog=WATCHDOG)
    profile = short_profile(6302)
    await tb.start()
    host = await logged_engine(tb, profile, WALK_KEYS)
    before = await read_counters(tb, RECEIVE_COUNTERS)

    seq = 0x6A00
    sent = 0
    for header in BOUNDARY_HEADERS:
        await tb.traffic_idle(50)
        tb.model.feed = FeedConfig(header_length=header, seq_offset=header - 4, seq_width=4,
                                   type_offset=0)
        await tb.write(p.OFG_REG_FEED, feed_register(tb.model.feed))
        key = tb.rng.choice(WALK_KEYS)
        for end in range(WORD_BYTES):
            tail = TAILS[(end + header) % len(TAILS)]
            following = tb.rng.choice(WALK_KEYS)
            frame = boundary_datagram(tb, profile, seq, end, tail, key, following)
            key = following
            tb.send(frame)
            seq += 3
            sent += 1
    await tb.drain(100)
    await check_log(tb, host)

    delta = counter_delta(before, await read_counters(tb, RECEIVE_COUNTERS))
    if delta[6] or delta[7] != sent:
        tb.board.error(f"boundaries: {sent} datagrams, counters {describe(delta)}")
    measure(tb, "retime_datagram_boundaries", datagrams=sent,
            messages=len(tb.board.order) - host.first, triggers=len(tb.board.triggers))
    await tb.finish()
