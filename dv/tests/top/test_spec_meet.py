# ============================================================================
# test_spec_meet.py
# Requests that meet on one resource
# ============================================================================

import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from ofgmodel import host
from ofgmodel import params as p
from ofgmodel.canary import VECTOR_BYTES
from ofgmodel.ensemble import Ensemble, Tree, random_ensemble
from ofgmodel.feed import FeedConfig, Quote, build_body, build_payload
from ofgmodel.frames import truncated, udp_frame, with_fcs
from ofgmodel.image import build_image, image_crc
from ofgmodel.profile import MessageType, constant_entry, field_entry
from ofgmodel.profiles import all_buy_profile
from ofgmodel.regulator import TokenBucket
from ofgtb import Testbench
from scoreboard import STAMP_MASK
from tbx_host import (Ports, bank_flags, bit, canary_command, check_accounting,
                      check_canary_registers, commit_command, counter_delta, descriptor,
                      engine_light, engine_word, expect_written, first_switch, load_address,
                      load_command, open_groups, post, read_counters, ring, rollback_command,
                      stage)
from tbx_profiles import key_entry, make_profile, with_ensemble
from test_canary_stop import (IMAGE_WINDOW, await_seen, check_reads_after, serve,
                              vectors_for)
from test_log import LogHost, check_records

GLOBAL = 64
TRIGGER, CONFIRM, CANCEL = p.OFG_REC_TRIGGER, p.OFG_REC_CONFIRM, p.OFG_REC_CANCEL
OUTCOMES = list(range(p.OFG_STAT_TRIGGER, p.OFG_STAT_CANCEL + 1))
TRIGGERS, HALTED, DISABLED, NO_GROUP, NO_GLOBAL, BUSY, TABLE_FULL, CANCELS = OUTCOMES
REFUSED = p.OFG_STAT_REFUSED
STOPPED = p.OFG_ST_STOPPED
CREDIT_REFUSED = 1 << 8
CREDITS = 16
CAUSE_REFUSED = 1 << p.OFG_IRQ_REFUSED
CAUSE_CANARY = 1 << p.OFG_IRQ_CANARY
IRQ_LATEST = 5


def presented_kind(dut):
    if not bit(dut.m_axis_tvalid):
        return None
    return int(dut.m_axis_tdata.value) >> p.OFG_REC_KIND_LSB & 3


def expect(tb, holds, text):
    if not holds:
        tb.board.error(text)


def expect_counts(tb, delta, what, **counts):
    """Exact counts of the named trigger outcomes, zero for every other one."""
    names = {"triggers": TRIGGERS, "halted": HALTED, "disabled": DISABLED,
             "no_group": NO_GROUP, "no_global": NO_GLOBAL, "busy": BUSY,
             "table": TABLE_FULL}
    wanted = {index: 0 for index in (TRIGGERS, HALTED, DISABLED, NO_GROUP, NO_GLOBAL, BUSY,
                                     TABLE_FULL)}
    wanted.update({names[name]: value for name, value in counts.items()})
    seen = {index: delta[index] for index in wanted}
    expect(tb, seen == wanted, f"{what}: counters {seen}, expected {wanted}")


async def spaced(tb, frames, spacing):
    """Frames sent one by one, each spacing cycles after the start of the last.
    Returns the model's result of each."""
    results = []
    for frame in frames:
        count = len(tb.frame_results)
        tb.send(frame)
        await tb.wait_until(lambda: len(tb.frame_results) > count, 3000, "frame start")
        results.append(tb.frame_results[count])
        await ClockCycles(tb.dut.clk, spacing)
    return results


def timing_of(tb, result):
    return tb.board.frames[result.stamp & STAMP_MASK][1]


def trigger_lags(tb, result):
    """Lane of the frame and, per message, its trigger's first cycle counted
    from the start character."""
    timing = timing_of(tb, result)
    shown = {record.key: record.valid_cycle for record in tb.records if record.kind == TRIGGER}
    return timing.lane, tuple(shown[message.key] - timing.start_cycle
                              if message.key in shown else None
                              for message in result.messages)


