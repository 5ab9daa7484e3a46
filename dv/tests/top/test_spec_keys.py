# ============================================================================
# test_spec_keys.py
# Key map, derived features and canary limits
# ============================================================================

import copy
import logging

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from ofgmodel import params as p
from ofgmodel.canary import VECTOR_BYTES, spoil
from ofgmodel.feed import FeedConfig, Quote, build_body, build_payload
from ofgmodel.frames import udp_frame, with_fcs
from ofgmodel.image import build_image, image_crc
from ofgmodel.instruments import MAP_ENTRIES, UNMAP, Crowding, same_buckets
from ofgmodel.profile import (ROLE_PRICE, ROLE_SIZE, MessageType, constant_entry,
                              derived_entry, field_entry)
from ofgmodel.profiles import all_buy_profile
from ofgtb import Testbench
from tbx_host import (Ports, SlowReads, canary_command, check_accounting,
                      check_canary_registers, commit_command, expect_written, first_switch,
                      load_command, measure, open_groups, post, rollback_command, stage)
from tbx_profiles import key_entry, make_profile, probe_ensemble
from tbx_replay import FrameLog
from test_canary_stop import Feed, datagram, serve, vectors_for, wait_running
from test_ist_move import MAP, MapCommand, run_edits
from test_log import LogHost
from test_spec_state import planned_values, ring_timed, shell_profile, status_latency, until_cycle

STAMP_MASK = (1 << 39) - 1
IRQ_STATUS_WORD = 1
OPEN_GROUP = 1
CLOSED_GROUP = 45


# ----------------------------------------------------------------------------
# Shared helpers
# ----------------------------------------------------------------------------
def crowd_edits(crowding, group=OPEN_GROUP):
    return [MapCommand(op, key, slot, group, reset_state=True)
            for op, key, slot in crowding.edits]


async def engine_on(tb, profile, keys, groups=(OPEN_GROUP,)):
    """Profile on bank 0, its switch taken by a first datagram of keys."""
    await tb.load(0, profile)
    await open_groups(tb, list(groups))
    await tb.commit(0)
    await first_switch(tb, profile, keys)


def muted(tb):
    """Board errors and log muted while a replay judges a window."""
    state = (len(tb.board.errors), tb.board.log)
    tb.board.log = logging.getLogger("cocotb.tb.keys")
    tb.board.log.setLevel(logging.CRITICAL)
    return state


def unmuted(tb, state):
    errors_before, board_log = state
    del tb.board.errors[errors_before:]
    tb.board.log = board_log


class LineFeed(Feed):
    """Back-to-back datagrams of 32-byte messages on the given keys, stopped
    without waiting for the messages to retire."""

    def __init__(self, tb, profile, seq, keys, messages=40):
        super().__init__(tb, profile, seq, messages, keys)

    async def stop(self):
        self.running = False
        await self.task
        await self.tb.traffic_idle(200)


# ============================================================================
# Map edits and a message on the same key, swept over the key's lookup
# ============================================================================
SWEEP_HEADER = 200
SWEEP_KEY = 0x00D1_0001
SWEEP_OTHER = 0x00D1_0002
SWEEP_SLOT = 33
SWEEP_TARGET = 0x00D1_D2F4
SWEEP_POSITION = 1
COARSE_OFFSETS = range(8, 64, 8)


