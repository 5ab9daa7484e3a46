# ============================================================================
# image.py
# Profile image builder and loader checks
# ============================================================================

import struct
import zlib
from dataclasses import dataclass, field

from . import params as p
from .ensemble import (GROUPS, LANE_BANKS, LANE_BANKS_PER_GROUP, Ensemble, Tree,
                       shape_depth, shape_trees_per_group)
from .profile import (FEATURES, KIND_CONST, KIND_DERIVED, KIND_FIELD, KIND_UNUSED,
                      TEMPLATE_ENTRIES, TYPES, Entry, MessageType, Profile)

ROWS = 32
LANES = 8
IMAGE_BYTES = p.OFG_IMG_BYTES

LD_OK = 0x00


class PlacementError(Exception):
    pass


# ----------------------------------------------------------------------------
# Field encodings
# ----------------------------------------------------------------------------
def encode_width(width):
    return width - 1


def decode_width(code):
    return code + 1


def encode_entry(entry):
    if entry.kind == KIND_UNUSED:
        return 0
    return ((entry.kind << p.OFG_TPL_KIND_LSB)
            | (entry.feature << p.OFG_TPL_FEAT_LSB)
            | (int(entry.land) << p.OFG_TPL_LAND_BIT)
            | (entry.role << p.OFG_TPL_ROLE_LSB)
            | (int(entry.signed) << p.OFG_TPL_SIGNED_BIT)
            | (int(entry.little) << p.OFG_TPL_LE_BIT)
            | (encode_width(entry.width) << p.OFG_TPL_WIDTH_LSB)
            | (entry.arg & 0xFFFF))


def decode_entry(word):
    return Entry(kind=(word >> p.OFG_TPL_KIND_LSB) & 3,
                 feature=(word >> p.OFG_TPL_FEAT_LSB) & 63,
                 land=bool((word >> p.OFG_TPL_LAND_BIT) & 1),
                 role=(word >> p.OFG_TPL_ROLE_LSB) & 3,
                 signed=bool((word >> p.OFG_TPL_SIGNED_BIT) & 1),
                 little=bool((word >> p.OFG_TPL_LE_BIT) & 1),
                 width=decode_width((word >> p.OFG_TPL_WIDTH_LSB) & 7),
                 arg=word & 0xFFFF)


def group_position(shape, tree_in_group, heap):
    return (tree_in_group << shape_depth(shape)) | heap


# ----------------------------------------------------------------------------
# Node placement
# ----------------------------------------------------------------------------
@dataclass
class Placement:
    rows: list = field(default_factory=lambda: [[] for _ in range(LANE_BANKS)])
    directory: dict = field(default_factory=dict)

    def rows_per_bank(self, features):
        """Rows each lane bank reads for a message landing these features."""
        counts = [0] * LANE_BANKS
        for (feature, lane_bank), (_first, count) in self.directory.items():
            if feature in features:
                counts[lane_bank] += count
        return counts


def place_nodes(ensemble):
    """Node records into lane-bank rows, one feature per row.

    Each feature's nodes of a group are cut into rows of eight, and every row
    goes to the lane bank of that group holding the fewest rows so far.
    """
    shape = ensemble.shape
    per_group = shape_trees_per_group(shape)
    placement = Placement()

    for group in range(GROUPS):
        by_feature = {}
        for tree_in_group in range(per_group):
            tree = ensemble.trees[ensemble.tree_index(group, tree_in_group)]
            for heap in range(1, 1 << tree.depth):
                record = (group_position(shape, tree_in_group, heap), tree.thresholds[heap])
                by_feature.setdefault(tree.features[heap], []).append(record)

        chunks = []
        for feature, records in by_feature.items():
            for start in range(0, len(records), LANES):
                chunks.append((feature, records[start:start + LANES]))
        chunks.sort(key=lambda chunk: (-len(chunk[1]), chunk[0]))

        banks = [group * LANE_BANKS_PER_GROUP + index for index in range(LANE_BANKS_PER_GROUP)]
        assigned = {bank: {} for bank in banks}
        loads = {bank: 0 for bank in banks}
        for feature, records in chunks:
            holders = [bank for bank in banks if feature in assigned[bank]]
            bank = min(banks, key=lambda bank: (loads[bank], bank not in holders, bank))
            assigned[bank].setdefault(feature, []).append(records)
            loads[bank] += 1

        for bank in banks:
            for feature in sorted(assigned[bank]):
                first = len(placement.rows[bank])
                for records in assigned[bank][feature]:
                    placement.rows[bank].append(records)
                count = len(placement.rows[bank]) - first
                placement.directory[(feature, bank)] = (first, count)
            if len(placement.rows[bank]) > ROWS:
                raise PlacementError(f"lane bank {bank} needs {len(placement.rows[bank])} rows")
    return placement


