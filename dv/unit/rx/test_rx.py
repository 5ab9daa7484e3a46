# ============================================================================
# test_rx.py
# Receive unit testbench, payload items and stalls
# ============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly
from cocotbext.eth import XgmiiFrame, XgmiiSource

from ofgmodel import host
from scapy.layers.inet import IPOption

from ofgmodel.frames import (DROP_FILTER, DROP_HEADER, PREAMBLE, fcs, received, rx_check,
                             udp_frame, with_fcs)
from rx_model import (ITEM_BYTES, KIND_DATA, KIND_END, KIND_START, TAG_MASK, UDP_PAYLOAD,
                      Arrival, Item, expected_items, feed_config, feed_datagram, frame_items,
                      rx_config)

CLOCK_PS = 2560
TOD_BASE = (1 << 32) - 40_000
XGMII_START = 0xFB
XGMII_IDLE = 0x0707070707070707
RESET_CYCLES = 4

# rx_csr_event bits
EVENT_BITS = 10
EVENT_ADMIT_DROP = 6
EVENT_ADMITTED = 7

# Back-to-back frames leave at least this many item-free cycles between two
# datagrams, so a stall of N cycles is absorbed within ceil(N / 5) boundaries.
BOUNDARY_CYCLES = 5

STALLED_DATAGRAM = 2
STALL_OFFSET = 100
ADMISSION_ITEMS = 512


def tod_at(cycle):
    return TOD_BASE + cycle * CLOCK_PS // 1000


