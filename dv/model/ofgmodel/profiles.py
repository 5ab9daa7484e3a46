# ============================================================================
# profiles.py
# Test profiles built on fixed seeds
# ============================================================================

import random

from .ensemble import Ensemble, Tree, dealt_ensemble, even_deal, random_ensemble, spread_counts
from .profile import (FEATURES, ROLE_KEY, ROLE_PRICE, ROLE_SIZE, MessageType, Profile, constant_entry,
                      derived_entry, field_entry, random_quantizer)

BUY_ALWAYS = -(1 << 23) + 1
SELL_NEVER = -(1 << 23)
BODY_LENGTH = 32
PRICE_BASE = 1_000_000_000
KEY_FEATURE = 63


def random_template(rng, code, length, field_features, derived_features=(), constant_features=(),
                    type_offset=0):
    """Template of one message type.

    The key sits right behind the type byte and lands nothing. The other
    fields tile the rest of the body with random widths and byte orders, and
    the first two of them carry the price and size roles.
    """
    entries = []
    key_at = type_offset + 1
    entries.append(field_entry(key_at, 4, feature=KEY_FEATURE, land=False, role=ROLE_KEY))
    position = key_at + 4
    count = len(field_features)
    minimum = [4, 3] + [1] * count
    room = length - position - sum(minimum[:count])
    if room < 0:
        raise ValueError("fields do not fit the body")
    roles = [ROLE_PRICE, ROLE_SIZE] + [0] * count
    for index, feature in enumerate(field_features):
        extra = rng.randint(0, min(room, 8 - minimum[index]))
        width = minimum[index] + extra
        room -= extra
        role = roles[index]
        entries.append(field_entry(position, width, feature=feature, role=role,
                             signed=role == ROLE_PRICE or (role == 0 and rng.random() < 0.5),
                             little=role == 0 and rng.random() < 0.5))
        position += width
    if position > length:
        raise ValueError("fields do not fit the body")

    tail = []
    for select, feature in derived_features:
        tail.append(derived_entry(select, feature))
    for value, feature in constant_features:
        tail.append(constant_entry(value, feature))
    rng.shuffle(tail)
    for item in tail:
        entries.insert(rng.randint(1, len(entries)), item)
    return MessageType(code, entries)


def _quantizers(rng, types):
    quantizers = [(0, 0)] * FEATURES
    for message_type in types:
        for entry in message_type.entries:
            if entry.kind == 1 and entry.land and entry.role == ROLE_PRICE:
                quantizers[entry.feature] = (PRICE_BASE, 6)
            elif entry.kind == 1 and entry.land and entry.role == ROLE_SIZE:
                quantizers[entry.feature] = (1 << 19, 4)
            elif entry.kind == 1 and entry.land:
                quantizers[entry.feature] = random_quantizer(rng, entry.width, entry.signed)
            elif entry.kind == 2:
                quantizers[entry.feature] = _derived_quantizer(entry.arg)
    return quantizers


def _derived_quantizer(select):
    # prices are near 1e9, sizes below 2^20, ages below 2^20 ns
    return {0: (PRICE_BASE, 6), 1: (1 << 19, 4), 2: (PRICE_BASE, 6),
            3: (0, 4), 4: (0, 4), 5: (1 << 16, 4)}[select]


def standard_profile(shape, seed, buy=None, sell=None, early=False, ewma_k=3, types=3,
                     fields=8, derived_count=6, constants=1, length=BODY_LENGTH):
    """Profile with several message types landing the same feature set.

    Every type lands the same features (fields, derived, constants) from a
    different layout, so the delivery check holds for any ensemble over them.
    """
    rng = random.Random(seed)
    field_features = list(range(fields))
    derived_features = [(select, fields + select) for select in range(derived_count)]
    constant_features = [(rng.randint(-300, 300), fields + derived_count + index)
                         for index in range(constants)]
    message_types = []
    for index in range(types):
        message_types.append(random_template(rng, 0x41 + index, length, field_features,
                                             derived_features, constant_features))
    quantizers = _quantizers(rng, message_types)
    features = field_features + [f for _s, f in derived_features] + [f for _v, f in constant_features]
    ensemble = random_ensemble(shape, seed * 7919 + shape, features)
    profile = Profile(ensemble=ensemble, types=message_types + [None] * (16 - types),
                      quantizers=quantizers, early=early, ewma_k=ewma_k)
    if buy is None or sell is None:
        tuned_buy, tuned_sell = tuned_thresholds(profile, seed)
        profile.buy = tuned_buy if buy is None else buy
        profile.sell = tuned_sell if sell is None else sell
    else:
        profile.buy, profile.sell = buy, sell
    return profile


