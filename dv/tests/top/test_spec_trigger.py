# ============================================================================
# test_spec_trigger.py
# Regulators, halt, counters, registers and log bursts
# ============================================================================

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

from ofgmodel import host
from ofgmodel import params as p
from ofgmodel.feed import build_payload
from ofgmodel.frames import truncated, udp_frame, with_fcs
from ofgmodel.profiles import all_buy_profile
from ofgtb import Testbench
from tbx_frames import send_with_controls
from tbx_host import bit, counter_delta, engine_light, first_switch, irq_pin, read_counters
from test_log import LogHost, check_records, mixed_datagram, mixed_engine

GLOBAL = 64
KEY_BASE = 0x00E0_0000
UNMAPPED_KEY = 0x0EAD_0000
OUTCOMES = list(range(16, 24))
TRIGGERS, HALTED, DISABLED, NO_GROUP, NO_GLOBAL, BUSY, TABLE_FULL, CANCELS = OUTCOMES
LOG_WRITTEN, RING_FULL, FIFO_FULL = 34, 35, 36
REFUSED = 41
FRAME, BAD_FCS, ERROR_CHAR, FILTERED, FRAME_GOOD, FRAME_CUT = 0, 1, 2, 5, 43, 44
PAGE = 4096
RECORD = 16
MAX_BEATS = 16
MAX_BURSTS = 16
OKAY, SLVERR = 0, 2
SYNC_STAGES = 2


# ----------------------------------------------------------------------------
# Port rules
# ----------------------------------------------------------------------------
class StreamRules:
    """tlast on every record beat."""

    def __init__(self, tb):
        self.tb = tb
        self.beats = 0
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.tb.dut
        while True:
            await RisingEdge(dut.clk)
            if bit(dut.m_axis_tvalid) and bit(dut.m_axis_tready):
                self.beats += 1
                last = dut.m_axis_tlast.value
                if not (last.is_resolvable and int(last) == 1):
                    self.tb.board.error(f"record beat at cycle {self.tb.cycle} with tlast {last}")


class ManagerRules:
    """Write bursts of the log and read bursts of the loader against the port rules.

    Every AW is checked for its fixed fields, length, ring and page limits and,
    when follow is set, for starting at the slot after the burst before it.
    """

    def __init__(self, tb, start, end, follow=True):
        self.tb = tb
        self.follow = follow
        self.restart(start, end)
        self.bursts = 0
        self.responses = 0
        self.most_outstanding = 0
        self.longest = 0
        self.reads = 0
        self.last_beats = 0
        self.most_reads = 0
        self.lengths = []
        self.issued = []
        self.out_of_reset = 0
        cocotb.start_soon(self._run())

    def restart(self, start, end):
        self.start = start
        self.end = end
        self.next_address = start
        self.open = []

    def error(self, text):
        self.tb.board.error(f"m_axi cycle {self.tb.cycle}: {text}")

    async def _run(self):
        dut = self.tb.dut
        while True:
            await RisingEdge(dut.clk)
            # the first cycle after the release has its own test
            self.out_of_reset = self.out_of_reset + 1 if bit(dut.rst_n) else 0
            if self.out_of_reset <= SYNC_STAGES + 1:
                continue
            if not bit(dut.m_axi_bready):
                self.error("bready low outside reset")

            # data beats belong to addresses taken in earlier cycles
            if bit(dut.m_axi_wvalid) and bit(dut.m_axi_wready):
                self._beat(dut)
            if bit(dut.m_axi_awvalid) and bit(dut.m_axi_awready):
                self._address(dut)
            if bit(dut.m_axi_bvalid) and bit(dut.m_axi_bready):
                self.responses += 1
            outstanding = self.bursts - self.responses
            self.most_outstanding = max(self.most_outstanding, outstanding)
            if outstanding > MAX_BURSTS:
                self.error(f"{outstanding} write bursts wait for a response")

            if bit(dut.m_axi_arvalid) and bit(dut.m_axi_arready):
                self._read(dut)
            if bit(dut.m_axi_rvalid) and bit(dut.m_axi_rready) and bit(dut.m_axi_rlast):
                self.last_beats += 1
            in_flight = self.reads - self.last_beats
            self.most_reads = max(self.most_reads, in_flight)
            if in_flight > 16:
                self.error(f"{in_flight} read bursts in flight")

    def _address(self, dut):
        address = int(dut.m_axi_awaddr.value)
        beats = int(dut.m_axi_awlen.value) + 1
        fields = (int(dut.m_axi_awid.value), int(dut.m_axi_awsize.value),
                  int(dut.m_axi_awburst.value), int(dut.m_axi_awcache.value),
                  int(dut.m_axi_awprot.value))
        self.bursts += 1
        self.longest = max(self.longest, beats)
        self.lengths.append(beats)
        self.issued.append((self.tb.cycle, address, beats))
        last = address + RECORD * beats - 1
        if fields != (0, 4, 1, 0b0011, 0):
            self.error(f"AW (id, size, burst, cache, prot) {fields}")
        if beats > MAX_BEATS:
            self.error(f"AW of {beats} beats")
        if address % RECORD or not self.start <= address or last >= self.end:
            self.error(f"AW {address:#x} + {beats} beats outside the ring "
                       f"{self.start:#x} to {self.end:#x}")
        if address // PAGE != last // PAGE:
            self.error(f"AW {address:#x} + {beats} beats crosses a 4 KB boundary")
        if self.follow and address != self.next_address:
            self.error(f"AW {address:#x}, expected the next slot at {self.next_address:#x}")
        self.next_address = last + 1 if last + 1 < self.end else self.start
        self.open.append([self.tb.cycle, beats])

    def _beat(self, dut):
        if not self.open:
            self.error("write data beat ahead of its address")
            return
        burst = self.open[0]
        if burst[0] >= self.tb.cycle:
            self.error("write data beat in the cycle of its address")
        strobe = int(dut.m_axi_wstrb.value)
        if strobe != 0xFFFF:
            self.error(f"wstrb {strobe:#06x}")
        burst[1] -= 1
        if bit(dut.m_axi_wlast) != int(burst[1] == 0):
            self.error(f"wlast {bit(dut.m_axi_wlast)} with {burst[1]} beats left in the burst")
        if burst[1] == 0:
            self.open.pop(0)

    def _read(self, dut):
        address = int(dut.m_axi_araddr.value)
        beats = int(dut.m_axi_arlen.value) + 1
        size, burst = int(dut.m_axi_arsize.value), int(dut.m_axi_arburst.value)
        self.reads += 1
        if (size, burst) != (4, 1):
            self.error(f"AR size {size} burst {burst}")
        if address // PAGE != (address + RECORD * beats - 1) // PAGE:
            self.error(f"AR {address:#x} + {beats} beats crosses a 4 KB boundary")


