# ============================================================================
# profiles.py
# Test profiles built on fixed seeds
# ============================================================================

import random

from .ensemble import random_ensemble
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
                     rows_per_bank=None, fields=8, derived_count=6, constants=1,
                     length=BODY_LENGTH):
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
    ensemble = random_ensemble(shape, seed * 7919 + shape, features, rows_per_bank=rows_per_bank)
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
    """128 trees of depth 4, 16 landed features, four rows per lane bank."""
    return standard_profile(0, seed, buy=buy, sell=sell, types=2, rows_per_bank=4, fields=10,
                            derived_count=5, constants=1)