# ============================================================================
# Load against live traffic
# ============================================================================
LIVE_KEYS = [0x00F1_0000 + index for index in range(4)]
LIVE_FRAMES = 8
LIVE_SPACING = 150


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_load_meets_live_traffic(dut):
    """Datagrams of the same bodies arrive alone and while a load of the idle
    bank streams in. Every trigger leaves in the same cycle after its start
    character in both cases, so the load delays no read of the active bank,
    and every score is that of the active bank. After the commit the new
    bank scores with its own image."""
    tb = Testbench(dut, seed=7101, watchdog=200_000)
    await tb.start()
    ports = Ports(tb)
    live = all_buy_profile(0, seed=7101, derived_count=0)
    idle = all_buy_profile(2, seed=7102, derived_count=0)
    await engine_light(tb, live, LIVE_KEYS)
    await first_switch(tb, live, LIVE_KEYS)
    bodies = tb.bodies(live, LIVE_KEYS)
    seq = 0x1000

    # reference without a load
    alone = await spaced(tb, [tb.datagram(seq + 4 * index, bodies) for index in range(2)],
                         LIVE_SPACING)
    seq += 8
    await tb.drain(100)
    reference = [trigger_lags(tb, result) for result in alone]
    assert reference[0] == reference[1] and None not in reference[0][1], \
        f"setup: trigger lags of one datagram differ without a load: {reference}"

    # load of bank 1 with the same datagrams arriving
    image, _placement = build_image(idle)
    address = load_address(tb)
    tb.ram.write(address, image)
    wanted = tb.model.load(1, image)
    tag = tb.next_tag()
    reads = len(ports.reads)
    await tb.doorbell(host.mdl_load(tag, 1, address, len(image), image_crc(image)))
    await tb.wait_until(lambda: len(ports.reads) > reads, 2000, "first image read")
    during = await spaced(tb, [tb.datagram(seq + 4 * index, bodies)
                               for index in range(LIVE_FRAMES)], LIVE_SPACING)
    seq += 4 * LIVE_FRAMES
    status = await tb.wait_status(tag, cycles=40_000)
    await tb.drain(100)
    expect(tb, status.code == wanted, f"load under traffic: code {status.code:#04x}, expected "
                                      f"{wanted:#04x}")

    # alignment reached: frames inside the load's read traffic
    first_read = ports.reads[reads][0]
    last_beat = max(cycle for cycle, _last in ports.beats)
    inside = [result for result in during
              if first_read <= timing_of(tb, result).start_cycle
              and timing_of(tb, result).end_cycle <= last_beat]
    tb.log.info("load reads from cycle %d to %d, %d of %d datagrams inside", first_read,
                last_beat, len(inside), len(during))
    assert len(inside) >= LIVE_FRAMES // 2, \
        f"setup: only {len(inside)} datagrams arrived while the load read its image"

    for result in during:
        lags = trigger_lags(tb, result)
        expect(tb, lags == reference[0],
               f"datagram at cycle {timing_of(tb, result).start_cycle}: (lane, trigger lags) "
               f"{lags}, without a load {reference[0]}")

    flags = [await bank_flags(tb, bank) for bank in (0, 1)]
    expect(tb, flags[0].active and flags[0].clean and flags[1].clean and not flags[1].active,
           f"banks after the load: {flags}")

    # the loaded bank serves with its own image
    await tb.commit(1)
    tb.send(tb.datagram(seq, tb.bodies(idle, LIVE_KEYS)))
    await tb.drain(100)
    await tb.check_deferred()
    await tb.finish()


# ============================================================================
# reg_set against a presented trigger
# ============================================================================
REG_KEY = 0x00F2_0001
REG_UNMAPPED = 0x0EF2_0001
REG_GROUP = 9
REG_BUYS = 3


async def fill(tb, bucket, index, sigma):
    """Regulator full at sigma and then without refill, in the block and the model."""
    await tb.reg_set(index, sigma, 1, 1)
    bucket.set(sigma, 1, 1)
    await ClockCycles(tb.dut.clk, sigma + 16)
    for _ in range(sigma + 16):
        bucket.tick()
    await tb.reg_set(index, sigma, 0, 1)
    bucket.set(sigma, 0, 1)


async def reg_set_under_trigger(tb, profile, seq, bucket, index, sigma):
    """One buy presented with tready low, then reg_set of a regulator it draws
    on. The trigger must stay presented and complete its handshake once tready
    rises, and the model takes its token at that handshake."""
    dut = tb.dut
    first = len(tb.records)
    tb.sink.pause = True
    tb.send(tb.datagram(seq, tb.bodies(profile, [REG_KEY])))
    await tb.wait_until(lambda: presented_kind(dut) == TRIGGER, 3000, "trigger presented")
    status = await tb.reg_set(index, sigma, 0, 1)
    bucket.set(sigma, 0, 1)
    answered = tb.cycle
    await ClockCycles(dut.clk, 8)
    expect(tb, presented_kind(dut) == TRIGGER and len(tb.records) == first,
           f"reg_set {index}: the presented trigger was not held until tready rose")
    tb.sink.pause = False
    await tb.drain(100)
    bucket.take()
    triggers = [record for record in tb.records[first:] if record.kind == TRIGGER]
    expect(tb, len(triggers) == 1 and triggers[0].ready_cycle > answered,
           f"reg_set {index}: triggers {[str(record) for record in triggers]}, status read at "
           f"cycle {answered}")
    return status


async def buys_against(tb, profile, seq, bucket, name, what):
    """REG_BUYS buys of the key; the model bucket fixes how many pass."""
    before = await read_counters(tb, OUTCOMES)
    tb.send(tb.datagram(seq, tb.bodies(profile, [REG_KEY] * REG_BUYS)))
    await tb.drain(100)
    delta = counter_delta(before, await read_counters(tb, OUTCOMES))
    passed = sum(1 for _ in range(REG_BUYS) if bucket.take())
    expect_counts(tb, delta, what, triggers=passed, **{name: REG_BUYS - passed})
    return passed


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_reg_set_meets_presented_trigger(dut):
    """A trigger presented with tready low holds a token that is taken only at
    its handshake. reg_set of its group from two tokens to sigma 1 keeps one,
    so the handshake leaves none and the next buys are refused. reg_set of
    the global regulator from three tokens to sigma 2 keeps two, so one more
    buy passes. A take at admission instead would pass one buy more in each
    case."""
    tb = Testbench(dut, seed=7201, strict=False, watchdog=150_000)
    await tb.start()
    profile = all_buy_profile(3, seed=7201, derived_count=0)
    group = TokenBucket()
    whole = TokenBucket()
    await tb.load(0, profile)
    await tb.inst_map(REG_KEY, 1, REG_GROUP)
    await tb.commit(0)
    await tb.reg_set(GLOBAL, 255, 255, 255)
    tb.send(tb.datagram(0x10, tb.bodies(profile, [REG_UNMAPPED])))
    await tb.drain(100)
    await tb.check_deferred()

    # group: two tokens, sigma lowered to 1 under the trigger
    await fill(tb, group, REG_GROUP, 2)
    await reg_set_under_trigger(tb, profile, 0x100, group, REG_GROUP, 1)
    passed = await buys_against(tb, profile, 0x200, group, "no_group", "group lowered to 1")
    tb.log.info("group lowered under the trigger: %d of %d buys passed", passed, REG_BUYS)

    # global: three tokens, sigma lowered to 2 under the trigger
    await tb.reg_set(REG_GROUP, 255, 255, 255)
    await fill(tb, whole, GLOBAL, 3)
    await reg_set_under_trigger(tb, profile, 0x300, whole, GLOBAL, 2)
    passed = await buys_against(tb, profile, 0x400, whole, "no_global", "global lowered to 2")
    tb.log.info("global lowered under the trigger: %d of %d buys passed", passed, REG_BUYS)

    # sigma raised under a trigger that holds the last token
    await fill(tb, whole, GLOBAL, 1)
    await reg_set_under_trigger(tb, profile, 0x500, whole, GLOBAL, 4)
    await buys_against(tb, profile, 0x600, whole, "no_global", "global raised to 4")
    await tb.finish()


