# ============================================================================
# ensemble.py
# Tree ensembles, exit leaves, bounds and resolution
# ============================================================================

import random
from dataclasses import dataclass, field

INT16_MIN = -32768
INT16_MAX = 32767
GROUPS = 16
GROUP_LEAVES = 128
LANE_BANKS = 64
LANE_BANKS_PER_GROUP = 4


def shape_depth(shape):
    return 4 + shape


def shape_trees(shape):
    return 128 >> shape


def shape_trees_per_group(shape):
    return 8 >> shape


# ----------------------------------------------------------------------------
# Ensemble
# ----------------------------------------------------------------------------
@dataclass
class Tree:
    depth: int
    features: list
    thresholds: list
    leaves: list

    @property
    def nodes(self):
        return (1 << self.depth) - 1

    def exit_leaf(self, values):
        heap = 1
        while heap < (1 << self.depth):
            heap = 2 * heap + (1 if values[self.features[heap]] > self.thresholds[heap] else 0)
        return heap - (1 << self.depth)

    def path(self, values):
        heap = 1
        nodes = []
        while heap < (1 << self.depth):
            nodes.append(heap)
            heap = 2 * heap + (1 if values[self.features[heap]] > self.thresholds[heap] else 0)
        return nodes, heap - (1 << self.depth)

    @property
    def minimum(self):
        return min(self.leaves)

    @property
    def maximum(self):
        return max(self.leaves)


@dataclass
class Ensemble:
    shape: int
    trees: list = field(default_factory=list)

    @property
    def depth(self):
        return shape_depth(self.shape)

    @property
    def trees_per_group(self):
        return shape_trees_per_group(self.shape)

    def tree_index(self, group, tree_in_group):
        return group * self.trees_per_group + tree_in_group

    def used_features(self):
        used = set()
        for tree in self.trees:
            used.update(tree.features[1:])
        return used

    @property
    def lower_sum(self):
        return sum(tree.minimum for tree in self.trees)

    @property
    def upper_sum(self):
        return sum(tree.maximum for tree in self.trees)

    def score(self, values):
        return sum(tree.leaves[tree.exit_leaf(values)] for tree in self.trees)


def decide(score, buy, sell):
    if score >= buy:
        return 1
    if score <= sell:
        return 2
    return 0


# ----------------------------------------------------------------------------
# Random generation
# ----------------------------------------------------------------------------
def _row_pool(rng, features, rows_per_bank):
    pool = []
    for _ in range(LANE_BANKS_PER_GROUP):
        chosen = rng.sample(features, min(rows_per_bank, len(features)))
        for feature in chosen:
            pool.extend([feature] * 8)
    rng.shuffle(pool)
    return pool


def random_ensemble(shape, seed, features, rows_per_bank=None, thresholds=None,
                    leaf_range=(INT16_MIN, INT16_MAX)):
    """Random trees of one shape over a set of features.

    With rows_per_bank the features of each group come from a pool of that many
    rows of eight records per lane bank, so placement fits that row budget.
    """
    rng = random.Random(seed)
    features = list(features)
    depth = shape_depth(shape)
    per_group = shape_trees_per_group(shape)
    low, high = thresholds if thresholds else (-24000, 24000)
    ensemble = Ensemble(shape)

    for _group in range(GROUPS):
        pool = _row_pool(rng, features, rows_per_bank) if rows_per_bank else None
        for _tree in range(per_group):
            node_features = [0]
            node_thresholds = [0]
            for _heap in range(1, 1 << depth):
                node_features.append(pool.pop() if pool else rng.choice(features))
                pick = rng.random()
                if pick < 0.02:
                    node_thresholds.append(INT16_MIN)
                elif pick < 0.04:
                    node_thresholds.append(INT16_MAX)
                else:
                    node_thresholds.append(rng.randint(low, high))
            leaves = [rng.randint(*leaf_range) for _ in range(1 << depth)]
            ensemble.trees.append(Tree(depth, node_features, node_thresholds, leaves))
    return ensemble


# ----------------------------------------------------------------------------
# Resolution under feature arrival order
# ----------------------------------------------------------------------------
def resolution_steps(ensemble, values, arrival):
    """Step after which each tree has resolved.

    arrival maps a feature id to the landing step of its value. A tree resolves
    once every node on its path has been evaluated.
    """
    steps = []
    for tree in ensemble.trees:
        nodes, _leaf = tree.path(values)
        steps.append(max(arrival[tree.features[heap]] for heap in nodes))
    return steps


def resolution_by_alive_vector(tree, values, evaluated):
    """Exit leaf under the alive-vector rule, or None while unresolved.

    evaluated is the set of heap indices compared so far. This is written out
    bit by bit as a cross-check of the path rule.
    """
    depth = tree.depth
    leaves = 1 << depth
    alive = [True] * leaves

    def leaf_span(heap):
        level = heap.bit_length() - 1
        width = leaves >> level
        first = (heap - (1 << level)) * width
        return first, first + width

    for heap in evaluated:
        if values[tree.features[heap]] > tree.thresholds[heap]:
            first, last = leaf_span(2 * heap)
            for leaf in range(first, last):
                alive[leaf] = False

    leftmost = alive.index(True)
    heap = leftmost + leaves
    while heap > 1:
        parent = heap // 2
        if heap == 2 * parent and parent not in evaluated:
            return None
        heap = parent
    return leftmost


def early_decision_step(ensemble, values, steps, buy, sell):
    """First step at which the running bounds fix the decision.

    Step -1 means the starting bounds already decide it.
    """
    lower = ensemble.lower_sum
    upper = ensemble.upper_sum
    exits = [tree.exit_leaf(values) for tree in ensemble.trees]
    pending = sorted(range(len(steps)), key=lambda index: steps[index])

    def verdict():
        if lower >= buy:
            return 1
        if upper <= sell:
            return 2
        if lower > sell and upper < buy:
            return 0
        return None

    decision = verdict()
    if decision is not None:
        return -1, decision
    position = 0
    for step in sorted(set(steps)):
        while position < len(pending) and steps[pending[position]] == step:
            tree = ensemble.trees[pending[position]]
            value = tree.leaves[exits[pending[position]]]
            lower += value - tree.minimum
            upper -= tree.maximum - value
            position += 1
        decision = verdict()
        if decision is not None:
            return step, decision
    raise AssertionError("bounds did not meet")
