# ============================================================================
# test_canary_stop.py
# Urgent commands stopping a canary in the engine model
# ============================================================================

import random

import pytest

from ofgmodel import params as p
from ofgmodel.canary import CanaryRun, Vector, passing_vectors, spoil
from ofgmodel.engine import Command, Engine
from ofgmodel.image import build_image
from ofgmodel.profiles import standard_profile
from ofgmodel.vectors import canary_rows

LOAD = p.OFG_OP_MDL_LOAD
CANARY = p.OFG_OP_MDL_CANARY
COMMIT = p.OFG_OP_MDL_COMMIT
ROLLBACK = p.OFG_OP_MDL_ROLLBACK


@pytest.fixture(scope="module")
def profiles():
    return standard_profile(1, seed=71), standard_profile(1, seed=72)


def serving(profiles):
    """Bank 0 active with no previous bank, bank 1 loaded clean."""
    engine = Engine()
    for bank, profile in enumerate(profiles):
        image, _placement = build_image(profile)
        assert engine.load(bank, image) == p.OFG_ST_OK
    assert engine.commit(0, tag=200, force=True) is None
    engine._start(0)
    engine.take_written()
    return engine


def vectors_of(profile, count, seed=5):
    return passing_vectors(profile, canary_rows(profile, random.Random(seed), count))


def codes(engine):
    return [(item.tag, item.op, item.code, item.detail) for item in engine.take_written()]


# ----------------------------------------------------------------------------
# Urgent count
# ----------------------------------------------------------------------------
def test_urgent_commands():
    assert Command(ROLLBACK, 1).urgent
    assert Command(COMMIT, 1, force=True).urgent
    assert not Command(COMMIT, 1, force=False).urgent
    assert not Command(CANARY, 1).urgent and not Command(LOAD, 1).urgent


def test_urgent_counted_until_taken(profiles):
    engine = serving(profiles)
    vectors = vectors_of(profiles[1], 4)
    engine.post(Command(CANARY, 1, bank=1, vectors=vectors))
    assert engine.running is not None and engine.urgent == 0

    # behind the running canary nothing is taken, a plain commit counts nothing
    engine.post(Command(COMMIT, 2, bank=1, force=False))
    assert engine.urgent == 0 and len(engine.queue) == 1
    engine.post(Command(COMMIT, 3, bank=1, force=True), compared=1)
    assert engine.urgent == 0 and not engine.queue and engine.running is None


# ----------------------------------------------------------------------------
# Stop and the status word
# ----------------------------------------------------------------------------
def test_stop_writes_stopped_with_vectors_compared(profiles):
    engine = serving(profiles)
    vectors = vectors_of(profiles[1], 6)
    engine.post(Command(CANARY, 1, bank=1, vectors=vectors))
    engine.post(Command(ROLLBACK, 2), compared=4)
    assert codes(engine) == [(1, CANARY, p.OFG_ST_STOPPED, 4), (2, ROLLBACK, p.OFG_ST_NO_PREVIOUS, 0)]
    assert not engine.banks[1].canary
    assert engine.canary_registers() == (4, 0, 0, 0)


def test_detail_byte_keeps_low_bits():
    run = CanaryRun(bank=1, tag=1, count=400)
    outcome = run.stopped(300)
    assert (outcome.code, outcome.detail, outcome.checked) == (p.OFG_ST_STOPPED, 300 & 0xFF, 300)


def test_result_known_by_the_stop_is_kept(profiles):
    engine = serving(profiles)
    vectors = vectors_of(profiles[1], 3)
    engine.post(Command(CANARY, 1, bank=1, vectors=vectors))
    engine.post(Command(COMMIT, 2, bank=1, force=True), compared=3)
    assert codes(engine)[0] == (1, CANARY, p.OFG_ST_OK, 0)
    assert engine.canary_registers() == (3, 0, 0, 0)

    # one vector short of the end is a stop
    engine = serving(profiles)
    engine.post(Command(CANARY, 1, bank=1, vectors=vectors))
    engine.post(Command(COMMIT, 2, bank=1, force=True), compared=2)
    assert codes(engine)[0] == (1, CANARY, p.OFG_ST_STOPPED, 2)


