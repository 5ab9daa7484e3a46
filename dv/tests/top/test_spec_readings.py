# ============================================================================
# test_spec_readings.py
# Register merges, load codes, opcodes and refusal timing
# ============================================================================

import random
import struct

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from ofgmodel import host
from ofgmodel import params as p
from ofgmodel.canary import VECTOR_BYTES, vector_memory
from ofgmodel.ensemble import Ensemble, Tree, random_ensemble
from ofgmodel.feed import Quote, build_body, build_payload
from ofgmodel.frames import PREAMBLE, truncated, udp_frame, with_fcs
from ofgmodel.image import build_image, load_code
from ofgmodel.profile import ROLE_PRICE, MessageType, constant_entry, field_entry
from ofgmodel.profiles import all_buy_profile
from ofgtb import Testbench
from tbx_host import SlowReads, engine_light, first_switch, open_groups
from tbx_profiles import key_entry, make_profile, tiny_types
from test_canary_stop import vectors_for
from test_log import LogHost
from test_spec_admission import CycleProbe
from test_spec_audit_output import strobed_write

OKAY, SLVERR = 0, 2
STAMP_MASK = (1 << 39) - 1
CYCLE_MASK = 0xFFFF_FFFF
TRIGGER, CANCEL = p.OFG_REC_TRIGGER, p.OFG_REC_CANCEL

# ----------------------------------------------------------------------------
# Codes as the specification numbers them
# ----------------------------------------------------------------------------
ST_OK          = 0x00
ST_BAD_OPCODE  = 0x02
ST_BAD_ARG     = 0x03
ST_UNSUPPORTED = 0x04
LD_LENGTH      = 0x11
LD_TEMPLATE    = 0x15
LD_LEAVES      = 0x19
NOT_CLEAN      = 0x20
NO_PREVIOUS    = 0x30
NOT_MAPPED     = 0x41
REG_ARG        = 0x50

REG_FEED          = 0x0200
REG_LOG_SIZE      = 0x0310
REG_LOG_RD_INDEX  = 0x0318
REG_STATUS_CNT    = 0x012C
LEAVES_AT         = 0x3480
TEMPLATE_AT       = 0x0480


def template_word(type_index, entry):
    return TEMPLATE_AT + 128 * type_index + 4 * entry


def leaf_offset(group, index):
    return LEAVES_AT + 8 * (128 * group + index)


def patched(image, offset, form, change):
    data = bytearray(image)
    (word,) = struct.unpack_from(form, data, offset)
    struct.pack_into(form, data, offset, change(word))
    return bytes(data)


# ============================================================================
# FEED with a partial wstrb
# ============================================================================
@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_feed_type_offset_check_on_merged_value(dut):
    """The type_off check applies to the value FEED would hold after the
    write. A type_off above 15 in a byte that is not strobed is not written
    and does not refuse the strobed bytes, and one in a strobed byte refuses
    the whole write."""
    tb = Testbench(dut, seed=9501, watchdog=40_000)
    await tb.start()
    wrong = []

    # wdata, wstrb, response, FEED afterwards
    cases = [
        (0x2002_0410, 0b0111, OKAY,   0x0002_0410),
        (0x2A00_0000, 0b0000, OKAY,   0x0002_0410),
        (0x1F03_0011, 0b1001, SLVERR, 0x0002_0410),
        (0x1005_0C00, 0b1010, SLVERR, 0x0002_0410),
        (0x0F00_0000, 0b1000, OKAY,   0x0F02_0410),
        (0x8003_0214, 0b0111, OKAY,   0x0F03_0214),
    ]
    await tb.write(REG_FEED, 0x0001_0308)
    for wdata, strobe, response, after in cases:
        seen_response = await strobed_write(tb, REG_FEED, wdata, strobe)
        seen, _resp = await tb.read(REG_FEED)
        if (seen_response, seen) != (response, after):
            wrong.append(f"FEED write {wdata:#010x} wstrb {strobe:04b}: resp {seen_response}, "
                         f"FEED {seen:#010x}, expected resp {response}, FEED {after:#010x}")

    await tb.write(REG_FEED, host.feed_register(tb.model.feed))
    assert not wrong, f"{len(wrong)} FEED writes wrong: {wrong}"
    await tb.finish()


