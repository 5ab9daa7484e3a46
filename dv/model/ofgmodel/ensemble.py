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
GROUP_LANES = 32


def shape_depth(shape):
    return 4 + shape


def shape_trees(shape):
    return 128 >> shape


def shape_trees_per_group(shape):
    return 8 >> shape


def shape_group_nodes(shape):
    return shape_trees_per_group(shape) * ((1 << shape_depth(shape)) - 1)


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


def verdict(lower, upper, buy, sell):
    """Decision that bounds on the score already fix, or None."""
    if lower >= buy:
        return 1
    if upper <= sell:
        return 2
    if lower > sell and upper < buy:
        return 0
    return None


# ----------------------------------------------------------------------------
# Random generation
# ----------------------------------------------------------------------------
def random_threshold(rng, low, high):
    pick = rng.random()
    if pick < 0.02:
        return INT16_MIN
    if pick < 0.04:
        return INT16_MAX
    return rng.randint(low, high)


def dealt_ensemble(shape, seed, deal, thresholds=None, leaf_range=(INT16_MIN, INT16_MAX)):
    """Trees whose node features come from a per-group deal.

    deal(group, rng) returns the features of the group's nodes, one per node,
    in tree order and heap order within a tree.
    """
    rng = random.Random(seed)
    depth = shape_depth(shape)
    per_group = shape_trees_per_group(shape)
    nodes = (1 << depth) - 1
    low, high = thresholds if thresholds else (-24000, 24000)
    ensemble = Ensemble(shape)

    for group in range(GROUPS):
        features = list(deal(group, rng))
        if len(features) != per_group * nodes:
            raise ValueError(f"group {group}: {len(features)} features for {per_group * nodes} nodes")
        for tree_in_group in range(per_group):
            node_features = [0] + features[tree_in_group * nodes:(tree_in_group + 1) * nodes]
            node_thresholds = [0] + [random_threshold(rng, low, high) for _ in range(nodes)]
            leaves = [rng.randint(*leaf_range) for _ in range(1 << depth)]
            ensemble.trees.append(Tree(depth, node_features, node_thresholds, leaves))
    return ensemble


def random_ensemble(shape, seed, features, thresholds=None, leaf_range=(INT16_MIN, INT16_MAX)):
    """Random trees of one shape, every node on a feature drawn from features."""
    features = list(features)
    count = shape_group_nodes(shape)

    def deal(_group, rng):
        return [rng.choice(features) for _ in range(count)]
    return dealt_ensemble(shape, seed, deal, thresholds, leaf_range)


def even_deal(features, counts):
    """Deal that gives each feature its count of nodes in every group, shuffled.

    counts(group, rng) returns a dict feature -> nodes of that group.
    """
    def deal(group, rng):
        pool = []
        for feature, count in counts(group, rng).items():
            pool += [feature] * count
        rng.shuffle(pool)
        return pool
    return deal


def spread_counts(features, total):
    """Nodes of a group shared as evenly as possible over features, in random order."""
    def counts(_group, rng):
        chosen = list(features)
        rng.shuffle(chosen)
        base, extra = divmod(total, len(chosen))
        return {feature: base + (index < extra) for index, feature in enumerate(chosen)}
    return counts


# ----------------------------------------------------------------------------
# Resolution under feature arrival order
# ----------------------------------------------------------------------------
def resolution_steps(ensemble, values, arrival):
    """Step after which each tree has resolved.

    arrival maps a feature id to the landing step of its value. A tree
    resolves once every node on its path has been evaluated. A tree whose path
    meets a feature that never lands (absent from values) gets None.
    """
    steps = []
    for tree in ensemble.trees:
        heap = 1
        step = None
        while heap < (1 << tree.depth):
            feature = tree.features[heap]
            if feature not in values:
                step = None
                break
            step = arrival[feature] if step is None else max(step, arrival[feature])
            heap = 2 * heap + (1 if values[feature] > tree.thresholds[heap] else 0)
        steps.append(step)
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

    Step -1 means the starting bounds already decide it. Trees whose step is
    None never exit. (None, None) when the bounds never decide.
    """
    lower = ensemble.lower_sum
    upper = ensemble.upper_sum
    decision = verdict(lower, upper, buy, sell)
    if decision is not None:
        return -1, decision
    exits = sorted((step, index) for index, step in enumerate(steps) if step is not None)
    position = 0
    while position < len(exits):
        step = exits[position][0]
        while position < len(exits) and exits[position][0] == step:
            tree = ensemble.trees[exits[position][1]]
            value = tree.leaves[tree.exit_leaf(values)]
            lower += value - tree.minimum
            upper -= tree.maximum - value
            position += 1
        decision = verdict(lower, upper, buy, sell)
        if decision is not None:
            return step, decision
    return None, None