# ============================================================================
# Doorbell against a full queue
# ============================================================================
QUEUE_KEYS = [0x00F3_0000 + index for index in range(2)]
QUEUE_NEW_KEY = 0x00F3_0100
QUEUE_FILL = range(40, 40 + CREDITS)


async def credit_state(tb):
    credit, _resp = await tb.read(p.OFG_REG_CREDIT)
    count, _resp = await tb.read(p.OFG_REG_STATUS_CNT)
    cause, _resp = await tb.read(p.OFG_REG_IRQ_STATUS)
    return credit, count, cause


async def refused_doorbell(tb, words, what):
    """A doorbell the full queue must refuse: the flag in CREDIT and
    IRQ_STATUS, nothing queued and no status word."""
    await stage(tb, words)
    await ring(tb)
    await ClockCycles(tb.dut.clk, 8)
    credit, count, cause = await credit_state(tb)
    expect(tb, (credit, count, cause & CAUSE_REFUSED) == (CREDIT_REFUSED, CREDITS,
                                                          CAUSE_REFUSED),
           f"{what}: CREDIT {credit:#x}, STATUS_CNT {count}, IRQ_STATUS {cause:#x}")
    await tb.write(p.OFG_REG_CREDIT, CREDIT_REFUSED)


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_doorbell_meets_full_queue(dut):
    """Sixteen unread status words hold every credit. An inst_map and a
    reg_set are refused with the CREDIT flag and act on nothing, while
    eng_halt and eng_resume still act at their doorbells, write no status
    word and leave the flag and counter 41 alone."""
    tb = Testbench(dut, seed=7301, strict=False, watchdog=150_000)
    await tb.start()
    profile = all_buy_profile(3, seed=7301, derived_count=0)
    await engine_light(tb, profile, QUEUE_KEYS)
    await first_switch(tb, profile, QUEUE_KEYS)
    before = await read_counters(tb, [REFUSED])

    # every credit held by unread status words
    tags = [await tb.reg_set(index, 8, 1, 4, wait=False) for index in QUEUE_FILL]
    await ClockCycles(dut.clk, 100)
    credit, count, cause = await credit_state(tb)
    assert (credit, count, cause & CAUSE_REFUSED) == (0, CREDITS, 0), \
        f"setup: CREDIT {credit:#x}, STATUS_CNT {count}, IRQ_STATUS {cause:#x}"

    # refused: a new key and the close of a group in use
    await refused_doorbell(tb, host.inst_map(0xE1, QUEUE_NEW_KEY, 3, 0), "inst_map")
    await refused_doorbell(tb, host.reg_set(0xE2, 0, 0, 0, 1), "reg_set")
    refused = counter_delta(before, await read_counters(tb, [REFUSED]))[REFUSED]
    expect(tb, refused == 2, f"counter 41 rose by {refused} for two refused doorbells")

    # eng_halt acts with no credit
    await tb.halt()
    word = await engine_word(tb)
    expect(tb, word["halted"] == 1, f"ENGINE {word} after eng_halt on a full queue")
    before = await read_counters(tb, OUTCOMES + [REFUSED])
    tb.send(tb.datagram(0x100, tb.bodies(profile, QUEUE_KEYS * 2)))
    await tb.drain(100)
    delta = counter_delta(before, await read_counters(tb, OUTCOMES + [REFUSED]))
    expect_counts(tb, delta, "halted on a full queue", halted=4)

    # eng_resume acts with no credit, and the refused commands left no trace
    await tb.resume()
    word = await engine_word(tb)
    expect(tb, word["halted"] == 0, f"ENGINE {word} after eng_resume on a full queue")
    credit, count, cause = await credit_state(tb)
    expect(tb, (credit, count, cause & CAUSE_REFUSED) == (0, CREDITS, 0),
           f"after eng_halt and eng_resume: CREDIT {credit:#x}, STATUS_CNT {count}, "
           f"IRQ_STATUS {cause:#x}")
    before = await read_counters(tb, OUTCOMES + [REFUSED])
    tb.send(tb.datagram(0x200, tb.bodies(profile, QUEUE_KEYS * 2 + [QUEUE_NEW_KEY])))
    await tb.drain(100)
    delta2 = counter_delta(before, await read_counters(tb, OUTCOMES + [REFUSED]))
    expect_counts(tb, delta2, "resumed on a full queue", triggers=4, disabled=1)
    expect(tb, delta[REFUSED] == delta2[REFUSED] == 0,
           f"counter 41 moved with eng_halt ({delta[REFUSED]}) or eng_resume "
           f"({delta2[REFUSED]})")

    # the queued words, then every credit back
    for tag in tags:
        status = await tb.wait_status(tag)
        expect(tb, status.code == p.OFG_ST_OK, f"reg_set tag {tag}: code {status.code:#04x}")
    await check_accounting(tb)
    await tb.finish()


