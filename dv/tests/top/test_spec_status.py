# ============================================================================
# test_spec_status.py
# Counters, interrupts, log records and reset against the specification
# ============================================================================

from collections import deque

import cocotb
from cocotb.triggers import ClockCycles, Event, FallingEdge, RisingEdge
from cocotbext.axi.constants import AxiResp

from ofgmodel import host
from ofgmodel import params as p
from ofgmodel.canary import Vector, passing_vectors, vector_memory
from ofgmodel.ensemble import dealt_ensemble, shape_depth, shape_trees_per_group
from ofgmodel.image import build_image, image_crc
from ofgmodel.profile import MessageType, Profile, field_entry
from ofgmodel.profiles import BUY_ALWAYS, SELL_NEVER, all_buy_profile
from ofgmodel.vectors import canary_rows
from ofgtb import IMAGE_BASE, Testbench
from tbx_host import bit, counter_delta, engine_light, first_switch, read_counters
from tbx_profiles import key_entry
from test_log import LogHost, check_records

# ----------------------------------------------------------------------------
# Register map and field positions (Interface Specification, section 8)
# ----------------------------------------------------------------------------
ID = 0x0000
VERSION = 0x0004
IRQ_STATUS = 0x0010
IRQ_MASK = 0x0014
ENGINE = 0x0020
BANKS = 0x0024
CYCLE_LO = 0x0028
CYCLE_HI = 0x002C
DESC0 = 0x0100
DOORBELL = 0x0120
CREDIT = 0x0124
STATUS = 0x0128
STATUS_CNT = 0x012C
LOG_CTRL = 0x0300
LOG_STATUS = 0x0304
LOG_BASE_LO = 0x0308
LOG_SIZE = 0x0310
LOG_WR_INDEX = 0x0314
STATS = 0x0400

CAUSE_STATUS, CAUSE_REFUSED, CAUSE_LOAD, CAUSE_SWITCH, CAUSE_CANARY = 0, 1, 2, 3, 4
CAUSE_RING_FULL, CAUSE_WRITE_ERROR = 5, 6
ALL_CAUSES = 0x7F
LOG_STOPPED = 1 << 2

FRAMES, FRAME_GOOD = 0, 43
TRIGGERS, CANCELS, CONFIRMS = 16, 23, 33
LOG_WRITTEN, LOG_ERRORS = 34, 37
STATUS_OK, STATUS_LOAD_FAIL, STATUS_OTHER = 38, 39, 40
REFUSED, EPOCHS = 41, 42
COUNTERS = 64

RECORD_KIND_LSB = 126
KIND_TRIGGER, KIND_CONFIRM, KIND_CANCEL = 1, 2, 3
XGMII_START = 0xFB
XGMII_TERMINATE = 0xFD
OKAY = 0
MASK = 0xFFFF_FFFF

# A count or cause lands at most four cycles after its event. One more cycle
# covers the edge on which the monitor samples, and irq adds its own register.
COUNT_DELAY = 5
# frame counters include a frame at most seven cycles after its end word
FRAME_COUNT_DELAY = 8
IRQ_DELAY = 6

IMAGE_LENGTH = 29_824
ST_OK, ST_BUSY, ST_BAD_OPCODE, ST_BAD_ARG = 0x00, 0x01, 0x02, 0x03
ST_LENGTH = 0x11
ST_NOT_CLEAN, ST_NO_CANARY, ST_SUPERSEDED, ST_ACTIVE = 0x20, 0x21, 0x22, 0x23
ST_MISMATCH, ST_NO_PREVIOUS, ST_NOT_MAPPED, ST_REG_ARG = 0x24, 0x30, 0x41, 0x50

LOG_BASE = 0x7_8000_0000
VECTOR_BASE = 0x6_8000_0000


def stats(index):
    return STATS + 4 * index


# ============================================================================
# Port monitor
# ============================================================================
class PortWatch:
    """Handshakes and levels at the top's ports, by cycle.

    Created in the same step as the testbench, so its cycle numbers are the
    testbench's own.
    """

    def __init__(self, tb):
        self.tb = tb
        self.cycle = 0
        self.reads = []
        self.writes = []
        self.stream = []
        self.responses = []
        self.frame_starts = []
        self.frame_ends = []
        self.irq_trace = []
        self.outputs = []
        self.tick = Event()
        self.clear_queues()
        cocotb.start_soon(self._run())

    def clear_queues(self):
        self._asked = deque()
        self._read_since = None
        self._addresses = deque()
        self._data = deque()
        self._bursts = deque()

    def irq_at(self, cycle):
        return self.irq_trace[cycle - 1] if 0 < cycle <= len(self.irq_trace) else 0

    def irq_rise(self, after):
        for cycle in range(after + 1, self.cycle + 1):
            if self.irq_at(cycle):
                return cycle
        return None

    async def until(self, cycle):
        while self.cycle < cycle:
            self.tick.clear()
            await self.tick.wait()

    async def _run(self):
        dut = self.tb.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            cycle = self.cycle

            # AXI4-Lite
            if bit(dut.s_axil_rvalid) and bit(dut.s_axil_rready) and self._asked:
                address, since = self._asked.popleft()
                self.reads.append((address, since, cycle, int(dut.s_axil_rdata.value)))
            if bit(dut.s_axil_arvalid):
                if self._read_since is None:
                    self._read_since = cycle
                if bit(dut.s_axil_arready):
                    self._asked.append((int(dut.s_axil_araddr.value), self._read_since))
                    self._read_since = None
            if bit(dut.s_axil_awvalid) and bit(dut.s_axil_awready):
                self._addresses.append((int(dut.s_axil_awaddr.value), cycle))
            if bit(dut.s_axil_wvalid) and bit(dut.s_axil_wready):
                self._data.append((int(dut.s_axil_wdata.value), cycle))
            while self._addresses and self._data:
                (address, first), (data, second) = self._addresses.popleft(), self._data.popleft()
                self.writes.append((address, max(first, second), data))

            # stream records and log bursts
            if bit(dut.m_axis_tvalid) and bit(dut.m_axis_tready):
                self.stream.append((cycle, int(dut.m_axis_tdata.value) >> RECORD_KIND_LSB))
            if bit(dut.m_axi_bvalid) and bit(dut.m_axi_bready) and self._bursts:
                beats = self._bursts.popleft()
                self.responses.append((cycle, int(dut.m_axi_bresp.value), beats))
            if bit(dut.m_axi_awvalid) and bit(dut.m_axi_awready):
                self._bursts.append(int(dut.m_axi_awlen.value) + 1)

            # frame boundaries on XGMII
            control = bit(dut.xgmii_rxc)
            data = int(dut.xgmii_rxd.value) if dut.xgmii_rxd.value.is_resolvable else 0
            for lane in range(8):
                if (control >> lane) & 1:
                    code = (data >> (8 * lane)) & 0xFF
                    if code == XGMII_START:
                        self.frame_starts.append(cycle)
                    elif code == XGMII_TERMINATE:
                        self.frame_ends.append(cycle)

            self.irq_trace.append(bit(dut.irq))
            if any(bit(getattr(dut, name)) for name in ("m_axis_tvalid", "m_axi_awvalid",
                                                        "m_axi_wvalid", "m_axi_arvalid")):
                self.outputs.append(cycle)
            self.tick.set()


