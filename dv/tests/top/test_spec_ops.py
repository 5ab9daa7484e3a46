# ============================================================================
# test_spec_ops.py
# Confirm, cancel, halt, interrupts and log ring corners
# ============================================================================

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from ofgmodel import host
from ofgmodel.log import LogRecord
from ofgmodel.profiles import all_buy_profile
from ofgtb import Testbench
from tbx_host import (WriteErrors, bit, counter_delta, engine_light, first_switch, read_counters,
                      stage)
from test_log import LogHost, check_records, mixed_datagram, mixed_engine

# ----------------------------------------------------------------------------
# Register map and field positions (Interface Specification, section 8)
# ----------------------------------------------------------------------------
IRQ_STATUS = 0x0010
IRQ_MASK = 0x0014
ENGINE = 0x0020
CYCLE_LO = 0x0028
DESC0 = 0x0100
DOORBELL = 0x0120
CREDIT = 0x0124
STATUS = 0x0128
STATUS_CNT = 0x012C
LOG_CTRL = 0x0300
LOG_STATUS = 0x0304
LOG_SIZE = 0x0310
LOG_WR_INDEX = 0x0314
LOG_RD_INDEX = 0x0318

CAUSE_STATUS, CAUSE_REFUSED, CAUSE_LOAD, CAUSE_CANARY = 0, 1, 2, 4
CAUSE_RING_FULL, CAUSE_WRITE_ERROR = 5, 6
ALL_CAUSES = 0x7F
CREDIT_REFUSED = 1 << 8
FULL_CREDIT = 16

LOG_BUSY, LOG_FULL, LOG_STOPPED = 1, 2, 4

KIND_LSB = 126
TRIGGER, CONFIRM, CANCEL = 1, 2, 3

TRIGGERS, HALTED, DISABLED, NO_GROUP, NO_GLOBAL, BUSY, TABLE_FULL, CANCELS = range(16, 24)
CONFIRMS = 33
LOG_WRITTEN, RING_FULL, FIFO_FULL, LOG_ERRORS = 34, 35, 36, 37
OUTCOMES = [TRIGGERS, HALTED, DISABLED, NO_GROUP, NO_GLOBAL, BUSY, TABLE_FULL, CANCELS,
            CONFIRMS]
LOG_COUNTERS = [LOG_WRITTEN, RING_FULL, FIFO_FULL, LOG_ERRORS]

OP_MDL_LOAD, OP_MDL_CANARY, OP_REG_SET = 1, 2, 7
LONG_BODY = 1000
RECORD_FIFO = 128
MASK32 = 0xFFFF_FFFF


def stream_kind(dut):
    value = dut.m_axis_tdata.value
    return int(value) >> KIND_LSB if value.is_resolvable else 0


def descriptor(op, tag, words=()):
    return [op | (tag & 0xFF) << 8] + list(words) + [0] * (7 - len(words))


def expect_counts(wrong, delta, what, **counts):
    """Exact counts of the named outcomes; every other suppression must be 0."""
    names = {"triggers": TRIGGERS, "halted": HALTED, "busy": BUSY, "cancels": CANCELS,
             "confirms": CONFIRMS}
    wanted = {index: 0 for index in (HALTED, DISABLED, NO_GROUP, NO_GLOBAL, BUSY, TABLE_FULL)}
    wanted.update({names[name]: value for name, value in counts.items()})
    seen = {index: delta[index] for index in wanted}
    if seen != wanted:
        wrong.append(f"{what}: counters {seen}, expected {wanted}")


def report(tb, wrong, what):
    for line in wrong:
        tb.log.error(line)
    assert not wrong, f"{len(wrong)} {what} faults, first: {wrong[0]}"


# ============================================================================
# Port monitor
# ============================================================================
class Watch:
    """BVALID rises, irq levels, AXI4-Lite reads and log bursts, by cycle.

    Created in the same step as the testbench, so its cycle numbers are the
    testbench's own. A level is recorded as sampled at the rising edge.
    """

    def __init__(self, tb):
        self.tb = tb
        self.cycle = 0
        self.bvalid_rises = []
        self.irq = []
        self.reads = []
        self.bursts = 0
        self.responses = []
        self._asked = []
        self._since = None
        cocotb.start_soon(self._run())

    def irq_at(self, cycle):
        return self.irq[cycle - 1] if 0 < cycle <= len(self.irq) else 0

    def first_irq(self, level, after):
        for cycle in range(after + 1, self.cycle + 1):
            if self.irq_at(cycle) == level:
                return cycle
        return None

    def last_read(self, address):
        return next(read for read in reversed(self.reads) if read[0] == address)

    async def _run(self):
        dut = self.tb.dut
        bvalid = 0
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            now = bit(dut.s_axil_bvalid)
            if now and not bvalid:
                self.bvalid_rises.append(self.cycle)
            bvalid = now
            self.irq.append(bit(dut.irq))
            if bit(dut.m_axi_awvalid) and bit(dut.m_axi_awready):
                self.bursts += 1
            if bit(dut.m_axi_bvalid) and bit(dut.m_axi_bready):
                self.responses.append((self.cycle, int(dut.m_axi_bresp.value)))
            if bit(dut.s_axil_rvalid) and bit(dut.s_axil_rready) and self._asked:
                address, since = self._asked.pop(0)
                self.reads.append((address, since, self.cycle, int(dut.s_axil_rdata.value)))
            if bit(dut.s_axil_arvalid):
                if self._since is None:
                    self._since = self.cycle
                if bit(dut.s_axil_arready):
                    self._asked.append((int(dut.s_axil_araddr.value), self._since))
                    self._since = None


async def timed_write(tb, watch, address, value):
    """Register write; returns the cycle in which its BVALID is first seen."""
    count = len(watch.bvalid_rises)
    await tb.write(address, value)
    return watch.bvalid_rises[count]