# ============================================================================
# Urgent command against a frame start
# ============================================================================
URGENT_KEYS = [0x00E4_0000 + index for index in range(6)]
URGENT_COUNT = 6
URGENT_SWEEP = range(-2, 3)


async def send_at(tb, frame, cycle, lead):
    while tb.cycle < cycle - lead:
        await RisingEdge(tb.dut.clk)
    count = len(tb.frame_results)
    tb.send(frame)
    await tb.wait_until(lambda: len(tb.frame_results) > count, 200, "timed frame start")
    return timing_of(tb, tb.frame_results[count]).start_cycle


async def stopped_canary(tb, ports, vectors, stop, compared=None, frame=None, lead=0,
                         delta=0):
    """Canary on bank 1 and a rollback whose stop cycle is stop cycles after
    the canary's BVALID, with a frame started delta cycles from the stop
    cycle. With compared None the run is hidden from the model, and its words
    are read and dropped. Returns the stop cycle, the frame's start cycle and
    the canary's status word."""
    canary = canary_command(tb, 1, vectors)
    rollback = rollback_command(tb)
    window = (canary.source, canary.source + VECTOR_BYTES * len(vectors))
    if compared is None:
        await stage(tb, descriptor(canary))
        begin = tb.cycle
        await tb.write(p.OFG_REG_DOORBELL, 1)
        tb.rung.append((canary.tag, canary.op, 0))
        ports.write_latency = ports.bvalid_rises[-1] - begin
        rung = ports.bvalid_rises[-1]
    else:
        rung = await post(tb, canary, ports=ports)
    sender = None
    if frame is not None:
        sender = cocotb.start_soon(send_at(tb, frame, rung + stop + delta, lead))
    if compared is None:
        await stage(tb, descriptor(rollback))
        while tb.cycle < rung + stop - 1 - ports.write_latency:
            await RisingEdge(tb.dut.clk)
        await tb.write(p.OFG_REG_DOORBELL, 1)
        tb.rung.append((rollback.tag, rollback.op, 0))
        stopped = ports.bvalid_rises[-1] + 1
    else:
        stopped = await post(tb, rollback, compared=compared, at=rung + stop - 1,
                             ports=ports) + 1
    start = await sender if sender is not None else None
    status = await await_seen(tb, canary.tag)
    if compared is None:
        tb.statuses.pop(canary.tag)
        await await_seen(tb, rollback.tag)
        tb.statuses.pop(rollback.tag)
    late = [read for read in ports.reads_in(*window) if read[0] > stopped]
    expect(tb, not late, f"vector reads after the stop cycle {stopped}: {late}")
    await tb.drain(100)
    return stopped, start, status


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_urgent_command_meets_frame_start(dut):
    """A rollback stops a canary halfway through its vectors, and a frame
    starts within two cycles of the stop cycle, the same cycle included. The
    frame start and the stop abandon the same vectors, so the canary ends
    STOPPED with the count of the stop alone, runs nothing again, and writes
    one status word."""
    tb = Testbench(dut, seed=7401, watchdog=400_000)
    await tb.start()
    ports = Ports(tb)
    first, second, _third = await serve(tb, 7401)
    vectors = vectors_for(tb, second, URGENT_COUNT)

    # frame send to start character
    leads = []
    for index in range(2):
        begin = tb.cycle
        start = await send_at(tb, tb.datagram(0x100 + index, tb.bodies(first, URGENT_KEYS[:1])),
                              begin, 0)
        leads.append(start - begin)
        await tb.drain(60)
    assert leads[0] == leads[1], f"setup: frame start lags {leads}"
    lead = leads[0]

    # a full run through irq, then the stop halfway with no frame
    await tb.write(p.OFG_REG_IRQ_MASK, CAUSE_CANARY)
    await tb.write(p.OFG_REG_IRQ_STATUS, CAUSE_CANARY)
    rises = len(ports.irq_rises)
    canary = canary_command(tb, 1, vectors)
    rung = await post(tb, canary, ports=ports)
    tb.model.canary_ends()
    await expect_written(tb)
    span = ports.irq_rises[rises] - rung
    await tb.write(p.OFG_REG_IRQ_MASK, 0)
    stop = span // 2
    _stopped, _start, status = await stopped_canary(tb, ports, vectors, stop)
    compared = status.detail
    checked, _resp = await tb.read(p.OFG_REG_CANARY_CHECKED)
    tb.log.info("canary status after %d cycles, stop at %d compares %d (CANARY_CHECKED %d)",
                span, stop, compared, checked & 0xFFFF)
    assert status.code == STOPPED and 0 < compared < URGENT_COUNT, \
        f"setup: stop halfway gave code {status.code:#04x} detail {compared}"

    # frame starts around the stop cycle
    seen = []
    seq = 0x200
    for delta in URGENT_SWEEP:
        frame = tb.datagram(seq, tb.bodies(first, URGENT_KEYS[:2]))
        seq += 2
        stopped, start, _status = await stopped_canary(tb, ports, vectors, stop, compared,
                                                       frame, lead, delta)
        await expect_written(tb)
        await check_canary_registers(tb, 1)
        seen.append(start - stopped)
    tb.log.info("frame start minus stop cycle per trial: %s", seen)
    assert 0 in seen, f"setup: no frame started in the stop cycle, offsets {seen}"
    await check_accounting(tb)
    await tb.check_engine()
    await tb.finish()