def ceil_div(a, b):
    return -(-a // b)


# ----------------------------------------------------------------------------
# Harness
# ----------------------------------------------------------------------------
class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.config = rx_config()
        self.feed = feed_config()
        self.cycle = 0
        self.pending = []
        self.arrivals = []
        self.items = []
        self.head = None
        self.stalled = set()
        self.stall_plan = {}
        self.held_cycles = []
        self.events = [0] * EVENT_BITS
        self.xgmii = None
        self.expected = []
        self.admitted = 0

    async def start(self, source=True):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start())
        dut.xgmii_rxd.value = XGMII_IDLE
        dut.xgmii_rxc.value = 0xFF
        dut.tod_ns.value = tod_at(0)
        dut.msg_rx_ready.value = 1
        self.configure()
        if source:
            self.xgmii = XgmiiSource(dut.xgmii_rxd, dut.xgmii_rxc, dut.clk)
            self.xgmii.log.setLevel("WARNING")
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, RESET_CYCLES)
        dut.rst_n.value = 1
        await ClockCycles(dut.clk, RESET_CYCLES)
        cocotb.start_soon(self.monitor())

    def configure(self):
        dut = self.dut
        config = self.config
        dut.cfg_udp_port.value = config.udp_port
        dut.cfg_vlan_untagged.value = int(config.accept_untagged)
        dut.cfg_vlan_tagged.value = int(config.accept_tagged)
        dut.cfg_vlan_match.value = 0
        dut.cfg_vlan_id.value = 0
        addresses = 0
        for index, group in enumerate(config.groups):
            addresses |= host.ipv4_word(group) << (32 * index)
        dut.cfg_group_addr.value = addresses
        dut.cfg_group_en.value = config.group_enable

    # ========================================================================
    # Monitor
    # ========================================================================
    # One pass per cycle, from its falling edge: the time of day and ready are
    # driven for the cycle, then the XGMII word that the closing edge samples
    # and the outputs are read once they have settled.
    async def monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            cycle = self.cycle
            ready = cycle not in self.stalled
            dut.tod_ns.value = tod_at(cycle)
            dut.msg_rx_ready.value = int(ready)
            await ReadOnly()

            self.watch_xgmii(cycle, int(dut.xgmii_rxd.value), int(dut.xgmii_rxc.value))
            event = int(dut.rx_csr_event.value)
            for bit in range(EVENT_BITS):
                self.events[bit] += (event >> bit) & 1

            if not int(dut.rx_msg_valid.value):
                assert self.head is None, f"cycle {cycle}: valid fell before the handshake"
                continue
            seen = Item(kind=int(dut.rx_msg_kind.value), data=int(dut.rx_msg_data.value),
                        count=int(dut.rx_msg_bytes.value), last=int(dut.rx_msg_last.value),
                        frame=int(dut.rx_msg_frame.value), ok=int(dut.rx_msg_ok.value))
            if self.head is None:
                seen.presented = cycle
                self.head = seen
            else:
                assert seen.port_values() == self.head.port_values(), \
                    f"cycle {cycle}: {self.head} changed to {seen} while held"
            if ready:
                self.head.taken = cycle
                self.items.append(self.head)
                self.head = None
            else:
                self.held_cycles.append(cycle)

    def watch_xgmii(self, cycle, data, control):
        for lane in (0, 4):
            if (control >> lane) & 1 and (data >> (8 * lane)) & 0xFF == XGMII_START:
                assert self.pending, f"cycle {cycle}: /S/ with no frame queued"
                frame, error = self.pending.pop(0)
                arrival = Arrival(frame, cycle, lane, tod_at(cycle), error)
                self.arrivals.append(arrival)
                stall = self.stall_plan.get(len(self.arrivals) - 1)
                if stall is not None:
                    first = cycle + stall[0]
                    self.stalled.update(range(first, first + stall[1]))

    # ========================================================================
    # Traffic
    # ========================================================================
    def send(self, frame):
        self.pending.append((frame, False))
        self.xgmii.send_nowait(XgmiiFrame(bytes(PREAMBLE + frame)))

    async def drive(self, words, extra=64):
        """XGMII words straight onto the ports, for a bench started without
        a source, then idles until the last item is taken."""
        dut = self.dut
        for data, control in words + [(XGMII_IDLE, 0xFF)] * extra:
            await FallingEdge(dut.clk)
            dut.xgmii_rxd.value = data
            dut.xgmii_rxc.value = control
        while self.head is not None:
            await ClockCycles(dut.clk, 16)
        await ClockCycles(dut.clk, extra)

    def send_datagrams(self, count, seq=0x1000, lengths=None):
        for index in range(count):
            payload = lengths[index % len(lengths)] if lengths else None
            options = {} if payload is None else dict(payload_bytes=payload)
            frame, messages = feed_datagram(self.rng, seq, self.config, self.feed, **options)
            self.send(frame)
            seq += messages

    async def idle(self, extra=64):
        while not self.xgmii.empty() or self.xgmii.active or self.pending:
            await ClockCycles(self.dut.clk, 16)
        await ClockCycles(self.dut.clk, extra)
        while self.head is not None or self.cycle <= max(self.stalled, default=0):
            await ClockCycles(self.dut.clk, 16)
        await ClockCycles(self.dut.clk, extra)

    # ========================================================================
    # Checks
    # ========================================================================
    def check_items(self):
        """Fields of every item against the items expected from the frames,
        and no datagram lost."""
        self.expected, self.admitted = expected_items(self.arrivals, self.config)
        for index, (want, got) in enumerate(zip(self.expected, self.items)):
            assert want.fields() == got.fields(), \
                f"item {index} (datagram {want.datagram}): expected {want}, seen {got}"
            got.datagram = want.datagram
            got.reference = want.reference
            got.due = want.due
        assert len(self.items) == len(self.expected), \
            f"{len(self.items)} items, expected {len(self.expected)}"
        assert self.admitted == len(self.arrivals), "setup: a frame gave no datagram"
        assert self.events[EVENT_ADMIT_DROP] == 0, \
            f"{self.events[EVENT_ADMIT_DROP]} datagrams dropped by admission"
        assert self.events[EVENT_ADMITTED] == self.admitted, \
            f"{self.events[EVENT_ADMITTED]} admitted events for {self.admitted} datagrams"

    def check_presentation(self):
        """Item i is presented from max(u(i), h(i - 1) + 1) exactly."""
        previous = None
        for index, item in enumerate(self.items):
            expected = item.due if previous is None else max(item.due, previous.taken + 1)
            assert item.presented == expected, \
                f"item {index} ({item}, datagram {item.datagram}) presented in cycle " \
                f"{item.presented}, expected {expected} (unstalled {item.due})"
            previous = item

    def held_counts(self, first, last):
        """Items due and not yet taken in each cycle from first to last."""
        steps = [0] * (last - first + 2)
        for item in self.items:
            if item.due < item.taken:
                steps[max(item.due, first) - first] += 1
                steps[min(item.taken, last + 1) - first] -= 1
        counts = []
        running = 0
        for step in steps[:-1]:
            running += step
            counts.append(running)
        return counts

    def check_stall(self, cycles, within_datagram):
        """The stall holds exactly its length in items, the FIFO never holds
        more than the cycles an item waited since it was last empty, and the
        FIFO has drained by the bound."""
        first, end = min(self.stalled), max(self.stalled) + 1
        datagram = next(item.datagram for item in self.items if item.due >= first)
        later = [item for item in self.items
                 if item.kind == KIND_DATA and item.datagram == datagram and item.due >= end]
        assert bool(later) == within_datagram, "setup: stall placed against its case"
        for item in later:
            assert item.presented - item.due == cycles, \
                f"{item} of the stalled datagram presented {item.presented - item.due} " \
                f"cycles after its unstalled cycle, expected {cycles}"

        waited = 0
        empty_again = None
        last = self.items[-1].taken
        waiting = set(self.held_cycles)
        for cycle, count in zip(range(first - 1, last + 1), self.held_counts(first - 1, last)):
            if count == 0:
                waited = 0
                if cycle >= end and empty_again is None:
                    empty_again = cycle
                continue
            waited += cycle in waiting
            assert count <= waited, f"cycle {cycle}: {count} items held after {waited} " \
                                    f"cycles with an item waiting"
        assert empty_again is not None, "the FIFO never drained after the stall"

        bound = datagram + ceil_div(cycles, BOUNDARY_CYCLES)
        after = [item for item in self.items if item.datagram >= bound]
        assert after, f"setup: no datagram {bound} to check the drain bound on"
        for item in after:
            assert item.presented == item.due, \
                f"{item} of datagram {item.datagram} presented {item.presented - item.due} " \
                f"cycles late, all items from datagram {bound} on must be on time"
        recovered = next(item.datagram for item in self.items
                         if item.taken >= end and all(later.presented == later.due for later
                                                     in self.items if later.datagram
                                                     >= item.datagram))
        worst = max(item.presented - item.reference for item in self.items
                    if item.kind == KIND_DATA and item.taken >= first)
        return dict(datagram=datagram, empty_after=empty_again - end + 1,
                    on_time_from=recovered, bound=bound, worst_data_latency=worst)