# ============================================================================
# Halt with a trigger waiting behind a held confirm
# ============================================================================
HOLD_KEYS = [0x0091_0000 + index for index in range(4)]


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_trigger_waiting_behind_held_confirm(dut):
    """tready is held low once two triggers of a long frame have left, so the
    first confirm is presented and held. A buy of the next frame then waits
    behind it and the buy after that is refused as output busy. First the
    waiting trigger's frame is bad and no halt comes, and the waiting trigger
    is presented in the cycle after the held confirm's handshake. Then the
    same again with eng_halt while the trigger waits: the presented confirm
    completes unchanged, the queued confirm becomes a cancel, and the waiting
    trigger is withdrawn, never presented and counted as halted. Last, a
    trigger held by tready past its good frame's end gets a cancel when the
    halt comes before its handshake."""
    tb = Testbench(dut, seed=5101, strict=False, watchdog=200_000)
    await tb.start()
    profile = all_buy_profile(3, seed=5101)
    await engine_light(tb, profile, HOLD_KEYS)
    await first_switch(tb, profile, HOLD_KEYS)
    wrong = []
    seq = 0x100

    async def round_trip(halt):
        nonlocal seq
        first_record = len(tb.records)
        base = seq
        if halt:
            await stage(tb, host.eng_halt(tb.next_tag()))
        before = await read_counters(tb, OUTCOMES)

        # two triggers leave, then tready falls before the frame ends
        tb.send(tb.datagram(seq, tb.bodies(profile, HOLD_KEYS[:2]) + [tb.unknown_body(LONG_BODY)]))
        seq += 3
        await tb.wait_until(lambda: len(tb.records) >= first_record + 2, 3000,
                            "two triggers of the long frame")
        tb.sink.pause = True
        await tb.wait_until(lambda: bit(dut.m_axis_tvalid) and stream_kind(dut) == CONFIRM,
                            4000, "first confirm presented")

        # two buys of the next frame: one waits, one finds the stage busy
        tb.send(tb.datagram(seq, tb.bodies(profile, HOLD_KEYS[2:4]), corrupt=not halt))
        seq += 2
        await tb.traffic_idle(80)
        if halt:
            tb.model.halt()
            await tb.write(DOORBELL, 1)
            tb.board.halted(tb.cycle)
            tb.send(tb.datagram(seq, tb.bodies(profile, HOLD_KEYS[:1])))
            seq += 1
            await tb.traffic_idle(80)
        tb.sink.pause = False
        await tb.drain(100)
        delta = counter_delta(before, await read_counters(tb, OUTCOMES))
        return base, tb.records[first_record:], delta

    def order_faults(what, records, base, closes):
        """Both triggers of the long frame, its first confirm, the waiting
        trigger, then the closes of the second and of the waiting trigger."""
        seen = [(record.kind, record.seq - base) for record in records]
        leading = [offset for kind, offset in seen[:2]]
        waiting = seen[3][1] if len(seen) > 3 else None
        wanted = None
        if sorted(leading) == [0, 1] and waiting in (3, 4):
            wanted = [(TRIGGER, leading[0]), (TRIGGER, leading[1]), (CONFIRM, leading[0]),
                      (TRIGGER, waiting), (closes[0], leading[1]), (closes[1], waiting)]
        if seen != wanted:
            return [f"{what}: records (kind, seq offset) {seen}, expected two triggers of "
                    f"offsets 0 and 1, the first one's confirm, the waiting trigger of offset 3 "
                    f"or 4, then kinds {closes} for the second and the waiting one"]
        if records[3].valid_cycle != records[2].ready_cycle + 1:
            return [f"{what}: waiting trigger presented in cycle {records[3].valid_cycle}, held "
                    f"confirm taken in {records[2].ready_cycle}"]
        return []

    def withdrawn_faults(what, records, base):
        """Both triggers of the long frame, its first confirm and the second
        one's cancel, with nothing for the withdrawn trigger."""
        seen = [(record.kind, record.seq - base) for record in records]
        leading = [offset for kind, offset in seen[:2]]
        wanted = None
        if sorted(leading) == [0, 1]:
            wanted = [(TRIGGER, leading[0]), (TRIGGER, leading[1]), (CONFIRM, leading[0]),
                      (CANCEL, leading[1])]
        if seen != wanted:
            return [f"{what}: records (kind, seq offset) {seen}, expected two triggers of "
                    f"offsets 0 and 1, the first one's confirm and the second one's cancel"]
        return []

    # no halt: the waiting trigger's own frame is bad
    base, records, delta = await round_trip(halt=False)
    wrong += order_faults("bad frame behind the held confirm", records, base, (CONFIRM, CANCEL))
    expect_counts(wrong, delta, "bad frame behind the held confirm", triggers=3, busy=1,
                  confirms=2, cancels=1)

    # eng_halt while the trigger waits, and one buy after the halt
    base, records, delta = await round_trip(halt=True)
    wrong += withdrawn_faults("halt while a trigger waits", records, base)
    expect_counts(wrong, delta, "halt while a trigger waits", triggers=2, busy=1, halted=2,
                  confirms=1, cancels=1)
    engine, _resp = await tb.read(ENGINE)
    if not engine & 1:
        wrong.append(f"ENGINE {engine:#x} without the halted bit")

    # admission reopens
    await tb.resume()
    before = await read_counters(tb, OUTCOMES)
    tb.send(tb.datagram(seq, tb.bodies(profile, HOLD_KEYS[:2])))
    await tb.drain(100)
    delta = counter_delta(before, await read_counters(tb, OUTCOMES))
    expect_counts(wrong, delta, "after eng_resume", triggers=2, confirms=2)
    seq += 2

    # a trigger held across its good frame's end, then eng_halt
    await stage(tb, host.eng_halt(tb.next_tag()))
    before = await read_counters(tb, OUTCOMES)
    first_record = len(tb.records)
    tb.sink.pause = True
    tb.send(tb.datagram(seq, tb.bodies(profile, HOLD_KEYS[:1])))
    await tb.wait_until(lambda: bit(dut.m_axis_tvalid), 3000, "held trigger presented")
    await tb.traffic_idle(60)
    tb.model.halt()
    await tb.write(DOORBELL, 1)
    tb.board.halted(tb.cycle)
    tb.sink.pause = False
    await tb.drain(100)
    delta = counter_delta(before, await read_counters(tb, OUTCOMES))
    seen = [(record.kind, record.seq - seq) for record in tb.records[first_record:]]
    if seen != [(TRIGGER, 0), (CANCEL, 0)]:
        wrong.append(f"trigger held across its frame end, then halt: records (kind, seq offset) "
                     f"{seen}, expected the trigger and its cancel")
    expect_counts(wrong, delta, "trigger held across its frame end, then halt", triggers=1,
                  cancels=1)
    await tb.resume()
    report(tb, wrong, "held-confirm")
    await tb.finish()


