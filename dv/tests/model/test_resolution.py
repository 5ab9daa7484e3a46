# ============================================================================
# test_resolution.py
# Resolution rule, bounds and early decision
# ============================================================================

import random

import pytest

from ofgmodel import params as p
from ofgmodel.engine import Engine
from ofgmodel.ensemble import (decide, early_decision_step, resolution_by_alive_vector,
                               resolution_steps)
from ofgmodel.feed import Quote, build_body, build_payload
from ofgmodel.frames import udp_frame, with_fcs
from ofgmodel.image import build_image
from ofgmodel.profiles import (ITEM_A, ITEM_B, ITEM_D, ITEM_LENGTH, ITEM_VALUE, item_layouts,
                               item_profile, standard_profile)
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
# Early bit stepped per receive data item
# ----------------------------------------------------------------------------
UP, DOWN = ITEM_VALUE, -ITEM_VALUE

# (A, B, D), then (must, may, bound) for A and B in one item and in two
ITEM_CASES = {
    "D first": [
        ((UP, 0, UP), (False, True, None), (True, True, 1000)),
        ((DOWN, 0, DOWN), (False, True, None), (True, True, -1000)),
        ((UP, UP, UP), (False, True, None), (True, True, 1000)),
        ((UP, UP, 0), (False, True, None), (False, True, None)),
    ],
    "D last": [
        ((UP, UP, 0), (True, True, 1000), (True, True, 1000)),
        ((DOWN, DOWN, UP), (True, True, -1000), (True, True, -1000)),
        ((UP, 0, UP), (False, True, None), (False, True, None)),
        ((UP, DOWN, 0), (False, True, None), (False, True, None)),
    ],
}


def test_early_bit_steps_per_data_item():
    """A decision fixed by A while B, in the same data item, exits last may
    carry the early bit or not. With B one item later it must carry it, and
    the record bound is taken after every exit of A's item."""
    profile = item_profile()
    engine = Engine()
    image, _placement = build_image(profile)
    assert engine.load(0, image) == p.OFG_ST_OK
    engine.commit(0, tag=1, force=True)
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
