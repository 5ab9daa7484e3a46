# ============================================================================
# test_resolution.py
# Resolution rule, bounds and early decision
# ============================================================================

import random

import pytest

from ofgmodel import params as p
from ofgmodel.engine import Engine
from ofgmodel.ensemble import (Ensemble, Tree, decide, early_decision_step,
                               resolution_by_alive_vector, resolution_steps)
from ofgmodel.feed import Quote, build_body, build_payload
from ofgmodel.frames import udp_frame, with_fcs
from ofgmodel.image import build_image
from ofgmodel.profile import (ROLE_KEY, MessageType, Profile, constant_entry, derived_entry,
                              field_entry)
from ofgmodel.profiles import (ITEM_A, ITEM_B, ITEM_D, ITEM_LENGTH, ITEM_VALUE, KEY_FEATURE,
                               item_layouts, item_profile, standard_profile)
from ofgmodel.stats import early_bounds
from ofgmodel.vectors import message_vectors


@pytest.mark.parametrize("shape", [0, 1, 2, 3])
def test_alive_vector_rule_matches_path_rule(shape):
    rng = random.Random(shape)
    profile = standard_profile(shape, seed=40 + shape)
    ensemble = profile.ensemble
    for vector in message_vectors(profile, rng, 12):
        values = dict(enumerate(vector))
        used = sorted(ensemble.used_features())
        rng.shuffle(used)
        arrival = {feature: step for step, feature in enumerate(used)}
        steps = resolution_steps(ensemble, values, arrival)
        for tree, resolved_at in zip(ensemble.trees[:24], steps):
            for step in range(len(used)):
                evaluated = {heap for heap in range(1, 1 << tree.depth)
                             if arrival[tree.features[heap]] <= step}
                leaf = resolution_by_alive_vector(tree, values, evaluated)
                if step < resolved_at:
                    assert leaf is None
                else:
                    assert leaf == tree.exit_leaf(values)


@pytest.mark.parametrize("shape", [0, 3])
def test_early_decision_agrees_with_score(shape):
    rng = random.Random(90 + shape)
    profile = standard_profile(shape, seed=5 + shape, early=True)
    ensemble = profile.ensemble
    for vector in message_vectors(profile, rng, 200):
        values = dict(enumerate(vector))
        used = sorted(ensemble.used_features())
        rng.shuffle(used)
        arrival = {feature: step for step, feature in enumerate(used)}
        steps = resolution_steps(ensemble, values, arrival)
        step, decision = early_decision_step(ensemble, values, steps, profile.buy, profile.sell)
        assert decision == decide(ensemble.score(values), profile.buy, profile.sell)
        assert step <= max(steps)


def test_low_buy_threshold_decides_at_start():
    profile = standard_profile(1, seed=12, buy=-(1 << 23) + 1, sell=-(1 << 23))
    values = {feature: 0 for feature in range(64)}
    steps = resolution_steps(profile.ensemble, values, {feature: 3 for feature in range(64)})
    assert early_decision_step(profile.ensemble, values, steps, profile.buy, profile.sell) == (-1, 1)


def test_root_decides_before_late_features():
    profile = standard_profile(0, seed=8)
    tree = profile.ensemble.trees[0]
    values = {feature: 0 for feature in range(64)}
    values[tree.features[1]] = 32767
    nodes, _leaf = tree.path(values)
    late = [feature for feature in range(64) if feature not in {tree.features[h] for h in nodes}]
    arrival = {feature: (100 if feature in late else 0) for feature in range(64)}
    (step,) = resolution_steps(type(profile.ensemble)(0, [tree]), values, arrival)
    assert step == 0


# ----------------------------------------------------------------------------
# Early bit from landing and exit cycles
# ----------------------------------------------------------------------------
UP, DOWN = ITEM_VALUE, -ITEM_VALUE
OPEN = (False, True, None)
NOT_EARLY = (False, False, None)

# (A, B, D), then (must, may, bound) for A and B in one item and in two. With D
# first, the filler trees of the first beat spread over up to four cycles in
# an order the interface does not give, so they may still exit after A and B
# when those share a cycle. With D last, D alone exits last.
ITEM_CASES = {
    "D first": [
        ((UP, 0, UP), OPEN, (True, True, 1000)),
        ((DOWN, 0, DOWN), OPEN, (True, True, -1000)),
        ((UP, UP, UP), OPEN, (True, True, 1000)),
        ((UP, UP, 0), OPEN, OPEN),
    ],
    "D last": [
        ((UP, UP, 0), (True, True, 1000), (True, True, 1000)),
        ((DOWN, DOWN, UP), (True, True, -1000), (True, True, -1000)),
        ((UP, 0, UP), NOT_EARLY, NOT_EARLY),
        ((UP, DOWN, 0), NOT_EARLY, NOT_EARLY),
    ],
}


def loaded_engine(profile):
    engine = Engine()
    image, _placement = build_image(profile)
    assert engine.load(0, image) == p.OFG_ST_OK
    engine.commit(0, tag=1, force=True)
    return engine


