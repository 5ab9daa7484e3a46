# ============================================================================
# test_trigger.py
# Admission and record order of the trigger model
# ============================================================================

from ofgmodel.regulator import TokenBucket
from ofgmodel.trigger import (CANCEL, CANCELS, CONFIRM, GLOBAL_REGULATOR, HALTED,
                              NO_GROUP_TOKEN, OUTPUT_BUSY, SENT, TABLE_ENTRIES, TABLE_FULL,
                              TRIGGER, Offer, TriggerUnit)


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
def waiting_behind_confirm(unit):
    """b1 of frame 1 is admitted behind the held confirm of a1."""
    confirm_held(unit)
    assert unit.step(tready=False, offer=Offer("b1", 0, 1)) is None
    unit.run(4, tready=False)
    assert unit.waiting is not None and unit.waiting.offer.key == "b1"


HALTED_STREAM = [(TRIGGER, "a1"), (TRIGGER, "a2"), (CONFIRM, "a1"), (CANCEL, "a2")]


def test_halt_withdraws_waiting_trigger():
    for release in (1, 2, 40):
        unit = open_unit()
        waiting_behind_confirm(unit)
        unit.halt()
        halt_first = unit.cycle + 1
        unit.run(release, tready=False)
        unit.run(20)
        assert unit.records() == HALTED_STREAM, release
        assert unit.withdrawn == [(halt_first, "b1")]
        assert unit.events.count((halt_first, HALTED)) == 1
        assert (unit.counts[SENT], unit.counts[HALTED], unit.counts[CANCELS]) == (2, 1, 1)
        assert not unit.entries and unit.presented is None


def test_halt_in_cycle_of_held_handshake():
    unit = open_unit()
    waiting_behind_confirm(unit)
    unit.halt()
    unit.step(tready=True)
    assert unit.stream[-1] == (unit.cycle, CONFIRM, "a1")
    assert unit.presented[0] == CANCEL and unit.presented[1].offer.key == "a2"
    unit.run(10)
    assert unit.records() == HALTED_STREAM
    assert (unit.counts[SENT], unit.counts[HALTED], unit.counts[CANCELS]) == (2, 1, 1)


def test_handshake_before_halt_lets_trigger_leave():
    unit = open_unit()
    waiting_behind_confirm(unit)
    unit.step(tready=True)
    unit.halt()
    unit.run(10)
    assert unit.records() == [(TRIGGER, "a1"), (TRIGGER, "a2"), (CONFIRM, "a1"),
                              (TRIGGER, "b1"), (CANCEL, "a2"), (CANCEL, "b1")]
    assert not unit.withdrawn
    assert (unit.counts[SENT], unit.counts[HALTED], unit.counts[CANCELS]) == (3, 0, 2)


def test_withdrawal_counted_after_halted_refusals():
    unit = open_unit()
    waiting_behind_confirm(unit)
    unit.halt()
    halt_first = unit.cycle + 1
    assert unit.step(tready=False, offer=Offer("c1", 0, 2)) == HALTED
    assert unit.step(tready=False, offer=Offer("c2", 0, 2)) == HALTED
    unit.step(tready=False)
    halted = [cycle for cycle, counter in unit.events if counter == HALTED]
    assert halted == [halt_first, halt_first + 1, halt_first + 2]
    assert unit.withdrawn == [(halt_first, "b1")]
    unit.run(10)
    assert unit.records() == HALTED_STREAM
    assert unit.counts[HALTED] == 3


def test_withdrawal_not_held_by_other_refusals():
    unit = open_unit()
    unit.buckets[3].set(0, 0, 1)
    waiting_behind_confirm(unit)
    unit.halt()
    halt_first = unit.cycle + 1
    assert unit.step(tready=False, offer=Offer("c1", 0, 2)) == HALTED
    assert unit.step(tready=False, offer=Offer("c2", 0, 2)) == HALTED
    unit.resume()
    assert unit.step(tready=False, offer=Offer("c3", 3, 2)) == NO_GROUP_TOKEN
    halted = [cycle for cycle, counter in unit.events if counter == HALTED]
    assert halted == [halt_first, halt_first + 1, halt_first + 2]
    assert unit.withdrawn == [(halt_first, "b1")]


def test_halt_without_waiting_trigger():
    unit = open_unit()
    confirm_held(unit)
    unit.halt()
    unit.run(4, tready=False)
    unit.run(10)
    assert unit.records() == HALTED_STREAM
    assert not unit.withdrawn
    assert (unit.counts[SENT], unit.counts[HALTED], unit.counts[CANCELS]) == (2, 0, 1)


def test_second_halt_withdraws_nothing():
    unit = open_unit()
    confirm_held(unit)
    unit.halt()
    unit.step(tready=False)
    unit.halt()
    unit.run(3, tready=False)
    unit.run(10)
    assert unit.records() == HALTED_STREAM and not unit.withdrawn


def test_resume_after_withdrawal_frees_table():
    unit = open_unit()
    waiting_behind_confirm(unit)
    unit.halt()
    unit.run(2, tready=False)
    unit.run(20)
    unit.resume()
    assert unit.step(offer=Offer("d1", 0, 3)) is None
    unit.run(2)
    unit.step(frame_end=(3, True))
    unit.run(4)
    assert unit.records()[-2:] == [(TRIGGER, "d1"), (CONFIRM, "d1")]
    assert not unit.entries

    # a full table of one frame, then one more offer
    for index in range(TABLE_ENTRIES):
        assert unit.step(offer=Offer(("e", index), 3 if index % 2 else 0, 4)) is None
    assert unit.step(offer=Offer("e64", 0, 4)) == TABLE_FULL
    unit.step(frame_end=(4, True))
    unit.run(2 * TABLE_ENTRIES)
    assert unit.counts[TABLE_FULL] == 1 and not unit.entries