class Sweep:
    """Datagrams whose last message carries the edited key, each met by one
    timed map edit.

    The feed header is 200 bytes long, so the key arrives about 32 cycles
    after the start character and the doorbell can be placed on either side
    of its lookup. Replays of the model with the edit at every point of the
    datagram tell which order the block took.
    """

    def __init__(self, tb, ports, profile):
        self.tb = tb
        self.ports = ports
        self.profile = profile
        self.seq = 0x100
        self.latency = 3
        self.results = {}

    async def timed(self, name, command, offset, keys):
        """Returns True when the edit came ahead of the last message."""
        tb = self.tb
        tag = tb.next_tag()
        await stage(tb, command.words(tag))
        state = muted(tb)
        log = FrameLog(tb)
        frames = len(tb.frame_results)
        tb.send(tb.datagram(self.seq, tb.bodies(self.profile, keys)))
        self.seq += len(keys)
        await tb.wait_until(lambda: len(tb.frame_results) > frames, 3000, "sweep datagram")
        start = tb.timings[tb.frame_results[frames].stamp & STAMP_MASK].start_cycle
        while tb.cycle < start + offset - self.latency:
            await RisingEdge(tb.dut.clk)
        begin = tb.cycle
        rung = await ring_timed(tb, self.ports)
        self.latency = rung - begin
        status = await tb.wait_status(tag)
        await tb.traffic_idle(60)
        await ClockCycles(tb.dut.clk, 60)

        outcome = []

        def edit(engine):
            outcome.append(command.apply(engine.map))
        cuts, total, first_errors = log.consistent_cuts(edit)
        unmuted(tb, state)
        at = f"{command!r} at /S/ + {rung - start}"
        assert total == len(keys), f"setup: {total} messages in the sweep datagram"
        assert cuts, f"{at}: the records fit no point of the edit, first mismatch with the " \
                     f"edit ahead: {first_errors[:2]}"
        assert not (cuts[0] < total and total in cuts), \
            f"setup: {at}: the edit does not change what the last message sees"
        log.adopt(cuts[0], edit)
        seen = (status.op, status.code, status.detail)
        wanted = (command.opcode, outcome[-1].code, outcome[-1].detail)
        if seen != wanted:
            tb.board.error(f"{at}: status {seen}, expected {wanted}")
        edit_first = cuts[0] < total
        self.results.setdefault(name, []).append((rung - start, edit_first))
        return edit_first

    async def boundary(self, name, command, keys, restore):
        """Coarse offsets, then halving to the last offset at which the edit
        still comes first; restore undoes the edit after every datagram."""
        outcomes = []
        for offset in COARSE_OFFSETS:
            outcomes.append((offset, await self.timed(name, command, offset, keys)))
            await restore()
        early = [offset for offset, edit_first in outcomes if edit_first]
        late = [offset for offset, edit_first in outcomes if not edit_first]
        assert early and late, f"setup: {name} saw one order only: {outcomes}"
        low, high = max(early), min(late)
        while high - low > 1:
            middle = (low + high) // 2
            if await self.timed(name, command, middle, keys):
                low = middle
            else:
                high = middle
            await restore()
        return low

    def check(self):
        for name, results in self.results.items():
            ordered = sorted(results)
            flags = [edit_first for _offset, edit_first in ordered]
            flips = sum(1 for index in range(1, len(flags)) if flags[index] != flags[index - 1])
            self.tb.log.info("%s at /S/ + offset, edit first: %s", name, ordered)
            if flips != 1 or not flags[0]:
                self.tb.board.error(f"{name}: the order of edit and message does not change "
                                    f"exactly once as the doorbell moves later: {ordered}")


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_edit_meets_message_key(dut):
    """An insert with reset_state, an unmap, a disable with reset_state and
    an insert that moves a resident are rung at offsets that put them before,
    on and after the lookup of a message of the edited key. Every message must
    see the map wholly before or wholly after the edit (an insert with its
    cleared state, group and enable, a moved resident always found), and the
    order may change only once as the doorbell moves later."""
    tb = Testbench(dut, seed=6101, watchdog=400_000)
    tb.model.feed = FeedConfig(header_length=SWEEP_HEADER)
    await tb.start()
    profile = all_buy_profile(3, seed=6101)
    crowding = Crowding(SWEEP_TARGET, {SWEEP_POSITION: (2,)}, seed=6101)
    await run_edits(tb, crowd_edits(crowding))
    await tb.inst_map(SWEEP_OTHER, 2, OPEN_GROUP)
    await engine_on(tb, profile, [SWEEP_OTHER])
    sweep = Sweep(tb, Ports(tb), profile)

    # insert, then unmap around the insert's boundary
    insert = MapCommand(MAP, SWEEP_KEY, SWEEP_SLOT, OPEN_GROUP, reset_state=True)
    unmap = MapCommand(UNMAP, SWEEP_KEY)

    async def unmapped():
        await tb.inst_unmap(SWEEP_KEY)

    async def mapped():
        await tb.inst_map(SWEEP_KEY, SWEEP_SLOT, OPEN_GROUP, True, False)
    last = await sweep.boundary("inst_map", insert, [SWEEP_KEY], unmapped)
    around = [COARSE_OFFSETS[0], last, last + 1, COARSE_OFFSETS[-1]]
    for offset in around:
        await mapped()
        await sweep.timed("inst_unmap", unmap, offset, [SWEEP_KEY])

    # disable with reset_state on the slot the message finds
    disable = MapCommand(MAP, SWEEP_KEY, SWEEP_SLOT, OPEN_GROUP, enable=False, reset_state=True)
    for offset in around:
        await mapped()
        await sweep.timed("disable", disable, offset, [SWEEP_KEY])
    await unmapped()

    # a move onto the slot the key left, the moving resident ahead of the new key
    resident, slot, _other = crowding.residents[SWEEP_POSITION]
    move = MapCommand(MAP, SWEEP_TARGET, SWEEP_SLOT, OPEN_GROUP, reset_state=True)
    plan = copy.deepcopy(tb.model.map).edit_map(SWEEP_TARGET, SWEEP_SLOT, OPEN_GROUP,
                                                True, True)
    assert plan.move is not None and plan.move.resident == resident, "setup: no move planned"

    placement = tb.model.map.placement(resident)
    assert placement[0] == 0, "setup: the moving resident is not in way 0"

    async def unmoved():
        await restore_move(tb, SWEEP_TARGET, resident, slot, placement)
    await sweep.boundary("move", move, [resident, SWEEP_TARGET], unmoved)
    sweep.check()

    tb.send(tb.datagram(sweep.seq, tb.bodies(profile, [SWEEP_KEY, SWEEP_OTHER, resident])))
    await tb.drain(100)
    await tb.finish()