class Poller:
    """Reads a list of registers back to back until stopped."""

    def __init__(self, tb, addresses):
        self.tb = tb
        self.addresses = list(addresses)
        self.running = True
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        index = 0
        while self.running:
            await self.tb.read(self.addresses[index % len(self.addresses)])
            index += 1

    async def stop(self):
        self.running = False
        await self.task


def count_errors(watch, address, events, base, after, label, delay=COUNT_DELAY):
    """Every read of one counter since cycle after against its events.

    events holds (cycle, weight). A read asked for from delay cycles after an
    event must include it, and no read includes an event later than its answer.
    """
    wrong = []
    samples = 0
    for read_address, since, done, value in watch.reads:
        if read_address != address or since <= after:
            continue
        samples += 1
        count = (value - base) & MASK
        low = sum(weight for cycle, weight in events
                  if delay is not None and cycle + delay <= since)
        high = sum(weight for cycle, weight in events if cycle <= done)
        if not low <= count <= high:
            wrong.append(f"{label}: read asked in cycle {since} and answered in {done} gives "
                         f"{count}, events allow {low} to {high}")
    if samples == 0:
        wrong.append(f"{label}: no read taken")
    lag = count_lag(watch, address, events, base, after)
    watch.tb.log.info("%s: %d reads, %d events, count lags its event by %s to %s cycles",
                      label, samples, len(events), *lag)
    if wrong:
        wrong[0] += f" (lag over all its events {lag[0]} to {lag[1]} cycles)"
    return wrong[:4]


def count_lag(watch, address, events, base, after):
    """Largest lag a read proves (asked for after the event, count without it)
    and the smallest bound the first read with it gives."""
    longest = None
    bound = None
    total = 0
    for event_cycle, weight in sorted(events):
        total += weight
        for read_address, since, done, value in watch.reads:
            if read_address != address or since <= after:
                continue
            count = (value - base) & MASK
            if count < total and since >= event_cycle:
                longest = max(longest or 0, since - event_cycle)
            if count >= total and done >= event_cycle:
                first = done - event_cycle
                bound = first if bound is None else max(bound, first)
                break
    return longest, bound


async def base_read(tb, watch, address):
    value, _resp = await tb.read(address)
    return value, watch.cycle


async def clear_causes(tb, causes=ALL_CAUSES):
    await tb.write(IRQ_STATUS, causes)
    value, _resp = await tb.read(IRQ_STATUS)
    return value


class DecodeErrors:
    """Every write response answered DECERR while installed."""

    def __init__(self, ram):
        self.channel = ram.write_if.b_channel
        self._send = self.channel.send
        self.channel.send = self._hooked

    async def _hooked(self, transaction):
        transaction.bresp = int(AxiResp.DECERR)
        return await self._send(transaction)

    def remove(self):
        self.channel.send = self._send