def latencies(items, kind):
    return sorted({item.due - item.reference for item in items if item.kind == kind}), \
        sorted({item.presented - item.reference for item in items if item.kind == kind})


async def run(dut, seed, datagrams, stall=None, lengths=None, datagram=STALLED_DATAGRAM):
    bench = Bench(dut, seed)
    await bench.start()
    if stall is not None:
        bench.stall_plan[datagram] = (STALL_OFFSET, stall)
    bench.send_datagrams(datagrams, lengths=lengths)
    await bench.idle()
    bench.check_items()
    bench.check_presentation()
    return bench


async def stall_case(dut, seed, cycles, datagrams, within_datagram=True):
    bench = await run(dut, seed, datagrams, stall=cycles)
    figures = bench.check_stall(cycles, within_datagram)
    dut._log.info("stall of %d cycles in datagram %d: FIFO empty %d cycles after the stall, "
                  "items on time from datagram %d (bound %d), worst data item latency %d",
                  cycles, figures["datagram"], figures["empty_after"], figures["on_time_from"],
                  figures["bound"], figures["worst_data_latency"])


# ============================================================================
# Tests
# ============================================================================
@cocotb.test()
async def test_unstalled_latency(dut):
    """Back-to-back frames of every /T/ lane from both start lanes."""
    lengths = [1472 - trim for trim in range(8)] + [1000 + 3 * trim for trim in range(8)]
    bench = await run(dut, 11, 2 * len(lengths), lengths=lengths)
    for item in bench.items:
        assert item.presented == item.due, f"{item} presented {item.presented - item.due} " \
                                           f"cycles off its unstalled cycle"
    ends = {(arrival.lane, arrival.terminate_lane) for arrival in bench.arrivals}
    dut._log.info("start and /T/ lanes seen: %s", sorted(ends))
    assert {lane for lane, _end in ends} == {0, 4}, "setup: frames did not start in both lanes"
    assert any(lane == 4 and end >= 5 for lane, end in ends), \
        "setup: no lane-4 frame with /T/ in lanes 5 to 7"
    for kind, name in ((KIND_START, "start"), (KIND_DATA, "data"), (KIND_END, "end")):
        dut._log.info("%s items: cycles from reference word, expected %s, seen %s", name,
                      *latencies(bench.items, kind))


@cocotb.test()
async def test_short_datagrams(dut):
    """Short and empty payloads, padded frames, one data item per 8 bytes."""
    lengths = [0, 1, 7, 8, 9, 18, 26, 40]
    bench = await run(dut, 12, 2 * len(lengths), lengths=lengths)
    for item in bench.items:
        assert item.presented == item.due, f"{item} presented {item.presented - item.due} " \
                                           f"cycles off its unstalled cycle"


@cocotb.test()
async def test_stall_one_cycle(dut):
    await stall_case(dut, 21, 1, 6)


@cocotb.test()
async def test_stall_five_cycles(dut):
    await stall_case(dut, 22, 5, 6)