# ============================================================================
# Move under line-rate traffic, and edits queued right behind it
# ============================================================================
MOVE_TARGET = 0x00D2_D2F4
MOVE_PLAIN = 0x00D2_0001
MOVE_SLOT = 3000
MOVE_POSITION = 2
MOVE_PHASES = [0, 7, 19]

# A move ends within 40 cycles of its first read of the map at the line rate
# of 32-byte messages, and adds eight cycles to an idle edit. The port sees
# only the doorbell and the status, so the check allows the edit up to eight
# cycles (two message keys at line rate) to enter the map lookup, which gives
# 40 - 8 + 8 more than the idle move.
MOVE_BOUND = 40
MOVE_IDLE_SPAN = 8
ENTRY_WAIT = 8


async def restore_move(tb, target, resident, slot, placement):
    """Undo a move of a way-0 resident: the resident returns to its old entry."""
    await run_edits(tb, [MapCommand(UNMAP, target), MapCommand(UNMAP, resident),
                         MapCommand(MAP, resident, slot, OPEN_GROUP)])
    assert tb.model.map.placement(resident) == placement, "setup: resident not restored"


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_move_under_line_rate(dut):
    """A move rung at several phases of back-to-back 32-byte messages in
    full datagrams, the moving key among them, ends within the bound. Then
    the move is rung with an unmap of the moving key, a second unmap, an
    update of the new key and a new map of the moving key right behind it:
    each sees the map the edit ahead left."""
    tb = Testbench(dut, seed=6102, watchdog=500_000)
    await tb.start()
    profile = all_buy_profile(3, seed=6102)
    crowding = Crowding(MOVE_TARGET, {MOVE_POSITION: (1,)}, seed=6102)
    await run_edits(tb, crowd_edits(crowding))
    await engine_on(tb, profile, crowding.keys())
    resident, slot, _other = crowding.residents[MOVE_POSITION]
    placement = tb.model.map.placement(resident)
    assert placement[0] == 0, "setup: the moving resident is not in way 0"
    plan = copy.deepcopy(tb.model.map).edit_map(MOVE_TARGET, MOVE_SLOT, OPEN_GROUP, True, True)
    assert plan.move is not None and plan.move.resident == resident, "setup: no move planned"

    ports = Ports(tb)
    await tb.write(p.OFG_REG_IRQ_MASK, IRQ_STATUS_WORD)
    move = MapCommand(MAP, MOVE_TARGET, MOVE_SLOT, OPEN_GROUP, reset_state=True)
    plain = await status_latency(tb, ports, MapCommand(MAP, MOVE_PLAIN, MOVE_SLOT + 1, OPEN_GROUP))
    idle = await status_latency(tb, ports, move)
    await restore_move(tb, MOVE_TARGET, resident, slot, placement)

    # moves at several phases of the traffic
    seq = 0x1000
    latencies = []
    for phase in MOVE_PHASES:
        feed = LineFeed(tb, profile, seq, crowding.keys())
        await ClockCycles(dut.clk, 300 + phase)
        latencies.append(await status_latency(tb, ports, move))
        await feed.stop()
        seq = feed.seq
        await restore_move(tb, MOVE_TARGET, resident, slot, placement)
    allowed = idle + MOVE_BOUND - MOVE_IDLE_SPAN + ENTRY_WAIT
    tb.log.info("doorbell to irq: plain insert %d, idle move %d, moves at line rate %s, "
                "allowed %d", plain, idle, latencies, allowed)
    measure(tb, "move_line_rate", idle=idle, worst=max(latencies), allowed=allowed)
    if max(latencies) > allowed:
        tb.board.error(f"move under line-rate traffic answered {max(latencies)} cycles after its "
                       f"doorbell, idle {idle}, bound {allowed}")

    # edits rung right behind the move, traffic on the keys they leave alone
    await tb.write(p.OFG_REG_IRQ_MASK, 0)
    steady = [key for key in crowding.keys() if key != resident]
    feed = LineFeed(tb, profile, seq, steady)
    await ClockCycles(dut.clk, 200)
    commands = [move,
                MapCommand(UNMAP, resident),
                MapCommand(UNMAP, resident),
                MapCommand(MAP, MOVE_TARGET, MOVE_SLOT, OPEN_GROUP, enable=True),
                MapCommand(MAP, resident, slot, OPEN_GROUP)]
    results = await run_edits(tb, commands)
    await feed.stop()
    tb.log.info("behind the move: %s", [(hex(want.code), want.detail) for want in results])
    assert results[0].move is not None and results[2].code == p.OFG_ST_NOT_MAPPED, \
        "setup: the model does not move, or finds the resident after its unmap"

    keys = crowding.keys() + [MOVE_TARGET, MOVE_PLAIN]
    tb.send(tb.datagram(feed.seq, tb.bodies(profile, keys)))
    await tb.drain(100)
    await tb.finish()