# ----------------------------------------------------------------------------
# Image builder
# ----------------------------------------------------------------------------
def build_image(profile, placement=None):
    """Image bytes of a profile, and the placement used."""
    ensemble = profile.ensemble
    shape = ensemble.shape
    depth = shape_depth(shape)
    per_group = shape_trees_per_group(shape)
    placement = placement or place_nodes(ensemble)
    image = bytearray(IMAGE_BYTES)

    # header
    struct.pack_into("<IHBBiiB", image, p.OFG_IMG_HEADER, p.OFG_IMG_MAGIC, p.OFG_IMG_VERSION,
                     shape, int(profile.early) << p.OFG_HDR_FLAG_EARLY, profile.buy,
                     profile.sell, profile.ewma_k)

    # types and templates
    for index, message_type in enumerate(profile.types):
        if message_type is None:
            continue
        entry_word = ((message_type.code << p.OFG_TYPE_CODE_LSB)
                      | (len(message_type.entries) << p.OFG_TYPE_COUNT_LSB)
                      | (1 << p.OFG_TYPE_VALID_BIT))
        struct.pack_into("<H", image, p.OFG_IMG_TYPES + 2 * index, entry_word)
        for position, entry in enumerate(message_type.entries):
            struct.pack_into("<I", image, p.OFG_IMG_TEMPLATE + index * 4 * TEMPLATE_ENTRIES
                             + 4 * position, encode_entry(entry))

    # quantizers
    for feature, (offset, shift) in enumerate(profile.quantizers):
        struct.pack_into("<qB", image, p.OFG_IMG_QUANT + 16 * feature, offset, shift)

    # directory and node rows
    for (feature, bank), (first, count) in placement.directory.items():
        struct.pack_into("<H", image, p.OFG_IMG_DIRECTORY + 2 * (feature * LANE_BANKS + bank),
                         first | (count << 5))
    for bank, rows in enumerate(placement.rows):
        for row, records in enumerate(rows):
            for lane, (position, threshold) in enumerate(records):
                word = ((threshold & 0xFFFF) << p.OFG_REC_THR_LSB) | (position << p.OFG_REC_POS_LSB)
                struct.pack_into("<I", image, p.OFG_IMG_NODES + (bank * ROWS + row) * 32 + 4 * lane,
                                 word)

    # leaf words
    for group in range(GROUPS):
        for tree_in_group in range(per_group):
            tree = ensemble.trees[ensemble.tree_index(group, tree_in_group)]
            for leaf, value in enumerate(tree.leaves):
                index = (tree_in_group << depth) | leaf
                word = ((value & 0xFFFF) << p.OFG_LEAF_VAL_LSB
                        | (value - tree.minimum) << p.OFG_LEAF_DMIN_LSB
                        | (tree.maximum - value) << p.OFG_LEAF_DMAX_LSB)
                struct.pack_into("<Q", image, p.OFG_IMG_LEAVES + 8 * (group * 128 + index), word)
    return bytes(image), placement


def image_crc(image):
    return zlib.crc32(image) & 0xFFFF_FFFF


