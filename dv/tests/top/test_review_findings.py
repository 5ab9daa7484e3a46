# ============================================================================
# test_review_findings.py
# Design review cases at the block ports
# ============================================================================

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from ofgmodel import host
from ofgmodel import params as p
from ofgmodel.profiles import all_buy_profile
from ofgtb import Testbench
from tbx_frames import send_alone
from tbx_host import (check_accounting, counter_delta, describe, engine_light, first_switch,
                      latency_limit, read_counters, stage)

STAMP_MASK = (1 << 39) - 1
TRIGGER, CONFIRM, CANCEL = p.OFG_REC_TRIGGER, p.OFG_REC_CONFIRM, p.OFG_REC_CANCEL
KIND_NAMES = {TRIGGER: "trigger", CONFIRM: "confirm", CANCEL: "cancel"}


def timing_of(tb, stamp):
    return tb.timings[stamp & STAMP_MASK]


def needed_cycle(record, latency):
    return record.valid_cycle - latency


# ============================================================================
# Bad FCS after the trigger of the frame's last message has left
# ============================================================================
LAST_KEYS = [0x00A1_0000 + index for index in range(4)]
FIELDS_END = 25
LONG_BODY = 200
LAST_FRAMES = 24


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_bad_fcs_after_last_message_trigger(dut):
    """Frames of three buys, the last one decided on its full score long
    before the frame ends. Every trigger of a bad frame, the last message's
    included, gets exactly one cancel after the frame end, and every trigger
    of a good frame one confirm."""
    tb = Testbench(dut, seed=1901)
    await tb.start()
    profile = all_buy_profile(2, seed=1901, length=FIELDS_END)
    assert not profile.early
    await engine_light(tb, profile, LAST_KEYS)
    await first_switch(tb, profile, LAST_KEYS)
    before = await read_counters(tb, [1, 16, 23])

    seq = 0x100
    bad_seqs = set()
    last_seqs = set()
    for index in range(LAST_FRAMES):
        keys = [LAST_KEYS[(index + position) % len(LAST_KEYS)] for position in range(3)]
        bodies = tb.bodies(profile, keys[:2], length=32)
        bodies += tb.bodies(profile, keys[2:], length=LONG_BODY)
        corrupt = index % 2 == 0
        tb.send(tb.datagram(seq, bodies, corrupt=corrupt))
        if corrupt:
            bad_seqs.update(range(seq, seq + 3))
        last_seqs.add(seq + 2)
        seq += 3
    await tb.drain()
    delta = counter_delta(before, await read_counters(tb, [1, 16, 23]))
    tb.log.info("counters: %s", describe(delta))

    # the case needs the last trigger out before the frame end
    entries = [entry for entry in tb.board.triggers.values() if entry.trigger.seq >= 0x100]
    last = [entry for entry in entries if entry.trigger.seq in last_seqs]
    assert len(last) == LAST_FRAMES, f"{len(last)} last-message triggers of {LAST_FRAMES}"
    early = [entry for entry in last
             if entry.trigger.ready_cycle < timing_of(tb, entry.trigger.stamp).end_cycle]
    assert len(early) == LAST_FRAMES, \
        f"setup: {LAST_FRAMES - len(early)} last-message triggers left at or after the frame end"

    for entry in entries:
        trigger = entry.trigger
        wanted = CANCEL if trigger.seq in bad_seqs else CONFIRM
        closed = [record for record in tb.records
                  if record.kind != TRIGGER and record.key == trigger.key]
        assert len(closed) == 1, f"seq {trigger.seq:#x}: {len(closed)} confirm or cancel records"
        assert closed[0].kind == wanted, \
            f"seq {trigger.seq:#x}: {KIND_NAMES[closed[0].kind]}, expected {KIND_NAMES[wanted]}"
        end = timing_of(tb, trigger.stamp).end_cycle
        assert closed[0].valid_cycle > end, \
            f"seq {trigger.seq:#x}: {KIND_NAMES[closed[0].kind]} presented in cycle " \
            f"{closed[0].valid_cycle}, its frame ends in cycle {end}"
    assert delta[1] == LAST_FRAMES // 2, f"bad FCS counter {delta[1]}"
    assert delta[23] == len(bad_seqs), f"cancel counter {delta[23]}, {len(bad_seqs)} expected"
    await tb.finish()