# ============================================================================
# Full buckets: refusals, updates and the two ends of the move order
# ============================================================================
FULL_TARGET = 0x00D3_D2F4
FULL_SHARED = 0x00D3_0001
FULL_SLOT = 2500
FIRST_POSITION = 0
LAST_POSITION = 7


async def free_entries(tb, crowding, position, entries):
    """Unmap the fillers in the given entries of a resident's other bucket."""
    way, bucket = crowding.residents[position][2]
    keys = [tb.model.map.ways[way][bucket][entry][0] for entry in entries]
    await run_edits(tb, [MapCommand(UNMAP, key) for key in keys])


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_full_buckets_and_move_order(dut):
    """Both buckets of the target full and every resident's other bucket full
    (eight different buckets): inst_map answers MAP_FULL and leaves the slot it
    names alone, inst_unmap answers NOT_MAPPED, and a key already present is
    updated in place. Room behind the last resident of the order moves it
    (detail 3), room behind the first moves it for a second key of the same
    pair (detail 2), and a third key of the pair is refused."""
    tb = Testbench(dut, seed=6103, watchdog=400_000)
    await tb.start()
    profile = all_buy_profile(2, seed=6103)
    crowding = Crowding(FULL_TARGET, {}, seed=6103)
    await run_edits(tb, crowd_edits(crowding))
    await tb.inst_map(FULL_SHARED, FULL_SLOT, OPEN_GROUP)
    await engine_on(tb, profile, crowding.keys())
    table = tb.model.map
    assert table.plan_move(FULL_TARGET) is None, "setup: a resident can move"
    others = {place for _key, _slot, place in crowding.residents}
    assert len(others) == 2 * MAP_ENTRIES, "setup: residents share other buckets"

    # state on the slot the refused map names
    seq = 0x100
    tb.send(tb.datagram(seq, tb.bodies(profile, [FULL_SHARED] * 3)))
    seq += 3
    await tb.drain(100)
    residents = crowding.residents
    results = await run_edits(tb, [
        MapCommand(MAP, FULL_TARGET, FULL_SLOT, CLOSED_GROUP, enable=False, reset_state=True),
        MapCommand(UNMAP, FULL_TARGET),
        MapCommand(MAP, residents[5][0], residents[5][1], OPEN_GROUP),
        MapCommand(MAP, residents[0][0], residents[0][1], OPEN_GROUP, reset_state=True),
    ])
    codes = [(want.code, want.detail) for want in results]
    assert codes == [(p.OFG_ST_MAP_FULL, 0), (p.OFG_ST_NOT_MAPPED, 0), (p.OFG_ST_OK, 1),
                     (p.OFG_ST_OK, 0)], f"setup: model gives {codes}"
    tb.send(tb.datagram(seq, tb.bodies(profile, [FULL_SHARED, FULL_TARGET] * 3
                                       + crowding.keys())))
    seq += 14
    await tb.drain(100)

    # the last resident of the order, with entries 1 and 3 of its other bucket free
    await free_entries(tb, crowding, LAST_POSITION, (3, 1))
    last = residents[LAST_POSITION][0]
    second, third = same_buckets(FULL_TARGET, 2)
    results = await run_edits(tb, [MapCommand(MAP, FULL_TARGET, FULL_SLOT + 1, OPEN_GROUP)])
    assert results[0].move.resident == last and results[0].detail == 3, "setup: last move"
    assert table.placement(last)[2] == 1, "setup: moved resident not in the lowest free entry"

    # the first resident, for a second key of the same pair
    await free_entries(tb, crowding, FIRST_POSITION, (0,))
    first = residents[FIRST_POSITION][0]
    results = await run_edits(tb, [MapCommand(MAP, second, FULL_SLOT + 2, OPEN_GROUP),
                                   MapCommand(MAP, third, FULL_SLOT + 3, OPEN_GROUP)])
    assert results[0].move.resident == first and results[0].detail == 2, "setup: first move"
    assert results[1].code == p.OFG_ST_MAP_FULL, "setup: third key of the pair"

    keys = crowding.keys() + [FULL_TARGET, second, third, FULL_SHARED]
    tb.send(tb.datagram(seq, tb.bodies(profile, keys)))
    await tb.drain(100)
    slots = {entry.trigger.slot for entry in tb.board.triggers.values()}
    assert {FULL_SLOT + 1, FULL_SLOT + 2} <= slots and FULL_SLOT + 3 not in slots, \
        f"triggers from slots {sorted(slots)}"
    await tb.finish()


