# ============================================================================
# tbx_profiles.py
# Hand-built templates, probe ensembles and placements
# ============================================================================

import random

from ofgmodel.ensemble import (GROUP_LANES, GROUPS, INT16_MAX, INT16_MIN, Ensemble, Tree,
                               random_ensemble, shape_depth, shape_group_nodes, shape_trees,
                               shape_trees_per_group)
from ofgmodel.image import Placement, group_records
from ofgmodel.profile import (FEATURES, ROLE_KEY, MessageType, Profile, constant_entry,
                              derived_entry, field_entry)
from ofgmodel.profiles import BUY_ALWAYS, KEY_FEATURE, SELL_NEVER, all_buy_profile

KEY_WIDTH = 4


# ----------------------------------------------------------------------------
# Templates
# ----------------------------------------------------------------------------
def tiled_fields(start, specs):
    """Field entries laid end to end from body offset start.

    Each spec is a dict with width and feature, and optionally signed, little,
    role and land.
    """
    entries = []
    position = start
    for spec in specs:
        entries.append(field_entry(position, spec["width"], feature=spec.get("feature", 0),
                                   land=spec.get("land", True), role=spec.get("role", 0),
                                   signed=spec.get("signed", False),
                                   little=spec.get("little", False)))
        position += spec["width"]
    return entries, position


def key_entry(offset):
    return field_entry(offset, KEY_WIDTH, feature=KEY_FEATURE, land=False, role=ROLE_KEY)


def make_profile(ensemble, types, quantizers=None, buy=BUY_ALWAYS, sell=SELL_NEVER, ewma_k=3):
    types = list(types) + [None] * (16 - len(types))
    quantizers = list(quantizers) if quantizers else [(0, 0)] * FEATURES
    return Profile(ensemble=ensemble, types=types, quantizers=quantizers, buy=buy, sell=sell,
                   ewma_k=ewma_k)


def with_ensemble(profile, ensemble, buy=None, sell=None):
    return Profile(ensemble=ensemble, types=list(profile.types),
                   quantizers=list(profile.quantizers),
                   buy=profile.buy if buy is None else buy,
                   sell=profile.sell if sell is None else sell,
                   early=profile.early, ewma_k=profile.ewma_k)


def twin_profiles(shape, seed, **options):
    """Two all-buy profiles with the same templates and different trees."""
    first = all_buy_profile(shape, seed=seed, **options)
    features = sorted(first.ensemble.used_features())
    return first, with_ensemble(first, random_ensemble(shape, seed + 1000, features))


def landed_features(message_type):
    return sorted({entry.feature for entry in message_type.entries
                   if entry.kind in (2, 3) or (entry.kind == 1 and entry.land)})


def tiny_types(type_offset=0, code=0x61, derived=(0, 1, 2), constant=(123, 3)):
    """Body of the type byte and a key only, with derived features and a constant."""
    entries = [key_entry(type_offset + 1)]
    for select in derived:
        entries.append(derived_entry(select, select))
    entries.append(constant_entry(constant[0], constant[1]))
    return MessageType(code, entries)


# ----------------------------------------------------------------------------
# Ensembles
# ----------------------------------------------------------------------------
def binary_search_tree(depth, feature, thresholds, leaves):
    """Tree whose nodes all test one feature, thresholds in order.

    The exit leaf is the number of thresholds below the value, so a value v
    is pinned exactly when both v - 1 and v are thresholds.
    """
    nodes = (1 << depth) - 1
    ordered = sorted(thresholds)[:nodes]
    heap_thresholds = [0] * (1 << depth)
    order = []

    def walk(heap):
        if heap >= (1 << depth):
            return
        walk(2 * heap)
        order.append(heap)
        walk(2 * heap + 1)
    walk(1)
    for heap, threshold in zip(order, ordered):
        heap_thresholds[heap] = threshold
    features = [0] + [feature] * nodes
    return Tree(depth, features, heap_thresholds, list(leaves))