# ============================================================================
# Trigger latency behind a frame of 40 triggers
# ============================================================================
MANY_KEYS = [0x00A2_0000 + index for index in range(8)]
MANY_TRIGGERS = 40
BEHIND = 3
MANY_ROUNDS = 4
MANY_SHAPE = 2


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_latency_behind_many_confirms(dut):
    """A datagram of 40 buys is followed back to back by one of three buys,
    whose decisions come while the 40 confirms are queued. Each trigger of the
    second datagram must leave within the latency target, ahead of the
    confirms still queued."""
    tb = Testbench(dut, seed=1902)
    await tb.start()
    profile = all_buy_profile(MANY_SHAPE, seed=1902)
    await engine_light(tb, profile, MANY_KEYS)
    await first_switch(tb, profile, MANY_KEYS)
    limit = latency_limit(MANY_SHAPE)

    seq = 0x1000
    rounds = []
    for _round in range(MANY_ROUNDS):
        while not tb.xgmii.empty() or tb.xgmii.active:
            await RisingEdge(dut.clk)
        await ClockCycles(dut.clk, 200)
        many = [tb.rng.choice(MANY_KEYS) for _ in range(MANY_TRIGGERS)]
        behind = [tb.rng.choice(MANY_KEYS) for _ in range(BEHIND)]
        tb.send(tb.datagram(seq, tb.bodies(profile, many)))
        tb.send(tb.datagram(seq + MANY_TRIGGERS, tb.bodies(profile, behind)))
        rounds.append(seq)
        seq += MANY_TRIGGERS + BEHIND
    await tb.drain()

    latency_of = {message.key: latency for latency, message in tb.board.latencies}
    worst = 0
    overtaken = []
    for first in rounds:
        ahead = [entry for entry in tb.board.triggers.values()
                 if first <= entry.trigger.seq < first + MANY_TRIGGERS]
        late = [entry for entry in tb.board.triggers.values()
                if first + MANY_TRIGGERS <= entry.trigger.seq < first + MANY_TRIGGERS + BEHIND]
        assert len(ahead) == MANY_TRIGGERS and len(late) == BEHIND, \
            f"round {first:#x}: {len(ahead)} and {len(late)} triggers"
        confirms = sorted(entry.closed.valid_cycle for entry in ahead if entry.closed)
        assert len(confirms) == MANY_TRIGGERS, f"round {first:#x}: {len(confirms)} confirms"
        for entry in late:
            trigger = entry.trigger
            latency = latency_of.get(trigger.key)
            assert latency is not None, f"seq {trigger.seq:#x}: no latency measured"
            worst = max(worst, latency)
            overtaken.append(sum(cycle > trigger.valid_cycle for cycle in confirms))

            # the confirms must be queued when the decision's data arrives
            arrived = needed_cycle(trigger, latency)
            assert confirms[0] <= arrived + limit and confirms[-1] > arrived + limit, \
                f"setup: seq {trigger.seq:#x} needed its data in cycle {arrived}, confirms " \
                f"of the frame ahead in cycles {confirms[0]} to {confirms[-1]}"
            assert latency <= limit, \
                f"seq {trigger.seq:#x}: trigger {latency} cycles after its data, limit {limit}, " \
                f"{sum(cycle < trigger.valid_cycle for cycle in confirms)} confirms ahead of it"
    tb.log.info("worst latency behind 40 confirms: %d cycles (limit %d), confirms still "
                "queued at each trigger: %s", worst, limit, overtaken)
    await tb.finish()


# ============================================================================
# Halt in the cycles around a frame's confirm
# ============================================================================
HALT_KEYS = [0x00A3_0000 + index for index in range(2)]
HALT_SHAPE = 3
HALT_OFFSETS = range(-8, 3)
CALIBRATION_ROUNDS = 2


