# ============================================================================
# test_trg.py
# Unit tests of trigger admission, records and halt
# ============================================================================

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

OP_REG_SET = 7
GLOBAL = 64
TABLE_ENTRIES = 64
KIND_TRIGGER, KIND_CONFIRM, KIND_CANCEL = 1, 2, 3
EV_SENT = 0
EV_HALTED = 1
EV_GROUP = 3
EV_BUSY = 5
EV_TABLE = 6
EV_CANCEL = 7
DEC_BUY = 1

INPUTS = ["fsb_trg_valid", "fsb_trg_kind", "fsb_trg_decision", "fsb_trg_early",
          "fsb_trg_score", "fsb_trg_seq", "fsb_trg_slot", "fsb_trg_rgroup", "fsb_trg_mapped",
          "fsb_trg_enable", "fsb_trg_flags", "fsb_trg_epoch", "fsb_trg_stamp", "fsb_trg_frame",
          "fsb_trg_ok", "csr_trg_halt", "csr_trg_cmd_valid", "csr_cmd_desc"]


# ----------------------------------------------------------------------------
# Harness
# ----------------------------------------------------------------------------
class Harness:
    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.sent = []
        self.shown = set()
        self.waiting = set()
        self.events = []

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2560, unit="ps").start())
        for name in INPUTS:
            getattr(dut, name).value = 0
        dut.csr_trg_sts_ready.value = 1
        dut.m_axis_tready.value = 1
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 4)
        dut.rst_n.value = 1
        await ClockCycles(dut.clk, 2)
        cocotb.start_soon(self.watch())

    async def watch(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.cycle += 1
            if int(dut.m_axis_tvalid.value):
                data = int(dut.m_axis_tdata.value)
                record = (data >> 126, (data >> 79) & 0xFFFF_FFFF)
                self.shown.add(record)
                if int(dut.m_axis_tready.value):
                    self.sent.append((self.cycle, *record))
            if int(dut.wait_valid_q.value):
                self.waiting.add(self.cycle)
            event = int(dut.trg_csr_event.value)
            if event:
                self.events.append((self.cycle, event))

    async def reg_set(self, index, sigma, num=1, den=1):
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.csr_cmd_desc.value = (OP_REG_SET | (index << 32) | (sigma << 64) | (num << 72)
                                  | (den << 80))
        dut.csr_trg_cmd_valid.value = 1
        while True:
            await RisingEdge(dut.clk)
            if int(dut.trg_csr_cmd_ready.value):
                break
        dut.csr_trg_cmd_valid.value = 0
        await ClockCycles(dut.clk, 4)

    def offer(self, seq, frame, group=0):
        """Drives a buy in the current cycle."""
        dut = self.dut
        dut.fsb_trg_valid.value = 1
        dut.fsb_trg_kind.value = 0
        dut.fsb_trg_decision.value = DEC_BUY
        dut.fsb_trg_seq.value = seq
        dut.fsb_trg_rgroup.value = group
        dut.fsb_trg_mapped.value = 1
        dut.fsb_trg_enable.value = 1
        dut.fsb_trg_frame.value = frame

    async def beats(self, seqs, frame, group=0, end=True):
        """One buy per cycle, then the frame end unless end is false."""
        dut = self.dut
        for seq in seqs:
            await RisingEdge(dut.clk)
            self.offer(seq, frame, group)
        if end:
            await RisingEdge(dut.clk)
            dut.fsb_trg_kind.value = 1
            dut.fsb_trg_ok.value = 1
        await RisingEdge(dut.clk)
        dut.fsb_trg_valid.value = 0
        dut.fsb_trg_ok.value = 0

    def triggers(self, seqs):
        return [entry for entry in self.sent if entry[1] == KIND_TRIGGER and entry[2] in seqs]

    def count(self, bit, since=0):
        return sum(1 for cycle, event in self.events if event >> bit & 1 and cycle >= since)

    def now(self):
        """Number of the current cycle, called just after a rising edge."""
        return self.cycle + 1


# ============================================================================
# Back-to-back triggers with tready high
# ============================================================================
@cocotb.test()
async def test_back_to_back(dut):
    """Buys in consecutive cycles each find the stage free, because the
    trigger ahead completes its handshake in the same cycle."""
    tb = Harness(dut)
    await tb.start()
    await tb.reg_set(0, 255)
    await tb.reg_set(GLOBAL, 255)
    await ClockCycles(dut.clk, 300)

    for frame, burst in enumerate((2, 3, 8)):
        seqs = [0x100 * (frame + 1) + index for index in range(burst)]
        await tb.beats(seqs, frame)
        await ClockCycles(dut.clk, 20)
        triggers = tb.triggers(seqs)
        assert [seq for _cycle, _kind, seq in triggers] == seqs, f"triggers {triggers}"
        cycles = [cycle for cycle, _kind, _seq in triggers]
        assert cycles == list(range(cycles[0], cycles[0] + burst)), f"trigger cycles {cycles}"
        confirms = [seq for _cycle, kind, seq in tb.sent if kind == KIND_CONFIRM and seq in seqs]
        assert confirms == seqs, f"confirms {confirms}"
    assert tb.count(EV_BUSY) == 0, "output busy with tready high"


# ============================================================================
# Stage held by tready low
# ============================================================================
@cocotb.test()
async def test_stage_held(dut):
    """With tready low the first buy stays presented, and every buy behind it
    is suppressed as output busy."""
    tb = Harness(dut)
    await tb.start()
    await tb.reg_set(0, 255)
    await tb.reg_set(GLOBAL, 255)
    await ClockCycles(dut.clk, 300)

    dut.m_axis_tready.value = 0
    seqs = [0x10, 0x11, 0x12]
    await tb.beats(seqs, 0)
    await ClockCycles(dut.clk, 4)
    dut.m_axis_tready.value = 1
    await ClockCycles(dut.clk, 20)
    assert [seq for _cycle, _kind, seq in tb.triggers(seqs)] == [0x10]
    assert tb.count(EV_BUSY) == 2, f"events {tb.events}"


# ============================================================================
# Last token owed by the trigger in the stage
# ============================================================================
@cocotb.test()
async def test_last_token(dut):
    """With one group token, the buy right behind a trigger of the same group
    is refused for the group token, not for the stage."""
    tb = Harness(dut)
    await tb.start()
    await tb.reg_set(3, 1)
    await tb.reg_set(GLOBAL, 255)
    await ClockCycles(dut.clk, 300)

    # keep the one token and stop the refill
    await tb.reg_set(3, 1, num=0)

    seqs = [0x20, 0x21]
    await tb.beats(seqs, 0, group=3)
    await ClockCycles(dut.clk, 20)
    assert [seq for _cycle, _kind, seq in tb.triggers(seqs)] == [0x20]
    assert (tb.count(EV_GROUP), tb.count(EV_BUSY)) == (1, 0), f"events {tb.events}"


# ============================================================================
# Confirm record held in the stage
# ============================================================================
@cocotb.test()
async def test_confirm_held(dut):
    """A buy that arrives while a confirm record waits for tready holds no
    trigger in the stage, so it is admitted and not suppressed as output
    busy."""
    tb = Harness(dut)
    await tb.start()
    await tb.reg_set(0, 255)
    await tb.reg_set(GLOBAL, 255)
    await ClockCycles(dut.clk, 300)

    await tb.beats([0x30], 0)
    dut.m_axis_tready.value = 0
    await ClockCycles(dut.clk, 10)
    await ReadOnly()
    assert [seq for _cycle, _kind, seq in tb.triggers([0x30])] == [0x30], "setup: no trigger"
    assert int(dut.m_axis_tvalid.value) and int(dut.m_axis_tdata.value) >> 126 == KIND_CONFIRM, \
        "setup: the confirm record is not waiting in the stage"

    await tb.beats([0x31], 1)
    await ClockCycles(dut.clk, 4)
    dut.m_axis_tready.value = 1
    await ClockCycles(dut.clk, 20)
    assert [seq for _cycle, _kind, seq in tb.triggers([0x31])] == [0x31], \
        f"buy behind the held confirm not sent, events {tb.events}"
    assert tb.count(EV_BUSY) == 0, f"suppressed as output busy, events {tb.events}"


async def hold_confirm(tb, seqs, frame=0):
    """Triggers of one frame leave, then tready falls with their first confirm
    presented. Returns the number of records seen so far."""
    dut = tb.dut
    await tb.beats(seqs, frame)
    dut.m_axis_tready.value = 0
    await ClockCycles(dut.clk, 10)
    await ReadOnly()
    assert [seq for _cycle, _kind, seq in tb.triggers(seqs)] == seqs, "setup: triggers"
    assert int(dut.m_axis_tvalid.value) and int(dut.m_axis_tdata.value) >> 126 == KIND_CONFIRM, \
        "setup: the confirm record is not waiting in the stage"
    await RisingEdge(dut.clk)
    return len(tb.sent)


# ============================================================================
# Waiting trigger ahead of queued confirms
# ============================================================================
@cocotb.test()
async def test_waiting_ahead_of_confirms(dut):
    """The buy admitted behind a held confirm is the next record, ahead of the
    confirm queued behind the held one."""
    tb = Harness(dut)
    await tb.start()
    await tb.reg_set(0, 255)
    await tb.reg_set(GLOBAL, 255)
    await ClockCycles(dut.clk, 300)

    first = await hold_confirm(tb, [0x40, 0x41])
    await tb.beats([0x42], 1)
    await ClockCycles(dut.clk, 6)
    dut.m_axis_tready.value = 1
    await ClockCycles(dut.clk, 20)
    records = tb.sent[first:]
    assert [(kind, seq) for _cycle, kind, seq in records] == [
        (KIND_CONFIRM, 0x40), (KIND_TRIGGER, 0x42), (KIND_CONFIRM, 0x41),
        (KIND_CONFIRM, 0x42)], f"records {records}"
    assert records[1][0] == records[0][0] + 1, f"records {records}"
    assert tb.count(EV_BUSY) == 0, f"events {tb.events}"


# ============================================================================
# Decisions behind a waiting trigger
# ============================================================================
@cocotb.test()
async def test_offers_behind_waiting_trigger(dut):
    """The waiting trigger owes its group token and holds the stage: a buy of
    its group with one token is refused for the token, another group's buy
    as output busy."""
    tb = Harness(dut)
    await tb.start()
    await tb.reg_set(0, 255)
    await tb.reg_set(3, 1)
    await tb.reg_set(GLOBAL, 255)
    await ClockCycles(dut.clk, 300)
    await tb.reg_set(3, 1, num=0)

    first = await hold_confirm(tb, [0x50])
    await tb.beats([0x51, 0x52], 1, group=3, end=False)
    await tb.beats([0x53], 1)
    await ClockCycles(dut.clk, 6)
    dut.m_axis_tready.value = 1
    await ClockCycles(dut.clk, 20)
    records = tb.sent[first:]
    assert [(kind, seq) for _cycle, kind, seq in records] == [
        (KIND_CONFIRM, 0x50), (KIND_TRIGGER, 0x51), (KIND_CONFIRM, 0x51)], f"records {records}"
    assert (tb.count(EV_GROUP), tb.count(EV_BUSY)) == (1, 1), f"events {tb.events}"


# ============================================================================
# Halt with a waiting trigger
# ============================================================================
async def start_open(dut):
    """Harness with group 0 and the global regulator full."""
    tb = Harness(dut)
    await tb.start()
    await tb.reg_set(0, 255)
    await tb.reg_set(GLOBAL, 255)
    await ClockCycles(dut.clk, 300)
    return tb


async def wait_behind(tb, held, waiting, frame, group=0, end=False):
    """Holds the first confirm of the held triggers and admits one buy behind
    it. Returns the number of records seen so far."""
    first = await hold_confirm(tb, held, frame)
    await tb.beats([waiting], frame + 1, group, end=end)
    if end:
        await ClockCycles(tb.dut.clk, 4)
    return first


async def halt_and_release(tb, release, hold=60, refusals=()):
    """Raises the halt in the current cycle, refuses the given buys from that
    cycle on, raises tready release cycles after the halt's first cycle and
    resumes after hold cycles. Returns the halt's first cycle."""
    dut = tb.dut
    halt_cycle = tb.now()
    dut.csr_trg_halt.value = 1
    for cycle in range(max(release, len(refusals)) + 1):
        if cycle == release:
            dut.m_axis_tready.value = 1
        if cycle < len(refusals):
            tb.offer(refusals[cycle], 7)
        else:
            dut.fsb_trg_valid.value = 0
        await RisingEdge(dut.clk)
    dut.fsb_trg_valid.value = 0
    await ClockCycles(dut.clk, hold)
    dut.csr_trg_halt.value = 0
    await ClockCycles(dut.clk, 40)
    return halt_cycle


def check_withdrawn(tb, what, first, since, held, waiting, halt_cycle, release):
    """The held confirm completes when tready rises, the queued confirm of the
    held frame turns into a cancel, and the waiting trigger is never presented
    and gets no record."""
    assert halt_cycle in tb.waiting, f"{what}: setup: no trigger waits in the halt's first cycle"
    records = tb.sent[first:]
    expected = [(KIND_CONFIRM, held[0])] + [(KIND_CANCEL, seq) for seq in held[1:]]
    assert [(kind, seq) for _cycle, kind, seq in records] == expected, f"{what}: records {records}"
    assert records[0][0] == halt_cycle + release, \
        f"{what}: held confirm in cycle {records[0][0]}, halt's first cycle {halt_cycle}"
    shown = sorted(record for record in tb.shown if record[1] == waiting)
    assert not shown, f"{what}: records presented for the waiting trigger {shown}"
    counts = (tb.count(EV_SENT, since), tb.count(EV_CANCEL, since))
    assert counts == (len(held), len(held) - 1), f"{what}: sent and cancel events {counts}"


@cocotb.test()
async def test_halt_with_waiting_trigger(dut):
    """The halt withdraws the buy waiting behind a held confirm, with tready
    released 1, 2 and 40 cycles after the halt's first cycle. The held confirm
    completes, the queued one becomes a cancel, and the waiting trigger counts
    once as halted."""
    tb = await start_open(dut)

    for index, release in enumerate((1, 2, 40)):
        base = 0x100 * (index + 1)
        held, waiting = [base, base + 1], base + 2
        since = tb.now()
        first = await wait_behind(tb, held, waiting, 2 * index)
        halt_cycle = await halt_and_release(tb, release)
        what = f"release {release}"
        check_withdrawn(tb, what, first, since, held, waiting, halt_cycle, release)
        assert tb.count(EV_HALTED, since) == 1, f"{what}: events {tb.events}"


@cocotb.test()
async def test_halt_at_held_handshake(dut):
    """The held confirm completes its handshake in the halt's first cycle. The
    halt wins, so the waiting trigger is withdrawn and never presented."""
    tb = await start_open(dut)

    held, waiting = [0x200, 0x201], 0x202
    since = tb.now()
    first = await wait_behind(tb, held, waiting, 0)
    halt_cycle = await halt_and_release(tb, 0)
    check_withdrawn(tb, "release 0", first, since, held, waiting, halt_cycle, 0)
    assert tb.count(EV_HALTED, since) == 1, f"events {tb.events}"


@cocotb.test()
async def test_halt_waiting_trigger_resolved(dut):
    """The frame end of the waiting buy arrives good before the halt. The
    trigger has not left, so it is withdrawn and its confirm is never sent."""
    tb = await start_open(dut)

    held, waiting = [0x300, 0x301], 0x302
    since = tb.now()
    first = await wait_behind(tb, held, waiting, 0, end=True)
    halt_cycle = await halt_and_release(tb, 2)
    check_withdrawn(tb, "resolved", first, since, held, waiting, halt_cycle, 2)
    assert tb.count(EV_HALTED, since) == 1, f"events {tb.events}"


@cocotb.test()
async def test_halt_without_waiting_trigger(dut):
    """A held confirm with nothing behind it completes, the queued confirm
    turns into a cancel, and nothing counts as halted."""
    tb = await start_open(dut)

    held = [0x400, 0x401]
    first = await hold_confirm(tb, held)
    halt_cycle = await halt_and_release(tb, 2)
    records = tb.sent[first:]
    assert [(kind, seq) for _cycle, kind, seq in records] == [
        (KIND_CONFIRM, 0x400), (KIND_CANCEL, 0x401)], f"records {records}"
    assert records[0][0] == halt_cycle + 2, f"records {records}, halt {halt_cycle}"
    assert (tb.count(EV_HALTED), tb.count(EV_CANCEL)) == (0, 1), f"events {tb.events}"


@cocotb.test()
async def test_resume_after_withdrawal(dut):
    """After a withdrawal and eng_resume, a buy of the withdrawn trigger's
    group finds the one token it did not take and is confirmed. The table then
    admits 64 buys of one frame and refuses the 65th as table full."""
    tb = await start_open(dut)
    await tb.reg_set(3, 1)
    await ClockCycles(dut.clk, 10)
    await tb.reg_set(3, 1, num=0)

    held, waiting = [0x500, 0x501], 0x502
    since = tb.now()
    first = await wait_behind(tb, held, waiting, 0, group=3)
    halt_cycle = await halt_and_release(tb, 2)
    check_withdrawn(tb, "withdrawal", first, since, held, waiting, halt_cycle, 2)

    # one trigger of the withdrawn group
    first = len(tb.sent)
    await tb.beats([0x510], 2, group=3)
    await ClockCycles(dut.clk, 20)
    records = [(kind, seq) for _cycle, kind, seq in tb.sent[first:]]
    assert records == [(KIND_TRIGGER, 0x510), (KIND_CONFIRM, 0x510)], f"records {records}"
    assert tb.count(EV_GROUP) == 0, f"group token taken by the withdrawn trigger {tb.events}"

    # a full table
    first = len(tb.sent)
    since = tb.now()
    seqs = [0x600 + index for index in range(TABLE_ENTRIES + 1)]
    await tb.beats(seqs, 3)
    await ClockCycles(dut.clk, 2 * TABLE_ENTRIES + 20)
    records = tb.sent[first:]
    triggers = [seq for _cycle, kind, seq in records if kind == KIND_TRIGGER]
    confirms = [seq for _cycle, kind, seq in records if kind == KIND_CONFIRM]
    assert triggers == seqs[:TABLE_ENTRIES], f"triggers {[hex(seq) for seq in triggers]}"
    assert confirms == seqs[:TABLE_ENTRIES], f"confirms {[hex(seq) for seq in confirms]}"
    assert tb.count(EV_TABLE, since) == 1, f"table-full events {tb.count(EV_TABLE, since)}"


@cocotb.test()
async def test_withdrawal_counted_once(dut):
    """A buy refused as halted in the halt's first cycle meets the
    withdrawal. Every refusal and the withdrawal are counted exactly once, with
    one event a cycle, also when refusals follow in the next cycles."""
    tb = await start_open(dut)

    for index, refused in enumerate((1, 2, 6)):
        base = 0x700 + 0x10 * index
        held, waiting = [base, base + 1], base + 2
        refusals = [base + 8 + offset for offset in range(refused)]
        since = tb.now()
        first = await wait_behind(tb, held, waiting, 2 * index)
        halt_cycle = await halt_and_release(tb, 3, refusals=refusals)
        what = f"{refused} refused"
        check_withdrawn(tb, what, first, since, held, waiting, halt_cycle, 3)

        # one per refusal and one for the withdrawal, in consecutive cycles
        cycles = [cycle for cycle, event in tb.events if event >> EV_HALTED & 1 and cycle >= since]
        assert len(cycles) == refused + 1, f"{what}: halted events in cycles {cycles}"
        assert cycles == list(range(cycles[0], cycles[0] + refused + 1)), \
            f"{what}: halted events in cycles {cycles}"
        shown = sorted(record for record in tb.shown if record[1] in refusals)
        assert not shown, f"{what}: records of refused buys {shown}"