# ----------------------------------------------------------------------------
# Loader model
# ----------------------------------------------------------------------------
class LoadError(Exception):
    def __init__(self, code, reason):
        super().__init__(f"{code:#04x} {reason}")
        self.code = code
        self.reason = reason


def _s16(value):
    return value - 0x10000 if value & 0x8000 else value


def _check(condition, code, reason):
    if not condition:
        raise LoadError(code, reason)


def parse_image(image, length=None, crc=None):
    """Loader model: the profile of a clean image, or LoadError with its code."""
    length = len(image) if length is None else length
    _check(length == IMAGE_BYTES, p.OFG_LD_LENGTH, "length")
    image = bytes(image[:IMAGE_BYTES])
    if crc is not None:
        _check(image_crc(image) == crc, p.OFG_LD_CRC, "crc")

    magic, version, shape, flags, buy, sell, ewma_k = struct.unpack_from(
        "<IHBBiiB", image, p.OFG_IMG_HEADER)
    reserved = image[p.OFG_HDR_EWMA_K + 1:p.OFG_IMG_TYPES]
    _check(magic == p.OFG_IMG_MAGIC and version == p.OFG_IMG_VERSION, p.OFG_LD_HEADER, "magic")
    _check(not any(reserved) and ewma_k <= 15, p.OFG_LD_HEADER, "header field")
    _check(shape <= 3, p.OFG_LD_HEADER, "shape")
    _check(-(1 << 23) <= sell < buy < (1 << 23), p.OFG_LD_THRESHOLD, "thresholds")
    depth = shape_depth(shape)
    per_group = shape_trees_per_group(shape)

    # types, then templates
    valid_types = []
    codes = set()
    for index in range(TYPES):
        (word,) = struct.unpack_from("<H", image, p.OFG_IMG_TYPES + 2 * index)
        if not (word >> p.OFG_TYPE_VALID_BIT) & 1:
            continue
        code = (word >> p.OFG_TYPE_CODE_LSB) & 0xFF
        count = (word >> p.OFG_TYPE_COUNT_LSB) & 0x3F
        _check(code not in codes and count <= TEMPLATE_ENTRIES, p.OFG_LD_TYPES, "type table")
        codes.add(code)
        valid_types.append((index, code, count))
    types = [None] * TYPES
    for index, code, count in valid_types:
        entries = []
        base = p.OFG_IMG_TEMPLATE + index * 4 * TEMPLATE_ENTRIES
        for position in range(TEMPLATE_ENTRIES):
            (word,) = struct.unpack_from("<I", image, base + 4 * position)
            if position < count:
                entries.append(decode_entry(word))
            else:
                _check(word == 0, p.OFG_LD_TEMPLATE, "entry past the count")
        _check_template(entries)
        types[index] = MessageType(code, entries)

    quantizers = []
    for feature in range(FEATURES):
        offset, shift = struct.unpack_from("<qB", image, p.OFG_IMG_QUANT + 16 * feature)
        spare = image[p.OFG_IMG_QUANT + 16 * feature + 9:p.OFG_IMG_QUANT + 16 * feature + 16]
        _check(shift <= 63 and not any(spare), p.OFG_LD_QUANT, "shift")
        quantizers.append((offset, shift))

    # directory and node coverage
    trees = [Tree(depth, [0] * (1 << depth), [0] * (1 << depth), [0] * (1 << depth))
             for _ in range(GROUPS * per_group)]
    seen = set()
    for bank in range(LANE_BANKS):
        group = bank // LANE_BANKS_PER_GROUP
        owner = [None] * ROWS
        for feature in range(FEATURES):
            (word,) = struct.unpack_from("<H", image,
                                         p.OFG_IMG_DIRECTORY + 2 * (feature * LANE_BANKS + bank))
            first, count = word & 0x1F, (word >> 5) & 0x3F
            _check(word >> 11 == 0 and first + count <= ROWS, p.OFG_LD_DIRECTORY, "row range")
            for row in range(first, first + count):
                _check(owner[row] is None, p.OFG_LD_DIRECTORY, "row shared")
                owner[row] = feature
                for lane in range(LANES):
                    (word,) = struct.unpack_from("<I", image,
                                                 p.OFG_IMG_NODES + (bank * ROWS + row) * 32 + 4 * lane)
                    position = (word >> p.OFG_REC_POS_LSB) & 0x7F
                    _check(word >> 23 == 0, p.OFG_LD_COVERAGE, "record reserved bits")
                    if position & ((1 << depth) - 1) == 0:
                        continue
                    heap = position & ((1 << depth) - 1)
                    tree_in_group = position >> depth
                    _check((group, position) not in seen, p.OFG_LD_COVERAGE, "duplicate node")
                    seen.add((group, position))
                    tree = trees[group * per_group + tree_in_group]
                    tree.features[heap] = feature
                    tree.thresholds[heap] = _s16(word & 0xFFFF)
    _check(len(seen) == GROUPS * per_group * ((1 << depth) - 1), p.OFG_LD_COVERAGE, "missing node")

    # leaves
    for group in range(GROUPS):
        for tree_in_group in range(per_group):
            tree = trees[group * per_group + tree_in_group]
            bounds = set()
            for leaf in range(1 << depth):
                index = (tree_in_group << depth) | leaf
                (word,) = struct.unpack_from("<Q", image, p.OFG_IMG_LEAVES + 8 * (group * 128 + index))
                _check(word >> 48 == 0, p.OFG_LD_LEAVES, "leaf reserved bits")
                value = _s16(word & 0xFFFF)
                to_min = (word >> p.OFG_LEAF_DMIN_LSB) & 0xFFFF
                to_max = (word >> p.OFG_LEAF_DMAX_LSB) & 0xFFFF
                tree.leaves[leaf] = value
                bounds.add((value - to_min, value + to_max))
            _check(len(bounds) == 1, p.OFG_LD_LEAVES, "distances")
            (low, high), = bounds
            _check(low == min(tree.leaves) and high == max(tree.leaves), p.OFG_LD_LEAVES, "bounds")

    # every feature driving nodes lands in every type
    ensemble = Ensemble(shape, trees)
    used = ensemble.used_features()
    for message_type in types:
        if message_type is None:
            continue
        landed = {entry.feature for entry in message_type.entries
                  if entry.kind in (KIND_DERIVED, KIND_CONST)
                  or (entry.kind == KIND_FIELD and entry.land)}
        _check(used <= landed, p.OFG_LD_DELIVERY, "feature not delivered")

    return Profile(ensemble=ensemble, types=types, quantizers=quantizers, buy=buy, sell=sell,
                   early=bool(flags & 1), ewma_k=ewma_k)