# ============================================================================
# Halt and resume inside one frame
# ============================================================================
SPAN_KEYS = [0x0092_0000 + index for index in range(6)]
SPAN_BODY = 48
SPAN_MESSAGES = 28
SPAN_LEAD = 6
SPAN_HALTED_CYCLES = 40
# An offer follows its decision within this many cycles when the key was
# looked up long before the decision, which every message here ensures.
OFFER_SLACK = 4
# the cycle field and the BVALID sample may differ by one in where they place an edge
EDGE_SLACK = 1


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_halt_and_resume_inside_frame(dut):
    """One long good frame of buys. eng_halt acts after six triggers have
    left, and eng_resume about fifty cycles later, both before the frame ends.
    Decisions are placed in time by the cycle field of their log records. A
    decision taken after the halt's BVALID edge and before the resume is not
    admitted, one taken well before the halt or after the resume is. The
    triggers that left before the halt get exactly one cancel, sent before
    the frame ends, and nothing at the frame end, and those after the resume
    get a confirm. Triggers of an
    earlier frame, already confirmed, get nothing more."""
    tb = Testbench(dut, seed=5102, strict=False, watchdog=250_000)
    watch = Watch(tb)
    await tb.start()
    profile = all_buy_profile(3, seed=5102, length=SPAN_BODY)
    await engine_light(tb, profile, SPAN_KEYS)
    await first_switch(tb, profile, SPAN_KEYS)
    ring = LogHost(tb, 0x7_9000_0000, 256)
    await ring.start()
    wrong = []

    # an earlier frame, confirmed in full
    seq = 0x200
    tb.send(tb.datagram(seq, tb.bodies(profile, SPAN_KEYS, length=SPAN_BODY)))
    seq += len(SPAN_KEYS)
    await tb.drain(100)
    await ring.collect()
    earlier = len(tb.records)

    # cycle count against the monitor's cycles
    value, _resp = await tb.read(CYCLE_LO)
    await ClockCycles(dut.clk, 2)
    _address, since, done, sampled = watch.last_read(CYCLE_LO)
    if sampled != value:
        wrong.append(f"setup: monitor read CYCLE_LO {sampled:#x}, master {value:#x}")

    # the long frame, halt after the lead triggers, resume later
    await stage(tb, host.eng_halt(tb.next_tag()))
    before = await read_counters(tb, OUTCOMES)
    first_message = len(tb.board.order)
    keys = [SPAN_KEYS[index % len(SPAN_KEYS)] for index in range(SPAN_MESSAGES)]
    tb.send(tb.datagram(seq, tb.bodies(profile, keys, length=SPAN_BODY)))
    span_seq = seq
    seq += SPAN_MESSAGES
    await tb.wait_until(lambda: len(tb.records) >= earlier + SPAN_LEAD, 4000, "lead triggers")
    tb.model.halt()
    halt_edge = await timed_write(tb, watch, DOORBELL, 1)
    tb.board.halted(halt_edge)
    await ClockCycles(dut.clk, SPAN_HALTED_CYCLES)
    # DESC1 to DESC7 still hold the zeros of eng_halt
    await tb.write(DESC0, host.eng_resume(tb.next_tag())[0])
    tb.model.resume()
    resume_edge = await timed_write(tb, watch, DOORBELL, 1)
    # the scoreboard allows its halt slack after this cycle, and a trigger
    # admitted in the first cycle after the resume is presented one later
    tb.board.resumed(resume_edge - 1)
    await tb.drain(100)
    delta = counter_delta(before, await read_counters(tb, OUTCOMES))
    await ring.collect()

    messages = [message for message in tb.board.order[first_message:]
                if message.seq - span_seq in range(SPAN_MESSAGES)]
    result, timing = tb.board.frames[messages[0].stamp & ((1 << 39) - 1)]
    if not (result.ok and timing.end_cycle > resume_edge + 8):
        wrong.append(f"setup: frame good {result.ok}, ends in cycle {timing.end_cycle}, resume "
                     f"BVALID in {resume_edge}")
    by_seq = {record.seq: record for record, _phase in ring.records}
    before_halt = after_resume = inside = 0
    for message in messages:
        record = by_seq.get(message.seq)
        if record is None or not message.candidate:
            wrong.append(f"setup: seq {message.seq:#x} candidate {message.candidate}, log record "
                         f"{record is not None}")
            continue
        earliest = (record.cycle - sampled + since) & MASK32
        latest = (record.cycle - sampled + done) & MASK32
        entry = tb.board.triggers.get(message.key)
        if latest + OFFER_SLACK < halt_edge:
            before_halt += 1
            if entry is None:
                wrong.append(f"seq {message.seq:#x} decided in cycles {earliest} to {latest}, "
                             f"before the halt at {halt_edge}, has no trigger")
            elif entry.closed is None or entry.closed.kind != CANCEL:
                wrong.append(f"seq {message.seq:#x} left before the halt and was closed by "
                             f"{entry.closed}")
        elif earliest > halt_edge + EDGE_SLACK and latest + OFFER_SLACK < resume_edge:
            inside += 1
            if entry is not None:
                wrong.append(f"seq {message.seq:#x} decided in cycles {earliest} to {latest}, "
                             f"between the halt at {halt_edge} and the resume at {resume_edge}, "
                             f"was admitted: {entry.trigger}")
        elif earliest > resume_edge + EDGE_SLACK:
            after_resume += 1
            if entry is None:
                wrong.append(f"seq {message.seq:#x} decided in cycles {earliest} to {latest}, "
                             f"after the resume at {resume_edge}, has no trigger")
            elif entry.closed is None or entry.closed.kind != CONFIRM:
                wrong.append(f"seq {message.seq:#x} admitted after the resume was closed by "
                             f"{entry.closed}")
    tb.log.info("halt BVALID %d, resume BVALID %d, frame end %d: %d decisions before the halt, "
                "%d while halted, %d after the resume, of %d", halt_edge, resume_edge,
                timing.end_cycle, before_halt, inside, after_resume, len(messages))
    if min(before_halt, inside, after_resume) == 0:
        wrong.append(f"setup: decisions before, inside and after the halt {before_halt}, "
                     f"{inside}, {after_resume}")

    # every trigger closed once, and the counts agree with the stream
    closes = {}
    for record in tb.records[earlier:]:
        if record.kind != TRIGGER:
            closes.setdefault(record.seq, []).append(record.kind)
    span_triggers = [entry for entry in tb.board.triggers.values()
                     if entry.trigger.seq - span_seq in range(SPAN_MESSAGES)]
    for entry in span_triggers:
        if len(closes.get(entry.trigger.seq, [])) != 1:
            wrong.append(f"seq {entry.trigger.seq:#x}: closed by {closes.get(entry.trigger.seq)}")
    stray = sorted(set(closes) - {entry.trigger.seq for entry in span_triggers})
    if stray:
        wrong.append(f"confirm or cancel records for seqs {[hex(value) for value in stray]} "
                     f"outside the long frame")
    cancelled = sum(1 for entry in span_triggers
                    if entry.closed is not None and entry.closed.kind == CANCEL)
    cancel_times = [entry.closed.valid_cycle for entry in span_triggers
                    if entry.closed is not None and entry.closed.kind == CANCEL]
    if cancel_times:
        tb.log.info("cancels of the triggers left before the halt presented in cycles %d to %d, "
                    "frame ends in cycle %d", min(cancel_times), max(cancel_times),
                    timing.end_cycle)
        if max(cancel_times) >= timing.end_cycle:
            wrong.append(f"cancels of the halt presented up to cycle {max(cancel_times)}, the "
                         f"frame ends in {timing.end_cycle}: they waited for the frame status")
    expect_counts(wrong, delta, "long frame", triggers=len(span_triggers),
                  halted=len(messages) - len(span_triggers), cancels=cancelled,
                  confirms=len(span_triggers) - cancelled)
    report(tb, wrong, "halt and resume")
    await tb.finish()


