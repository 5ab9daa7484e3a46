# ============================================================================
# test_spec_state.py
# Key map and slot state against the specification
# ============================================================================

import copy
import random
from dataclasses import replace

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from ofgmodel import host
from ofgmodel import params as p
from ofgmodel.engine import Engine
from ofgmodel.ensemble import random_ensemble
from ofgmodel.feed import Quote, build_body, build_payload
from ofgmodel.frames import PREAMBLE, truncated, udp_frame, with_fcs
from ofgmodel.image import build_image, image_crc
from ofgmodel.instruments import (DETAIL_MOVED, MAP_ENTRIES, ST_MAP_FULL, ST_OK, Crowding,
                                  InstrumentMap, MapEdit, Move, SlotState, hash0, hash1,
                                  key_for, partners, same_buckets, sext)
from ofgmodel.profile import ROLE_PRICE, ROLE_SIZE, MessageType, derived_entry, field_entry
from ofgmodel.profiles import BUY_ALWAYS, PRICE_BASE, all_buy_profile
from ofgtb import IMAGE_BASE, Testbench
from tbx_host import (Ports, counter_delta, engine_light, first_switch, open_groups, read_counters,
                      ring, stage)
from tbx_profiles import key_entry, make_profile, probe_ensemble
from test_ist_move import (MAP, MapCommand, engine_open, line_datagrams, quiet_window,
                           run_edits, shaping)

RESET_WALK = 4096
IRQ_STATUS_WORD = 1
WIRE_HEADER = len(PREAMBLE) + 14 + 20 + 8
AGE_FEATURE = 5
AGE_VALUES = set(range(100)) | {32767}


# ----------------------------------------------------------------------------
# Shared helpers
# ----------------------------------------------------------------------------
async def until_cycle(tb, cycle):
    while tb.cycle < cycle:
        await RisingEdge(tb.dut.clk)


def shell_profile(types, quantizers, features, ewma_k=3):
    """Profile whose ensemble does not matter, for planning feature values."""
    return make_profile(random_ensemble(0, 1, features), types, quantizers, ewma_k=ewma_k)


def planned_values(tb, shell, steps):
    """Feature values of every message of the steps, from a throw-away engine.

    Steps are ("map", key, slot, group, enable, reset_state), ("unmap", key)
    or ("send", frame). Frame stamps are 0, so ages are not planned.
    """
    engine = Engine(feed=tb.model.feed, rx=tb.model.rx)
    image, _placement = build_image(shell)
    assert engine.load(0, image) == p.OFG_ST_OK
    engine.commit(0, tag=1, force=True)
    values = {}
    for step in steps:
        if step[0] == "map":
            engine.inst_map(*step[1:])
        elif step[0] == "unmap":
            engine.inst_unmap(step[1])
        else:
            for message in engine.frame(step[1], stamp=0).messages:
                for feature, value in message.values.items():
                    values.setdefault(feature, set()).add(value)
    return values


def trigger_seqs(tb):
    return sorted(entry.trigger.seq for entry in tb.board.triggers.values())


async def ring_timed(tb, ports):
    """Doorbell write; returns the cycle its BVALID rose.

    The port monitor may run after this coroutine in the edge of the
    handshake, so its record is read one edge later.
    """
    rises = len(ports.bvalid_rises)
    await ring(tb)
    await RisingEdge(tb.dut.clk)
    assert len(ports.bvalid_rises) > rises, "doorbell BVALID not seen"
    return ports.bvalid_rises[rises]


async def status_latency(tb, ports, command):
    """Doorbell BVALID to the irq rise of its status word, status checked
    against the model's map."""
    tag = tb.next_tag()
    want = command.apply(tb.model.map)
    await stage(tb, command.words(tag))
    count = len(ports.irq_rises)
    rung = await ring_timed(tb, ports)
    await tb.wait_until(lambda: len(ports.irq_rises) > count, 600, f"irq after {command!r}")
    status = await tb.wait_status(tag)
    seen = (status.op, status.code, status.detail)
    wanted = (command.opcode, want.code, want.detail)
    assert seen == wanted, f"{command!r}: status (op, code, detail) {seen}, expected {wanted}"
    await ClockCycles(tb.dut.clk, 4)
    return ports.irq_rises[count] - rung


