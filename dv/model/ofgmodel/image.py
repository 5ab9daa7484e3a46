# ============================================================================
# image.py
# Profile image builder and loader checks
# ============================================================================

import struct
import zlib
from dataclasses import dataclass, field

from . import params as p
from .ensemble import (GROUP_LANES, GROUPS, Ensemble, Tree, shape_depth, shape_group_nodes,
                       shape_trees_per_group)
from .profile import (FEATURES, KIND_CONST, KIND_DERIVED, KIND_FIELD, KIND_UNUSED, ROLE_KEY,
                      ROLE_PRICE, TEMPLATE_ENTRIES, TYPES, Entry, MessageType, Profile)

IMAGE_BYTES = p.OFG_IMG_BYTES
LANES = GROUP_LANES
LIST_RECORDS = 128
DRIVING_MAX = p.OFG_DRIVING_MAX
TYPE_RESERVED_BIT = 14

LD_OK = 0x00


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


def directory_word(start, length):
    if length == 0:
        return 0
    return (start << p.OFG_DIR_START_LSB) | (length << p.OFG_DIR_LEN_LSB)


def record_word(position, threshold):
    return ((threshold & 0xFFFF) << p.OFG_REC_THR_LSB) | (position << p.OFG_REC_POS_LSB)


def directory_offset(feature, group):
    return p.OFG_IMG_DIRECTORY + 2 * (GROUPS * feature + group)


def record_offset(group, index):
    return p.OFG_IMG_NODES + 4 * (LIST_RECORDS * group + index)


# ----------------------------------------------------------------------------
# Node lists
# ----------------------------------------------------------------------------
@dataclass
class Placement:
    """Per group, the packed list of (feature, position, threshold) records,
    and the run (start, length) of every feature with nodes in the group."""
    lists: list = field(default_factory=lambda: [[] for _ in range(GROUPS)])
    directory: dict = field(default_factory=dict)

    def lane_counts(self, features, group):
        counts = [0] * LANES
        for feature in features:
            start, length = self.directory.get((feature, group), (0, 0))
            for index in range(start, start + length):
                counts[index % LANES] += 1
        return counts

    def lane_load(self, features):
        """Most records one lane holds for these features, over all groups."""
        return max(max(self.lane_counts(features, group)) for group in range(GROUPS))

    def record_index(self, group, position):
        for index, (_feature, record_position, _threshold) in enumerate(self.lists[group]):
            if record_position == position:
                return index
        raise KeyError(f"position {position:#x} not in group {group}")


def group_records(ensemble, group):
    """Records of a group by feature, each list in group-position order."""
    shape = ensemble.shape
    by_feature = {}
    for tree_in_group in range(ensemble.trees_per_group):
        tree = ensemble.trees[ensemble.tree_index(group, tree_in_group)]
        for heap in range(1, 1 << tree.depth):
            record = (group_position(shape, tree_in_group, heap), tree.thresholds[heap])
            by_feature.setdefault(tree.features[heap], []).append(record)
    return by_feature


def place_runs(ensemble, group, order):
    """Runs of one group in the given feature order, packed from record 0."""
    by_feature = group_records(ensemble, group)
    features = [feature for feature in order if feature in by_feature]
    features += sorted(feature for feature in by_feature if feature not in features)
    records = []
    directory = {}
    for feature in features:
        directory[(feature, group)] = (len(records), len(by_feature[feature]))
        records += [(feature, position, threshold) for position, threshold in by_feature[feature]]
    return records, directory


def place_nodes(ensemble, order=None):
    """Packed lists with the runs of every group in one feature order.

    Features that land in the same beat should be neighbours in order: a run
    of consecutive features holding at most 32 records of a group then puts
    each record on its own lane.
    """
    order = list(order) if order is not None else sorted(ensemble.used_features())
    placement = Placement()
    for group in range(GROUPS):
        records, directory = place_runs(ensemble, group, order)
        placement.lists[group] = records
        placement.directory.update(directory)
    return placement


