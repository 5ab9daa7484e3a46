# ============================================================================
# tree_model.py
# Ensembles, node placement and exit schedule for the cmp testbench
# ============================================================================

import heapq

GROUPS = 16
LANE_BANKS_PER_GROUP = 4
LANES = 8
ROWS = 32
POS_W = 7
DEPTH_MIN = 4
FEATURES = 64
EXIT_DELAY = 3  # row issue cycle to first cycle on the exit ports
PORTS = [(group, mem) for group in range(GROUPS) for mem in range(2)]


def depth_of(shape):
    return DEPTH_MIN + shape


def trees_per_group(shape):
    return 1 << (POS_W - depth_of(shape))


class Ensemble:
    """Trees of one profile bank and their placement in node rows."""

    def __init__(self, shape, rng, features=FEATURES, feature_of=None):
        self.shape = shape
        self.depth = depth_of(shape)
        self.trees = []  # [group][tree] -> {heap: (feature, threshold)}
        for g in range(GROUPS):
            group = []
            for t in range(trees_per_group(shape)):
                nodes = {}
                for heap in range(1, 1 << self.depth):
                    if feature_of is not None:
                        feat = feature_of(g, t, heap)
                    else:
                        feat = rng.randrange(features)
                    nodes[heap] = (feat, rng.randint(-2000, 2000))
                group.append(nodes)
            self.trees.append(group)
        self.place(rng)

    def position(self, tree, heap):
        return (tree << self.depth) | heap

    def place(self, rng):
        """Rows of one feature only, spread over the group's lane banks."""
        self.rows = {}  # lane bank -> list of rows, row = list of (pos, thr)
        self.directory = {}  # (feature, lane bank) -> [row index]
        self.row_nodes = {}  # (lane bank, row) -> [(tree, heap)]
        self.feature_rows = {}  # feature -> [(lane bank, row)]
        for g in range(GROUPS):
            by_feature = {}
            for t, nodes in enumerate(self.trees[g]):
                for heap, (feat, thr) in nodes.items():
                    by_feature.setdefault(feat, []).append((t, heap, thr))
            chunks = []
            for feat in sorted(by_feature):
                items = by_feature[feat]
                rng.shuffle(items)
                for i in range(0, len(items), LANES):
                    chunks.append((feat, items[i:i + LANES]))
            banks = [g * LANE_BANKS_PER_GROUP + i for i in range(LANE_BANKS_PER_GROUP)]
            for lb in banks:
                self.rows[lb] = []
            for i, (feat, items) in enumerate(chunks):
                lb = banks[i % LANE_BANKS_PER_GROUP]
                row = len(self.rows[lb])
                assert row < ROWS
                records = [(self.position(t, heap), thr) for t, heap, thr in items]
                lanes = list(range(LANES))
                rng.shuffle(lanes)
                slots = [(0, 0)] * LANES
                for lane, rec in zip(lanes, records):
                    slots[lane] = rec
                self.rows[lb].append(slots)
                self.directory.setdefault((feat, lb), []).append(row)
                self.feature_rows.setdefault(feat, []).append((lb, row))
                self.row_nodes[(lb, row)] = [(t, heap) for t, heap, _ in items]

    def row_word(self, lb, row):
        word = 0
        slots = self.rows[lb][row] if row < len(self.rows[lb]) else [(0, 0)] * LANES
        for lane, (pos, thr) in enumerate(slots):
            word |= ((thr & 0xFFFF) | (pos << 16)) << (32 * lane)
        return word

    def exit_leaf(self, group, tree, values):
        """Standard traversal: right when value > threshold."""
        heap = 1
        path = []
        while heap < (1 << self.depth):
            feat, thr = self.trees[group][tree][heap]
            path.append(heap)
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
        self.exited = {}  # ctx -> {(group, tree)} sent

    def alloc(self, ctx):
        if ctx in self.age:
            self.age.remove(ctx)
        self.age.append(ctx)
        self.future[ctx] = []
        self.waiting[ctx] = {}
        self.count[ctx] = 0
        self.exited[ctx] = set()

    def resolvable(self, ctx, group, tree, cycle, leaf, mem):
        heapq.heappush(self.future[ctx], (cycle, group, tree, leaf, mem))

    def pending(self, ctx, cycle):
        """Exits of ctx resolved by this cycle and not yet sent."""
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
                    self.exited[ctx].add((group, tree))
                    self.count[ctx] -= 1
                    break
        return order, exits

    def done(self, ctx, total):
        return len(self.exited[ctx]) == total
