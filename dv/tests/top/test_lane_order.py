# ============================================================================
# test_lane_order.py
# Fields and derived features meeting in one lane
# ============================================================================

import random

import cocotb

from ofgmodel.ensemble import Ensemble, Tree
from ofgmodel.feed import Quote, build_body
from ofgmodel.image import build_image, place_nodes
from ofgmodel.profile import MessageType, constant_entry, derived_entry, field_entry
from ofgtb import Testbench
from tbx_frames import send_alone
from tbx_host import engine_light
from tbx_profiles import key_entry, make_profile
from test_port_timing import item_word, trigger_for

KEYS       = [0x00EA_0000 + index for index in range(4)]
ITEM_BYTES = 8
BODY_AT    = 18
NODES      = 16
LEAF       = 1000
VALUE      = 100

# ----------------------------------------------------------------------------
# Cycle rules
# ----------------------------------------------------------------------------
# A data item is taken in the cycle after the word that closes it, and a
# field lands two cycles later. The first landing beat comes at the earliest
# four cycles after the type byte's item is taken, and derived features land
# three cycles after the key.
ITEM_TAKEN    = 1
FIELD_DELAY   = 2
FIRST_BEAT    = 4
DERIVED_DELAY = 3

# A record is compared at the earliest in the cycle after its landing, its
# tree exits three cycles after the compare, the decision is taken two cycles
# after the exit, and a buy whose lookup has returned is presented one cycle
# after its decision.
COMPARE_DELAY  = 1
EXIT_DELAY     = 3
DECISION_DELAY = 2
VALID_DELAY    = 1

FIELD_KIND   = 0
DERIVED_KIND = 1


def field_landing(word):
    return word + ITEM_TAKEN + FIELD_DELAY


def first_beat(word):
    return word + ITEM_TAKEN + FIRST_BEAT


def compare_cycles(landings):
    """Compare cycle of every record of one lane.

    Each landing is (cycle, kind, label) for one record, kind FIELD_KIND for
    a field or constant and DERIVED_KIND for a derived feature. The lane
    compares one record per cycle, the earliest landing first, and of the
    landings of one cycle the fields and constants first.
    """
    compared = {}
    free = None
    for cycle, _kind, label in sorted(landings, key=lambda landing: landing[:2]):
        start = cycle + COMPARE_DELAY if free is None else max(cycle + COMPARE_DELAY, free)
        compared[label] = start
        free = start + 1
    return compared


def valid_after_compare(cycle):
    return cycle + EXIT_DELAY + DECISION_DELAY + VALID_DELAY


def item_of(byte, body_at=BODY_AT):
    return (body_at + byte) // ITEM_BYTES


def item_start(item, body_at=BODY_AT):
    return ITEM_BYTES * item - body_at


