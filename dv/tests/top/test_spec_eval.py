# ============================================================================
# test_spec_eval.py
# Evaluation corners: extremes, thresholds, missing features, data items
# ============================================================================

import itertools
import random

import cocotb
from cocotb.triggers import RisingEdge

from ofgmodel import params as p
from ofgmodel.canary import passing_vectors, spoil
from ofgmodel.ensemble import (INT16_MAX, INT16_MIN, Ensemble, Tree, decide, shape_depth,
                               shape_trees)
from ofgmodel.feed import Quote, build_body, build_payload
from ofgmodel.frames import PREAMBLE, truncated, udp_frame, with_fcs
from ofgmodel.profile import MessageType, field_entry
from ofgmodel.profiles import (BUY_ALWAYS, ITEM_A, ITEM_B, ITEM_D, ITEM_FILLER, ITEM_LENGTH,
                               ITEM_TREES, ITEM_VALUE, SELL_NEVER, item_layouts, item_profile)
from ofgmodel.stats import early_bounds
from ofgtb import Testbench
from tbx_host import canary, engine_light
from tbx_profiles import binary_search_tree, key_entry, make_profile, tiled_fields
from test_log import LogHost, check_records

KEYS = [0x00E9_0000 + index for index in range(4)]
LOG_BASE = 0x7_4000_0000
LOG_SLOTS = 1024
STAMP_MASK = (1 << p.OFG_STAMP_W) - 1
FEED_HEADER = 16
PAYLOAD_LIMIT = 1472
PER_DATAGRAM = 32

SCORE_MAX = 128 * INT16_MAX
SCORE_MIN = 128 * INT16_MIN
LEAF_SPAN = INT16_MAX - INT16_MIN
THRESHOLD_MAX = (1 << 23) - 1
THRESHOLD_MIN = -(1 << 23)
EXTREMES = [INT16_MIN, INT16_MIN + 1, -1, 0, 1, INT16_MAX - 1, INT16_MAX]

BUY, SELL, NONE = 1, 2, 0


# ----------------------------------------------------------------------------
# Shared steps
# ----------------------------------------------------------------------------
class Phases:
    """Profiles put into service one after another, alternating banks."""

    def __init__(self, tb):
        self.tb = tb
        self.bank = None
        self.seq = 0x1000
        self.log = None

    async def serve(self, profile):
        tb = self.tb
        if self.bank is None:
            self.bank = 0
            await engine_light(tb, profile, KEYS)
            self.log = LogHost(tb, LOG_BASE, LOG_SLOTS)
            await self.log.start()
        else:
            self.bank ^= 1
            await tb.load(self.bank, profile)
            await tb.commit(self.bank)

    async def send(self, bodies, per_datagram=PER_DATAGRAM):
        """Bodies packed into datagrams in order; returns their sequences."""
        tb = self.tb
        first = self.seq
        batch = []
        size = FEED_HEADER
        for body in bodies:
            if batch and (size + 2 + len(body) > PAYLOAD_LIMIT or len(batch) == per_datagram):
                tb.send(tb.datagram(self.seq, batch))
                self.seq += len(batch)
                batch, size = [], FEED_HEADER
            batch.append(body)
            size += 2 + len(body)
        if batch:
            tb.send(tb.datagram(self.seq, batch))
            self.seq += len(batch)
        await tb.drain(100)
        await tb.check_deferred()
        return list(range(first, self.seq))

    async def finish(self):
        tb = self.tb
        await self.log.collect()
        check_records(tb, self.log, tb.board.order[self.log.first:])
        await tb.finish()

    def logged(self):
        return {record.seq: record for record, _phase in self.log.records}


def by_seq(tb, seqs):
    wanted = set(seqs)
    return {message.seq: message for message in tb.board.order if message.seq in wanted}


def trigger_of(tb, message):
    entry = tb.board.triggers.get(message.key)
    return None if entry is None else entry.trigger