# ============================================================================
# LOG_RD_INDEX with a partial wstrb
# ============================================================================
@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_log_read_index_check_on_merged_value(dut):
    """The range check of LOG_RD_INDEX applies to bits 23:0 of the merged
    value. On a 16-slot ring, 0x105 with wstrb 0001 writes 5."""
    tb = Testbench(dut, seed=9502, watchdog=40_000)
    await tb.start()
    wrong = []
    await tb.write(REG_LOG_SIZE, 16)

    # wdata, wstrb, response, LOG_RD_INDEX afterwards
    cases = [
        (0x0000_0105, 0b0001, OKAY,   0x05),
        (0x0000_0A0C, 0b0010, SLVERR, 0x05),
        (0x0000_000C, 0b0010, OKAY,   0x05),
        (0x0012_0009, 0b0101, SLVERR, 0x05),
        (0xFF00_010E, 0b1001, OKAY,   0x0E),
        (0x0000_0010, 0b0001, SLVERR, 0x0E),
        (0x0000_0003, 0b0000, OKAY,   0x0E),
    ]
    for wdata, strobe, response, after in cases:
        seen_response = await strobed_write(tb, REG_LOG_RD_INDEX, wdata, strobe)
        seen, _resp = await tb.read(REG_LOG_RD_INDEX)
        if (seen_response, seen) != (response, after):
            wrong.append(f"LOG_RD_INDEX write {wdata:#010x} wstrb {strobe:04b}: resp "
                         f"{seen_response}, index {seen:#x}, expected resp {response}, "
                         f"index {after:#x}")

    await tb.write(REG_LOG_SIZE, 0)
    assert not wrong, f"{len(wrong)} LOG_RD_INDEX writes wrong: {wrong}"
    await tb.finish()


# ============================================================================
# Leaf bits 63:48
# ============================================================================
@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_leaf_reserved_bits_load_code(dut):
    """A leaf word with any of bits 63:48 set, and every other check met,
    fails the load with 0x19."""
    tb = Testbench(dut, seed=9503, watchdog=100_000)
    await tb.start()
    profile = all_buy_profile(1, seed=9503)
    image, _placement = build_image(profile)
    wrong = []

    for group, index, bit in ((5, 10, 48), (15, 127, 55), (0, 64, 63)):
        bad = patched(image, leaf_offset(group, index), "<Q", lambda word: word | 1 << bit)
        model_code = load_code(bad)
        status = await tb.load(1, image=bad)
        if (model_code, status.code) != (LD_LEAVES, LD_LEAVES):
            wrong.append(f"leaf ({group}, {index}) bit {bit}: model {model_code:#04x}, "
                         f"block {status.code:#04x}, expected {LD_LEAVES:#04x}")

    assert not wrong, f"{len(wrong)} leaf loads wrong: {wrong}"
    await tb.finish()


# ============================================================================
# One feature id twice in a template
# ============================================================================
@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_feature_twice_load_code(dut):
    """A template that lands one feature id from two entries fails the load
    with 0x15, for two landing fields and for a field and a derived entry.
    A field with land 0 may share an id with a landing entry."""
    tb = Testbench(dut, seed=9504, watchdog=100_000)
    await tb.start()
    profile = all_buy_profile(2, seed=9504)
    image, _placement = build_image(profile)
    entries = profile.types[0].entries
    landing = [index for index, entry in enumerate(entries) if entry.kind == 1 and entry.land]
    derived = [index for index, entry in enumerate(entries) if entry.kind == 2]
    silent = [index for index, entry in enumerate(entries) if entry.kind == 1 and not entry.land]
    assert len(landing) >= 2 and derived and silent, f"setup: template 0 holds {entries}"

    def with_feature(data, index, feature):
        return patched(data, template_word(0, index), "<I",
                       lambda word: (word & ~(0x3F << 24)) | (feature << 24))

    first = entries[landing[0]].feature
    cases = [
        ("two landing fields", with_feature(image, landing[1], first), LD_TEMPLATE),
        ("field and derived", with_feature(image, derived[0], first), LD_TEMPLATE),
        ("land 0 field", with_feature(image, silent[0], first), ST_OK),
    ]
    wrong = []
    for name, data, code in cases:
        model_code = load_code(data)
        status = await tb.load(1, image=data)
        if (model_code, status.code) != (code, code):
            wrong.append(f"{name}: model {model_code:#04x}, block {status.code:#04x}, "
                         f"expected {code:#04x}")

    assert not wrong, f"{len(wrong)} template loads wrong: {wrong}"
    await tb.finish()


