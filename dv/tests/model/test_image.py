# ============================================================================
# test_image.py
# Image builder, packed node lists and loader checks
# ============================================================================

import struct
import zlib

import pytest

from ofgmodel import params as p
from ofgmodel.corrupt import bad_images, group_runs
from ofgmodel.ensemble import GROUPS, random_ensemble, shape_group_nodes
from ofgmodel.image import (IMAGE_BYTES, LANES, build_image, image_crc, landing_order, load_code,
                            parse_image, place_nodes, record_offset)
from ofgmodel.profile import KIND_DERIVED
from ofgmodel.profiles import (WIDE_DERIVED, byte_fields_profile, standard_profile,
                               throughput_profile, wide_depth4_profile, wide_depth6_profile,
                               wide_depth7_profile)

WIDE_PROFILES = [wide_depth4_profile, wide_depth6_profile, wide_depth7_profile]


def same_profile(loaded, profile):
    assert (loaded.shape, loaded.buy, loaded.sell, loaded.early, loaded.ewma_k) == (
        profile.shape, profile.buy, profile.sell, profile.early, profile.ewma_k)
    assert loaded.quantizers == profile.quantizers
    for original, parsed in zip(profile.types, loaded.types):
        assert (original is None) == (parsed is None)
        if original:
            assert parsed.code == original.code and parsed.entries == original.entries
    for original, parsed in zip(profile.ensemble.trees, loaded.ensemble.trees):
        assert parsed.leaves == original.leaves
        assert parsed.thresholds[1:] == original.thresholds[1:]
        assert parsed.features[1:] == original.features[1:]


@pytest.mark.parametrize("shape", [0, 1, 2, 3])
def test_round_trip(shape):
    profile = standard_profile(shape, seed=3 + shape, early=shape == 2)
    image, _placement = build_image(profile)
    assert len(image) == IMAGE_BYTES == 16 * p.OFG_IMG_BEATS
    same_profile(parse_image(image, crc=zlib.crc32(image)), profile)


@pytest.mark.parametrize("make", WIDE_PROFILES)
def test_largest_profiles_load(make):
    profile = make(seed=7)
    image, placement = build_image(profile)
    same_profile(parse_image(image), profile)
    driving = {feature for feature, _group in placement.directory}
    assert len(driving) == 32
    for message_type in profile.types:
        if message_type:
            assert len(message_type.entries) == 32
            assert sum(entry.kind == KIND_DERIVED for entry in message_type.entries) == 6


def test_depth7_profile_runs():
    profile = wide_depth7_profile(seed=3)
    _image, placement = build_image(profile)
    for group in range(GROUPS):
        lengths = sorted(length for (_f, g), (_s, length) in placement.directory.items()
                         if g == group)
        assert lengths == [1] + [9] * 14


def test_depth6_profile_runs():
    _image, placement = build_image(wide_depth6_profile(seed=3))
    lengths = {length for _key, (_start, length) in placement.directory.items()}
    assert lengths == {3, 4}


# ----------------------------------------------------------------------------
# Packed lists
# ----------------------------------------------------------------------------
@pytest.mark.parametrize("shape", [0, 1, 2, 3])
def test_runs_tile_every_list(shape):
    profile = standard_profile(shape, seed=30 + shape)
    image, placement = build_image(profile)
    count = shape_group_nodes(shape)
    for group in range(GROUPS):
        position = 0
        for start, length, _feature in group_runs(image, group):
            assert start == position
            position += length
        assert position == count == len(placement.lists[group])
        for index in range(count, 128):
            assert struct.unpack_from("<I", image, record_offset(group, index))[0] == 0


def test_record_layout():
    profile = standard_profile(0, seed=12)
    image, placement = build_image(profile)
    group, index = 5, 77
    feature, position, threshold = placement.lists[group][index]
    (word,) = struct.unpack_from("<I", image, 0x1480 + 4 * (128 * group + index))
    assert word == (threshold & 0xFFFF) | (position << 16)
    start, length = placement.directory[(feature, group)]
    (entry,) = struct.unpack_from("<H", image, 0xC80 + 2 * (16 * feature + group))
    assert entry == start | (length << 7) and start <= index < start + length


