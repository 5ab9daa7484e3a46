#!/usr/bin/env python3
# ============================================================================
# map_capacity.py
# Key map refusals over sets of random keys
# ============================================================================

import argparse
import collections
import multiprocessing
import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from ofgmodel.instruments import ST_OK, InstrumentMap  # noqa: E402

KEYS = 4096


def measure(seed):
    """Refused inserts, the index of the first one and the moves, for one set of keys."""
    table = InstrumentMap()
    keys = random.Random(seed).sample(range(1 << 32), KEYS)
    refused = []
    moves = 0
    for index, key in enumerate(keys):
        edit = table.edit_map(key, index, 0, True, False)
        if edit.code != ST_OK:
            refused.append(index)
        elif edit.move is not None:
            moves += 1
    return seed, len(refused), (refused[0] if refused else None), moves


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sets", type=int, default=10000)
    parser.add_argument("--jobs", type=int, default=1)
    args = parser.parse_args()

    histogram = collections.Counter()
    move_counts = collections.Counter()
    first = None
    worst = []
    with multiprocessing.Pool(args.jobs) as pool:
        results = sorted(pool.imap_unordered(measure, range(args.sets), chunksize=16))
    for seed, count, index, moves in results:
        histogram[count] += 1
        move_counts[moves] += 1
        if index is not None:
            first = index if first is None else min(first, index)
        if not worst or count > worst[0][0]:
            worst = [(count, seed)]
        elif count == worst[0][0]:
            worst.append((count, seed))
    print("sets of %d random keys: %d" % (KEYS, args.sets))
    for count in sorted(histogram):
        print("  %d refused: %d sets" % (count, histogram[count]))
    print("inserts before the earliest refusal: %s" % first)
    print("seeds with the most refusals: %s" % " ".join(str(seed) for _, seed in worst[:10]))
    print("moves per set: %s" % " ".join("%d:%d" % (moves, sets)
                                         for moves, sets in sorted(move_counts.items())))
    busiest = max(move_counts)
    print("seeds with %d moves: %s" % (busiest, " ".join(
        str(seed) for seed, _count, _index, moves in results if moves == busiest)[:200]))


if __name__ == "__main__":
    main()