# ============================================================================
# No opcode answers UNSUPPORTED
# ============================================================================
def spec_code(op, ones):
    """Status code of each implemented opcode on an empty engine, from the
    refusal tables. ones marks descriptors with every word all ones."""
    if ones:
        return {1: LD_LENGTH, 2: ST_BAD_ARG, 3: NOT_CLEAN, 4: NO_PREVIOUS, 5: ST_OK,
                6: ST_OK, 7: REG_ARG}[op]
    return {1: LD_LENGTH, 2: NOT_CLEAN, 3: NOT_CLEAN, 4: NO_PREVIOUS, 5: ST_OK,
            6: NOT_MAPPED, 7: ST_OK}[op]


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_no_opcode_answers_unsupported(dut):
    """Every opcode byte from 0 to 255 is rung once with a plain descriptor,
    and 1 to 7 again with every descriptor bit set. Opcodes 1 to 9 are all
    implemented, so no status word carries UNSUPPORTED, and every other
    opcode answers BAD_OPCODE."""
    tb = Testbench(dut, seed=9505, watchdog=400_000)
    await tb.start()
    await ClockCycles(dut.clk, 4200)
    wrong = []
    plain = {
        1: lambda tag: host.mdl_load(tag, 1, 0x1000, 100, 0),
        2: lambda tag: host.mdl_canary(tag, 1, 0x2000, 1),
        3: lambda tag: host.mdl_commit(tag, 1, force=True),
        4: lambda tag: host.mdl_rollback(tag),
        5: lambda tag: host.inst_map(tag, 0x00E5_0001, 7, 3),
        6: lambda tag: host.inst_unmap(tag, 0x00E5_0002),
        7: lambda tag: host.reg_set(tag, 3, 4, 1, 2),
    }

    async def ring(words, op, code, detail=None):
        tag = words[0] >> 8 & 0xFF
        await tb.doorbell(words)
        status = await tb.wait_status(tag)
        seen = (status.op, status.code) + (() if detail is None else (status.detail,))
        wanted = (op & 0xF, code) + (() if detail is None else (detail,))
        if status.code == ST_UNSUPPORTED or seen != wanted:
            wrong.append(f"opcode {op}: (op, code, detail) {seen}, expected {wanted}")

    for op in range(256):
        tag = op
        if op in plain:
            await ring(plain[op](tag), op, spec_code(op, False))
        elif op in (8, 9):
            await tb.doorbell([op | tag << 8] + [0] * 7)
        else:
            await ring([op | tag << 8] + [0] * 7, op, ST_BAD_OPCODE, op)

    for op in plain:
        tag = 0x80 | op
        words = [0xFFFF_0000 | tag << 8 | op] + [0xFFFF_FFFF] * 7
        await ring(words, op, spec_code(op, True))
    for op in (8, 9):
        await tb.doorbell([0xFFFF_0000 | (0x80 | op) << 8 | op] + [0xFFFF_FFFF] * 7)

    # halt and resume leave no word behind
    await ClockCycles(dut.clk, 20)
    count, _resp = await tb.read(REG_STATUS_CNT)
    if count:
        wrong.append(f"STATUS_CNT {count} after eng_halt and eng_resume")
    assert not wrong, f"{len(wrong)} status words wrong: {wrong}"


# ============================================================================
# Refused messages are decided at their type byte
# ============================================================================
REFUSE_KEYS = [0x00D5_0000 + index for index in range(4)]
REFUSE_LONG = 600
REFUSE_PRESENT = 400
REFUSE_CLAIMED = 1000
REFUSE_PRICE_AT = 700
UNUSED_CODE = 0x7C
RESET_WALK = 4096

# cycles from the framer taking the type byte's data item to the decision
# (Interface Specification, section 6.3)
LAG_NO_MODEL = 5
LAG_UNKNOWN  = 5
LAG_REFUSED  = 7


