# ============================================================================
# test_instruments.py
# Key map hashes, buckets and slot state
# ============================================================================

import random

import copy

from ofgmodel.instruments import (DETAIL_MOVED, MAP, MAP_ENTRIES, ST_MAP_FULL, ST_NOT_MAPPED,
                                  ST_OK, Crowding, InstrumentMap, SlotState, hash0, hash1, key_for,
                                  partners, same_buckets)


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
    before = copy.deepcopy((table.ways, table.slots))
    assert table.plan_move(target) is None
    assert table.edit_map(target, 100, 5, True, True).code == ST_MAP_FULL
    assert (table.ways, table.slots) == before
    assert table.lookup(target) is None
    assert table.map(fillers[3], 200, 1, True, False) == ST_OK
    assert table.lookup(fillers[3]) == 200
    assert table.unmap(0x1234_5678) == ST_NOT_MAPPED


def test_insert_prefers_emptier_bucket_and_updates_in_place():
    table = InstrumentMap()
    key = 0x0001_D2F4
    assert table.map(key, 517, 3, True, True) == ST_OK
    assert table.placement(key) == (0, hash0(key), 0)
    assert table.edit_map(key, 600, 4, False, False).detail == 0
    assert table.lookup(key) == 600 and table.placement(key) == (0, hash0(key), 0)
    assert table.unmap(key) == ST_OK and table.lookup(key) is None


# ----------------------------------------------------------------------------
# Moves
# ----------------------------------------------------------------------------
TARGET = 0x0001_D2F4


def fill(table, way, bucket, free=(), slot_base=3000):
    """Occupies every entry of one bucket but the free ones, with keys that hash there."""
    for index in range(MAP_ENTRIES):
        if index in free:
            table.ways[way][bucket][index] = None
            continue
        other = [b for b in partners(bucket, way)
                 if b != (hash1(TARGET) if way == 0 else hash0(TARGET))][index + 3]
        key = key_for(bucket, other) if way == 0 else key_for(other, bucket)
        table.ways[way][bucket][index] = (key, slot_base + index)


def crowded(movable):
    """Both buckets of TARGET full, and only the listed residents with room elsewhere.

    movable maps a resident's place in the move order to the free entries of
    its other bucket.
    """
    table = InstrumentMap()
    bucket0, bucket1 = hash0(TARGET), hash1(TARGET)
    order = []
    for way, bucket, partner_way in ((0, bucket0, 1), (1, bucket1, 0)):
        others = [b for b in partners(bucket, way) if b != (bucket1 if way == 0 else bucket0)]
        for index in range(MAP_ENTRIES):
            other = others[index]
            key = key_for(bucket, other) if way == 0 else key_for(other, bucket)
            table.ways[way][bucket][index] = (key, 100 + len(order))
            fill(table, partner_way, other, movable.get(len(order), ()), 1000 + 10 * len(order))
            order.append((key, other))
    return table, order


def test_move_order_and_lowest_free_entry():
    table, order = crowded({2: (1, 3), 5: (0,)})
    resident, other = order[2]
    move = table.plan_move(TARGET)
    assert move.resident == resident and move.slot == 102
    assert move.source == (0, hash0(TARGET), 2) and move.target == (1, other, 1)
    edit = table.edit_map(TARGET, 7, 9, True, True)
    assert (edit.code, edit.detail) == (ST_OK, DETAIL_MOVED | 0)
    assert table.placement(TARGET) == (0, hash0(TARGET), 2)
    assert table.placement(resident) == (1, other, 1)
    assert table.lookup(resident) == 102 and table.lookup(TARGET) == 7
    assert table.ways[1][other][3] is None
    assert (table.slots[7].group, table.slots[7].enable) == (9, True)