# ============================================================================
# irq against register writes, one flag in two registers, sticky causes
# ============================================================================
LOAD_SOURCE = 0x4_C000_0000
CANARY_SOURCE = 0x6_C000_0000
TRACE_CYCLES = 10


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_irq_edges_and_sticky_causes(dut):
    """irq is registered, so it moves exactly one cycle after the BVALID edge
    of the IRQ_MASK or IRQ_STATUS write that unmasks, masks or clears the
    last cause, and a clear of one of two unmasked causes leaves it high
    without a gap. The refused-doorbell flag stays set after the credits come
    back, CREDIT bits 4:0 ignore a write, and a write of 1 to CREDIT bit 8
    clears IRQ_STATUS bit 1 and drops irq. Cause 0 ignores W1C and follows
    the status FIFO, and a cause set while masked raises irq when unmasked."""
    tb = Testbench(dut, seed=5103, strict=False, watchdog=200_000)
    watch = Watch(tb)
    await tb.start()
    wrong = []

    async def status(expected, what):
        value, _resp = await tb.read(IRQ_STATUS)
        if value != expected:
            wrong.append(f"{what}: IRQ_STATUS {value:#x}, expected {expected:#x}")
        return value

    async def edge(what, address, value, level):
        """Write, then irq must be at its old level up to the BVALID cycle and
        at level from the cycle after it on."""
        old = watch.irq_at(watch.cycle)
        rise = await timed_write(tb, watch, address, value)
        await ClockCycles(dut.clk, TRACE_CYCLES)
        trace = [watch.irq_at(cycle) for cycle in range(rise - 2, rise + TRACE_CYCLES)]
        wanted = [old] * 3 + [level] * (TRACE_CYCLES - 1)
        if trace != wanted:
            wrong.append(f"{what}: irq {trace} from two cycles before BVALID, expected {wanted}")

    async def steady(what, address, value, level):
        start = watch.cycle
        await tb.write(address, value)
        await ClockCycles(dut.clk, TRACE_CYCLES)
        trace = [watch.irq_at(cycle) for cycle in range(start, watch.cycle + 1)]
        if any(sample != level for sample in trace):
            wrong.append(f"{what}: irq {trace}, expected {level} throughout")

    async def drain_status():
        for _ in range(FULL_CREDIT + 4):
            count, _resp = await tb.read(STATUS_CNT)
            if count == 0:
                return
            await tb.read(STATUS)
        wrong.append("status FIFO not emptied")

    await status(0, "after reset")

    # every credit held by unread status words, then a refused doorbell
    for index in range(FULL_CREDIT):
        await tb.doorbell(descriptor(OP_REG_SET, tb.next_tag(), [index, 4 | 1 << 8 | 2 << 16]))
    for _ in range(100):
        count, _resp = await tb.read(STATUS_CNT)
        if count == FULL_CREDIT:
            break
        await ClockCycles(dut.clk, 8)
    await status(1 << CAUSE_STATUS, "sixteen status words unread")
    await tb.doorbell(descriptor(OP_REG_SET, tb.next_tag(), [40, 4 | 1 << 8 | 2 << 16]))
    await ClockCycles(dut.clk, 6)
    await status(1 << CAUSE_STATUS | 1 << CAUSE_REFUSED, "refused doorbell")
    if watch.irq_at(watch.cycle):
        wrong.append("irq high with IRQ_MASK 0")

    # unmask, then the credits come back and the flag stays
    await edge("IRQ_MASK unmasks cause 1", IRQ_MASK, 1 << CAUSE_REFUSED, 1)
    start = watch.cycle
    await drain_status()
    await ClockCycles(dut.clk, 8)
    credit, _resp = await tb.read(CREDIT)
    if credit != FULL_CREDIT | CREDIT_REFUSED:
        wrong.append(f"CREDIT {credit:#x} with every credit back, expected "
                     f"{FULL_CREDIT | CREDIT_REFUSED:#x}")
    await status(1 << CAUSE_REFUSED, "credits back")
    if not all(watch.irq_at(cycle) for cycle in range(start, watch.cycle + 1)):
        wrong.append("irq fell while the status words were read with cause 1 still set")

    # CREDIT bits 4:0 and a write of 0 to bit 8 change nothing
    await steady("CREDIT written 0x1F", CREDIT, 0x1F, 1)
    credit, _resp = await tb.read(CREDIT)
    if credit != FULL_CREDIT | CREDIT_REFUSED:
        wrong.append(f"CREDIT {credit:#x} after a write of 0x1F")

    # the shared flag cleared through CREDIT
    await edge("CREDIT bit 8 cleared", CREDIT, CREDIT_REFUSED, 0)
    await status(0, "CREDIT bit 8 cleared")
    credit, _resp = await tb.read(CREDIT)
    if credit != FULL_CREDIT:
        wrong.append(f"CREDIT {credit:#x} after the W1C of bit 8")

    # cause 0 follows the FIFO and ignores W1C
    await steady("IRQ_MASK unmasks cause 0 with the FIFO empty", IRQ_MASK, 1 << CAUSE_STATUS, 0)
    await tb.doorbell(descriptor(OP_REG_SET, tb.next_tag(), [50, 4 | 1 << 8 | 2 << 16]))
    await tb.wait_until(lambda: watch.irq_at(watch.cycle), 400, "irq for a status word")
    await steady("W1C of cause 0", IRQ_STATUS, 1 << CAUSE_STATUS, 1)
    await status(1 << CAUSE_STATUS, "W1C of cause 0")
    await tb.read(STATUS)
    await ClockCycles(dut.clk, 8)
    _address, since, done, _value = watch.last_read(STATUS)
    fall = watch.first_irq(0, since)
    tb.log.info("STATUS read asked in cycle %d, answered in %d, irq low from %s", since, done,
                fall)
    if fall is None or fall > done + 2:
        wrong.append(f"irq low from cycle {fall} after the last status word was read in cycles "
                     f"{since} to {done}")
    await status(0, "status FIFO empty")

    # two unmasked causes: load done and canary done
    await tb.write(IRQ_MASK, 0)
    await tb.doorbell(descriptor(OP_MDL_LOAD, tb.next_tag(),
                                 [LOAD_SOURCE & MASK32, LOAD_SOURCE >> 32, 64, 0]))
    await tb.doorbell(descriptor(OP_MDL_CANARY, tb.next_tag(),
                                 [CANARY_SOURCE & MASK32, CANARY_SOURCE >> 32, 0]))
    for _ in range(200):
        count, _resp = await tb.read(STATUS_CNT)
        if count == 2:
            break
        await ClockCycles(dut.clk, 16)
    await drain_status()
    both = 1 << CAUSE_LOAD | 1 << CAUSE_CANARY
    await status(both, "load and canary done")
    await edge("IRQ_MASK unmasks causes 2 and 4", IRQ_MASK, both, 1)
    await steady("W1C of cause 2 with cause 4 set", IRQ_STATUS, 1 << CAUSE_LOAD, 1)
    await steady("W1C of clear cause 2", IRQ_STATUS, 1 << CAUSE_LOAD, 1)
    await edge("IRQ_MASK masks cause 4", IRQ_MASK, 1 << CAUSE_LOAD, 0)
    await edge("IRQ_MASK unmasks cause 4", IRQ_MASK, 1 << CAUSE_CANARY, 1)
    await edge("W1C of every cause", IRQ_STATUS, ALL_CAUSES, 0)
    await status(0, "every cause cleared")

    # set while masked, raised when unmasked
    await tb.write(IRQ_MASK, 0)
    await tb.doorbell(descriptor(OP_MDL_CANARY, tb.next_tag(),
                                 [CANARY_SOURCE & MASK32, CANARY_SOURCE >> 32, 0]))
    for _ in range(100):
        count, _resp = await tb.read(STATUS_CNT)
        if count:
            break
        await ClockCycles(dut.clk, 8)
    await drain_status()
    await status(1 << CAUSE_CANARY, "canary done while masked")
    await edge("IRQ_MASK unmasks a cause set while masked", IRQ_MASK, ALL_CAUSES, 1)
    await edge("W1C of cause 4", IRQ_STATUS, 1 << CAUSE_CANARY, 0)
    await tb.write(IRQ_MASK, 0)
    report(tb, wrong, "interrupt")
    await tb.finish()