def refusal_profile(seed):
    """Type 0 is tiny, type 1 adds a price at byte 700, and type 2 fills
    its template to 32 entries with the price at byte 700 last."""
    plain = tiny_types(code=0x61)
    far = tiny_types(code=0x62)
    far = MessageType(far.code, far.entries + [field_entry(REFUSE_PRICE_AT, 8, land=False,
                                                           role=ROLE_PRICE)])
    full = tiny_types(code=0x63)
    padding = [field_entry(10 + index, 1, land=False) for index in range(31 - len(full.entries))]
    full = MessageType(full.code, full.entries + padding
                       + [field_entry(REFUSE_PRICE_AT, 8, land=False, role=ROLE_PRICE)])
    return make_profile(random_ensemble(3, seed, [0, 1, 2, 3]), [plain, far, full])


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_refusal_decided_at_type_byte(dut):
    """A message without an active bank or of unknown type is decided none
    five cycles after the framer takes the data item that holds its type
    byte, and one refused by a length check seven cycles after, in both
    start lanes, also when the failing entry is the 32nd of its template."""
    tb = Testbench(dut, seed=9506, watchdog=300_000)
    probe = CycleProbe(tb)
    await tb.start()
    log = LogHost(tb, 0x7_7000_0000, 64)
    await log.start()

    # Record cycles are placed from the address handshake of a CYCLE_LO read.
    # LogHost.cycle_offset is taken when the read returns, a cycle later.
    edge_of = await probe.calibrate()

    profile = refusal_profile(9506)
    assert len(profile.types[2].entries) == 32, "setup: template 2"
    feed = tb.model.feed
    seq = 0x9600
    cases = {}

    def send(case, body, lane4, lag, length=None):
        nonlocal seq
        payload = build_payload(seq, [body], feed, lengths=[length])
        tb.send(with_fcs(udp_frame(payload, tb.model.rx)), lane4=lane4, note=case)
        cases[seq] = (case, lag)
        seq += 1

    def long_body(key, message_type, length=REFUSE_LONG):
        return tb.bodies(profile, [key], length=length, types=[message_type])[0]

    await ClockCycles(dut.clk, max(0, RESET_WALK + 64 - tb.cycle))
    for lane4 in (False, True):
        send("no model", long_body(REFUSE_KEYS[0], 0), lane4, LAG_NO_MODEL)
        await tb.drain(100)
    await engine_light(tb, profile, REFUSE_KEYS)
    await first_switch(tb, profile, REFUSE_KEYS)

    for lane4 in (False, True):
        unknown = bytearray(long_body(REFUSE_KEYS[0], 0))
        unknown[feed.type_offset] = UNUSED_CODE
        send("unknown", bytes(unknown), lane4, LAG_UNKNOWN)
        await tb.drain(100)
        send("field past length", long_body(REFUSE_KEYS[1], 1), lane4, LAG_REFUSED)
        await tb.drain(100)
        send("32nd entry past length", long_body(REFUSE_KEYS[3], 2), lane4, LAG_REFUSED)
        await tb.drain(100)
        send("length past payload", long_body(REFUSE_KEYS[2], 0, REFUSE_PRESENT), lane4,
             LAG_REFUSED, length=REFUSE_CLAIMED)
        await tb.drain(100)
    await tb.check_deferred()
    await log.collect()

    wrong = []
    records = {record.seq: record for record, _phase in log.records}
    messages = {message.seq: message for message in tb.board.order}
    for message_seq, (case, lag) in cases.items():
        record, message = records.get(message_seq), messages.get(message_seq)
        if record is None or message is None:
            wrong.append(f"{case}: record {record is not None}, message {message is not None}")
            continue

        # the item is taken in its unstalled cycle, one after its closing word
        result, timing = tb.board.frames[message.stamp & STAMP_MASK]
        item = (message.body_at + feed.type_offset) // 8
        closing = len(PREAMBLE) + result.payload_at + 8 * item + 7
        taken = timing.start_cycle + (timing.lane + closing) // 8 + 1
        decided = edge_of(record.cycle)
        tb.log.info("%s, lane %d: decided %d cycles after its type byte's item", case,
                    timing.lane, decided - taken)
        if record.decision != p.OFG_DEC_NONE or decided - taken != lag:
            wrong.append(f"{case}, lane {timing.lane}: decision {record.decision} taken "
                         f"{decided - taken} cycles after its type byte's item, expected {lag}")
    assert not wrong, f"{len(wrong)} refusals wrong: {wrong}"
    await tb.finish()