def tuned_thresholds(profile, seed, buy_share=0.3, sell_share=0.3):
    """Thresholds that make about these shares of random messages buy and sell."""
    from .vectors import message_vectors

    vectors = message_vectors(profile, random.Random(seed), 400)
    scores = sorted(profile.ensemble.score(dict(enumerate(vector))) for vector in vectors)
    buy = scores[int(len(scores) * (1 - buy_share))]
    sell = min(scores[int(len(scores) * sell_share)], buy - 1)
    return buy, sell


def all_buy_profile(shape, seed, **options):
    return standard_profile(shape, seed, buy=BUY_ALWAYS, sell=SELL_NEVER, **options)


def throughput_profile(seed, buy=BUY_ALWAYS, sell=SELL_NEVER):
    """128 trees of depth 4 over 16 landed features."""
    return standard_profile(0, seed, buy=buy, sell=sell, types=2, fields=10, derived_count=5,
                            constants=1)


# ----------------------------------------------------------------------------
# Largest profiles: 32 driving features, templates of 32 one-byte entries
# ----------------------------------------------------------------------------
WIDE_FIELDS = 26
WIDE_KEY = 0
WIDE_PRICE = 1
WIDE_SIZE = 2
WIDE_DERIVED = list(range(WIDE_FIELDS, WIDE_FIELDS + 6))
WIDE_FEATURES = list(range(WIDE_FIELDS + 6))
WIDE_THRESHOLDS = (-100, 100)
BYTE_QUANTIZER = (128, 0)


def one_byte_template(rng, code, features, offsets, derived=()):
    """One-byte fields at the given offsets, features shuffled over them.

    WIDE_KEY, WIDE_PRICE and WIDE_SIZE carry the roles and land as well. The
    derived entries follow the later of the key and price fields.
    """
    features = list(features)
    rng.shuffle(features)
    roles = {WIDE_KEY: ROLE_KEY, WIDE_PRICE: ROLE_PRICE, WIDE_SIZE: ROLE_SIZE}
    entries = [field_entry(offset, 1, feature=feature, role=roles.get(feature, 0))
               for offset, feature in zip(sorted(offsets), features)]
    if derived:
        anchor = max(index for index, entry in enumerate(entries)
                     if entry.feature in (WIDE_KEY, WIDE_PRICE))
        tail = [derived_entry(select, feature) for select, feature in enumerate(derived)]
        entries[anchor + 1:anchor + 1] = tail
    return MessageType(code, entries)


def wide_quantizers():
    quantizers = [(0, 0)] * FEATURES
    for feature in range(WIDE_FIELDS):
        quantizers[feature] = BYTE_QUANTIZER
    for select, feature in enumerate(WIDE_DERIVED):
        quantizers[feature] = {0: BYTE_QUANTIZER, 1: BYTE_QUANTIZER, 2: BYTE_QUANTIZER,
                               3: (0, 1), 4: (0, 1), 5: (0, 2)}[select]
    return quantizers


def wide_profile(shape, seed, deal, buy=BUY_ALWAYS, sell=SELL_NEVER, early=False, types=2):
    """26 one-byte fields in a 32-byte body and the six derived features,
    32 driving features dealt over the nodes by deal."""
    rng = random.Random(seed)
    message_types = []
    for index in range(types):
        offsets = rng.sample(range(1, BODY_LENGTH), WIDE_FIELDS)
        message_types.append(one_byte_template(rng, 0x41 + index, range(WIDE_FIELDS), offsets,
                                               WIDE_DERIVED))
    ensemble = dealt_ensemble(shape, seed * 7919 + shape, deal, thresholds=WIDE_THRESHOLDS,
                              leaf_range=(-2000, 2000))
    if ensemble.used_features() != set(WIDE_FEATURES):
        raise ValueError("profile does not drive all 32 features")
    return Profile(ensemble=ensemble, types=message_types + [None] * (16 - types),
                   quantizers=wide_quantizers(), buy=buy, sell=sell, early=early, ewma_k=2)


def wide_depth4_profile(seed, **options):
    """128 trees of depth 4, 1,920 nodes drawn at random over 32 features."""
    def deal(_group, rng):
        return [rng.choice(WIDE_FEATURES) for _ in range(120)]
    return wide_profile(0, seed, deal, **options)


def wide_depth7_profile(seed, **options):
    """16 trees of depth 7, each on 14 features of 9 nodes and one of 1 node."""
    def counts(group, rng):
        chosen = [WIDE_FEATURES[(15 * group + index) % 32] for index in range(15)]
        rng.shuffle(chosen)
        return {feature: (1 if index == 0 else 9) for index, feature in enumerate(chosen)}
    return wide_profile(3, seed, even_deal(WIDE_FEATURES, counts), **options)