def test_mismatch_found_by_the_stop_is_kept(profiles):
    engine = serving(profiles)
    vectors = spoil(vectors_of(profiles[1], 5), 1, 9)
    engine.post(Command(CANARY, 1, bank=1, vectors=vectors))
    engine.post(Command(ROLLBACK, 2), compared=2)
    assert codes(engine)[0] == (1, CANARY, p.OFG_ST_MISMATCH, 1)
    checked, index, expected, _score = engine.canary_registers()
    assert checked is None and index == 0x8000_0001
    assert expected == vectors[1].expected & 0xFFFF_FFFF

    # compared up to the mismatching vector only: not known yet
    engine = serving(profiles)
    engine.post(Command(CANARY, 1, bank=1, vectors=vectors))
    engine.post(Command(ROLLBACK, 2), compared=1)
    assert codes(engine)[0] == (1, CANARY, p.OFG_ST_STOPPED, 1)
    assert engine.canary_registers() == (1, 0, 0, 0)


def test_canary_ending_without_stop(profiles):
    engine = serving(profiles)
    engine.post(Command(CANARY, 1, bank=1, vectors=vectors_of(profiles[1], 2)))
    engine.canary_ends()
    assert codes(engine) == [(1, CANARY, p.OFG_ST_OK, 0)] and engine.banks[1].canary
    with pytest.raises(RuntimeError):
        engine.canary_ends()


# ----------------------------------------------------------------------------
# Commands queued ahead of the urgent one
# ----------------------------------------------------------------------------
def test_load_canary_commit_then_rollback(profiles):
    """The queue of the design review case: the canary stops, the commit
    without force is refused, the rollback follows in queue order."""
    engine = serving(profiles)
    image, _placement = build_image(profiles[1])
    engine.post(Command(LOAD, 1, bank=1, image=image))
    engine.post(Command(CANARY, 2, bank=1, vectors=vectors_of(profiles[1], 4)))
    engine.post(Command(COMMIT, 3, bank=1, force=False))
    assert codes(engine) == [(1, LOAD, p.OFG_ST_OK, 0)] and engine.running is not None
    engine.post(Command(ROLLBACK, 4), compared=0)
    assert codes(engine) == [(2, CANARY, p.OFG_ST_STOPPED, 0),
                             (3, COMMIT, p.OFG_ST_NO_CANARY, 0),
                             (4, ROLLBACK, p.OFG_ST_NO_PREVIOUS, 0)]
    assert engine.armed is None and not engine.queue and engine.urgent == 0


def test_canary_meeting_queued_urgent_ends_at_once(profiles):
    """A second canary queued behind a running one and ahead of the urgent
    command ends at once, and its flag stays clear."""
    engine = serving(profiles)
    engine.post(Command(CANARY, 1, bank=1, vectors=vectors_of(profiles[1], 3)))
    engine.post(Command(CANARY, 2, bank=1, vectors=vectors_of(profiles[1], 3, seed=6)))
    engine.post(Command(COMMIT, 3, bank=1, force=True), compared=1)
    assert codes(engine) == [(1, CANARY, p.OFG_ST_STOPPED, 1), (2, CANARY, p.OFG_ST_STOPPED, 0)]
    assert engine.canary_registers() == (0, 0, 0, 0) and not engine.banks[1].canary
    assert engine.armed == (1, None, 3)
    engine._start(10)
    assert codes(engine) == [(3, COMMIT, p.OFG_ST_OK, 0)] and engine.active == 1


def test_canary_behind_taken_urgent_runs(profiles):
    """A refused urgent command leaves no switch armed, so the canary behind
    it runs as usual once mdl has taken the urgent one."""
    engine = serving(profiles)
    engine.post(Command(ROLLBACK, 1))
    engine.post(Command(CANARY, 2, bank=1, vectors=vectors_of(profiles[1], 3)))
    assert codes(engine) == [(1, ROLLBACK, p.OFG_ST_NO_PREVIOUS, 0)]
    assert engine.running is not None and engine.urgent == 0
    engine.canary_ends()
    assert codes(engine) == [(2, CANARY, p.OFG_ST_OK, 0)]


