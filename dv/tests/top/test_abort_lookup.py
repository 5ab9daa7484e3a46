# ============================================================================
# test_abort_lookup.py
# Early buys whose key lookup meets their frame's abort
# ============================================================================

import random

import cocotb
from cocotb.triggers import ClockCycles

from ofgmodel import host
from ofgmodel import params as p
from ofgmodel.ensemble import GROUPS, Ensemble, Tree
from ofgmodel.feed import Quote, build_body, build_payload
from ofgmodel.frames import PREAMBLE, udp_frame, with_fcs
from ofgmodel.image import Placement, build_image, group_position
from ofgmodel.profile import MessageType, field_entry
from ofgmodel.profiles import BYTE_QUANTIZER
from ofgtb import Testbench
from tbx_host import counter_delta, open_groups, read_counters, ring, stage
from tbx_profiles import key_entry, make_profile
from test_log import LogHost

CYCLE_MASK = 0xFFFF_FFFF
STAMP_MASK = (1 << 39) - 1
ETH_IP_UDP = 14 + 20 + 8
TRIGGER, CANCEL = p.OFG_REC_TRIGGER, p.OFG_REC_CANCEL
OUTCOME_COUNTERS = [10, 16, 18, 23, 24, 25, 29, 31]

# ----------------------------------------------------------------------------
# Profile
# ----------------------------------------------------------------------------
SPINE_RUNS = ((5, (1, 3), 30), (8, (7, 15), 62), (9, (31, 63), 94))
SPINE_FEATURES = tuple(feature for feature, _heaps, _at in SPINE_RUNS)
FILL_FEATURES = (6, 7, 10, 11)
FILL_RUN = 30
TOP_LEAF = 10000
BUY = 3000
SELL = -8000
HIGH, LOW = 0xFF, 0x00

QUICK_CODE = 0x71
LATE_CODE = 0x74
QUICK_KEY_AT = 4
LATE_KEY_AT = 64
LATE_FIELDS_AT = 72
BODY = 80
QUICK, LATE = 0, 1

KEY = 0x00C4_0001
NEIGHBOUR = 0x00C4_0002
SLOT = 2
GROUP = 6
EDIT_DELAYS = range(0, 24)


