# ============================================================================
# test_trigger.py
# Admission and record order of the trigger model
# ============================================================================

from ofgmodel.regulator import TokenBucket
from ofgmodel.trigger import (CANCEL, CONFIRM, GLOBAL_REGULATOR, NO_GROUP_TOKEN, OUTPUT_BUSY,
                              SENT, TRIGGER, Offer, TriggerUnit)


def open_unit(groups=(0, 3), sigma=255):
    buckets = {index: TokenBucket() for index in list(groups) + [GLOBAL_REGULATOR]}
    for bucket in buckets.values():
        bucket.set(sigma, 1, 1)
        bucket.tokens = sigma
    return TriggerUnit(buckets)


def confirm_held(unit):
    """Two triggers of frame 0 leave, and the first confirm is held by tready."""
    unit.step(offer=Offer("a1", 0, 0))
    unit.step(offer=Offer("a2", 0, 0))
    unit.step()
    unit.step(tready=False, frame_end=(0, True))
    unit.run(4, tready=False)
    assert unit.presented[0] == CONFIRM and unit.presented[1].offer.key == "a1"


# ----------------------------------------------------------------------------
# Waiting trigger
# ----------------------------------------------------------------------------
def test_trigger_follows_held_confirm():
    unit = open_unit()
    confirm_held(unit)
    assert unit.step(tready=False, offer=Offer("b1", 0, 1)) is None
    unit.run(4, tready=False)
    unit.step(tready=False, frame_end=(1, True))
    unit.run(10)
    assert unit.records() == [(TRIGGER, "a1"), (TRIGGER, "a2"), (CONFIRM, "a1"),
                              (TRIGGER, "b1"), (CONFIRM, "a2"), (CONFIRM, "b1")]
    cycles = [cycle for cycle, _kind, _key in unit.stream]
    assert cycles[3] == cycles[2] + 1
    assert unit.counts[OUTPUT_BUSY] == 0 and unit.counts[SENT] == 3


def test_offers_behind_waiting_trigger():
    unit = open_unit()
    unit.buckets[3].set(1, 0, 1)
    unit.buckets[3].tokens = 1
    confirm_held(unit)
    assert unit.step(tready=False, offer=Offer("b1", 3, 1)) is None
    assert unit.step(tready=False, offer=Offer("b2", 3, 1)) == NO_GROUP_TOKEN
    assert unit.step(tready=False, offer=Offer("b3", 0, 1)) == OUTPUT_BUSY


def test_trigger_held_refuses_next():
    unit = open_unit()
    unit.step(tready=False, offer=Offer("a1", 0, 0))
    assert unit.step(tready=False, offer=Offer("a2", 0, 0)) == OUTPUT_BUSY
    assert unit.step(tready=True, offer=Offer("a3", 0, 0)) is None


# ----------------------------------------------------------------------------
# Halt
# ----------------------------------------------------------------------------
def test_halt_with_waiting_trigger():
    unit = open_unit()
    confirm_held(unit)
    unit.step(tready=False, offer=Offer("b1", 0, 1))
    unit.halt()
    unit.run(4, tready=False)
    unit.run(10)
    assert unit.records() == [(TRIGGER, "a1"), (TRIGGER, "a2"), (CONFIRM, "a1"),
                              (TRIGGER, "b1"), (CANCEL, "a2"), (CANCEL, "b1")]
