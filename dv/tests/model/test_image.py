# ============================================================================
# test_image.py
# Image builder, placement and loader checks
# ============================================================================

import struct
import zlib

import pytest

from ofgmodel import params as p
from ofgmodel.corrupt import bad_images
from ofgmodel.image import (IMAGE_BYTES, build_image, image_crc, load_code, parse_image,
                            place_nodes)
from ofgmodel.profiles import standard_profile, throughput_profile


@pytest.mark.parametrize("shape", [0, 1, 2, 3])
def test_round_trip(shape):
    profile = standard_profile(shape, seed=3 + shape, early=shape == 2)
    image, _placement = build_image(profile)
    assert len(image) == IMAGE_BYTES == 16 * p.OFG_IMG_BEATS
    loaded = parse_image(image, crc=zlib.crc32(image))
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


def test_throughput_profile_rows():
    profile = throughput_profile(seed=1)
    placement = place_nodes(profile.ensemble)
    for message_type in profile.types:
        if message_type is None:
            continue
        landed = {entry.feature for entry in message_type.entries
                  if entry.kind != 1 or entry.land}
        assert len(landed) == 16
        assert max(placement.rows_per_bank(landed)) <= 4


def test_one_feature_per_row_and_row_budget():
    profile = standard_profile(3, seed=9, fields=20, derived_count=6, constants=2, length=60)
    placement = place_nodes(profile.ensemble)
    for bank, rows in enumerate(placement.rows):
        assert len(rows) <= 32
    owners = {}
    for (feature, bank), (first, count) in placement.directory.items():
        for row in range(first, first + count):
            assert (bank, row) not in owners
            owners[(bank, row)] = feature
    assert len(owners) == sum(len(rows) for rows in placement.rows)


def test_single_feature_drives_a_whole_group():
    profile = standard_profile(3, seed=4)
    for tree in profile.ensemble.trees[:1]:
        tree.features = [0] + [2] * 127
    image, placement = build_image(profile)
    assert sum(count for (feature, bank), (_f, count) in placement.directory.items()
               if feature == 2 and bank < 4) == 16
    assert load_code(image) == 0


def test_bad_images_give_their_codes():
    profile = standard_profile(0, seed=2)
    image, _placement = build_image(profile)
    faults = bad_images(image, profile)
    names = {fault.name for fault in faults}
    assert {"crc", "length", "missing_node", "leaf_distance", "feature_not_delivered"} <= names
    for fault in faults:
        assert load_code(fault.image, fault.length, fault.crc) == fault.code, fault.name
    assert load_code(image, len(image), image_crc(image)) == 0


def test_header_layout():
    profile = standard_profile(1, seed=2, early=True)
    image, _placement = build_image(profile)
    magic, version, shape, flags = struct.unpack_from("<IHBB", image, 0)
    assert image[:4] == b"OFGB"
    assert (magic, version, shape, flags) == (p.OFG_IMG_MAGIC, 1, 1, 1)