def test_builder_spreads_beats_over_lanes():
    """Consecutive features of the landing order holding at most 32 records of a
    group sit on distinct lanes."""
    for make in WIDE_PROFILES:
        profile = make(seed=11)
        order = landing_order(profile)
        _image, placement = build_image(profile)
        assert order[-6:] == WIDE_DERIVED or set(WIDE_DERIVED) <= set(order)
        for group in range(GROUPS):
            for first in range(len(order)):
                for last in range(first + 1, len(order) + 1):
                    window = order[first:last]
                    total = sum(placement.directory.get((f, group), (0, 0))[1] for f in window)
                    if total > LANES:
                        break
                    assert max(placement.lane_counts(window, group)) <= 1, (make, group, window)


def test_derived_features_land_together():
    profile = wide_depth4_profile(seed=5)
    order = landing_order(profile)
    positions = sorted(order.index(feature) for feature in WIDE_DERIVED)
    assert positions == list(range(positions[0], positions[0] + 6))
    _image, placement = build_image(profile)
    assert placement.lane_load(WIDE_DERIVED) <= 1


def test_single_feature_drives_a_whole_group():
    profile = standard_profile(3, seed=4)
    tree = profile.ensemble.trees[0]
    tree.features = [0] + [2] * 127
    image, placement = build_image(profile)
    assert placement.directory[(2, 0)] == (0, 127)
    assert placement.lane_load([2]) == 4
    assert load_code(image) == 0


def test_every_lane_at_most_four_records():
    for shape in range(4):
        profile = standard_profile(shape, seed=60 + shape)
        _image, placement = build_image(profile)
        assert placement.lane_load(profile.ensemble.used_features()) <= 4


def test_explicit_order_is_kept():
    profile = throughput_profile(seed=2)
    features = sorted(profile.ensemble.used_features(), reverse=True)
    _image, placement = build_image(profile, order=features)
    for group in range(GROUPS):
        runs = sorted((start, feature) for (feature, g), (start, _l) in placement.directory.items()
                      if g == group)
        ranked = [feature for _start, feature in runs]
        assert ranked == [feature for feature in features if feature in ranked]


# ----------------------------------------------------------------------------
# Loader checks
# ----------------------------------------------------------------------------
@pytest.mark.parametrize("make", [lambda: standard_profile(0, seed=2),
                                  lambda: standard_profile(3, seed=2),
                                  lambda: wide_depth4_profile(seed=2),
                                  lambda: wide_depth7_profile(seed=2)])
def test_bad_images_give_their_codes(make):
    profile = make()
    image, _placement = build_image(profile)
    faults = bad_images(image, profile)
    names = {fault.name for fault in faults}
    assert {"crc", "length", "run_past_list", "runs_overlap", "run_lengths", "missing_position",
            "doubled_position", "leaf_distance", "feature_not_delivered"} <= names
    for fault in faults:
        assert load_code(fault.image, fault.length, fault.crc) == fault.code, fault.name
    assert load_code(image, len(image), image_crc(image)) == 0


def test_thirty_third_driving_feature_refused():
    profile = wide_depth4_profile(seed=4)
    image, _placement = build_image(profile)
    names = {fault.name: fault for fault in bad_images(image, profile)}
    assert names["driving_33"].code == p.OFG_LD_DRIVING == 0x1E


def test_builder_image_of_33_features_refused():
    profile = standard_profile(0, seed=5)
    profile.ensemble = random_ensemble(0, 5, range(33))
    image, _placement = build_image(profile)
    assert load_code(image) == p.OFG_LD_DRIVING


def test_new_codes():
    assert (p.OFG_LD_DIRECTORY, p.OFG_LD_OVERLAP, p.OFG_LD_RUN_SUM, p.OFG_LD_DRIVING,
            p.OFG_LD_COVERAGE, p.OFG_LD_DELIVERY) == (0x17, 0x1D, 0x1F, 0x1E, 0x18, 0x1A)


