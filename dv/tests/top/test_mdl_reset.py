# ============================================================================
# test_mdl_reset.py
# Register accesses around the reset release
# ============================================================================

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from ofgmodel import params as p
from ofgmodel.profiles import all_buy_profile
from ofgtb import Testbench
from tbx_host import engine_light

KEYS = [0x00D0_0000 + index for index in range(2)]
SYNC_STAGES = 2
CHANNELS = ("aw", "w", "ar")

# Ready is checked in reset from the second edge, as in the checkers. When the
# synchronized reset starts low it has no falling edge, so in simulation the
# flops take it only at the first edge and cycle 0 shows their random state.
FIRST_CHECKED = 1


class HandshakeMonitor:
    """Cycle of every AXI4-Lite handshake and of the first valid per channel.

    Values are read just after the rising edge, so they belong to the cycle
    that edge ends; count is that cycle.
    """

    def __init__(self, dut):
        self.dut = dut
        self.count = 0
        self.first_valid = {}
        self.handshakes = {channel: [] for channel in CHANNELS}
        self.ready_in_reset = []
        self.reset_until = None
        cocotb.start_soon(self._run())

    def _bit(self, name):
        value = getattr(self.dut, f"s_axil_{name}").value
        return int(value) if value.is_resolvable else 0

    async def _run(self):
        while True:
            await RisingEdge(self.dut.clk)
            cycle = self.count
            self.count += 1
            for channel in CHANNELS:
                valid = self._bit(f"{channel}valid")
                ready = self._bit(f"{channel}ready")
                if valid and channel not in self.first_valid:
                    self.first_valid[channel] = cycle
                if valid and ready:
                    self.handshakes[channel].append(cycle)
                if ready and cycle >= FIRST_CHECKED and (self.reset_until is None
                                                         or cycle < self.reset_until):
                    self.ready_in_reset.append((channel, cycle))


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_axil_first_cycle_after_reset(dut):
    tb = Testbench(dut, seed=471)
    monitor = HandshakeMonitor(dut)
    await ClockCycles(dut.clk, 6)

    # A read waits from inside reset. A write and a read start in the first free cycle.
    early = cocotb.start_soon(tb.read(p.OFG_REG_VERSION))
    await ClockCycles(dut.clk, 4)
    await FallingEdge(dut.clk)
    released = monitor.count
    monitor.reset_until = released + SYNC_STAGES
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)
    write = cocotb.start_soon(tb.write(p.OFG_REG_UDP_PORT, 0x7531))
    read = cocotb.start_soon(tb.read(p.OFG_REG_ID))
    write_response = await write
    identity, read_response = await read
    version, early_response = await early
    port, _resp = await tb.read(p.OFG_REG_UDP_PORT)

    first = {channel: cycle - released for channel, cycle in monitor.first_valid.items()}
    taken = {channel: [cycle - released for cycle in cycles][:2]
             for channel, cycles in monitor.handshakes.items()}
    tb.log.info("first valid (cycles after rst_n rose): %s, handshakes: %s", first, taken)
    assert first["aw"] == SYNC_STAGES, f"setup: awvalid first high {first['aw']} cycles after rst_n"
    assert not monitor.ready_in_reset, f"ready inside reset: {monitor.ready_in_reset[:4]}"
    assert min(taken["ar"]) >= SYNC_STAGES, "read accepted before the release"
    assert (identity, read_response) == (p.OFG_ID_VALUE, 0), \
        f"ID {identity:#x} resp {read_response}"
    assert (version, early_response) == (p.OFG_VERSION_VALUE, 0), f"VERSION {version:#x}"
    assert write_response == 0 and port == 0x7531, f"UDP_PORT {port:#x} resp {write_response}"

    # the block works normally afterwards
    tb.model.reset()
    await tb.configure()
    profile = all_buy_profile(3, seed=471)
    await engine_light(tb, profile, KEYS)
    tb.send(tb.datagram(0x10, tb.bodies(profile, KEYS * 2)))
    await tb.drain()
    assert len(tb.board.triggers) == 4
    await tb.finish()