def one_message(engine, profile, type_index, length, fill, rng):
    body = build_body(rng, profile, type_index, length, Quote(0x10, fill=fill), engine.feed)
    payload = build_payload(1, [body], engine.feed)
    (message,) = engine.frame(with_fcs(udp_frame(payload, engine.rx)), stamp=1).messages
    return message


def test_early_bit_by_cycle_around_items():
    """A decision fixed only by the exit of D, last and alone, is not early,
    also when A and B share a data item. A decision fixed by A with B one
    item later is early and carries the bound after A."""
    profile = item_profile()
    engine = loaded_engine(profile)
    rng = random.Random(77)
    for index, (name, _a_last, _b_last, _d_last) in enumerate(item_layouts()):
        cases = ITEM_CASES[name.split(", ")[-1]]
        bodies = []
        for values, _one, _two in cases:
            fill = dict(zip((ITEM_A, ITEM_B, ITEM_D), values))
            bodies.append(build_body(rng, profile, index, ITEM_LENGTH, Quote(0x10, fill=fill),
                                     engine.feed))
        payload = build_payload(100 * index, bodies, engine.feed)
        result = engine.frame(with_fcs(udp_frame(payload, engine.rx)), stamp=index)
        for message, (values, one, two) in zip(result.messages, cases):
            must, may, bound = one if name.startswith("one item") else two
            assert (message.body_at + 6) % 8 == 0, name
            assert early_bounds(message) == (must, may), (name, values)
            assert message.decision == decide(message.score, profile.buy, profile.sell)
            if must:
                assert message.early_bound == bound, (name, values, message.early_bound)


# Shape 0 with every tree on the filler constant except those listed. Message
# bodies start at payload byte 18, so body byte b is in data item (18 + b) // 8,
# and the type byte is in item 2.
FILLER = 3
NODES = 16
BODY_LENGTH = 128


