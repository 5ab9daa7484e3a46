# ============================================================================
# corrupt.py
# Images with one deliberate fault each
# ============================================================================

import struct
from dataclasses import dataclass

from . import params as p
from .ensemble import LANE_BANKS
from .image import ROWS, image_crc


@dataclass
class BadImage:
    name: str
    image: bytes
    length: int
    crc: int
    code: int


def _first_node(image):
    """(lane bank, row, lane) of the first non-empty record listed in the directory."""
    for feature in range(64):
        for bank in range(LANE_BANKS):
            (word,) = struct.unpack_from("<H", image,
                                         p.OFG_IMG_DIRECTORY + 2 * (feature * LANE_BANKS + bank))
            if (word >> 5) & 0x3F:
                return feature, bank, word & 0x1F
    raise ValueError("image has no nodes")


def _listed_rows(image):
    for feature in range(64):
        for bank in range(LANE_BANKS):
            (word,) = struct.unpack_from("<H", image,
                                         p.OFG_IMG_DIRECTORY + 2 * (feature * LANE_BANKS + bank))
            first, count = word & 0x1F, (word >> 5) & 0x3F
            for row in range(first, first + count):
                yield bank, row


def _has_empty_lane(image, group):
    for bank, row in _listed_rows(image):
        if bank // 4 == group:
            for lane in range(8):
                if image[_node_offset(bank, row, lane) + 2] & 0x7F == 0:
                    return True
    return False


def _node_offset(bank, row, lane):
    return p.OFG_IMG_NODES + (bank * ROWS + row) * 32 + 4 * lane


def bad_images(image, profile):
    """One image per loader check, every other check passing."""
    faults = []

    def add(name, mutate, code, length=len(image), crc=None):
        data = bytearray(image)
        mutate(data)
        data = bytes(data)
        faults.append(BadImage(name, data, length, image_crc(data) if crc is None else crc, code))

    def keep(_data):
        pass

    add("crc", keep, p.OFG_LD_CRC, crc=image_crc(image) ^ 0x0000_0100)
    add("length", keep, p.OFG_LD_LENGTH, length=len(image) - 16)
    add("magic", lambda d: struct.pack_into("<I", d, p.OFG_HDR_MAGIC, 0x12345678), p.OFG_LD_HEADER)
    add("header_reserved", lambda d: d.__setitem__(p.OFG_HDR_EWMA_K + 5, 1), p.OFG_LD_HEADER)
    add("ewma_k", lambda d: d.__setitem__(p.OFG_HDR_EWMA_K, 16), p.OFG_LD_HEADER)
    add("sell_not_below_buy",
        lambda d: struct.pack_into("<i", d, p.OFG_HDR_SELL, profile.buy), p.OFG_LD_THRESHOLD)
    add("buy_range", lambda d: struct.pack_into("<i", d, p.OFG_HDR_BUY, 1 << 23), p.OFG_LD_THRESHOLD)

    valid = [index for index, message_type in enumerate(profile.types) if message_type]
    if len(valid) >= 2:
        first, second = valid[:2]

        def duplicate_code(data):
            (word,) = struct.unpack_from("<H", data, p.OFG_IMG_TYPES + 2 * first)
            (other,) = struct.unpack_from("<H", data, p.OFG_IMG_TYPES + 2 * second)
            struct.pack_into("<H", data, p.OFG_IMG_TYPES + 2 * second, (other & 0xFF00) | (word & 0xFF))
        add("type_code_twice", duplicate_code, p.OFG_LD_TYPES)

    def template_order(data):
        entries = profile.types[valid[0]].entries
        fields = [index for index, entry in enumerate(entries) if entry.kind == 1]
        base = p.OFG_IMG_TEMPLATE + valid[0] * 128
        for low, high in zip(fields, fields[1:]):
            if entries[low].last_byte < entries[high].last_byte:
                low_word = data[base + 4 * low:base + 4 * low + 4]
                data[base + 4 * low:base + 4 * low + 4] = data[base + 4 * high:base + 4 * high + 4]
                data[base + 4 * high:base + 4 * high + 4] = low_word
                return
        raise ValueError("no field pair to swap")
    add("template_order", template_order, p.OFG_LD_TEMPLATE)

    add("quant_shift", lambda d: d.__setitem__(p.OFG_IMG_QUANT + 16 * 5 + 8, 64), p.OFG_LD_QUANT)

    feature, bank, row = _first_node(image)
    directory = p.OFG_IMG_DIRECTORY + 2 * (feature * LANE_BANKS + bank)
    add("directory_range", lambda d: struct.pack_into("<H", d, directory, 31 | (2 << 5)),
        p.OFG_LD_DIRECTORY)

    def missing_node(data):
        for lane in range(8):
            offset = _node_offset(bank, row, lane)
            if data[offset + 2] & 0x7F:
                struct.pack_into("<I", data, offset, 0)
                return
    add("missing_node", missing_node, p.OFG_LD_COVERAGE)

    def duplicate_node(data):
        source = _node_offset(bank, row, 0)
        for other_bank, other_row in _listed_rows(image):
            if other_bank // 4 != bank // 4:
                continue
            for lane in range(8):
                target = _node_offset(other_bank, other_row, lane)
                if data[target + 2] & 0x7F == 0:
                    data[target:target + 4] = data[source:source + 4]
                    return
        raise ValueError("no empty lane in the group")
    if _has_empty_lane(image, bank // 4):
        add("duplicate_node", duplicate_node, p.OFG_LD_COVERAGE)

    def leaf_distance(data):
        offset = p.OFG_IMG_LEAVES + 8 * 3
        (word,) = struct.unpack_from("<Q", data, offset)
        struct.pack_into("<Q", data, offset, word ^ (1 << p.OFG_LEAF_DMIN_LSB))
    add("leaf_distance", leaf_distance, p.OFG_LD_LEAVES)

    def undelivered(data):
        spare = next(f for f in range(64) if f not in profile.ensemble.used_features()
                     and not any(e.feature == f for t in profile.types if t for e in t.entries))
        struct.pack_into("<H", data, directory, 0)
        struct.pack_into("<H", data, p.OFG_IMG_DIRECTORY + 2 * (spare * LANE_BANKS + bank),
                         row | ((struct.unpack_from("<H", image, directory)[0] >> 5) << 5))
    add("feature_not_delivered", undelivered, p.OFG_LD_DELIVERY)
    return faults