# ============================================================================
# Status timing of map edits without messages
# ============================================================================
TIMING_KEYS = [0x00C1_0001, 0x00C1_0002]
TIMING_TARGET = 0x00C1_D2F4
TIMING_FULL = 0x00C1_7A7A


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_map_status_latency(dut):
    """A plain inst_map and an inst_unmap, NOT_MAPPED included, answer 3
    cycles after ofg_ist takes them, an inst_map with a move 11 and a MAP_FULL
    9. The dispatch ahead of ofg_ist is the same for every map command, so the
    differences are checked exactly."""
    tb = Testbench(dut, seed=5101, watchdog=250_000)
    await tb.start()
    await ClockCycles(dut.clk, RESET_WALK)
    ports = Ports(tb)

    # both buckets of the target full with one movable resident, and a full pair
    crowding = Crowding(TIMING_TARGET, {1: (2,)}, seed=5101)
    await run_edits(tb, shaping(crowding))
    crowd = [TIMING_FULL] + same_buckets(TIMING_FULL, 8)
    await run_edits(tb, [MapCommand(MAP, key, 3000 + index, 2) for index, key in
                         enumerate(crowd[:8])])
    await tb.write(p.OFG_REG_IRQ_MASK, IRQ_STATUS_WORD)

    first, second = TIMING_KEYS
    cases = [
        ("insert", MapCommand(MAP, first, 2000, 1)),
        ("update", MapCommand(MAP, first, 2001, 3, reset_state=True)),
        ("move", MapCommand(MAP, crowding.target, 2002, 4, reset_state=True)),
        ("full", MapCommand(MAP, crowd[8], 2003, 5)),
        ("unmap", MapCommand("unmap", first)),
        ("not mapped", MapCommand("unmap", first)),
        ("second insert", MapCommand(MAP, second, 2004, 6)),
        ("second full", MapCommand(MAP, crowd[8], 2005, 7, enable=False)),
    ]
    latency = {}
    for name, command in cases:
        latency[name] = await status_latency(tb, ports, command)
    tb.log.info("doorbell to irq, cycles: %s", latency)

    base = latency["insert"]
    assert latency["update"] == latency["second insert"] == base, \
        f"inst_map without a move: {latency}"
    assert latency["unmap"] == latency["not mapped"] == base, \
        f"inst_unmap answered {latency['unmap'] - base} and, with NOT_MAPPED, " \
        f"{latency['not mapped'] - base} cycles after a plain inst_map, expected 0 (3 against 3)"
    assert latency["move"] - base == 8, \
        f"move answered {latency['move'] - base} cycles after a plain inst_map, expected 8 " \
        f"(11 against 3)"
    assert latency["full"] - base == 6 and latency["second full"] - base == 6, \
        f"MAP_FULL answered {latency['full'] - base} and {latency['second full'] - base} " \
        f"cycles after a plain inst_map, expected 6 (9 against 3)"
    await tb.finish()


# ============================================================================
# Edits rung between a message's key and its late price
# ============================================================================
LATE_KEYS = [0x00C2_0001, 0x00C2_0002]
LATE_SLOT = 5
OPEN_GROUP = 1
CLOSED_GROUP = 40
LATE_PRICE_AT = 1200
LATE_SIZE_AT = LATE_PRICE_AT + 8
LATE_LAST = LATE_SIZE_AT + 3
LATE_LENGTH = LATE_SIZE_AT + 8
PRICE_FEATURE = 6
SIZE_FEATURE = 7


def late_type():
    entries = [key_entry(1),
               field_entry(LATE_PRICE_AT, 8, feature=PRICE_FEATURE, role=ROLE_PRICE, signed=True),
               field_entry(LATE_SIZE_AT, 4, feature=SIZE_FEATURE, role=ROLE_SIZE)]
    entries += [derived_entry(select, select) for select in range(6)]
    return MessageType(0x65, entries)


def late_quantizers():
    quantizers = [(0, 0)] * 64
    quantizers[0] = (PRICE_BASE, 4)
    quantizers[2] = (0, 16)
    quantizers[3] = (0, 4)
    quantizers[4] = (0, 16)
    quantizers[AGE_FEATURE] = (0, 10)
    quantizers[PRICE_FEATURE] = (PRICE_BASE, 4)
    return quantizers


def late_frames(tb, shell, seq, keys):
    rng = random.Random(seq)
    frames = []
    for index, key in enumerate(keys):
        quote = Quote(key=key, price=PRICE_BASE + rng.randint(-400_000, 400_000),
                      size=rng.randint(1, 30_000))
        body = build_body(tb.rng, shell, 0, LATE_LENGTH, quote, tb.model.feed)
        frames.append(tb.datagram(seq + index, [body]))
    return frames


def late_profile(tb, seed, steps):
    types = [late_type()]
    quantizers = late_quantizers()
    values = planned_values(tb, shell_profile(types, quantizers, range(8)), steps)
    values[AGE_FEATURE] = AGE_VALUES
    return make_profile(probe_ensemble(0, seed, values), types, quantizers)