@cocotb.test()
async def test_stall_twenty_cycles(dut):
    await stall_case(dut, 23, 20, 9)


@cocotb.test()
async def test_stall_326_cycles(dut):
    """The longest stall that the admission rule lets pass without a drop."""
    cycles = ADMISSION_ITEMS - (2 + ceil_div(UDP_PAYLOAD, ITEM_BYTES))
    datagrams = STALLED_DATAGRAM + ceil_div(cycles, BOUNDARY_CYCLES) + 2
    await stall_case(dut, 24, cycles, datagrams, within_datagram=False)


# ============================================================================
# Header check outcomes
# ============================================================================
EVENT_HEADER = 4
EVENT_FILTER = 5
EVENT_CUT = 9


async def outcome_case(dut, seed, frames, accept_tagged=True):
    """Items and drop counts of each frame against the receive model."""
    bench = Bench(dut, seed)
    bench.config.accept_tagged = accept_tagged
    await bench.start()
    for frame in frames:
        bench.send(frame)
    await bench.idle()

    expected, admitted = expected_items(bench.arrivals, bench.config)
    results = [rx_check(arrival.frame, bench.config) for arrival in bench.arrivals]
    drops = [result.drop for result in results]
    dut._log.info("model drops %s, counts header %d filter %d admitted %d cut %d",
                  drops, bench.events[EVENT_HEADER], bench.events[EVENT_FILTER],
                  bench.events[EVENT_ADMITTED], bench.events[EVENT_CUT])
    assert bench.events[EVENT_HEADER] == drops.count(DROP_HEADER), \
        f"{bench.events[EVENT_HEADER]} header errors, model {drops.count(DROP_HEADER)}"
    assert bench.events[EVENT_FILTER] == drops.count(DROP_FILTER), \
        f"{bench.events[EVENT_FILTER]} filtered, model {drops.count(DROP_FILTER)}"
    assert bench.events[EVENT_ADMITTED] == admitted, \
        f"{bench.events[EVENT_ADMITTED]} admitted, model {admitted}"
    assert bench.events[EVENT_CUT] == sum(result.cut for result in results), \
        f"{bench.events[EVENT_CUT]} cut frames, model {sum(result.cut for result in results)}"
    assert [item.fields() for item in bench.items] == [item.fields() for item in expected], \
        f"items {[str(item) for item in bench.items]}, expected {[str(e) for e in expected]}"


@cocotb.test()
async def test_vlan_before_header(dut):
    """A tagged frame refused by VLAN[1] counts as filtered even when its
    IPv4 header is also bad, as the VLAN check comes first."""
    config = rx_config()
    payload = bytes(range(40))
    frames = [
        with_fcs(udp_frame(payload, config, vlan=5, chksum=0x1234)),
        with_fcs(udp_frame(payload, config, vlan=5, proto=6)),
        with_fcs(udp_frame(payload, config, vlan=5)),
        with_fcs(udp_frame(payload, config, chksum=0x1234)),
    ]
    await outcome_case(dut, 31, frames, accept_tagged=False)


@cocotb.test()
async def test_cut_in_udp_header(dut):
    """Frames that end anywhere from the last byte of the UDP length field
    to the fifth payload byte, against the model's datagram checks."""
    config = rx_config()
    full = udp_frame(bytes(range(64)), config)
    udp_end = 14 + 20 + 8
    frames = [full[:udp_end - 2 + cut] for cut in range(8)]
    await outcome_case(dut, 32, frames)


# ============================================================================
# Frame ended by an error without /T/
# ============================================================================
XGMII_TERM = 0xFD
XGMII_ERROR = 0xFE
XGMII_IDLE_BYTE = 0x07
LANES_PER_WORD = 8


def xgmii_words(lanes):
    """(data, control) words from (byte, is_control) lanes, idle padded."""
    lanes = list(lanes)
    lanes += [(XGMII_IDLE_BYTE, 1)] * (-len(lanes) % LANES_PER_WORD)
    words = []
    for first in range(0, len(lanes), LANES_PER_WORD):
        data = control = 0
        for lane, (byte, ctrl) in enumerate(lanes[first:first + LANES_PER_WORD]):
            data |= byte << (8 * lane)
            control |= ctrl << lane
        words.append((data, control))
    return words


