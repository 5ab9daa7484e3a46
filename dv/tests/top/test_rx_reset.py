# ============================================================================
# test_rx_reset.py
# Reset inside a frame and starts around release
# ============================================================================

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from ofgmodel.profiles import all_buy_profile
from ofgtb import Testbench
from tbx_host import describe, engine_light, read_counters

KEYS = [0x0030_0000 + index for index in range(4)]
SYNC_STAGES = 2


async def reset_inside_frame(tb, profile, seq):
    """Assert rst_n a third of the way into a long frame and hold it past /T/."""
    tb.send(tb.datagram(seq, tb.bodies(profile, KEYS * 10)))
    await tb.wait_until(lambda: tb.xgmii.active, 2000, "frame start")
    await ClockCycles(tb.dut.clk, 60)
    tb.dut.rst_n.value = 0
    while tb.xgmii.active or not tb.xgmii.empty():
        await RisingEdge(tb.dut.clk)
    await ClockCycles(tb.dut.clk, 4)
    tb.pending.clear()
    tb.records.clear()
    tb.model.reset()
    tb.board.reset()
    tb.statuses.clear()


async def release_with_frame(tb, profile, seq, start_offset):
    """Release rst_n and put /S/ on the bus start_offset cycles later.

    rst_n rises in the middle of cycle m. The synchronizer releases the
    logic at the start of cycle m + 2, the first cycle a frame is received.
    """
    await FallingEdge(tb.dut.clk)
    released = tb.cycle
    tb.dut.rst_n.value = 1
    while tb.cycle < released + start_offset - 1:
        await FallingEdge(tb.dut.clk)
    tb.send(tb.datagram(seq, tb.bodies(profile, KEYS[:2])))
    await tb.wait_until(lambda: tb.timings, 50, "frame start")
    timing = next(iter(tb.timings.values()))
    # the monitor stamps the word of cycle n at the edge that ends it
    start = timing.start_cycle - 1
    return start - released


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_reset_mid_frame_then_frame_at_release(dut):
    tb = Testbench(dut, seed=321, strict=False)
    await tb.start()
    profile = all_buy_profile(3, seed=321)
    await engine_light(tb, profile, KEYS)

    # first cycle after the synchronized release: received
    await reset_inside_frame(tb, profile, 0x100)
    tb.timings.clear()
    offset = await release_with_frame(tb, profile, 0x200, SYNC_STAGES)
    assert offset == SYNC_STAGES, f"setup: /S/ landed {offset} cycles after the release"
    await tb.traffic_idle(100)
    counters = await read_counters(tb, [0, 1, 2, 3, 4, 5, 6, 7])
    tb.log.info("after /S/ in cycle m+%d: %s", offset, describe(counters))
    assert counters[0] == 1, f"frame counter {counters[0]}: frame at release not received"
    assert counters[1] == counters[2] == counters[3] == 0, describe(counters)
    assert counters[4] == 0, "good header counted as a header error"

    # last cycle still in reset: ignored
    await reset_inside_frame(tb, profile, 0x300)
    tb.timings.clear()
    offset = await release_with_frame(tb, profile, 0x400, SYNC_STAGES - 1)
    assert offset == SYNC_STAGES - 1, f"setup: /S/ landed {offset} cycles after the release"
    await tb.traffic_idle(100)
    counters = await read_counters(tb, [0, 1, 2, 3, 4, 5, 6, 7])
    tb.log.info("after /S/ in cycle m+%d: %s", offset, describe(counters))
    assert counters[0] == 0, f"frame counter {counters[0]}: frame started inside reset counted"

    # the engine runs normally after a reload
    tb.pending.clear()
    tb.records.clear()
    tb.model.reset()
    tb.board.reset()
    await tb.configure()
    await engine_light(tb, profile, KEYS)
    tb.send(tb.datagram(0x500, tb.bodies(profile, KEYS * 2)))
    await tb.drain()
    assert len(tb.board.triggers) == 8, f"{len(tb.board.triggers)} triggers after reset"
    await tb.finish()
