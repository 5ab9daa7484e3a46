# ============================================================================
# test_move_bound.py
# Map moves timed at the ports under line-rate traffic
# ============================================================================

import copy
import logging

import cocotb

from ofgmodel import params as p
from ofgmodel.feed import build_payload
from ofgmodel.frames import PREAMBLE, udp_frame, with_fcs
from ofgmodel.instruments import ST_MAP_FULL, Crowding, same_buckets
from ofgmodel.profiles import all_buy_profile
from ofgtb import Testbench
from tbx_host import Ports, first_switch, stage
from tbx_replay import FrameLog
from test_ist_move import MAP, MapCommand, engine_open, run_edits, shaping, unmap_all
from test_spec_state import ring_timed, status_latency, until_cycle

IRQ_STATUS_WORD = 1
STAMP_MASK      = (1 << 39) - 1
KEY_MARGIN      = 4

# ----------------------------------------------------------------------------
# Line-rate traffic
# ----------------------------------------------------------------------------
PAYLOAD       = 1472
BODY          = 32
MESSAGE_BYTES = BODY + 2
DATAGRAMS     = 3
FRAME_PERIOD  = 193

# ----------------------------------------------------------------------------
# Status bound of a move, cycles
# ----------------------------------------------------------------------------
# The four reads and two writes of a move take at least MOVE_SHORTEST of the
# 11 cycles, so at most 6 lie outside the 40-cycle window. The wait ahead of
# the first read has no bound in the Interface Specification and is given one
# message time.
PLAIN_STATUS    = 3
MOVE_STATUS     = 11
MOVE_WINDOW     = 40
MOVE_SHORTEST   = 5
MESSAGE_TIME    = -(-MESSAGE_BYTES // 8)
MOVE_TAKE_BOUND = MOVE_STATUS - MOVE_SHORTEST + MESSAGE_TIME + MOVE_WINDOW
MOVE_OVER_PLAIN = MOVE_TAKE_BOUND - PLAIN_STATUS

# The dispatch from the doorbell to ofg_ist has no figure in the Interface
# Specification either. It is taken from a plain inst_map on an idle map in the
# same run, and the bound is checked relative to that latency.

# ----------------------------------------------------------------------------
# Crowds and cases
# ----------------------------------------------------------------------------
FIRST_TARGET  = 0x0046_D2F4
SECOND_TARGET = 0x0047_5A31
PHASE_TARGET  = 0x0048_9C1B
PHASE_OFFSETS = range(20, 164, 6)
PLAIN_KEYS    = [0x00C6_0001, 0x00C6_0002]
NEW_SLOT      = 2400
SEED          = 1901


class MoveCase:
    def __init__(self, name, target, resident, offset, slot):
        self.name = name
        self.target = target
        self.resident = resident
        self.offset = offset
        self.command = MapCommand(MAP, target, slot, slot & 63, reset_state=True)


def line_frame(tb, profile, seq, keys):
    payload = build_payload(seq, tb.bodies(profile, keys, length=BODY), tb.model.feed)
    payload += bytes(PAYLOAD - len(payload))
    return with_fcs(udp_frame(payload, tb.model.rx))


def per_datagram(tb):
    return (PAYLOAD - tb.model.feed.header_length) // MESSAGE_BYTES


def key_cycles(tb, results):
    """Receive cycle of the last key byte of every message, in stream order."""
    cycles = []
    for result in results:
        timing = tb.timings[result.stamp & STAMP_MASK]
        for message in result.messages:
            if message.key_byte is None:
                cycles.append(None)
                continue
            frame_byte = len(PREAMBLE) + result.payload_at + message.body_at + message.key_byte
            cycles.append(timing.start_cycle + (timing.lane + frame_byte) // 8)
    return cycles


def muted(tb):
    board_log = tb.board.log
    tb.board.log = logging.getLogger("cocotb.tb.bound")
    tb.board.log.setLevel(logging.CRITICAL)
    return board_log


# ============================================================================
# One inst_map rung into back-to-back datagrams
# ============================================================================
async def edit_under_traffic(tb, ports, profile, case, pool, seq, latency_plain):
    """Returns the next sequence number and the doorbell-to-irq latency."""
    command = case.command
    want = command.apply(copy.deepcopy(tb.model.map))
    resident_slot = tb.model.map.lookup(case.resident)
    tag = tb.next_tag()
    await stage(tb, command.words(tag))
    assert not int(tb.dut.irq.value), f"{case.name}: irq high before the doorbell"

    # K and R in two of every three messages, the rest on mapped neighbours
    count = per_datagram(tb)
    errors_before = len(tb.board.errors)
    board_log = muted(tb)
    log = FrameLog(tb)
    first_frame = len(tb.frame_results)
    for datagram in range(DATAGRAMS):
        keys = []
        for index in range(count):
            step = (index + datagram) % 3
            keys.append((case.resident, case.target, pool[index % len(pool)])[step])
        tb.send(line_frame(tb, profile, seq, keys))
        seq += count

    await tb.wait_until(lambda: len(tb.frame_results) > first_frame + 1, 4000, "second datagram")
    starts = [tb.timings[result.stamp & STAMP_MASK].start_cycle
              for result in tb.frame_results[first_frame:first_frame + 2]]
    await until_cycle(tb, starts[1] + case.offset)
    irq_count = len(ports.irq_rises)
    rung = await ring_timed(tb, ports)
    await tb.wait_until(lambda: len(ports.irq_rises) > irq_count, 2000, f"irq of {case.name}")
    arrived = ports.irq_rises[irq_count]
    status = await tb.poll_status()
    tb.statuses.pop(tag, None)
    await tb.drain()

    # One point of the stream must explain every record. Keys that arrived
    # before the doorbell miss K and keys after the irq find it, with a margin
    # for the landing and for the order of the monitors within one edge.
    def edit(engine):
        return command.apply(engine.map)

    results = tb.frame_results[first_frame:]
    cycles = key_cycles(tb, results)
    earliest = sum(1 for cycle in cycles if cycle is not None and cycle < rung - KEY_MARGIN)
    latest = next((index for index, cycle in enumerate(cycles)
                   if cycle is not None and cycle > arrived + KEY_MARGIN), len(cycles))
    cuts = [cut for cut in range(earliest, latest + 1) if not log.replay(cut, edit)[0]]
    outside, first_errors = [], []
    if not cuts:
        outside, _total, first_errors = log.consistent_cuts(edit)
    del tb.board.errors[errors_before:]
    tb.board.log = board_log

    latency = arrived - rung
    bound = latency_plain + MOVE_OVER_PLAIN
    tb.log.info("%s: frames %d cycles apart, doorbell at %d, irq at %d, %d cycles "
                "(%d after ofg_ist takes it, bound %d), edit fits before messages %s of %d",
                case.name, starts[1] - starts[0], rung, arrived, latency,
                latency - latency_plain + PLAIN_STATUS, bound, cuts, len(cycles))

    assert starts[1] - starts[0] <= FRAME_PERIOD, \
        f"{case.name}: setup: datagrams {starts[1] - starts[0]} cycles apart, not back to back"
    assert earliest > 0 and latest < len(cycles), \
        f"{case.name}: setup: edit window {earliest} to {latest} not inside the traffic"
    seen = (status.valid, status.tag, status.op, status.code, status.detail)
    wanted = (True, tag, command.opcode, want.code, want.detail)
    assert seen == wanted, \
        f"{case.name}: status (valid, tag, op, code, detail) {seen}, model gives {wanted}"
    if want.code == ST_MAP_FULL:
        assert cuts, f"{case.name}: MAP_FULL but the records need a changed map"
        log.adopt(cuts[0], edit)
        return seq, latency
    assert want.move.resident == case.resident, f"{case.name}: setup: model moves another key"
    assert cuts, f"{case.name}: no point between messages {earliest} and {latest} explains " \
                 f"the records (consistent points {outside}, first mismatch with the edit " \
                 f"ahead of every message: {first_errors[:2]})"
    assert latency <= bound, \
        f"{case.name}: status word available {latency} cycles after the doorbell, bound " \
        f"{bound} ({latency_plain} of a plain inst_map plus {MOVE_OVER_PLAIN})"
    log.adopt(cuts[0], edit)
    assert tb.model.map.lookup(case.target) == command.slot
    assert tb.model.map.lookup(case.resident) == resident_slot
    return seq, latency


async def crowd(tb, target, movable):
    crowding = Crowding(target, movable, seed=SEED)
    await run_edits(tb, shaping(crowding))
    return crowding


async def setup(tb, target, movable):
    """Engine open, a crowd around target, irq on status words, and the
    doorbell-to-irq latency of a plain inst_map with no messages."""
    await tb.start()
    profile = all_buy_profile(3, seed=SEED)
    await engine_open(tb, profile)
    ports = Ports(tb)
    crowding = await crowd(tb, target, movable)
    await first_switch(tb, profile, crowding.keys())
    await tb.write(p.OFG_REG_IRQ_MASK, IRQ_STATUS_WORD)

    first = await status_latency(tb, ports, MapCommand(MAP, PLAIN_KEYS[0], 2300, 5))
    second = await status_latency(tb, ports, MapCommand(MAP, PLAIN_KEYS[1], 2301, 6))
    assert first == second, f"plain inst_map answered in {first} and {second} cycles"
    return profile, ports, crowding, first


# ============================================================================
# Moves of both ways and a refusal at the line rate of 32-byte messages
# ============================================================================
@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_move_bound_line_rate(dut):
    """Every inst_map with a move, rung into maximum-size datagrams of 32-byte
    messages on the moving key, the new key and their neighbours, answers
    within the bound, and the messages see the moving key throughout and the
    new key from one point of the stream on."""
    tb = Testbench(dut, seed=SEED, watchdog=600_000)
    profile, ports, crowding, latency_plain = await setup(
        tb, FIRST_TARGET, {1: (2,), 4: (0,), 6: (1, 3)})

    # resident 1 moved with no messages
    targets = [FIRST_TARGET] + same_buckets(FIRST_TARGET, 3)
    idle_move = MapCommand(MAP, targets[0], NEW_SLOT, NEW_SLOT & 63, reset_state=True)
    latency_idle_move = await status_latency(tb, ports, idle_move)
    tb.log.info("no messages: plain inst_map %d cycles, move %d cycles", latency_plain,
                latency_idle_move)
    assert latency_idle_move - latency_plain == MOVE_STATUS - PLAIN_STATUS, \
        f"move without messages {latency_idle_move - latency_plain} cycles behind a plain " \
        f"inst_map, expected {MOVE_STATUS - PLAIN_STATUS}"

    # two moves out of way 1 and a refusal in the first crowd
    pool = [key for index, key in enumerate(crowding.keys()) if index not in (4, 6)]
    cases = [
        MoveCase("move of resident 4", targets[1], crowding.keys()[4], 24, NEW_SLOT + 1),
        MoveCase("move of resident 6", targets[2], crowding.keys()[6], 97, NEW_SLOT + 2),
    ]
    seq = 0x2000
    latencies = []
    for case in cases:
        seq, latency = await edit_under_traffic(tb, ports, profile, case, pool, seq,
                                                latency_plain)
        latencies.append(latency)
        pool.append(case.target)

    refused = MoveCase("refusal", targets[3], crowding.keys()[0], 61, NEW_SLOT + 3)
    seq, _latency = await edit_under_traffic(tb, ports, profile, refused, pool, seq,
                                             latency_plain)
    assert tb.model.map.lookup(targets[3]) is None

    # first and last resident of the order in a second crowd
    await unmap_all(tb)
    second = await crowd(tb, SECOND_TARGET, {0: (3,), 7: (0,)})
    targets = [SECOND_TARGET] + same_buckets(SECOND_TARGET, 1)
    pool = second.keys()[1:7]
    cases = [
        MoveCase("move of resident 0", targets[0], second.keys()[0], 143, NEW_SLOT + 4),
        MoveCase("move of resident 7", targets[1], second.keys()[7], 52, NEW_SLOT + 5),
    ]
    for case in cases:
        seq, latency = await edit_under_traffic(tb, ports, profile, case, pool, seq,
                                                latency_plain)
        latencies.append(latency)
        pool.append(case.target)

    tb.log.info("moves under traffic: %s cycles from the doorbell, bound %d", latencies,
                latency_plain + MOVE_OVER_PLAIN)

    # every key of the second crowd once more
    tb.send(line_frame(tb, profile, seq, second.keys() + targets))
    await tb.drain()
    await tb.finish()


# ============================================================================
# One move rung at every phase of the message stream
# ============================================================================
@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_move_bound_phases(dut):
    """The move of a way-0 resident, undone after each round, rung at doorbell
    offsets that step through the phases of the 34-byte message pitch."""
    tb = Testbench(dut, seed=SEED + 1, watchdog=900_000)
    profile, ports, crowding, latency_plain = await setup(tb, PHASE_TARGET, {2: (1,)})
    resident, slot, _other = crowding.residents[2]
    home = tb.model.map.placement(resident)
    pool = [key for key in crowding.keys() if key != resident]

    # Unmapping both keys and mapping the resident again puts it back in its
    # old entry, because way 0 wins the tie of two buckets with three entries.
    restore = [MapCommand("unmap", PHASE_TARGET), MapCommand("unmap", resident),
               MapCommand(MAP, resident, slot, slot & 63)]
    seq = 0x4000
    latencies = []
    for offset in PHASE_OFFSETS:
        assert tb.model.map.plan_move(PHASE_TARGET).resident == resident
        case = MoveCase(f"move at offset {offset}", PHASE_TARGET, resident, offset, NEW_SLOT)
        seq, latency = await edit_under_traffic(tb, ports, profile, case, pool, seq,
                                                latency_plain)
        latencies.append(latency)
        await run_edits(tb, restore)
        assert tb.model.map.placement(resident) == home

    tb.log.info("moves at %d offsets: %s cycles from the doorbell, bound %d", len(latencies),
                latencies, latency_plain + MOVE_OVER_PLAIN)
    tb.send(line_frame(tb, profile, seq, crowding.keys()))
    await tb.drain()
    await tb.finish()