@cocotb.test()
async def test_error_without_terminate(dut):
    """A frame that the PCS ends with /E/ and idles, as its receive state
    machine does for a bad block, must not hold the receiver busy: the next
    good frame is still admitted."""
    bench = Bench(dut, 41)
    cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start())
    dut.xgmii_rxd.value = XGMII_IDLE
    dut.xgmii_rxc.value = 0xFF
    dut.tod_ns.value = 0
    dut.msg_rx_ready.value = 1
    bench.configure()
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, RESET_CYCLES)
    dut.rst_n.value = 1
    await ClockCycles(dut.clk, RESET_CYCLES)

    config = bench.config
    cut = with_fcs(udp_frame(bytes(range(200)), config))[:120]
    good = with_fcs(udp_frame(bytes(range(100)), config))
    start = [(XGMII_START, 1)] + [(byte, 0) for byte in PREAMBLE[1:]]
    words = xgmii_words(start + [(byte, 0) for byte in cut] + [(XGMII_ERROR, 1)])
    words += [(XGMII_IDLE, 0xFF)] * 40
    words += xgmii_words(start + [(byte, 0) for byte in good] + [(XGMII_TERM, 1)])
    words += [(XGMII_IDLE, 0xFF)] * 60

    events = [0] * EVENT_BITS
    busy_cycles = 0
    for data, control in words:
        await FallingEdge(dut.clk)
        dut.xgmii_rxd.value = data
        dut.xgmii_rxc.value = control
        await ReadOnly()
        event = int(dut.rx_csr_event.value)
        for bit in range(EVENT_BITS):
            events[bit] += (event >> bit) & 1
        busy_cycles += int(dut.rx_busy.value)
    dut._log.info("events %s, rx_busy high %d of %d cycles", events, busy_cycles, len(words))
    assert events[EVENT_ADMITTED] == 2, \
        f"{events[EVENT_ADMITTED]} datagrams admitted, expected both frames"


@cocotb.test()
async def test_datagram_check_boundary(dut):
    """Frames that end one byte before the last byte of the UDP length field
    get no datagram checks and those that end just after it are decided, with
    and without a tag and IPv4 options."""
    config = rx_config()
    payload = bytes(range(64))
    frames = []
    for vlan in (None, 9):
        for option_bytes in (0, 40):
            options = [IPOption(b"\x01" * (option_bytes - 1) + b"\x00")] if option_bytes else []
            full = udp_frame(payload, config, vlan=vlan, options=options)
            field_end = 14 + (0 if vlan is None else 4) + 20 + option_bytes + 6
            frames += [full[:field_end - 1], full[:field_end]]
    assert [len(frame) for frame in frames] == [39, 40, 79, 80, 43, 44, 83, 84], \
        "setup: frame sizes"
    await outcome_case(dut, 33, frames)


# ============================================================================
# Frames ended by other control characters
# ============================================================================
XGMII_SEQUENCE = 0x9C
EVENT_FRAME = 0
EVENT_BAD_FCS = 1
EVENT_ERROR = 2
EVENT_GOOD = 8


def frame_lanes(frame, controls=None):
    """Lanes from /S/ to the last frame byte, with control codes at frame
    offsets."""
    controls = controls or {}
    lanes = [(XGMII_START, 1)] + [(byte, 0) for byte in PREAMBLE[1:]]
    for offset, byte in enumerate(frame):
        code = controls.get(offset)
        lanes.append((byte, 0) if code is None else (code, 1))
    return lanes


@cocotb.test()
async def test_control_character_ends_frame(dut):
    """A control character other than /E/ ends the frame as a bad one, and a
    /S/ in lane 0 or 4 also starts the next frame, which is received."""
    bench = Bench(dut, 42)
    await bench.start(source=False)
    config = bench.config

    def datagram(length):
        return with_fcs(udp_frame(bytes(bench.rng.getrandbits(8) for _ in range(length)),
                                  config))

    idle = [(XGMII_IDLE_BYTE, 1)] * 16
    lanes = []

    def alone(frame, controls=None):
        lanes.extend(frame_lanes(frame, controls) + [(XGMII_TERM, 1)] + idle)
        lanes.extend([(XGMII_IDLE_BYTE, 1)] * (-len(lanes) % LANES_PER_WORD))
        bench.pending.append(received(frame, controls or {}))

    def restarted(first, cut, second):
        lanes.extend(frame_lanes(first[:cut]))
        assert len(lanes) % 4 == 0, "setup: /S/ not in lane 0 or 4"
        bench.pending.append(received(first, {cut: XGMII_START}))
        alone(second)

    alone(datagram(120))
    alone(datagram(200), {100: XGMII_IDLE_BYTE})
    alone(datagram(200), {80: XGMII_ERROR, 130: XGMII_SEQUENCE})
    restarted(datagram(150), 104, datagram(90))
    restarted(datagram(150), 108, datagram(70))
    restarted(datagram(150), 24, datagram(60))
    await bench.drive(xgmii_words(lanes))

    assert len(bench.arrivals) == 9 and not bench.pending, \
        f"setup: {len(bench.arrivals)} frames seen"
    results = [rx_check(arrival.frame, config, arrival.error_character)
               for arrival in bench.arrivals]
    expected, admitted = expected_items(bench.arrivals, config)
    counts = {
        EVENT_FRAME: len(results),
        EVENT_BAD_FCS: sum(arrival.frame[-4:] != fcs(arrival.frame[:-4])
                           for arrival in bench.arrivals),
        EVENT_ERROR: sum(arrival.error_character for arrival in bench.arrivals),
        EVENT_HEADER: sum(result.drop == DROP_HEADER for result in results),
        EVENT_FILTER: sum(result.drop == DROP_FILTER for result in results),
        EVENT_ADMITTED: admitted,
        EVENT_GOOD: sum(result.ok for result in results),
        EVENT_CUT: sum(result.cut for result in results),
    }
    dut._log.info("events %s, model %s", bench.events, counts)
    for event, count in counts.items():
        assert bench.events[event] == count, \
            f"event {event} counted {bench.events[event]} times, model {count}"
    assert [item.fields() for item in bench.items] == [item.fields() for item in expected], \
        f"items {[str(item) for item in bench.items]}, expected {[str(e) for e in expected]}"


