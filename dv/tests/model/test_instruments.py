# ============================================================================
# test_instruments.py
# Key map hashes, buckets and slot state
# ============================================================================

import random

from ofgmodel.instruments import (ST_MAP_FULL, ST_NOT_MAPPED, ST_OK, InstrumentMap, SlotState,
                                  hash0, hash1, same_buckets)


def bit_list(key):
    return [(key >> index) & 1 for index in range(32)]


def slow_hash0(key):
    k = bit_list(key)
    return sum((k[i] ^ k[i + 10] ^ k[i + 20] ^ (k[30 + i] if i < 2 else 0)) << i for i in range(10))


def slow_hash1(key):
    k = bit_list(key)
    rotated = k[27:32] + k[0:5]
    return sum((k[5 + i] ^ k[15 + i] ^ rotated[i] ^ (k[25 + i] if i < 2 else 0)) << i
               for i in range(10))


def test_hashes_bit_by_bit():
    rng = random.Random(1)
    keys = [0, 0xFFFF_FFFF, 0x0001_D2F4, 0x8000_0000, 0x4000_0000] + [rng.getrandbits(32)
                                                                     for _ in range(2000)]
    for key in keys:
        assert hash0(key) == slow_hash0(key)
        assert hash1(key) == slow_hash1(key)


def test_map_4096_random_keys():
    rng = random.Random(0)
    table = InstrumentMap()
    keys = rng.sample(range(1 << 32), 4096)
    for slot, key in enumerate(keys):
        assert table.map(key, slot, slot % 64, True, True) == ST_OK
    for slot, key in enumerate(keys):
        assert table.lookup(key) == slot


def test_full_buckets_refuse_insert():
    table = InstrumentMap()
    target = 0x0001_D2F4
    fillers = same_buckets(target, 8)
    assert len(set(fillers)) == 8 and target not in fillers
    for slot, key in enumerate(fillers):
        assert (hash0(key), hash1(key)) == (hash0(target), hash1(target))
        assert table.map(key, slot, 0, True, True) == ST_OK
    assert [table.placement(key)[0] for key in fillers] == [0, 1] * 4
    assert table.map(target, 100, 0, True, True) == ST_MAP_FULL
    assert table.lookup(target) is None
    assert table.map(fillers[3], 200, 1, True, False) == ST_OK
    assert table.lookup(fillers[3]) == 200
    assert table.unmap(0x1234_5678) == ST_NOT_MAPPED


def test_insert_prefers_emptier_bucket_and_updates_in_place():
    table = InstrumentMap()
    key = 0x0001_D2F4
    assert table.map(key, 517, 3, True, True) == ST_OK
    assert table.placement(key) == (0, hash0(key), 0)
    assert table.map(key, 600, 4, False, False) == ST_OK
    assert table.lookup(key) == 600 and table.placement(key) == (0, hash0(key), 0)
    assert table.unmap(key) == ST_OK and table.lookup(key) is None


def test_ewma_and_derived():
    state = SlotState()
    state.update(time=100, price=1_000_000, size=50, ewma_k=2)
    assert state.ewma == 250_000 and state.last_price == 1_000_000 and state.last_size == 50
    assert state.derived(3, 1_000_100, 0) == 100
    assert state.derived(4, 1_000_100, 0) == 750_100
    assert state.derived(5, 50, 300) == 200
    assert state.derived(5, 0, 50) == (50 - 100) & 0xFFFF_FFFF
    state.update(time=200, price=-8, size=None, ewma_k=3)
    assert state.derived(0, 0, 0) == -8
    assert state.derived(2, 0, 0) == 250_000 + ((-8 - 250_000) >> 3)
