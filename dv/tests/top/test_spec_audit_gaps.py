# ============================================================================
# test_spec_audit_gaps.py
# Cross-frame record order and the delayed canary word
# ============================================================================

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from ofgmodel import params as p
from ofgmodel.ensemble import INT16_MIN, Ensemble, Tree
from ofgmodel.feed import Quote, build_body, build_payload
from ofgmodel.frames import udp_frame, with_fcs
from ofgmodel.profile import (ROLE_PRICE, MessageType, Profile, constant_entry, derived_entry,
                              field_entry)
from ofgtb import PendingFrame, Testbench
from tbx_host import Ports, canary_command, descriptor, engine_light, first_switch, stage
from tbx_profiles import key_entry
from test_canary_stop import finish, last_comparison, serve, vectors_for
from test_spec_gaps import back_to_back, raw_read, raw_write

# ============================================================================
# Trigger of the next frame ahead of the last trigger of the current one
# ============================================================================
# A derived feature that drives all 1,800 nodes of groups 0 to 14 keeps every
# lane busy for four cycles, so late messages landing it one item apart queue
# behind each other in the lanes and leaf memories. The next frame's message
# lands a constant that resolves tree 120 alone in group 15, and the bounds
# fix its buy at that one exit.
DELTA_FEATURE    = 10
GATE_FEATURE     = 11
GATE_TREES       = 8
GATE_LEAF        = 1000
DELTA_TREES      = 120
BUY              = GATE_LEAF
SELL             = GATE_LEAF - DELTA_TREES - 1
PRICE_SELECT     = 3
EARLY_CODE       = 0x63
EARLY_BODY       = 5
LATE_CODES       = {6: 0x61, 11: 0x62}
HEADER_BYTES     = 4
CROSS_KEY        = 0x00D1_0000
NEXT_SEQ         = 0x10
NEXT_MESSAGES    = 2
KIND_LETTERS     = {1: "T", 2: "C", 3: "X"}

# late bodies, idle characters between the frames, current frame bad
#
# With a 4-byte feed header each late body ends on the last byte of a data
# item and the payload closes one byte into the next, so the /S/ of the next
# frame falls in lane 0 after 0 idles and in lane 4 after 4.
CROSS_RUNS = [
    ((11, 6, 6),    0, True),
    ((11, 6, 6),    4, False),
    ((11, 6, 6, 6), 0, False),
    ((11, 6, 6, 6), 4, True),
]


def delta_tree():
    return Tree(4, [0] + [DELTA_FEATURE] * 15, [0] + [INT16_MIN] * 15, [0] * 15 + [1])


def gate_tree(weighted):
    leaves = [GATE_LEAF - DELTA_TREES] * 8 + [GATE_LEAF] * 8 if weighted else [0] * 16
    return Tree(4, [0] + [GATE_FEATURE] * 15, [0] * 16, leaves)


def late_type(code, length):
    return MessageType(code, [key_entry(1), derived_entry(PRICE_SELECT, DELTA_FEATURE),
                              constant_entry(0, GATE_FEATURE),
                              field_entry(length - 1, 1, land=False, role=ROLE_PRICE)])


def early_type():
    return MessageType(EARLY_CODE, [key_entry(1), constant_entry(1, GATE_FEATURE),
                                    constant_entry(100, DELTA_FEATURE)])


def cross_profile():
    """A late message buys on its score only, once every delta tree has exited
    at 1. An early message buys at the exit of the weighted gate tree."""
    trees = [delta_tree() for _ in range(DELTA_TREES)]
    trees += [gate_tree(index == 0) for index in range(GATE_TREES)]
    types = [late_type(code, length) for length, code in sorted(LATE_CODES.items())]
    types.append(early_type())
    return Profile(ensemble=Ensemble(0, trees), types=types + [None] * (16 - len(types)),
                   buy=BUY, sell=SELL, early=True, ewma_k=3)


def cross_body(tb, profile, code, length, price):
    index, _message_type = profile.find_type(code)
    return build_body(tb.rng, profile, index, length, Quote(CROSS_KEY, price=price),
                      tb.model.feed)