# ============================================================================
# Derived features at the first update, at the update point and across wraps
# ============================================================================
DERIVED_KEYS = [0x00D4_0001, 0x00D4_0002]
DERIVED_UNMAPPED = 0x0BAD_D400
DERIVED_SLOTS = [40, 41]
DERIVED_EWMA_K = 1
FINE = list(range(6))
COARSE = [8 + select for select in range(6)]
AGE_FINE = 5
AGE_COARSE = 13
BODY = 32
KEY_LAST_AT = BODY - 4
TOD_WRAP_CYCLE = 15625
AFTER_WRAP = TOD_WRAP_CYCLE + 3000
W47 = 1 << 47


def derived_types():
    """Key last, so the derived beat and the update fall on one byte, and key
    first with a 64-bit size behind the price. Each type takes one set of six
    features from the slot state and lands the other set as constants."""
    key_last = [field_entry(1, 8, feature=20, land=False, role=ROLE_PRICE, signed=True),
                field_entry(9, 4, feature=21, land=False, role=ROLE_SIZE),
                key_entry(KEY_LAST_AT)]
    key_last += [derived_entry(select, feature) for select, feature in enumerate(FINE)]
    key_last += [constant_entry(200 + feature, feature) for feature in COARSE]
    key_first = [key_entry(1),
                 field_entry(8, 8, feature=20, land=False, role=ROLE_PRICE, signed=True),
                 field_entry(16, 8, feature=21, land=False, role=ROLE_SIZE)]
    key_first += [derived_entry(select, feature) for select, feature in enumerate(COARSE)]
    key_first += [constant_entry(100 + feature, feature) for feature in FINE]
    return [MessageType(0x6C, key_last), MessageType(0x6D, key_first)]


def derived_quantizers():
    """Exact small values on the first set, the top bits of wide ones on the second."""
    quantizers = [(0, 0)] * 64
    quantizers[AGE_FINE] = (0, 10)
    for feature, setting in zip(COARSE, [(0, 33), (1 << 31, 17), (0, 33), (0, 49), (0, 49),
                                         (1 << 31, 17)]):
        quantizers[feature] = setting
    return quantizers


