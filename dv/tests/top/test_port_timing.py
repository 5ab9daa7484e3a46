# ============================================================================
# test_port_timing.py
# Landing, exit, admission and status cycles at the ports
# ============================================================================

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge, Timer

from ofgmodel import host
from ofgmodel import params as p
from ofgmodel.canary import VECTOR_BYTES, spoil, vector_memory
from ofgmodel.ensemble import Ensemble, Tree
from ofgmodel.feed import Quote, build_body
from ofgmodel.frames import PREAMBLE
from ofgmodel.image import build_image
from ofgmodel.profile import (ROLE_PRICE, MessageType, constant_entry, derived_entry,
                              field_entry)
from ofgmodel.profiles import BUY_ALWAYS, SELL_NEVER
from ofgtb import Testbench
from tbx_host import (SLVERR, ErrorWindow, Ports, SlowReads, bit, engine_light, map_keys,
                      read_counters)
from tbx_profiles import key_entry, make_profile, twin_profiles
from test_spec_eval import KEYS, STAMP_MASK, Phases
from test_spec_model import (CANARY_AT, CANARY_STRIDE, LD_SLVERR, MISMATCH, bench,
                             canary_registers, canary_words, messages, vectors_for)
from test_spec_model import KEYS as MODEL_KEYS

ITEM_BYTES = 8
FEED_HEADER = 16
BODY_AT = FEED_HEADER + 2
FILLER = 3
TREES_PER_GROUP = 8
NODES = 16
VALUE = 100


