# ============================================================================
# timeline.py
# Landing and exit cycles, and the early bit
# ============================================================================

from dataclasses import dataclass, field

import numpy as np

from .ensemble import GROUP_LANES, GROUPS, verdict
from .profile import FEATURES, KIND_CONST, KIND_DERIVED, KIND_FIELD, ROLE_KEY, ROLE_PRICE

ITEM_BYTES = 8
PREAMBLE_BYTES = 8
LANDING_WIDTH = 8
FIRST_BEAT = 4
FIELD_DELAY = 2
DERIVED_DELAY = 3
EXIT_DELAY = 4
LEAF_MEMORIES = 2
LANES = GROUPS * GROUP_LANES

# Frames without port timing are placed this far behind the last activity
# of the frame before, and frames whose wire gap is at least SETTLE cycles
# start on an idle evaluator. Both are far above the few cycles a message
# keeps a lane or a leaf memory busy after its last landing.
IDLE_GAP = 64
SETTLE = 256

# Compare window of a feature that never lands, far past every real cycle
UNLANDED = 1 << 60


# ----------------------------------------------------------------------------
# Per-message inputs and results
# ----------------------------------------------------------------------------
@dataclass
class Plan:
    """Template and landed values of one message that passed its checks."""
    profile: object
    entries: list
    values: dict
    body_at: int
    type_at: int
    received: int


@dataclass
class Outcome:
    must: bool = False
    may: bool = False
    bound: int = None
    exits: dict = field(default_factory=dict)
    landings: dict = field(default_factory=dict)


@dataclass
class Layout:
    """Records of one profile by feature and lane, and its trees as flat
    arrays indexed by tree * width + heap."""
    counts: np.ndarray
    depth: int
    width: int
    trees: int
    roots: np.ndarray
    features: np.ndarray
    thresholds: np.ndarray
    node_lanes: np.ndarray
    children: np.ndarray
    leaves: np.ndarray
    lower: np.ndarray
    upper: np.ndarray
    lower_sum: int
    upper_sum: int
    queues: list


def profile_layout(profile):
    ensemble = profile.ensemble
    lists = profile.lists
    if lists is None:
        from .image import landing_order, place_nodes
        lists = place_nodes(ensemble, landing_order(profile)).lists
    depth = ensemble.depth
    width = 1 << depth
    per_group = ensemble.trees_per_group
    count = len(ensemble.trees)
    nodes = count * width

    # records per feature and lane, lane of every node
    counts = np.zeros((FEATURES, LANES), dtype=np.int64)
    node_lanes = np.zeros(nodes, dtype=np.int64)
    for group in range(GROUPS):
        for index, (feature, position, _threshold) in enumerate(lists[group]):
            lane = group * GROUP_LANES + index % GROUP_LANES
            tree = group * per_group + (position >> depth)
            node_lanes[tree * width + (position & (width - 1))] = lane
            counts[feature, lane] += 1

    # trees, and the left child of every node
    features = np.zeros(nodes, dtype=np.int64)
    thresholds = np.zeros(nodes, dtype=np.int64)
    leaves = np.zeros(nodes, dtype=np.int64)
    for tree, item in enumerate(ensemble.trees):
        features[tree * width:tree * width + width] = item.features[:width]
        thresholds[tree * width:tree * width + width] = item.thresholds[:width]
        leaves[tree * width:tree * width + len(item.leaves)] = item.leaves
    flat = np.arange(nodes, dtype=np.int64)
    children = 2 * flat - (flat & ~(width - 1))

    # trees of every leaf memory, lowest first
    queues = {}
    for tree in range(count):
        group, in_group = divmod(tree, per_group)
        queues.setdefault((group, in_group % LEAF_MEMORIES), []).append(tree)
    return Layout(counts, depth, width, count, np.arange(count, dtype=np.int64) * width + 1,
                  features, thresholds, node_lanes, children, leaves,
                  np.array([tree.minimum for tree in ensemble.trees], dtype=np.int64),
                  np.array([tree.maximum for tree in ensemble.trees], dtype=np.int64),
                  ensemble.lower_sum, ensemble.upper_sum, list(queues.items()))


