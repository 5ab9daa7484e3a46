# ============================================================================
# test_regulator.py
# Token buckets against the stream bound
# ============================================================================

import random

import pytest

from ofgmodel.regulator import TokenBucket, allowance, window_violations

SWEEP = [(1, 1, 5), (2, 2, 10), (4, 4, 20), (8, 8, 40), (16, 16, 80),
         (1, 1, 2), (2, 2, 4), (4, 4, 8), (8, 8, 16), (16, 16, 32)]


@pytest.mark.parametrize("sigma,num,den", SWEEP)
def test_greedy_bucket_meets_bound(sigma, num, den):
    bucket = TokenBucket()
    bucket.set(sigma, num, den)
    rng = random.Random(sigma * 100 + den)
    taken = []
    for cycle in range(3000):
        bucket.tick()
        if rng.random() < 0.7 and bucket.take():
            taken.append(cycle)
    assert not window_violations(taken, sigma, num, den)
    assert len(taken) >= (num * 3000) // den // 2


def test_lowering_sigma_clamps_tokens():
    bucket = TokenBucket()
    bucket.set(8, 1, 1)
    for _ in range(20):
        bucket.tick()
    assert bucket.tokens == 8
    bucket.set(2, 1, 40)
    assert bucket.tokens == 2 and bucket.fraction == 0
    bucket.set(0, 1, 40)
    assert not bucket.take() and bucket.tokens == 0


def test_violation_is_found():
    assert window_violations([0, 1], 1, 1, 5) == [(0, 1)]
    assert window_violations([0, 4], 1, 1, 5) == []
    assert allowance(8, 8, 40, 40) == 16