# ----------------------------------------------------------------------------
# Regulators and traffic
# ----------------------------------------------------------------------------
async def fill(tb, index, sigma):
    """Bucket full at sigma, then no refill."""
    await tb.reg_set(index, sigma, 1, 1)
    await ClockCycles(tb.dut.clk, sigma + 16)
    await tb.reg_set(index, sigma, 0, 1)


async def mapped_engine(tb, profile, keys, groups):
    """Bank 0 active with keys on slots 1.. in the given groups, regulators untouched."""
    await tb.load(0, profile)
    for slot, (key, group) in enumerate(zip(keys, groups)):
        await tb.inst_map(key, slot + 1, group)
    await tb.commit(0)


async def outcome(tb, profile, seq, keys, idle=80):
    """One datagram of these keys; counters 16 to 23 it moved."""
    before = await read_counters(tb, OUTCOMES)
    tb.send(tb.datagram(seq, tb.bodies(profile, keys)))
    await tb.drain(idle)
    delta = counter_delta(before, await read_counters(tb, OUTCOMES))
    return seq + len(keys), delta


def expect(delta, what, **counts):
    """Exact counts of the named outcomes, zero for every other suppression."""
    names = {"triggers": TRIGGERS, "halted": HALTED, "disabled": DISABLED,
             "no_group": NO_GROUP, "no_global": NO_GLOBAL, "busy": BUSY, "table": TABLE_FULL}
    wanted = {index: 0 for index in (HALTED, DISABLED, NO_GROUP, NO_GLOBAL, BUSY, TABLE_FULL)}
    wanted.update({names[name]: value for name, value in counts.items()})
    seen = {index: delta[index] for index in wanted}
    assert seen == wanted, f"{what}: counters {seen}, expected {wanted}"


# ============================================================================
# Token count floored at zero under a reg_set
# ============================================================================
@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_token_floor_after_close_while_presented(dut):
    """A trigger holds the last token of its group with tready low, and reg_set
    closes the group before the handshake. The take at the handshake finds no
    token and must leave the count at zero, so a later reg_set that raises
    sigma without refill passes nothing."""
    tb = Testbench(dut, seed=2101, strict=False, watchdog=120_000)
    StreamRules(tb)
    await tb.start()
    profile = all_buy_profile(3, seed=2101)
    key = KEY_BASE + 1
    await mapped_engine(tb, profile, [key], [6])
    await tb.reg_set(GLOBAL, 255, 255, 255)
    await fill(tb, 6, 1)

    # trigger presented, then the group closed under it
    tb.sink.pause = True
    tb.send(tb.datagram(0x100, tb.bodies(profile, [key])))
    await tb.wait_until(lambda: bit(dut.m_axis_tvalid) == 1, 3000, "trigger tvalid")
    await tb.reg_set(6, 0, 0, 1)
    closed = tb.cycle
    tb.sink.pause = False
    await tb.drain(100)
    await tb.check_deferred()
    presented = [entry.trigger for entry in tb.board.triggers.values()]
    assert len(presented) == 1, f"{len(presented)} triggers from the first buy"
    assert presented[0].ready_cycle > closed, \
        f"setup: handshake at {presented[0].ready_cycle}, reg_set status at {closed}"

    # sigma raised without refill keeps the count of zero
    await tb.reg_set(6, 5, 0, 1)
    seq, delta = await outcome(tb, profile, 0x200, [key] * 6)
    expect(delta, "after the take from an empty bucket", triggers=0, no_group=6)

    # five real tokens pass five
    await fill(tb, 6, 5)
    seq, delta = await outcome(tb, profile, seq, [key] * 7)
    expect(delta, "after filling five tokens", triggers=5, no_group=2)
    await tb.finish()