# ----------------------------------------------------------------------------
# Held landings carried from frame to frame
# ----------------------------------------------------------------------------
class Held:
    """Records of one landing whose cycle is a window rather than a point.

    left holds, per lane, the records not yet counted in the lane's latest
    free cycle, and is zero on every other lane.
    """
    __slots__ = ("low", "high", "left", "live", "latest")

    def __init__(self, low, high, left):
        self.low = low
        self.high = high
        self.left = left
        self.live = bool(left.any())
        self.latest = None


class Timeline:
    """Cycle model of the evaluation from the interface rules.

    Frames wait here until one of their messages is asked for its early bit,
    and are then evaluated in arrival order, so lanes and leaf memories carry
    the records and exits of earlier messages. A frame that starts at least
    SETTLE cycles after the end of the one before meets an idle evaluator.
    """

    def __init__(self):
        self.pending = []
        self.horizon = 0
        self.layouts = {}
        self._fresh()

    def _fresh(self):
        self.free_lo = np.zeros(LANES, dtype=np.int64)
        self.free_hi = np.zeros(LANES, dtype=np.int64)
        self.held = []
        self.leaves = {}
        self.passes = []

    def add(self, frame):
        for message in frame.messages:
            message.timeline = self
        self.pending.append(frame)
        self._skip(open_tail=1)

    def outcome(self, message):
        while message.outcome is None and self.pending:
            self._step()
        if message.outcome is None:
            message.outcome = Outcome()
        return message.outcome

    def _step(self):
        self._skip()
        frame = self.pending.pop(0)
        self._frame(frame)
        if self.pending and not self._close(frame, self.pending[0]):
            self._fresh()

    def _skip(self, open_tail=0):
        """Drop the leading runs of frames that hold no message with early
        decision and end at an idle gap. Nothing can ask for them, and
        nothing after the gap depends on them. The gap ahead of the last
        frame added is not known until the testbench gives its timing."""
        while len(self.pending) > 1:
            run = 1
            while run < len(self.pending) and self._close(self.pending[run - 1],
                                                         self.pending[run]):
                run += 1
            if run >= len(self.pending) - open_tail:
                return
            if any(message.early_decision is not None
                   for frame in self.pending[:run] for message in frame.messages):
                return
            del self.pending[:run]
            self._fresh()

    @staticmethod
    def _close(earlier, later):
        if earlier.timing is None or later.timing is None:
            return False
        return later.timing.start_cycle - earlier.timing.end_cycle < SETTLE

    def _layout(self, profile):
        layout = self.layouts.get(id(profile))
        if layout is None or layout[0] is not profile:
            layout = (profile, profile_layout(profile))
            self.layouts[id(profile)] = layout
        return layout[1]

    # one frame ---------------------------------------------------------------
    def _frame(self, frame):
        timing = frame.timing
        if timing is None:
            start, lane = self.horizon + IDLE_GAP, 0
        else:
            start, lane = timing.start_cycle, timing.lane

        def item_cycle(item):
            closing = frame.payload_at + ITEM_BYTES * item + ITEM_BYTES - 1
            return start + (lane + PREAMBLE_BYTES + closing) // ITEM_BYTES + 1

        live = [message for message in frame.messages if message.plan is not None]
        landings = [self._landings(message.plan, item_cycle) for message in live]
        rows, table = self._lanes(live, landings)
        paths = self._paths(live, rows, table)
        for message, (landed, _derived), path in zip(live, landings, paths):
            exits, placed = self._exits(self._layout(message.plan.profile), path)
            finite = [window[1] for window in exits.values() if window is not None]
            if finite:
                self.horizon = max(self.horizon, max(finite))
            if message.outcome is None:
                outcome = self._early(message, placed, path[3])
                outcome.exits = exits
                outcome.landings = landed
                message.outcome = outcome
                message.early_bound = outcome.bound
        for message in frame.messages:
            if message.outcome is None:
                message.outcome = Outcome()

    # landings (Interface Specification, sections 4.3, 4.5 and 5.3) -----------
    def _landings(self, plan, item_cycle):
        """Cycle window (lo, hi) of every feature the message lands, and the
        features of its derived beat."""
        entries = plan.entries

        def item_of(byte):
            return (plan.body_at + byte) // ITEM_BYTES

        first = item_cycle(item_of(plan.type_at)) + FIRST_BEAT
        used = {}
        landed = {}

        def land(cycle):
            while used.get(cycle, 0) >= LANDING_WIDTH:
                cycle += 1
            used[cycle] = used.get(cycle, 0) + 1
            return cycle

        # constants first, in the first beat and the beats after it
        cycle = first
        constants = [entry for entry in entries if entry.kind == KIND_CONST]
        for entry in constants:
            cycle = land(cycle)
            landed[entry.feature] = cycle
        floor = max(cycle, first + 1) if constants else first

        # Fields land in template order, never ahead of an earlier field. A
        # field with land 0 takes no place in a beat but keeps its order.
        roles = {}
        previous = floor
        for entry in entries:
            if entry.kind != KIND_FIELD or entry.last_byte >= plan.received:
                continue
            cycle = max(item_cycle(item_of(entry.last_byte)) + FIELD_DELAY, previous)
            if entry.land:
                cycle = land(cycle)
                if entry.feature in plan.values:
                    landed[entry.feature] = cycle
            previous = cycle
            if entry.role:
                roles[entry.role] = cycle
        windows = {feature: (cycle, cycle) for feature, cycle in landed.items()}

        # derived features three cycles after the key, or the price when a
        # select needs it
        derived = [entry for entry in entries
                   if entry.kind == KIND_DERIVED and entry.feature in plan.values]
        beat = set()
        if ROLE_KEY in roles:
            key = roles[ROLE_KEY]
            needs = [key]
            if any(entry.arg in (3, 4) for entry in entries if entry.kind == KIND_DERIVED):
                needs.append(roles.get(ROLE_PRICE, key))
            low = max(needs) + DERIVED_DELAY

            # Passes of earlier messages that still occupy the instrument state
            # can delay the derived beat, and the Interface Specification,
            # section 5.3, gives no bound for that.
            # The window ends three cycles after the last such pass ends.
            waiting = [end for end in self.passes if end >= key]
            high = max([low] + [end + DERIVED_DELAY for end in waiting])
            for entry in derived:
                windows[entry.feature] = (low, high)
                beat.add(entry.feature)
            update = max(roles.values()) + DERIVED_DELAY
            self.passes = [end for end in self.passes if end >= key - SETTLE]
            self.passes.append(max(high if derived else low, update))
        return windows, beat

    # lanes (Interface Specification, section 6.2) ----------------------------
    def _lanes(self, live, landings):
        """Compare windows (lo, hi) of every landing on every lane, as a table
        with one row per landing cycle and kind, one per held landing and a
        last row for features that never land, and the row of every landed
        feature by message.

        A lane compares one record per cycle, the earliest landing first, and
        of the landings of one cycle the fields and constants ahead of the
        derived features. The order of records of one kind that land in one
        cycle on one lane is not given, so each of them gets the whole run of
        cycles those records take there. All lanes are stepped together, one
        landing cycle and kind at a time.
        """
        sizes = {}
        fresh = []
        spots = []
        for message, (landed, derived) in zip(live, landings):
            counts = self._layout(message.plan.profile).counts
            points = {}
            windows = {}
            for feature, (low, high) in landed.items():
                if low == high:
                    key = (low, int(feature in derived))
                    points[feature] = key
                    if key in sizes:
                        sizes[key] = sizes[key] + counts[feature]
                    else:
                        sizes[key] = counts[feature]
                else:
                    windows.setdefault((low, high), []).append(feature)
            held = {}
            for (low, high), features in windows.items():
                left = counts[features].sum(axis=0) if len(features) > 1 else counts[features[0]]
                held[len(fresh)] = features
                fresh.append(Held(low, high, left.copy()))
            spots.append((points, held))

        keys = sorted(sizes)
        table = self._scan(keys, [sizes[key] for key in keys], fresh)
        order = {key: index for index, key in enumerate(keys)}
        rows = []
        for points, held in spots:
            row = {feature: order[key] for feature, key in points.items()}
            for index, features in held.items():
                for feature in features:
                    row[feature] = len(keys) + index
            rows.append(row)
        return rows, table

    def _scan(self, keys, sizes, fresh):
        """Step every lane through the landing cycles of one frame, the runs
        of fields and constants of a cycle ahead of its derived runs.

        Held landings are derived beats. One may come ahead of every derived
        run that lands within its window, and of every field run after its
        first cycle, and it is counted in the lane's latest free cycle once
        the window has passed. A held landing of this frame waits for the
        lane's busy end at its latest landing and for every other held
        landing that may come ahead of it.
        """
        free_lo, free_hi = self.free_lo, self.free_hi
        held = [item for item in self.held if item.live] + fresh
        before = [item.left for item in held]
        waiting = list(fresh)
        table = np.empty((len(keys) + len(fresh) + 1, LANES, 2), dtype=np.int64)

        # runs in landing order
        if keys:
            sizes = np.array(sizes)
            active = sizes > 0
            last = sizes - 1
        field_runs, field_cycle = None, None
        for index, (cycle, derived) in enumerate(keys):
            if waiting:
                for item in [item for item in waiting if item.high < cycle]:
                    item.latest = free_hi
                    waiting.remove(item)
            runs = active[index]

            # A held landing that may come ahead of this cycle's field runs is
            # already in their lanes' free cycle, so it is not added again to
            # a derived run behind them.
            charged = field_runs if derived and field_cycle == cycle else None
            ahead = None
            for item in held:
                if item.high < cycle:
                    if item.live:
                        counted = runs & (item.left > 0)
                        if counted.any():
                            free_hi = np.where(counted, np.maximum(free_hi, item.high) + item.left,
                                               free_hi)
                            item.left = np.where(counted, 0, item.left)
                            item.live = bool(item.left.any())
                elif item.low < cycle or (derived and item.low == cycle):
                    left = item.left
                    if charged is not None and item.low < cycle:
                        left = np.where(charged, 0, left)
                    ahead = left if ahead is None else ahead + left
            start_lo = np.maximum(free_lo, cycle)
            start_hi = np.maximum(free_hi, cycle)
            if ahead is not None:
                start_hi += ahead
            table[index, :, 0] = start_lo
            np.add(start_hi, last[index], out=table[index, :, 1])
            size = sizes[index]
            free_lo = np.where(runs, start_lo + size, free_lo)
            free_hi = np.where(runs, start_hi + size, free_hi)
            if not derived:
                field_runs, field_cycle = runs, cycle
        for item in waiting:
            item.latest = free_hi

        # held landings of this frame
        for index, item in enumerate(fresh):
            others = None
            for other, left in zip(held, before):
                if other is not item and other.low <= item.high:
                    others = left if others is None else others + left
            high = np.maximum(item.latest, item.high) + (before[len(held) - len(fresh) + index] - 1)
            if others is not None:
                high += others
            table[len(keys) + index, :, 0] = item.low
            table[len(keys) + index, :, 1] = high
            item.latest = None
        table[-1] = UNLANDED

        self.free_lo, self.free_hi = free_lo, free_hi
        self.held = [item for item in held if item.live]
        return table

    # exits (Interface Specification, section 6.2) ----------------------------
    def _paths(self, live, rows, table):
        """Ready window of every tree, as lists (lo, hi) with a flag for
        windows wider than a cycle, the trees whose path never lands, and the
        bound moves of the exit leaves, by message.

        Every path of every message of one profile is walked at once. A node
        whose feature never lands reads the last row of the table, which
        marks its tree.
        """
        flat = table.reshape(-1, 2)
        spare = (len(table) - 1) * LANES
        profiles = {}
        for position, message in enumerate(live):
            profiles.setdefault(id(message.plan.profile), []).append(position)
        paths = [None] * len(live)
        for positions in profiles.values():
            layout = self._layout(live[positions[0]].plan.profile)
            count = len(positions)
            starts = np.full((count, FEATURES), spare, dtype=np.int64)
            values = np.zeros((count, FEATURES), dtype=np.int64)
            for slot, position in enumerate(positions):
                row = rows[position]
                starts[slot, list(row)] = [index * LANES for index in row.values()]
                landed = live[position].plan.values
                values[slot, list(landed)] = list(landed.values())
            starts = starts.ravel()
            values = values.ravel()

            # one level of every tree per step
            offset = np.arange(0, count * FEATURES, FEATURES, dtype=np.int64)[:, None]
            node = np.broadcast_to(layout.roots, (count, layout.trees))
            ready = None
            for _level in range(layout.depth):
                feature = layout.features[node] + offset
                window = flat[starts[feature] + layout.node_lanes[node]]
                ready = window if ready is None else np.maximum(ready, window, out=ready)
                node = layout.children[node] + (values[feature] > layout.thresholds[node])
            leaf = layout.leaves[node - layout.width]
            raise_lower = leaf - layout.lower
            cut_upper = layout.upper - leaf

            missing = ready[:, :, 0] >= UNLANDED
            spread = (ready[:, :, 0] != ready[:, :, 1]).any(axis=1).tolist()
            ready += EXIT_DELAY
            lows = ready[:, :, 0].tolist()
            highs = ready[:, :, 1].tolist()
            gaps = missing.any(axis=1).tolist()
            for slot, position in enumerate(positions):
                paths[position] = (lows[slot], highs[slot] if spread[slot] else lows[slot],
                                   missing[slot] if gaps[slot] else None,
                                   (raise_lower[slot], cut_upper[slot]))
        return paths

    def _exits(self, layout, path):
        """Exit window of every tree, None for a tree whose path never lands,
        and the exit cycles as arrays for the early bit."""
        ready_low, ready_high, absent, _moves = path
        spread = ready_high is not ready_low
        missing = absent.tolist() if absent is not None else None

        # one exit per leaf memory and cycle, older messages first, then the
        # lowest tree
        exit_low = list(ready_low)
        exit_high = list(ready_high)
        leaves = self.leaves
        for key, trees in layout.queues:
            if missing is not None:
                trees = [tree for tree in trees if not missing[tree]]
                if not trees:
                    continue
            older = leaves.get(key)
            if older is None:
                older = leaves[key] = []
            if older:
                earliest = min([ready_low[tree] for tree in trees])
                older[:] = [entry for entry in older if entry[2] >= earliest]
            if (not spread or all([ready_low[tree] == ready_high[tree] for tree in trees])) \
                    and all([entry[1] == entry[2] for entry in older]):
                self._queue_exact(trees, ready_low, older, exit_low, exit_high)
            else:
                self._queue_bounds(trees, ready_low, ready_high, older, exit_low, exit_high)
            for tree in trees:
                older.append((ready_low[tree], exit_low[tree], exit_high[tree]))

        if missing is not None:
            exits = {tree: None if missing[tree] else (exit_low[tree], exit_high[tree])
                     for tree in range(layout.trees)}
        else:
            exits = dict(enumerate(zip(exit_low, exit_high)))
        placed = (np.array(exit_low, dtype=np.int64), np.array(exit_high, dtype=np.int64), absent)
        return exits, placed

    @staticmethod
    def _queue_exact(trees, ready, older, exit_low, exit_high):
        """Exit cycles when every ready cycle is a point; trees come sorted."""
        taken = {entry[1] for entry in older}
        pending = list(trees)
        cycle = min([ready[tree] for tree in trees])
        while pending:
            if cycle not in taken:
                for tree in pending:
                    if ready[tree] <= cycle:
                        exit_low[tree] = exit_high[tree] = cycle
                        pending.remove(tree)
                        break
            cycle += 1

    @staticmethod
    def _queue_bounds(trees, ready_low, ready_high, older, exit_low, exit_high):
        """Sound exit windows when some ready cycle is a window. A tree waits
        only for exits of higher priority that may fall between its latest
        ready cycle and its exit, so its latest exit is the smallest cycle that
        leaves room for all of those."""
        ahead = [(entry[0], entry[2]) for entry in older]
        for tree in trees:
            low, high = ready_low[tree], ready_high[tree]
            latest = high
            for first in sorted([first for first, last in ahead if last >= high]):
                if first > latest:
                    break
                latest += 1
            exit_low[tree] = low
            exit_high[tree] = latest
            ahead.append((low, latest))

    # early bit (Interface Specification, section 6.3) ------------------------
    def _early(self, message, placed, moves):
        """Whether the decision must and may carry the early bit.

        The bounds are tested once per cycle after every exit of the cycle,
        and a decision in the cycle of the last exit is not early. So the bit
        is set exactly when the trees that exit before the last exit cycle
        already fix the decision.
        """
        profile = message.plan.profile
        buy, sell = profile.buy, profile.sell
        layout = self._layout(profile)
        outcome = Outcome()
        low, high, missing = placed
        raise_lower, cut_upper = moves
        lower_sum, upper_sum = layout.lower_sum, layout.upper_sum

        if missing is not None:
            # some tree never exits, so any decision comes ahead of a last exit
            chosen = ~missing
            if not chosen.any():
                return outcome
            low, raise_lower, cut_upper = low[chosen], raise_lower[chosen], cut_upper[chosen]
            decided = verdict(lower_sum + int(raise_lower.sum()),
                              upper_sum - int(cut_upper.sum()), buy, sell) is not None
            outcome.must = outcome.may = decided
            if decided:
                outcome.bound = self._bound(low, raise_lower, cut_upper, lower_sum, upper_sum,
                                            buy, sell)
            return outcome

        last_low = low.max()
        sure = high < last_low
        outcome.must = bool(sure.any()) and \
            verdict(lower_sum + int(raise_lower[sure].sum()),
                    upper_sum - int(cut_upper[sure].sum()), buy, sell) is not None
        if outcome.must:
            outcome.may = True
            outcome.bound = self._bound(low, raise_lower, cut_upper, lower_sum, upper_sum,
                                        buy, sell)
            return outcome

        # may: some tree u exits last, and only trees that can exit before it
        # have moved the bounds
        order = np.argsort(low, kind="stable")
        starts = low[order]
        lower_prefix = np.zeros(len(low) + 1, dtype=np.int64)
        upper_prefix = np.zeros(len(low) + 1, dtype=np.int64)
        np.cumsum(raise_lower[order], out=lower_prefix[1:])
        np.cumsum(cut_upper[order], out=upper_prefix[1:])
        count = np.searchsorted(starts, high, side="left")
        spread = low < high
        lower = lower_sum + lower_prefix[count] - raise_lower * spread
        upper = upper_sum - upper_prefix[count] + cut_upper * spread
        decides = (lower >= buy) | (upper <= sell) | ((lower > sell) & (upper < buy))
        decides &= high >= last_low
        decides &= count > spread
        outcome.may = bool(decides.any())
        if outcome.may:
            outcome.bound = self._bound(low, raise_lower, cut_upper, lower_sum, upper_sum,
                                        buy, sell)
        return outcome

    @staticmethod
    def _bound(low, raise_lower, cut_upper, lower_sum, upper_sum, buy, sell):
        """L or U in the trigger record with every tree at its earliest exit."""
        order = np.argsort(low, kind="stable")
        starts = low[order]
        ends = np.flatnonzero(np.append(starts[1:] != starts[:-1], True))
        lower = lower_sum + np.cumsum(raise_lower[order])[ends]
        upper = upper_sum - np.cumsum(cut_upper[order])[ends]
        decides = (lower >= buy) | (upper <= sell) | ((lower > sell) & (upper < buy))
        if not decides.any():
            return None
        first = int(decides.argmax())
        lower, upper = int(lower[first]), int(upper[first])
        return {1: lower, 2: upper}.get(verdict(lower, upper, buy, sell))