def test_move_from_way_1():
    table, order = crowded({6: (2,), 7: (0, 1)})
    resident, other = order[6]
    edit = table.edit_map(TARGET, 8, 1, False, False)
    assert (edit.code, edit.detail) == (ST_OK, DETAIL_MOVED | 1)
    assert edit.move.source == (1, hash1(TARGET), 2) and edit.move.target == (0, other, 2)
    assert table.placement(TARGET) == (1, hash1(TARGET), 2)
    assert table.lookup(resident) == 106 and table.lookup(TARGET) == 8


def test_move_keeps_resident_slot_state():
    table, order = crowded({0: (3,)})
    table.slots[100].update(time=55, price=1234, size=6, ewma_k=1)
    table.slots[100].group = 12
    table.slots[100].enable = True
    table.slots[7].update(time=9, price=99, size=1, ewma_k=0)
    resident_state = copy.deepcopy(table.slots[100])
    edit = table.edit_map(TARGET, 7, 4, True, True)
    assert edit.move.resident == order[0][0] and edit.move.target[2] == 3
    assert table.slots[100] == resident_state
    assert table.slots[7] == SlotState(group=4, enable=True)


def test_no_resident_can_move():
    table, _order = crowded({})
    before = copy.deepcopy((table.ways, table.slots))
    edit = table.edit_map(TARGET, 7, 4, True, True)
    assert (edit.code, edit.detail, edit.move) == (ST_MAP_FULL, 0, None)
    assert (table.ways, table.slots) == before


def test_present_key_is_updated_not_moved():
    table, order = crowded({1: (0,)})
    resident = order[5][0]
    edit = table.edit_map(resident, 200, 3, True, False)
    assert (edit.code, edit.detail, edit.move) == (ST_OK, 1, None)
    assert table.lookup(resident) == 200


def test_pairs_and_partners():
    assert len(partners(hash0(TARGET), 0)) == 32 and len(partners(hash1(TARGET), 1)) == 32
    for bucket1 in partners(hash0(TARGET), 0):
        key = key_for(hash0(TARGET), bucket1)
        assert (hash0(key), hash1(key)) == (hash0(TARGET), bucket1)
    missing = [b for b in range(1024) if b not in partners(hash0(TARGET), 0)][0]
    assert key_for(hash0(TARGET), missing) is None
    keys = same_buckets(TARGET, 20, random.Random(4))
    assert len(set(keys)) == 20 and TARGET not in keys
    assert {(hash0(k), hash1(k)) for k in keys} == {(hash0(TARGET), hash1(TARGET))}


def test_crowding_edits():
    """The edit sequence leaves room only where asked, for every place in the order."""
    for position in range(8):
        crowding = Crowding(TARGET, {position: (position % 4,)}, seed=position)
        table = InstrumentMap()
        for op, key, slot in crowding.edits:
            if op == MAP:
                assert table.map(key, slot, 0, True, True) == ST_OK
            else:
                assert table.unmap(key) == ST_OK
        assert table.ways == crowding.scratch.ways
        move = table.plan_move(TARGET)
        resident, slot, other = crowding.residents[position]
        assert (move.resident, move.slot, move.target) == (resident, slot,
                                                           other + (position % 4,))
    assert Crowding(TARGET, {}).scratch.plan_move(TARGET) is None


def test_random_sets_against_moves():
    """Every key of three random sets stays found through the moves of later keys."""
    for seed in (1, 8776, 20):
        table = InstrumentMap()
        keys = random.Random(seed).sample(range(1 << 32), 4096)
        mapped = {}
        for slot, key in enumerate(keys):
            edit = table.edit_map(key, slot, 0, True, False)
            if edit.code == ST_OK:
                mapped[key] = slot
                assert table.placement(key)[0] == edit.detail & 1
                assert (edit.move is not None) == bool(edit.detail & DETAIL_MOVED)
        assert all(table.lookup(key) == slot for key, slot in mapped.items())
        count = sum(table.used(way, bucket) for way in range(2) for bucket in range(1024))
        assert count == len(mapped)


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