# ============================================================================
# A buy that waits for its lookup across its abort
# ============================================================================
WAIT_TYPE = 0x6B
LATE_TYPE = 0x6C
WAIT_KEY = 0x00F9_0001
WAIT_GROUP = 6
WAIT_CONSTANT = 5
WAIT_LATE = 6
WAIT_KEY_AT = 120
WAIT_LATE_AT = 190
WAIT_LAST_AT = 194
WAIT_BODY = 200
WAIT_KEPT = range(WAIT_KEY_AT + 4, WAIT_KEY_AT + 20)


def wait_profile(seed):
    """Early buy fixed by the starting bounds, so a message is decided at
    its first exit. Type 0 lands feature 5 as a constant and is decided
    long before its key at byte 120. Type 1 lands it from byte 194, so a
    cut after the key aborts it undecided and its log record gives the
    cycle of the abort."""
    rng = random.Random(seed)
    nodes = 1 << 7
    trees = []
    for index in range(16):
        feature = WAIT_CONSTANT if index == 0 else WAIT_LATE
        thresholds = [0] + [rng.randint(-100, 100) for _ in range(nodes - 1)]
        leaves = [rng.randint(-2000, 2000) for _ in range(nodes)]
        trees.append(Tree(7, [0] + [feature] * (nodes - 1), thresholds, leaves))
    late = field_entry(WAIT_LATE_AT, 2, feature=WAIT_LATE, signed=True)
    early = [constant_entry(40, WAIT_CONSTANT), key_entry(WAIT_KEY_AT), late]
    undecided = [key_entry(WAIT_KEY_AT), late,
                 field_entry(WAIT_LAST_AT, 2, feature=WAIT_CONSTANT, signed=True)]
    profile = make_profile(Ensemble(3, trees), [MessageType(WAIT_TYPE, early),
                                                MessageType(LATE_TYPE, undecided)])
    profile.early = True
    return profile


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_decided_buy_waits_for_lookup_across_abort(dut):
    """A buy taken at its first exit waits for its key near byte 120, and
    the frame is cut a few bytes after the key. A message of the same
    layout that is still undecided gives the abort cycle of each cut. The
    buy stands, so its trigger leaves and gets a cancel."""
    tb = Testbench(dut, seed=9507, watchdog=400_000)
    await tb.start()
    profile = wait_profile(9507)
    await tb.load(0, profile)
    await open_groups(tb, [WAIT_GROUP])
    await tb.inst_map(WAIT_KEY, 2, WAIT_GROUP)
    await tb.commit(0)
    log = LogHost(tb, 0x7_7100_0000, 256)
    await log.start()
    seq = 0x300

    async def send(message_type, kept=None):
        nonlocal seq
        body = build_body(tb.rng, profile, message_type, WAIT_BODY, Quote(WAIT_KEY),
                          tb.model.feed)
        whole = with_fcs(udp_frame(build_payload(seq, [body], tb.model.feed), tb.model.rx))
        seq += 1
        count = len(tb.frame_results)
        tb.send(whole if kept is None else truncated(whole, WAIT_BODY - kept))
        await tb.wait_until(lambda: len(tb.frame_results) > count, 3000, "frame start")
        await tb.drain(60)
        await log.collect()
        record = log.records[-1][0]
        timing = tb.board.frames[record_stamp(tb, record)][1]
        shown = [r for r in tb.records if r.seq == record.seq]
        return record, timing, shown

    def record_stamp(tb, record):
        return next(message.stamp & STAMP_MASK for message in tb.board.order
                    if message.seq == record.seq)

    await send(0)
    await tb.check_deferred()

    wrong = []
    outcomes = []
    for kept in WAIT_KEPT:
        record, timing, shown = await send(0, kept)
        late, late_timing, _shown = await send(1, kept)
        abort = (late.cycle - log.cycle_offset - late_timing.start_cycle) & CYCLE_MASK
        offer = shown[0].valid_cycle - 1 - timing.start_cycle if shown else None
        outcomes.append((kept, abort if late.abort and not late.decision else None, offer,
                         [r.kind for r in shown]))
        if record.decision != 1 or not record.abort or record.unmapped:
            wrong.append(f"{kept} body bytes kept: record {record}")
        elif [r.kind for r in shown] != [TRIGGER, CANCEL]:
            wrong.append(f"{kept} body bytes kept: mapped buy with ABORT, stream "
                         f"{[r.kind for r in shown]}, expected a trigger and its cancel")
    tb.log.info("(body bytes kept, abort, offer, stream) in cycles after /S/: %s", outcomes)
    assert not wrong, f"{len(wrong)} cut messages wrong: {wrong}"
    await tb.finish()