# ============================================================================
# Canary against a load
# ============================================================================
MEET_COUNT = 6


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_canary_meets_load(dut):
    """A load rung right behind a canary of the same bank starts its reads
    only after the canary's last vector beat and its status word, and clears
    the flag the pass set, so a commit without force is refused. A canary
    rung right behind a load reads its first vector after the last image
    beat and passes on the new image, which then scores traffic."""
    tb = Testbench(dut, seed=7501, watchdog=400_000)
    await tb.start()
    ports = Ports(tb)
    first, second, third = await serve(tb, 7501)
    await tb.write(p.OFG_REG_IRQ_MASK, CAUSE_CANARY)

    # canary, then a load of its bank
    rises = len(ports.irq_rises)
    canary = canary_command(tb, 1, vectors_for(tb, second, MEET_COUNT))
    await post(tb, canary, ports=ports)
    image, _placement = build_image(third)
    load = load_command(tb, 1, image)
    await post(tb, load, ports=ports)
    tb.model.canary_ends()
    await expect_written(tb)
    await check_canary_registers(tb, 1)
    check_reads_after(tb, ports, (load.source, load.source + IMAGE_WINDOW),
                      "load behind the canary")
    done = ports.irq_rises[rises]
    image_reads = ports.reads_in(load.source, load.source + IMAGE_WINDOW)
    expect(tb, image_reads and image_reads[0][0] >= done - IRQ_LATEST,
           f"load's first read at cycle {image_reads[0][0] if image_reads else None}, the "
           f"canary's status word raised irq at {done}")
    flags = await bank_flags(tb, 1)
    expect(tb, flags.clean and not flags.canary, f"bank 1 after the load: {flags}")
    await post(tb, commit_command(tb, 1, force=False), ports=ports)
    await expect_written(tb)

    # load, then a canary of its bank
    image, _placement = build_image(second)
    load = load_command(tb, 1, image)
    await post(tb, load, ports=ports)
    canary = canary_command(tb, 1, vectors_for(tb, second, MEET_COUNT), slot=1)
    await post(tb, canary, ports=ports)
    tb.model.canary_ends()
    await expect_written(tb)
    await check_canary_registers(tb, 1)
    check_reads_after(tb, ports, (canary.source, canary.source + VECTOR_BYTES * MEET_COUNT),
                      "canary behind the load")

    # the pass lets the bank on line without force
    await post(tb, commit_command(tb, 1, force=False), ports=ports)
    await ClockCycles(dut.clk, 32)
    tb.send(tb.datagram(0x3000, tb.bodies(second, URGENT_KEYS)))
    await tb.drain(100)
    await expect_written(tb)
    await check_accounting(tb)
    await tb.check_engine()
    await tb.finish()


# ============================================================================
# Canary vectors against live messages
# ============================================================================
VECTOR_KEYS = [0x00E4_0000 + index for index in range(6)]
VECTOR_HEADER = 64
VECTOR_FRAMES = 6
VECTOR_SPACING = 160
VECTOR_COUNT = 96


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_canary_vectors_meet_live_messages(dut):
    """A long canary runs its vectors between frames of three messages, so
    frame starts abandon vectors and vectors take contexts and landings
    between frames. Live messages go first: every trigger leaves in the same
    cycle after its start character as without the canary, and the canary
    still passes with every vector compared."""
    tb = Testbench(dut, seed=7601, watchdog=600_000)
    tb.model.feed = FeedConfig(header_length=VECTOR_HEADER)
    await tb.start()
    ports = Ports(tb)
    first = all_buy_profile(2, seed=7601, derived_count=0)
    features = sorted(first.ensemble.used_features())
    second = with_ensemble(first, random_ensemble(2, 8601, features))
    await engine_light(tb, first, VECTOR_KEYS)
    await first_switch(tb, first, VECTOR_KEYS)
    await tb.load(1, second)
    tb.model.take_written()
    bodies = tb.bodies(first, VECTOR_KEYS[:3])
    seq = 0x1000

    def datagrams(count):
        nonlocal seq
        frames = [tb.datagram(seq + 3 * index, bodies) for index in range(count)]
        seq += 3 * count
        return frames

    # reference without a canary
    alone = await spaced(tb, datagrams(2), VECTOR_SPACING)
    await tb.drain(100)
    reference = [trigger_lags(tb, result) for result in alone]
    assert reference[0] == reference[1] and None not in reference[0][1], \
        f"setup: trigger lags of one datagram differ: {reference}"

    # the same datagrams while the canary runs
    canary = canary_command(tb, 1, vectors_for(tb, second, VECTOR_COUNT))
    await post(tb, canary, ports=ports)
    for _ in range(200):
        before, _resp = await tb.read(p.OFG_REG_CANARY_CHECKED)
        if before & 0xFFFF:
            break
        await ClockCycles(dut.clk, 4)
    during = await spaced(tb, datagrams(VECTOR_FRAMES), VECTOR_SPACING)
    after, _resp = await tb.read(p.OFG_REG_CANARY_CHECKED)
    before, after = before & 0xFFFF, after & 0xFFFF
    tb.log.info("vectors compared: %d at the first frame, %d after the last", before, after)
    assert 0 < before < after < VECTOR_COUNT, \
        f"setup: CANARY_CHECKED {before} then {after} of {VECTOR_COUNT} across the frames"
    tb.model.canary_ends()
    await expect_written(tb, cycles=60_000)
    await check_canary_registers(tb, 1)
    await tb.drain(100)

    for result in during:
        lags = trigger_lags(tb, result)
        expect(tb, lags == reference[0],
               f"datagram at cycle {timing_of(tb, result).start_cycle}: (lane, trigger lags) "
               f"{lags}, without the canary {reference[0]}")
    await check_accounting(tb)
    await tb.finish()


# ============================================================================
# Decision of a message against its abort
# ============================================================================
ABORT_TYPE = 0x6A
ABORT_KEY = 0x00F7_0001
ABORT_GROUP = 5
ABORT_CONSTANT = 5
ABORT_LATE = 6
ABORT_BODY = 200
ABORT_LATE_AT = 190
ABORT_CUTS = range(6, 102, 8)
FCS_BYTES = 4
LOG_RING = 0x7_5000_0000
LOG_SLOTS = 256