# ============================================================================
# Log ring: slots claimed at the FIFO, ring full ahead of FIFO full
# ============================================================================
CLAIM_BASE = 0x7_A000_0000


async def logging_off(tb):
    await tb.write(LOG_CTRL, 0)
    for _ in range(200):
        status, _resp = await tb.read(LOG_STATUS)
        if not status & LOG_BUSY:
            return
        await ClockCycles(tb.dut.clk, 16)
    raise AssertionError(f"LOG_STATUS {status:#x} still busy with logging off")


async def wait_idle(tb, cycles=4000):
    for _ in range(cycles // 16):
        status, _resp = await tb.read(LOG_STATUS)
        if not status & LOG_BUSY:
            return status
        await ClockCycles(tb.dut.clk, 16)
    return status


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_log_slot_claim_and_drop_order(dut):
    """With the write data channel held, records claim their slots as they
    enter the FIFO: a ring of four shows full after three records while
    LOG_WR_INDEX is still 0, and two more are dropped as ring full. After
    the host frees slots in the middle of the ring, records wrap with the
    phase inverted and the last free slot is never used. A ring of 129 slots
    with 140 records held drops all twelve behind the first 128 as ring full,
    none as FIFO full, and a ring of 256 keeps at least 128 of them and
    counts the rest as FIFO full. A ring of two holds one record and a ring of zero
    drops every record. Causes 5 and 6 stay set once the ring is free again
    or logging is enabled again. Error responses held until sixty records
    are released, and one failing burst with ten records queued behind a
    held address channel, leave the write index where it was. The counters
    of the records discarded then are logged, not checked."""
    tb = Testbench(dut, seed=5104, watchdog=400_000)
    watch = Watch(tb)
    await tb.start()
    profile = await mixed_engine(tb, 5104)
    wrong = []
    seq = 0x400

    async def batch(count):
        nonlocal seq
        first = len(tb.board.order)
        tb.send(mixed_datagram(tb, profile, seq, count))
        seq += count
        await tb.drain(100)
        return tb.board.order[first:]

    async def ring_state(what, written, full, busy, delta, before):
        index, _resp = await tb.read(LOG_WR_INDEX)
        status, _resp = await tb.read(LOG_STATUS)
        seen = counter_delta(before, await read_counters(tb, LOG_COUNTERS))
        got = (index, bool(status & LOG_FULL), bool(status & LOG_BUSY), seen)
        wanted = (written, full, busy, {**{index: 0 for index in LOG_COUNTERS}, **delta})
        if got != wanted:
            wrong.append(f"{what}: (LOG_WR_INDEX, full, busy, counters) {got}, expected "
                         f"{wanted}")

    async def cause(number):
        value, _resp = await tb.read(IRQ_STATUS)
        return value >> number & 1

    # four slots, data held: three claimed, two dropped as ring full
    ring = LogHost(tb, CLAIM_BASE, 4)
    await ring.start()
    await tb.write(IRQ_STATUS, ALL_CAUSES)
    before = await read_counters(tb, LOG_COUNTERS)
    tb.ram.write_if.w_channel.pause = True
    held = await batch(5)
    await ring_state("ring of 4 with W held", 0, True, True, {RING_FULL: 2}, before)
    if not await cause(CAUSE_RING_FULL):
        wrong.append("cause 5 not set by the ring-full drops")
    tb.ram.write_if.w_channel.pause = False
    await wait_idle(tb)
    await ring_state("ring of 4 after W", 3, True, False, {RING_FULL: 2, LOG_WRITTEN: 3},
                     before)

    # slots freed in the middle, then a wrap
    await ring.collect()
    status, _resp = await tb.read(LOG_STATUS)
    if status & LOG_FULL:
        wrong.append(f"LOG_STATUS {status:#x} full with LOG_RD_INDEX at LOG_WR_INDEX")
    if not await cause(CAUSE_RING_FULL):
        wrong.append("cause 5 cleared when the ring was freed")
    wrapped = await batch(4)
    await wait_idle(tb)
    await ring_state("ring of 4 read to slot 3", 2, True, False,
                     {RING_FULL: 3, LOG_WRITTEN: 6}, before)
    await ring.collect()
    check_records(tb, ring, held[:3] + wrapped[:3], gaps=(3,))

    # 129 slots, data held: the 129th record finds the ring full
    await logging_off(tb)
    large = LogHost(tb, CLAIM_BASE + 0x1_0000, RECORD_FIFO + 1)
    await large.start()
    before = await read_counters(tb, LOG_COUNTERS)
    tb.ram.write_if.w_channel.pause = True
    queued = []
    for _ in range(4):
        queued += await batch(35)
    await ring_state("ring of 129 with W held", 0, True, True,
                     {RING_FULL: len(queued) - RECORD_FIFO}, before)
    tb.ram.write_if.w_channel.pause = False
    await wait_idle(tb)
    await ring_state("ring of 129 after W", RECORD_FIFO, True, False,
                     {RING_FULL: len(queued) - RECORD_FIFO, LOG_WRITTEN: RECORD_FIFO}, before)
    await large.collect()
    after = await batch(2)
    await large.collect()
    # the drop behind the last record of the ring of four is still pending
    check_records(tb, large, queued[:RECORD_FIFO] + after, gaps=(0, RECORD_FIFO))

    # a ring larger than the FIFO, data held: how many records the block holds
    await logging_off(tb)
    roomy = LogHost(tb, CLAIM_BASE + 0x4_0000, 2 * RECORD_FIFO)
    await roomy.start()
    before = await read_counters(tb, LOG_COUNTERS)
    tb.ram.write_if.w_channel.pause = True
    spilled = []
    for _ in range(4):
        spilled += await batch(35)
    released = len(spilled)
    held_status, _resp = await tb.read(LOG_STATUS)
    tb.ram.write_if.w_channel.pause = False
    await wait_idle(tb)
    seen = counter_delta(before, await read_counters(tb, LOG_COUNTERS))
    # a record inside an issued burst may or may not still count as held
    tb.log.info("MEASURE log_fifo_hold released=%d written=%d fifo_full=%d ring_full=%d",
                released, seen[LOG_WRITTEN], seen[FIFO_FULL], seen[RING_FULL])
    if seen[LOG_WRITTEN] < RECORD_FIFO or seen[LOG_WRITTEN] + seen[FIFO_FULL] != released \
            or seen[RING_FULL] or not held_status & LOG_BUSY:
        wrong.append(f"ring of 256 with W held: {released} released, counters {seen}, "
                     f"LOG_STATUS {held_status:#x} while held")

    # two slots hold one record, zero slots hold none
    await logging_off(tb)
    await roomy.collect()
    check_records(tb, roomy, spilled[:seen[LOG_WRITTEN]])
    pair = LogHost(tb, CLAIM_BASE + 0x2_0000, 2)
    await pair.start()
    before = await read_counters(tb, LOG_COUNTERS)
    kept = await batch(3)
    await wait_idle(tb)
    await ring_state("ring of 2", 1, True, False, {RING_FULL: 2, LOG_WRITTEN: 1}, before)
    await pair.collect()
    status, _resp = await tb.read(LOG_STATUS)
    if status & LOG_FULL:
        wrong.append(f"LOG_STATUS {status:#x} full in a ring of 2 after its record was read")
    await logging_off(tb)
    await tb.write(LOG_SIZE, 0)
    await tb.write(LOG_CTRL, 1)
    before = await read_counters(tb, LOG_COUNTERS)
    empty = await batch(3)
    await ring_state("ring of 0", 0, True, False, {RING_FULL: len(empty)}, before)
    # the FIFO-full drops behind the last record of the ring of 256 are still pending
    check_records(tb, pair, kept[:1], gaps=(0,))

    # error responses held while sixty records are released
    await logging_off(tb)
    failing = LogHost(tb, CLAIM_BASE + 0x3_0000, 256)
    errors = WriteErrors(tb.ram, CLAIM_BASE + 0x3_0000, CLAIM_BASE + 0x4_0000)
    await failing.start()
    await tb.write(IRQ_STATUS, ALL_CAUSES)
    before = await read_counters(tb, LOG_COUNTERS)
    tb.ram.write_if.b_channel.pause = True
    released = len(await batch(30)) + len(await batch(30))
    held_status, _resp = await tb.read(LOG_STATUS)
    if not held_status & LOG_BUSY:
        wrong.append(f"LOG_STATUS {held_status:#x} not busy with bursts waiting for responses")
    tb.ram.write_if.b_channel.pause = False
    await wait_idle(tb)
    errors.remove()
    seen = counter_delta(before, await read_counters(tb, LOG_COUNTERS))
    index, _resp = await tb.read(LOG_WR_INDEX)
    control, _resp = await tb.read(LOG_CTRL)
    status, _resp = await tb.read(LOG_STATUS)
    # the counts of the discarded records are logged, not checked
    tb.log.info("MEASURE log_discard released=%d error_responses=%d written=%d ring_full=%d "
                "fifo_or_recovering=%d", released, seen[LOG_ERRORS], seen[LOG_WRITTEN],
                seen[RING_FULL], seen[FIFO_FULL])
    got = (index, control & 1, status & (LOG_STOPPED | LOG_BUSY), await cause(CAUSE_WRITE_ERROR),
           seen[LOG_WRITTEN], seen[RING_FULL], seen[LOG_ERRORS] > 1)
    if got != (0, 0, LOG_STOPPED, 1, 0, 0, True):
        wrong.append(f"after held error responses (LOG_WR_INDEX, enable, LOG_STATUS busy and "
                     f"stopped, cause 6, counters 34 and 35, several error responses) {got}")

    # re-enabled: cause 6 stays, the next record lands in slot 0 with its gap bit
    await tb.write(LOG_CTRL, 1)
    status, _resp = await tb.read(LOG_STATUS)
    if status & LOG_STOPPED or not await cause(CAUSE_WRITE_ERROR):
        wrong.append(f"after the re-enable LOG_STATUS {status:#x}, cause 6 "
                     f"{await cause(CAUSE_WRITE_ERROR)}, expected bit 2 clear and cause 6 set")
    resumed = await batch(2)
    await wait_idle(tb)
    await failing.collect()
    check_records(tb, failing, resumed, gaps=(0,))

    # one failing burst out, ten records queued behind a held address channel
    errors = WriteErrors(tb.ram, CLAIM_BASE + 0x3_0000, CLAIM_BASE + 0x4_0000)
    before = await read_counters(tb, LOG_COUNTERS)
    tb.ram.write_if.b_channel.pause = True
    issued = watch.bursts
    await batch(1)
    await tb.wait_until(lambda: watch.bursts > issued, 400, "first failing burst")
    await ClockCycles(dut.clk, 20)
    tb.ram.write_if.aw_channel.pause = True
    queued = len(await batch(10))
    tb.ram.write_if.b_channel.pause = False
    await ClockCycles(dut.clk, 50)
    tb.ram.write_if.aw_channel.pause = False
    await wait_idle(tb)
    errors.remove()
    seen = counter_delta(before, await read_counters(tb, LOG_COUNTERS))
    index, _resp = await tb.read(LOG_WR_INDEX)
    tb.log.info("MEASURE log_discard_queued queued=%d bursts=%d error_responses=%d written=%d "
                "ring_full=%d fifo_or_recovering=%d write_index=%d", queued,
                watch.bursts - issued, seen[LOG_ERRORS], seen[LOG_WRITTEN], seen[RING_FULL],
                seen[FIFO_FULL], index)
    if (index, seen[LOG_WRITTEN], seen[LOG_ERRORS]) != (len(resumed), 0, watch.bursts - issued):
        wrong.append(f"after an error with records queued: LOG_WR_INDEX {index}, counters "
                     f"{seen}, {watch.bursts - issued} bursts")
    await tb.write(LOG_CTRL, 1)
    await logging_off(tb)
    report(tb, wrong, "log ring")
    await tb.finish()




# ============================================================================
# LOG_CTRL write and cause 6 clear against an error response
# ============================================================================
RACE_BASE = 0x7_B000_0000
RACE_DELAYS = range(-4, 3)
CAUSE_DELAYS = range(-7, 3)
OVERRIDDEN = (0, 1)
# a cause is set at most four cycles after its event at the ports
CAUSE_LATENCY = 4
# messages wait for the map walk after reset
RESET_WALK = 4096


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_log_enable_and_cause_meet_error_response(dut):
    """Two failing log bursts wait for their responses. The first clears
    LOG_CTRL.enable and sets cause 6, then a register write is moved cycle
    by cycle across the second error response, with d the BVALID edge of the
    write minus the response's handshake edge. A write of 1 to LOG_CTRL is
    overridden for d of 0 and 1, because the response clears the enable at
    the edge after its handshake, and for every earlier write, and it wins
    from d of 2 on. A W1C of cause 6 loses to the response up to d of 0 and
    wins from d of 5 on, with one switch between. No bank is active, so
    every message still releases a record."""
    tb = Testbench(dut, seed=5105, strict=False, watchdog=250_000)
    watch = Watch(tb)
    await tb.start()
    ring = LogHost(tb, RACE_BASE, 256)
    errors = WriteErrors(tb.ram, RACE_BASE, RACE_BASE + 0x1000)
    await ring.start()
    channel = tb.ram.write_if.b_channel
    channel.pause = True
    wrong = []
    seq = 0x500

    async def one_burst():
        nonlocal seq
        issued = watch.bursts
        tb.send(tb.datagram(seq, [bytes(tb.rng.getrandbits(8) for _ in range(32))]))
        seq += 1
        await tb.wait_until(lambda: watch.bursts > issued, RESET_WALK + 1000, "log burst issued")

    async def release_one():
        channel.pause = False
        await RisingEdge(dut.clk)
        channel.pause = True

    async def race(delay, address, value):
        """Both bursts out, the first answered, then the write against the
        second response; returns d."""
        await one_burst()
        await one_burst()
        await ClockCycles(dut.clk, 20)
        await release_one()
        await ClockCycles(dut.clk, 10)
        control, _resp = await tb.read(LOG_CTRL)
        causes, _resp = await tb.read(IRQ_STATUS)
        if control & 1 or not causes >> CAUSE_WRITE_ERROR & 1:
            wrong.append(f"delay {delay}: setup: LOG_CTRL {control:#x} IRQ_STATUS {causes:#x} "
                         f"after the first error")
        responses = len(watch.responses)
        rises = len(watch.bvalid_rises)
        if delay < 0:
            await release_one()
            if delay < -1:
                await ClockCycles(dut.clk, -delay - 1)
            writer = cocotb.start_soon(tb.write(address, value))
        else:
            writer = cocotb.start_soon(tb.write(address, value))
            await ClockCycles(dut.clk, delay)
            await release_one()
        await writer
        await ClockCycles(dut.clk, 10)
        handshake, response = watch.responses[responses]
        if response < 2:
            wrong.append(f"delay {delay}: setup: second response {response}")
        return watch.bvalid_rises[rises] - 1 - handshake

    # LOG_CTRL.enable
    trials = []
    for delay in RACE_DELAYS:
        offset = await race(delay, LOG_CTRL, 1)
        control, _resp = await tb.read(LOG_CTRL)
        status, _resp = await tb.read(LOG_STATUS)
        trials.append((offset, control & 1, status >> 2 & 1))
        if control & 1 != int(offset > max(OVERRIDDEN)):
            wrong.append(f"LOG_CTRL write with BVALID {offset} edges after the error response: "
                         f"enable {control & 1}, expected {int(offset > max(OVERRIDDEN))}")
        if not control & 1:
            await tb.write(LOG_CTRL, 1)
    tb.log.info("(BVALID edge minus handshake edge, enable, LOG_STATUS bit 2) per trial: %s",
                trials)
    offsets = {offset for offset, _enable, _stopped in trials}
    if not {-1, 0, 1, 2} <= offsets:
        wrong.append(f"setup: LOG_CTRL offsets {sorted(offsets)} do not cover -1 to 2")

    # cause 6
    trials = []
    for delay in CAUSE_DELAYS:
        offset = await race(delay, IRQ_STATUS, 1 << CAUSE_WRITE_ERROR)
        causes, _resp = await tb.read(IRQ_STATUS)
        trials.append((offset, causes >> CAUSE_WRITE_ERROR & 1))
        await tb.write(LOG_CTRL, 1)
    tb.log.info("(BVALID edge minus handshake edge, cause 6 left set) per trial: %s", trials)
    ordered = sorted(trials)
    kept = [held for _offset, held in ordered]
    if kept != sorted(kept, reverse=True):
        wrong.append(f"cause 6 per offset {ordered}: the sweep must pass from set to cleared once")
    wrong += [f"W1C of cause 6 with BVALID {offset} edges after the error response left the "
              f"cause {held}" for offset, held in ordered
              if (offset <= 0 and not held) or (offset > CAUSE_LATENCY and held)]
    offsets = [offset for offset, _held in ordered]
    if offsets[0] > 0 or offsets[-1] <= CAUSE_LATENCY:
        wrong.append(f"setup: cause offsets {offsets} do not reach from 0 to "
                     f"{CAUSE_LATENCY + 1}")

    errors.remove()
    channel.pause = False
    await logging_off(tb)
    report(tb, wrong, "error response race")
    await tb.finish()


# ============================================================================
# LOG_RD_INDEX write against the slot claim of a record
# ============================================================================
CLAIM_RACE_BASE = 0x7_C000_0000
CLAIM_RACE_DELAYS = range(4, 28)


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_log_read_index_meets_claim(dut):
    """A ring of two slots holds one unread record, so the next record finds
    the ring full unless the host frees that slot first. The LOG_RD_INDEX
    write is moved across the record's claim, one delay per frame. Every
    record is either written or counted as ring full, never both or
    neither, and the outcome turns from written to dropped once along the
    delays. A written record sits in the freed ring with its own sequence
    and no gap bit, and the record after a drop carries the gap bit."""
    tb = Testbench(dut, seed=5106, strict=False, watchdog=300_000)
    await tb.start()
    ring = LogHost(tb, CLAIM_RACE_BASE, 2)
    await ring.start()
    wrong = []
    outcomes = []
    seq = 0x600

    async def one_message():
        nonlocal seq
        started = len(tb.frame_results)
        tb.send(tb.datagram(seq, [bytes(tb.rng.getrandbits(8) for _ in range(32))]))
        seq += 1
        await tb.wait_until(lambda: len(tb.frame_results) > started, RESET_WALK + 1000,
                            "frame start")
        return seq - 1

    async def settled():
        await tb.traffic_idle(60)
        await wait_idle(tb)
        return await read_counters(tb, [LOG_WRITTEN, RING_FULL])

    def slot_record(slot):
        return LogRecord.decode(tb.ram.read(CLAIM_RACE_BASE + 16 * slot, 16))

    # one unread record in slot 0, written once the map walk after reset has ended
    await one_message()
    for _ in range((RESET_WALK + 1000) // 16):
        index, _resp = await tb.read(LOG_WR_INDEX)
        if index == 1:
            break
        await ClockCycles(dut.clk, 16)
    counts = await settled()
    unread = 0
    for delay in CLAIM_RACE_DELAYS:
        sent = await one_message()
        await ClockCycles(dut.clk, delay)
        await tb.write(LOG_RD_INDEX, unread ^ 1)
        after = await settled()
        delta = counter_delta(counts, after)
        counts = after
        kept = delta == {LOG_WRITTEN: 1, RING_FULL: 0}
        if not kept and delta != {LOG_WRITTEN: 0, RING_FULL: 1}:
            wrong.append(f"delay {delay}: counters 34 and 35 moved by {delta}")
        outcomes.append((delay, int(kept)))

        # the freed ring holds either this record or, after a drop, the next one
        if not kept:
            sent = await one_message()
            counts = await settled()
        record = slot_record(unread ^ 1)
        if (record.seq, record.gap) != (sent, int(not kept)):
            wrong.append(f"delay {delay}: slot {unread ^ 1} holds seq {record.seq:#x} gap "
                         f"{record.gap}, expected seq {sent:#x} gap {int(not kept)}")
        unread ^= 1
    tb.log.info("(delay, written) per frame: %s", outcomes)
    kept = [written for _delay, written in outcomes]
    if kept != sorted(kept, reverse=True) or all(kept) or not any(kept):
        wrong.append(f"written per delay {kept}: the sweep must pass from written to dropped "
                     f"once")
    await logging_off(tb)
    report(tb, wrong, "read index race")
    await tb.finish()



# ============================================================================
# eng_resume while the cancels of a halt are still queued
# ============================================================================
QUEUED_KEYS = [0x0095_0000 + index for index in range(4)]


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_resume_with_cancels_queued(dut):
    """Three triggers of a long good frame leave, tready falls and eng_halt
    acts, so their cancels queue and the first is presented and held.
    eng_resume follows before the frame ends. The frame's good status then
    sends nothing more for the three. A buy of the next frame waits behind
    the held cancel and leaves in the cycle after its handshake, ahead of the
    other two cancels, a second buy finds the stage busy, and the waiting
    trigger is confirmed in trigger order after the cancels."""
    tb = Testbench(dut, seed=5108, strict=False, watchdog=200_000)
    await tb.start()
    profile = all_buy_profile(3, seed=5108)
    await engine_light(tb, profile, QUEUED_KEYS)
    await first_switch(tb, profile, QUEUED_KEYS)
    wrong = []
    seq = 0x800

    await stage(tb, host.eng_halt(tb.next_tag()))
    before = await read_counters(tb, OUTCOMES)
    first_record = len(tb.records)
    tb.send(tb.datagram(seq, tb.bodies(profile, QUEUED_KEYS[:3]) + [tb.unknown_body(LONG_BODY)]))
    long_frame = seq
    seq += 4
    await tb.wait_until(lambda: len(tb.records) >= first_record + 3, 3000, "three triggers")
    tb.sink.pause = True
    tb.model.halt()
    await tb.write(DOORBELL, 1)
    tb.board.halted(tb.cycle)
    await tb.wait_until(lambda: bit(dut.m_axis_tvalid) and stream_kind(dut) == CANCEL, 400,
                        "first cancel presented")
    await tb.write(DESC0, host.eng_resume(tb.next_tag())[0])
    tb.model.resume()
    await tb.write(DOORBELL, 1)
    tb.board.resumed(tb.cycle)
    opened = tb.records[first_record:first_record + 3]
    end = tb.timings[opened[0].stamp].end_cycle
    if end <= tb.cycle:
        wrong.append(f"setup: long frame ended in cycle {end}, before the resume in {tb.cycle}")

    # the next frame's buys meet the held cancel
    tb.send(tb.datagram(seq, tb.bodies(profile, QUEUED_KEYS[3:4] + QUEUED_KEYS[:1])))
    seq += 2
    await tb.traffic_idle(80)
    tb.sink.pause = False
    await tb.drain(100)
    delta = counter_delta(before, await read_counters(tb, OUTCOMES))

    records = tb.records[first_record:]
    seen = [(record.kind, record.seq - long_frame) for record in records]
    leading = [offset for _kind, offset in seen[:3]]
    waiting = seen[4][1] if len(seen) > 4 else None
    wanted = None
    if sorted(leading) == [0, 1, 2] and waiting in (4, 5):
        wanted = ([(TRIGGER, offset) for offset in leading] + [(CANCEL, leading[0]),
                  (TRIGGER, waiting)] + [(CANCEL, offset) for offset in leading[1:]]
                  + [(CONFIRM, waiting)])
    if seen != wanted:
        wrong.append(f"records (kind, seq offset) {seen}, expected three triggers, the first "
                     f"one's cancel, the waiting trigger of offset 4 or 5, the other two "
                     f"cancels and the waiting trigger's confirm")
    elif records[4].valid_cycle != records[3].ready_cycle + 1:
        wrong.append(f"waiting trigger presented in cycle {records[4].valid_cycle}, held cancel "
                     f"taken in {records[3].ready_cycle}")
    expect_counts(wrong, delta, "resume with cancels queued", triggers=4, busy=1, cancels=3,
                  confirms=1)
    report(tb, wrong, "queued-cancel")
    await tb.finish()
