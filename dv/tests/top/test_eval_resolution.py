# ============================================================================
# test_eval_resolution.py
# Trees resolve on their path, not on every node
# ============================================================================

import random

import cocotb

from ofgmodel.ensemble import Ensemble, Tree, shape_depth, shape_trees
from ofgmodel.feed import Quote, build_body
from ofgmodel.profile import MessageType
from ofgtb import Testbench
from tbx_host import engine_light, latency_limit, measure
from tbx_profiles import key_entry, make_profile, tiled_fields

KEYS = [0x0070_0000 + index for index in range(4)]
BODY_LENGTH = 200
LATE_FEATURE = 6
ROOT_FEATURE = 0
LEFT_VALUE = -5000
RIGHT_VALUE = 20000


def late_template():
    """Six early fields behind the key, one field in the last two bytes."""
    early, _end = tiled_fields(5, [dict(width=2, feature=feature, signed=True)
                                   for feature in range(6)])
    late, end = tiled_fields(BODY_LENGTH - 2, [dict(width=2, feature=LATE_FEATURE, signed=True)])
    assert end == BODY_LENGTH
    return MessageType(0x71, [key_entry(1)] + early + late)


def root_split_ensemble(shape, seed):
    """Root on an early feature, left subtree on early features, right on the late one."""
    rng = random.Random(seed)
    depth = shape_depth(shape)
    trees = []
    for _ in range(shape_trees(shape)):
        features = [0, ROOT_FEATURE]
        thresholds = [0, rng.randint(0, 10000)]
        for heap in range(2, 1 << depth):
            level = heap.bit_length() - 1
            left = heap >> (level - 1) == 2
            features.append(rng.randint(1, 5) if left else LATE_FEATURE)
            thresholds.append(rng.randint(-15000, 15000))
        leaves = [rng.randint(-3000, 3000) for _ in range(1 << depth)]
        trees.append(Tree(depth, features, thresholds, leaves))
    return Ensemble(shape, trees)


async def resolution_run(dut, shape, seed):
    tb = Testbench(dut, seed=seed)
    await tb.start()
    profile = make_profile(root_split_ensemble(shape, seed), [late_template()])
    await engine_light(tb, profile, KEYS)

    seq = 0x7000
    for index in range(12):
        bodies = []
        for position in range(3):
            root = LEFT_VALUE if (index + position) % 3 else RIGHT_VALUE
            quote = Quote(tb.rng.choice(KEYS), fill={ROOT_FEATURE: root})
            bodies.append(build_body(tb.rng, profile, 0, BODY_LENGTH, quote, tb.model.feed))
        tb.send(tb.datagram(seq, bodies))
        seq += len(bodies)
    await tb.drain()

    limit = latency_limit(shape)
    early = [(latency, message) for latency, message in tb.board.latencies
             if message.values[ROOT_FEATURE] <= 10000]
    late = [(latency, message) for latency, message in tb.board.latencies
            if message.values[ROOT_FEATURE] > 10000]
    assert early and late, f"{len(early)} root-decided and {len(late)} late messages measured"
    for latency, message in early:
        assert message.needed_byte < 20, f"seq {message.seq:#x}: model needs byte " \
                                         f"{message.needed_byte}, the late field is off the path"
    worst_early = max(latency for latency, _message in early)
    worst_late = max(latency for latency, _message in late)
    measure(tb, "resolution", shape=shape, root_decided_worst=worst_early,
            late_worst=worst_late, limit=limit, count=len(early) + len(late))
    slow = [(latency, message.seq) for latency, message in early + late if latency > limit]
    assert not slow, f"{len(slow)} triggers over {limit} cycles, first (cycles, seq) {slow[0]}"
    assert min(latency for latency, _message in early + late) > 0, "trigger ahead of its data"
    await tb.finish()


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_root_decides_depth4(dut):
    await resolution_run(dut, 0, 411)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_root_decides_depth6(dut):
    await resolution_run(dut, 2, 412)