def test_refused_urgent_still_stops(profiles):
    """Previous bank intact when the rollback is rung, then cleared by a load
    queued ahead of it: the rollback is refused and the canary stops anyway."""
    engine = serving(profiles)
    assert engine.commit(1, tag=201, force=True) is None
    engine._start(1)
    assert engine.previous == 0
    engine.take_written()
    image, _placement = build_image(profiles[0])
    engine.post(Command(CANARY, 1, bank=0, vectors=vectors_of(profiles[0], 3)))
    engine.post(Command(LOAD, 2, bank=0, image=image))
    engine.post(Command(ROLLBACK, 3), compared=0)
    assert codes(engine) == [(1, CANARY, p.OFG_ST_STOPPED, 0), (2, LOAD, p.OFG_ST_OK, 0),
                             (3, ROLLBACK, p.OFG_ST_NO_PREVIOUS, 0)]


def test_commit_behind_passing_canary_waits(profiles):
    engine = serving(profiles)
    engine.post(Command(CANARY, 1, bank=1, vectors=vectors_of(profiles[1], 3)))
    engine.post(Command(COMMIT, 2, bank=1, force=False))
    assert codes(engine) == [] and engine.armed is None
    engine.canary_ends()
    assert codes(engine) == [(1, CANARY, p.OFG_ST_OK, 0)] and engine.armed == (1, None, 2)
    engine._start(5)
    assert codes(engine) == [(2, COMMIT, p.OFG_ST_OK, 0)]


def test_every_command_one_status(profiles):
    """Random queues of model commands, urgent ones stopping at random points:
    every posted command writes exactly one status word, and the urgent count
    returns to zero once the queue is empty."""
    rng = random.Random(77)
    images = [build_image(profile)[0] for profile in profiles]
    for _trial in range(200):
        engine = serving(profiles)
        tags = []
        for tag in range(1, rng.randint(2, 9)):
            kind = rng.choice([LOAD, CANARY, CANARY, COMMIT, COMMIT, ROLLBACK])
            bank = rng.randint(0, 1)
            if kind == LOAD:
                command = Command(LOAD, tag, bank=bank, image=images[bank])
            elif kind == CANARY:
                count = rng.randint(1, 4)
                vectors = vectors_of(profiles[bank], count, seed=tag)
                if rng.random() < 0.3:
                    vectors = spoil(vectors, rng.randrange(count), 1)
                command = Command(CANARY, tag, bank=bank, vectors=vectors)
            elif kind == COMMIT:
                command = Command(COMMIT, tag, bank=bank, force=rng.random() < 0.5)
            else:
                command = Command(ROLLBACK, tag)
            compared = rng.randint(0, engine.running.count) if engine.running else 0
            engine.post(command, compared=compared)
            tags.append(tag)
            if engine.running is not None and rng.random() < 0.3:
                engine.canary_ends()
            if engine.armed is not None and rng.random() < 0.5:
                engine._start(rng.getrandbits(32))
        while engine.running is not None or engine.queue:
            engine.canary_ends()
        engine._start(0)
        written = [item.tag for item in engine.take_written()]
        assert sorted(written) == tags, f"status words {written} for commands {tags}"
        assert engine.urgent == 0


def test_vector_list_shorter_than_count_is_caller_error():
    run = CanaryRun(bank=0, tag=1, count=2)
    with pytest.raises(ValueError):
        run.stopped(3)
    assert run.stopped(2).code == p.OFG_ST_OK
    assert Vector([0] * 64, 5).encode()[128:131] == bytes([5, 0, 0])


def test_read_error_outcomes(profiles):
    vectors = vectors_of(profiles[1], 6)
    run = CanaryRun.of(profiles[1], vectors, 1, 9)
    first = run.read_failed(0, p.OFG_LD_SLVERR)
    assert (first.code, first.detail, first.checked_counts()) == (p.OFG_LD_SLVERR, 0, {0})
    later = run.read_failed(4, p.OFG_LD_DECERR)
    assert (later.code, later.checked_counts()) == (p.OFG_LD_DECERR, {3, 4})
    assert not later.passed

    # a mismatch below the vector before the failing read decides the status
    spoiled = CanaryRun.of(profiles[1], spoil(vectors, 1), 1, 9)
    assert spoiled.read_failed(4, p.OFG_LD_SLVERR).code == p.OFG_ST_MISMATCH
    assert spoiled.read_failed(4, p.OFG_LD_SLVERR).mismatch.index == 1
    assert spoiled.read_failed(2, p.OFG_LD_SLVERR) is None
    assert spoiled.read_failed(1, p.OFG_LD_SLVERR).code == p.OFG_LD_SLVERR