async def late_window(tb, frame):
    """Send a one-message frame; returns the cycles of its key and of its last
    price or size byte."""
    started = len(tb.frame_results)
    tb.send(frame)
    await tb.wait_until(lambda: len(tb.frame_results) > started, 4000, "frame of the race")
    timing = tb.timings[tb.frame_results[started].stamp & ((1 << 39) - 1)]
    before_body = timing.lane + WIRE_HEADER + tb.model.feed.header_length + 2
    return (timing.start_cycle + (before_body + 4) // 8,
            timing.start_cycle + (before_body + LATE_LAST) // 8)


async def race_edit(tb, ports, words, model_edit, frame):
    """Ring an edit while the frame's message waits for its price; returns the
    status, the cycle its word entered the FIFO and the two message cycles."""
    tag = words[0] >> p.OFG_CMD_TAG_LSB & 0xFF
    await stage(tb, words)
    key_cycle, last_cycle = await late_window(tb, frame)
    await until_cycle(tb, key_cycle + 40)

    # the model took the message at its /S/, so the edit follows it there
    model_edit()
    count = len(ports.irq_rises)
    rung = await ring_timed(tb, ports)
    await tb.wait_until(lambda: len(ports.irq_rises) > count, 3000, "status of the edit")
    status = await tb.wait_status(tag)
    entered = ports.irq_rises[count] - 1
    tb.log.info("key at cycle %d, doorbell at %d, status at %d, last price or size byte at %d",
                key_cycle, rung, entered, last_cycle)
    assert key_cycle + 30 < rung < last_cycle - 60, "setup: doorbell not between key and price"
    return status, entered, last_cycle


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_unmap_between_key_and_late_price(dut):
    """An inst_unmap does not wait for a message that has found the key. The
    message stays mapped, triggers on its slot and updates it after the unmap,
    and a later map of the key without reset_state sees that update."""
    tb = Testbench(dut, seed=5102, watchdog=150_000)
    await tb.start()
    key = LATE_KEYS[0]
    shell = make_profile(None, [late_type()], late_quantizers())
    frames = late_frames(tb, shell, 0x100, [key] * 4)
    steps = [("map", key, LATE_SLOT, OPEN_GROUP, True, True), ("send", frames[0]),
             ("send", frames[1]), ("unmap", key), ("send", frames[2]),
             ("map", key, LATE_SLOT, OPEN_GROUP, True, False), ("send", frames[3])]
    profile = late_profile(tb, 5102, steps)
    await tb.load(0, profile)
    await open_groups(tb, [OPEN_GROUP])
    await tb.inst_map(key, LATE_SLOT, OPEN_GROUP)
    await tb.commit(0)
    ports = Ports(tb)
    await tb.write(p.OFG_REG_IRQ_MASK, IRQ_STATUS_WORD)
    tb.send(frames[0])
    await tb.drain()
    await tb.check_deferred()

    words = host.inst_unmap(tb.next_tag(), key)
    expected = []
    status, entered, last_cycle = await race_edit(
        tb, ports, words, lambda: expected.append(tb.model.inst_unmap(key)), frames[1])
    await tb.drain()
    assert status.code == expected[0] == ST_OK, f"unmap status {status.code:#04x}"
    assert entered < last_cycle, \
        f"unmap status at cycle {entered}, after the price of the message that found the key " \
        f"(cycle {last_cycle}); an inst_unmap must not wait"

    # unmapped now, then mapped again onto the slot that message updated
    tb.send(frames[2])
    await tb.drain()
    await tb.inst_map(key, LATE_SLOT, OPEN_GROUP, True, False)
    tb.send(frames[3])
    await tb.drain()
    seqs = trigger_seqs(tb)
    assert seqs == [0x100, 0x101, 0x103], f"triggers of seqs {[hex(seq) for seq in seqs]}"
    await tb.finish()


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_map_of_shared_slot_waits_for_late_price(dut):
    """An inst_map through a second key of the slot waits for the message of
    the first key that found the slot. The message keeps the old group, its
    update lands before the edit's reset, and the status follows its price."""
    tb = Testbench(dut, seed=5103, strict=False, watchdog=150_000)
    await tb.start()
    first, second = LATE_KEYS
    shell = make_profile(None, [late_type()], late_quantizers())
    frames = late_frames(tb, shell, 0x200, [first, first, first, second])
    steps = [("map", first, LATE_SLOT, OPEN_GROUP, True, True),
             ("map", second, LATE_SLOT, OPEN_GROUP, True, False),
             ("send", frames[0]), ("send", frames[1]),
             ("map", second, LATE_SLOT, CLOSED_GROUP, True, True), ("send", frames[2]),
             ("map", second, LATE_SLOT, OPEN_GROUP, True, False), ("send", frames[3])]
    profile = late_profile(tb, 5103, steps)
    await tb.load(0, profile)
    await open_groups(tb, [OPEN_GROUP])
    await tb.inst_map(first, LATE_SLOT, OPEN_GROUP)
    await tb.inst_map(second, LATE_SLOT, OPEN_GROUP, True, False)
    await tb.commit(0)
    ports = Ports(tb)
    await tb.write(p.OFG_REG_IRQ_MASK, IRQ_STATUS_WORD)
    tb.send(frames[0])
    await tb.drain()
    await tb.check_deferred()

    # group 40 was never opened, so its regulator holds no token
    words = host.inst_map(tb.next_tag(), second, LATE_SLOT, CLOSED_GROUP, enable=True,
                          reset_state=True)
    expected = []
    status, entered, last_cycle = await race_edit(
        tb, ports, words,
        lambda: expected.append(tb.model.inst_map(second, LATE_SLOT, CLOSED_GROUP, True, True)),
        frames[1])
    await tb.drain()
    assert status.code == expected[0] == ST_OK, f"inst_map status {status.code:#04x}"
    assert entered > last_cycle, \
        f"inst_map status at cycle {entered}, not after the last price or size byte (cycle " \
        f"{last_cycle}) of the message of the other key that found the slot"

    before = await read_counters(tb, [16, 18, 19])
    tb.send(frames[2])
    await tb.drain()
    delta = counter_delta(before, await read_counters(tb, [16, 18, 19]))
    assert delta == {16: 0, 18: 0, 19: 1}, f"message in the closed group: counters {delta}"
    await tb.inst_map(second, LATE_SLOT, OPEN_GROUP, True, False)
    tb.send(frames[3])
    await tb.drain()
    seqs = trigger_seqs(tb)
    assert seqs == [0x200, 0x201, 0x203], f"triggers of seqs {[hex(seq) for seq in seqs]}"
    await tb.finish()


# ============================================================================
# Update point and derived beat of messages cut by their frame end
# ============================================================================
CUT_KEYS = [0x00C3_0001, 0x00C3_0002]
CUT_PRICE_AT = 100
CUT_SIZE_AT = 600
CUT_LENGTH = 1000
SHORT_LENGTH = CUT_SIZE_AT + 4
FCS_BYTES = 4


def cut_type():
    entries = [key_entry(1),
               field_entry(CUT_PRICE_AT, 8, feature=PRICE_FEATURE, role=ROLE_PRICE, signed=True),
               field_entry(CUT_SIZE_AT, 4, feature=SIZE_FEATURE, role=ROLE_SIZE)]
    entries += [derived_entry(select, select) for select in range(6)]
    return MessageType(0x66, entries)


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_update_point_of_cut_messages(dut):
    """A message cut after its price but before its size makes no update, one
    cut after its size keeps its update, and one cut after its key alone makes
    none. A complete message of a bad frame keeps its update."""
    tb = Testbench(dut, seed=5104, watchdog=150_000)
    await tb.start()
    rng = random.Random(5104)
    first, second = CUT_KEYS
    types = [cut_type()]
    quantizers = late_quantizers()
    shell = make_profile(None, types, quantizers)
    seq = [0x300]

    def body(key, length=SHORT_LENGTH):
        quote = Quote(key=key, price=PRICE_BASE + rng.randint(-400_000, 400_000),
                      size=rng.randint(1, 30_000))
        return build_body(tb.rng, shell, 0, length, quote, tb.model.feed)

    def frame(keys, cut=None):
        bodies = [body(key) for key in keys]
        if cut is not None:
            bodies.append(body(first, CUT_LENGTH))
        data = with_fcs(udp_frame(build_payload(seq[0], bodies, tb.model.feed), tb.model.rx))
        seq[0] += len(bodies)
        if cut is not None:
            data = truncated(data, CUT_LENGTH - cut + FCS_BYTES)
        return ("send", data)

    steps = [("map", first, 11, OPEN_GROUP, True, True),
             ("map", second, 12, OPEN_GROUP, True, True),
             frame([first]),
             frame([second], cut=400),
             frame([first, second]),
             frame([], cut=900),
             frame([first]),
             frame([second], cut=50),
             frame([first, second])]
    values = planned_values(tb, shell_profile(types, quantizers, range(8)), steps)
    values[AGE_FEATURE] = AGE_VALUES
    profile = make_profile(probe_ensemble(0, 5104, values), types, quantizers)
    await tb.load(0, profile)
    await open_groups(tb, [OPEN_GROUP])
    await tb.commit(0)
    for step in steps:
        if step[0] == "map":
            await tb.inst_map(*step[1:])
        else:
            tb.send(step[1])
            await tb.drain(100)
    await tb.check_deferred()

    cut = [message for message in tb.board.order if message.cut_byte is not None]
    assert [message.cut_byte for message in cut] == [400, 900, 50], "setup: cut messages"
    assert [message.aborted for message in cut] == [True] * 3, "setup: cut messages not aborted"
    triggered = {entry.trigger.seq for entry in tb.board.triggers.values()}
    tb.log.info("triggers of seqs %s", sorted(hex(seq) for seq in triggered))
    assert cut[1].seq in triggered, "message cut after its size was not decided"
    await tb.finish()


# ============================================================================
# Derived beat waits for the price only when select 3 or 4 is used
# ============================================================================
EARLY_KEYS = [0x00C4_0001, 0x00C4_0002]
EARLY_PRICE_AT = 600
EARLY_LENGTH = 800
EARLY_SHORT = EARLY_PRICE_AT + 8
EARLY_CUT = 300


def early_types():
    """Both types land features 0 and 3 from the slot state alone; the first
    takes feature 3 from select 3, so its derived beat waits for the price."""
    price = field_entry(EARLY_PRICE_AT, 8, feature=9, land=False, role=ROLE_PRICE, signed=True)
    with_price = [key_entry(1), price, derived_entry(3, 3), derived_entry(0, 0)]
    without = [key_entry(1), price, derived_entry(1, 3), derived_entry(0, 0)]
    return [MessageType(0x67, with_price), MessageType(0x68, without)]


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_derived_beat_of_cut_messages(dut):
    """With early decision and buy fixed by the starting bounds, a message is
    decided at its first exit. Trees test only derived features, so a message
    cut between its key and its price is decided when its derived beat needs
    the key alone, and never when it needs the price as well."""
    tb = Testbench(dut, seed=5105, watchdog=150_000)
    await tb.start()
    types = early_types()
    ensemble = random_ensemble(0, 5105, [0, 3])
    quantizers = [(0, 0)] * 64
    quantizers[0] = (PRICE_BASE, 8)
    quantizers[3] = (0, 8)
    profile = replace(make_profile(ensemble, types, quantizers, buy=BUY_ALWAYS), early=True)
    await engine_light(tb, profile, EARLY_KEYS)
    rng = random.Random(5105)
    seq = 0x400
    cut_seqs = {}
    for round_ in range(4):
        type_index = round_ % 2
        key = EARLY_KEYS[round_ // 2]
        bodies = []
        for length in (EARLY_SHORT, EARLY_SHORT, EARLY_LENGTH):
            quote = Quote(key=key, price=PRICE_BASE + rng.randint(-9000, 9000),
                          size=rng.randint(1, 9000))
            bodies.append(build_body(tb.rng, profile, type_index, length, quote, tb.model.feed))
        data = with_fcs(udp_frame(build_payload(seq, bodies, tb.model.feed), tb.model.rx))
        tb.send(truncated(data, EARLY_LENGTH - EARLY_CUT + FCS_BYTES))
        cut_seqs[seq + 2] = type_index
        seq += 3
        await tb.drain(100)
    await tb.check_deferred()

    triggered = {entry.trigger.seq for entry in tb.board.triggers.values()}
    decided = {seq: seq in triggered for seq in cut_seqs}
    tb.log.info("cut messages triggered: %s", {hex(seq): flag for seq, flag in decided.items()})
    wrong = [hex(seq) for seq, type_index in cut_seqs.items()
             if decided[seq] != (type_index == 1)]
    assert not wrong, f"cut messages {wrong}: the type without select 3 or 4 must trigger " \
                      f"and the type with select 3 must not"
    await tb.finish()


# ============================================================================
# EWMA at k = 0 and k = 15, the bank's own k after a switch
# ============================================================================
EWMA_KEYS = [0x00C5_0001, 0x00C5_0002]
EWMA_JUMPS = [(1 << 63) - 1, -(1 << 63), (1 << 47) - 1, 1 << 47, -(1 << 47), -(1 << 47) - 1,
              (1 << 48) + 5, -(1 << 48) - 7, 1 << 62, -(1 << 62), 0xFFFF_FFFF_FFFF, -1]
EWMA_PER_FRAME = 8
EWMA_FRAMES = 4


def ewma_type():
    entries = [key_entry(1),
               field_entry(5, 8, feature=9, land=False, role=ROLE_PRICE, signed=True),
               derived_entry(0, 0), derived_entry(2, 2), derived_entry(3, 3),
               derived_entry(4, 4)]
    return MessageType(0x69, entries)


def ewma_quantizers():
    quantizers = [(0, 0)] * 64
    quantizers[0] = (0, 32)
    quantizers[2] = (0, 32)
    return quantizers


def ewma_prices(rng, states, keys, ewma_k, count):
    """Prices that alternate jumps with probes just beside the slot's EWMA or
    last price, so select 4 or 3 shows their low bits exactly."""
    plan = []
    for index in range(count):
        key = rng.choice(keys)
        state = states[key]
        pick = index % 3
        if pick == 0:
            price = rng.choice(EWMA_JUMPS)
        elif pick == 1:
            price = sext(state.ewma, 48) + rng.randint(-20_000, 20_000)
        else:
            price = sext(state.last_price, 48) + rng.randint(-20_000, 20_000)
        state.update(0, price, None, ewma_k)
        plan.append((key, price))
    return plan


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_ewma_k_edges_and_bank_switch(dut):
    """Bank 0 runs k = 0, bank 1 k = 15, on the same slots. Every probe
    message pins its EWMA or last price to the unit through the score."""
    tb = Testbench(dut, seed=5106, watchdog=150_000)
    await tb.start()
    rng = random.Random(5106)
    types = [ewma_type()]
    quantizers = ewma_quantizers()
    shells = [shell_profile(types, quantizers, [0, 2, 3, 4], ewma_k=k) for k in (0, 15)]
    states = {key: SlotState() for key in EWMA_KEYS}

    # frames of both phases, planned on the slot state they leave
    phases = []
    seq = 0x500
    for ewma_k in (0, 15):
        frames = []
        for _ in range(EWMA_FRAMES):
            plan = ewma_prices(rng, states, EWMA_KEYS, ewma_k, EWMA_PER_FRAME)
            bodies = [build_body(tb.rng, shells[0], 0, 16, Quote(key=key, price=price),
                                 tb.model.feed) for key, price in plan]
            frames.append(with_fcs(udp_frame(build_payload(seq, bodies, tb.model.feed),
                                             tb.model.rx)))
            seq += len(bodies)
        phases.append(frames)

    # values of each phase from a throw-away engine with both banks
    engine = Engine(feed=tb.model.feed, rx=tb.model.rx)
    values = [{}, {}]
    for bank, frames in enumerate(phases):
        image, _placement = build_image(shells[bank])
        assert engine.load(bank, image) == p.OFG_ST_OK
        engine.commit(bank, tag=bank + 1, force=True)
        if bank == 0:
            for slot, key in enumerate(EWMA_KEYS):
                engine.inst_map(key, slot + 1, 0)
        for data in frames:
            for message in engine.frame(data, stamp=0).messages:
                for feature, value in message.values.items():
                    values[bank].setdefault(feature, set()).add(value)
    exact = sorted(values[1][4])
    tb.log.info("select 4 at k = 15: %d values, %s ... %s", len(exact), exact[:4], exact[-4:])
    profiles = [make_profile(probe_ensemble(0, 5106 + bank, values[bank]), types, quantizers,
                             ewma_k=k) for bank, k in enumerate((0, 15))]

    await tb.load(0, profiles[0])
    await open_groups(tb, [0])
    for slot, key in enumerate(EWMA_KEYS):
        await tb.inst_map(key, slot + 1, 0)
    await tb.commit(0)
    for data in phases[0]:
        tb.send(data)
    await tb.drain(100)
    await tb.check_deferred()
    await tb.load(1, profiles[1])
    await tb.commit(1)
    for data in phases[1]:
        tb.send(data)
    await tb.drain(100)
    await tb.check_deferred()
    total = 2 * EWMA_FRAMES * EWMA_PER_FRAME
    assert len(tb.board.triggers) == total, f"{len(tb.board.triggers)} triggers of {total}"
    await tb.finish()


# ============================================================================
# Insert, tie, free entry and move order against altered policies
# ============================================================================
POLICY_SEED = 6
POLICY_EDITS = 120
POLICY_GRID = 3
POLICY_KEYS_PER_PAIR = 6
POLICY_UNMAPPED = [0x0DEA_C600 + index for index in range(3)]


class AlteredMap(InstrumentMap):
    """The key map with one placement rule changed, to show that the edit
    sequence tells each rule of the specification from its alternative."""

    def __init__(self, tie=0, lowest=True, order="spec", target_lowest=True):
        super().__init__()
        self.tie = tie
        self.lowest = lowest
        self.order = order
        self.target_lowest = target_lowest

    @staticmethod
    def free(bucket, lowest):
        spots = [index for index, entry in enumerate(bucket) if entry is None]
        return spots[0] if lowest else spots[-1]

    def residents(self, key):
        spec = super().residents(key)
        if self.order == "way 1 first":
            return spec[4:] + spec[:4]
        if self.order == "last entry first":
            return spec[3::-1] + spec[:3:-1]
        return spec

    def plan_move(self, key):
        for way, bucket, index in self.residents(key):
            resident, slot = self.ways[way][bucket][index]
            target = hash1(resident) if way == 0 else hash0(resident)
            entries = self.ways[1 - way][target]
            if None in entries:
                return Move(resident, slot, (way, bucket, index),
                            (1 - way, target, self.free(entries, self.target_lowest)))
        return None

    def edit_map(self, key, slot, group, enable, reset_state):
        for way, bucket in enumerate(self.buckets(key)):
            for index, entry in enumerate(bucket):
                if entry is not None and entry[0] == key:
                    bucket[index] = (key, slot)
                    return MapEdit(ST_OK, way)
        buckets = self.buckets(key)
        used = [sum(entry is not None for entry in bucket) for bucket in buckets]
        if min(used) < MAP_ENTRIES:
            way = self.tie if used[0] == used[1] else int(used[1] < used[0])
            buckets[way][self.free(buckets[way], self.lowest)] = (key, slot)
            return MapEdit(ST_OK, way)
        move = self.plan_move(key)
        if move is None:
            return MapEdit(ST_MAP_FULL)
        way, bucket, index = move.source
        target_way, target_bucket, target_index = move.target
        self.ways[target_way][target_bucket][target_index] = (move.resident, move.slot)
        self.ways[way][bucket][index] = (key, slot)
        return MapEdit(ST_OK, DETAIL_MOVED | way, move)


ALTERATIONS = {
    "way 1 on a tie": dict(tie=1),
    "highest free entry": dict(lowest=False),
    "way-1 residents first": dict(order="way 1 first"),
    "last entry first": dict(order="last entry first"),
    "moved key to the highest free entry": dict(target_lowest=False),
}


def policy_keys(rng):
    """Keys on a grid of three way-0 by three way-1 buckets.

    The way-1 partners of a way-0 bucket form one coset, shared by 32 way-0
    buckets, so every pair of the grid is taken by some key.
    """
    column = partners(rng.randrange(1024), 0)
    rows = [bucket for bucket in range(1024) if key_for(bucket, column[0]) is not None]
    way0 = rng.sample(rows, POLICY_GRID)
    way1 = rng.sample(column, POLICY_GRID)
    keys = []
    for row in way0:
        for bucket in way1:
            first = key_for(row, bucket)
            keys += [first] + same_buckets(first, POLICY_KEYS_PER_PAIR - 1, rng)
    return keys


def policy_edits(rng, keys):
    scratch = InstrumentMap()
    commands = []
    slot = 100
    for _ in range(POLICY_EDITS):
        mapped = [key for key in keys if scratch.lookup(key) is not None]
        if rng.random() < 0.7:
            command = MapCommand(MAP, rng.choice(keys), slot, OPEN_GROUP)
            slot += 1
        elif mapped and rng.random() < 0.85:
            command = MapCommand("unmap", rng.choice(mapped))
        else:
            command = MapCommand("unmap", rng.choice(keys))
        command.apply(scratch)
        commands.append(command)
    return commands


def outcomes(table, commands):
    return [(edit.code, edit.detail) for edit in (command.apply(table) for command in commands)]


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_map_placement_rules(dut):
    """Random edits on nine crowded bucket pairs. The sequence is chosen so
    that changing any one placement rule (way 0 on a tie, lowest free entry,
    the move order, the moved key's free entry) changes some status word."""
    tb = Testbench(dut, seed=5107, watchdog=300_000)
    rng = random.Random(POLICY_SEED)
    keys = policy_keys(rng)
    commands = policy_edits(rng, keys)
    spec = outcomes(InstrumentMap(), commands)
    assert outcomes(AlteredMap(), commands) == spec, "setup: altered map without change differs"
    blind = [name for name, change in ALTERATIONS.items()
             if outcomes(AlteredMap(**change), commands) == spec]
    moves = sum(1 for _code, detail in spec if detail & DETAIL_MOVED)
    refused = sum(1 for code, _detail in spec if code == ST_MAP_FULL)
    assert not blind, f"setup: the edits do not tell apart {blind}"

    await tb.start()
    profile = all_buy_profile(3, seed=5107)
    await tb.load(0, profile)
    await open_groups(tb, [OPEN_GROUP])
    await tb.commit(0)
    results = await run_edits(tb, commands)
    tb.log.info("%d edits: %d moves, %d MAP_FULL", len(results), moves, refused)

    # every key once more, found on the slot the model holds it on
    seq = 0x600
    pool = keys + POLICY_UNMAPPED
    for start in range(0, len(pool), 20):
        tb.send(tb.datagram(seq, tb.bodies(profile, pool[start:start + 20])))
        seq += len(pool[start:start + 20])
    await tb.drain()
    await tb.check_deferred()
    mapped = [key for key in keys if tb.model.map.lookup(key) is not None]
    slots = {entry.trigger.slot for entry in tb.board.triggers.values()}
    assert slots == {tb.model.map.lookup(key) for key in mapped}, "triggers from other slots"
    await tb.finish()


# ============================================================================
# Map command and messages held by the reset walk, taken at its end
# ============================================================================
WALK_KEY = 0x00C6_0001
WALK_OTHERS = [0x0DEA_C601, 0x0DEA_C602]
WALK_SLOT = 3


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_map_and_messages_meet_at_walk_end(dut):
    """A bank is loaded and armed during the walk, datagrams on the key wait
    in the payload FIFO and an inst_map of the key waits in the queue. No
    message starts before the walk ends, so the armed commit switches at the
    first one, and the edit enters the map lookup ahead of every waiting
    message."""
    tb = Testbench(dut, seed=5108, watchdog=150_000)
    profile = all_buy_profile(3, seed=5108)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 8)
    dut.rst_n.value = 1
    released = tb.cycle
    walk_end = released + RESET_WALK
    tb.forget()
    await tb.configure()

    # every command rung without waiting, so all of it happens inside the walk
    image, _placement = build_image(profile)
    tb.ram.write(IMAGE_BASE, image)
    waiting = [await tb.command(host.mdl_load(tb.next_tag(), 0, IMAGE_BASE, len(image),
                                              image_crc(image)),
                                tb.model.load(0, image), p.OFG_OP_MDL_LOAD, wait=False)]
    for index in (OPEN_GROUP, 64):
        waiting.append(await tb.reg_set(index, 255, 255, 255, wait=False))
    await tb.commit(0, settle=1)
    tag = tb.next_tag()
    command = MapCommand(MAP, WALK_KEY, WALK_SLOT, OPEN_GROUP, reset_state=True)
    await stage(tb, command.words(tag))
    seen = {}

    async def action():
        await ring(tb)
        seq = 0x700
        for _ in range(2):
            keys = [WALK_KEY] * 6 + WALK_OTHERS
            tb.send(tb.datagram(seq, tb.bodies(profile, keys)))
            seq += len(keys)
        await tb.traffic_idle(20)
        assert tb.cycle < walk_end - 1000, "setup: datagrams not in during the walk"

        # The load ends late in the walk, so the commit must be armed before its end.
        await until_cycle(tb, walk_end - 1000)
        seen["early"] = await read_counters(tb, [8, 11, 24])
        while tb.cycle < walk_end:
            engine, _resp = await tb.read(p.OFG_REG_ENGINE)
            if engine & 0x8:
                seen["armed"] = tb.cycle - released
                break
        status = await tb.wait_status(tag)
        assert (status.op, status.code) == (p.OFG_OP_INST_MAP, ST_OK), f"status {status}"

    cuts, total = await quiet_window(tb, lambda engine: command.apply(engine.map), action)
    tb.log.info("commit armed %s cycles after the release, counters 8, 11, 24 at walk end - "
                "1000: %s, edit consistent before message %s of %d", seen.get("armed"),
                seen["early"], cuts, total)
    for other in waiting:
        status = await tb.wait_status(other)
        assert status.code == ST_OK, f"setup: command tag {other} answered {status.code:#04x}"
    assert "armed" in seen, "setup: commit not armed before the walk ended"
    assert 0 in cuts, \
        f"the inst_map that waited for the walk is not ahead of every waiting message " \
        f"(consistent cuts {cuts[:4]} of {total})"
    assert seen["early"] == {8: 0, 11: 0, 24: 0}, \
        f"messages started {seen['early'][8]}, without a bank {seen['early'][11]}, retired " \
        f"{seen['early'][24]} during the walk, expected none"
    await tb.check_deferred()
    await tb.finish()


# ============================================================================
# Move whose new key takes a slot that messages of another key use
# ============================================================================
SHARED_TARGET = 0x00C7_D2F4
SHARED_KEY = 0x00C7_0001
SHARED_SLOT = 2100
SHARED_GROUPS = (21, 22)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_move_onto_slot_in_traffic(dut):
    """The new key of a move is mapped with reset_state onto the slot of a key
    in line-rate traffic. Messages of that slot ahead of the second write see
    the old state and group, later ones the cleared state, and the moving
    resident is found throughout."""
    tb = Testbench(dut, seed=5109, watchdog=300_000)
    await tb.start()
    profile = all_buy_profile(3, seed=5109)
    await engine_open(tb, profile)
    crowding = Crowding(SHARED_TARGET, {5: (1,)}, seed=5109)
    await run_edits(tb, shaping(crowding))
    await tb.inst_map(SHARED_KEY, SHARED_SLOT, SHARED_GROUPS[0])
    await first_switch(tb, profile, crowding.keys())
    resident, slot, _other = crowding.residents[5]
    command = MapCommand(MAP, crowding.target, SHARED_SLOT, SHARED_GROUPS[1], reset_state=True)

    async def action():
        scratch = copy.deepcopy(tb.model.map)
        want = command.apply(scratch)
        assert want.move is not None and want.move.resident == resident, "setup: no move"
        tag = tb.next_tag()
        frames = len(tb.frame_results)
        line_datagrams(tb, profile, 0x800, [SHARED_KEY, SHARED_KEY, resident, crowding.target],
                       per=20)
        await tb.wait_until(lambda: len(tb.frame_results) > frames, 20000, "first datagram")
        await ClockCycles(dut.clk, 10)
        assert await tb.doorbell(command.words(tag)) == 0, "doorbell refused"
        status = await tb.wait_status(tag)
        seen = (status.op, status.code, status.detail)
        assert seen == (command.opcode, want.code, want.detail), f"status {seen}"

    cuts, total = await quiet_window(tb, lambda engine: command.apply(engine.map), action)
    tb.log.info("move onto slot %d: consistent before message %s of %d", SHARED_SLOT, cuts[:4],
                total)
    assert 0 < cuts[0] < total, f"move outside the traffic (cut {cuts[0]} of {total})"
    assert tb.model.map.lookup(resident) == slot
    await tb.finish()
