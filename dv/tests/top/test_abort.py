# ============================================================================
# test_abort.py
# Aborts against decisions taken, back-to-back triggers
# ============================================================================

import random

import cocotb
from cocotb.triggers import ClockCycles

from ofgmodel import params as p
from ofgmodel.ensemble import GROUPS, Ensemble, Tree, dealt_ensemble, shape_trees
from ofgmodel.feed import Quote, build_body, build_payload
from ofgmodel.frames import truncated, udp_frame, with_fcs
from ofgmodel.image import Placement, build_image, group_records
from ofgmodel.profile import MessageType, derived_entry, field_entry
from ofgmodel.profiles import BYTE_QUANTIZER, all_buy_profile
from ofgtb import Testbench
from tbx_host import counter_delta, engine_light, read_counters
from tbx_profiles import KEY_WIDTH, key_entry, make_profile, tiled_fields

KEYS = [0x00B0_0000 + index for index in range(6)]
LONG_BODY = 600
DECIDED_CUT = 300
EARLY_CUT = 20
FCS_BYTES = 4
DECISION_COUNTERS = [10, 16, 23, 24, 25, 29, 31]


def cut_frame(tb, profile, seq, count, cut_into):
    """Datagram whose last message is cut cut_into body bytes in, the four
    bytes that stand in for the FCS included."""
    keys = [tb.rng.choice(KEYS) for _ in range(count)]
    bodies = tb.bodies(profile, keys[:-1]) + tb.bodies(profile, keys[-1:], length=LONG_BODY)
    frame = with_fcs(udp_frame(build_payload(seq, bodies, tb.model.feed), tb.model.rx))
    return truncated(frame, LONG_BODY - cut_into + FCS_BYTES)


async def good_datagrams(tb, profile, seq, frames=3, count=8):
    for _ in range(frames):
        tb.send(tb.datagram(seq, tb.bodies(profile, [tb.rng.choice(KEYS) for _ in range(count)])))
        seq += count
    await tb.drain(100)
    return seq


# ============================================================================
# Early buy, then the frame ends inside the message
# ============================================================================
@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_early_buy_then_frame_cut(dut):
    """The starting bounds fix buy, so the cut message is decided at its first
    exit, long before the frame ends 300 bytes into its body. Its decision
    must stand (one trigger, one cancel, retired with ABORT as a buy), and
    every later datagram must be evaluated. With early decision off and the
    frame ending 20 bytes in, the cut message gets decision none with ABORT
    and no trigger.

    The review case has the frame end 20 bytes into the message; a decision
    cannot be taken within the two and a half cycles those bytes take, so the
    decided case cuts later."""
    tb = Testbench(dut, seed=1311, watchdog=300_000)
    await tb.start()
    early = all_buy_profile(0, seed=1311, early=True)
    await engine_light(tb, early, KEYS)
    seq = await good_datagrams(tb, early, 0x100, 1)
    await tb.check_deferred()

    for round_ in range(3):
        before = await read_counters(tb, DECISION_COUNTERS)
        cut_seq = seq + 3
        tb.send(cut_frame(tb, early, seq, 4, DECIDED_CUT))
        seq = await good_datagrams(tb, early, seq + 4)
        delta = counter_delta(before, await read_counters(tb, DECISION_COUNTERS))
        message = next(message for message in tb.board.order if message.seq == cut_seq)
        assert message.aborted and message.decision == 1, f"model: {message}"
        entry = next((entry for entry in tb.board.triggers.values()
                      if entry.trigger.seq == cut_seq), None)
        tb.log.info("round %d: counters %s, cut frame triggers %s", round_, delta,
                    sorted(hex(entry.trigger.seq) for entry in tb.board.triggers.values()
                           if cut_seq - 3 <= entry.trigger.seq <= cut_seq))
        assert entry is not None, f"round {round_}: no trigger for the cut message"
        assert entry.trigger.early, f"cut message trigger not early: {entry.trigger}"
        assert entry.closed is not None and entry.closed.kind == p.OFG_REC_CANCEL
        later = [entry for entry in tb.board.triggers.values() if entry.trigger.seq > cut_seq]
        assert len(later) == 24, f"{len(later)} triggers after the cut"
        assert (delta[10], delta[25]) == (1, 1), f"aborted counters {delta}"
        assert (delta[24], delta[29], delta[31]) == (28, 28, 0), f"retire counters {delta}"
        assert delta[23] == 4, f"cancel counter {delta[23]}, the cut frame has four triggers"

    # early decision off: the cut message cannot complete its score
    full = all_buy_profile(0, seed=1312)
    await tb.load(1, full)
    await tb.commit(1)
    seq = await good_datagrams(tb, full, seq, 1)
    await tb.check_deferred()
    before = await read_counters(tb, DECISION_COUNTERS)
    cut_seq = seq + 3
    tb.send(cut_frame(tb, full, seq, 4, EARLY_CUT))
    seq = await good_datagrams(tb, full, seq + 4)
    delta = counter_delta(before, await read_counters(tb, DECISION_COUNTERS))
    message = next(message for message in tb.board.order if message.seq == cut_seq)
    assert message.aborted and message.decision == 0, f"model: {message}"
    assert not any(entry.trigger.seq == cut_seq for entry in tb.board.triggers.values())
    assert (delta[24], delta[25], delta[31]) == (28, 1, 1), f"retire counters {delta}"
    await tb.finish()