class TimedDoorbell:
    """Doorbell writes timed so that BVALID rises in a chosen cycle.

    The descriptor is staged ahead, because its eight register writes take
    longer than the lead a timed doorbell has.
    """

    def __init__(self, tb):
        self.tb = tb
        self.latency = None

    async def ring(self, words, at=None):
        tb = self.tb
        if at is not None:
            start = at - self.latency
            assert tb.cycle < start, f"setup: doorbell wanted in cycle {at}, now {tb.cycle}"
            while tb.cycle < start:
                await RisingEdge(tb.dut.clk)
        begin = tb.cycle
        response = await tb.write(p.OFG_REG_DOORBELL, 1)
        assert response == 0, f"doorbell answered bresp {response}"
        tb.rung.append((words[0] >> p.OFG_CMD_TAG_LSB & 0xFF, words[0] & 0xFF, response))
        if at is None:
            self.latency = tb.bvalid_rise - begin
        return tb.bvalid_rise


async def halt_round(tb, profile, seq):
    """One buy and a long unknown-type message in one good frame. Returns the
    model's frame result and the frame's timing once its start is seen."""
    frames = len(tb.frame_results)
    bodies = tb.bodies(profile, HALT_KEYS[:1]) + [tb.unknown_body(200)]
    await send_alone(tb, tb.datagram(seq, bodies))
    await tb.wait_until(lambda: len(tb.frame_results) > frames, 2000, "frame start")
    result = tb.frame_results[frames]
    return result, timing_of(tb, result.stamp)


def closing_record(tb, result):
    message = result.messages[0]
    entry = tb.board.triggers.get(message.key)
    assert entry is not None, f"seq {message.seq:#x}: no trigger"
    return entry.closed


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_halt_meets_frame_end(dut):
    """The halt's first cycle is swept from eight cycles before to two cycles
    after the cycle in which the confirm of a good frame is presented without
    a halt. The trigger has left long before. Its confirm stands only when it
    is presented by the halt's first cycle, and otherwise the trigger gets a
    cancel, also when the frame status arrives in the halt's first cycle."""
    tb = Testbench(dut, seed=1903, strict=False)
    await tb.start()
    profile = all_buy_profile(HALT_SHAPE, seed=1903, types=1)
    await engine_light(tb, profile, HALT_KEYS)
    await first_switch(tb, profile, HALT_KEYS)
    doorbell = TimedDoorbell(tb)

    # doorbell latency from an eng_resume while running, which has no effect
    tb.model.resume()
    words = host.eng_resume(tb.next_tag())
    await stage(tb, words)
    await doorbell.ring(words)
    tb.board.resumed(tb.bvalid_rise)
    tb.log.info("doorbell call to BVALID: %d cycles", doorbell.latency)

    # confirm cycle from the frame start without a halt
    seq = 0x100
    offsets = []
    for _round in range(CALIBRATION_ROUNDS):
        result, timing = await halt_round(tb, profile, seq)
        seq += 2
        await tb.drain(100)
        closed = closing_record(tb, result)
        assert closed is not None and closed.kind == CONFIRM, f"calibration: {closed}"
        offsets.append(closed.valid_cycle - timing.start_cycle)
    assert len(set(offsets)) == 1, f"setup: confirm offsets {offsets} differ"
    confirm_offset = offsets[0]
    tb.log.info("confirm presented %d cycles after the start character", confirm_offset)

    outcomes = []
    for offset in HALT_OFFSETS:
        words = host.eng_halt(tb.next_tag())
        await stage(tb, words)
        result, timing = await halt_round(tb, profile, seq)
        seq += 2
        confirm_cycle = timing.start_cycle + confirm_offset
        planned = confirm_cycle + offset
        tb.model.halt()
        tb.board.halted(planned)
        halted = await doorbell.ring(words, at=planned)
        if halted != planned:
            tb.log.warning("halt acted in cycle %d, planned %d", halted, planned)
            tb.board.halt_cycle = halted
        await tb.drain(100)

        closed = closing_record(tb, result)
        wanted = CONFIRM if confirm_cycle <= halted else CANCEL
        seen = None if closed is None else closed.kind
        outcomes.append((halted - confirm_cycle, seen, wanted))
        tb.model.resume()
        words = host.eng_resume(tb.next_tag())
        await stage(tb, words)
        await doorbell.ring(words)
        tb.board.resumed(tb.bvalid_rise)
        await ClockCycles(dut.clk, 20)

    tb.log.info("halt cycle against the confirm cycle, record seen, record expected: %s",
                [(offset, KIND_NAMES.get(seen), KIND_NAMES[wanted])
                 for offset, seen, wanted in outcomes])
    wrong = [(offset, KIND_NAMES.get(seen), KIND_NAMES[wanted])
             for offset, seen, wanted in outcomes if seen != wanted]
    assert not wrong, f"halt offset, record seen, record expected: {wrong}"
    await tb.finish()