# ============================================================================
# reg_set keeps the count and never refills
# ============================================================================
@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_reg_set_keeps_count(dut):
    """Raising sigma keeps the two tokens held, lowering it clips eight to
    three, and every refused reg_set (REG_ARG) leaves its regulator as it was."""
    tb = Testbench(dut, seed=2102, strict=False, watchdog=150_000)
    StreamRules(tb)
    await tb.start()
    profile = all_buy_profile(3, seed=2102)
    keys = [KEY_BASE + 0x10, KEY_BASE + 0x11]
    await mapped_engine(tb, profile, keys, [1, 2])
    await tb.reg_set(GLOBAL, 255, 255, 255)

    # sigma 2 to 8 without refill
    await fill(tb, 1, 2)
    await tb.reg_set(1, 8, 0, 1)
    seq, delta = await outcome(tb, profile, 0x300, [keys[0]] * 5)
    await tb.check_deferred()
    expect(delta, "sigma raised from 2 to 8", triggers=2, no_group=3)

    # sigma 8 to 3 without refill
    await fill(tb, 2, 8)
    await tb.reg_set(2, 3, 0, 1)
    seq, delta = await outcome(tb, profile, seq, [keys[1]] * 6)
    expect(delta, "sigma lowered from 8 to 3", triggers=3, no_group=3)

    # refused arguments, the regulator index as detail
    for index, sigma, num, den in ((2, 255, 1, 0), (2, 255, 9, 8), (65, 255, 1, 1),
                                   (127, 255, 1, 1)):
        status = await tb.reg_set(index, sigma, num, den)
        assert (status.code, status.detail) == (p.OFG_ST_REG_ARG, index), \
            f"reg_set {index} sigma {sigma} rho {num}/{den}: code {status.code:#04x} " \
            f"detail {status.detail}"
    await ClockCycles(dut.clk, 300)
    seq, delta = await outcome(tb, profile, seq, [keys[1]] * 3)
    expect(delta, "after refused reg_set commands", triggers=0, no_group=3)
    await tb.finish()


# ============================================================================
# Closed regulators and the order of suppression reasons
# ============================================================================
@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_regulators_closed_from_reset(dut):
    """Every regulator is closed after reset. A buy finding both its group and
    the global regulator empty counts as no group token, a group with tokens
    and a closed global regulator as no global token, and sigma 0 stays closed
    at any rho."""
    tb = Testbench(dut, seed=2103, strict=False, watchdog=200_000)
    StreamRules(tb)
    await tb.start()
    profile = all_buy_profile(3, seed=2103)
    keys = [KEY_BASE + 0x20, KEY_BASE + 0x21]
    await mapped_engine(tb, profile, keys, [0, 1])

    seq, delta = await outcome(tb, profile, 0x400, [keys[0]] * 4)
    await tb.check_deferred()
    expect(delta, "no reg_set since reset", triggers=0, no_group=4)

    await tb.reg_set(0, 255, 255, 255)
    await ClockCycles(dut.clk, 300)
    seq, delta = await outcome(tb, profile, seq, [keys[0]] * 3)
    expect(delta, "group open, global closed", triggers=0, no_global=3)

    await tb.reg_set(1, 0, 255, 255)
    await tb.reg_set(GLOBAL, 255, 255, 255)
    await ClockCycles(dut.clk, 300)
    seq, delta = await outcome(tb, profile, seq, [keys[1]] * 3)
    expect(delta, "sigma 0 at rho 1", triggers=0, no_group=3)
    seq, delta = await outcome(tb, profile, seq, [keys[0]] * 3)
    expect(delta, "both open", triggers=3)

    # reset closes what was open
    await tb.reset()
    await tb.configure()
    await mapped_engine(tb, profile, keys, [0, 1])
    seq, delta = await outcome(tb, profile, seq, [keys[0]] * 3)
    await tb.check_deferred()
    expect(delta, "after a second reset", triggers=0, no_group=3)
    await tb.finish()