# ============================================================================
# Early buy, then the frame ends before the key
# ============================================================================
LATE_KEY_AT = 120
LATE_KEY_LENGTH = 128
KEY_CUT = 60
UNMAPPED_KEYS = [0x0BAD_1000 + index for index in range(2)]


def late_key_profile(seed):
    """Six fields near the start, the key at the end, early decision on, so
    every message is decided buy at its first exit, long before its key."""
    fields, _end = tiled_fields(5, [dict(width=2, feature=feature, signed=True)
                                    for feature in range(6)])
    message_type = MessageType(0x78, fields + [key_entry(LATE_KEY_AT)])
    ensemble = dealt_ensemble(2, seed, lambda _g, r: [r.choice(range(6)) for _ in range(126)],
                              thresholds=(-20000, 20000), leaf_range=(-2000, 2000))
    profile = make_profile(ensemble, [message_type])
    profile.early = True
    return profile


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_early_buy_cut_before_key(dut):
    """A message decided buy early whose frame ends before its key field ends
    through its abort event with no key looked up. It is retired as unmapped
    and aborted, and its buy is never admitted, while the messages ahead of it
    keep their map results."""
    tb = Testbench(dut, seed=1315, watchdog=300_000)
    await tb.start()
    profile = late_key_profile(1315)
    await engine_light(tb, profile, KEYS)
    before = await read_counters(tb, [16, 18, 25])

    seq = 0x500
    for index in range(12):
        keys = [tb.rng.choice(KEYS + UNMAPPED_KEYS) for _ in range(3)] + [tb.rng.choice(KEYS)]
        bodies = [build_body(tb.rng, profile, 0, LATE_KEY_LENGTH, Quote(key), tb.model.feed)
                  for key in keys]
        frame = with_fcs(udp_frame(build_payload(seq, bodies, tb.model.feed), tb.model.rx))
        tb.send(truncated(frame, LATE_KEY_LENGTH - KEY_CUT + FCS_BYTES), lane4=index % 2 == 1)
        seq += len(bodies)
        await tb.traffic_idle(60)
    await tb.drain()
    delta = counter_delta(before, await read_counters(tb, [16, 18, 25]))

    cut = [message for message in tb.board.order if message.cut_byte is not None]
    assert len(cut) == 12 and all(message.aborted and not message.mapped for message in cut)
    assert all(message.early_byte is not None and message.early_byte < KEY_CUT
               for message in cut), "model: a cut message is not decided before the cut"
    refused = [message for message in tb.board.order
               if message.decision != 0 and not message.candidate]
    tb.log.info("counters %s, %d decided buys refused in the model", delta, len(refused))
    assert delta[25] == 12, f"abort counter {delta[25]}"
    assert delta[18] == len(refused), f"unmapped or disabled counter {delta[18]}"
    assert delta[16] == len(tb.board.triggers)
    await tb.finish()


# ============================================================================
# Back-to-back triggers
# ============================================================================
QUICK_FEATURE = 0
SLOW_FEATURE = 1
QUICK_HEAPS = (1, 2, 4, 8)
SLOW_SPINE = (3, 7, 15)
SPINE_AT = 32
LATE_AT = range(20, 28)
QUICK_CODE = 0x61
QUICK_LENGTH = 16
LAST_SIZE = 1
SLOW_QUANTIZER = (-100, 0)
RIGHT = 228
LEFT = 28


def paired_lanes_ensemble(seed):
    """Depth-4 trees whose left spine tests the quick feature and every other
    node the slow one, all thresholds 0. A message with both values high exits
    on the root and the right spine, and one with a low quick value exits on
    the left spine alone."""
    rng = random.Random(seed)
    trees = []
    for _tree in range(shape_trees(0)):
        features = [0] + [QUICK_FEATURE if heap in QUICK_HEAPS else SLOW_FEATURE
                          for heap in range(1, 16)]
        leaves = [rng.randint(-2000, 2000) for _ in range(16)]
        trees.append(Tree(4, features, [0] * 16, leaves))
    return Ensemble(0, trees)