# ============================================================================
# Frame checks against the model
# ============================================================================
EVENT_LENGTH = 3
IP_TOTAL_MAX = 65535
IPV4_UDP_HEADERS = 28
IDLE_LANES = [(XGMII_IDLE_BYTE, 1)] * LANES_PER_WORD


def model_counts(arrivals, config):
    """Frame events expected from the receive model for frames with a good
    preamble."""
    results = [rx_check(arrival.frame, config, arrival.error_character)
               for arrival in arrivals]
    return {
        EVENT_FRAME: len(results),
        EVENT_BAD_FCS: sum(arrival.frame[-4:] != fcs(arrival.frame[:-4])
                           for arrival in arrivals),
        EVENT_ERROR: sum(arrival.error_character for arrival in arrivals),
        EVENT_LENGTH: sum(not result.length_ok for result in results),
        EVENT_HEADER: sum(result.drop == DROP_HEADER for result in results),
        EVENT_FILTER: sum(result.drop == DROP_FILTER for result in results),
        EVENT_GOOD: sum(result.ok for result in results),
        EVENT_CUT: sum(result.cut for result in results),
    }


def check_counts(bench, counts):
    bench.dut._log.info("events %s, model %s", bench.events, counts)
    for event, count in counts.items():
        assert bench.events[event] == count, \
            f"event {event} counted {bench.events[event]} times, model {count}"


@cocotb.test()
async def test_long_frame_truncation(dut):
    """The truncation check compares the frame's end with its IP total length
    over the whole 16-bit range: complete frames of 2,040 bytes and more are
    not cut, frames that end up to three bytes after the IP total length are,
    and a frame far past the longest IP total length is measured as long."""
    bench = Bench(dut, 51)
    await bench.start()
    config = bench.config

    def datagram(length, vlan=None, padding=0):
        payload = bytes(bench.rng.getrandbits(8) for _ in range(length))
        return with_fcs(udp_frame(payload, config, vlan=vlan) + bytes(padding))

    largest = IP_TOTAL_MAX - IPV4_UDP_HEADERS
    frames = [
        datagram(1994),
        datagram(1994)[:-1],
        datagram(2100, vlan=7),
        datagram(3000),
        datagram(9000)[:-4],
        datagram(9000)[:-3],
        datagram(largest),
        datagram(largest)[:-1],
        datagram(largest)[:40000],
        datagram(largest, vlan=7),
        datagram(largest, vlan=7)[:-2],
        datagram(60000, padding=70000),
    ]
    for frame in frames:
        bench.send(frame)
    await bench.idle()

    assert len(bench.arrivals) == len(frames), f"setup: {len(bench.arrivals)} frames seen"
    counts = model_counts(bench.arrivals, config)
    assert counts[EVENT_CUT] == 6, f"setup: model cuts {counts[EVENT_CUT]} frames"
    check_counts(bench, counts)
    passed = sum(rx_check(arrival.frame, config).drop is None for arrival in bench.arrivals)
    decided = bench.events[EVENT_ADMITTED] + bench.events[EVENT_ADMIT_DROP]
    assert decided == passed, f"{decided} datagrams admitted or dropped, model {passed}"