def _check_template(entries):
    landed = set()
    roles = set()
    selects = set()
    last = -1
    has_key = any(entry.kind == KIND_FIELD and entry.role == 1 for entry in entries)
    has_price = any(entry.kind == KIND_FIELD and entry.role == 2 for entry in entries)
    for entry in entries:
        _check(entry.kind != KIND_UNUSED, p.OFG_LD_TEMPLATE, "unused entry")
        if entry.kind == KIND_FIELD:
            _check(entry.last_byte >= last, p.OFG_LD_TEMPLATE, "field order")
            last = entry.last_byte
            if entry.role:
                _check(entry.role not in roles, p.OFG_LD_TEMPLATE, "role twice")
                roles.add(entry.role)
        elif entry.kind == KIND_DERIVED:
            _check(entry.arg <= 5 and entry.arg not in selects and has_key, p.OFG_LD_TEMPLATE,
                   "derived select")
            _check(entry.arg not in (3, 4) or has_price, p.OFG_LD_TEMPLATE, "derived price")
            selects.add(entry.arg)
        _check(entry.feature not in landed, p.OFG_LD_TEMPLATE, "feature twice")
        landed.add(entry.feature)


def load_code(image, length=None, crc=None):
    try:
        parse_image(image, length, crc)
    except LoadError as error:
        return error.code
    return LD_OK
