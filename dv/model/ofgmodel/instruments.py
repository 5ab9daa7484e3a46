# ============================================================================
# instruments.py
# Instrument key map, slot state and derived features
# ============================================================================

import random
from dataclasses import dataclass

MAP_BUCKETS = 1024
MAP_ENTRIES = 4
SLOTS = 4096

DRV_LAST_PRICE = 0
DRV_LAST_SIZE = 1
DRV_EWMA = 2
DRV_PRICE_DIFF = 3
DRV_EWMA_DIFF = 4
DRV_AGE = 5

ST_OK = 0x00
ST_MAP_FULL = 0x40
ST_NOT_MAPPED = 0x41


def bits(value, high, low):
    return (value >> low) & ((1 << (high - low + 1)) - 1)


def sext(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def wrap64(value):
    return sext(value, 64)


def hash0(key):
    return bits(key, 9, 0) ^ bits(key, 19, 10) ^ bits(key, 29, 20) ^ bits(key, 31, 30)


def hash1(key):
    rotated = (bits(key, 4, 0) << 5) | bits(key, 31, 27)
    return bits(key, 14, 5) ^ bits(key, 24, 15) ^ rotated ^ bits(key, 26, 25)


# ----------------------------------------------------------------------------
# Slot state
# ----------------------------------------------------------------------------
@dataclass
class SlotState:
    last_price: int = 0
    last_size: int = 0
    ewma: int = 0
    last_time: int = 0
    group: int = 0
    enable: bool = False

    def clear(self):
        self.last_price = 0
        self.last_size = 0
        self.ewma = 0
        self.last_time = 0

    def derived(self, select, price, time):
        if select == DRV_LAST_PRICE:
            return sext(self.last_price, 48)
        if select == DRV_LAST_SIZE:
            return self.last_size & 0xFFFF_FFFF
        if select == DRV_EWMA:
            return sext(self.ewma, 48)
        if select == DRV_PRICE_DIFF:
            return price - sext(self.last_price, 48)
        if select == DRV_EWMA_DIFF:
            return price - sext(self.ewma, 48)
        if select == DRV_AGE:
            return (time - self.last_time) & 0xFFFF_FFFF
        raise ValueError(select)

    def update(self, time, price, size, ewma_k):
        self.last_time = time & 0xFFFF_FFFF
        if price is not None:
            self.last_price = price & ((1 << 48) - 1)
            step = wrap64(price - sext(self.ewma, 48)) >> ewma_k
            self.ewma = wrap64(sext(self.ewma, 48) + step) & ((1 << 48) - 1)
        if size is not None:
            self.last_size = size & 0xFFFF_FFFF


ZERO_STATE = SlotState()


# ----------------------------------------------------------------------------
# Key map
# ----------------------------------------------------------------------------
DETAIL_MOVED = 0x02


@dataclass(frozen=True)
class Move:
    """A resident entry taken out of one of the new key's buckets."""
    resident: int
    slot: int
    source: tuple
    target: tuple


@dataclass(frozen=True)
class MapEdit:
    code: int
    detail: int = 0
    move: Move = None


class InstrumentMap:
    def __init__(self):
        self.ways = [[[None] * MAP_ENTRIES for _ in range(MAP_BUCKETS)] for _ in range(2)]
        self.slots = [SlotState() for _ in range(SLOTS)]

    def buckets(self, key):
        return self.ways[0][hash0(key)], self.ways[1][hash1(key)]

    def lookup(self, key):
        for bucket in self.buckets(key):
            for entry in bucket:
                if entry is not None and entry[0] == key:
                    return entry[1]
        return None

    def residents(self, key):
        """(way, bucket, entry) of the eight residents in the order a move takes them."""
        return [(way, bucket, index)
                for way, bucket in ((0, hash0(key)), (1, hash1(key)))
                for index in range(MAP_ENTRIES)]

    def plan_move(self, key):
        """The move that makes room for key, or None when no resident can move."""
        for way, bucket, index in self.residents(key):
            resident, slot = self.ways[way][bucket][index]
            other = 1 - way
            target = hash1(resident) if other else hash0(resident)
            entries = self.ways[other][target]
            if None in entries:
                return Move(resident, slot, (way, bucket, index),
                            (other, target, entries.index(None)))
        return None

    def edit_map(self, key, slot, group, enable, reset_state):
        """inst_map with its status code, detail byte and the move it made."""
        edit = None
        for way, bucket in enumerate(self.buckets(key)):
            for index, entry in enumerate(bucket):
                if entry is not None and entry[0] == key:
                    bucket[index] = (key, slot)
                    edit = edit or MapEdit(ST_OK, way)
        if edit is None:
            bucket0, bucket1 = self.buckets(key)
            used0 = sum(entry is not None for entry in bucket0)
            used1 = sum(entry is not None for entry in bucket1)
            if min(used0, used1) < MAP_ENTRIES:
                way = 0 if used0 <= used1 else 1
                bucket = (bucket0, bucket1)[way]
                bucket[bucket.index(None)] = (key, slot)
                edit = MapEdit(ST_OK, way)
            else:
                move = self.plan_move(key)
                if move is None:
                    return MapEdit(ST_MAP_FULL)
                way, bucket, index = move.source
                target_way, target_bucket, target_index = move.target
                self.ways[target_way][target_bucket][target_index] = (move.resident, move.slot)
                self.ways[way][bucket][index] = (key, slot)
                edit = MapEdit(ST_OK, DETAIL_MOVED | way, move)
        state = self.slots[slot]
        state.group = group
        state.enable = bool(enable)
        if reset_state:
            state.clear()
        return edit

    def map(self, key, slot, group, enable, reset_state):
        return self.edit_map(key, slot, group, enable, reset_state).code

    def unmap(self, key):
        for bucket in self.buckets(key):
            for index, entry in enumerate(bucket):
                if entry is not None and entry[0] == key:
                    bucket[index] = None
                    return ST_OK
        return ST_NOT_MAPPED

    def placement(self, key):
        """(way, bucket, entry) of a mapped key, for directed tests."""
        for way, bucket_index in ((0, hash0(key)), (1, hash1(key))):
            for index, entry in enumerate(self.ways[way][bucket_index]):
                if entry is not None and entry[0] == key:
                    return way, bucket_index, index
        return None

    def used(self, way, bucket):
        return sum(entry is not None for entry in self.ways[way][bucket])


# ----------------------------------------------------------------------------
# Keys for chosen buckets
# ----------------------------------------------------------------------------
def _pair_image(key):
    return hash0(key) | (hash1(key) << 10)


def _kernel_and_pivots():
    pivots = {}
    kernel = []
    for bit in range(32):
        image = _pair_image(1 << bit)
        combination = 1 << bit
        while image:
            top = image.bit_length() - 1
            if top not in pivots:
                pivots[top] = (image, combination)
                break
            image ^= pivots[top][0]
            combination ^= pivots[top][1]
        if image == 0:
            kernel.append(combination)
    return kernel, pivots


KERNEL, _PIVOTS = _kernel_and_pivots()


def key_for(bucket0, bucket1):
    """A key whose buckets are bucket0 and bucket1, or None for a pair no key takes."""
    image = bucket0 | (bucket1 << 10)
    key = 0
    while image:
        top = image.bit_length() - 1
        if top not in _PIVOTS:
            return None
        image ^= _PIVOTS[top][0]
        key ^= _PIVOTS[top][1]
    return key


def partners(bucket, way):
    """Buckets of the other way that share a key with this bucket."""
    found = []
    for other in range(MAP_BUCKETS):
        pair = (bucket, other) if way == 0 else (other, bucket)
        if key_for(*pair) is not None:
            found.append(other)
    return found


def same_buckets(key, count, rng=None):
    """Other keys that hash to both buckets of key.

    Both hashes are linear over GF(2), so key XOR any vector of their common
    kernel lands in the same two buckets.
    """
    keys = []
    index = 0
    while len(keys) < count and index < (1 << len(KERNEL)) - 1:
        index = rng.randrange(1, 1 << len(KERNEL)) if rng else index + 1
        vector = 0
        for position, basis in enumerate(KERNEL):
            if (index >> position) & 1:
                vector ^= basis
        if key ^ vector not in keys:
            keys.append(key ^ vector)
    return keys


# ----------------------------------------------------------------------------
# Crowded buckets for directed tests
# ----------------------------------------------------------------------------
MAP = "map"
UNMAP = "unmap"


def pair_keys(bucket0, bucket1, count, rng):
    first = key_for(bucket0, bucket1)
    return [first] + same_buckets(first, count - 1, rng)


class Crowding:
    """Edits that fill both buckets of target and leave room only where asked.

    movable maps a resident's place in the move order (0 to 7) to the entries
    to free in that resident's other bucket. Each resident's other bucket is
    filled through a helper pair: eight keys of the pair alternate between
    its two buckets, and the four in the helper bucket are unmapped again.
    """

    def __init__(self, target, movable, seed=1, slot_base=1000):
        self.target = target
        self.rng = random.Random(seed)
        self.edits = []
        self.residents = []
        self.scratch = InstrumentMap()
        self.slot = slot_base
        bucket0, bucket1 = hash0(target), hash1(target)
        others = [
            self.rng.sample([b for b in partners(bucket0, 0) if b != bucket1], MAP_ENTRIES),
            self.rng.sample([b for b in partners(bucket1, 1) if b != bucket0], MAP_ENTRIES),
        ]
        taken = [set(others[1]) | {bucket0}, set(others[0]) | {bucket1}]
        fillers = {}

        # other buckets full
        for way in range(2):
            for other in others[way]:
                helper = self.rng.choice([b for b in partners(other, 1 - way)
                                          if b not in taken[way]])
                taken[way].add(helper)
                pair = (helper, other) if way == 0 else (other, helper)
                keys = pair_keys(*pair, 2 * MAP_ENTRIES, self.rng)
                for key in keys:
                    self.add(MAP, key)
                for key in keys:
                    if self.scratch.placement(key)[0] == way:
                        self.add(UNMAP, key)
                fillers[(1 - way, other)] = [key for key in keys
                                             if self.scratch.placement(key) is not None]

        # residents
        for way, bucket in ((0, bucket0), (1, bucket1)):
            for other in others[way]:
                pair = (bucket, other) if way == 0 else (other, bucket)
                key = pair_keys(*pair, 1, self.rng)[0]
                self.add(MAP, key)
                assert self.scratch.placement(key) == (way, bucket, len(self.residents) % 4)
                self.residents.append((key, self.slot - 1, (1 - way, other)))

        # room where asked
        for position, entries in sorted(movable.items()):
            place = self.residents[position][2]
            for key in fillers[place]:
                if self.scratch.placement(key)[2] in entries:
                    self.add(UNMAP, key)

    def add(self, op, key):
        if op == MAP:
            code = self.scratch.map(key, self.slot, self.slot & 63, True, True)
            self.edits.append((op, key, self.slot))
            self.slot += 1
        else:
            code = self.scratch.unmap(key)
            self.edits.append((op, key, 0))
        assert code == ST_OK

    def keys(self):
        return [key for key, _slot, _place in self.residents]