@cocotb.test()
async def test_frame_without_bytes(dut):
    """Frames that end in their SFD word or just after it, from both start
    lanes, are counted once under every check they fail, and the FCS check
    answers for each of them."""
    bench = Bench(dut, 52)
    await bench.start(source=False)
    config = bench.config
    good = with_fcs(udp_frame(bytes(range(48)), config))
    lanes = []

    def frame(idle, data, restart=False):
        """Frame after idle lanes, ended by /T/ and idles, or by the /S/ of
        the next frame."""
        lanes.extend([(XGMII_IDLE_BYTE, 1)] * idle)
        assert len(lanes) % 4 == 0, "setup: /S/ not in lane 0 or 4"
        lanes.extend(frame_lanes(data))
        bench.pending.append((bytes(data), restart))
        if not restart:
            lanes.append((XGMII_TERM, 1))
            lanes.extend([(XGMII_IDLE_BYTE, 1)] * (-len(lanes) % LANES_PER_WORD) + IDLE_LANES)

    for start_lane in (4, 0):
        frame(start_lane, b"")
        for size in range(1, 10):
            frame(start_lane, good[:size])
    frame(4, b"", restart=True)
    frame(0, good)
    frame(0, good)
    await bench.drive(xgmii_words(lanes))

    assert len(bench.arrivals) == 23 and not bench.pending, \
        f"setup: {len(bench.arrivals)} frames seen"
    check_counts(bench, model_counts(bench.arrivals, config))


# ============================================================================
# Admission room at its boundary
# ============================================================================
ROOM_FILL_CYCLES = 4000
ROOM_RELEASE_AFTER = 3
ROOM_DRAIN_CYCLES = 64


def datagram_items(payload_bytes):
    return 2 + ceil_div(payload_bytes, ITEM_BYTES)


def reference_takes(items, ready):
    """Taken cycle of each item under the presentation rule, for a ready
    pattern given as a predicate on the cycle."""
    previous = None
    for item in items:
        cycle = item.due if previous is None else max(item.due, previous + 1)
        while not ready(cycle):
            cycle += 1
        item.taken = previous = cycle


def reference_admission(arrivals, config, ready):
    """Items expected from the frames when each datagram is admitted only if
    the items held in the cycle before its decision plus its own items are
    at most 512. The decision is in the cycle of the word with the last byte
    of the UDP header, one cycle ahead of the unstalled cycle of the start
    item."""
    items = []
    decisions = []
    tag = 0
    for arrival in arrivals:
        frame = frame_items(arrival, tag, tag & TAG_MASK, config)
        if frame is None:
            continue
        decision = frame[0].reference
        reference_takes(items, ready)
        held = sum(1 for item in items if item.due <= decision - 1 < item.taken)
        admitted = held + len(frame) <= ADMISSION_ITEMS
        decisions.append((decision, held, len(frame), admitted))
        if admitted:
            items += frame
            tag += 1
    reference_takes(items, ready)
    return items, decisions


class RoomBench(Bench):
    """Ready held low from reset until the last datagram's decision, with one
    take at a cycle given relative to that decision."""

    def __init__(self, dut, seed, probe, take):
        super().__init__(dut, seed)
        self.probe = probe
        self.take = take
        self.decision = None
        self.release = None
        self.event_cycles = {EVENT_ADMIT_DROP: [], EVENT_ADMITTED: []}

        # ready low until the probe's /S/ sets the release
        self.stalled = set(range(1, ROOM_FILL_CYCLES))

    def ready(self, cycle):
        if cycle >= self.release:
            return True
        return self.take is not None and cycle == self.decision + self.take

    def watch_xgmii(self, cycle, data, control):
        super().watch_xgmii(cycle, data, control)

        # decision cycle of the probe, from its frame geometry
        if self.decision is None and len(self.arrivals) > self.probe:
            arrival = self.arrivals[self.probe]
            result = rx_check(arrival.frame, self.config)
            assert result.drop is None, "setup: the probe datagram fails its checks"
            self.decision = arrival.cycle_of(result.payload_at - 1)
            self.release = self.decision + ROOM_RELEASE_AFTER
            self.stalled = {stalled for stalled in range(1, self.release)
                            if not self.ready(stalled)}

        # event pulse cycles, logged against the decision
        event = int(self.dut.rx_csr_event.value)
        for bit, cycles in self.event_cycles.items():
            if (event >> bit) & 1:
                cycles.append(cycle)