def landing_order(profile):
    """Features in the order the first valid type lands them.

    Constants land with the first beat. Derived features land together once
    the key (and the price, for selects 3 and 4) is in, so they follow the
    field that completes the later of the two.
    """
    message_type = next((entry for entry in profile.types if entry is not None), None)
    if message_type is None:
        return sorted(profile.ensemble.used_features())
    entries = message_type.entries
    needs = {entry.role: entry.last_byte for entry in entries
             if entry.kind == KIND_FIELD and entry.role}
    derived_byte = max([needs.get(ROLE_KEY, -1)]
                       + [needs.get(ROLE_PRICE, -1) for entry in entries
                          if entry.kind == KIND_DERIVED and entry.arg in (3, 4)])
    timed = []
    for position, entry in enumerate(entries):
        if entry.kind == KIND_CONST:
            timed.append((-1, 0, position, entry.feature))
        elif entry.kind == KIND_FIELD and entry.land:
            timed.append((entry.last_byte, 0, position, entry.feature))
        elif entry.kind == KIND_DERIVED:
            timed.append((derived_byte, 1, position, entry.feature))
    return [feature for *_key, feature in sorted(timed)]


# ----------------------------------------------------------------------------
# Image builder
# ----------------------------------------------------------------------------
def build_image(profile, placement=None, order=None):
    """Image bytes of a profile, and the placement used."""
    ensemble = profile.ensemble
    shape = ensemble.shape
    depth = shape_depth(shape)
    per_group = shape_trees_per_group(shape)
    if placement is None:
        placement = place_nodes(ensemble, landing_order(profile) if order is None else order)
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

    # directory and node lists
    for (feature, group), (start, length) in placement.directory.items():
        struct.pack_into("<H", image, directory_offset(feature, group),
                         directory_word(start, length))
    for group, records in enumerate(placement.lists):
        for index, (_feature, position, threshold) in enumerate(records):
            struct.pack_into("<I", image, record_offset(group, index),
                             record_word(position, threshold))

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
    reserved = (image[p.OFG_HDR_EWMA_K + 1:p.OFG_IMG_TYPES]
                + image[p.OFG_IMG_TYPES + 2 * TYPES:p.OFG_IMG_QUANT])
    _check(magic == p.OFG_IMG_MAGIC and version == p.OFG_IMG_VERSION, p.OFG_LD_HEADER, "magic")
    _check(not any(reserved) and ewma_k <= 15, p.OFG_LD_HEADER, "header field")
    _check(shape <= 3 and flags >> 1 == 0, p.OFG_LD_HEADER, "shape or flags")
    _check(-(1 << 23) <= sell < buy < (1 << 23), p.OFG_LD_THRESHOLD, "thresholds")
    depth = shape_depth(shape)
    per_group = shape_trees_per_group(shape)

    # Types, then templates. A template is checked against its count whether
    # its type is valid or not.
    type_words = []
    codes = set()
    for index in range(TYPES):
        (word,) = struct.unpack_from("<H", image, p.OFG_IMG_TYPES + 2 * index)
        code = (word >> p.OFG_TYPE_CODE_LSB) & 0xFF
        count = (word >> p.OFG_TYPE_COUNT_LSB) & 0x3F
        valid = bool((word >> p.OFG_TYPE_VALID_BIT) & 1)
        _check(count <= TEMPLATE_ENTRIES and not (word >> TYPE_RESERVED_BIT) & 1,
               p.OFG_LD_TYPES, "type entry")
        if valid:
            _check(code not in codes, p.OFG_LD_TYPES, "type byte twice")
            codes.add(code)
        type_words.append((index, code, count, valid))
    types = [None] * TYPES
    for index, code, count, valid in type_words:
        entries = []
        base = p.OFG_IMG_TEMPLATE + index * 4 * TEMPLATE_ENTRIES
        for position in range(TEMPLATE_ENTRIES):
            (word,) = struct.unpack_from("<I", image, base + 4 * position)
            if position < count:
                entries.append(decode_entry(word))
            else:
                _check(word == 0, p.OFG_LD_TEMPLATE, "entry past the count")
        _check_template(entries)
        if valid:
            types[index] = MessageType(code, entries)

    quantizers = []
    for feature in range(FEATURES):
        offset, shift = struct.unpack_from("<qB", image, p.OFG_IMG_QUANT + 16 * feature)
        spare = image[p.OFG_IMG_QUANT + 16 * feature + 9:p.OFG_IMG_QUANT + 16 * feature + 16]
        _check(shift <= 63 and not any(spare), p.OFG_LD_QUANT, "shift")
        quantizers.append((offset, shift))

    # directory: range, overlap, tiling, driving features
    count = shape_group_nodes(shape)
    runs = {}
    for feature in range(FEATURES):
        for group in range(GROUPS):
            (word,) = struct.unpack_from("<H", image, directory_offset(feature, group))
            start = (word >> p.OFG_DIR_START_LSB) & 0x7F
            length = (word >> p.OFG_DIR_LEN_LSB) & 0xFF
            _check(word >> 15 == 0, p.OFG_LD_DIRECTORY, "directory reserved bit")
            _check(length or word == 0, p.OFG_LD_DIRECTORY, "empty run with a start")
            _check(start + length <= count, p.OFG_LD_DIRECTORY, "run past the list")
            if length:
                runs[(feature, group)] = (start, length)
    for group in range(GROUPS):
        owner = [None] * count
        for (feature, run_group), (start, length) in runs.items():
            if run_group != group:
                continue
            for index in range(start, start + length):
                _check(owner[index] is None, p.OFG_LD_OVERLAP, "runs overlap")
                owner[index] = feature
    for group in range(GROUPS):
        total = sum(length for (_feature, run_group), (_start, length) in runs.items()
                    if run_group == group)
        _check(total == count, p.OFG_LD_RUN_SUM, "run lengths")
    driving = {feature for feature, _group in runs}
    _check(len(driving) <= DRIVING_MAX, p.OFG_LD_DRIVING, "driving features")

    # node lists: every position once, nothing past the node count
    trees = [Tree(depth, [0] * (1 << depth), [0] * (1 << depth), [0] * (1 << depth))
             for _ in range(GROUPS * per_group)]
    lists = [[None] * count for _ in range(GROUPS)]
    seen = set()
    for (feature, group), (start, length) in runs.items():
        for index in range(start, start + length):
            (word,) = struct.unpack_from("<I", image, record_offset(group, index))
            position = (word >> p.OFG_REC_POS_LSB) & 0x7F
            heap = position & ((1 << depth) - 1)
            _check(word >> 23 == 0 and heap != 0, p.OFG_LD_COVERAGE, "record")
            _check((group, position) not in seen, p.OFG_LD_COVERAGE, "doubled node")
            seen.add((group, position))
            tree = trees[group * per_group + (position >> depth)]
            tree.features[heap] = feature
            tree.thresholds[heap] = _s16(word & 0xFFFF)
            lists[group][index] = (feature, position, tree.thresholds[heap])
    _check(len(seen) == GROUPS * count, p.OFG_LD_COVERAGE, "missing node")
    for group in range(GROUPS):
        for index in range(count, LIST_RECORDS):
            (word,) = struct.unpack_from("<I", image, record_offset(group, index))
            _check(word == 0, p.OFG_LD_COVERAGE, "record past the node count")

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
    used = driving
    for message_type in types:
        if message_type is None:
            continue
        landed = {entry.feature for entry in message_type.entries
                  if entry.kind in (KIND_DERIVED, KIND_CONST)
                  or (entry.kind == KIND_FIELD and entry.land)}
        _check(used <= landed, p.OFG_LD_DELIVERY, "feature not delivered")

    return Profile(ensemble=ensemble, types=types, quantizers=quantizers, buy=buy, sell=sell,
                   early=bool(flags & 1), ewma_k=ewma_k, lists=lists)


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
            if not entry.land:
                continue
        else:
            # derived and constant entries land, and their bits 22:16 are 0
            _check(entry.land and entry.role == 0 and not entry.signed and not entry.little
                   and entry.width == 1, p.OFG_LD_TEMPLATE, "derived or constant bits")
        if entry.kind == KIND_DERIVED:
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