# ============================================================================
# Commit switching with the status FIFO full, then a halt
# ============================================================================
CREDIT_KEYS = [0x00A4_0000 + index for index in range(6)]
CREDITS = 16
SWITCH_SEQ = 0x4000_0000
FIRST_REGULATOR = 10


async def status_count(tb):
    count, _resp = await tb.read(p.OFG_REG_STATUS_CNT)
    return count


async def credit_count(tb):
    credit, _resp = await tb.read(p.OFG_REG_CREDIT)
    return credit & 0x1F


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_commit_switch_with_status_fifo_full(dut):
    """An armed commit and fifteen unread status words hold every credit. The
    commit then switches, so its word becomes the sixteenth in the FIFO, and
    an eng_halt rung with no credit left acts at its doorbell. Every accepted
    command returns exactly one status word."""
    tb = Testbench(dut, seed=1904, strict=False)
    await tb.start()
    first = all_buy_profile(3, seed=1904)
    second = all_buy_profile(3, seed=1905)
    await tb.load(1, second)
    await engine_light(tb, first, CREDIT_KEYS)
    await first_switch(tb, first, CREDIT_KEYS)

    # armed commit and fifteen unread words
    await tb.commit(1, at_seq=SWITCH_SEQ)
    tags = [await tb.reg_set(FIRST_REGULATOR + index, 4, 1, 2, wait=False)
            for index in range(CREDITS - 1)]
    await ClockCycles(dut.clk, 100)
    assert (await credit_count(tb), await status_count(tb)) == (0, CREDITS - 1), \
        "setup: credits and unread words not as planned"

    # switch at the target with the FIFO holding fifteen words
    epoch = tb.model.epoch
    tb.send(tb.datagram(SWITCH_SEQ - 2, tb.bodies(first, CREDIT_KEYS[:2])
                        + tb.bodies(second, CREDIT_KEYS[:4])))
    await tb.drain(100)
    words = await status_count(tb)
    assert words == CREDITS, f"{words} unread status words after the switch, expected {CREDITS}"
    epochs = {message.seq: message.epoch for message in tb.board.order}
    assert epochs[SWITCH_SEQ] == epoch + 1, f"model: epoch {epochs[SWITCH_SEQ]} at the target"
    await tb.check_engine()

    # halt with every credit in use
    tb.send(tb.datagram(0x5000_0000, tb.bodies(second, CREDIT_KEYS * 6)))
    await ClockCycles(dut.clk, 60)
    assert await tb.halt() == 0, "eng_halt refused"
    await tb.check_engine()
    assert await credit_count(tb) == 0, "eng_halt took a credit"
    await tb.drain()

    # fifteen reg_set words, then the commit's
    for tag in tags:
        status = await tb.wait_status(tag)
        assert (status.op, status.code) == (p.OFG_OP_REG_SET, p.OFG_ST_OK), \
            f"reg_set tag {tag}: op {status.op} code {status.code:#04x}"
    await tb.check_deferred()
    assert await status_count(tb) == 0, "status words left after every command answered"
    await check_accounting(tb)

    await tb.resume()
    tb.send(tb.datagram(0x5000_1000, tb.bodies(second, CREDIT_KEYS)))
    await tb.drain()
    await tb.check_engine()
    await tb.finish()