async def room_case(dut, seed, fill, probe, take=None):
    """Fill the FIFO with the fill datagrams behind a stall, offer the probe
    datagram, and compare admission and items with the reference."""
    bench = RoomBench(dut, seed, len(fill), take)
    await bench.start()
    bench.send_datagrams(len(fill) + 1, lengths=fill + [probe])
    await bench.idle()
    count = None
    while count != len(bench.items):
        count = len(bench.items)
        await ClockCycles(dut.clk, ROOM_DRAIN_CYCLES)

    expected, decisions = reference_admission(bench.arrivals, bench.config, bench.ready)
    decision, held, own, admitted = decisions[-1]
    assert decision == bench.decision, "setup: decision cycle"
    assert own == datagram_items(probe), "setup: probe item count"
    assert all(entry[3] for entry in decisions[:-1]), "setup: a fill datagram was dropped"
    arriving = [item for item in expected if decision - 1 <= item.due <= decision + 1
                and item.datagram < len(fill)]
    assert not arriving, "setup: a fill item arrives next to the decision"
    dut._log.info("probe decision in cycle %d: %d items held in the cycle before, %d own, "
                  "%s by the reference, event 6 in %s, event 7 in %s", decision, held, own,
                  "admitted" if admitted else "dropped",
                  [cycle - decision for cycle in bench.event_cycles[EVENT_ADMIT_DROP]],
                  [cycle - decision for cycle in bench.event_cycles[EVENT_ADMITTED]])

    verdict = "admitted" if bench.events[EVENT_ADMITTED] > len(fill) else "dropped"
    assert bench.events[EVENT_ADMIT_DROP] == int(not admitted) and \
        bench.events[EVENT_ADMITTED] == len(fill) + int(admitted), \
        f"probe of {own} items after {held} held: {verdict} (events 6 and 7 counted " \
        f"{bench.events[EVENT_ADMIT_DROP]} and {bench.events[EVENT_ADMITTED]}), expected " \
        f"{'admitted' if admitted else 'dropped'}"
    previous = None
    for index, (want, got) in enumerate(zip(expected, bench.items)):
        assert want.fields() == got.fields(), \
            f"item {index} (datagram {want.datagram}): expected {want}, seen {got}"
        presented = want.due if previous is None else max(want.due, previous + 1)
        assert (got.presented, got.taken) == (presented, want.taken), \
            f"item {index} ({want}) presented and taken in cycles {got.presented} and " \
            f"{got.taken}, expected {presented} and {want.taken}"
        previous = want.taken
    assert len(bench.items) == len(expected), \
        f"{len(bench.items)} items, expected {len(expected)}"
    return held + own, admitted


FILL_LONG = UDP_PAYLOAD
FILL_326 = 1104
FILL_327 = 1105


@cocotb.test()
async def test_admission_room_exact(dut):
    """326 items held and a probe of 186 items fill the FIFO to 512."""
    total, admitted = await room_case(dut, 61, [FILL_LONG, FILL_326], UDP_PAYLOAD)
    assert (total, admitted) == (512, True), "setup: room case"


@cocotb.test()
async def test_admission_room_one_over(dut):
    """327 items held and a probe of 186 items are one item too many."""
    total, admitted = await room_case(dut, 62, [FILL_LONG, FILL_327], UDP_PAYLOAD)
    assert (total, admitted) == (513, False), "setup: room case"


@cocotb.test()
async def test_admission_room_one_over_short_item(dut):
    """A probe whose last data item holds one byte counts that item."""
    total, admitted = await room_case(dut, 63, [FILL_LONG, FILL_326], UDP_PAYLOAD + 1)
    assert (total, admitted) == (513, False), "setup: room case"


@cocotb.test()
async def test_admission_room_take_in_decision_cycle(dut):
    """327 items held and an item taken in the decision cycle: that item
    still counts, so the probe is dropped."""
    total, admitted = await room_case(dut, 64, [FILL_LONG, FILL_327], UDP_PAYLOAD, take=0)
    assert (total, admitted) == (513, False), "setup: room case"


@cocotb.test()
async def test_admission_room_take_before_decision(dut):
    """327 items arrive and one is taken in the cycle before the decision, so
    326 are held in that cycle and the probe fits exactly."""
    total, admitted = await room_case(dut, 65, [FILL_LONG, FILL_327], UDP_PAYLOAD, take=-1)
    assert (total, admitted) == (512, True), "setup: room case"


@cocotb.test()
async def test_admission_room_take_at_start_cycle(dut):
    """327 items held and an item taken in the unstalled cycle of the start
    item, after the decision, so the probe is dropped."""
    total, admitted = await room_case(dut, 66, [FILL_LONG, FILL_327], UDP_PAYLOAD, take=1)
    assert (total, admitted) == (513, False), "setup: room case"