def check_cross_order(tb, records, seq, current_bad):
    """Problems with the records of one pair of frames, and whether a trigger
    of the next frame left before the last trigger of the current one."""
    wrong = []
    triggers = [record for record in records if record.kind == p.OFG_REC_TRIGGER]
    closes = [record for record in records if record.kind != p.OFG_REC_TRIGGER]
    current = [record for record in triggers if record.seq - seq < NEXT_SEQ]
    following = [record for record in triggers if record.seq - seq >= NEXT_SEQ]
    if not current or not following:
        return [f"triggers of the current frame {len(current)}, of the next "
                f"{len(following)}"], False
    crossed = following[0].valid_cycle < current[-1].valid_cycle

    # confirm and cancel records in trigger order, one kind per frame
    if [record.key for record in closes] != [record.key for record in triggers]:
        wrong.append(f"closing records {[hex(record.seq) for record in closes]} against triggers "
                     f"{[hex(record.seq) for record in triggers]}")
    wanted = {True: p.OFG_REC_CANCEL, False: p.OFG_REC_CONFIRM}
    for record in closes:
        bad = current_bad if record.seq - seq < NEXT_SEQ else not current_bad
        if record.kind != wanted[bad]:
            wrong.append(f"seq {record.seq:#x}: kind {record.kind}, expected {wanted[bad]}")

    # records of the current frame behind the next frame's trigger wait for its status
    next_end = tb.timings[following[0].stamp].end_cycle
    passed = False
    for trigger in triggers:
        if trigger is following[0]:
            passed = True
        elif passed and trigger in current:
            close = next((record for record in closes if record.key == trigger.key), None)
            if close is not None and close.valid_cycle <= next_end:
                wrong.append(f"seq {trigger.seq:#x}: closing record at cycle "
                             f"{close.valid_cycle}, next frame ends at {next_end}")
    return wrong, crossed


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_cross_frame_trigger_order(dut):
    """Late messages at the end of one frame and an early decision in the next
    frame, which starts 0 or 4 idles after it. The early trigger leaves ahead
    of the current frame's last trigger, and the current frame's confirm or
    cancel records behind it wait for the next frame's status (Interface
    Specification, section 7.4). The frames take opposite FCS results."""
    tb = Testbench(dut, seed=9101, watchdog=80_000)
    tb.model.feed.header_length = HEADER_BYTES
    await tb.start()
    profile = cross_profile()
    await engine_light(tb, profile, [CROSS_KEY])
    await first_switch(tb, profile, [CROSS_KEY])
    wrong = []
    reached = []
    seq = 0x100
    price = 1

    for lengths, idles, current_bad in CROSS_RUNS:
        bodies = []
        for length in lengths:
            bodies.append(cross_body(tb, profile, LATE_CODES[length], length, price & 0xFF))
            price += 1
        following = [cross_body(tb, profile, EARLY_CODE, EARLY_BODY, 0)
                     for _ in range(NEXT_MESSAGES)]
        current_frame = with_fcs(udp_frame(build_payload(seq, bodies, tb.model.feed),
                                           tb.model.rx), corrupt=current_bad)
        next_frame = with_fcs(udp_frame(build_payload(seq + NEXT_SEQ, following, tb.model.feed),
                                        tb.model.rx), corrupt=not current_bad)
        first_record = len(tb.records)
        tb.pending += [PendingFrame(current_frame), PendingFrame(next_frame)]
        tb.xgmii.send_nowait(back_to_back(current_frame, next_frame, idles))
        await tb.drain(200)

        records = tb.records[first_record:]
        problems, crossed = check_cross_order(tb, records, seq, current_bad)
        label = f"bodies {lengths}, {idles} idles"
        wrong += [f"{label}: {problem}" for problem in problems]
        if crossed:
            reached.append(label)
        tb.log.info("%s: %s", label, ", ".join(
            f"{KIND_LETTERS[record.kind]}{record.seq - seq:#x}@{record.valid_cycle}"
            for record in records))
        seq += 0x100

    tb.log.info("next-frame trigger ahead of the current frame's last: %s", reached)
    if not reached:
        wrong.append("no run sent a trigger of the next frame ahead of the current frame's last")
    assert not wrong, f"{len(wrong)} record order rules broken: {wrong}"
    await tb.finish()