def derived_frame(tb, shell, seq, quotes):
    """quotes: (type index, key, price, size) per message."""
    bodies = [build_body(tb.rng, shell, kind, BODY, Quote(key, price, size), tb.model.feed)
              for kind, key, price, size in quotes]
    return ("send", with_fcs(udp_frame(build_payload(seq, bodies, tb.model.feed), tb.model.rx)))


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_derived_first_and_wrap_updates(dut):
    """Every derived select through a probe ensemble that pins its value in
    the score. A slot cleared by reset_state gives the first-update values
    (p for selects 3 and 4, the time stamp itself for the age), before and
    after tod_ns[31:0] wraps. Back-to-back messages of the key-last type see
    the previous update and never their own, and prices across bit 47 and
    sizes above 32 bits wrap as the slot fields do."""
    tb = Testbench(dut, seed=6104, watchdog=500_000)
    await tb.start()
    first, second = DERIVED_KEYS
    types = derived_types()
    quantizers = derived_quantizers()
    shell = make_profile(None, types, quantizers, ewma_k=DERIVED_EWMA_K)
    seq = [0x200]

    def frame(quotes):
        step = derived_frame(tb, shell, seq[0], quotes)
        seq[0] += len(quotes)
        return step

    early = [
        ("map", first, DERIVED_SLOTS[0], OPEN_GROUP, True, True),
        ("map", second, DERIVED_SLOTS[1], OPEN_GROUP, True, True),
        frame([(0, first, 1000, 7), (0, first, 1500, 9), (0, first, -700, 3),
               (0, DERIVED_UNMAPPED, 900, 1), (0, second, -32000, 30000)]),
        frame([(0, first, -650, 4), (1, first, W47 - 1, (1 << 32) + 5),
               (1, first, W47, (1 << 64) - 1), (0, first, 12345, 1)]),
        frame([(1, second, -W47, 1 << 40), (1, second, -W47 - 1, 17), (0, second, 3, 3)]),
        ("map", first, DERIVED_SLOTS[0], OPEN_GROUP, True, True),
        frame([(0, first, -20000, 11), (0, first, -19990, 12)]),
    ]
    late_first = seq[0]
    late = [
        ("map", first, DERIVED_SLOTS[0], OPEN_GROUP, True, True),
        frame([(0, first, 100, 1), (0, first, 140, 2), (1, first, (1 << 48) + 5, 1 << 32)]),
        ("map", second, DERIVED_SLOTS[1], OPEN_GROUP, True, False),
        frame([(0, second, 4, 4), (1, second, -(1 << 48) - 7, 0), (0, second, 5, 5)]),
        ("map", second, DERIVED_SLOTS[1], OPEN_GROUP, True, True),
        frame([(1, second, (1 << 63) - 1, 1 << 63), (1, second, -(1 << 63), 9),
               (0, second, 6, 6)]),
    ]
    values = planned_values(tb, shell_profile(types, quantizers, FINE + COARSE,
                                              ewma_k=DERIVED_EWMA_K), early + late)

    # ages depend on the time stamps, so their likely values are pinned instead
    values[AGE_FINE] = set(range(0, 40)) | {32767}
    values[AGE_COARSE] = {-16384, -16383, 16382, 16383}
    profile = make_profile(probe_ensemble(0, 6104, values), types, quantizers,
                           ewma_k=DERIVED_EWMA_K)
    await tb.load(0, profile)
    await open_groups(tb, [OPEN_GROUP])
    await tb.commit(0)

    async def run(steps):
        for step in steps:
            if step[0] == "map":
                await tb.traffic_idle(60)
                await tb.inst_map(*step[1:])
            else:
                tb.send(step[1])
                await tb.traffic_idle(40)
        await tb.drain(100)

    await run(early)
    await tb.check_deferred()
    assert tb.cycle < TOD_WRAP_CYCLE, f"setup: first phase ran to cycle {tb.cycle}"
    await until_cycle(tb, AFTER_WRAP)
    await run(late)

    ages = {message.seq: message.values.get(AGE_FINE) for message in tb.board.order}
    firsts = (ages.get(0x200), ages.get(late_first))
    tb.log.info("age feature of the first update before and after the wrap: %s", firsts)
    assert firsts[0] == 32767 and 0 < firsts[1] < 40, \
        f"setup: first updates before and after the wrap give ages {firsts}"
    candidates = sum(message.candidate for message in tb.board.order)
    assert len(tb.board.triggers) == candidates, f"{len(tb.board.triggers)} of {candidates}"
    await tb.finish()