def rooted_tree(root, right):
    """Root on one feature, every other node on the filler, which goes left."""
    leaves = [0] * (NODES // 2) + [right] * (NODES // 2)
    return Tree(4, [0, root] + [FILLER] * (NODES - 2), [0] * NODES, leaves)


def solid_tree(feature, right, threshold=0):
    leaves = [0] * (NODES // 2) + [right] * (NODES // 2)
    return Tree(4, [0] + [feature] * (NODES - 1), [0] + [threshold] * (NODES - 1), leaves)


def shape0_profile(special, entries, buy):
    trees = [Tree(4, [0] + [FILLER] * (NODES - 1), [0] * NODES, [0] * NODES)
             for _ in range(128)]
    for index, tree in special.items():
        trees[index] = tree
    key = field_entry(1, 4, feature=KEY_FEATURE, land=False, role=ROLE_KEY)
    types = [MessageType(0x61 + index, [key, constant_entry(0, FILLER)] + list(fields))
             for index, fields in enumerate(entries)]
    return Profile(ensemble=Ensemble(0, trees), types=types + [None] * (16 - len(types)),
                   buy=buy, sell=-1, early=True)


def test_decision_held_in_leaf_memory():
    """The eight trees of group 0 resolve on X in data item 12, and trees 0
    and 6 decide buy together. Tree 6 is the fourth exit of its leaf memory,
    three cycles after tree 0. A zero-leaf tree on Z exits in the same cycle
    when Z is three items after X, so the decision is taken at the last exit
    and is not early, although X is in an earlier item than Z. With Z four
    items on it is early, with the bound after trees 0 and 6."""
    x_feature, z_feature = 0, 1
    special = {tree: rooted_tree(x_feature, 600 if tree in (0, 6) else 0) for tree in range(8)}
    special[8] = rooted_tree(z_feature, 0)
    x_field = field_entry(84, 2, feature=x_feature, signed=True)
    z_fields = [field_entry(108, 2, feature=z_feature, signed=True),
                field_entry(116, 2, feature=z_feature, signed=True)]
    profile = shape0_profile(special, [[x_field, z] for z in z_fields], buy=1000)
    engine = loaded_engine(profile)
    rng = random.Random(5)
    for type_index, expected in ((0, (False, False)), (1, (True, True))):
        message = one_message(engine, profile, type_index, BODY_LENGTH,
                              {x_feature: 100, z_feature: 100}, rng)
        assert [(18 + entry.last_byte) // 8 for entry in profile.types[type_index].entries[2:]] \
            == [12, 15 + type_index]
        assert message.decision == 1
        assert early_bounds(message) == expected, type_index
        if expected[0]:
            assert message.early_bound == 1200


def test_derived_feature_exits_last():
    """D is derived from the key in data item 7 and lands three cycles after
    it, behind Y of item 8, so the decision that D alone fixes is taken at the
    last exit. With Y in item 11, D exits first and the decision is early."""
    d_feature, y_feature = 1, 2
    special = {8: solid_tree(d_feature, 1000, threshold=-1), 16: solid_tree(y_feature, 0)}
    key = field_entry(40, 4, feature=KEY_FEATURE, land=False, role=ROLE_KEY)
    types = []
    for index, y_last in enumerate((47, 70)):
        y_field = field_entry(y_last, 1, feature=y_feature, signed=True)
        types.append(MessageType(0x71 + index, [key, y_field, derived_entry(0, d_feature),
                                                constant_entry(0, FILLER)]))
    profile = shape0_profile(special, [], buy=1000)
    profile.types = types + [None] * (16 - len(types))
    engine = loaded_engine(profile)
    rng = random.Random(6)
    for type_index, expected in ((0, (False, False)), (1, (True, True))):
        message = one_message(engine, profile, type_index, BODY_LENGTH, {y_feature: 5}, rng)
        key_entry, y_entry = profile.types[type_index].entries[:2]
        assert [(18 + entry.last_byte) // 8 for entry in (key_entry, y_entry)] == \
            [7, (8, 11)[type_index]]
        assert message.decision == 1
        assert early_bounds(message) == expected, type_index


# ----------------------------------------------------------------------------
# Fields and derived features landing in one cycle
# ----------------------------------------------------------------------------
# Group 0 holds a solid tree on derived feature D (tree 0) and one on field Y
# (tree 1), the filler trees between or after them. The key closes item 7,
# and D lands three cycles after the key, in the cycle of Y from item 10.
# With D, filler, Y the runs of D and Y meet on lanes 9 to 14, where Y takes
# the first cycle, and tree 1 exits one cycle ahead of tree 0. With D, Y,
# filler they share no lane and exit together.
D_FEATURE, Y_FEATURE, Z_FEATURE = 1, 2, 4
SHARED = [D_FEATURE, FILLER, Y_FEATURE]
APART = [D_FEATURE, Y_FEATURE, FILLER]


def lane_profile(leaves, second_field=False):
    """Trees 0 and 1 on D and Y with right leaves from leaves, and a type
    with the key, Y, D and the filler. With second_field, tree 0 is on Z,
    a second field of Y's item, instead of D."""
    first = Z_FEATURE if second_field else D_FEATURE
    special = {0: solid_tree(first, leaves[0], threshold=-1),
               1: solid_tree(Y_FEATURE, leaves[1], threshold=-1)}
    entries = [field_entry(40, 4, feature=KEY_FEATURE, land=False, role=ROLE_KEY)]
    if second_field:
        entries.append(field_entry(62, 1, feature=Z_FEATURE, signed=True))
    entries += [field_entry(63, 1, feature=Y_FEATURE, signed=True), derived_entry(0, D_FEATURE),
                constant_entry(0, FILLER)]
    profile = shape0_profile(special, [], buy=1000)
    profile.types = [MessageType(0x75, entries)] + [None] * 15
    return profile


def lane_message(profile, order, seed):
    engine = Engine()
    image, _placement = build_image(profile, order=order)
    assert engine.load(0, image) == p.OFG_ST_OK
    engine.commit(0, tag=1, force=True)
    fill = {Y_FEATURE: 5, Z_FEATURE: 5}
    return one_message(engine, profile, 0, BODY_LENGTH, fill, random.Random(seed))


@pytest.mark.parametrize("leaves, expected", [
    ((0, 1000), (True, True)),
    ((1000, 0), (False, False)),
], ids=["field decides", "derived decides"])
def test_fields_ahead_of_derived_in_shared_lanes(leaves, expected):
    """Y goes ahead of D on the lanes they share, so a decision fixed by Y
    is early and one fixed by D is taken at the last exit."""
    profile = lane_profile(leaves)
    message = lane_message(profile, SHARED, seed=21)
    assert message.decision == 1
    assert early_bounds(message) == expected
    landed = message.outcome.landings
    assert landed[D_FEATURE] == landed[Y_FEATURE]
    exits = message.outcome.exits
    assert exits[1][1] + 1 == exits[0][0] == exits[0][1]
    if expected[0]:
        assert message.early_bound == 1000


@pytest.mark.parametrize("leaves", [(0, 1000), (1000, 0)],
                         ids=["field decides", "derived decides"])
def test_lane_order_without_shared_lanes(leaves):
    """D and Y in lanes of their own exit together, so the decision is
    taken at the last exit whichever tree fixes it."""
    message = lane_message(lane_profile(leaves), APART, seed=22)
    assert message.decision == 1
    assert early_bounds(message) == (False, False)
    exits = message.outcome.exits
    assert exits[0] == exits[1] and exits[0][0] == exits[0][1]


def test_fields_of_one_landing_keep_open_order():
    """Y and Z land in one beat of one message and meet on shared lanes.
    Their order is not given, so a decision fixed by Y may be early."""
    profile = lane_profile((0, 1000), second_field=True)
    message = lane_message(profile, [Z_FEATURE, FILLER, Y_FEATURE], seed=23)
    assert message.decision == 1
    assert early_bounds(message) == OPEN[:2]
