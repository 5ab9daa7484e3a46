# ============================================================================
# test_halt.py
# Kill switch with the stream stalled
# ============================================================================

import cocotb
from cocotb.triggers import ClockCycles

from ofgmodel.profiles import all_buy_profile
from ofgtb import Testbench

KEYS = [0x0006_0000 + index for index in range(4)]


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_halt_with_tready_low(dut):
    tb = Testbench(dut, seed=41, strict=False)
    await tb.start()
    profile = all_buy_profile(3, seed=41)
    await tb.engine_with(profile, KEYS)

    # triggers that have left and wait for their frame end
    body = bytearray(200)
    body[0] = 0x7F
    tb.send(tb.datagram(0x100, tb.bodies(profile, KEYS[:3]) + [bytes(body)]))
    tb.sink.pause = True
    await tb.wait_until(lambda: int(dut.m_axis_tvalid.value) == 1, 3000, "trigger tvalid")
    await ClockCycles(dut.clk, 3)
    await tb.halt()
    halted_at = tb.cycle
    await ClockCycles(dut.clk, 20)
    tb.sink.pause = False

    tb.send(tb.datagram(0x104, tb.bodies(profile, KEYS * 3)))
    await tb.drain()
    assert tb.board.triggers, "no trigger was presented before the halt"
    for entry in tb.board.triggers.values():
        assert entry.trigger.valid_cycle <= halted_at + 2, f"trigger after halt: {entry.trigger}"
        assert entry.closed is not None and entry.closed.kind == 3, f"not cancelled: {entry.trigger}"

    await tb.resume()
    tb.send(tb.datagram(0x200, tb.bodies(profile, KEYS)))
    await tb.drain()
    resumed = [entry for entry in tb.board.triggers.values() if entry.trigger.seq >= 0x200]
    assert len(resumed) == len(KEYS), f"{len(resumed)} triggers after eng_resume"
    await tb.finish()