def paired_lanes_placement(ensemble):
    """The right spines take the second slot of lanes 0 to 23, and each lane
    holds one left-spine record behind the slow run."""
    placement = Placement()
    for group in range(GROUPS):
        by_feature = group_records(ensemble, group)
        slow = by_feature[SLOW_FEATURE]
        spine = [record for record in slow if record[0] & 0xF in SLOW_SPINE]
        others = [record for record in slow if record[0] & 0xF not in SLOW_SPINE]
        quick = by_feature[QUICK_FEATURE]
        placement.directory[(SLOW_FEATURE, group)] = (0, len(slow))
        placement.directory[(QUICK_FEATURE, group)] = (len(slow), len(quick))
        slow_order = others[:SPINE_AT] + spine + others[SPINE_AT:]
        placement.lists[group] = ([(SLOW_FEATURE, *record) for record in slow_order]
                                  + [(QUICK_FEATURE, *record) for record in quick])
    return placement


def paired_lanes_profile(seed):
    """Early decision off, so a message is decided when its last tree exits.
    A slow type ends with its key, one type per byte alignment, and takes the
    slow feature from the derived last size, which stays 0 because no type has
    a size field. Its derived beat lands after the quick message behind it has
    started, and the quick type decides on its quick field alone."""
    types = [MessageType(QUICK_CODE, [key_entry(1), field_entry(5, 1, feature=QUICK_FEATURE),
                                      field_entry(QUICK_LENGTH - 1, 1, feature=SLOW_FEATURE)])]
    for index, late_at in enumerate(LATE_AT):
        types.append(MessageType(QUICK_CODE + 1 + index,
                                 [field_entry(5, 1, feature=QUICK_FEATURE),
                                  key_entry(late_at + 1 - KEY_WIDTH),
                                  derived_entry(LAST_SIZE, SLOW_FEATURE)]))
    quantizers = [(0, 0)] * 64
    quantizers[QUICK_FEATURE] = BYTE_QUANTIZER
    quantizers[SLOW_FEATURE] = SLOW_QUANTIZER
    ensemble = paired_lanes_ensemble(seed)
    return make_profile(ensemble, types, quantizers), paired_lanes_placement(ensemble)


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_back_to_back_triggers(dut):
    """A slow message decided on its derived beat and a quick one right behind
    it are decided in adjacent cycles, over every byte alignment of the slow
    message's key. With tready high no trigger is suppressed as output busy;
    with tready held low the decisions behind the presented trigger are
    suppressed as output busy and nothing else is lost."""
    tb = Testbench(dut, seed=1314, watchdog=300_000)
    await tb.start()
    profile, placement = paired_lanes_profile(1314)
    image, _placement = build_image(profile, placement=placement)
    await engine_light(tb, profile, KEYS, image=image)
    await good_datagrams(tb, profile, 0x10, 1)
    await tb.check_deferred()

    def body(type_index, length, quick, slow):
        quote = Quote(tb.rng.choice(KEYS), fill={QUICK_FEATURE: quick, SLOW_FEATURE: slow})
        return build_body(tb.rng, profile, type_index, length, quote, tb.model.feed)

    before = await read_counters(tb, [16, 21])
    seq = 0x100
    for _round in range(4):
        for index, late_at in enumerate(LATE_AT):
            bodies = [body(index + 1, late_at + 1, RIGHT, 0),
                      body(0, QUICK_LENGTH, LEFT, tb.rng.getrandbits(8))] * 3
            tb.send(tb.datagram(seq, bodies))
            seq += len(bodies)
            await tb.traffic_idle(40)
    await tb.drain(100)
    delta = counter_delta(before, await read_counters(tb, [16, 21]))
    cycles = sorted(entry.trigger.ready_cycle for entry in tb.board.triggers.values()
                    if entry.trigger.seq >= 0x100)
    spacing = [second - first for first, second in zip(cycles, cycles[1:])]
    adjacent = spacing.count(1)
    tb.log.info("tready high: %d triggers, %d in consecutive cycles, output busy %d, "
                "closest spacings %s", len(cycles), adjacent, delta[21], sorted(spacing)[:8])
    assert delta[21] == 0, f"{delta[21]} suppressed as output busy with tready high"

    # tready low for a while: one trigger is presented, the rest find the stage busy
    tb.board.strict = False
    before = await read_counters(tb, [16, 21])
    candidates = len([message for message in tb.board.order if message.candidate])
    tb.sink.pause = True
    await good_datagrams(tb, profile, seq, 2, 10)
    tb.sink.pause = False
    await tb.drain(100)
    delta = counter_delta(before, await read_counters(tb, [16, 21]))
    candidates = len([message for message in tb.board.order if message.candidate]) - candidates
    left = [entry for entry in tb.board.triggers.values() if entry.trigger.seq >= seq]
    tb.log.info("tready low: %d triggers, output busy %d, %d candidates", len(left), delta[21],
                candidates)
    assert delta[21] > 0, "no output-busy suppression with tready low"
    assert len(left) + delta[21] == candidates, f"{len(left)} triggers, {delta[21]} suppressed"
    await ClockCycles(dut.clk, 10)
    await tb.finish()
    assert adjacent > 0, "no back-to-back triggers to judge"