def abort_profile(seed):
    """Sixteen trees of depth 7 with early decision on and buy fixed by the
    starting bounds. Tree 0 tests only a constant, so every message is
    decided at its first exit, right after its first landing beat. The other
    trees wait for a field near the end of a 200-byte body."""
    rng = random.Random(seed)
    nodes = 1 << 7
    trees = []
    for index in range(16):
        feature = ABORT_CONSTANT if index == 0 else ABORT_LATE
        thresholds = [0] + [rng.randint(-100, 100) for _ in range(nodes - 1)]
        leaves = [rng.randint(-2000, 2000) for _ in range(nodes)]
        trees.append(Tree(7, [0] + [feature] * (nodes - 1), thresholds, leaves))
    entries = [key_entry(1), constant_entry(40, ABORT_CONSTANT),
               field_entry(ABORT_LATE_AT, 2, feature=ABORT_LATE, signed=True)]
    profile = make_profile(Ensemble(3, trees), [MessageType(ABORT_TYPE, entries)])
    profile.early = True
    return profile


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_decision_meets_abort(dut):
    """A message decided at its first exit is cut by its frame end, which
    moves one word later per trial. The log's cycle field gives the decision
    cycle of the uncut message and, for a message aborted undecided, the
    cycle of its abort. An abort in the cycle of the bound test, one cycle
    before the decision would be taken, wins: the message has decision none
    with ABORT and no trigger. An abort in the cycle the decision is taken
    leaves the buy, its trigger and a cancel."""
    tb = Testbench(dut, seed=7701, watchdog=300_000)
    await tb.start()
    profile = abort_profile(7701)
    await tb.load(0, profile)
    await open_groups(tb, [ABORT_GROUP])
    await tb.inst_map(ABORT_KEY, 1, ABORT_GROUP)
    await tb.commit(0)
    log = LogHost(tb, LOG_RING, LOG_SLOTS)
    await log.start()
    seq = 0x100

    def frame(cut=None):
        nonlocal seq
        body = build_body(tb.rng, profile, 0, ABORT_BODY, Quote(ABORT_KEY), tb.model.feed)
        whole = with_fcs(udp_frame(build_payload(seq, [body], tb.model.feed), tb.model.rx))
        seq += 1
        return whole if cut is None else truncated(whole, ABORT_BODY - cut + FCS_BYTES)

    async def trial(cut=None):
        result = (await spaced(tb, [frame(cut)], 0))[0]
        await tb.drain(60)
        await log.collect()
        record = log.records[-1][0]
        [message] = result.messages
        assert record.seq == message.seq, f"setup: last record {record}, message {message}"
        timing = timing_of(tb, result)
        relative = record.cycle - log.cycle_offset - timing.start_cycle
        shown = [r for r in tb.records if r.key == message.key]
        return relative, record, [r.kind for r in shown], shown

    # uncut messages: the first takes the switch
    await trial()
    await tb.check_deferred()
    decided, record, kinds, _shown = await trial()
    assert record.decision == 1 and record.early == 1 and kinds == [TRIGGER, CONFIRM], \
        f"setup: uncut message {record}, records {kinds}"
    tb.log.info("uncut message decided %d cycles after its start character", decided)

    # cuts one word apart
    outcomes = []
    for cut in ABORT_CUTS:
        relative, record, kinds, shown = await trial(cut)
        outcomes.append((cut, relative, record.decision))
        expect(tb, record.abort == 1, f"cut at body byte {cut}: record without ABORT {record}")
        if record.decision:
            expect(tb, relative == decided and record.early == 1 and record.score == 0
                   and kinds == [TRIGGER, CANCEL] and shown[0].early == 1,
                   f"cut at body byte {cut}: decided {relative} cycles after /S/ (uncut "
                   f"{decided}), record {record}, stream {kinds}")
        else:
            expect(tb, not kinds and record.early == 0 and relative < decided,
                   f"cut at body byte {cut}: undecided, abort {relative} cycles after /S/ "
                   f"(decision {decided}), record {record}, stream {kinds}")
    tb.log.info("(cut, log cycle after /S/, decision) per trial: %s", outcomes)

    # the aborts step one cycle per word near the flip, and the order flips once
    flags = [bool(decision) for _cut, _relative, decision in outcomes]
    flip = flags.index(True) if True in flags else None
    assert flip and all(flags[flip:]), f"setup: outcome per cut {outcomes}"
    aborts = [relative for _cut, relative, _decision in outcomes[:flip]]
    assert len(aborts) >= 3 and aborts[-1] - aborts[-2] == aborts[-2] - aborts[-3] == 1, \
        f"setup: abort cycles per cut {outcomes[:flip]} do not step once per word"

    # The last undecided cut aborts in the cycle of the bound test, one cycle
    # ahead of the decision, and wins. The next cut aborts a word later, in
    # the cycle the decision is taken, and the decision stands.
    expect(tb, aborts[-1] == decided - 1,
           f"cut at body byte {outcomes[flip - 1][0]}: undecided abort {aborts[-1]} cycles "
           f"after /S/, and the cut one word later is decided. The decision is taken "
           f"{decided} cycles after /S/, so an abort must win in its bound-test cycle "
           f"{decided - 1} and lose from {decided} on")
    await tb.finish()