# ============================================================================
# Canary word behind a BAD_OPCODE word
# ============================================================================
BAD_OPCODE       = 0x7F
CANARY_BANK      = 1
CANARY_VECTORS   = 6
CANARY_OFFSET    = 3
ENTRY_SEARCH     = range(1, 7)
BAD_SWEEP        = range(-2, 3)
READ_AFTER       = (1, 2)
SETTLE           = 200
SPARE_DESCRIPTOR = p.OFG_REG_DESC0 + 4 * 7


async def leads(tb, ports):
    """Cycles from the start of a hand-driven write to its BVALID, and of a
    hand-driven read to its address handshake."""
    await RisingEdge(tb.dut.clk)
    begin = tb.cycle
    await raw_write(tb, SPARE_DESCRIPTOR, 0)
    write_lead = ports.bvalid_rises[-1] - begin
    await RisingEdge(tb.dut.clk)
    begin = tb.cycle
    await raw_read(tb, p.OFG_REG_STATUS_CNT)
    return write_lead, ports.address_reads[-1] - begin


async def at_cycle(tb, cycle, what):
    if tb.cycle > cycle:
        raise AssertionError(f"{what} wanted from cycle {cycle}, now {tb.cycle}")
    while tb.cycle < cycle:
        await RisingEdge(tb.dut.clk)


async def bad_doorbell(tb, ports, rise, write_lead, tag):
    await at_cycle(tb, rise - write_lead, "BAD_OPCODE doorbell")
    response = await raw_write(tb, p.OFG_REG_DOORBELL, 1)
    tb.rung.append((tag, BAD_OPCODE, response))
    return ports.bvalid_rises[-1]


async def count_read(tb, ports, edge, read_lead):
    await at_cycle(tb, edge - read_lead, "STATUS_CNT read")
    count, _resp = await raw_read(tb, p.OFG_REG_STATUS_CNT)
    return count, ports.address_reads[-1]


async def words_in_order(tb, tags, cycles=4000):
    """Tags in the order their words leave the status FIFO."""
    order = []
    start = tb.cycle
    while len(order) < len(tags):
        if tb.cycle - start > cycles:
            raise AssertionError(f"status words of tags {tags}: only {order} within {cycles} "
                                 "cycles")
        status = await tb.poll_status()
        if status.valid and status.tag in tags:
            order.append(status.tag)
    return order


async def canary_against_bad(tb, ports, vectors, timing, bad_at=None, read_at=None):
    """One canary on bank 1, with a BAD_OPCODE doorbell whose BVALID rises at
    canary BVALID + bad_at and a STATUS_CNT read with its handshake at canary
    BVALID + read_at. Returns the cycles of both, the count read, and the
    word order with the two words checked."""
    write_lead, read_lead = timing
    await ClockCycles(tb.dut.clk, SETTLE)
    canary = canary_command(tb, CANARY_BANK, vectors)
    await stage(tb, descriptor(canary))
    response = await tb.write(p.OFG_REG_DOORBELL, 1)
    tb.rung.append((canary.tag, canary.op, response))
    rung = ports.bvalid_rises[-1]
    tags = [canary.tag]

    tasks = []
    if bad_at is not None:
        bad_tag = tb.next_tag()
        tags.append(bad_tag)
        await tb.write(p.OFG_REG_DESC0, BAD_OPCODE | bad_tag << p.OFG_CMD_TAG_LSB)
        tasks.append(cocotb.start_soon(bad_doorbell(tb, ports, rung + bad_at, write_lead,
                                                    bad_tag)))
    if read_at is not None:
        tasks.append(cocotb.start_soon(count_read(tb, ports, rung + read_at, read_lead)))
    results = [await task for task in tasks]
    bad_rise = results[0] - rung if bad_at is not None else None
    count, read_edge = results[-1] if read_at is not None else (None, None)
    read_edge = None if read_edge is None else read_edge - rung

    await ClockCycles(tb.dut.clk, 20)
    order = await words_in_order(tb, tags)
    wanted = {canary.tag: (p.OFG_OP_MDL_CANARY, p.OFG_ST_OK, 0)}
    if bad_at is not None:
        wanted[bad_tag] = (BAD_OPCODE & 0xF, p.OFG_ST_BAD_OPCODE, BAD_OPCODE)
    for tag, fields in wanted.items():
        status = tb.statuses.pop(tag)
        if (status.op, status.code, status.detail) != fields:
            tb.board.error(f"tag {tag}: (op, code, detail) "
                           f"{(status.op, status.code, status.detail)}, expected {fields}")
    names = ["canary" if tag == canary.tag else "BAD_OPCODE" for tag in order]
    return bad_rise, read_edge, count, names