def test_header_layout():
    profile = standard_profile(1, seed=2, early=True)
    image, _placement = build_image(profile)
    magic, version, shape, flags = struct.unpack_from("<IHBB", image, 0)
    assert image[:4] == b"OFGB"
    assert (magic, version, shape, flags) == (p.OFG_IMG_MAGIC, 2, 1, 1)


def test_byte_fields_profile():
    profile = byte_fields_profile(0, seed=3)
    image, placement = build_image(profile)
    same_profile(parse_image(image), profile)
    assert len({feature for feature, _group in placement.directory}) == 32


def test_place_nodes_default_order():
    profile = standard_profile(2, seed=8)
    placement = place_nodes(profile.ensemble)
    image, _same = build_image(profile, placement=placement)
    assert load_code(image) == 0


def edited(image, offset, form, value):
    data = bytearray(image)
    struct.pack_into(form, data, offset, value)
    return bytes(data)


def test_header_checks_cover_shape_flags_and_reserved_bytes():
    image, _placement = build_image(standard_profile(0, seed=6))
    assert load_code(edited(image, p.OFG_HDR_SHAPE, "<B", 4)) == p.OFG_LD_HEADER
    assert load_code(edited(image, p.OFG_HDR_FLAGS, "<B", 2)) == p.OFG_LD_HEADER
    assert load_code(edited(image, 0x7F, "<B", 1)) == p.OFG_LD_HEADER
    assert load_code(edited(image, 0x60, "<B", 1)) == p.OFG_LD_HEADER


def test_type_table_checks_every_entry():
    profile = standard_profile(0, seed=7)
    image, _placement = build_image(profile)
    free = next(index for index, entry in enumerate(profile.types) if entry is None)
    at = p.OFG_IMG_TYPES + 2 * free
    assert load_code(edited(image, at, "<H", 33 << 8)) == p.OFG_LD_TYPES
    assert load_code(edited(image, at, "<H", 1 << 14)) == p.OFG_LD_TYPES
    assert load_code(edited(image, at, "<H", 0x00FF)) == 0

    # a type that is not valid still has its template checked against its count
    template = p.OFG_IMG_TEMPLATE + 128 * free
    assert load_code(edited(image, template, "<I", 0x4080_0000)) == p.OFG_LD_TEMPLATE
    counted = edited(edited(image, at, "<H", 1 << 8), template, "<I", 0x4080_0000)
    assert load_code(counted) == 0
    assert load_code(edited(image, at, "<H", 1 << 8)) == p.OFG_LD_TEMPLATE


def test_template_entry_bits():
    profile = standard_profile(0, seed=8)
    image, _placement = build_image(profile)
    valid = next(index for index, entry in enumerate(profile.types) if entry is not None)
    entries = profile.types[valid].entries
    base = p.OFG_IMG_TEMPLATE + 128 * valid

    def word(position):
        return struct.unpack_from("<I", image, base + 4 * position)[0]

    # derived and constant entries land and keep bits 22:16 at 0
    for position, entry in enumerate(entries):
        if entry.kind == KIND_DERIVED or entry.kind == 3:
            for bits in (1 << 16, 1 << 19, 1 << 20, 1 << 21):
                assert load_code(edited(image, base + 4 * position, "<I",
                                        word(position) | bits)) == p.OFG_LD_TEMPLATE
            assert load_code(edited(image, base + 4 * position, "<I",
                                    word(position) & ~(1 << 23))) == p.OFG_LD_TEMPLATE

    # every field width loads when the fields stay in order of their last byte
    fields = [position for position, entry in enumerate(entries)
              if entry.kind == 1 and entry.land and not entry.role]
    last = fields[-1]
    assert all(entries[last].last_byte >= entry.last_byte for entry in entries if entry.kind == 1)
    for width in range(8):
        moved = (word(last) & ~(7 << 16) & ~0xFFFF) | width << 16 | (entries[last].last_byte + 1)
        assert load_code(edited(image, base + 4 * last, "<I", moved)) == 0, width

    # the feature id of a field that does not land is not checked
    key = next(position for position, entry in enumerate(entries) if not entry.land)
    taken = entries[fields[0]].feature
    shared = (word(key) & ~(0x3F << 24)) | taken << 24
    assert load_code(edited(image, base + 4 * key, "<I", shared)) == 0