# ============================================================================
# Counters move at their port handshakes
# ============================================================================
PORT_KEYS = [0x00F1_0000 + index for index in range(4)]


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_counters_at_port_handshakes(dut):
    """Counters 16, 33, 23, 34, 37 and 41 against the handshakes seen at the
    ports, read back to back while tready, the write responses and the command
    credits are held; causes 1 and 6 and irq against the same events."""
    tb = Testbench(dut, seed=4101, strict=False, watchdog=400_000)
    watch = PortWatch(tb)
    await tb.start()
    profile = all_buy_profile(3, seed=4101)
    await engine_light(tb, profile, PORT_KEYS)
    await first_switch(tb, profile, PORT_KEYS)
    ring = LogHost(tb, LOG_BASE, 256)
    await ring.start()
    await tb.write(IRQ_MASK, (1 << CAUSE_REFUSED) | (1 << CAUSE_WRITE_ERROR))
    await clear_causes(tb)
    wrong = []
    seq = 0x100

    def datagram(count=4, corrupt=False):
        nonlocal seq
        tb.send(tb.datagram(seq, tb.bodies(profile, (PORT_KEYS * 3)[:count]), corrupt=corrupt))
        seq += count

    # stream records under a held, then throttled tready
    bases = {index: await base_read(tb, watch, stats(index))
             for index in (TRIGGERS, CONFIRMS, CANCELS)}
    poller = Poller(tb, [stats(TRIGGERS), stats(CONFIRMS), stats(CANCELS)])
    tb.sink.pause = True
    datagram()
    await tb.wait_until(lambda: bit(dut.m_axis_tvalid), 3000, "first trigger presented")
    await ClockCycles(dut.clk, 200)
    tb.sink.pause = False
    tb.sink.set_pause_generator(iter(lambda: tb.rng.random() < 0.5, None))
    for index in range(4):
        datagram(corrupt=index == 2)
    await tb.drain(100)
    tb.sink.clear_pause_generator()
    await poller.stop()
    for index, kind in ((TRIGGERS, KIND_TRIGGER), (CONFIRMS, KIND_CONFIRM),
                        (CANCELS, KIND_CANCEL)):
        value, after = bases[index]
        events = [(cycle, 1) for cycle, seen in watch.stream if seen == kind and cycle > after]
        if not events:
            wrong.append(f"setup: no stream record of kind {kind}")
        wrong += count_errors(watch, stats(index), events, value, after, f"counter {index}")

    # log records written only at their OKAY responses
    written, after = await base_read(tb, watch, stats(LOG_WRITTEN))
    index_before, _cycle = await base_read(tb, watch, LOG_WR_INDEX)
    poller = Poller(tb, [stats(LOG_WRITTEN), LOG_WR_INDEX])
    tb.ram.write_if.b_channel.pause = True
    datagram()
    datagram()
    await tb.drain(100)
    await ClockCycles(dut.clk, 200)
    held = [response for response in watch.responses if response[0] > after]
    tb.ram.write_if.b_channel.pause = False
    await tb.drain(100)
    await poller.stop()
    events = [(cycle, beats) for cycle, response, beats in watch.responses
              if cycle > after and response == OKAY]
    if held or not events:
        wrong.append(f"setup: {len(held)} responses while held, {len(events)} after")
    wrong += count_errors(watch, stats(LOG_WRITTEN), events, written, after, "counter 34")
    wrong += count_errors(watch, LOG_WR_INDEX, events, index_before, after, "LOG_WR_INDEX",
                          delay=None)
    await ring.collect()
    kept = tb.board.order[ring.first:]

    # DECERR on every log burst
    if await clear_causes(tb, 1 << CAUSE_WRITE_ERROR) >> CAUSE_WRITE_ERROR & 1:
        wrong.append("cause 6 set before any write error")
    errors_before, after = await base_read(tb, watch, stats(LOG_ERRORS))
    index_before, _cycle = await base_read(tb, watch, LOG_WR_INDEX)
    written, _cycle = await base_read(tb, watch, stats(LOG_WRITTEN))
    decode = DecodeErrors(tb.ram)
    poller = Poller(tb, [stats(LOG_ERRORS), stats(LOG_WRITTEN)])
    lost = len(tb.board.order)
    datagram(6)
    await tb.drain(100)
    await ClockCycles(dut.clk, 100)
    await poller.stop()
    decode.remove()
    failed = [(cycle, 1) for cycle, response, _beats in watch.responses
              if cycle > after and response >= 2]
    wrong += count_errors(watch, stats(LOG_ERRORS), failed, errors_before, after, "counter 37")
    wrong += count_errors(watch, stats(LOG_WRITTEN), [], written, after, "counter 34 on DECERR")
    control, _resp = await tb.read(LOG_CTRL)
    status, _resp = await tb.read(LOG_STATUS)
    index_after, _resp = await tb.read(LOG_WR_INDEX)
    cause, _resp = await tb.read(IRQ_STATUS)
    seen = (control & 1, status & LOG_STOPPED, index_after, cause >> CAUSE_WRITE_ERROR & 1)
    if seen != (0, LOG_STOPPED, index_before, 1) or not failed:
        wrong.append(f"after DECERR (LOG_CTRL.enable, LOG_STATUS bit 2, LOG_WR_INDEX, cause 6) "
                     f"{seen}, expected (0, 4, {index_before}, 1), {len(failed)} errors")
    if failed:
        rise = watch.irq_rise(failed[0][0] - 1)
        if watch.irq_at(failed[0][0] - 1) or rise is None or rise > failed[0][0] + IRQ_DELAY:
            wrong.append(f"irq for cause 6: first error response in cycle {failed[0][0]}, irq "
                         f"high from {rise}")

    # logging again after the error, the first record with its gap bit
    await tb.write(LOG_CTRL, 1)
    status, _resp = await tb.read(LOG_STATUS)
    if status & LOG_STOPPED:
        wrong.append(f"LOG_STATUS {status:#x} after the re-enable")
    resumed = len(tb.board.order)
    datagram(3)
    await tb.drain(100)
    await ring.collect()
    if lost == resumed:
        wrong.append("setup: no message during the DECERR window")
    check_records(tb, ring, kept + tb.board.order[resumed:], gaps=(len(kept),))

    # doorbells refused with every credit held by unread status words
    await clear_causes(tb)
    refused, after = await base_read(tb, watch, stats(REFUSED))
    tags = [await tb.reg_set(20 + index, 4, 1, 2, wait=False) for index in range(16)]
    for _ in range(100):
        count, _resp = await tb.read(STATUS_CNT)
        if count == 16:
            break
        await ClockCycles(dut.clk, 8)
    poller = Poller(tb, [stats(REFUSED)])
    first_refused = len(watch.writes)
    await tb.doorbell(host.reg_set(tb.next_tag(), 40, 4, 1, 2))
    await ClockCycles(dut.clk, 20)
    await tb.doorbell(host.reg_set(tb.next_tag(), 41, 4, 1, 2))
    await ClockCycles(dut.clk, 40)
    await poller.stop()
    rings = [(cycle, 1) for address, cycle, _data in watch.writes[first_refused:]
             if address == DOORBELL]
    wrong += count_errors(watch, stats(REFUSED), rings, refused, after, "counter 41")
    if len(rings) == 2:
        rise = watch.irq_rise(rings[0][0] - 1)
        if watch.irq_at(rings[0][0] - 1) or rise is None or rise > rings[0][0] + IRQ_DELAY:
            wrong.append(f"irq for cause 1: refused doorbell in cycle {rings[0][0]}, irq high "
                         f"from {rise}")
    for tag in tags:
        await tb.wait_status(tag)
    await clear_causes(tb)
    await tb.write(IRQ_MASK, 0)

    for line in wrong:
        tb.log.error(line)
    assert not wrong, f"{len(wrong)} count or cause timing faults, first: {wrong[0]}"
    await tb.finish()


# ============================================================================
# Frame counters at the frame end
# ============================================================================
@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_frame_counters_at_frame_end(dut):
    """Counters 0 and 43 read back to back while good frames arrive. A frame
    is included at most seven cycles after its /T/ word, so a read asked for
    from eight cycles after that word includes it."""
    tb = Testbench(dut, seed=4107, watchdog=150_000)
    watch = PortWatch(tb)
    await tb.start()
    profile = all_buy_profile(3, seed=4107)
    await engine_light(tb, profile, PORT_KEYS)
    await first_switch(tb, profile, PORT_KEYS)
    bases = {index: await base_read(tb, watch, stats(index)) for index in (FRAMES, FRAME_GOOD)}
    poller = Poller(tb, [stats(FRAMES), stats(FRAME_GOOD)])
    for index in range(6):
        tb.send(tb.datagram(0x100 + 3 * index, tb.bodies(profile, PORT_KEYS[:3])))
    await tb.drain(100)
    await poller.stop()
    wrong = []
    for index in (FRAMES, FRAME_GOOD):
        value, after = bases[index]
        events = [(cycle, 1) for cycle in watch.frame_ends if cycle > after]
        if len(events) != 6:
            wrong.append(f"setup: {len(events)} frame ends seen")
        tb.log.info("counter %d from %d in cycle %d, /T/ in cycles %s", index, value, after,
                    [cycle for cycle, _weight in events])
        wrong += count_errors(watch, stats(index), events, value, after, f"counter {index}",
                              delay=FRAME_COUNT_DELAY)
    for line in wrong:
        tb.log.error(line)
    assert not wrong, f"{len(wrong)} frame count timing faults, first: {wrong[0]}"
    await tb.finish()