# ----------------------------------------------------------------------------
# Trees on one root feature
# ----------------------------------------------------------------------------
def rooted_tree(root, right, left=0, threshold=0):
    """Depth-4 tree with its root on one feature and every other node on the
    filler constant, which goes left everywhere. The exit leaf is fixed by
    the root alone, so the tree resolves once the root's feature lands."""
    features = [0, root] + [FILLER] * (NODES - 2)
    thresholds = [0, threshold] + [0] * (NODES - 2)
    leaves = [left] * (NODES // 2) + [right] * (NODES // 2)
    return Tree(4, features, thresholds, leaves)


def filler_tree():
    return Tree(4, [0] + [FILLER] * (NODES - 1), [0] * NODES, [0] * NODES)


def shape0_ensemble(special):
    """128 trees, the listed ones as given and the rest filler."""
    trees = [filler_tree() for _ in range(128)]
    for index, tree in special.items():
        trees[index] = tree
    return Ensemble(0, trees)


def item_of_body(byte):
    return (BODY_AT + byte) // ITEM_BYTES


async def one_frame(tb, phases, body):
    """One message in its own datagram, sent into an idle receive side so the
    frame starts in lane 0."""
    while not tb.xgmii.empty() or tb.xgmii.active:
        await RisingEdge(tb.dut.clk)
    await ClockCycles(tb.dut.clk, 40)
    seq = phases.seq
    tb.send(tb.datagram(seq, [body]), lane4=False)
    phases.seq += 1
    await tb.drain(60)
    return seq


def trigger_for(tb, seq):
    found = [record for record in tb.records
             if record.kind == p.OFG_REC_TRIGGER and record.seq == seq]
    return found[0] if found else None


def frame_timing(tb, record):
    return tb.board.frames[record.stamp & STAMP_MASK][1]


def relative_valid(tb, record):
    """Cycle of the trigger's TVALID counted from its frame's start character."""
    return record.valid_cycle - frame_timing(tb, record).start_cycle


# ============================================================================
# Tree exits of one group (Interface Specification, section 6.2)
# ============================================================================
EXIT_X = 0
EXIT_Z = 1
EXIT_X_LAST = 45
EXIT_Z_LAST = 53
EXIT_LENGTH = 64


def exit_type():
    entries = [key_entry(1), constant_entry(0, FILLER),
               field_entry(EXIT_X_LAST - 1, 2, feature=EXIT_X, signed=True),
               field_entry(EXIT_Z_LAST - 1, 2, feature=EXIT_Z, signed=True)]
    return MessageType(0x52, entries)


def exit_outcome(roots, values, buy, landing):
    """(early, score in the trigger) from the exit rule of the Interface
    Specification, section 6.2: a tree exits at the earliest four cycles
    after its feature lands, and each group exits at most one tree of each
    leaf memory (even and odd tree numbers) per cycle, the lowest pending
    tree first. Only group 0 exits after the first beat, so it alone fixes
    the order."""
    ready = {tree: landing[root] + 4 for tree, root in roots.items()}
    exits = {}
    for memory in (0, 1):
        pending = sorted(tree for tree in ready if tree % 2 == memory)
        cycle = min(ready[tree] for tree in pending)
        while pending:
            waiting = [tree for tree in pending if ready[tree] <= cycle]
            if waiting:
                exits[waiting[0]] = cycle
                pending.remove(waiting[0])
            cycle += 1
    last = max(exits.values())
    lower = 0
    for cycle in sorted(set(exits.values())):
        lower += sum(values.get(tree, 0) for tree, at in exits.items() if at == cycle)
        if lower >= buy:
            return (0, lower) if cycle == last else (1, lower)
    return None


EXIT_CASES = [
    # name, root of each group-0 tree, right leaf of the decisive trees, buy threshold
    ("trees 0 and 6 on one landing", {tree: EXIT_X for tree in range(8)}, {0: 600, 6: 600}, 1000),
    ("trees 0 and 2 on one landing", {tree: EXIT_X for tree in range(8)}, {0: 600, 2: 600}, 1000),
    ("tree 0 one data item later", {0: EXIT_Z, **{tree: EXIT_X for tree in range(1, 8)}},
     {0: 600, 2: 300, 4: 300}, 900),
]


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_exit_order_in_group(dut):
    """The eight trees of group 0 all resolve on field X (data item 7), or
    tree 0 on field Z one item later, while every other tree resolves on the
    first beat. Early decision is on, and only the buy threshold can be
    reached. With one exit per leaf memory per cycle, lowest tree first,
    the decisive trees 0 and 6 exit three cycles apart and the decision is
    taken at the last exit, trees 0 and 2 decide early, and tree 0 on the
    later item exits ahead of trees 4 and 6 of the earlier item, so the
    trigger carries the bound after trees 2 and 0 only."""
    tb = Testbench(dut, seed=4101, watchdog=600_000)
    await tb.start()
    phases = Phases(tb)
    problems = []
    landing = {EXIT_X: item_of_body(EXIT_X_LAST), EXIT_Z: item_of_body(EXIT_Z_LAST)}
    assert landing[EXIT_Z] == landing[EXIT_X] + 1, f"setup: items {landing}"

    for name, roots, values, buy in EXIT_CASES:
        special = {tree: rooted_tree(root, values.get(tree, 0)) for tree, root in roots.items()}
        profile = make_profile(shape0_ensemble(special), [exit_type()], buy=buy, sell=-1)
        profile.early = True
        await phases.serve(profile)
        expected = exit_outcome(roots, values, buy, landing)
        for number in range(3):
            quote = Quote(KEYS[number % len(KEYS)], fill={EXIT_X: VALUE, EXIT_Z: VALUE})
            body = build_body(tb.rng, profile, 0, EXIT_LENGTH, quote, tb.model.feed)
            seq = await one_frame(tb, phases, body)
            record = trigger_for(tb, seq)
            if record is None:
                problems.append(f"{name}, seq {seq:#x}: no trigger")
                continue
            seen = (record.early, record.score)
            tb.log.info("%s: (early, score) %s, expected %s", name, seen, expected)
            if seen != expected:
                problems.append(f"{name}, seq {seq:#x}: trigger (early, score) {seen}, "
                                f"expected {expected}")
    await tb.check_deferred()
    for line in problems:
        tb.board.error(line)
    await phases.finish()


# ============================================================================
# Records of earlier landings ahead in a lane (Interface Specification, section 6.2)
# ============================================================================
LANE_X = 0
LANE_G = 1
LANE_H = 2
LANE_X_LAST = 45      # data item 7
LANE_EARLY = 36       # G and H in data item 6 in type A
LANE_LATE = 100       # G and H in data item 14 in type B


def lane_profile():
    """Group 0 holds tree 0 with all 15 nodes on X and trees 1 to 7 on G (96
    records) and H (9 records). With the runs in the order G, X, H, lanes 0
    to 14 hold three G records ahead of the X record in their fourth slot."""
    trees = [filler_tree() for _ in range(128)]
    trees[0] = solid_tree(LANE_X, LEAF)
    for tree in range(1, 7):
        trees[tree] = solid_tree(LANE_G, 0)
    trees[7] = Tree(4, [0] + [LANE_G] * 6 + [LANE_H] * 9, [0] * NODES, [0] * NODES)
    types = []
    for code, at in ((0x41, LANE_EARLY), (0x42, LANE_LATE)):
        fields = sorted([(LANE_X_LAST, field_entry(LANE_X_LAST - 1, 2, feature=LANE_X,
                                                   signed=True)),
                         (at, field_entry(at, 1, feature=LANE_G, signed=True)),
                         (at + 1, field_entry(at + 1, 1, feature=LANE_H, signed=True))],
                        key=lambda pair: pair[0])
        types.append(MessageType(code, [key_entry(1)] + [entry for _at, entry in fields]
                                 + [constant_entry(0, FILLER)]))
    profile = make_profile(Ensemble(0, trees), types, buy=LEAF, sell=-1)
    profile.early = True
    return profile


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_lane_order(dut):
    """X lands one cycle after G and H in type A, and well before them in
    type B, in frames of one layout. A lane compares one record per cycle,
    the earliest landing first, so in type A the X records wait behind the
    three G records of their lanes and the buy on tree 0 leaves two cycles
    later than in type B."""
    tb = Testbench(dut, seed=4107, watchdog=600_000)
    await tb.start()
    profile = lane_profile()
    image, placement = build_image(profile, order=[LANE_G, LANE_X, LANE_H])
    runs = [placement.directory[(feature, 0)] for feature in (LANE_G, LANE_X, LANE_H)]
    assert runs == [(0, 96), (96, 15), (111, 9)], f"setup: runs of group 0 {runs}"
    assert item_of_body(LANE_EARLY + 1) == item_of_body(LANE_X_LAST) - 1, "setup: items"
    await engine_light(tb, profile, KEYS, image=image)
    phases = Phases(tb)
    phases.bank = 0

    seen = {}
    problems = []
    for round_number in range(3):
        for name, type_index in (("A", 0), ("B", 1)):
            quote = Quote(KEYS[round_number], fill={LANE_X: VALUE, LANE_G: VALUE,
                                                    LANE_H: VALUE})
            body = build_body(tb.rng, profile, type_index, 120, quote, tb.model.feed)
            seq = await one_frame(tb, phases, body)
            record = trigger_for(tb, seq)
            if record is None:
                problems.append(f"type {name}: no trigger (seq {seq:#x})")
                continue
            seen.setdefault(name, set()).add(relative_valid(tb, record))
    tb.log.info("trigger cycles from the start character: %s", seen)
    if any(len(values) != 1 for values in seen.values()) or len(seen) != 2:
        problems.append(f"trigger cycles differ between rounds: {seen}")
    else:
        gap = next(iter(seen["A"])) - next(iter(seen["B"]))
        if gap != 2:
            problems.append(f"type A trigger {gap} cycles after type B, expected 2")
    await tb.check_deferred()
    for line in problems:
        tb.board.error(line)
    await tb.finish()


# ============================================================================
# Derived features and the first landing beat (Interface Specification, sections 4.3 and 5.3)
# ============================================================================
# features
LAND_X = 0
LAND_D = 1
LAND_C = 2
LAND_PRICE_D = 4
LAND_LATE = 5
# trees: X in group 0, D in group 1, C in group 2
TREE_X = 0
TREE_D = TREES_PER_GROUP
TREE_C = 2 * TREES_PER_GROUP
LEAF = 1000
SELL_LEAF = -3000

KEY_AT = 21          # key bytes 21 to 24, payload bytes 39 to 42, data item 5
X_AT = 25            # same data item as the key
PRICE_AT = 39        # price bytes 39 and 40, data item 7
LATE_AT = 200        # data item 27
TYPE_ITEM = item_of_body(0)
LAND_LENGTH = 208

# last body byte of C in the types that carry it as a field, by data items after
# the type byte's item
C_FIELD_LAST = {0: 5, 2: 15, 3: 28, 4: 35}


def solid_tree(feature, right, left=0, threshold=0):
    """Depth-4 tree with every node on one feature and one threshold, so a
    value above it exits at the rightmost leaf and one at or below it at the
    leftmost leaf, and the tree resolves in the cycle its feature lands."""
    leaves = [left] * (NODES // 2) + [right] * (NODES // 2)
    return Tree(4, [0] + [feature] * (NODES - 1), [0] + [threshold] * (NODES - 1), leaves)


def landing_profile():
    """Types K and P reach buy on X or on D, types C and E reach sell on C as
    a constant or as a field in a chosen data item. C and E carry X and D as
    constants, so they have no derived entry.

    The other trees of groups 0 to 2 are on a field that lands last, and the
    filler constant drives only the other groups. The lanes of groups 0 to 2
    then hold no record that lands ahead of the deciding feature, so each
    deciding tree resolves in the cycle its feature lands."""
    special = {TREE_X: solid_tree(LAND_X, LEAF),
               TREE_D: solid_tree(LAND_D, LEAF, threshold=-1),
               TREE_C: solid_tree(LAND_C, 0, left=SELL_LEAF)}
    for group in range(3):
        for tree in range(1, TREES_PER_GROUP):
            special[TREES_PER_GROUP * group + tree] = solid_tree(LAND_LATE, 0)
    late = field_entry(LATE_AT, 1, feature=LAND_LATE, signed=True)
    key_x = [key_entry(KEY_AT), field_entry(X_AT, 1, feature=LAND_X, signed=True)]
    price = field_entry(PRICE_AT, 2, land=False, role=ROLE_PRICE)
    derived = [derived_entry(0, LAND_D), constant_entry(0, FILLER),
               constant_entry(VALUE, LAND_C)]
    types = [MessageType(0x4B, key_x + [late] + derived),
             MessageType(0x50, key_x + [price, late] + derived
                         + [derived_entry(3, LAND_PRICE_D)])]

    constants = [constant_entry(VALUE, LAND_X), constant_entry(0, LAND_D),
                 constant_entry(0, FILLER)]
    types.append(MessageType(0x43, [key_entry(KEY_AT), late] + constants
                             + [constant_entry(-VALUE, LAND_C)]))
    for offset, last in C_FIELD_LAST.items():
        c_field = field_entry(last, 1, feature=LAND_C, signed=True)
        fields = sorted([(KEY_AT + 3, key_entry(KEY_AT)), (last, c_field)],
                        key=lambda pair: pair[0])
        types.append(MessageType(0x60 + offset, [entry for _last, entry in fields] + [late]
                                 + constants))
    profile = make_profile(shape0_ensemble(special), types, buy=LEAF, sell=-1)
    profile.early = True
    return profile


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_landing_cycles(dut):
    """Each message goes alone in a lane-0 frame of one layout, so the cycle
    of its decision (the cycle field of its log record) counted from the
    start character differs between messages only by the cycle in which the
    deciding feature lands.

    Derived features land three cycles after the key field, or after the
    price field when a select needs it: a buy fixed by D is taken three
    cycles after one fixed by X in the key's data item, and two cycles later
    again when the price is two data items after the key. The first landing
    beat carries the constants and never waits for a field, so a sell fixed
    by a constant leaves long before the XGMII word that carries the
    message's late field. A field lands two cycles after its data item and
    at the earliest one cycle after the constants, so a sell fixed by C as a
    field of the type byte's item or of the items two or three later is
    taken one cycle after the one fixed by the constant, and one of four
    items later two cycles after it."""
    tb = Testbench(dut, seed=4102, watchdog=600_000)
    await tb.start()
    phases = Phases(tb)
    profile = landing_profile()
    await phases.serve(profile)
    assert item_of_body(KEY_AT + 3) == item_of_body(X_AT), "setup: key and X in one item"
    assert item_of_body(PRICE_AT + 1) == item_of_body(X_AT) + 2, "setup: price two items on"
    for offset, last in C_FIELD_LAST.items():
        assert item_of_body(last) == TYPE_ITEM + offset, f"setup: C in item {item_of_body(last)}"

    cases = [("K, X decides", 0, VALUE), ("K, D decides", 0, -VALUE),
             ("P, X decides", 1, VALUE), ("P, D decides", 1, -VALUE),
             ("C, constant decides", 2, -VALUE)]
    cases += [(f"E, C {offset} items after the type byte", 3 + index, -VALUE)
              for index, offset in enumerate(C_FIELD_LAST)]
    sent = []
    problems = []
    for round_number in range(2):
        for name, type_index, x_value in cases:
            quote = Quote(KEYS[round_number], price=0,
                          fill={LAND_X: x_value, LAND_C: -VALUE, LAND_LATE: -VALUE})
            body = build_body(tb.rng, profile, type_index, LAND_LENGTH, quote, tb.model.feed)
            seq = await one_frame(tb, phases, body)
            sent.append((name, seq))
    await tb.check_deferred()
    await phases.log.collect()
    logged = phases.logged()

    seen = {}
    for name, seq in sent:
        record = trigger_for(tb, seq)
        entry = logged.get(seq)
        if record is None or entry is None:
            problems.append(f"{name} (seq {seq:#x}): trigger {record}, log record {entry}")
            continue
        timing = frame_timing(tb, record)
        if timing.lane != 0:
            problems.append(f"{name}: setup, frame started in lane {timing.lane}")
        decided = entry.cycle - phases.log.cycle_offset - timing.start_cycle
        seen.setdefault(name, set()).add(decided)
        tb.log.info("%s: decision %d, trigger %d, early %d, score %d", name, decided,
                    relative_valid(tb, record), record.early, record.score)
        # The data item is taken one cycle after its word, the field lands two
        # later, the exit four later, the decision two later and the trigger is
        # presented one later. The first beat lands four cycles after the type
        # byte's item is taken.
        anchor = {"K, X decides": (item_of_body(X_AT), 10),
                  "C, constant decides": (TYPE_ITEM, 12)}.get(name)
        if anchor is not None:
            wanted = item_word(tb, record, anchor[0]) + anchor[1]
            if record.valid_cycle != wanted:
                problems.append(f"{name}: TVALID at cycle {record.valid_cycle}, expected "
                                f"{wanted} ({anchor[1]} after the word closing data item "
                                f"{anchor[0]})")
        if name.startswith("C"):
            late_byte = len(PREAMBLE) + BODY_AT + LATE_AT
            late_word = timing.start_cycle + late_byte // ITEM_BYTES
            if record.valid_cycle >= late_word:
                problems.append(f"{name}: trigger at cycle {record.valid_cycle}, not ahead of "
                                f"the word of the late field at {late_word}")
    tb.log.info("decision cycles from the start character: %s", seen)

    def one(name):
        values = seen.get(name, set())
        if len(values) != 1:
            problems.append(f"{name}: decision cycles {sorted(values)} differ between rounds")
            return None
        return next(iter(values))

    expected = [("K, D decides", "K, X decides", 3), ("P, D decides", "K, D decides", 2),
                ("P, X decides", "K, X decides", 0)]
    for offset in C_FIELD_LAST:
        expected.append((f"E, C {offset} items after the type byte", "C, constant decides",
                         2 if offset == 4 else 1))
    for later, earlier, gap in expected:
        first, second = one(later), one(earlier)
        if None not in (first, second) and first - second != gap:
            problems.append(f"{later} at {first}, {earlier} at {second}: {first - second} "
                            f"cycles apart, expected {gap}")
    for line in problems:
        tb.board.error(line)
    await phases.finish()


def item_word(tb, record, item):
    """Cycle of the XGMII word that closes data item item of a record's frame
    (the reference word of the Interface Specification, section 4.5)."""
    result, timing = tb.board.frames[record.stamp & STAMP_MASK]
    frame_byte = len(PREAMBLE) + result.payload_at + ITEM_BYTES * item + ITEM_BYTES - 1
    return timing.start_cycle + (timing.lane + frame_byte) // ITEM_BYTES


# ----------------------------------------------------------------------------
# Ports sampled at every rising edge
# ----------------------------------------------------------------------------
class EdgeProbe:
    """Handshakes on s_axil and the irq pin, by rising edge counted from the
    probe's start. A value seen at edge n is the one of the cycle that edge
    ends."""

    def __init__(self, tb):
        self.tb = tb
        self.edge = 0
        self.address_edges = {}
        self.data_edges = {}
        self.doorbell_bvalid = []
        self.irq = {}
        self._read = None
        self._doorbell = False
        self._bvalid = 0
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.tb.dut
        while True:
            await RisingEdge(dut.clk)
            self.edge += 1
            self.irq[self.edge] = bit(dut.irq)
            if bit(dut.s_axil_rvalid) and bit(dut.s_axil_rready) and self._read is not None:
                self.data_edges.setdefault(self._read, []).append(self.edge)
                self._read = None
            if bit(dut.s_axil_arvalid) and bit(dut.s_axil_arready):
                self._read = int(dut.s_axil_araddr.value) & 0xFFFC
                self.address_edges.setdefault(self._read, []).append(self.edge)
            if bit(dut.s_axil_awvalid) and bit(dut.s_axil_awready):
                self._doorbell = (int(dut.s_axil_awaddr.value) & 0xFFFC) == p.OFG_REG_DOORBELL
            bvalid = bit(dut.s_axil_bvalid)
            if bvalid and not self._bvalid and self._doorbell:
                self.doorbell_bvalid.append(self.edge)
            self._bvalid = bvalid

    async def calibrate(self):
        """Count of the cycle that each edge ends, from one CYCLE_LO read: a
        read whose address handshake is at edge R + k returns k - 1, the
        count of the cycle that edge ends (Interface Specification,
        section 8.1)."""
        value, _resp = await self.tb.read(p.OFG_REG_CYCLE_LO)
        edge = self.address_edges[p.OFG_REG_CYCLE_LO][-1]
        return lambda at: (value + at - edge) & 0xFFFF_FFFF


# ============================================================================
# Halt against decisions by cycle (Interface Specification, sections 7.2 and 7.5)
# ============================================================================
HALT_X = 0
HALT_X_AT = 30
HALT_LENGTH = 32
HALT_MESSAGES = 30
TINY_LENGTH = 7
TRIGGER_SENT = 16
HALTED = 17
TABLE_FULL = 22
TABLE_ENTRIES = 64


def buy_profile():
    """Every tree on one field well behind the key, so every message is a buy
    decided at its first exit with its key lookup long returned. Type 1 is
    the same with both fields in seven bytes."""
    trees = [solid_tree(HALT_X, 10) for _ in range(128)]
    types = [MessageType(0x48, [key_entry(1), field_entry(HALT_X_AT, 2, feature=HALT_X,
                                                          signed=True)]),
             MessageType(0x49, [key_entry(1), field_entry(5, 2, feature=HALT_X, signed=True)])]
    profile = make_profile(Ensemble(0, trees), types, buy=BUY_ALWAYS, sell=SELL_NEVER)
    profile.early = True
    return profile


def buy_bodies(tb, profile, count, type_index=0):
    length = HALT_LENGTH if type_index == 0 else TINY_LENGTH
    return [build_body(tb.rng, profile, type_index, length,
                       Quote(KEYS[number % len(KEYS)], fill={HALT_X: VALUE}), tb.model.feed)
            for number in range(count)]


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_halt_by_decision_cycle(dut):
    """eng_halt lands at a different phase of a datagram of 30 buys in each
    round. A buy whose log record holds a cycle before the first cycle in
    which the halt doorbell's BVALID is high is admitted, and every later one
    is counted as halted, with no trigger. Across the rounds a decision must
    fall in each of the two cycles next to that boundary."""
    tb = Testbench(dut, seed=4103, watchdog=900_000, strict=False)
    await tb.start()
    probe = EdgeProbe(tb)
    phases = Phases(tb)
    profile = buy_profile()
    await phases.serve(profile)
    count_of = await probe.calibrate()

    rounds = []
    for offset in range(12):
        seq = phases.seq
        tb.send(tb.datagram(seq, buy_bodies(tb, profile, HALT_MESSAGES)))
        phases.seq += HALT_MESSAGES
        await tb.wait_until(lambda: not tb.pending, 4000, "start of the datagram")
        await ClockCycles(dut.clk, 30 + offset)
        before = await read_counters(tb, [HALTED])
        await tb.halt()
        halt_edge = probe.doorbell_bvalid[-1]
        await tb.drain(60)
        after = await read_counters(tb, [HALTED])
        await tb.resume()
        rounds.append((seq, count_of(halt_edge), after[HALTED] - before[HALTED]))
    await tb.check_deferred()
    await phases.log.collect()
    logged = phases.logged()

    problems = []
    near = {-1: 0, 0: 0}
    for seq, boundary, halted in rounds:
        refused = 0
        for number in range(HALT_MESSAGES):
            record = logged.get(seq + number)
            if record is None:
                problems.append(f"seq {seq + number:#x}: no log record")
                continue
            decided = record.cycle
            admitted = trigger_for(tb, seq + number) is not None
            refused += not admitted
            if decided - boundary in near:
                near[decided - boundary] += 1
            if admitted != (decided < boundary):
                problems.append(f"seq {seq + number:#x} decided in cycle {decided}, halt from "
                                f"cycle {boundary}: {'admitted' if admitted else 'refused'}")
        if halted != refused:
            problems.append(f"round from seq {seq:#x}: counter 17 rose by {halted}, "
                            f"{refused} buys without a trigger")
    tb.log.info("decisions in the cycle before the halt and in its first cycle: %s", near)
    if not all(near.values()):
        problems.append(f"the rounds put no decision next to the boundary: {near}")
    for line in problems:
        tb.board.error(line)
    await phases.finish()


# ============================================================================
# Outstanding-trigger table entries (Interface Specification, section 7.2)
# ============================================================================
class StreamGate:
    """TREADY driven shortly after each edge from the record presented: a
    trigger is always taken, a confirm or cancel only while hold is off or an
    allowance is left."""

    def __init__(self, tb):
        self.tb = tb
        self.hold = False
        self.allow = 0
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.tb.dut
        while True:
            await RisingEdge(dut.clk)
            await Timer(100, unit="ps")
            ready = 1
            if self.hold and bit(dut.m_axis_tvalid):
                kind = int(dut.m_axis_tdata.value) >> p.OFG_REC_KIND_LSB & 3
                if kind != p.OFG_REC_TRIGGER:
                    ready = int(self.allow > 0)
                    self.allow -= ready
            dut.m_axis_tready.value = ready


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_table_entry_freed_at_handshake(dut):
    """One frame of 70 buys fills the 64 entries, and its confirms are held by
    TREADY. A buy of the next frame is refused with table full, because no
    entry is freed by the frame status. After one confirm handshake one entry
    is free, and a buy of a third frame is admitted; its trigger waits behind
    the held confirm and leaves once TREADY is released."""
    tb = Testbench(dut, seed=4104, watchdog=900_000, strict=False)
    await tb.start()
    phases = Phases(tb)
    profile = buy_profile()
    await phases.serve(profile)
    await tb.drain(100)
    gate = StreamGate(tb)
    gate.hold = True
    problems = []

    async def frame(count):
        seq = phases.seq
        tb.send(tb.datagram(seq, buy_bodies(tb, profile, count, type_index=1)))
        phases.seq += count
        await tb.wait_until(lambda: not tb.pending, 4000, "frame start")
        await ClockCycles(dut.clk, 600)
        return seq

    def delta(before, after):
        return {index: after[index] - before[index] for index in before}

    start = await read_counters(tb, [TRIGGER_SENT, TABLE_FULL])
    await frame(70)
    full = delta(start, await read_counters(tb, [TRIGGER_SENT, TABLE_FULL]))
    if full != {TRIGGER_SENT: TABLE_ENTRIES, TABLE_FULL: 70 - TABLE_ENTRIES}:
        problems.append(f"70 buys with no confirm taken: counters 16 and 22 rose by "
                        f"{full}, expected 64 and 6")

    before = await read_counters(tb, [TRIGGER_SENT, TABLE_FULL])
    refused = await frame(1)
    seen = delta(before, await read_counters(tb, [TRIGGER_SENT, TABLE_FULL]))
    if seen != {TRIGGER_SENT: 0, TABLE_FULL: 1}:
        problems.append(f"buy with every entry held: counters 16 and 22 rose by {seen}, "
                        f"expected 0 and 1")

    gate.allow = 1
    await tb.wait_until(lambda: gate.allow == 0, 200, "the allowed confirm")
    await ClockCycles(dut.clk, 4)
    before = await read_counters(tb, [TRIGGER_SENT, TABLE_FULL])
    admitted = await frame(1)
    seen = delta(before, await read_counters(tb, [TRIGGER_SENT, TABLE_FULL]))
    if seen != {TRIGGER_SENT: 0, TABLE_FULL: 0}:
        problems.append(f"buy after one confirm handshake: counters 16 and 22 rose by "
                        f"{seen}, expected 0 and 0 (admitted and waiting)")

    gate.hold = False
    await tb.drain(200)
    if trigger_for(tb, refused) is not None:
        problems.append(f"trigger for the buy refused with table full (seq {refused:#x})")
    if trigger_for(tb, admitted) is None:
        problems.append(f"no trigger for the buy admitted after the handshake "
                        f"(seq {admitted:#x})")
    await tb.check_deferred()
    for line in problems:
        tb.board.error(line)
    await phases.finish()


# ============================================================================
# STATUS read and interrupt cause 0 (Interface Specification, section 8.2)
# ============================================================================
@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_status_pop_and_irq(dut):
    """With only cause 0 unmasked and one status word in the FIFO, a STATUS
    read removes the word at its address handshake, so irq is still seen
    high at the next edge and low from the one after, with RREADY high (the
    cycle after the data handshake) and with RREADY held low for eight
    cycles (ahead of the data handshake)."""
    tb = Testbench(dut, seed=4105, watchdog=100_000)
    await tb.start()
    probe = EdgeProbe(tb)
    await tb.write(p.OFG_REG_IRQ_MASK, 1)
    problems = []
    for rready_low in (False, True, False, True):
        tag = await tb.reg_set(0, 4, 1, 2, wait=False)
        for _ in range(200):
            count, _resp = await tb.read(p.OFG_REG_STATUS_CNT)
            if count == 1 and tb.dut.irq.value == 1:
                break
            await ClockCycles(dut.clk, 4)
        else:
            problems.append("status word or irq never came")
            continue
        await ClockCycles(dut.clk, 4)
        reads = len(probe.address_edges.get(p.OFG_REG_STATUS, []))
        tb.axil.read_if.r_channel.pause = rready_low
        task = cocotb.start_soon(tb.read(p.OFG_REG_STATUS))
        await tb.wait_until(lambda: len(probe.address_edges.get(p.OFG_REG_STATUS, [])) > reads,
                            200, "STATUS address handshake")
        await ClockCycles(dut.clk, 8)
        tb.axil.read_if.r_channel.pause = False
        word, _resp = await task
        await ClockCycles(dut.clk, 4)
        address = probe.address_edges[p.OFG_REG_STATUS][-1]
        data = probe.data_edges[p.OFG_REG_STATUS][-1]
        high = [probe.irq[edge] for edge in (address, address + 1)]
        low = [probe.irq[edge] for edge in range(address + 2, probe.edge)]
        label = f"RREADY {'low' if rready_low else 'high'}"
        tb.log.info("%s: address handshake at edge %d, data at %d, irq %s", label, address,
                    data, [probe.irq[edge] for edge in range(address - 1, address + 5)])
        if high != [1, 1] or any(low):
            problems.append(f"{label}: irq {high} at the address edge and the next, then "
                            f"{low[:6]}..., expected 1, 1 then 0")
        if rready_low and data <= address + 2:
            problems.append(f"{label}: data handshake at edge {data}, RREADY was not held")
        if not rready_low and data != address + 1:
            problems.append(f"{label}: data handshake at edge {data}, address at {address}")
        if host.Status.decode(word).tag != tag:
            problems.append(f"{label}: STATUS word {word:#010x} is not of tag {tag}")
    for line in problems:
        tb.board.error(line)
    await tb.finish()


# ============================================================================
# Canary vector abandoned around a read error (Interface Specification, section 11.3)
# ============================================================================
@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_canary_abandoned_after_read_error(dut):
    """Vector 1 of three has a wrong expected score, and the read of vector 2
    answers SLVERR, 60 cycles late. A long frame starts at a different cycle
    after each canary doorbell. When vector 1 runs to its end the canary
    answers MISMATCH at index 1. When the frame start abandons it, the error
    is seen during the frame and vector 1 is not run again, so the canary
    answers SLVERR with CANARY_CHECKED 1 and no mismatch. Starts one to four
    cycles after the read of vector 2 is issued meet vector 1 while it lands,
    and the sweep must hit that window."""
    tb = await bench(dut, 4106, 1_500_000)
    ports = Ports(tb)
    first, second = twin_profiles(2, 4106)
    await map_keys(tb, MODEL_KEYS)
    await tb.load(0, first)
    await tb.commit(0)
    seq = await messages(tb, first, 0x700)
    await tb.check_deferred()
    await tb.load(1, second)
    vectors = spoil(vectors_for(tb, second, 3), 1)
    problems = []
    window_hits = 0
    outcomes = {}

    for number, offset in enumerate(range(10, 70)):
        source = CANARY_AT + CANARY_STRIDE * (number % 8)
        tb.ram.write(source, vector_memory(vectors))
        failing = source + 2 * VECTOR_BYTES
        slow = SlowReads(tb, failing, failing + 16, delay=60)
        error = ErrorWindow(tb.ram, failing, failing + 16, SLVERR)
        words = canary_words(tb, 1, source, len(vectors))
        tag = (words[0] >> 8) & 0xFF
        starts = len(tb.timings)
        await tb.doorbell(words)
        rung = tb.cycle
        await ClockCycles(dut.clk, offset)
        keys = [MODEL_KEYS[index % len(MODEL_KEYS)] for index in range(40)]
        tb.send(tb.datagram(seq, tb.bodies(first, keys)))
        seq += len(keys)
        status = await tb.wait_status(tag, cycles=20000)
        error.remove()
        slow.remove()
        registers = await canary_registers(tb)
        await tb.drain(60)
        tb.model.banks[1].canary = False

        frames = sorted(timing.start_cycle for timing in list(tb.timings.values())[starts:])
        reads = [cycle for cycle, address, _length in ports.reads
                 if address == failing and cycle > rung]
        start = frames[0] if frames else None
        in_window = bool(reads) and start is not None and reads[0] + 1 <= start <= reads[0] + 4
        window_hits += in_window
        mismatch = (status.code == MISMATCH and status.detail == 1
                    and registers[0] == 0x8000_0001 and registers[3] in (2, 3))
        abandoned = status.code == LD_SLVERR and registers == [0, 0, 0, 1]
        outcome = "mismatch" if mismatch else "error" if abandoned else "other"
        outcomes.setdefault(outcome, []).append(offset)
        what = (f"frame {offset} cycles after the doorbell (start {start}, read of vector 2 "
                f"at {reads[0] if reads else None})")
        if outcome == "other":
            problems.append(f"{what}: code {status.code:#04x} detail {status.detail}, "
                            f"CANARY_* {[hex(value) for value in registers]}")
        elif in_window and not abandoned:
            problems.append(f"{what}: vector 1 abandoned, but the canary answered "
                            f"{status.code:#04x} with CANARY_* "
                            f"{[hex(value) for value in registers]}")
    tb.log.info("outcomes by frame offset: %s, %d in the window", outcomes, window_hits)
    if not window_hits:
        problems.append("no frame start met vector 1 while it landed")
    for line in problems:
        tb.board.error(line)
    await tb.finish()
