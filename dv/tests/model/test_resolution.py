# ============================================================================
# test_resolution.py
# Resolution rule, bounds and early decision
# ============================================================================

import random

import pytest

from ofgmodel.ensemble import (decide, early_decision_step, resolution_by_alive_vector,
                               resolution_steps)
from ofgmodel.profiles import standard_profile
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
