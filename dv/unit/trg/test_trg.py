# ============================================================================
# test_trg.py
# Unit tests of ofg_trg: decision beats in back to back
# ============================================================================

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

OP_REG_SET = 7
GLOBAL = 64
KIND_TRIGGER, KIND_CONFIRM, KIND_CANCEL = 1, 2, 3
EV_BUSY = 5
EV_GROUP = 3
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
            if int(dut.m_axis_tvalid.value) and int(dut.m_axis_tready.value):
                data = int(dut.m_axis_tdata.value)
                self.sent.append((self.cycle, data >> 126, (data >> 79) & 0xFFFF_FFFF))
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

    async def beats(self, seqs, frame, group=0, end=True):
        """One buy per cycle, then the frame end unless end is false."""
        dut = self.dut
        for seq in seqs:
            await RisingEdge(dut.clk)
            dut.fsb_trg_valid.value = 1
            dut.fsb_trg_kind.value = 0
            dut.fsb_trg_decision.value = DEC_BUY
            dut.fsb_trg_seq.value = seq
            dut.fsb_trg_rgroup.value = group
            dut.fsb_trg_mapped.value = 1
            dut.fsb_trg_enable.value = 1
            dut.fsb_trg_frame.value = frame
        if end:
            await RisingEdge(dut.clk)
            dut.fsb_trg_kind.value = 1
            dut.fsb_trg_ok.value = 1
        await RisingEdge(dut.clk)
        dut.fsb_trg_valid.value = 0
        dut.fsb_trg_ok.value = 0

    def triggers(self, seqs):
        return [entry for entry in self.sent if entry[1] == KIND_TRIGGER and entry[2] in seqs]

    def count(self, bit):
        return sum(1 for _cycle, event in self.events if event >> bit & 1)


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


async def hold_confirm(tb, seqs):
    """Triggers of frame 0 leave, then tready falls with their first confirm
    presented. Returns the number of records seen so far."""
    dut = tb.dut
    await tb.beats(seqs, 0)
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
@cocotb.test()
async def test_halt_with_waiting_trigger(dut):
    """At a halt the held confirm leaves unchanged, the waiting trigger
    completes its handshake and gets a cancel, and the queued confirm turns
    into a cancel."""
    tb = Harness(dut)
    await tb.start()
    await tb.reg_set(0, 255)
    await tb.reg_set(GLOBAL, 255)
    await ClockCycles(dut.clk, 300)

    first = await hold_confirm(tb, [0x60, 0x61])
    await tb.beats([0x62], 1, end=False)
    await ClockCycles(dut.clk, 2)
    dut.csr_trg_halt.value = 1
    await ClockCycles(dut.clk, 3)
    dut.csr_trg_halt.value = 0
    await ClockCycles(dut.clk, 3)
    dut.m_axis_tready.value = 1
    await ClockCycles(dut.clk, 20)
    records = tb.sent[first:]
    assert [(kind, seq) for _cycle, kind, seq in records] == [
        (KIND_CONFIRM, 0x60), (KIND_TRIGGER, 0x62), (KIND_CANCEL, 0x61),
        (KIND_CANCEL, 0x62)], f"records {records}"
    assert tb.count(EV_CANCEL) == 2, f"events {tb.events}"
