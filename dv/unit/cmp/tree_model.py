# ============================================================================
# tree_model.py
# Ensembles, node lists and exit schedule for cmp
# ============================================================================

import heapq

GROUPS = 16
LANES = 32
SLOTS = 4
RECORDS = LANES * SLOTS
POS_W = 7
DEPTH_MIN = 4
FEATURES = 64
DRIVING_MAX = 32
MSG_LAND = 8
IST_LAND = 6
EXIT_DELAY = 4  # landing cycle to first cycle on the exit ports
PORTS = [(group, mem) for group in range(GROUPS) for mem in range(2)]


def depth_of(shape):
    return DEPTH_MIN + shape


def trees_per_group(shape):
    return 1 << (POS_W - depth_of(shape))


def nodes_per_group(shape):
    return trees_per_group(shape) * ((1 << depth_of(shape)) - 1)


class Ensemble:
    """Trees of one profile bank and their packed node lists.

    feature_of(group, tree, heap) picks a node's feature, and run_order(group,
    features) orders the runs of a group's list. By default the nodes use up
    to 32 random driving features and the runs come in random order.
    """

    def __init__(self, shape, rng, features=None, feature_of=None, run_order=None):
        self.shape = shape
        self.depth = depth_of(shape)
        if features is None:
            features = rng.sample(range(FEATURES), DRIVING_MAX)
        elif isinstance(features, int):
            features = rng.sample(range(FEATURES), features)
        self.trees = []  # [group][tree] -> {heap: (feature, threshold)}
        for g in range(GROUPS):
            group = []
            for t in range(trees_per_group(shape)):
                nodes = {}
                for heap in range(1, 1 << self.depth):
                    feat = feature_of(g, t, heap) if feature_of else rng.choice(features)
                    nodes[heap] = (feat, rng.randint(-2000, 2000))
                group.append(nodes)
            self.trees.append(group)
        self.pack(rng, run_order)

    def position(self, tree, heap):
        return (tree << self.depth) | heap

    def pack(self, rng, run_order):
        """One list per group: runs of one feature each, tiled with no gap."""
        self.lists = []  # [group] -> [(position, threshold)]
        self.directory = {}  # (feature, group) -> (start, length)
        self.record_node = {}  # (group, record) -> (tree, heap)
        for g in range(GROUPS):
            by_feature = {}
            for t, nodes in enumerate(self.trees[g]):
                for heap, (feat, thr) in nodes.items():
                    by_feature.setdefault(feat, []).append((t, heap, thr))
            order = sorted(by_feature)
            if run_order is None:
                rng.shuffle(order)
            else:
                order = run_order(g, order)
            records = []
            for feat in order:
                items = by_feature[feat]
                rng.shuffle(items)
                self.directory[(feat, g)] = (len(records), len(items))
                for t, heap, thr in items:
                    self.record_node[(g, len(records))] = (t, heap)
                    records.append((self.position(t, heap), thr))
            assert len(records) == nodes_per_group(self.shape)
            self.lists.append(records)

    def driving(self):
        return sorted({f for (f, _g) in self.directory})

    def node_beats(self):
        """Node table beats as the loader sends them: beat b holds records
        4(b mod 32) to 4(b mod 32) + 3 of group b / 32."""
        beats = []
        per_group = RECORDS // 4
        for b in range(GROUPS * per_group):
            g, first = divmod(b, per_group)
            word = 0
            for j in range(4):
                k = 4 * first + j
                if k < len(self.lists[g]):
                    pos, thr = self.lists[g][k]
                    word |= ((thr & 0xFFFF) | (pos << 16)) << (32 * j)
            beats.append((b, word))
        return beats

    def lane_records(self, group, feats):
        """Records per lane that a beat of these features gives a group."""
        count = {}
        for f in feats:
            start, length = self.directory.get((f, group), (0, 0))
            for k in range(start, start + length):
                count[k % LANES] = count.get(k % LANES, 0) + 1
        return count

    def exit_leaf(self, group, tree, values):
        """Full traversal: right when value > threshold. Returns the group
        position of the exit leaf and the path's nodes (feature, heap)."""
        heap = 1
        path = []
        while heap < (1 << self.depth):
            feat, thr = self.trees[group][tree][heap]
            path.append((feat, heap))
            heap = 2 * heap + (1 if values[feat] > thr else 0)
        leaf = heap - (1 << self.depth)
        return (tree << self.depth) | leaf, path

    def memory(self, tree, leaf_index):
        if self.depth < POS_W:
            return tree & 1
        return (leaf_index >> (POS_W - 1)) & 1


class ExitSchedule:
    """Cycle model of the exit queues: two oldest contexts, one exit per
    group and memory per cycle, lowest tree first."""

    def __init__(self):
        self.age = []  # contexts, oldest first
        self.future = {}  # ctx -> heap of (cycle, group, tree, leaf, mem)
        self.waiting = {}  # ctx -> {(group, mem): heap of (tree, leaf)}
        self.count = {}  # ctx -> exits resolved and not yet sent

    def alloc(self, ctx):
        if ctx in self.age:
            self.age.remove(ctx)
        self.age.append(ctx)
        self.future[ctx] = []
        self.waiting[ctx] = {}
        self.count[ctx] = 0

    def resolvable(self, ctx, group, tree, cycle, leaf, mem):
        heapq.heappush(self.future[ctx], (cycle, group, tree, leaf, mem))

    def pending(self, ctx, cycle):
        future = self.future[ctx]
        while future and future[0][0] <= cycle:
            _, group, tree, leaf, mem = heapq.heappop(future)
            heapq.heappush(self.waiting[ctx].setdefault((group, mem), []), (tree, leaf))
            self.count[ctx] += 1
        return self.count[ctx]

    def step(self, cycle):
        order = [c for c in self.age if self.pending(c, cycle)][:2]
        exits = {}
        for (group, mem) in PORTS:
            for slot, ctx in enumerate(order):
                heap = self.waiting[ctx].get((group, mem))
                if heap:
                    tree, leaf = heapq.heappop(heap)
                    exits[2 * group + mem] = (slot, leaf)
                    self.count[ctx] -= 1
                    break
        return order, exits