# ============================================================================
# Two decisions in one cycle
# ============================================================================
STEER_KEYS = [0x00F8_0000 + index for index in range(4)]
STEER_CONSTANT = 2
STEER_DERIVED = 3
STEER_FIELD = 4
LAST_SIZE = 1
STEER_GROUP = 1
STEER_KEY_END = 11
STEER_PADS = range(16)
SLOW_TYPE = 0
QUICK_TYPE = 1
QUICK_FIELD_AT = 38
QUICK_BODY = 40


def steer_tree(right, rng, spine=None):
    """Depth-6 tree whose root tests the constant: types with a constant of
    -1 take the left subtree on the derived feature, +1 the right subtree
    on feature right. With spine given, the right child tests spine and the
    nodes below it test right."""
    features = [0, STEER_CONSTANT]
    for heap in range(2, 64):
        top = heap >> (heap.bit_length() - 2)
        if top == 2:
            features.append(STEER_DERIVED)
        elif heap == 3 and spine is not None:
            features.append(spine)
        else:
            features.append(right)
    thresholds = [0, 0] + [rng.randint(-100, 100) for _ in range(2, 64)]
    leaves = [rng.randint(-2000, 2000) for _ in range(64)]
    return Tree(6, features, thresholds, leaves)


def steer_profile(seed):
    """A slow type decided on its derived beat, three cycles after a key at
    its end, and a quick type decided on the constant alone, by tree 2 of
    group 1, at its first landing beat.

    Early decision is on and buy is fixed by the starting bounds, so each
    message is decided at its first exit. Group 1 is packed so that the
    quick path of tree 2 takes the second slot of its lanes, behind the
    constant records of tree 3, and the derived records take the last two
    slots. A quick landing one cycle ahead of the slow derived beat then
    exits in the same cycle, and neither waits for the other in a lane or
    a leaf memory. The quick field sits at the end of a 40-byte body, so it
    lands after the slow derived beat in every layout. A field landing in
    the same cycle would go ahead of the derived records in the lanes they
    share and hold the slow message back a cycle."""
    from ofgmodel.image import group_records, place_nodes
    from ofgmodel.profile import derived_entry

    rng = random.Random(seed)
    trees = []
    for index in range(32):
        if index == 2 * STEER_GROUP:
            trees.append(steer_tree(STEER_CONSTANT, rng))
        elif index == 2 * STEER_GROUP + 1:
            trees.append(steer_tree(STEER_CONSTANT, rng, spine=STEER_FIELD))
        else:
            trees.append(steer_tree(STEER_FIELD, rng))
    ensemble = Ensemble(2, trees)
    types = [MessageType(0x71, [field_entry(1, 1, feature=STEER_FIELD),
                                key_entry(STEER_KEY_END - 3),
                                derived_entry(LAST_SIZE, STEER_DERIVED),
                                constant_entry(-1, STEER_CONSTANT)]),
             MessageType(0x72, [key_entry(1), field_entry(QUICK_FIELD_AT, 1, feature=STEER_FIELD),
                                derived_entry(LAST_SIZE, STEER_DERIVED),
                                constant_entry(1, STEER_CONSTANT)])]
    profile = make_profile(ensemble, types)
    profile.early = True

    placement = place_nodes(ensemble, order=[STEER_DERIVED, STEER_CONSTANT, STEER_FIELD])
    by_feature = group_records(ensemble, STEER_GROUP)
    records = []
    for feature in (STEER_CONSTANT, STEER_FIELD, STEER_DERIVED):
        run = sorted(by_feature[feature], key=lambda record: (record[0] >> 6) == 0)
        placement.directory[(feature, STEER_GROUP)] = (len(records), len(run))
        records += [(feature, position, threshold) for position, threshold in run]
    placement.lists[STEER_GROUP] = records
    return profile, placement


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_two_decisions_in_one_cycle(dut):
    """A slow message decided on its derived beat and a quick one right
    behind it decided on its first landing beat, in other groups, lanes and
    leaf memories. Each is first sent with an inert message of another type
    in place of the other, and wherever both are then decided in one cycle
    the pair is sent together. Their bounds are then tested in one cycle,
    and decisions are taken one per cycle: the slow, older message is
    decided in that cycle and the quick one in the next. Each is offered in
    the cycle it is taken, so its trigger is presented in the cycle after,
    and no decision may be refused."""
    from test_spec_halt import Bench
    from test_spec_halt import Ports as StreamPorts

    tb = Testbench(dut, seed=7801, strict=False, watchdog=400_000)
    await tb.start()
    ports = StreamPorts(tb)
    profile, placement = steer_profile(7801)
    groups = list(range(len(STEER_KEYS)))
    bench = Bench(tb, ports, profile, STEER_KEYS, groups)
    await bench.start_log()
    image, _placement = build_image(profile, placement=placement)
    await engine_light(tb, profile, STEER_KEYS, image=image)

    def body(type_index, length):
        return build_body(tb.rng, profile, type_index, length, Quote(tb.rng.choice(STEER_KEYS)),
                          tb.model.feed)

    async def lags(bodies):
        held = await read_counters(tb, [p.OFG_STAT_TPL_HELD])
        result, timing = await bench.send(bodies)
        await tb.traffic_idle(30)
        held = counter_delta(held, await read_counters(tb, [p.OFG_STAT_TPL_HELD]))
        return result, timing, held[p.OFG_STAT_TPL_HELD]

    await bench.send([body(QUICK_TYPE, QUICK_BODY)])
    await tb.drain(100)
    await tb.check_deferred()
    before = await read_counters(tb, OUTCOMES)

    # each message with an inert one in place of the other
    alone = []
    for pad in STEER_PADS:
        length = STEER_KEY_END + 1 + pad
        slow = await lags([body(SLOW_TYPE, length), tb.unknown_body(QUICK_BODY)])
        quick = await lags([tb.unknown_body(length), body(QUICK_TYPE, QUICK_BODY)])
        alone.append((pad, slow, quick))
    await tb.drain(100)
    decided = await bench.decisions()

    def lag(sent, position):
        result, timing, _held = sent
        return decided[result.messages[position].seq] - timing.start_cycle

    coincident = {pad: lag(slow, 0) for pad, slow, quick in alone
                  if lag(slow, 0) == lag(quick, 1)}
    tb.log.info("alone, (pad, slow lag, quick lag): %s",
                [(pad, lag(slow, 0), lag(quick, 1)) for pad, slow, quick in alone])
    assert coincident, "setup: no layout decides the slow and the quick message in one cycle"

    # the same layouts together
    together = []
    for pad in coincident:
        sent = await lags([body(SLOW_TYPE, STEER_KEY_END + 1 + pad), body(QUICK_TYPE, QUICK_BODY)])
        together.append((pad, sent))
    await tb.drain(100)
    decided = await bench.decisions()
    delta = counter_delta(before, await read_counters(tb, OUTCOMES))
    expect_counts(tb, delta, "slow and quick messages",
                  triggers=2 * (len(alone) + len(together)))

    seen = []
    for pad, sent in together:
        result, timing, held = sent
        taken = [decided[message.seq] - timing.start_cycle for message in result.messages]
        shown = [ports.presentations(message.key)[0][0] - timing.start_cycle
                 for message in result.messages]
        seen.append((pad, taken, shown, held))
        wanted = [coincident[pad], coincident[pad] + 1]
        expect(tb, taken == wanted and shown == [cycle + 1 for cycle in taken] and held == 0,
               f"pad {pad}: slow and quick decided {taken} cycles after /S/, expected {wanted}, "
               f"triggers first presented at {shown}, counter 14 moved by {held}")
    tb.log.info("together, (pad, decision lags, presentation lags, counter 14): %s", seen)
    await bench.finish()