# ----------------------------------------------------------------------------
# Trees and setup
# ----------------------------------------------------------------------------
def rooted_tree(root, filler):
    """Depth-4 tree with its root on one feature at threshold -1 and every
    other node on a filler of value 0, which goes left. A root value of 0 or
    more exits at LEAF, a negative one at 0."""
    features = [0, root] + [filler] * (NODES - 2)
    thresholds = [0, -1] + [0] * (NODES - 2)
    return Tree(4, features, thresholds, [0] * (NODES // 2) + [LEAF] * (NODES // 2))


def solid_tree(feature, right):
    return Tree(4, [0] + [feature] * (NODES - 1), [0] + [-1] * (NODES - 1),
                [0] * (NODES // 2) + [right] * (NODES // 2))


def neutral_tree(features):
    return Tree(4, [0] + list(features), [0] * NODES, [0] * NODES)


def dealt_trees(pool, count, seed):
    rng = random.Random(seed)
    rng.shuffle(pool)
    return [neutral_tree(pool[index * (NODES - 1):(index + 1) * (NODES - 1)])
            for index in range(count)]


async def serve(tb, profile, placement, warm_body):
    """Load, map, commit, and one message to take the switch."""
    image, _placement = build_image(profile, placement=placement)
    await engine_light(tb, profile, KEYS, image=image)
    tb.send(tb.datagram(0x10, [warm_body]))
    await tb.drain(100)
    await tb.check_deferred()


def report(tb, problems):
    for line in problems:
        tb.board.error(line)


# ============================================================================
# Fields and the derived beat of one message
# ============================================================================
HELD   = 0
FREE   = 1
FIELDS = (2, 3, 4)
PAD_A, PAD_B, PAD_C, PAD_D, PAD_E = 5, 6, 7, 8, 9
OWN_ORDER = [HELD, PAD_A, FREE, PAD_B, FIELDS[0], PAD_C, FIELDS[1], PAD_D, FIELDS[2], PAD_E]
OWN_RUNS = {HELD: (0, 1), FREE: (16, 1), FIELDS[0]: (32, 16), FIELDS[1]: (64, 16),
            FIELDS[2]: (96, 16)}

OWN_KEY_AT    = 30       # key bytes 30 to 33, data item 6
OWN_LENGTH    = 72
OWN_LANE_HELD = 0
OWN_LANE_FREE = 16

# name, derived feature, item of the three fields
OWN_CASES = [
    ("fields in the derived cycle", HELD, 9),
    ("fields one cycle ahead", HELD, 8),
    ("fields one cycle behind", HELD, 10),
    ("derived in an unshared lane", FREE, 9),
]


def own_profile():
    """Group 0 holds tree 0 rooted on HELD (record 0, lane 0) and tree 1
    rooted on FREE (record 16, lane 16). The three fields take records 32 to
    47, 64 to 79 and 96 to 111, so lanes 0 to 15 hold one record of each
    behind their first slot and lanes 16 to 31 hold pads only. The trees of
    the fields exit at leaf 0. Every pad is a constant of value 0."""
    pool = [FIELDS[0]] * 16 + [FIELDS[1]] * 16 + [FIELDS[2]] * 16 + [PAD_A, PAD_B]
    pool += [PAD_C] * 16 + [PAD_D] * 16 + [PAD_E] * 8
    trees = [rooted_tree(HELD, PAD_A), rooted_tree(FREE, PAD_B)] + dealt_trees(pool, 6, 61)
    trees += [neutral_tree([PAD_A] * (NODES - 1)) for _ in range(120)]

    types = []
    for index, (_name, derived, item) in enumerate(OWN_CASES):
        other = FREE if derived == HELD else HELD
        start = item_start(item)
        entries = [key_entry(OWN_KEY_AT)]
        entries += [field_entry(start + offset, 1, feature=feature, signed=True)
                    for offset, feature in enumerate(FIELDS)]
        entries += [derived_entry(0 if derived == HELD else 1, derived),
                    constant_entry(-VALUE, other)]
        entries += [constant_entry(0, pad) for pad in (PAD_A, PAD_B, PAD_C, PAD_D, PAD_E)]
        types.append(MessageType(0x31 + index, entries))
    profile = make_profile(Ensemble(0, trees), types, buy=LEAF, sell=-1)
    profile.early = True
    placement = place_nodes(profile.ensemble, order=OWN_ORDER)
    return profile, placement


def own_expected(tb, record, derived, item):
    """TVALID of the buy from the lane rule, and the lane's compare cycles."""
    key_word = item_word(tb, record, item_of(OWN_KEY_AT + 3))
    type_word = item_word(tb, record, item_of(0))
    derived_at = field_landing(key_word) + DERIVED_DELAY
    fields_at = field_landing(item_word(tb, record, item))
    if derived == HELD:
        landings = [(derived_at, DERIVED_KIND, "derived")]
        landings += [(fields_at, FIELD_KIND, f"field {feature}") for feature in FIELDS]
    else:
        landings = [(derived_at, DERIVED_KIND, "derived")]
        landings += [(first_beat(type_word), FIELD_KIND, f"pad {pad}")
                     for pad in (PAD_C, PAD_D, PAD_E)]
    compared = compare_cycles(landings)
    return valid_after_compare(compared["derived"]), derived_at, fields_at, compared


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_fields_ahead_of_own_derived(dut):
    """A key in data item 6 puts the derived beat in the landing cycle of
    fields in item 9. The derived record of HELD sits in the first slot of
    lane 0 and the three fields behind it, so the fields must be compared
    first and the buy on tree 0 leaves three cycles later than with the
    fields one item later. With the fields one item earlier, two of their
    records are still pending and the buy leaves two cycles later. FREE in
    lane 16 shares no lane with the fields and is not delayed."""
    tb = Testbench(dut, seed=4301, watchdog=600_000)
    await tb.start()
    profile, placement = own_profile()
    runs = {feature: placement.directory[(feature, 0)] for feature in OWN_RUNS}
    assert runs == OWN_RUNS, f"setup: runs of group 0 {runs}"
    assert OWN_RUNS[HELD][0] % 32 == OWN_LANE_HELD and OWN_RUNS[FREE][0] % 32 == OWN_LANE_FREE
    for _name, _derived, item in OWN_CASES:
        assert item_of(item_start(item)) == item and item_of(item_start(item) + 2) == item
    assert item_of(OWN_KEY_AT) == item_of(OWN_KEY_AT + 3) == 6, "setup: key item"
    warm = build_body(tb.rng, profile, 2, OWN_LENGTH, Quote(KEYS[0]), tb.model.feed)
    await serve(tb, profile, placement, warm)

    seq = 0x100
    seen = {}
    problems = []
    for round_number in range(3):
        for type_index, (name, derived, item) in enumerate(OWN_CASES):
            fill = {feature: VALUE for feature in FIELDS}
            body = build_body(tb.rng, profile, type_index, OWN_LENGTH,
                              Quote(KEYS[round_number % len(KEYS)], fill=fill), tb.model.feed)
            await send_alone(tb, tb.datagram(seq, [body]), gap=40)
            await tb.drain(60)
            record = trigger_for(tb, seq)
            seq += 1
            if record is None:
                problems.append(f"{name}: no trigger (seq {seq - 1:#x})")
                continue
            wanted, derived_at, fields_at, compared = own_expected(tb, record, derived, item)
            key_word = item_word(tb, record, item_of(OWN_KEY_AT + 3))
            seen.setdefault(name, set()).add(record.valid_cycle - key_word)
            tb.log.info("%s: derived lands %d, fields %d, compares %s, TVALID %d, expected %d",
                        name, derived_at, fields_at, compared, record.valid_cycle, wanted)
            if record.valid_cycle != wanted:
                problems.append(f"{name} (seq {record.seq:#x}): TVALID at cycle "
                                f"{record.valid_cycle}, expected {wanted} (derived landing "
                                f"{derived_at}, fields {fields_at}, lane compares {compared})")
    tb.log.info("TVALID counted from the word closing the key's item: %s", seen)

    # gaps between the cases, free of the pipeline's fixed cycles
    gaps = [("fields in the derived cycle", 3), ("fields one cycle ahead", 2),
            ("derived in an unshared lane", 0)]
    later = seen.get("fields one cycle behind", set())
    for name, gap in gaps:
        values = seen.get(name, set())
        if len(values) == 1 and len(later) == 1:
            step = next(iter(values)) - next(iter(later))
            if step != gap:
                problems.append(f"{name}: buy {step} cycles after the one with the fields "
                                f"one cycle behind, expected {gap}")
    await tb.check_deferred()
    report(tb, problems)
    await tb.finish()


# ============================================================================
# Fields of a message and the derived beat of the one before
# ============================================================================
# Group 0 holds HELD on record 0 and the three fields on records 32 to 119,
# group 1 the DECIDER tree on records 0 to 14 and LATE behind it.
DECIDER = 1
PAD     = 5
LATE    = 6
CROSS_ORDER = [HELD, PAD, FIELDS[0], FIELDS[1], FIELDS[2], DECIDER, LATE]

OLDER_LENGTH    = 39     # key bytes 35 to 38, data item 7
OLDER_KEY_AT    = 35
OLDER_TYPE      = 0
YOUNGER_AT      = BODY_AT + OLDER_LENGTH + 2
YOUNGER_LENGTH  = 64
YOUNGER_LATE_AT = 63
YOUNGER_ITEMS   = (8, 9, 10, 11, 12)


def cross_profile():
    """The older type ends with its key and lands HELD three cycles later.
    Every other feature it carries is a constant, so its own records leave
    lane 0 long before. The younger type starts in the older key's data item
    and has no constant. Its key, DECIDER and the three fields end in one
    chosen item, so they land together. DECIDER drives a tree alone in
    lanes 0 to 14 of group 1, where nothing else of the message lands ahead
    of it, so its buy shows the cycle in which the fields landed."""
    pool = [FIELDS[0]] * 32 + [FIELDS[1]] * 32 + [FIELDS[2]] * 24 + [PAD] * 17
    trees = [rooted_tree(HELD, PAD)] + dealt_trees(pool, 7, 62)
    trees += [solid_tree(DECIDER, LEAF)] + [neutral_tree([LATE] * (NODES - 1))
                                            for _ in range(7)]
    trees += [neutral_tree([PAD] * (NODES - 1)) for _ in range(112)]

    older = [key_entry(OLDER_KEY_AT), derived_entry(0, HELD), constant_entry(-VALUE, DECIDER),
             constant_entry(0, PAD), constant_entry(0, LATE)]
    older += [constant_entry(0, feature) for feature in FIELDS]
    types = [MessageType(0x41, older)]
    for index, item in enumerate(YOUNGER_ITEMS):
        start = item_start(item, YOUNGER_AT)
        entries = [key_entry(start), field_entry(start + 4, 1, feature=DECIDER, signed=True)]
        entries += [field_entry(start + 5 + offset, 1, feature=feature, signed=True)
                    for offset, feature in enumerate(FIELDS)]
        entries += [field_entry(YOUNGER_LATE_AT, 1, feature=LATE, signed=True),
                    derived_entry(0, HELD), derived_entry(2, PAD)]
        types.append(MessageType(0x42 + index, entries))
    profile = make_profile(Ensemble(0, trees), types, buy=LEAF, sell=-1)
    profile.early = True
    placement = place_nodes(profile.ensemble, order=CROSS_ORDER)
    return profile, placement


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_fields_ahead_of_older_derived(dut):
    """The older message's derived beat lands HELD in the first slot of lane
    0, and the younger message's three fields land in slots 1 to 3 of that
    lane. The younger message's first landing beat has no fixed cycle (it
    comes at the earliest four cycles after its type byte's item), so the
    cycle in which its fields landed is read from its own buy on DECIDER,
    which shares no lane with anything landing ahead of it. The items of the
    fields are swept so that they land one cycle ahead of the derived beat,
    in its cycle and behind it. In every trial the older message's buy must
    leave in the cycle the lane rule gives, which in the meeting cycle puts
    the younger message's fields ahead of the older message's derived
    record, and a message sent alone must not be delayed at all."""
    tb = Testbench(dut, seed=4302, watchdog=600_000)
    await tb.start()
    profile, placement = cross_profile()
    runs = [placement.directory[(feature, 0)] for feature in (HELD, PAD) + FIELDS]
    assert runs == [(0, 1), (1, 31), (32, 32), (64, 32), (96, 24)], f"setup: group 0 {runs}"
    runs = [placement.directory[(feature, 1)] for feature in (DECIDER, LATE)]
    assert runs == [(0, 15), (15, 105)], f"setup: group 1 {runs}"
    assert item_of(OLDER_KEY_AT + 3) == item_of(OLDER_LENGTH + 2) == 7, "setup: type byte item"
    for item in YOUNGER_ITEMS:
        start = item_start(item, YOUNGER_AT)
        assert item_of(start, YOUNGER_AT) == item_of(start + 7, YOUNGER_AT) == item
    warm = build_body(tb.rng, profile, OLDER_TYPE, OLDER_LENGTH, Quote(KEYS[0]), tb.model.feed)
    await serve(tb, profile, placement, warm)

    seq = 0x200
    offsets = {}
    problems = []
    for round_number in range(2):
        for younger_index in [None] + list(range(len(YOUNGER_ITEMS))):
            older = build_body(tb.rng, profile, OLDER_TYPE, OLDER_LENGTH,
                               Quote(KEYS[0]), tb.model.feed)
            bodies = [older]
            if younger_index is not None:
                fill = {DECIDER: VALUE, **{feature: VALUE for feature in FIELDS}}
                bodies.append(build_body(tb.rng, profile, 1 + younger_index, YOUNGER_LENGTH,
                                         Quote(KEYS[1 + round_number], fill=fill),
                                         tb.model.feed))
            await send_alone(tb, tb.datagram(seq, bodies), gap=40)
            await tb.drain(60)
            first = trigger_for(tb, seq)
            second = trigger_for(tb, seq + 1) if younger_index is not None else None
            case = "alone" if younger_index is None else \
                f"younger fields in item {YOUNGER_ITEMS[younger_index]}"
            base = seq
            seq += len(bodies)
            if first is None or (younger_index is not None and second is None):
                problems.append(f"{case} (seq {base:#x}): triggers {first}, {second}")
                continue

            key_word = item_word(tb, first, item_of(OLDER_KEY_AT + 3))
            derived_at = field_landing(key_word) + DERIVED_DELAY
            landings = [(derived_at, DERIVED_KIND, "derived")]
            fields_at = None
            if second is not None:
                fields_at = second.valid_cycle - (COMPARE_DELAY + EXIT_DELAY + DECISION_DELAY
                                                  + VALID_DELAY)
                item = YOUNGER_ITEMS[younger_index]
                floor = max(field_landing(item_word(tb, first, item)), first_beat(key_word))
                if fields_at < floor:
                    problems.append(f"{case}: younger buy at {second.valid_cycle} puts its "
                                    f"fields at {fields_at}, ahead of their earliest landing "
                                    f"{floor}")
                landings += [(fields_at, FIELD_KIND, f"field {feature}") for feature in FIELDS]
                offsets.setdefault(fields_at - derived_at, []).append(case)
            compared = compare_cycles(landings)
            wanted = valid_after_compare(compared["derived"])
            tb.log.info("%s: derived lands %d, fields %s, older TVALID %d, expected %d",
                        case, derived_at, fields_at, first.valid_cycle, wanted)
            if first.valid_cycle != wanted:
                problems.append(f"{case} (seq {base:#x}): older buy TVALID at cycle "
                                f"{first.valid_cycle}, expected {wanted} (derived landing "
                                f"{derived_at}, younger fields {fields_at}, lane compares "
                                f"{compared})")
    tb.log.info("younger field landing counted from the older derived beat: %s",
                {offset: len(cases) for offset, cases in sorted(offsets.items())})
    if 0 not in offsets:
        problems.append(f"no trial landed the younger fields in the older derived cycle, "
                        f"offsets {sorted(offsets)}")
    await tb.check_deferred()
    report(tb, problems)
    await tb.finish()