# ============================================================================
# Canary count limits and a stop after exactly 256 comparisons
# ============================================================================
LIMIT_COUNT = 0xFFFF
HELD_AT = 256
HELD_DELAY = 1200
LOG_RING = 0x7_4000_0000
LOG_SLOTS = 64
LOG_MESSAGES = 6


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_canary_count_limits(dut):
    """A canary of one vector, one whose count stops short of a spoiled
    vector in memory, one with two adjacent mismatches, and one of count
    65,535 whose vector 256 is held in host memory: a rollback then stops it
    with exactly 256 compared, so the detail byte is 0 and CANARY_CHECKED
    reads 256. A last canary passes while the host holds the decision log's
    write address, and adds no record."""
    tb = Testbench(dut, seed=6105, watchdog=500_000)
    await tb.start()
    ports = Ports(tb)
    first, second, _third = await serve(tb, 6105, shape=1)

    single = canary_command(tb, 1, vectors_for(tb, second, 1), slot=0)
    await post(tb, single, ports=ports)
    tb.model.canary_ends()
    await expect_written(tb)
    await check_canary_registers(tb, 1)

    short = canary_command(tb, 1, spoil(vectors_for(tb, second, 6), 5, 9), slot=1, count=5)
    await post(tb, short, ports=ports)
    tb.model.canary_ends()
    await expect_written(tb)
    await check_canary_registers(tb, 1)

    adjacent = canary_command(tb, 1, spoil(spoil(vectors_for(tb, second, 8), 4, -2), 3, 1),
                              slot=4)
    await post(tb, adjacent, ports=ports)
    tb.model.canary_ends()
    await expect_written(tb)
    await check_canary_registers(tb, 1)

    long = canary_command(tb, 1, vectors_for(tb, second, HELD_AT + 4), slot=2, count=LIMIT_COUNT)
    held = long.source + VECTOR_BYTES * HELD_AT
    slow = SlowReads(tb, held, held + 16, delay=HELD_DELAY)
    await post(tb, long, ports=ports)
    checked = 0
    for _ in range(2000):
        checked, _resp = await tb.read(p.OFG_REG_CANARY_CHECKED)
        if checked >= HELD_AT:
            break
        await ClockCycles(dut.clk, 16)
    await ClockCycles(dut.clk, 60)
    settled, _resp = await tb.read(p.OFG_REG_CANARY_CHECKED)
    assert (checked, settled) == (HELD_AT, HELD_AT), \
        f"setup: CANARY_CHECKED {checked} then {settled} with vector {HELD_AT} held"
    await post(tb, rollback_command(tb), compared=HELD_AT, ports=ports)
    await expect_written(tb)
    await check_canary_registers(tb, 1)
    assert slow.hits == 1, f"setup: {slow.hits} held reads"
    slow.remove()
    if ports.beats_owed():
        tb.board.error(f"{ports.beats_owed()} beats owed after the STOPPED word")

    # log bursts held by the host while a canary runs, which writes no record
    await LogHost(tb, LOG_RING, LOG_SLOTS).start()
    tb.ram.write_if.aw_channel.pause = True
    await datagram(tb, first, 0x3000, LOG_MESSAGES)
    held_before = int(dut.m_axi_awvalid.value)
    after = canary_command(tb, 1, vectors_for(tb, second, 8), slot=3)
    await post(tb, after, ports=ports)
    tb.model.canary_ends()
    await expect_written(tb)
    await check_canary_registers(tb, 1)
    held_after = int(dut.m_axi_awvalid.value)
    tb.ram.write_if.aw_channel.pause = False
    assert held_before and held_after, \
        f"setup: log burst address not held across the canary ({held_before}, {held_after})"
    await ClockCycles(dut.clk, 200)
    written, _resp = await tb.read(p.OFG_REG_LOG_WR_INDEX)
    if written != LOG_MESSAGES:
        tb.board.error(f"LOG_WR_INDEX {written} after {LOG_MESSAGES} messages and a canary")
    await tb.write(p.OFG_REG_LOG_CTRL, 0)
    await check_accounting(tb)
    await tb.check_engine()
    await tb.finish()