async def canary_entry(tb, ports, vectors, timing, last):
    """Edge at which the canary word enters an empty FIFO, counted from the
    canary's BVALID, from STATUS_CNT reads swept across it."""
    seen = {}
    for offset in ENTRY_SEARCH:
        _rise, edge, count, _names = await canary_against_bad(tb, ports, vectors, timing,
                                                              read_at=last + offset)
        seen[edge] = count
    tb.log.info("STATUS_CNT by read edge after the canary BVALID: %s", seen)
    found = sorted(edge for edge, count in seen.items() if count)
    empty = sorted(edge for edge, count in seen.items() if not count)
    if not found or not empty or max(empty) > min(found):
        raise AssertionError(f"canary word entry not bracketed by the reads {seen}")
    return min(found) - 1


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_canary_word_behind_bad_opcode(dut):
    """The last comparison c of a passing canary is found by the stop sweep,
    and STATUS_CNT reads give the edge of its word, which must be c + 3. A
    BAD_OPCODE doorbell is then swept so that its word enters two edges
    before to two edges after that one. Where both would enter together, the
    BAD_OPCODE word goes first and the canary word moves to c + 4
    (Interface Specification, sections 9.1 and 11.4). Each point is run with
    a STATUS_CNT read one and two edges after the canary edge."""
    tb = Testbench(dut, seed=9102, watchdog=200_000)
    await tb.start()
    ports = Ports(tb)
    _first, second, _third = await serve(tb, 9102)
    vectors = vectors_for(tb, second, CANARY_VECTORS)
    last = await last_comparison(tb, ports, vectors)
    timing = await leads(tb, ports)
    tb.log.info("last comparison at canary BVALID + %d; write lead %d, read lead %d", last,
                *timing)
    wrong = []

    entry = await canary_entry(tb, ports, vectors, timing, last)
    tb.log.info("canary word enters at canary BVALID + %d", entry)
    if entry != last + CANARY_OFFSET:
        wrong.append(f"canary word enters at c + {entry - last}, expected c + {CANARY_OFFSET}")

    # BAD_OPCODE enters at D + 1, the first cycle its BVALID is seen high
    coincident = set()
    for step in BAD_SWEEP:
        for after in READ_AFTER:
            rise, edge, count, names = await canary_against_bad(
                tb, ports, vectors, timing, bad_at=entry + step, read_at=entry + after)
            canary_at = entry + 1 if rise == entry else entry
            wanted_count = int(rise < edge) + int(canary_at < edge)
            wanted_names = (["BAD_OPCODE", "canary"] if rise <= entry
                            else ["canary", "BAD_OPCODE"])
            tb.log.info("BAD_OPCODE word at c + %d, read at c + %d: STATUS_CNT %d, order %s",
                        rise - last, edge - last, count, names)
            if rise == entry:
                coincident.add(edge - entry)
            if (count, names) != (wanted_count, wanted_names):
                wrong.append(f"BAD_OPCODE word at c + {rise - last}, read at c + "
                              f"{edge - last}: STATUS_CNT {count}, order {names}, expected "
                              f"{wanted_count} and {wanted_names}")

    if coincident != set(READ_AFTER):
        wrong.append(f"BAD_OPCODE word met the canary word with reads at entry + "
                     f"{sorted(coincident)} only")
    assert not wrong, f"{len(wrong)} canary word rules broken: {wrong}"
    await finish(tb)