# ============================================================================
# A cause event in the cycle of its clear
# ============================================================================
SWEEP_KEYS = [0x00F2_0000 + index for index in range(2)]
SWEEP = 6


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_cause_event_beats_clear(dut):
    """Cause 5 with a ring of one slot, so every record is dropped as ring full.
    The W1C write is moved cycle by cycle across the drop of a one-message
    frame. A drop before the clear makes an irq pulse and ends cleared, and a
    drop in the clear's cycle or after it leaves the cause set. Then irq with
    two unmasked causes and a masked one."""
    tb = Testbench(dut, seed=4102, strict=False, watchdog=300_000)
    watch = PortWatch(tb)
    await tb.start()
    profile = all_buy_profile(3, seed=4102)
    await engine_light(tb, profile, SWEEP_KEYS)
    await first_switch(tb, profile, SWEEP_KEYS)
    await tb.write(LOG_BASE_LO, LOG_BASE & MASK)
    await tb.write(LOG_BASE_LO + 4, LOG_BASE >> 32)
    await tb.write(LOG_SIZE, 1)
    await tb.write(LOG_CTRL, 1)
    await clear_causes(tb)
    await tb.write(IRQ_MASK, 1 << CAUSE_RING_FULL)
    seq = 0x100

    async def one_message():
        nonlocal seq
        count = len(watch.frame_starts)
        tb.send(tb.datagram(seq, tb.bodies(profile, SWEEP_KEYS[:1])))
        seq += 1
        await tb.wait_until(lambda: len(watch.frame_starts) > count, 2000, "frame start")
        return watch.frame_starts[count]

    async def clear_at(cycle):
        await watch.until(cycle)
        await tb.write(IRQ_STATUS, 1 << CAUSE_RING_FULL)

    # set and clear latencies as irq shows them
    start = await one_message()
    await tb.traffic_idle(150)
    rise = watch.irq_rise(start)
    assert rise is not None, "setup: no irq for a ring-full drop"
    set_delay = rise - start
    launch = watch.cycle + 2
    await clear_at(launch)
    await ClockCycles(dut.clk, 20)
    fall = next((cycle for cycle in range(launch, watch.cycle + 1) if not watch.irq_at(cycle)),
                None)
    assert fall is not None, "setup: irq stays high after the W1C write"
    clear_delay = fall - launch
    tb.log.info("irq rises %d cycles after /S/ and falls %d cycles after the W1C launch",
                set_delay, clear_delay)

    outcomes = []
    for offset in range(-SWEEP, SWEEP + 1):
        await clear_causes(tb)
        await ClockCycles(dut.clk, 4)
        start = await one_message()
        target = start + set_delay - clear_delay + offset
        assert target > watch.cycle + 1, f"setup: clear at {target}, now {watch.cycle}"
        await clear_at(target)
        await tb.traffic_idle(60)
        pulse = any(watch.irq_at(cycle) for cycle in range(start, watch.cycle + 1))
        value, _resp = await tb.read(IRQ_STATUS)
        held = value >> CAUSE_RING_FULL & 1
        outcomes.append((offset, int(pulse), held, watch.irq_at(watch.cycle)))
    tb.log.info("(offset, irq pulse, cause left set, irq) per trial: %s", outcomes)
    wrong = [f"offset {offset}: drop left no trace (pulse {pulse}, cause {held})"
             for offset, pulse, held, _irq in outcomes if not pulse]
    wrong += [f"offset {offset}: irq {irq} with cause 5 {held} and unmasked"
              for offset, _pulse, held, irq in outcomes if irq != held]
    kept = [held for _offset, _pulse, held, _irq in outcomes]
    if kept != sorted(kept, reverse=True) or all(kept) or not any(kept):
        wrong.append(f"cause left set per offset {kept}: the sweep must pass from set to "
                     f"cleared once")

    # two unmasked causes, one masked
    await tb.write(IRQ_MASK, (1 << CAUSE_LOAD) | (1 << CAUSE_CANARY))
    await clear_causes(tb, ALL_CAUSES & ~(1 << CAUSE_RING_FULL))
    tb.send(tb.datagram(seq, tb.bodies(profile, SWEEP_KEYS[:1])))
    await tb.traffic_idle(100)
    await tb.doorbell(host.mdl_load(tb.next_tag(), 1, IMAGE_BASE + 8, IMAGE_LENGTH, 0))
    await tb.doorbell(host.mdl_canary(tb.next_tag(), 1, VECTOR_BASE, 0))
    for _ in range(2):
        for _ in range(50):
            if (await tb.read(STATUS_CNT))[0]:
                break
            await ClockCycles(dut.clk, 8)
        await tb.poll_status()
    tb.statuses.clear()
    await ClockCycles(dut.clk, 8)
    steps = []

    async def step(what, address, value):
        await tb.write(address, value)
        begin = watch.cycle
        await ClockCycles(dut.clk, 8)
        status, _resp = await tb.read(IRQ_STATUS)
        steps.append((what, status & ~1, [watch.irq_at(cycle) for cycle in
                                          range(begin + 4, watch.cycle + 1)]))

    first, _resp = await tb.read(IRQ_STATUS)
    await step("clear cause 2", IRQ_STATUS, 1 << CAUSE_LOAD)
    await step("write 0", IRQ_STATUS, 0)
    await step("mask cause 4 out", IRQ_MASK, 1 << CAUSE_LOAD)
    await step("mask cause 4 in", IRQ_MASK, 1 << CAUSE_CANARY)
    await step("clear cause 4", IRQ_STATUS, 1 << CAUSE_CANARY)
    ring_full = 1 << CAUSE_RING_FULL
    wanted = [("clear cause 2", (1 << CAUSE_CANARY) | ring_full, 1),
              ("write 0", (1 << CAUSE_CANARY) | ring_full, 1),
              ("mask cause 4 out", (1 << CAUSE_CANARY) | ring_full, 0),
              ("mask cause 4 in", (1 << CAUSE_CANARY) | ring_full, 1),
              ("clear cause 4", ring_full, 0)]
    if first & ~1 != (1 << CAUSE_LOAD) | (1 << CAUSE_CANARY) | ring_full:
        wrong.append(f"setup: IRQ_STATUS {first:#x} after the refused load and canary")
    for (what, status, trace), (_what, want, level) in zip(steps, wanted):
        if status != want or any(value != level for value in trace):
            wrong.append(f"{what}: IRQ_STATUS {status:#x} irq {trace}, expected {want:#x} and "
                         f"irq {level} throughout")
    await tb.write(IRQ_MASK, 0)
    await tb.write(LOG_CTRL, 0)
    for line in wrong:
        tb.log.error(line)
    assert not wrong, f"{len(wrong)} interrupt faults, first: {wrong[0]}"
    await tb.finish()