# ============================================================================
# m_axi_rready under loads, canaries and a canary stop
# ============================================================================
CANARY_SOURCE = 0x6_2000_0000


class ReadyWatch:
    """Cycles with m_axi_rready low while beats are owed, by phase."""

    def __init__(self, tb):
        self.tb = tb
        self.phase = "setup"
        self.owed_low = {}
        self.owed = 0
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.tb.dut
        owed = 0
        while True:
            await RisingEdge(dut.clk)
            if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value):
                owed += int(dut.m_axi_arlen.value) + 1
            ready = int(dut.m_axi_rready.value)
            if int(dut.m_axi_rvalid.value) and ready:
                owed -= 1
            if owed and not ready:
                self.owed_low[self.phase] = self.owed_low.get(self.phase, 0) + 1
            self.owed = owed


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_read_ready_in_loads_and_canaries(dut):
    """A load can hold m_axi_rready low while beats are owed, and every
    beat is still taken. A canary keeps m_axi_rready high while beats are
    owed, on slow host memory with frames arriving and when an urgent
    command stops it with reads in flight."""
    tb = Testbench(dut, seed=9508, watchdog=400_000)
    await tb.start()
    watch = ReadyWatch(tb)
    keys = [0x00FA_0000 + index for index in range(4)]
    live = all_buy_profile(0, seed=9508, derived_count=0)
    idle = all_buy_profile(2, seed=9509, derived_count=0)
    watch.phase = "idle load"
    await engine_light(tb, live, keys)
    await first_switch(tb, live, keys)
    seq = 0x1000

    # load under live frames
    watch.phase = "load under frames"
    image, _placement = build_image(idle)
    load_task = cocotb.start_soon(tb.load(1, image=image))
    for _ in range(6):
        tb.send(tb.datagram(seq, tb.bodies(live, keys)))
        seq += len(keys)
        await ClockCycles(dut.clk, 150)
    await load_task
    await tb.drain(100)

    # canary on slow memory with frames arriving
    watch.phase = "canary"
    vectors = vectors_for(tb, idle, 24)
    tb.ram.write(CANARY_SOURCE, vector_memory(vectors))
    slow = SlowReads(tb, CANARY_SOURCE, CANARY_SOURCE + VECTOR_BYTES * len(vectors), 40)
    tag = tb.next_tag()
    await tb.doorbell(host.mdl_canary(tag, 1, CANARY_SOURCE, len(vectors)))
    for _ in range(4):
        tb.send(tb.datagram(seq, tb.bodies(live, keys)))
        seq += len(keys)
        await ClockCycles(dut.clk, 120)
    status = await tb.wait_status(tag, cycles=60_000)
    await tb.drain(100)
    if status.code != ST_OK:
        tb.board.error(f"canary on slow memory: code {status.code:#04x}")

    # canary stopped by a forced commit with reads in flight
    watch.phase = "stopped canary"
    tag = tb.next_tag()
    await tb.doorbell(host.mdl_canary(tag, 1, CANARY_SOURCE, len(vectors)))
    await ClockCycles(dut.clk, 60)
    await tb.doorbell(host.mdl_commit(tb.next_tag(), 1, force=True))
    stopped = await tb.wait_status(tag, cycles=60_000)
    slow.remove()
    tb.log.info("stopped canary: code %#04x detail %d, reads %d", stopped.code, stopped.detail,
                slow.hits)
    await ClockCycles(dut.clk, 200)

    tb.log.info("cycles with m_axi_rready low and beats owed, by phase: %s", watch.owed_low)
    held = {phase: count for phase, count in watch.owed_low.items() if "canary" in phase}
    assert watch.owed == 0, f"{watch.owed} read beats never taken"
    assert not held, f"m_axi_rready low with beats owed during a canary: {held}"