def half_tree(depth, feature, threshold, left, right, rng, features):
    """Root on feature; every leaf of the left half is left, of the right half right."""
    nodes = 1 << depth
    node_features = [0, feature] + [rng.choice(features) for _ in range(2, nodes)]
    thresholds = [0, threshold] + [rng.choice(EXTREMES + [rng.randint(-2000, 2000)])
                                   for _ in range(2, nodes)]
    leaves = [left] * (nodes // 2) + [right] * (nodes // 2)
    return Tree(depth, node_features, thresholds, leaves)


def signed_fields(features, start=5, width=2):
    """Signed big-endian fields laid end to end; returns the entries and the body length."""
    return tiled_fields(start, [dict(width=width, feature=feature, signed=True)
                                for feature in features])


# ============================================================================
# Score and thresholds at the 24-bit extremes
# ============================================================================
EXTREME_FEATURES = 8


def extreme_profile(seed, buy, sell, early, features=tuple(range(EXTREME_FEATURES))):
    """128 trees whose left halves hold -32768 and right halves 32767."""
    rng = random.Random(seed)
    features = list(features)
    trees = []
    for index in range(128):
        threshold = {0: INT16_MIN, 1: INT16_MAX - 1}.get(index,
                                                          rng.randint(INT16_MIN, INT16_MAX - 1))
        trees.append(half_tree(4, features[index % len(features)], threshold, INT16_MIN,
                               INT16_MAX, rng, features))
    fields, end = signed_fields(features)
    profile = make_profile(Ensemble(0, trees), [MessageType(0x6A, [key_entry(1)] + fields)],
                           buy=buy, sell=sell)
    profile.early = early
    return profile, end


def extreme_fills(profile, rng):
    """All right, all left, one tree short of each, and random mixes."""
    trees = profile.ensemble.trees
    features = range(EXTREME_FEATURES)
    fills = [{feature: INT16_MAX for feature in features},
             {feature: INT16_MIN for feature in features}]
    # one tree left of all right: its feature sits exactly on its highest threshold
    high = {feature: max(tree.thresholds[1] for tree in trees if tree.features[1] == feature)
            for feature in features}
    feature = rng.choice(list(features))
    fill = {other: INT16_MAX for other in features}
    fill[feature] = high[feature]
    fills.append(fill)
    # one tree right of all left: one above the lowest threshold of its feature
    low = {feature: min(tree.thresholds[1] for tree in trees if tree.features[1] == feature)
           for feature in features}
    fill = {other: INT16_MIN for other in features}
    fill[feature] = low[feature] + 1
    fills.append(fill)
    for _ in range(6):
        fills.append({feature: rng.choice(EXTREMES + [rng.randint(INT16_MIN, INT16_MAX)])
                      for feature in features})
    return fills


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_score_and_threshold_extremes(dut):
    """Scores of exactly 128 x 32767 and 128 x -32768 against thresholds on
    them, and thresholds at the ends of their 24-bit range, where a bound
    test that wraps in 24 bits would decide wrongly. With early decision on,
    starting bounds that fix the decision decide at the first exit, and the
    record then carries a bound that the exits moved in steps of 65,535."""
    tb = Testbench(dut, seed=2601, watchdog=600_000)
    await tb.start()
    rng = random.Random(2601)
    phases = Phases(tb)
    cases = [
        ("on the scores, early off", SCORE_MAX, SCORE_MIN, False),
        ("on the scores, early on", SCORE_MAX, SCORE_MIN, True),
        ("widest, early on", THRESHOLD_MAX, THRESHOLD_MIN, True),
        ("widest, early off", THRESHOLD_MAX, THRESHOLD_MIN, False),
        ("always buy, early on", THRESHOLD_MIN + 1, THRESHOLD_MIN, True),
        ("always sell, early on", THRESHOLD_MAX, THRESHOLD_MAX - 1, True),
        ("always sell, early off", THRESHOLD_MAX, THRESHOLD_MAX - 1, False),
    ]
    problems = []
    for name, buy, sell, early in cases:
        profile, length = extreme_profile(2601, buy, sell, early)
        await phases.serve(profile)
        fills = extreme_fills(profile, rng)
        bodies = [build_body(tb.rng, profile, 0, length, Quote(KEYS[index % len(KEYS)], fill=fill),
                             tb.model.feed) for index, fill in enumerate(fills)]
        seqs = await phases.send(bodies)
        messages = by_seq(tb, seqs)
        for index, seq in enumerate(seqs):
            message = messages[seq]
            score = message.score
            wanted = decide(score, buy, sell)
            trigger = trigger_of(tb, message)
            if message.decision != wanted:
                problems.append(f"{name}: model decides {message.decision} on score {score}")
            if index == 0 and score != SCORE_MAX or index == 1 and score != SCORE_MIN:
                problems.append(f"{name}: setup, message {index} scores {score}")
            side = trigger.side if trigger else NONE
            if side != wanted:
                problems.append(f"{name}: seq {seq:#x} score {score}: trigger side {side}, "
                                f"expected {wanted}")
                continue
            if trigger is None:
                continue
            if early and buy == THRESHOLD_MIN + 1:
                # L starts at SCORE_MIN and each exit moves it by 0 or 65,535
                steps = (trigger.score - SCORE_MIN) % LEAF_SPAN
                if steps or not SCORE_MIN <= trigger.score <= score:
                    problems.append(f"{name}: seq {seq:#x} record score {trigger.score} is not "
                                    f"a lower bound of {score}")
            elif early and sell == THRESHOLD_MAX - 1:
                steps = (SCORE_MAX - trigger.score) % LEAF_SPAN
                if steps or not score <= trigger.score <= SCORE_MAX:
                    problems.append(f"{name}: seq {seq:#x} record score {trigger.score} is not "
                                    f"an upper bound of {score}")
            elif (trigger.score, trigger.early) != (score, 0):
                problems.append(f"{name}: seq {seq:#x} record (score, early) "
                                f"{(trigger.score, trigger.early)}, expected {(score, 0)}")
        tb.log.info("%s: scores %s", name, [messages[seq].score for seq in seqs])
    for line in problems:
        tb.board.error(line)
    await phases.finish()


# ============================================================================
# Canary scores are full scores with early decision on
# ============================================================================
SPREAD_FEATURES = tuple(range(0, 64, 8))


def canary_rows(rng, count):
    """Rows of the spread features: all 32767, all -32768, then extremes and random values."""
    rows = [[INT16_MAX] * 64, [INT16_MIN] * 64]
    while len(rows) < count:
        rows.append([rng.choice(EXTREMES + [rng.randint(INT16_MIN, INT16_MAX)])
                     for _ in range(64)])
    return rows


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_canary_full_score_with_early(dut):
    """Canary vectors through profiles whose starting bounds fix buy, sell or
    none at the first exit. The driving features land one per vector beat, so
    exits spread over eight cycles, and every vector must still compare its
    full score, from 128 x 32767 down to 128 x -32768. A vector whose expected
    score is a few counts off must be reported with both scores."""
    tb = Testbench(dut, seed=2607, watchdog=300_000)
    await tb.start()
    rng = random.Random(2607)
    cases = [(THRESHOLD_MIN + 1, THRESHOLD_MIN), (THRESHOLD_MAX, THRESHOLD_MAX - 1),
             (THRESHOLD_MAX, THRESHOLD_MIN), (SCORE_MAX, SCORE_MIN)]
    for number, (buy, sell) in enumerate(cases):
        profile, _length = extreme_profile(2607 + number, buy, sell, True, SPREAD_FEATURES)
        await tb.load(1, profile)
        vectors = passing_vectors(profile, canary_rows(rng, 10))
        scores = [vector.expected for vector in vectors]
        assert scores[:2] == [SCORE_MAX, SCORE_MIN], f"setup: scores {scores}"
        await canary(tb, 1, vectors, expected=p.OFG_ST_OK, slot=2 * number)
        await canary(tb, 1, spoil(vectors, 1 + number % 2, delta=number + 1),
                     expected=p.OFG_ST_MISMATCH, slot=2 * number + 1)
        tb.log.info("B %d S %d: canary scores %s", buy, sell, scores)
    await tb.finish()


# ============================================================================
# Decisions and bounds exactly on B and S
# ============================================================================
STAGED_EARLY = 0
STAGED_LATE = 1
STAGED_LATE_AT = 200
STAGED_LENGTH = STAGED_LATE_AT + 2
EARLY_OFFSET = -1000
LATE_OFFSET = -40
SELL_POINT = 800


def staged_ensemble(shape, seed):
    """Every tree but the last on the early feature, the last on the late one.

    Tree k of the n early trees takes thresholds k + n m, so together they
    count the early value one by one, and each tree's leaves rise by one from
    left to right. The late tree counts the late value the same way.
    """
    rng = random.Random(seed)
    depth = shape_depth(shape)
    nodes = (1 << depth) - 1
    count = shape_trees(shape) - 1
    trees = []
    for k in range(count):
        thresholds = [EARLY_OFFSET + k + count * m for m in range(nodes)]
        base = rng.choice([INT16_MIN, INT16_MAX - nodes, rng.randint(INT16_MIN, INT16_MAX - nodes)])
        trees.append(binary_search_tree(depth, STAGED_EARLY, thresholds,
                                        [base + leaf for leaf in range(nodes + 1)]))
    thresholds = [LATE_OFFSET + m for m in range(nodes)]
    base = rng.randint(INT16_MIN, INT16_MAX - nodes)
    trees.append(binary_search_tree(depth, STAGED_LATE, thresholds,
                                    [base + leaf for leaf in range(nodes + 1)]))
    return Ensemble(shape, trees)


def staged_profile(shape, seed, early):
    """B and S placed so that the plan's messages put L and U on them."""
    ensemble = staged_ensemble(shape, seed)
    nodes = (1 << shape_depth(shape)) - 1
    lowest = ensemble.lower_sum
    sell = lowest + SELL_POINT + nodes
    buy = sell + nodes + 2
    fields = [field_entry(5, 2, feature=STAGED_EARLY, signed=True),
              field_entry(STAGED_LATE_AT, 2, feature=STAGED_LATE, signed=True)]
    profile = make_profile(ensemble, [MessageType(0x6B, [key_entry(1)] + fields)], buy=buy,
                           sell=sell)
    profile.early = early
    return profile


def staged_plan(shape, rng):
    """(early count, late count) per message and the bound relation it tests.

    With c the sum of the minimum leaves and N the late tree's leaf range,
    L = c + e and U = c + e + N once the early trees have exited.
    """
    nodes = (1 << shape_depth(shape)) - 1
    s = SELL_POINT
    anywhere = rng.randint(0, nodes)
    return [
        (s, anywhere, "U = S, early sell on U"),
        (s + 1, nodes - 1, "U = S + 1, sell on a score of S"),
        (s + 1, nodes, "U = S + 1, score S + 1 gives none"),
        (s + nodes, 0, "L = S, sell on a score of S"),
        (s + nodes, 1, "L = S, score S + 1 gives none"),
        (s + nodes + 1, rng.randint(0, nodes), "L = S + 1 and U = B - 1, early none"),
        (s + nodes + 2, nodes, "U = B, buy on a score of B"),
        (s + nodes + 2, nodes - 1, "U = B, score B - 1 gives none"),
        (s + 2 * nodes + 1, 1, "L = B - 1, buy on a score of B"),
        (s + 2 * nodes + 1, 0, "L = B - 1, score B - 1 gives none"),
        (s + 2 * nodes + 2, rng.randint(0, nodes), "L = B, early buy on L"),
    ]


def staged_outcome(ensemble, values, stages, buy, sell, early):
    """Decision, early bit and record score with the trees exiting stage by stage.

    Within a stage the exit order is free, so the plan keeps every tree of a
    stage off its extreme leaves and the bounds cross a threshold only once the
    whole stage has exited.
    """
    lower = ensemble.lower_sum
    upper = ensemble.upper_sum
    for number, stage in enumerate(stages):
        for index in stage:
            tree = ensemble.trees[index]
            leaf = tree.leaves[tree.exit_leaf(values)]
            lower += leaf - tree.minimum
            upper -= tree.maximum - leaf
        last = number == len(stages) - 1
        if not (early or last):
            continue
        if lower >= buy:
            return BUY, int(not last), lower
        if upper <= sell:
            return SELL, int(not last), upper
        if lower > sell and upper < buy:
            return NONE, int(not last), None
    raise AssertionError("bounds never met at the last exit")


async def staged_run(tb, phases, shape, early, seed):
    rng = random.Random(seed)
    profile = staged_profile(shape, seed, early)
    await phases.serve(profile)
    ensemble = profile.ensemble
    nodes = (1 << shape_depth(shape)) - 1
    count = len(ensemble.trees) - 1
    stages = [list(range(count)), [count]]
    plan = staged_plan(shape, rng)

    bodies = []
    expected = []
    for index, (early_count, late_count, what) in enumerate(plan):
        values = {STAGED_EARLY: EARLY_OFFSET + early_count, STAGED_LATE: LATE_OFFSET + late_count}
        for tree in ensemble.trees[:count]:
            leaf = tree.exit_leaf(values)
            assert 0 < leaf < nodes, f"setup: early tree exits at leaf {leaf}"
        outcome = staged_outcome(ensemble, values, stages, profile.buy, profile.sell, early)
        expected.append((what, values, outcome))
        quote = Quote(KEYS[index % len(KEYS)], fill=values)
        bodies.append(build_body(tb.rng, profile, 0, STAGED_LENGTH, quote, tb.model.feed))
    seqs = await phases.send(bodies)
    return profile, seqs, expected


def staged_check(tb, phases, name, profile, seqs, expected):
    messages = by_seq(tb, seqs)
    logged = phases.logged()
    problems = []
    for seq, (what, values, (decision, early, bound)) in zip(seqs, expected):
        message = messages[seq]
        score = profile.ensemble.score(values)
        label = f"{name}, {what} (seq {seq:#x}, score {score}, B {profile.buy}, S {profile.sell})"
        if (message.decision, message.score) != (decision, score):
            problems.append(f"{label}: model gives decision {message.decision} score "
                            f"{message.score}, the bounds give {decision}")
        trigger = trigger_of(tb, message)
        if decision == NONE:
            if trigger is not None:
                problems.append(f"{label}: trigger {trigger} for decision none")
        elif trigger is None:
            problems.append(f"{label}: no trigger, expected side {decision}")
        elif (trigger.side, trigger.early, trigger.score) != (decision, early, bound):
            problems.append(f"{label}: trigger (side, early, score) "
                            f"{(trigger.side, trigger.early, trigger.score)}, expected "
                            f"{(decision, early, bound)}")
        record = logged.get(seq)
        if record is None:
            problems.append(f"{label}: no log record")
        elif (record.decision, record.early, record.score) != (decision, early, score):
            problems.append(f"{label}: log (decision, early, score) "
                            f"{(record.decision, record.early, record.score)}, expected "
                            f"{(decision, early, score)}")
    return problems


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_bounds_on_thresholds(dut):
    """Scores, L and U exactly on B and S and one away, for every shape with
    early decision on and for 128 trees with it off. L = B and U = S decide
    early with the bound in the record, L = S and U = B do not fix none, and
    a decision taken at the last exit carries the full score with the early
    bit clear."""
    tb = Testbench(dut, seed=2602, watchdog=600_000)
    await tb.start()
    phases = Phases(tb)
    problems = []
    runs = [(0, False), (0, True), (1, True), (2, True), (3, True)]
    for shape, early in runs:
        name = f"shape {shape}, early {'on' if early else 'off'}"
        profile, seqs, expected = await staged_run(tb, phases, shape, early, 2602 + shape)
        await phases.log.collect()
        problems += staged_check(tb, phases, name, profile, seqs, expected)
        tb.log.info("%s: B %d S %d, outcomes %s", name, profile.buy, profile.sell,
                    [outcome for _what, _values, outcome in expected])
    for line in problems:
        tb.board.error(line)
    await phases.finish()


# ============================================================================
# Comparisons at the ends of the 16-bit range
# ============================================================================
def compare_type(code):
    """Features 0 and 1 from two-byte fields, 2 and 3 from eight-byte ones."""
    fields, end = signed_fields(range(2))
    wide, end = signed_fields((2, 3), start=end, width=8)
    return MessageType(code, [key_entry(1)] + fields + wide), end


def extreme_compare_profile():
    """16 trees of depth 7 whose directions read out as the bits of the score.

    Trees 0 to 6 compare feature 0 and trees 7 to 13 feature 1 with each
    extreme threshold, tree 14 feature 2 and tree 15 feature 3. The right
    half of tree i holds 2^i (tree 15 -2^15) and every other leaf 0, so the
    score taken as 16 bits has bit i set when tree i went right.
    """
    rng = random.Random(2603)
    features = list(range(4))
    roots = [(0, threshold) for threshold in EXTREMES] + [(1, threshold) for threshold in EXTREMES]
    roots += [(2, INT16_MAX - 1), (3, INT16_MIN)]
    trees = []
    for index, (feature, threshold) in enumerate(roots):
        right = -(1 << 15) if index == 15 else 1 << index
        low, high = (right, 0) if right < 0 else (0, right)
        tree = half_tree(7, feature, threshold, 0, right, rng, features)
        assert (tree.minimum, tree.maximum) == (low, high)
        trees.append(tree)
    message_type, length = compare_type(0x6C)
    return make_profile(Ensemble(3, trees), [message_type]), roots, length


def extreme_spread_profile(seed):
    """128 trees of depth 4 with every root and node threshold an extreme."""
    rng = random.Random(seed)
    features = list(range(4))
    trees = []
    for index in range(128):
        node_features = [0] + [rng.choice(features) for _ in range(15)]
        node_features[1] = index % 4
        thresholds = [0] + [rng.choice(EXTREMES) for _ in range(15)]
        thresholds[1] = EXTREMES[(index // 4) % len(EXTREMES)]
        leaves = [rng.randint(INT16_MIN, INT16_MAX) for _ in range(16)]
        trees.append(Tree(4, node_features, thresholds, leaves))
    message_type, length = compare_type(0x6D)
    return make_profile(Ensemble(0, trees), [message_type]), length


def wide_value(rng, value):
    """Raw eight-byte value that quantizes to value, saturating at the ends."""
    if value == INT16_MAX:
        return rng.choice([INT16_MAX, 1 << 40, (1 << 63) - 1])
    if value == INT16_MIN:
        return rng.choice([INT16_MIN, -(1 << 40), -(1 << 63)])
    return value


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_compare_extremes(dut):
    """Every extreme feature value against every extreme threshold: a value
    equal to the threshold goes left, 32767 against -32768 goes right, and
    saturated eight-byte fields compare as their limits."""
    tb = Testbench(dut, seed=2603, watchdog=300_000)
    await tb.start()
    rng = random.Random(2603)
    phases = Phases(tb)
    problems = []

    profile, roots, length = extreme_compare_profile()
    await phases.serve(profile)
    bodies = []
    planned = []
    for first in EXTREMES:
        for second in EXTREMES:
            values = {0: first, 1: second, 2: rng.choice(EXTREMES), 3: rng.choice(EXTREMES)}
            fill = {0: first, 1: second, 2: wide_value(rng, values[2]),
                    3: wide_value(rng, values[3])}
            planned.append(values)
            quote = Quote(KEYS[len(bodies) % len(KEYS)], fill=fill)
            bodies.append(build_body(tb.rng, profile, 0, length, quote, tb.model.feed))
    seqs = await phases.send(bodies)
    messages = by_seq(tb, seqs)
    for seq, values in zip(seqs, planned):
        wanted = sum(1 << index for index, (feature, threshold) in enumerate(roots)
                     if values[feature] > threshold)
        message = messages[seq]
        if message.values != values or message.score & 0xFFFF != wanted:
            problems.append(f"seq {seq:#x}: model values {message.values} score "
                            f"{message.score}, expected {values} and directions {wanted:#06x}")
            continue
        trigger = trigger_of(tb, message)
        if trigger is None:
            problems.append(f"seq {seq:#x} values {values}: no trigger")
            continue
        seen = trigger.score & 0xFFFF
        flipped = [roots[index] for index in range(16) if (seen ^ wanted) >> index & 1]
        if flipped:
            problems.append(f"seq {seq:#x} values {values}: (feature, threshold) compared "
                            f"the wrong way: {flipped}")

    profile, length = extreme_spread_profile(2604)
    await phases.serve(profile)
    bodies = []
    for index in range(48):
        values = {feature: rng.choice(EXTREMES) for feature in range(4)}
        fill = {feature: wide_value(rng, value) if feature >= 2 else value
                for feature, value in values.items()}
        quote = Quote(KEYS[index % len(KEYS)], fill=fill)
        bodies.append(build_body(tb.rng, profile, 0, length, quote, tb.model.feed))
    await phases.send(bodies)
    for line in problems:
        tb.board.error(line)
    await phases.finish()


# ============================================================================
# Every leaf of every tree, for every shape
# ============================================================================
LEAF_FEATURES = 8


def every_leaf_profile(shape, seed):
    """Each tree a search tree over one feature with thresholds spread over
    the 16-bit range, so the value picks the leaf and every path runs the
    full depth."""
    rng = random.Random(seed)
    depth = shape_depth(shape)
    nodes = (1 << depth) - 1
    step = LEAF_SPAN // nodes
    thresholds = [INT16_MIN + m * step for m in range(nodes)]
    trees = []
    for index in range(shape_trees(shape)):
        leaves = [rng.randint(INT16_MIN, INT16_MAX) for _ in range(nodes + 1)]
        trees.append(binary_search_tree(depth, index % LEAF_FEATURES, thresholds, leaves))
    fields, end = signed_fields(range(LEAF_FEATURES))
    profile = make_profile(Ensemble(shape, trees), [MessageType(0x6E, [key_entry(1)] + fields)])
    return profile, thresholds, end


def leaf_value(rng, thresholds, leaf):
    """A value that exits at leaf: on threshold leaf, or one above the one below it."""
    nodes = len(thresholds)
    if leaf == nodes:
        return rng.choice([INT16_MAX, thresholds[-1] + 1])
    if leaf == 0:
        return thresholds[0]
    return rng.choice([thresholds[leaf], thresholds[leaf - 1] + 1])


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_every_leaf_every_shape(dut):
    """For each shape, 2^d messages send every tree to every one of its
    leaves, the leftmost (every node left) and the rightmost (every node
    right) included, with values on the thresholds they meet."""
    tb = Testbench(dut, seed=2605, watchdog=600_000)
    await tb.start()
    rng = random.Random(2605)
    phases = Phases(tb)
    problems = []
    for shape in range(4):
        profile, thresholds, length = every_leaf_profile(shape, 2605 + shape)
        await phases.serve(profile)
        leaves = len(thresholds) + 1
        bodies = []
        for index in range(leaves):
            fill = {feature: leaf_value(rng, thresholds, (index + 3 * feature) % leaves)
                    for feature in range(LEAF_FEATURES)}
            quote = Quote(KEYS[index % len(KEYS)], fill=fill)
            bodies.append(build_body(tb.rng, profile, 0, length, quote, tb.model.feed))
        seqs = await phases.send(bodies)
        messages = by_seq(tb, seqs)
        reached = [set() for _ in profile.ensemble.trees]
        for seq in seqs:
            message = messages[seq]
            for index, tree in enumerate(profile.ensemble.trees):
                reached[index].add(tree.exit_leaf(message.values))
            if trigger_of(tb, message) is None:
                problems.append(f"shape {shape}: no trigger for seq {seq:#x}")
        short = [index for index, leaves_seen in enumerate(reached) if len(leaves_seen) != leaves]
        assert not short, f"setup: shape {shape} trees {short[:4]} miss leaves"
        tb.log.info("shape %d: %d messages, every tree reached all %d leaves", shape, len(seqs),
                    leaves)
    for line in problems:
        tb.board.error(line)
    await phases.finish()


# ============================================================================
# A feature that never arrives
# ============================================================================
MISSING_FEATURE = 1
MISSING_AT = 480
MISSING_LENGTH = MISSING_AT + 2
CUT_AT = 300
LANDS_NOTHING = 5


def missing_profile(seed, buy, sell, early):
    """32 trees of depth 6 with the root and its right subtree on feature 0
    and the left subtree on the late feature only."""
    rng = random.Random(seed)
    depth = 6
    trees = []
    for _ in range(shape_trees(2)):
        node_features = [0, 0]
        thresholds = [0, 0]
        for heap in range(2, 1 << depth):
            left = heap >> (heap.bit_length() - 2) == 2
            node_features.append(MISSING_FEATURE if left else 0)
            thresholds.append(rng.randint(-3000, 3000))
        leaves = [rng.randint(-3000, 3000) for _ in range(1 << depth)]
        trees.append(Tree(depth, node_features, thresholds, leaves))
    fields = [field_entry(5, 2, feature=0, signed=True),
              field_entry(MISSING_AT, 2, feature=MISSING_FEATURE, signed=True)]
    profile = make_profile(Ensemble(2, trees), [MessageType(0x6F, [key_entry(1)] + fields)],
                           buy=buy, sell=sell)
    profile.early = early
    return profile


def missing_body(tb, profile, key, right):
    root = tb.rng.randint(1, 3000) if right else tb.rng.choice([0, tb.rng.randint(-3000, -1)])
    fill = {0: root, MISSING_FEATURE: tb.rng.randint(-3000, 3000)}
    return build_body(tb.rng, profile, 0, MISSING_LENGTH, Quote(key, fill=fill), tb.model.feed)


def byte_cycle(tb, message, byte):
    """Receive cycle that carries body byte byte of a message."""
    result, timing = tb.board.frames[message.stamp & STAMP_MASK]
    frame_byte = len(PREAMBLE) + result.payload_at + message.body_at + byte
    return timing.start_cycle + (timing.lane + frame_byte) // 8


async def missing_run(tb, phases, profile):
    """Good frames with both root directions, then frames whose last message
    is cut before the late feature or right after its key."""
    rx = tb.model.rx
    cuts = []
    first = phases.seq
    for right in (True, False):
        bodies = [missing_body(tb, profile, KEYS[0], True),
                  missing_body(tb, profile, KEYS[1], right)]
        tb.send(tb.datagram(phases.seq, bodies))
        phases.seq += 2
    for right, received in ((True, CUT_AT), (False, CUT_AT), (True, LANDS_NOTHING),
                            (True, CUT_AT)):
        bodies = [missing_body(tb, profile, KEYS[2], True),
                  missing_body(tb, profile, KEYS[3], right)]
        frame = with_fcs(udp_frame(build_payload(phases.seq, bodies, tb.model.feed), rx))
        tb.send(truncated(frame, MISSING_LENGTH - received + 4))
        cuts.append((phases.seq + 1, right, received))
        phases.seq += 2
    await phases.send([missing_body(tb, profile, KEYS[0], True)])
    return first, cuts


def missing_check(tb, phases, name, first, cuts, side):
    """The right-rooted message cut before the late feature is decided on its
    full score; the others land no exit and stay undecided."""
    problems = []
    messages = by_seq(tb, range(first, phases.seq))
    logged = phases.logged()
    for seq, right, received in cuts:
        message = messages[seq]
        label = (f"{name}, root {'right' if right else 'left'}, {received} body bytes "
                 f"(seq {seq:#x})")
        if message.cut_byte != received or not message.aborted:
            problems.append(f"{label}: setup, model cut at {message.cut_byte}")
            continue
        trigger = trigger_of(tb, message)
        entry = tb.board.triggers.get(message.key)
        if right and received == CUT_AT:
            if message.full_byte is None or message.decision != side:
                problems.append(f"{label}: setup, model {message}")
            if trigger is None:
                problems.append(f"{label}: no trigger, expected side {side} on score "
                                f"{message.score}")
            elif trigger.side != side:
                problems.append(f"{label}: trigger side {trigger.side}, expected {side}")
            elif entry.closed is None or entry.closed.kind != p.OFG_REC_CANCEL:
                problems.append(f"{label}: trigger not cancelled: {entry.closed}")
            wanted = (side, 1, message.score)
        else:
            if trigger is not None:
                problems.append(f"{label}: trigger {trigger} for a message none of whose "
                                "trees can exit")
            wanted = (NONE, 1, 0)
        record = logged.get(seq)
        if record is None:
            problems.append(f"{label}: no log record")
        elif (record.decision, record.abort, record.score) != wanted:
            problems.append(f"{label}: log (decision, abort, score) "
                            f"{(record.decision, record.abort, record.score)}, expected {wanted}")
    return problems


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_missing_feature(dut):
    """A right-going root removes the left subtree, the only one that uses the
    late feature. A message cut before that feature still resolves every tree
    and is decided on its full score, ahead of its abort, and a right-rooted
    message of a good frame triggers before the late feature's word arrives.
    A left-rooted message cut the same way, and one cut right after its key,
    land no exit, so they are never decided, also when early decision is on
    and the starting bounds already fix buy."""
    tb = Testbench(dut, seed=2606, watchdog=500_000)
    await tb.start()
    phases = Phases(tb)
    problems = []

    runs = [(BUY_ALWAYS, SELL_NEVER, False, BUY, "early off"),
            (BUY_ALWAYS, SELL_NEVER, True, BUY, "early on, bounds fix buy"),
            (THRESHOLD_MAX, THRESHOLD_MAX - 1, True, SELL, "early on, bounds fix sell")]
    for buy, sell, early, side, name in runs:
        profile = missing_profile(2606, buy, sell, early)
        await phases.serve(profile)
        first, cuts = await missing_run(tb, phases, profile)
        await phases.log.collect()
        problems += missing_check(tb, phases, name, first, cuts, side)

        # right-rooted messages of the good frames resolve without the late feature
        for message in by_seq(tb, range(first, first + 4)).values():
            trigger = trigger_of(tb, message)
            if message.values.get(0, 0) <= 0:
                continue
            late = byte_cycle(tb, message, MISSING_AT + 1)
            if trigger is None or trigger.valid_cycle >= late:
                problems.append(f"{name}, seq {message.seq:#x}: trigger {trigger} not ahead of "
                                f"the late feature's word at cycle {late}")
    for line in problems:
        tb.board.error(line)
    await phases.finish()


# ============================================================================
# Decisive features in one receive data item and in two
# ============================================================================
ITEM_BYTES = 8

# signs of (A, B, D) per message of a datagram
ITEM_SIGNS = [(1, 0, 1), (-1, 0, -1), (1, 1, 0), (-1, -1, 0), (0, 1, 1), (1, -1, 0), (1, 1, 1),
              (-1, 1, 1)]


def item_of(message, byte):
    """Data item that carries body byte byte; item j holds payload bytes 8j to 8j + 7."""
    return (message.body_at + byte) // ITEM_BYTES


def cycle_splits(trees):
    """Every split of trees into nonempty cycles, in every order."""
    if not trees:
        yield []
        return
    for size in range(1, len(trees) + 1):
        for first in itertools.combinations(range(len(trees)), size):
            rest = [tree for index, tree in enumerate(trees) if index not in first]
            for tail in cycle_splits(rest):
                yield [[trees[index] for index in first]] + tail


def item_outcomes(profile, message, layout, values):
    """Every (decision, early, record score) the evaluation rules allow.

    The decisive trees exit in the order of the data items of their fields,
    and the trees of one item in one cycle or over several, in any order.
    The trees whose leaves are all 0 move no bound and land with the first
    beat, so none of them is the last exit.
    """
    ensemble = profile.ensemble
    _name, a_last, b_last, d_last = layout
    lasts = {ITEM_A: a_last, ITEM_B: b_last, ITEM_D: d_last}
    by_item = {}
    for feature, index in ITEM_TREES.items():
        by_item.setdefault(item_of(message, lasts[feature]), []).append(ensemble.trees[index])
    orders = [[]]
    for item in sorted(by_item):
        orders = [order + split for order in orders for split in cycle_splits(by_item[item])]

    values = {**values, ITEM_FILLER: 0}
    score = ensemble.score(values)
    outcomes = set()
    for order in orders:
        lower = ensemble.lower_sum
        upper = ensemble.upper_sum
        for number, cycle in enumerate(order):
            for tree in cycle:
                leaf = tree.leaves[tree.exit_leaf(values)]
                lower += leaf - tree.minimum
                upper -= tree.maximum - leaf
            if number == len(order) - 1:
                outcomes.add((decide(score, profile.buy, profile.sell), 0, score))
            elif lower >= profile.buy:
                outcomes.add((BUY, 1, lower))
            elif upper <= profile.sell:
                outcomes.add((SELL, 1, upper))
            elif lower > profile.sell and upper < profile.buy:
                outcomes.add((NONE, 1, None))
            else:
                continue
            break
    return outcomes, score


def item_check(tb, profile, message, layout, values, record):
    """The model's early bit bounds and the design's trigger and log record
    against the outcomes the rules allow."""
    outcomes, score = item_outcomes(profile, message, layout, values)
    decisions = {decision for decision, _early, _bound in outcomes}
    earlies = {early for _decision, early, _bound in outcomes}
    (decision,) = decisions
    must, may = early_bounds(message)
    problems = []

    if (message.decision, message.score) != (decision, score):
        problems.append(f"model decision {message.decision} score {message.score}, the rules "
                        f"give {decision} on {score}")
    if must != (earlies == {1}) or (1 in earlies and not may):
        problems.append(f"model early bit (must, may) {(must, may)}, the rules allow {earlies}")
    if must and message.early_bound not in {bound for _decision, _early, bound in outcomes}:
        problems.append(f"model bound {message.early_bound}, the rules allow "
                        f"{sorted(outcomes, key=str)}")

    trigger = trigger_of(tb, message)
    if decision == NONE:
        if trigger is not None:
            problems.append(f"trigger {trigger} for decision none")
    elif trigger is None:
        problems.append(f"no trigger, expected side {decision}")
    elif (trigger.side, trigger.early, trigger.score) not in outcomes:
        problems.append(f"trigger (side, early, score) "
                        f"{(trigger.side, trigger.early, trigger.score)}, allowed "
                        f"{sorted(outcomes, key=str)}")
    if record is None:
        problems.append("no log record")
    elif (record.decision, record.early, record.score) not in \
            {(decision, early, score) for early in earlies}:
        problems.append(f"log (decision, early, score) "
                        f"{(record.decision, record.early, record.score)}, allowed early "
                        f"{sorted(earlies)} with {(decision, score)}")
    return problems


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_decisive_features_by_item(dut):
    """Three decisive trees on fields A, B and D. A and B end in one data item
    of the payload or in two, within one XGMII word or across two, with D
    ahead of them or behind, in frames started in lane 0 and in lane 4. A
    decision fixed by A while B shares its item may be taken with B's exit,
    where it is not early, and one fixed with B an item later is early and
    carries the bound after A's item. Every trigger and log record must be
    one that the rules allow, and the model's early bit bounds must match
    those rules."""
    tb = Testbench(dut, seed=2608, watchdog=500_000)
    await tb.start()
    phases = Phases(tb)
    profile = item_profile()
    await phases.serve(profile)

    layouts = item_layouts()
    planned = {}
    for lane4 in (False, True):
        for index, layout in enumerate(layouts):
            bodies = []
            for number, signs in enumerate(ITEM_SIGNS):
                values = {feature: sign * ITEM_VALUE
                          for feature, sign in zip((ITEM_A, ITEM_B, ITEM_D), signs)}
                quote = Quote(KEYS[number % len(KEYS)], fill=values)
                bodies.append(build_body(tb.rng, profile, index, ITEM_LENGTH, quote,
                                         tb.model.feed))
                planned[phases.seq + number] = (layout, values, 4 if lane4 else 0)
            # the source picks lane 4 by itself after a short gap, so frames go one at a time
            while not tb.xgmii.empty() or tb.xgmii.active:
                await RisingEdge(tb.dut.clk)
            await RisingEdge(tb.dut.clk)
            tb.send(tb.datagram(phases.seq, bodies), lane4=lane4)
            phases.seq += len(bodies)
    await tb.drain(100)
    await tb.check_deferred()
    await phases.log.collect()

    messages = by_seq(tb, planned)
    logged = phases.logged()
    problems = []
    seen = {}
    for seq, (layout, values, lane) in planned.items():
        message = messages[seq]
        timing = tb.board.frames[message.stamp & STAMP_MASK][1]
        signs = tuple(values[feature] // ITEM_VALUE for feature in (ITEM_A, ITEM_B, ITEM_D))
        label = f"{layout[0]}, lane {lane}, signs of (A, B, D) {signs} (seq {seq:#x})"
        if timing.lane != lane:
            problems.append(f"{label}: setup, frame started in lane {timing.lane}")
        for line in item_check(tb, profile, message, layout, values, logged.get(seq)):
            problems.append(f"{label}: {line}")
        trigger = trigger_of(tb, message)
        outcome = (trigger.early, trigger.score) if trigger else None
        seen.setdefault((layout[0], lane), []).append(outcome)
    for (name, lane), outcomes in seen.items():
        tb.log.info("%s, lane %d: (early, score) %s", name, lane, outcomes)
    for line in problems:
        tb.board.error(line)
    await phases.finish()