# ============================================================================
# Refill rate under steady demand
# ============================================================================
RATE_SIGMA, RATE_NUM, RATE_DEN = 2, 3, 40
RATE_GROUP = 9
RATE_DATAGRAMS = 20
RATE_MESSAGES = 42
# decision spacing and pipeline between a new token and its handshake
RATE_SLACK = 60


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_regulator_rate_matches_rho(dut):
    """Buys every few cycles on one group with sigma 2 and rho 3/40. The
    triggers must stay within sigma + rho t in every window and must also
    reach that rate, so a refill that loses fractions or waits a cycle too
    long is caught."""
    tb = Testbench(dut, seed=2104, strict=False, watchdog=300_000)
    StreamRules(tb)
    await tb.start()
    profile = all_buy_profile(3, seed=2104)
    key = KEY_BASE + 0x30
    await mapped_engine(tb, profile, [key], [RATE_GROUP])
    await tb.reg_set(GLOBAL, 255, 255, 255)
    await tb.reg_set(RATE_GROUP, RATE_SIGMA, RATE_NUM, RATE_DEN)
    await ClockCycles(dut.clk, RATE_SIGMA * RATE_DEN // RATE_NUM + 40)

    before = await read_counters(tb, OUTCOMES)
    seq = 0x1000
    for _ in range(RATE_DATAGRAMS):
        tb.send(tb.datagram(seq, tb.bodies(profile, [key] * RATE_MESSAGES)))
        seq += RATE_MESSAGES
    await tb.drain(200)
    await tb.check_deferred()
    delta = counter_delta(before, await read_counters(tb, OUTCOMES))

    handshakes = sorted(tb.board.handshakes.get(("group", RATE_GROUP), []))
    demand_end = max(timing.end_cycle for timing in tb.timings.values())
    first = handshakes[0]
    produced = RATE_NUM * (demand_end - first - RATE_SLACK) // RATE_DEN
    least = RATE_SIGMA + produced - 1
    most = RATE_SIGMA + RATE_NUM * (handshakes[-1] - first + 1) // RATE_DEN
    offered = RATE_DATAGRAMS * RATE_MESSAGES
    tb.log.info("%d triggers from cycle %d, demand to %d: expected %d to %d", len(handshakes),
                first, demand_end, least, most)
    tb.board.check_regulator("group", RATE_GROUP, RATE_SIGMA, RATE_NUM, RATE_DEN)
    assert least <= len(handshakes) <= most, \
        f"{len(handshakes)} triggers, sigma {RATE_SIGMA} rho {RATE_NUM}/{RATE_DEN} gives " \
        f"{least} to {most}"
    expect(delta, "steady demand", triggers=len(handshakes), no_group=offered - len(handshakes))
    await tb.finish()


# ============================================================================
# Halt: suppression reason and no refund
# ============================================================================
HALT_GROUP = 3
HALT_TOKENS = 3
LONG_BODY = 1000


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_halt_counts_and_keeps_tokens(dut):
    """Two triggers leave, then eng_halt acts before their frame ends. Both get
    a cancel, buys while halted count as halted also for an unmapped key,
    ENGINE shows the halt, and after eng_resume the group holds only the token
    the two cancelled triggers left."""
    tb = Testbench(dut, seed=2105, strict=False, watchdog=150_000)
    StreamRules(tb)
    await tb.start()
    profile = all_buy_profile(3, seed=2105)
    key = KEY_BASE + 0x40
    await mapped_engine(tb, profile, [key], [HALT_GROUP])
    await tb.reg_set(GLOBAL, 255, 255, 255)
    await fill(tb, HALT_GROUP, HALT_TOKENS)
    seq, _delta = await outcome(tb, profile, 0x500, [UNMAPPED_KEY])
    await tb.check_deferred()

    # two triggers, the frame kept open by a long unknown message
    for index, word in enumerate(host.eng_halt(tb.next_tag())):
        await tb.write(p.OFG_REG_DESC0 + 4 * index, word)
    long_body = tb.unknown_body(LONG_BODY)
    before = await read_counters(tb, OUTCOMES)
    tb.send(tb.datagram(seq, tb.bodies(profile, [key, key]) + [long_body]))
    seq += 3
    await tb.wait_until(lambda: len(tb.records) >= 2, 3000, "two triggers")
    tb.model.halt()
    await tb.write(p.OFG_REG_DOORBELL, 1)
    halted_at = tb.cycle
    tb.board.halted(halted_at)
    opened = [record for record in tb.records if record.kind == p.OFG_REC_TRIGGER]
    end = tb.timings[opened[0].stamp].end_cycle
    assert end > halted_at + 8, f"setup: frame ends at {end}, halt at {halted_at}"
    engine, _resp = await tb.read(p.OFG_REG_ENGINE)
    assert engine & 1, f"ENGINE {engine:#x} without the halted bit"

    # buys while halted, an unmapped one among them
    tb.send(tb.datagram(seq, tb.bodies(profile, [key] * 3 + [UNMAPPED_KEY] * 2)))
    seq += 5
    await tb.drain(100)
    delta = counter_delta(before, await read_counters(tb, OUTCOMES))
    closes = [tb.board.triggers[record.key].closed for record in opened]
    assert all(close is not None and close.kind == p.OFG_REC_CANCEL for close in closes), \
        f"records after the halt: {[str(close) for close in closes]}"
    assert (delta[TRIGGERS], delta[CANCELS]) == (2, 2), f"counters {delta}"
    expect(delta, "while halted", triggers=2, halted=5)

    await tb.resume()
    engine, _resp = await tb.read(p.OFG_REG_ENGINE)
    assert not engine & 1, f"ENGINE {engine:#x} still halted after eng_resume"
    seq, delta = await outcome(tb, profile, seq, [key] * 3)
    expect(delta, "after eng_resume", triggers=HALT_TOKENS - 2, no_group=2)
    await tb.finish()


# ============================================================================
# Frame good and frame cut short counters
# ============================================================================
@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_frame_good_and_cut_counters(dut):
    """Good, bad-FCS, cut, cut with a bad FCS, cut and filtered, and
    error-character frames. A cut frame that fails the destination checks
    gets no truncation check and is good, and counter 0 equals counter 43 plus
    the bad frames."""
    tb = Testbench(dut, seed=2106, watchdog=150_000)
    StreamRules(tb)
    await tb.start()
    profile = all_buy_profile(2, seed=2106)
    keys = [KEY_BASE + 0x50 + index for index in range(3)]
    await engine_light(tb, profile, keys)
    await first_switch(tb, profile, keys)
    rx = tb.model.rx
    counters = [FRAME, BAD_FCS, ERROR_CHAR, 3, 4, FILTERED, FRAME_GOOD, FRAME_CUT]
    before = await read_counters(tb, counters)

    seq = 0x600

    def frame(port=None):
        nonlocal seq
        payload = build_payload(seq, tb.bodies(profile, keys * 2), tb.model.feed)
        seq += 2 * len(keys)
        return udp_frame(payload, rx, port=port)

    tb.send(with_fcs(frame()), note="good")
    tb.send(with_fcs(frame(), corrupt=True), note="bad FCS")
    tb.send(truncated(with_fcs(frame()), 24), note="cut")
    cut_bad = bytearray(truncated(with_fcs(frame()), 24))
    cut_bad[-1] ^= 0xFF
    tb.send(bytes(cut_bad), note="cut, bad FCS")
    tb.send(truncated(with_fcs(frame(port=rx.udp_port + 1)), 24), note="cut, filtered")
    plain = frame()
    send_with_controls(tb, plain, {len(plain) - 10: 0xFE}, note="error character")
    tb.send(with_fcs(frame()), note="good")
    await tb.drain(100)

    delta = counter_delta(before, await read_counters(tb, counters))
    wanted = {FRAME: 7, BAD_FCS: 2, ERROR_CHAR: 1, 3: 0, 4: 0, FILTERED: 1, FRAME_GOOD: 3,
              FRAME_CUT: 2}
    tb.log.info("frame counters %s", delta)
    assert delta == wanted, f"frame counters {delta}, expected {wanted}"
    bad = 4
    assert delta[FRAME] == delta[FRAME_GOOD] + bad, "counter 0 is not 43 plus the bad frames"
    await tb.finish()


# ============================================================================
# Register reset values and access types
# ============================================================================
RESET_VALUES = [
    (0x0000, 0x4F46_4731), (0x0004, 0x0002_0100), (0x0010, 0), (0x0014, 0), (0x0020, 0),
    (0x0024, 0), (0x002C, 0), (0x0030, 0), (0x0034, 0), (0x0038, 0), (0x003C, 0),
    (0x0124, 16), (0x0128, 0), (0x012C, 0), (0x0200, 0x0004_0010), (0x0204, 0),
    (0x0208, 0x0000_0003), (0x0210, 0), (0x0300, 0), (0x0304, 0x2), (0x0308, 0), (0x030C, 0),
    (0x0310, 0), (0x0314, 0), (0x0318, 0),
] + [(0x0100 + 4 * index, 0) for index in range(8)] \
  + [(0x0220 + 4 * index, 0) for index in range(8)] \
  + [(0x0400 + 4 * index, 0) for index in range(64)]

# address, value written, mask of the bits the register keeps
READ_BACK = [
    (0x0014, 0xFFFF_FFFF, 0x7F, 0xFFFF_FFFF),
    (0x0308, 0xFFFF_FFFF, 0xFFFF_FFF0, 0xFFFF_FFFF),
    (0x030C, 0x89AB_CDEF, 0x89AB_CDEF, 0xFFFF_FFFF),
    (0x0310, 0x00AB_CDEF, 0x00AB_CDEF, 0x00FF_FFFF),
    (0x0318, 0x0000_0005, 0x0000_0005, 0x00FF_FFFF),
    (0x0204, 0x0000_A5C3, 0x0000_A5C3, 0x0000_FFFF),
    (0x0208, 0x0ABC_0006, 0x0ABC_0006, 0x0FFF_0007),
    (0x0210, 0x0000_005A, 0x0000_005A, 0x0000_00FF),
] + [(0x0100 + 4 * index, 0x1111_1111 * (index + 1), 0x1111_1111 * (index + 1), 0xFFFF_FFFF)
     for index in range(8)] \
  + [(0x0220 + 4 * index, 0xE000_0001 + index, 0xE000_0001 + index, 0xFFFF_FFFF)
     for index in range(8)]

READ_ONLY = [0x0000, 0x0004, 0x0020, 0x0024, 0x0030, 0x0034, 0x0038, 0x003C, 0x012C, 0x0304,
             0x0314, 0x0400, 0x0400 + 4 * 8, 0x0400 + 4 * 24]


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_register_resets_and_access(dut):
    """Reset value of every listed register, read-back of the RW ones with their
    reserved bits, writes to read-only registers, the FEED refusal, and the
    refused-doorbell counter."""
    tb = Testbench(dut, seed=2107, watchdog=150_000)
    await tb.reset()
    # a wrong reset value is reported and the access checks still run
    for address, value in RESET_VALUES:
        seen, response = await tb.read(address)
        if (seen, response) != (value, OKAY):
            tb.board.error(f"reset value of {address:#06x}: {seen:#x} resp {response}, "
                           f"expected {value:#x}")
    if irq_pin(tb) != 0:
        tb.board.error("irq high after reset")
    wrong = []

    # read-write registers
    for address, value, kept, mask in READ_BACK:
        response = await tb.write(address, value)
        seen, _resp = await tb.read(address)
        if response != OKAY or seen & mask != kept:
            wrong.append(f"{address:#06x}: wrote {value:#x} resp {response}, read {seen:#x}, "
                         f"expected {kept:#x} under {mask:#x}")
    assert not wrong, f"{len(wrong)} registers read back wrong: {wrong[:6]}"
    await tb.write(0x0014, 0)
    await tb.write(0x0208, 0x0000_0003)
    await tb.write(0x0318, 0)

    # FEED takes type_off 0 to 15 only
    accepted = 0x0F02_0308
    assert await tb.write(0x0200, accepted) == OKAY
    for value in (0x1004_0010, 0xFF04_0010):
        response = await tb.write(0x0200, value)
        seen, _resp = await tb.read(0x0200)
        assert (response, seen) == (SLVERR, accepted), \
            f"FEED write {value:#x}: resp {response}, FEED {seen:#x}"
    await tb.configure()

    # read-only registers, some counts nonzero first
    # the messages wait for the key map walk after reset
    tb.send(tb.datagram(0x700, tb.bodies(all_buy_profile(3, seed=2107), [KEY_BASE] * 3)))
    await tb.drain(100)
    for _ in range(400):
        retired, _resp = await tb.read(0x0400 + 4 * 24)
        if retired == 3:
            break
        await ClockCycles(dut.clk, 16)
    assert retired == 3, f"{retired} of 3 messages retired"
    responses = {}
    for address in READ_ONLY:
        before, _resp = await tb.read(address)
        responses[address] = await tb.write(address, 0xFFFF_FFFF if before == 0 else 0)
        after, _resp = await tb.read(address)
        if after != before:
            wrong.append(f"{address:#06x}: {before:#x} became {after:#x} after a write")
    tb.log.info("write responses of read-only registers: %s",
                {f"{address:#06x}": response for address, response in responses.items()})
    assert not wrong, f"read-only registers changed by a write: {wrong}"
    frames, _resp = await tb.read(0x0400)
    assert frames == 1, f"STATS0 {frames} after one frame"
    response = await tb.write(0x0124, 0x1F)
    credit, _resp = await tb.read(0x0124)
    assert credit == 16, f"CREDIT {credit:#x} after a write of its count bits"
    word, _resp = await tb.read(0x0128)
    assert word == 0, f"empty STATUS reads {word:#x}"

    # sixteen unread status words, then a refused doorbell
    tags = [await tb.reg_set(4 + index, 4, 1, 2, wait=False) for index in range(16)]
    await ClockCycles(dut.clk, 100)
    count, _resp = await tb.read(0x012C)
    credit, _resp = await tb.read(0x0124)
    assert (count, credit) == (16, 0), f"STATUS_CNT {count}, CREDIT {credit:#x}"
    await tb.doorbell(host.reg_set(tb.next_tag(), 30, 4, 1, 2))
    await tb.halt()
    await tb.resume()
    refused, _resp = await tb.read(0x0400 + 4 * REFUSED)
    credit, _resp = await tb.read(0x0124)
    count, _resp = await tb.read(0x012C)
    assert (refused, credit, count) == (1, 0x100, 16), \
        f"counter 41 {refused}, CREDIT {credit:#x}, STATUS_CNT {count} after one refusal"
    for tag in tags:
        await tb.wait_status(tag)
    credit, _resp = await tb.read(0x0124)
    assert credit == 0x110, f"CREDIT {credit:#x} with every status read"
    await tb.write(0x0124, 0x100)
    credit, _resp = await tb.read(0x0124)
    status, _resp = await tb.read(0x0010)
    assert (credit, status & 2) == (16, 0), f"CREDIT {credit:#x}, IRQ_STATUS {status:#x}"
    await tb.finish()


# ============================================================================
# Log ring locked while in use
# ============================================================================
LOCK_BASE = 0x7_3000_0000
LOCK_OTHER = 0x7_3100_0000
LOCK_SIZE = 64
NEW_SIZE = 16


async def log_busy(tb):
    value, _resp = await tb.read(p.OFG_REG_LOG_STATUS)
    return value & 1


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_log_ring_locked_while_enabled(dut):
    """LOG_BASE and LOG_SIZE writes while logging is enabled, and while it is
    disabled with records still queued, answer OKAY and change nothing. The
    queued records are written to the old ring after the disable, messages
    released while disabled get no record and no drop count, and a LOG_SIZE
    write once idle moves the ring and restarts it at slot 0 with phase 1."""
    tb = Testbench(dut, seed=2108, watchdog=300_000)
    StreamRules(tb)
    await tb.start()
    profile = await mixed_engine(tb, 2108)
    rules = ManagerRules(tb, LOCK_BASE, LOCK_BASE + RECORD * LOCK_SIZE)
    ring = LogHost(tb, LOCK_BASE, LOCK_SIZE)
    await ring.start()
    before = await read_counters(tb, [LOG_WRITTEN, RING_FULL, FIFO_FULL])

    # records queued behind a held W channel
    tb.ram.write_if.w_channel.pause = True
    seq = 0x800
    for _ in range(2):
        tb.send(mixed_datagram(tb, profile, seq, 10))
        seq += 10
    await tb.drain(100)
    logged = tb.board.order[ring.first:]
    assert await log_busy(tb), "setup: LOG_STATUS.busy clear with W held"
    index, _resp = await tb.read(p.OFG_REG_LOG_WR_INDEX)

    async def locked(what):
        for address, value in ((p.OFG_REG_LOG_BASE_LO, LOCK_OTHER & 0xFFFF_FFFF),
                               (p.OFG_REG_LOG_BASE_HI, LOCK_OTHER >> 32),
                               (p.OFG_REG_LOG_SIZE, NEW_SIZE)):
            response = await tb.write(address, value)
            assert response == OKAY, f"{what}: write of {address:#06x} answered {response}"
        seen = []
        for address in (p.OFG_REG_LOG_BASE_LO, p.OFG_REG_LOG_BASE_HI, p.OFG_REG_LOG_SIZE,
                        p.OFG_REG_LOG_WR_INDEX):
            value, _resp = await tb.read(address)
            seen.append(value)
        wanted = [LOCK_BASE & 0xFFFF_FFFF, LOCK_BASE >> 32, LOCK_SIZE, index]
        assert seen == wanted, f"{what}: (BASE_LO, BASE_HI, SIZE, WR_INDEX) " \
                               f"{[hex(value) for value in seen]}, expected " \
                               f"{[hex(value) for value in wanted]}"

    await locked("enabled")
    await tb.write(p.OFG_REG_LOG_CTRL, 0)
    assert await log_busy(tb), "setup: LOG_STATUS.busy clear after the disable"
    await locked("disabled and busy")

    # released while disabled
    tb.send(mixed_datagram(tb, profile, seq, 5))
    seq += 5
    await tb.drain(100)

    # queued records land in the old ring
    tb.ram.write_if.w_channel.pause = False
    for _ in range(200):
        if not await log_busy(tb):
            break
        await ClockCycles(dut.clk, 16)
    assert not await log_busy(tb), "LOG_STATUS.busy still set after W was released"
    await ring.collect()
    check_records(tb, ring, logged)
    delta = counter_delta(before, await read_counters(tb, [LOG_WRITTEN, RING_FULL, FIFO_FULL]))
    assert delta == {LOG_WRITTEN: len(logged), RING_FULL: 0, FIFO_FULL: 0}, \
        f"log counters {delta} for {len(logged)} records queued before the disable"
    stray = tb.ram.read(LOCK_OTHER, RECORD * NEW_SIZE)
    assert stray == bytes(len(stray)), "records written to the ring of an ignored write"

    # idle: the new ring takes, from slot 0 and phase 1
    moved = LogHost(tb, LOCK_OTHER, NEW_SIZE)
    rules.restart(LOCK_OTHER, LOCK_OTHER + RECORD * NEW_SIZE)
    await moved.start()
    seen = []
    for address in (p.OFG_REG_LOG_BASE_LO, p.OFG_REG_LOG_BASE_HI, p.OFG_REG_LOG_SIZE,
                    p.OFG_REG_LOG_WR_INDEX):
        value, _resp = await tb.read(address)
        seen.append(value)
    assert seen == [LOCK_OTHER & 0xFFFF_FFFF, LOCK_OTHER >> 32, NEW_SIZE, 0], \
        f"idle ring registers {[hex(value) for value in seen]}"
    tb.send(mixed_datagram(tb, profile, seq, 6))
    await tb.drain(100)
    await moved.collect()
    check_records(tb, moved, tb.board.order[moved.first:])
    await tb.finish()


# ============================================================================
# Log bursts on the AXI4 write channels
# ============================================================================
# slot 35 of the ring starts a 4 KB page
BURST_BASE = 0x7_2000_0000 + PAGE - 35 * RECORD
BURST_SIZE = 40
HELD_MESSAGES = 30


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_log_bursts_keep_axi_rules(dut):
    """Write responses held while thirty records are written, then addresses
    held while thirty more queue, so the bursts that follow end at the 4 KB
    boundary inside the ring, at the ring end and at 16 beats, then free
    running around the ring. Every burst is checked at the port and every
    record in memory."""
    tb = Testbench(dut, seed=2109, watchdog=400_000)
    StreamRules(tb)
    rules = ManagerRules(tb, BURST_BASE, BURST_BASE + RECORD * BURST_SIZE)
    await tb.start()
    profile = await mixed_engine(tb, 2109)
    ring = LogHost(tb, BURST_BASE, BURST_SIZE)
    await ring.start()
    running = [True]
    follower = cocotb.start_soon(ring.follow(lambda: not running[0]))
    before = await read_counters(tb, [LOG_WRITTEN, RING_FULL, FIFO_FULL])
    seq = 0x900

    # responses held
    tb.ram.write_if.b_channel.pause = True
    for _ in range(HELD_MESSAGES // 10):
        tb.send(mixed_datagram(tb, profile, seq, 10))
        seq += 10
    await tb.drain(200)
    held = rules.most_outstanding
    tb.ram.write_if.b_channel.pause = False
    await ClockCycles(dut.clk, 400)
    tb.log.info("responses held: %d bursts waited at most, bursts (cycle, address, beats) %s",
                held, [(cycle, f"{address:#x}", beats) for cycle, address, beats in rules.issued])
    assert held >= 2, f"setup: {held} bursts waited for a response"

    # addresses held, the ring empty and the write index at slot 30
    await ClockCycles(dut.clk, 200)
    index, _resp = await tb.read(p.OFG_REG_LOG_WR_INDEX)
    assert index == HELD_MESSAGES % BURST_SIZE, f"setup: LOG_WR_INDEX {index}"
    first_burst = len(rules.lengths)
    tb.ram.write_if.aw_channel.pause = True
    for _ in range(HELD_MESSAGES // 10):
        tb.send(mixed_datagram(tb, profile, seq, 10))
        seq += 10
    await tb.drain(200)
    tb.ram.write_if.aw_channel.pause = False
    await ClockCycles(dut.clk, 400)
    # the first burst may have been presented with the first record alone
    lengths = rules.lengths[first_burst:]
    lead = lengths[0] if lengths else 0
    wanted = ([lead, 5 - lead] if 0 < lead < 5 else [5]) + [5, 16, 4]
    tb.log.info("bursts after the held addresses: %s", lengths)
    assert lengths == wanted, f"bursts {lengths}, expected {wanted}: to the ring end, " \
                              f"to the 4 KB boundary, then the rest"

    # free running, several passes
    for _ in range(8):
        tb.send(mixed_datagram(tb, profile, seq, 10))
        seq += 10
    await tb.drain(200)
    running[0] = False
    await follower
    delta = counter_delta(before, await read_counters(tb, [LOG_WRITTEN, RING_FULL, FIFO_FULL]))
    logged = tb.board.order[ring.first:]
    check_records(tb, ring, logged)
    tb.log.info("%d records, %d bursts, longest %d, %d passes, counters %s", len(ring.records),
                rules.bursts, rules.longest, ring.ring.passes, delta)
    assert delta == {LOG_WRITTEN: len(logged), RING_FULL: 0, FIFO_FULL: 0}, f"counters {delta}"
    assert rules.bursts == rules.responses, f"{rules.bursts} bursts, {rules.responses} responses"
    await tb.finish()




# ============================================================================
# bready at the reset release
# ============================================================================
@cocotb.test(timeout_time=1, timeout_unit="ms")
async def test_bready_from_release(dut):
    """rst_n rises between two edges. The synchronized reset is released at the
    second rising edge after that, rready opens at that edge, and bready and the
    AXI4-Lite readies open at the third, after which they stay open."""
    tb = Testbench(dut, seed=2110, watchdog=2_000)
    await ClockCycles(dut.clk, 8)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    seen = []
    for edge in range(1, 7):
        await RisingEdge(dut.clk)
        await ReadOnly()
        seen.append((edge, bit(dut.m_axi_rready), bit(dut.m_axi_bready),
                     bit(dut.s_axil_awready), bit(dut.s_axil_wready),
                     bit(dut.s_axil_arready)))
    tb.log.info("(edge, rready, bready, awready, wready, arready) after rst_n rose: %s", seen)

    expected = [(1, 0, 0, 0, 0, 0), (2, 1, 0, 0, 0, 0)] + \
               [(edge, 1, 1, 1, 1, 1) for edge in range(3, 7)]
    assert seen == expected, f"readies after the release {seen}, expected {expected}"