def probe_ensemble(shape, seed, values_by_feature):
    """Ensemble that pins every listed feature value through the score.

    Trees are shared out over the features round robin. Each tree takes up to
    (nodes - 1) / 2 values of its feature as threshold pairs (v - 1, v); spare
    thresholds are random.
    """
    rng = random.Random(seed)
    depth = shape_depth(shape)
    nodes = (1 << depth) - 1
    features = sorted(values_by_feature)
    count = shape_trees(shape)
    per_tree = nodes // 2
    owners = {feature: [] for feature in features}
    for index in range(count):
        owners[features[index % len(features)]].append(index)

    trees = [None] * count
    for feature in features:
        values = sorted(set(values_by_feature[feature]))
        rng.shuffle(values)
        trees_of_feature = owners[feature]
        capacity = per_tree * len(trees_of_feature)
        if len(values) > capacity:
            raise ValueError(f"feature {feature}: {len(values)} values, room for {capacity}")
        for position, index in enumerate(trees_of_feature):
            chosen = values[position::len(trees_of_feature)]
            thresholds = []
            for value in chosen:
                if value > INT16_MIN:
                    thresholds.append(value - 1)
                thresholds.append(value)
            while len(thresholds) < nodes:
                thresholds.append(rng.randint(INT16_MIN, INT16_MAX))
            leaves = rng.sample(range(-4000, 4000), 1 << depth)
            trees[index] = binary_search_tree(depth, feature, thresholds, leaves)
    return Ensemble(shape, trees)


# ----------------------------------------------------------------------------
# Placements
# ----------------------------------------------------------------------------
def stacked_placement(ensemble, stacked, fillers, lane=0):
    """Lists in which the single record of each stacked feature sits on one lane.

    Every stacked feature drives one node per group. Its records go to list
    indices lane, lane + 32, lane + 64 and so on, and the filler features'
    runs fill the gaps between them, in the order given. The filler counts of
    each group must tile the gaps exactly.
    """
    placement = Placement()
    count = shape_group_nodes(ensemble.shape)
    for group in range(GROUPS):
        by_feature = group_records(ensemble, group)
        marks = [lane + GROUP_LANES * index for index in range(len(stacked))]
        queue = list(fillers)
        records = []
        for feature in fillers + stacked:
            if feature not in by_feature:
                raise ValueError(f"feature {feature} has no node in group {group}")
        while len(records) < count:
            index = len(records)
            if index in marks:
                feature = stacked[marks.index(index)]
            else:
                feature = queue.pop(0)
            run = by_feature[feature]
            if index not in marks:
                limit = min([mark for mark in marks if mark > index] + [count])
                if index + len(run) > limit:
                    raise ValueError(f"group {group}: run of {feature} crosses a mark")
            elif len(run) != 1:
                raise ValueError(f"stacked feature {feature} drives {len(run)} nodes in {group}")
            placement.directory[(feature, group)] = (index, len(run))
            records += [(feature, position, threshold) for position, threshold in run]
        placement.lists[group] = records
    return placement


def gap_counts(shape, stacked, lane=0):
    """Filler run lengths, two per gap, that tile the lists around the stacked records."""
    count = shape_group_nodes(shape)
    marks = [lane + GROUP_LANES * index for index in range(stacked)]
    edges = [0] + [edge for mark in marks for edge in (mark, mark + 1)] + [count]
    lengths = []
    for start, end in zip(edges[::2], edges[1::2]):
        gap = end - start
        if gap:
            lengths += [length for length in ((gap + 1) // 2, gap // 2) if length]
    return lengths


def spread_ensemble(shape, seed, features, nodes_per_feature=4):
    """Trees in which every feature drives at most nodes_per_feature nodes per group."""
    rng = random.Random(seed)
    depth = shape_depth(shape)
    per_group = shape_trees_per_group(shape)
    trees = []
    for _group in range(GROUPS):
        pool = []
        for feature in features:
            pool += [feature] * nodes_per_feature
        rng.shuffle(pool)
        for _tree in range(per_group):
            node_features = [0] + [pool.pop() for _ in range((1 << depth) - 1)]
            thresholds = [0] + [rng.randint(-100, 100) for _ in range((1 << depth) - 1)]
            leaves = [rng.randint(-1000, 1000) for _ in range(1 << depth)]
            trees.append(Tree(depth, node_features, thresholds, leaves))
    return Ensemble(shape, trees)


# ----------------------------------------------------------------------------
# Standard layout with the type byte elsewhere
# ----------------------------------------------------------------------------
def offset_profile(shape, seed, type_offset, length=32, types=3, ewma_k=3):
    """Like the standard profile, with the type byte at body offset type_offset."""
    from ofgmodel.profiles import _quantizers, random_template

    rng = random.Random(seed)
    fields = list(range(8))
    derived = [(select, 8 + select) for select in range(6)]
    constants = [(rng.randint(-300, 300), 14)]
    message_types = [random_template(rng, 0x41 + index, length, fields, derived, constants,
                                     type_offset=type_offset) for index in range(types)]
    quantizers = _quantizers(rng, message_types)
    features = fields + [feature for _select, feature in derived] + [14]
    ensemble = random_ensemble(shape, seed * 31 + 7, features)
    return make_profile(ensemble, message_types, quantizers, ewma_k=ewma_k)