def wide_depth6_profile(seed, **options):
    """32 trees of depth 6, every feature with a run of three or four nodes per group.

    With 126 nodes per group over at most 32 driving features, runs of three
    and four are the shortest possible.
    """
    return wide_profile(2, seed, even_deal(WIDE_FEATURES, spread_counts(WIDE_FEATURES, 126)),
                        **options)


def byte_fields_profile(shape, seed, buy=BUY_ALWAYS, sell=SELL_NEVER, types=2):
    """Templates of 32 one-byte fields behind the type byte (33-byte bodies), no
    derived features, every field a driving feature."""
    rng = random.Random(seed)
    message_types = [one_byte_template(rng, 0x51 + index, range(32), range(1, 33))
                     for index in range(types)]
    quantizers = [BYTE_QUANTIZER] * 32 + [(0, 0)] * (FEATURES - 32)
    ensemble = random_ensemble(shape, seed * 7919 + shape, range(32), thresholds=WIDE_THRESHOLDS,
                               leaf_range=(-2000, 2000))
    return Profile(ensemble=ensemble, types=message_types + [None] * (16 - types),
                   quantizers=quantizers, buy=buy, sell=sell, ewma_k=2)


# ----------------------------------------------------------------------------
# Three decisive trees behind fields placed around receive data items
# ----------------------------------------------------------------------------
ITEM_A = 0
ITEM_B = 1
ITEM_D = 2
ITEM_FILLER = 3
ITEM_TREES = {ITEM_A: 0, ITEM_B: 8, ITEM_D: 16}
ITEM_LEAF = 1000
ITEM_VALUE = 100
ITEM_LENGTH = 78
ITEM_D_EARLY = 5
ITEM_D_LATE = 75

# Name and last body bytes of A and B. A message body starts at payload byte
# 18 + 80 i, so data items hold body bytes 8k + 6 to 8k + 13, and the XGMII
# words of a frame started in lane 0 hold body bytes 8k + 4 to 8k + 11.
ITEM_PAIRS = [
    ("one item, one word", 48, 51),
    ("one item, two words", 49, 53),
    ("two items, one word", 53, 55),
    ("two items, two words", 51, 57),
]


def item_tree(feature):
    """Depth-4 tree on one feature: -100 exits at -1000, 0 at 0 and 100 at 1000."""
    thresholds = [0, 50] + [-50] * 6 + [50] * 8
    leaves = [-ITEM_LEAF] + [0] * 14 + [ITEM_LEAF]
    return Tree(4, [0] + [feature] * 15, thresholds, leaves)


def item_layouts():
    """(name, last byte of A, of B, of D) for every type of item_profile, in type order."""
    layouts = []
    for d_last, where in ((ITEM_D_EARLY, "D first"), (ITEM_D_LATE, "D last")):
        for name, a_last, b_last in ITEM_PAIRS:
            layouts.append((f"{name}, {where}", a_last, b_last, d_last))
    return layouts


def item_profile(buy=ITEM_LEAF, sell=-ITEM_LEAF, early=True):
    """128 trees of depth 4: trees 0, 8 and 16 on A, B and D, the rest on a
    constant with every leaf 0, and one type per entry of item_layouts.

    A and B are two-byte fields and D a one-byte field when it comes first.
    """
    trees = []
    for index in range(128):
        feature = {tree: feature for feature, tree in ITEM_TREES.items()}.get(index)
        if feature is None:
            trees.append(Tree(4, [0] + [ITEM_FILLER] * 15, [0] * 16, [0] * 16))
        else:
            trees.append(item_tree(feature))
    message_types = []
    for index, (_name, a_last, b_last, d_last) in enumerate(item_layouts()):
        d_width = 1 if d_last == ITEM_D_EARLY else 2
        fields = sorted([(a_last, 2, ITEM_A), (b_last, 2, ITEM_B), (d_last, d_width, ITEM_D)])
        entries = [field_entry(1, 4, feature=KEY_FEATURE, land=False, role=ROLE_KEY),
                   constant_entry(0, ITEM_FILLER)]
        for last, width, feature in fields:
            entries.append(field_entry(last - width + 1, width, feature=feature, signed=True))
        message_types.append(MessageType(0x71 + index, entries))
    return Profile(ensemble=Ensemble(0, trees),
                   types=message_types + [None] * (16 - len(message_types)),
                   buy=buy, sell=sell, early=early, ewma_k=3)