# ============================================================================
# Stop requests against a canary in each of its states
# ============================================================================
MISMATCH_AT = 2
HELD_VECTOR = 3
BANK_LOADING = 0x10


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_stop_in_each_canary_state(dut):
    """Queued: canaries behind a running one answer their own refusal (count
    0, active bank, bank not clean) ahead of STOPPED, and a valid one ends
    STOPPED with none compared. Between two urgent commands: the canary is
    stopped, and one rung behind both runs and passes. Behind a running load:
    the canary never starts. Result known: a mismatch found while the next
    read is still in flight is kept as MISMATCH when the stop comes before
    the status word."""
    tb = Testbench(dut, seed=6106, watchdog=600_000)
    await tb.start()
    ports = Ports(tb)
    first, second, third = await serve(tb, 6106)

    # running under traffic, with refused and valid canaries and a bad load queued behind
    feed = Feed(tb, first, 0x1000)
    await ClockCycles(dut.clk, 100)
    await post(tb, canary_command(tb, 1, vectors_for(tb, second, 4), slot=0), ports=ports)
    await wait_running(tb, 1)
    image, _placement = build_image(third)
    queued = [canary_command(tb, 1, vectors_for(tb, second, 2), slot=1, count=0),
              canary_command(tb, 0, vectors_for(tb, first, 2), slot=2),
              canary_command(tb, 1, vectors_for(tb, second, 2), slot=3),
              load_command(tb, 1, image, crc=image_crc(image) ^ 1),
              canary_command(tb, 1, vectors_for(tb, second, 2), slot=4)]
    for command in queued:
        await post(tb, command, ports=ports)
    await ClockCycles(dut.clk, 100)
    await post(tb, rollback_command(tb), compared=0, ports=ports)
    await feed.stop()
    seq = feed.seq
    written = await expect_written(tb)
    tb.log.info("queued behind the running canary: %s",
                [(status.op, hex(status.code), status.detail) for status in written])
    await check_canary_registers(tb, 1)

    # a canary rung between two urgent commands is stopped, one rung behind both runs
    await tb.load(1, second)
    feed = Feed(tb, first, seq)
    await ClockCycles(dut.clk, 100)
    await post(tb, canary_command(tb, 1, vectors_for(tb, second, 3), slot=7), ports=ports)
    await wait_running(tb, 1)
    await post(tb, rollback_command(tb), compared=0, ports=ports)
    await post(tb, canary_command(tb, 1, vectors_for(tb, second, 3), slot=8), ports=ports)
    await post(tb, commit_command(tb, 0, force=True), compared=0, ports=ports)
    await post(tb, canary_command(tb, 1, vectors_for(tb, second, 3), slot=9), ports=ports)
    await ClockCycles(dut.clk, 100)
    await feed.stop()
    seq = feed.seq
    tb.model.canary_ends()
    await expect_written(tb)
    await check_canary_registers(tb, 1)

    # a canary queued behind a load that is still running when the stop comes,
    # after a mismatch that the canary's start must clear from the registers
    await post(tb, canary_command(tb, 1, spoil(vectors_for(tb, second, 3), 1, 3), slot=10),
               ports=ports)
    tb.model.canary_ends()
    await expect_written(tb)
    await check_canary_registers(tb, 1)
    load = load_command(tb, 1, build_image(third)[0])
    await post(tb, load, ports=ports)
    behind = canary_command(tb, 1, vectors_for(tb, third, 4), slot=5)
    await post(tb, behind, ports=ports)
    banks, _resp = await tb.read(p.OFG_REG_BANKS)
    assert (banks >> 8) & BANK_LOADING, "setup: the load ended before the stop"
    await post(tb, commit_command(tb, 1, force=True), compared=0, ports=ports)
    await expect_written(tb)
    await ClockCycles(dut.clk, 64)
    seq = await datagram(tb, first, seq)
    await expect_written(tb)
    await check_canary_registers(tb, 1)
    await tb.check_engine()

    # mismatch found, status held by the read in flight, then the stop
    vectors = spoil(vectors_for(tb, first, 6), MISMATCH_AT, 5)
    command = canary_command(tb, 0, vectors, slot=6)
    held = command.source + VECTOR_BYTES * HELD_VECTOR
    slow = SlowReads(tb, held, held + 16, delay=1500)
    await post(tb, command, ports=ports)
    checked = 0
    for _ in range(200):
        checked, _resp = await tb.read(p.OFG_REG_CANARY_CHECKED)
        if checked > MISMATCH_AT:
            break
        await ClockCycles(dut.clk, 8)
    count, _resp = await tb.read(p.OFG_REG_STATUS_CNT)
    assert checked == MISMATCH_AT + 1 and count == 0 and slow.hits == 1, \
        f"setup: CANARY_CHECKED {checked}, STATUS_CNT {count}, held reads {slow.hits}"
    await post(tb, rollback_command(tb), compared=MISMATCH_AT + 1, ports=ports)
    await expect_written(tb)
    await check_canary_registers(tb, 0)
    await ClockCycles(dut.clk, 64)
    seq = await datagram(tb, second, seq)
    await expect_written(tb)
    slow.remove()
    await check_accounting(tb)
    await tb.check_engine()
    await tb.finish()