def spine_ensemble(seed):
    """Shape 2. The right spine of tree 0 tests three features against 0 and
    ends at the only large leaf, so high spine values fix buy at the first
    exit and low ones leave the message open until its late fields."""
    rng = random.Random(seed)
    spine = {heap: feature for feature, heaps, _at in SPINE_RUNS for heap in heaps}
    trees = []
    for index in range(32):
        features = [0] * 64
        thresholds = [0] * 64
        for heap in range(1, 64):
            if index == 0 and heap in spine:
                features[heap] = spine[heap]
            else:
                features[heap] = FILL_FEATURES[0]
                thresholds[heap] = rng.randint(-100, 100)
        leaves = [0] * 63 + [TOP_LEAF] if index == 0 else [rng.randint(-50, 50)
                                                            for _ in range(64)]
        trees.append(Tree(6, features, thresholds, leaves))

    # group 0 shares its other nodes out in runs of 30 around the spine runs
    others = [(index, heap) for index in (0, 1) for heap in range(1, 64)
              if not (index == 0 and heap in spine)]
    for position, (index, heap) in enumerate(others):
        trees[index].features[heap] = FILL_FEATURES[position // FILL_RUN]
    return Ensemble(2, trees)


def spine_placement(ensemble):
    """Group 0 puts the spine records in lanes 30 and 31, the lanes that hold
    three records of a shape-2 list."""
    placement = Placement()
    for group in range(GROUPS):
        records = {}
        for tree_in_group in range(2):
            tree = ensemble.trees[2 * group + tree_in_group]
            for heap in range(1, 64):
                record = (group_position(2, tree_in_group, heap), tree.thresholds[heap])
                records.setdefault(tree.features[heap], []).append(record)
        order = [6, 5, 7, 8, 10, 9, 11]
        start = 0
        placement.lists[group] = []
        for feature in order:
            run = records.get(feature, [])
            if run:
                placement.directory[(feature, group)] = (start, len(run))
                placement.lists[group] += [(feature, *record) for record in run]
                start += len(run)
    for feature, heaps, at in SPINE_RUNS:
        assert placement.directory[(feature, 0)] == (at, len(heaps))
    return placement


def spine_profile(seed):
    """Two layouts of one message: the key right behind the spine fields, and
    the key 64 bytes in, eight words after them."""
    late = [field_entry(LATE_FIELDS_AT + 2 * index, 2, feature=feature, signed=True)
            for index, feature in enumerate(FILL_FEATURES)]
    spine = [field_entry(1 + index, 1, feature=feature)
             for index, feature in enumerate(SPINE_FEATURES)]
    types = [MessageType(QUICK_CODE, spine + [key_entry(QUICK_KEY_AT)] + late),
             MessageType(LATE_CODE, spine + [key_entry(LATE_KEY_AT)] + late)]
    quantizers = [(0, 0)] * 64
    for feature in SPINE_FEATURES:
        quantizers[feature] = BYTE_QUANTIZER
    ensemble = spine_ensemble(seed)
    profile = make_profile(ensemble, types, quantizers, buy=BUY, sell=SELL)
    profile.early = True
    return profile, spine_placement(ensemble)


# ----------------------------------------------------------------------------
# Frames
# ----------------------------------------------------------------------------
def spine_frame(tb, profile, seq, layout, spine, arrived=None):
    """One message, cut arrived body bytes in when arrived is given. The cut
    frame keeps no FCS of its own, so it ends on the last key byte."""
    body = build_body(tb.rng, profile, layout, BODY,
                      Quote(KEY, fill={feature: spine for feature in SPINE_FEATURES}),
                      tb.model.feed)
    payload = build_payload(seq, [body], tb.model.feed)
    whole = with_fcs(udp_frame(payload, tb.model.rx))
    if arrived is None:
        return whole
    return whole[:ETH_IP_UDP + len(payload) - BODY + arrived]


class Sender:
    """Sends one frame at a time and returns the message's log record, its
    stream records and the cycle of the word holding its last key byte."""

    def __init__(self, tb, log):
        self.tb = tb
        self.log = log
        self.seq = 0x400

    async def send(self, frame_of, at_start=None):
        tb = self.tb
        count = len(tb.frame_results)
        tb.send(frame_of(self.seq))
        self.seq += 1
        await tb.wait_until(lambda: len(tb.frame_results) > count, 3000, "frame start")
        if at_start is not None:
            await at_start()
        await tb.drain(60)
        await self.log.collect()
        result = tb.frame_results[count]
        message = result.messages[0]
        record = next(r for r, _phase in self.log.records if r.seq == message.seq)
        timing = tb.board.frames[message.stamp & STAMP_MASK][1]
        shown = [r for r in tb.records if r.seq == message.seq]
        return record, shown, message, (timing, result)


def key_word(frame, key_at):
    timing, result = frame
    last = len(PREAMBLE) + result.payload_at + result.messages[0].body_at + key_at + 3
    return timing.start_cycle + (timing.lane + last) // 8


# ============================================================================
# Setup and calibration
# ============================================================================
async def spine_engine(dut, seed):
    tb = Testbench(dut, seed=seed, watchdog=600_000)
    await tb.start()
    profile, placement = spine_profile(seed)
    image, _placement = build_image(profile, placement=placement)
    await tb.load(0, image=image)
    await open_groups(tb, [GROUP])
    await tb.inst_map(KEY, SLOT, GROUP)
    await tb.inst_map(NEIGHBOUR, SLOT, GROUP)
    await tb.commit(0)
    log = LogHost(tb, 0x7_7200_0000, 1024)
    await log.start()
    sender = Sender(tb, log)
    await sender.send(lambda seq: spine_frame(tb, profile, seq, QUICK, HIGH))
    await tb.check_deferred()
    return tb, profile, sender


async def log_offset(tb, profile, sender):
    """CYCLE_LO minus the testbench cycle. The quick layout's buy has its
    lookup back before its decision, so it is offered in its log cycle and
    presented one cycle later."""
    record, shown, _message, _frame = await sender.send(
        lambda seq: spine_frame(tb, profile, seq, QUICK, HIGH))
    assert record.decision == 1 and [r.kind for r in shown] == [TRIGGER, p.OFG_REC_CONFIRM]
    offset = record.cycle - (shown[0].valid_cycle - 1)
    tb.log.info("log cycle offset %d, from the CYCLE_LO read %d", offset,
                sender.log.cycle_offset)
    return offset


# ============================================================================
# Buy decided before the abort, lookup held by a map edit on its slot
# ============================================================================
@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_buy_lookup_after_abort(dut):
    """The late layout is decided buy on its spine fields, and the frame ends
    on the last key byte, so the abort comes in the cycle the lookup returns
    when nothing else uses the instrument state. An inst_map of a second key
    on the same slot, rung at every cycle of a window after the frame start,
    puts a pass that writes the slot ahead of the key at some point of the
    window, and the lookup then returns after the abort. A twin frame with
    low spine values has the same timing and is aborted undecided, so its
    log record gives the abort cycle. The buy must stand in every case: one
    trigger and its cancel, and a log record of a mapped buy with ABORT."""
    tb, profile, sender = await spine_engine(dut, 7101)
    offset = await log_offset(tb, profile, sender)
    arrived = LATE_KEY_AT + 4

    def frame_of(spine):
        return lambda seq: spine_frame(tb, profile, seq, LATE, spine, arrived)

    rises = []

    async def edit_after(delay):
        await ClockCycles(dut.clk, delay)
        await ring(tb)
        rises.append(tb.bvalid_rise)

    outcomes = []
    wrong = []
    for delay in [None] + list(EDIT_DELAYS):
        rung = None
        if delay is not None:
            tag = tb.next_tag()
            assert tb.model.inst_map(NEIGHBOUR, SLOT, GROUP, True, False) == p.OFG_ST_OK
            await stage(tb, host.inst_map(tag, NEIGHBOUR, SLOT, GROUP, True, False))
        before = await read_counters(tb, OUTCOME_COUNTERS)
        record, shown, message, frame = await sender.send(
            frame_of(HIGH), None if delay is None else lambda: edit_after(delay))
        if delay is not None:
            rung = rises[-1] - key_word(frame, LATE_KEY_AT)
            status = await tb.wait_status(tag)
            assert status.code == p.OFG_ST_OK, f"inst_map status {status.code:#04x}"
        delta = counter_delta(before, await read_counters(tb, OUTCOME_COUNTERS))
        if delay is not None:
            tag = tb.next_tag()
            tb.model.inst_map(NEIGHBOUR, SLOT, GROUP, True, False)
            await stage(tb, host.inst_map(tag, NEIGHBOUR, SLOT, GROUP, True, False))
        twin, _shown, _message, twin_frame = await sender.send(
            frame_of(LOW), None if delay is None else lambda: edit_after(delay))
        if delay is not None:
            await tb.wait_status(tag)

        base = key_word(frame, LATE_KEY_AT)
        decided = (record.cycle - offset - base) & CYCLE_MASK
        abort = (twin.cycle - offset - key_word(twin_frame, LATE_KEY_AT)) & CYCLE_MASK
        offer = shown[0].valid_cycle - 1 - base if shown else None
        outcomes.append((delay, rung, decided, abort, offer))
        tb.log.info("edit %s (bvalid %s after the key word): decided %d, abort %d, offer %s, "
                    "stream %s, record %s, counters %s", delay, rung, decided, abort, offer,
                    [r.kind for r in shown], record, delta)

        assert twin.decision == 0 and twin.abort, f"twin not aborted undecided: {twin}"
        if decided > abort:
            continue
        if (record.decision, record.abort, record.unmapped, record.slot) != (1, 1, 0, SLOT):
            wrong.append(f"edit {delay}: log record {record}, expected a mapped buy with ABORT")
        elif [r.kind for r in shown] != [TRIGGER, CANCEL]:
            wrong.append(f"edit {delay}: stream {[r.kind for r in shown]} for a buy decided "
                         f"at {decided}, aborted at {abort}, expected a trigger and its cancel")
        elif (delta[16], delta[23], delta[25], delta[29]) != (1, 1, 1, 1):
            wrong.append(f"edit {delay}: counters {delta}")

    reached = [row for row in outcomes if row[4] is not None and row[4] > row[3] >= row[2]]
    closest = max((row[4] - row[3] for row in outcomes if row[4] is not None), default=None)
    tb.log.info("(edit delay, bvalid, decided, abort, offer) after the key word: %s", outcomes)
    tb.log.info("%d cases with the lookup after the abort, closest margin %s", len(reached),
                closest)
    assert not wrong, f"{len(wrong)} cases wrong: {wrong}"
    assert reached, f"no lookup returned after the abort, latest by {closest} cycles"
    await tb.finish()
