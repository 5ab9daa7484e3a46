# ============================================================================
# instruments.py
# Instrument key map, slot state and derived features
# ============================================================================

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

    def map(self, key, slot, group, enable, reset_state):
        bucket0, bucket1 = self.buckets(key)
        placed = False
        for bucket in (bucket0, bucket1):
            for index, entry in enumerate(bucket):
                if entry is not None and entry[0] == key:
                    bucket[index] = (key, slot)
                    placed = True
        if not placed:
            used0 = sum(entry is not None for entry in bucket0)
            used1 = sum(entry is not None for entry in bucket1)
            if min(used0, used1) == MAP_ENTRIES:
                return ST_MAP_FULL
            bucket = bucket0 if used0 <= used1 else bucket1
            bucket[bucket.index(None)] = (key, slot)
        state = self.slots[slot]
        state.group = group
        state.enable = bool(enable)
        if reset_state:
            state.clear()
        return ST_OK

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


def same_buckets(key, count):
    """Other keys that hash to both buckets of key.

    Both hashes are linear over GF(2), so key XOR any vector of their common
    kernel lands in the same two buckets.
    """
    pivots = {}
    kernel = []
    for bit in range(32):
        image = hash0(1 << bit) | (hash1(1 << bit) << 10)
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
    keys = []
    for index in range(1, 1 << len(kernel)):
        vector = 0
        for position, basis in enumerate(kernel):
            if (index >> position) & 1:
                vector ^= basis
        keys.append(key ^ vector)
        if len(keys) == count:
            break
    return keys