# ============================================================================
# Log writes against image and canary reads
# ============================================================================
SHARE_KEYS = [0x00C8_0000 + index for index in range(8)]
SHARE_RING = 0x7_6000_0000
SHARE_SLOTS = 512
SHARE_MESSAGES = 10


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_log_writes_meet_image_reads(dut):
    """With the log's write address held, a load reads its whole image and
    ends OK. With the read data held, log records of live traffic are written
    during a load and during a canary. Every record lands in message order,
    the load and the canary pass, and the new bank scores traffic."""
    from test_log import mixed_datagram, mixed_engine

    tb = Testbench(dut, seed=7901, watchdog=400_000)
    await tb.start()
    ports = Ports(tb)
    profile = await mixed_engine(tb, 7901)
    other = all_buy_profile(1, seed=7902)
    log = LogHost(tb, SHARE_RING, SHARE_SLOTS)
    await log.start()
    seq = 0x100

    # write address held through a whole load
    tb.ram.write_if.aw_channel.pause = True
    tb.send(mixed_datagram(tb, profile, seq, SHARE_MESSAGES))
    seq += SHARE_MESSAGES
    await tb.traffic_idle(100)
    beats = len(ports.beats)
    await tb.load(1, other)
    held = bit(dut.m_axi_awvalid)
    written, _resp = await tb.read(p.OFG_REG_LOG_WR_INDEX)
    tb.log.info("load under a held write address: %d read beats", len(ports.beats) - beats)
    expect(tb, held and written == 0,
           f"write address held through the load: AWVALID {held}, LOG_WR_INDEX {written}")
    tb.ram.write_if.aw_channel.pause = False
    await tb.drain(100)

    # read data held through a load's first reads
    tb.ram.read_if.r_channel.pause = True
    reads = len(ports.reads)
    loading = cocotb.start_soon(tb.load(1, other))
    await tb.wait_until(lambda: len(ports.reads) > reads, 2000, "first image read")
    beats = len(ports.beats)
    mark = await log.write_index()
    tb.send(mixed_datagram(tb, profile, seq, SHARE_MESSAGES))
    seq += SHARE_MESSAGES
    await tb.traffic_idle(300)
    moved = await log.write_index()
    expect(tb, len(ports.beats) == beats and moved == mark + SHARE_MESSAGES,
           f"records written with the image reads held: LOG_WR_INDEX {mark} to {moved}, "
           f"{len(ports.beats) - beats} read beats")
    tb.ram.read_if.r_channel.pause = False
    status = await loading
    expect(tb, status.code == p.OFG_ST_OK, f"load after held reads: code {status.code:#04x}")

    # read data held through a canary's first vector
    tb.model.take_written()
    vectors = vectors_for(tb, other, 3)
    tb.ram.read_if.r_channel.pause = True
    reads = len(ports.reads)
    canary = canary_command(tb, 1, vectors, slot=3)
    await post(tb, canary, ports=ports)
    await tb.wait_until(lambda: len(ports.reads) > reads, 2000, "first vector read")
    mark = await log.write_index()
    tb.send(mixed_datagram(tb, profile, seq, SHARE_MESSAGES))
    seq += SHARE_MESSAGES
    await tb.traffic_idle(300)
    moved = await log.write_index()
    expect(tb, moved == mark + SHARE_MESSAGES,
           f"records written with the vector reads held: LOG_WR_INDEX {mark} to {moved}")
    tb.ram.read_if.r_channel.pause = False
    tb.model.canary_ends()
    await expect_written(tb)
    await check_canary_registers(tb, 1)

    # every record in order, then the new bank on line
    await log.collect()
    check_records(tb, log, tb.board.order[log.first:])
    await tb.commit(1, force=False)
    tb.send(tb.datagram(seq, tb.bodies(other, SHARE_KEYS)))
    await tb.drain(100)
    await tb.check_deferred()
    await tb.finish()