# ============================================================================
# Status word counters and the done causes
# ============================================================================
STATUS_KEYS = [0x00F3_0000 + index for index in range(2)]
ABSENT_KEY = 0x0BAD_F300
FAR_SEQ = 0x4000_0000


def status_counter(code):
    if code == ST_OK:
        return STATUS_OK
    if 0x10 <= code <= 0x1F:
        return STATUS_LOAD_FAIL
    return STATUS_OTHER


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_status_counters_and_done_causes(dut):
    """One command at a time. Counters 38 to 40 have moved by the time
    STATUS_CNT shows the word, before it is read, and by the result code alone,
    so a refused load counts under 40 unless its code is a load error. Causes 2
    and 4 follow every load and canary status word, and no other. eng_halt and
    eng_resume count nothing. Commit and rollback switches set cause 3 and
    counter 42."""
    tb = Testbench(dut, seed=4103, strict=False, watchdog=400_000)
    await tb.start()
    profile = all_buy_profile(2, seed=4103)
    await engine_light(tb, profile, STATUS_KEYS)
    await first_switch(tb, profile, STATUS_KEYS)
    image, _placement = build_image(profile)
    assert len(image) == IMAGE_LENGTH, f"setup: image of {len(image)} bytes"
    source = IMAGE_BASE + 0x0100_0000
    tb.ram.write(source, image)
    vectors = passing_vectors(profile, canary_rows(profile, tb.rng, 4))
    spoiled = list(vectors)
    spoiled[1] = Vector(vectors[1].values, vectors[1].expected + 1)
    tb.ram.write(VECTOR_BASE, vector_memory(vectors))
    tb.ram.write(VECTOR_BASE + 0x1000, vector_memory(spoiled))
    wrong = []
    seq = 0x200

    async def settle_status(count, cycles=20000):
        for _ in range(cycles // 16):
            seen, _resp = await tb.read(STATUS_CNT)
            if seen >= count:
                return seen
            await ClockCycles(dut.clk, 16)
        return seen

    async def case(what, words, code, cause=None, answered=None):
        await clear_causes(tb)
        before = await read_counters(tb, [STATUS_OK, STATUS_LOAD_FAIL, STATUS_OTHER, EPOCHS])
        tag = words[0] >> p.OFG_CMD_TAG_LSB & 0xFF if answered is None else answered
        await tb.doorbell(words)
        count = await settle_status(1)
        after = await read_counters(tb, [STATUS_OK, STATUS_LOAD_FAIL, STATUS_OTHER, EPOCHS])
        status = await tb.poll_status()
        tb.statuses.pop(status.tag, None)
        causes, _resp = await tb.read(IRQ_STATUS)
        delta = {index: value for index, value in counter_delta(before, after).items() if value}
        expected_causes = 0 if cause is None else 1 << cause
        seen = (count, status.valid, status.tag, status.code, delta, causes & ~1)
        planned = (1, True, tag, code, {status_counter(code): 1}, expected_causes)
        if seen != planned:
            wrong.append(f"{what}: (STATUS_CNT, valid, tag, code, counters, causes) {seen}, "
                         f"expected {planned}")

    def tag():
        return tb.next_tag()

    await case("reg_set", host.reg_set(tag(), 3, 4, 1, 2), ST_OK)
    await case("reg_set index 65", host.reg_set(tag(), 65, 4, 1, 2), ST_REG_ARG)
    await case("reg_set num over den", host.reg_set(tag(), 3, 4, 5, 2), ST_REG_ARG)
    await case("inst_unmap of an absent key", host.inst_unmap(tag(), ABSENT_KEY), ST_NOT_MAPPED)
    await case("opcode 12", [0x0C | tag() << p.OFG_CMD_TAG_LSB] + [0] * 7, ST_BAD_OPCODE)
    await case("load of a wrong length", host.mdl_load(tag(), 1, source, 100, image_crc(image)),
               ST_LENGTH, CAUSE_LOAD)
    await case("load from an unaligned source",
               host.mdl_load(tag(), 1, source + 8, IMAGE_LENGTH, image_crc(image)), ST_BAD_ARG,
               CAUSE_LOAD)
    await case("load into the active bank",
               host.mdl_load(tag(), 0, source, IMAGE_LENGTH, image_crc(image)), ST_BUSY,
               CAUSE_LOAD)
    crc_code = tb.model.load(1, image, IMAGE_LENGTH, image_crc(image) ^ 1)
    await case("load with a wrong CRC",
               host.mdl_load(tag(), 1, source, IMAGE_LENGTH, image_crc(image) ^ 1), crc_code,
               CAUSE_LOAD)
    await case("canary of 0 vectors", host.mdl_canary(tag(), 1, VECTOR_BASE, 0), ST_BAD_ARG,
               CAUSE_CANARY)
    await case("canary of a bank not clean", host.mdl_canary(tag(), 1, VECTOR_BASE, 4),
               ST_NOT_CLEAN, CAUSE_CANARY)
    await case("canary of the active bank", host.mdl_canary(tag(), 0, VECTOR_BASE, 4),
               ST_ACTIVE, CAUSE_CANARY)
    await case("commit of a bank not clean", host.mdl_commit(tag(), 1, None, True), ST_NOT_CLEAN)
    await case("rollback without a previous bank", host.mdl_rollback(tag()), ST_NO_PREVIOUS)

    # halt and resume write no status word and count nothing
    before = await read_counters(tb, [STATUS_OK, STATUS_LOAD_FAIL, STATUS_OTHER])
    await tb.halt()
    await tb.resume()
    await ClockCycles(dut.clk, 64)
    after = await read_counters(tb, [STATUS_OK, STATUS_LOAD_FAIL, STATUS_OTHER])
    count, _resp = await tb.read(STATUS_CNT)
    if (count, counter_delta(before, after)) != (0, {STATUS_OK: 0, STATUS_LOAD_FAIL: 0,
                                                     STATUS_OTHER: 0}):
        wrong.append(f"halt and resume: STATUS_CNT {count}, counters "
                     f"{counter_delta(before, after)}")

    # a clean bank 1, its canaries and commits
    tb.model.load(1, image, IMAGE_LENGTH, image_crc(image))
    await case("load", host.mdl_load(tag(), 1, source, IMAGE_LENGTH, image_crc(image)), ST_OK,
               CAUSE_LOAD)
    await case("commit without canary or force", host.mdl_commit(tag(), 1, None, False),
               ST_NO_CANARY)
    spoiled_code, _mismatch = tb.model.canary(1, spoiled, 4, VECTOR_BASE + 0x1000)
    await case("canary with a wrong score", host.mdl_canary(tag(), 1, VECTOR_BASE + 0x1000, 4),
               spoiled_code, CAUSE_CANARY)
    code, _mismatch = tb.model.canary(1, vectors, 4, VECTOR_BASE)
    await case("canary", host.mdl_canary(tag(), 1, VECTOR_BASE, 4), code, CAUSE_CANARY)
    if (spoiled_code, code) != (ST_MISMATCH, ST_OK):
        wrong.append(f"setup: model canary codes {spoiled_code:#x} and {code:#x}")

    # an armed commit superseded, then the later one and a rollback switch
    far = tag()
    tb.model.commit(1, far, FAR_SEQ, True)
    await tb.doorbell(host.mdl_commit(far, 1, FAR_SEQ, True))
    await ClockCycles(dut.clk, 64)
    later = tag()
    tb.model.commit(1, later, None, True)
    await case("superseded commit", host.mdl_commit(later, 1, None, True), ST_SUPERSEDED,
               answered=far)
    await case_switch(tb, "commit switch", later, profile, STATUS_KEYS, seq, wrong)
    seq += len(STATUS_KEYS)
    back = tag()
    tb.model.rollback(back)
    await case_switch(tb, "rollback switch", back, profile, STATUS_KEYS, seq, wrong,
                      words=host.mdl_rollback(back))
    tb.model.take_deferred()
    tb.model.take_written()
    engine, _resp = await tb.read(ENGINE)
    if (engine >> 2 & 1, engine >> 16) != (0, 3):
        wrong.append(f"ENGINE {engine:#x} after the rollback, expected bank 0 and epoch 3")
    for line in wrong:
        tb.log.error(line)
    assert not wrong, f"{len(wrong)} status word faults, first: {wrong[0]}"
    await tb.finish()


async def case_switch(tb, what, tag, profile, keys, seq, wrong, words=None):
    """A switch armed by the last doorbell (or by words) taken by the next message."""
    await clear_causes(tb)
    before = await read_counters(tb, [STATUS_OK, STATUS_LOAD_FAIL, STATUS_OTHER, EPOCHS])
    if words is not None:
        await tb.doorbell(words)
        await ClockCycles(tb.dut.clk, 64)
    waiting, _resp = await tb.read(STATUS_CNT)
    tb.send(tb.datagram(seq, tb.bodies(profile, keys)))
    await tb.drain(60)
    count, _resp = await tb.read(STATUS_CNT)
    after = await read_counters(tb, [STATUS_OK, STATUS_LOAD_FAIL, STATUS_OTHER, EPOCHS])
    status = await tb.poll_status()
    tb.statuses.pop(status.tag, None)
    causes, _resp = await tb.read(IRQ_STATUS)
    delta = {index: value for index, value in counter_delta(before, after).items() if value}
    seen = (waiting, count, status.tag, status.code, delta, causes & ~1)
    planned = (0, 1, tag, ST_OK, {STATUS_OK: 1, EPOCHS: 1}, 1 << CAUSE_SWITCH)
    if seen != planned:
        wrong.append(f"{what}: (STATUS_CNT before, after, tag, code, counters, causes) {seen}, "
                     f"expected {planned}")


# ============================================================================
# Log cycle field is the decision cycle
# ============================================================================
LATE_KEYS = [0x00F4_0000 + index for index in range(3)]
LATE_BODY = 400
LATE_AT = 380
LATE_CODE = 0x51
PREAMBLE_BYTES = 8


def late_field_profile(seed):
    """One tree per group on a field at body byte 5, the others on a field at
    byte LATE_AT. Every start bound fixes a buy, so the message is decided at
    its first exit, long before its score completes."""
    shape = 1
    nodes = (1 << shape_depth(shape)) - 1
    per_group = shape_trees_per_group(shape)

    def deal(_group, _rng):
        return [0] * nodes + [1] * (nodes * (per_group - 1))
    entries = [key_entry(1), field_entry(5, 2, feature=0, signed=True),
               field_entry(LATE_AT, 2, feature=1, signed=True)]
    return Profile(ensemble=dealt_ensemble(shape, seed, deal),
                   types=[MessageType(LATE_CODE, entries)] + [None] * 15,
                   buy=BUY_ALWAYS, sell=SELL_NEVER, early=True, ewma_k=3)


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_log_cycle_is_decision_cycle(dut):
    """Messages decided early on a field at byte 5 and released after a field
    at byte 380. The cycle field of each record, mapped to testbench cycles
    through a read of CYCLE_LO, must not come after its trigger was presented
    and must not come before its frame started."""
    tb = Testbench(dut, seed=4104, watchdog=300_000)
    watch = PortWatch(tb)
    await tb.start()
    profile = late_field_profile(4104)
    await engine_light(tb, profile, LATE_KEYS)
    seq = 0x300
    tb.send(tb.datagram(seq, tb.bodies(profile, LATE_KEYS[:1], length=LATE_BODY)))
    seq += 1
    await tb.drain(100)
    await tb.check_deferred()
    ring = LogHost(tb, LOG_BASE + 0x1_0000, 64)
    await ring.start()

    value, _resp = await tb.read(CYCLE_LO)
    await ClockCycles(dut.clk, 2)
    _address, since, done, sampled = next(read for read in reversed(watch.reads)
                                          if read[0] == CYCLE_LO)
    if sampled != value:
        tb.board.error(f"setup: monitor read CYCLE_LO {sampled:#x}, master {value:#x}")

    first = len(tb.board.order)
    for _ in range(3):
        tb.send(tb.datagram(seq, tb.bodies(profile, LATE_KEYS, length=LATE_BODY)))
        seq += len(LATE_KEYS)
    await tb.drain(200)
    await ring.collect()
    messages = tb.board.order[first:]
    check_records(tb, ring, messages)

    wrong = []
    by_seq = {record.seq: record for record, _phase in ring.records}
    for message in messages:
        entry = tb.board.triggers.get(message.key)
        record = by_seq.get(message.seq)
        if entry is None or record is None:
            wrong.append(f"seq {message.seq:#x}: trigger {entry is not None}, record "
                         f"{record is not None}")
            continue
        result, timing = tb.board.frames[message.stamp & ((1 << 39) - 1)]
        late_byte = PREAMBLE_BYTES + result.payload_at + message.body_at + LATE_AT + 1
        late_cycle = timing.start_cycle + (timing.lane + late_byte) // 8
        earliest = (record.cycle - sampled + since) & MASK
        latest = (record.cycle - sampled + done) & MASK
        presented = entry.trigger.valid_cycle
        if presented >= late_cycle:
            wrong.append(f"setup: seq {message.seq:#x} trigger in cycle {presented}, late field "
                         f"in {late_cycle}")
        elif earliest > presented or latest < timing.start_cycle:
            wrong.append(f"seq {message.seq:#x}: log cycle gives decision in cycles {earliest} "
                         f"to {latest}, trigger presented in {presented}, frame start "
                         f"{timing.start_cycle}, late field in {late_cycle}")
    for line in wrong:
        tb.log.error(line)
    assert not wrong, f"{len(wrong)} log cycle faults, first: {wrong[0]}"
    await tb.finish()


# ============================================================================
# Reset in mid-traffic: counters, causes, log and status registers
# ============================================================================
RESET_KEYS = [0x00F5_0000 + index for index in range(4)]
RESET_REGISTERS = [
    ("ID", ID, 0x4F46_4731), ("VERSION", VERSION, 0x0002_0100), ("IRQ_STATUS", IRQ_STATUS, 0),
    ("IRQ_MASK", IRQ_MASK, 0), ("ENGINE", ENGINE, 0), ("BANKS", BANKS, 0),
    ("CYCLE_HI", CYCLE_HI, 0), ("CANARY_INDEX", 0x0030, 0), ("CANARY_EXPECTED", 0x0034, 0),
    ("CANARY_SCORE", 0x0038, 0), ("CANARY_CHECKED", 0x003C, 0), ("CREDIT", CREDIT, 16),
    ("STATUS_CNT", STATUS_CNT, 0), ("STATUS", STATUS, 0), ("FEED", 0x0200, 0x0004_0010),
    ("UDP_PORT", 0x0204, 0), ("VLAN", 0x0208, 0x0000_0003), ("GROUP_EN", 0x0210, 0),
    ("LOG_CTRL", LOG_CTRL, 0), ("LOG_STATUS", LOG_STATUS, 0x2), ("LOG_BASE_LO", LOG_BASE_LO, 0),
    ("LOG_BASE_HI", LOG_BASE_LO + 4, 0), ("LOG_SIZE", LOG_SIZE, 0),
    ("LOG_WR_INDEX", LOG_WR_INDEX, 0), ("LOG_RD_INDEX", 0x0318, 0),
] + [(f"DESC{index}", DESC0 + 4 * index, 0) for index in range(8)] \
  + [(f"GROUP{index}", 0x0220 + 4 * index, 0) for index in range(8)] \
  + [(f"STATS{index}", stats(index), 0) for index in range(COUNTERS)]
QUIET_AFTER_RESET = 600


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_reset_mid_traffic_status(dut):
    """Counters read twice and written with ones keep their counts. Then, with
    a trigger held by tready, log bursts held by their responses, a status word
    unread, causes set and irq high, rst_n falls in mid-frame and rises while
    the frame still arrives. Every register of the map takes its reset value,
    the cut frame counts nowhere, irq stays low and no port offers a transfer."""
    tb = Testbench(dut, seed=4105, strict=False, watchdog=200_000)
    watch = PortWatch(tb)
    await tb.start()
    profile = all_buy_profile(3, seed=4105)
    await engine_light(tb, profile, RESET_KEYS)
    await first_switch(tb, profile, RESET_KEYS)
    ring = LogHost(tb, LOG_BASE + 0x2_0000, 64)
    await ring.start()
    tb.send(tb.datagram(0x400, tb.bodies(profile, RESET_KEYS * 2)))
    await tb.drain(100)
    wrong = []

    # no counter clears on a read or takes a write
    first = [(await tb.read(stats(index)))[0] for index in range(COUNTERS)]
    second = [(await tb.read(stats(index)))[0] for index in range(COUNTERS)]
    for index in range(COUNTERS):
        await tb.write(stats(index), MASK)
        await tb.write(stats(index), 0)
    third = [(await tb.read(stats(index)))[0] for index in range(COUNTERS)]
    moved = [index for index in range(COUNTERS)
             if not first[index] == second[index] == third[index]]
    if moved or not first[24]:
        wrong.append(f"counters changed by reads or writes: "
                     f"{[(index, first[index], second[index], third[index]) for index in moved]}")

    # traffic and state in flight
    await tb.write(IRQ_MASK, ALL_CAUSES)
    await tb.reg_set(30, 4, 1, 2, wait=False)
    await ClockCycles(dut.clk, 40)
    tb.sink.pause = True
    tb.ram.write_if.b_channel.pause = True
    for index in range(3):
        tb.send(tb.datagram(0x500 + 40 * index, tb.bodies(profile, RESET_KEYS * 10)))
    await tb.wait_until(lambda: bit(dut.m_axis_tvalid) and watch._bursts, 4000,
                        "trigger presented and a log burst waiting")
    await ClockCycles(dut.clk, 30)
    held = (bit(dut.irq), bool(tb.xgmii.active), (await tb.read(STATUS_CNT))[0])
    if held[0] != 1 or not held[1] or held[2] == 0:
        wrong.append(f"setup: (irq, frame in flight, STATUS_CNT) {held} before the reset")

    # reset for eight cycles, released while the frame goes on
    dut.rst_n.value = 0
    tb.xgmii.clear()
    del tb.pending[:]
    await ClockCycles(dut.clk, 8)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    risen = watch.cycle
    tb.forget()
    watch.clear_queues()
    tb.sink.pause = False
    tb.ram.write_if.b_channel.pause = False
    await ClockCycles(dut.clk, 4)
    if not tb.xgmii.active:
        wrong.append("setup: the cut frame ended before the release")

    # The release is the second edge after rst_n rose, edge risen + 2, and a
    # read with its address handshake at release + k returns k - 1.
    value, _resp = await tb.read(CYCLE_LO)
    await ClockCycles(dut.clk, 2)
    _address, since, done, _value = next(read for read in reversed(watch.reads)
                                         if read[0] == CYCLE_LO)
    if not since - risen - 3 <= value <= done - risen - 4:
        wrong.append(f"CYCLE_LO {value} read between cycles {since - risen} and {done - risen} "
                     f"after rst_n rose")
    while tb.xgmii.active:
        await ClockCycles(dut.clk, 8)
    await ClockCycles(dut.clk, 40)
    for name, address, reset_value in RESET_REGISTERS:
        seen, response = await tb.read(address)
        if (seen, response) != (reset_value, OKAY):
            wrong.append(f"{name} {seen:#x} resp {response} after reset, expected "
                         f"{reset_value:#x}")
    await watch.until(risen + QUIET_AFTER_RESET)
    offered = [cycle - risen for cycle in watch.outputs if cycle > risen]
    raised = [cycle - risen for cycle in range(risen + 3, watch.cycle + 1) if watch.irq_at(cycle)]
    if offered:
        wrong.append(f"stream or manager valid after the release, from cycle {offered[0]}")
    if raised:
        wrong.append(f"irq high after the release, from cycle {raised[0]}")
    for line in wrong:
        tb.log.error(line)
    assert not wrong, f"{len(wrong)} faults around the reset, first: {wrong[0]}"
    await tb.finish()


# ============================================================================
# Re-enable while failed bursts wait for their responses
# ============================================================================
RECOVER_KEYS = [0x00F6_0000 + index for index in range(4)]
FIFO_DROPS = 36


async def one_response(tb, watch):
    """Let the held B channel pass exactly one response."""
    count = len(watch.responses)
    channel = tb.ram.write_if.b_channel
    channel.pause = False
    await RisingEdge(tb.dut.clk)
    channel.pause = True
    await ClockCycles(tb.dut.clk, 4)
    return len(watch.responses) - count


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_log_reenable_before_discard(dut):
    """Every log burst answers DECERR and the responses are held, so the first
    error arrives with further bursts outstanding. Logging is re-enabled at
    once. Records released before the last response count under 36, each
    error response counts under 37, the write index never moves, and the first
    record after the discard is written at that index with its gap bit."""
    tb = Testbench(dut, seed=4106, strict=False, watchdog=300_000)
    watch = PortWatch(tb)
    await tb.start()
    profile = all_buy_profile(3, seed=4106)
    await engine_light(tb, profile, RECOVER_KEYS)
    await first_switch(tb, profile, RECOVER_KEYS)
    ring = LogHost(tb, LOG_BASE + 0x3_0000, 256)
    await ring.start()
    seq = 0x600
    tb.send(tb.datagram(seq, tb.bodies(profile, RECOVER_KEYS)))
    seq += len(RECOVER_KEYS)
    await tb.drain(100)
    await ring.collect()
    kept = tb.board.order[ring.first:]
    await clear_causes(tb)
    counters = [LOG_WRITTEN, 35, FIFO_DROPS, LOG_ERRORS]
    before = await read_counters(tb, counters)
    index_before, _resp = await tb.read(LOG_WR_INDEX)
    wrong = []

    # failed bursts held behind their responses
    decode = DecodeErrors(tb.ram)
    tb.ram.write_if.b_channel.pause = True
    issued = len(watch.responses) + len(watch._bursts)
    tb.send(tb.datagram(seq, tb.bodies(profile, RECOVER_KEYS * 3)))
    seq += 3 * len(RECOVER_KEYS)
    await tb.wait_until(lambda: len(watch._bursts) >= 2, 3000, "two log bursts issued")
    await tb.drain(60)
    passed = await one_response(tb, watch)
    await ClockCycles(dut.clk, 20)
    outstanding = len(watch._bursts)
    control, _resp = await tb.read(LOG_CTRL)
    status, _resp = await tb.read(LOG_STATUS)
    cause, _resp = await tb.read(IRQ_STATUS)
    seen = (passed, outstanding > 0, control & 1, status & LOG_STOPPED,
            cause >> CAUSE_WRITE_ERROR & 1)
    if seen != (1, True, 0, LOG_STOPPED, 1):
        wrong.append(f"after the first DECERR (responses passed, bursts outstanding, enable, "
                     f"LOG_STATUS bit 2, cause 6) {seen}")

    # re-enabled ahead of the discard
    await tb.write(LOG_CTRL, 1)
    status, _resp = await tb.read(LOG_STATUS)
    if status & LOG_STOPPED:
        wrong.append(f"LOG_STATUS {status:#x} after the re-enable")
    middle = await read_counters(tb, counters)
    early = len(tb.board.order)
    tb.send(tb.datagram(seq, tb.bodies(profile, RECOVER_KEYS[:3])))
    seq += 3
    await tb.drain(60)
    dropped = len(tb.board.order) - early
    window = counter_delta(middle, await read_counters(tb, counters))
    if (window[FIFO_DROPS], window[35], window[LOG_WRITTEN]) != (dropped, 0, 0):
        wrong.append(f"{dropped} records released before the discard: counters {window}")
    if len(watch._bursts) != outstanding:
        wrong.append(f"setup: {outstanding} bursts outstanding became {len(watch._bursts)}")

    # the held responses arrive, then the discard
    tb.ram.write_if.b_channel.pause = False
    await ClockCycles(dut.clk, 100)
    decode.remove()
    responses = watch.responses[issued:]
    failed = sum(1 for _cycle, response, _beats in responses if response >= 2)
    delta = counter_delta(before, await read_counters(tb, counters))
    index_after, _resp = await tb.read(LOG_WR_INDEX)
    tb.log.info("%d bursts answered DECERR, counters %s, LOG_WR_INDEX %d then %d", failed, delta,
                index_before, index_after)
    if (delta[LOG_ERRORS], delta[LOG_WRITTEN], index_after) != (failed, 0, index_before) \
            or failed != len(responses) or failed < 2:
        wrong.append(f"after the discard: counter 37 {delta[LOG_ERRORS]} for {failed} DECERR of "
                     f"{len(responses)} responses, counter 34 {delta[LOG_WRITTEN]}, "
                     f"LOG_WR_INDEX {index_after} (was {index_before})")

    # The held responses came long after the re-enable, and each error
    # response clears LOG_CTRL.enable again, so logging is off until enabled.
    control, _resp = await tb.read(LOG_CTRL)
    status, _resp = await tb.read(LOG_STATUS)
    tb.log.info("after the discard LOG_CTRL %#x LOG_STATUS %#x", control, status)
    if (control & 1, status & LOG_STOPPED) != (0, LOG_STOPPED):
        wrong.append(f"after the discard LOG_CTRL {control:#x} with LOG_STATUS {status:#x}, "
                     f"expected enable 0 and bit 2 set after error responses to bursts issued "
                     f"before the re-enable")
    await tb.write(LOG_CTRL, 1)

    # the next record lands at the failed slot with its gap bit
    resumed = len(tb.board.order)
    tb.send(tb.datagram(seq, tb.bodies(profile, RECOVER_KEYS[:2])))
    await tb.drain(100)
    await ring.collect()
    check_records(tb, ring, kept + tb.board.order[resumed:], gaps=(len(kept),))
    for line in wrong:
        tb.log.error(line)
    assert not wrong, f"{len(wrong)} write-error recovery faults, first: {wrong[0]}"
    await tb.finish()
