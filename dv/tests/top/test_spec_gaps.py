# ============================================================================
# test_spec_gaps.py
# Port fields and host requests meeting in one cycle
# ============================================================================

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge
from cocotbext.eth import XgmiiFrame

from ofgmodel import host
from ofgmodel import params as p
from ofgmodel.feed import build_payload
from ofgmodel.frames import PREAMBLE, udp_frame, with_fcs
from ofgmodel.profiles import all_buy_profile
from ofgtb import XGMII_START, PendingFrame, Testbench
from tbx_host import (CANARY_BASE, CANARY_STRIDE, bit, canary, counter_delta, engine_light,
                      first_switch, read_counters, stage)
from test_canary_stop import vectors_for
from test_log import LogHost

CREDITS = 16
CREDIT_COUNT_MASK = 0x1F
CREDIT_REFUSED = 1 << 8
VECTOR_BEATS = 9
BAD_OPCODE = 0x7F
ABSENT_KEY = 65
WORD_FAILED = p.OFG_STAT_CMD_FAIL
WALK_CYCLES = 4200

FIXED_FIELDS = {"id": [0], "size": [4], "burst": [1], "lock": [0], "cache": [3], "prot": [0]}
MAX_BURST = 16
GAP_KEYS = [0x00C5_0000 + index for index in range(4)]
LOG_BASE = 0x7_0000_0000
LOG_SLOTS = 256


def field(signal):
    value = signal.value
    return int(value) if value.is_resolvable else None


def expect(tb, holds, text):
    if not holds:
        tb.board.error(text)


# ============================================================================
# Port monitors
# ============================================================================
class HostPort:
    """Handshakes on s_axil and m_axi write responses, by the rising edge
    that takes them."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.address_writes = []
        self.data_writes = []
        self.address_reads = []
        self.response_rises = []
        self.memory_responses = []
        self.awready_first = None
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        response = 0
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            if not bit(dut.rst_n):
                self.awready_first = None
            elif self.awready_first is None and bit(dut.s_axil_awready):
                self.awready_first = self.cycle
            if bit(dut.s_axil_awvalid) and bit(dut.s_axil_awready):
                self.address_writes.append((self.cycle, int(dut.s_axil_awaddr.value)))
            if bit(dut.s_axil_wvalid) and bit(dut.s_axil_wready):
                self.data_writes.append((self.cycle, int(dut.s_axil_wdata.value)))
            if bit(dut.s_axil_arvalid) and bit(dut.s_axil_arready):
                self.address_reads.append((self.cycle, int(dut.s_axil_araddr.value)))
            if bit(dut.m_axi_bvalid) and bit(dut.m_axi_bready):
                self.memory_responses.append(self.cycle)
            now = bit(dut.s_axil_bvalid)
            if now and not response:
                self.response_rises.append(self.cycle)
            response = now

    def last_read_of(self, address):
        return [cycle for cycle, seen in self.address_reads if seen == address][-1]


class ManagerFields:
    """Every address-channel field of m_axi, and the cycles with a ready low."""

    READ = ("arid", "arlen", "arsize", "arburst", "arlock", "arcache", "arprot")
    WRITE = ("awid", "awlen", "awsize", "awburst", "awlock", "awcache", "awprot")

    def __init__(self, dut):
        self.dut = dut
        self.reads = []
        self.writes = []
        self.owed = 0
        self.rready_low_owed = 0
        self.rready_low_idle = 0
        self.beats_held = 0
        self.bready_low = 0
        self.task = cocotb.start_soon(self._run())

    def _sample(self, names, address):
        dut = self.dut
        values = {name: field(getattr(dut, f"m_axi_{name}")) for name in names}
        values["address"] = int(address.value)
        return values

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            ready = bit(dut.m_axi_rready)
            if not ready:
                if self.owed:
                    self.rready_low_owed += 1
                else:
                    self.rready_low_idle += 1
                self.beats_held += bit(dut.m_axi_rvalid)
            if bit(dut.m_axi_arvalid) and bit(dut.m_axi_arready):
                burst = self._sample(self.READ, dut.m_axi_araddr)
                self.reads.append(burst)
                self.owed += burst["arlen"] + 1
            if bit(dut.m_axi_rvalid) and ready:
                self.owed -= 1
            if bit(dut.m_axi_awvalid) and bit(dut.m_axi_awready):
                self.writes.append(self._sample(self.WRITE, dut.m_axi_awaddr))
            self.bready_low += 1 - bit(dut.m_axi_bready)

    def values(self, bursts, name):
        return sorted({burst[name] for burst in bursts}, key=lambda value: -1 if value is None
                      else value)


# ============================================================================
# Host port driven directly
# ============================================================================
async def hold_valid(dut, valid, ready, delay):
    for _ in range(delay):
        await RisingEdge(dut.clk)
    valid.value = 1
    while True:
        await RisingEdge(dut.clk)
        if bit(ready):
            break
    valid.value = 0


async def raw_write(tb, address, value, address_delay=0, data_delay=0, prot=0):
    """One AXI4-Lite write with AW and W raised on their own cycles. The
    response is taken by the manager's B sink and returned from there."""
    dut = tb.dut
    dut.s_axil_awaddr.value = address
    dut.s_axil_awprot.value = prot
    dut.s_axil_wdata.value = value
    dut.s_axil_wstrb.value = 0xF
    address_task = cocotb.start_soon(hold_valid(dut, dut.s_axil_awvalid, dut.s_axil_awready,
                                                address_delay))
    data_task = cocotb.start_soon(hold_valid(dut, dut.s_axil_wvalid, dut.s_axil_wready,
                                             data_delay))
    await address_task
    await data_task
    response = await tb.axil.write_if.b_channel.recv()
    return int(response.bresp)


async def raw_read(tb, address, delay=0, prot=0):
    dut = tb.dut
    for _ in range(delay):
        await RisingEdge(dut.clk)
    dut.s_axil_araddr.value = address
    dut.s_axil_arprot.value = prot
    await hold_valid(dut, dut.s_axil_arvalid, dut.s_axil_arready, 0)
    response = await tb.axil.read_if.r_channel.recv()
    return int(response.rdata), int(response.rresp)


async def credit_state(tb):
    credit, _resp = await tb.read(p.OFG_REG_CREDIT)
    count, _resp = await tb.read(p.OFG_REG_STATUS_CNT)
    return credit, count


async def pop_all(tb):
    words = []
    while True:
        word, _resp = await tb.read(p.OFG_REG_STATUS)
        status = host.Status.decode(word)
        if not status.valid:
            return words
        words.append(status)


# ============================================================================
# Fixed fields of the host memory port
# ============================================================================
@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_manager_fixed_fields(dut):
    """Loads, a canary and log bursts, with every AR and AW field recorded.
    Both address channels carry the fixed fields of the Interface
    Specification, section 2.1, bursts are at most 16 beats, a vector read is
    nine beats and bready stays high. Cycles with rready low are recorded."""
    tb = Testbench(dut, seed=8101, strict=False, watchdog=200_000)
    await tb.start()
    fields = ManagerFields(dut)
    profile = all_buy_profile(2, seed=8101)
    await tb.engine_with(profile, GAP_KEYS)

    # log bursts beside image and vector reads
    log = LogHost(tb, LOG_BASE, LOG_SLOTS)
    await log.start()
    for index in range(3):
        tb.send(tb.datagram(0x300 + 16 * index, tb.bodies(profile, GAP_KEYS * 2)))
    await tb.traffic_idle(100)
    await tb.load(1, profile)
    await canary(tb, 1, vectors_for(tb, profile, 4))
    await tb.drain(200)
    await log.collect()

    reads, writes = fields.reads, fields.writes
    vector_reads = [burst for burst in reads
                    if CANARY_BASE <= burst["address"] < CANARY_BASE + CANARY_STRIDE]
    image_reads = [burst for burst in reads if burst not in vector_reads]
    for name in ManagerFields.READ:
        tb.log.info("read %s: %s", name, fields.values(reads, name))
    for name in ManagerFields.WRITE:
        tb.log.info("write %s: %s", name, fields.values(writes, name))
    tb.log.info("image bursts %d, lengths %s; vector bursts %d", len(image_reads),
                fields.values(image_reads, "arlen"), len(vector_reads))

    expect(tb, reads and writes and vector_reads,
           f"{len(reads)} reads, {len(writes)} writes, {len(vector_reads)} vector reads")
    for channel, bursts in (("ar", reads), ("aw", writes)):
        for name, values in FIXED_FIELDS.items():
            seen = fields.values(bursts, channel + name)
            expect(tb, seen == values, f"{channel}{name} took {seen}, expected {values}")
        lengths = fields.values(bursts, channel + "len")
        expect(tb, None not in lengths and max(lengths) <= MAX_BURST - 1,
               f"{channel}len took {lengths}")
    lengths = fields.values(vector_reads, "arlen")
    expect(tb, lengths == [VECTOR_BEATS - 1], f"vector reads of arlen {lengths}")
    tb.log.info("rready low in %d cycles with beats owed (%d with rvalid high), %d without",
                fields.rready_low_owed, fields.beats_held, fields.rready_low_idle)
    expect(tb, fields.bready_low == 0, f"bready low in {fields.bready_low} cycles")
    await tb.finish()


# ============================================================================
# Doorbell against a STATUS read on a full queue
# ============================================================================
FILL_KEY = 0x00C6_0000
MEET_OFFSETS = range(-4, 5)


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_doorbell_meets_status_read(dut):
    """Sixteen unread status words hold every credit. A doorbell and a STATUS
    read are swept against each other. A read whose address handshake comes
    before the doorbell's response edge frees a credit for it, and a read at
    that edge or later does not. No word is lost and every accepted doorbell
    gets one word."""
    tb = Testbench(dut, seed=8102, strict=False, watchdog=200_000)
    await tb.start()
    await ClockCycles(dut.clk, WALK_CYCLES)
    port = HostPort(dut)
    key = FILL_KEY
    accepted = []

    async def fill(count):
        nonlocal key
        for _ in range(count):
            tag = tb.next_tag()
            await tb.doorbell(host.inst_unmap(tag, key))
            accepted.append(tag)
            key += 1
        await ClockCycles(dut.clk, 40)

    await fill(CREDITS)
    credit, count = await credit_state(tb)
    assert (credit, count) == (0, CREDITS), f"setup: CREDIT {credit:#x}, STATUS_CNT {count}"

    popped = []
    outcomes = {}
    for offset in MEET_OFFSETS:
        tag = tb.next_tag()
        await stage(tb, host.inst_unmap(tag, key)[:2])
        key += 1
        await RisingEdge(dut.clk)
        write_task = cocotb.start_soon(raw_write(tb, p.OFG_REG_DOORBELL, 1,
                                                 address_delay=max(0, -offset),
                                                 data_delay=max(0, -offset)))
        read_task = cocotb.start_soon(raw_read(tb, p.OFG_REG_STATUS, max(0, offset)))
        response = await write_task
        word, _resp = await read_task
        status = host.Status.decode(word)
        expect(tb, status.valid, f"offset {offset}: STATUS read {word:#x} on a full FIFO")
        popped.append(status.tag)
        # the response edge is the one before BVALID is first sampled high
        meet = port.last_read_of(p.OFG_REG_STATUS) - (port.response_rises[-1] - 1)

        await ClockCycles(dut.clk, 20)
        credit, count = await credit_state(tb)
        refused = bool(credit & CREDIT_REFUSED)
        outcomes[meet] = refused
        tb.log.info("read handshake %+d cycles from the doorbell response: %s (bresp %d)",
                    meet, "refused" if refused else "accepted", response)
        expect(tb, response == 0, f"doorbell at {meet:+d}: bresp {response}")
        if refused:
            expect(tb, (credit & CREDIT_COUNT_MASK, count) == (1, CREDITS - 1),
                   f"refused at {meet:+d}: CREDIT {credit:#x}, STATUS_CNT {count}")
            await tb.write(p.OFG_REG_CREDIT, CREDIT_REFUSED)
            await fill(1)
        else:
            accepted.append(tag)
            expect(tb, (credit & CREDIT_COUNT_MASK, count) == (0, CREDITS),
                   f"accepted at {meet:+d}: CREDIT {credit:#x}, STATUS_CNT {count}")
        if meet < 0:
            expect(tb, not refused, f"doorbell refused with the STATUS read {-meet} cycles "
                                    "ahead of its response edge")
        else:
            expect(tb, refused, f"doorbell accepted with the STATUS read {meet} cycles "
                                "behind its response edge")

    # the rule is a threshold on the offset
    ordered = [outcomes[meet] for meet in sorted(outcomes)]
    expect(tb, ordered == sorted(ordered), f"outcome by offset not monotonic: {outcomes}")
    expect(tb, 0 in outcomes, f"no same-cycle case among offsets {sorted(outcomes)}")

    # one word for every accepted doorbell, all credits back
    popped += [status.tag for status in await pop_all(tb)]
    expect(tb, sorted(popped) == sorted(accepted),
           f"status tags {sorted(popped)} against accepted doorbells {sorted(accepted)}")
    credit, count = await credit_state(tb)
    expect(tb, (credit, count) == (CREDITS, 0), f"end: CREDIT {credit:#x}, STATUS_CNT {count}")
    tb.count_check = False
    await tb.finish()


# ============================================================================
# Descriptor registers after a doorbell
# ============================================================================
DESC_KEYS = (0x00C7_0001, 0x00C7_0002)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_descriptor_after_doorbell(dut):
    """The doorbell copies the descriptor. DESC1 rewritten right after the
    response changes only the next command, the window reads back what was
    written, and ringing again sends the staged descriptor once more."""
    tb = Testbench(dut, seed=8103, strict=False)
    await tb.start()
    first, second = DESC_KEYS
    await tb.inst_map(first, 11, 1)
    await tb.inst_map(second, 12, 2)

    tag = tb.next_tag()
    words = host.inst_unmap(tag, first)
    await tb.doorbell(words)
    await tb.write(p.OFG_REG_DESC0 + 4, second)
    staged = [(await tb.read(p.OFG_REG_DESC0 + 4 * index))[0] for index in range(8)]
    wanted = [words[0], second] + words[2:]
    expect(tb, staged == wanted, f"DESC0 to DESC7 read {[hex(word) for word in staged]}, "
                                 f"expected {[hex(word) for word in wanted]}")
    await tb.write(p.OFG_REG_DOORBELL, 1)
    await ClockCycles(dut.clk, 40)

    statuses = await pop_all(tb)
    expect(tb, [(status.tag, status.code) for status in statuses]
           == [(tag, p.OFG_ST_OK), (tag, p.OFG_ST_OK)],
           f"two unmaps answered {statuses}")
    tb.model.inst_unmap(first)
    tb.model.inst_unmap(second)
    await tb.inst_unmap(first)
    await tb.inst_unmap(second)
    tb.count_check = False
    await tb.finish()


# ============================================================================
# AXI4-Lite channel order
# ============================================================================
ORDER_CASES = ((0, 0), (0, 3), (3, 0), (0, 1), (1, 0))
PROT_VALUES = range(8)
RESPONSE_HOLD = 20


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_host_write_channel_order(dut):
    """AW and W raised in either order or together, every value of AWPROT
    and ARPROT, and a response held by bready low: every write takes effect,
    the protection fields change nothing, and BVALID and BRESP stay stable
    until the response is taken."""
    tb = Testbench(dut, seed=8104, strict=False)
    await tb.start()
    port = HostPort(dut)

    for index, (address_delay, data_delay) in enumerate(ORDER_CASES):
        value = 0x1000 + index
        await RisingEdge(dut.clk)
        response = await raw_write(tb, p.OFG_REG_UDP_PORT, value, address_delay, data_delay)
        seen, _resp = await tb.read(p.OFG_REG_UDP_PORT)
        expect(tb, (response, seen) == (0, value),
               f"AW after {address_delay}, W after {data_delay}: bresp {response}, "
               f"UDP_PORT {seen:#x}, expected {value:#x}")

    # every protection value, on a write and on a read
    for prot in PROT_VALUES:
        value = 0x2000 + prot
        response = await raw_write(tb, p.OFG_REG_UDP_PORT, value, prot=prot)
        seen, read_response = await raw_read(tb, p.OFG_REG_UDP_PORT, prot=prot)
        expect(tb, (response, read_response, seen) == (0, 0, value),
               f"prot {prot}: bresp {response}, rresp {read_response}, UDP_PORT {seen:#x}")

    # response held
    sink = tb.axil.write_if.b_channel
    sink.pause = True
    await ClockCycles(dut.clk, 2)
    write_task = cocotb.start_soon(raw_write(tb, p.OFG_REG_GROUP0 + 4, 0xEF00_0001))
    await tb.wait_until(lambda: bit(dut.s_axil_bvalid), 40, "BVALID")
    held = []
    for _ in range(RESPONSE_HOLD):
        await RisingEdge(dut.clk)
        held.append((bit(dut.s_axil_bvalid), field(dut.s_axil_bresp)))
    sink.pause = False
    response = await write_task
    expect(tb, set(held) == {(1, 0)}, f"BVALID and BRESP while bready low: {set(held)}")
    seen, _resp = await tb.read(p.OFG_REG_GROUP0 + 4)
    expect(tb, (response, seen) == (0, 0xEF00_0001),
           f"held response: bresp {response}, GROUP1 {seen:#x}")
    await tb.write(p.OFG_REG_GROUP0 + 4, 0)
    tb.log.info("s_axil writes taken: %d address, %d data", len(port.address_writes),
                len(port.data_writes))
    await tb.configure()
    tb.count_check = False
    await tb.finish()


# ============================================================================
# Status FIFO around the end of the reset walk
# ============================================================================
# A map command rung during the walk has its word in the status FIFO from edge
# R + 4,100, which gives a word entry at a known edge.
WALK_ENTRY = 4100
ENTRY_OFFSETS = range(-1, 2)
SECOND_LEADS = range(0, 7)
SECOND_COMMANDS = {
    "bad_opcode": (BAD_OPCODE, p.OFG_ST_BAD_OPCODE, 1),
    "reg_set": (p.OFG_OP_REG_SET, p.OFG_ST_REG_ARG, 4),
    "rollback": (p.OFG_OP_MDL_ROLLBACK, p.OFG_ST_NO_PREVIOUS, 4),
}


async def walk_reset(tb, port):
    """Reset, then return the release edge R on the monitor's count."""
    dut = tb.dut
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 8)
    dut.rst_n.value = 1
    tb.forget()
    await tb.wait_until(lambda: port.awready_first is not None, 20, "awready after reset")
    return port.awready_first - 2


async def ring_walk_unmap(tb):
    """inst_unmap of an absent key, held by the walk. Returns its tag."""
    tag = tb.next_tag()
    await stage(tb, host.inst_unmap(tag, ABSENT_KEY)[:2])
    await tb.write(p.OFG_REG_DOORBELL, 1)
    return tag


async def until_edge(port, edge):
    while port.cycle < edge:
        await RisingEdge(port.dut.clk)


def status_op(status):
    return BAD_OPCODE if status.code == p.OFG_ST_BAD_OPCODE else status.op


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_status_read_meets_word_entry(dut):
    """Reads of STATUS_CNT and of STATUS whose address handshake is swept
    across the edge at which a map word enters an empty FIFO. A read before
    the entry finds the FIFO empty, a read after it finds the word, and the
    word is read exactly once."""
    tb = Testbench(dut, seed=8106, strict=False, watchdog=200_000)
    port = HostPort(dut)
    await ClockCycles(dut.clk, 2)
    for register, name in ((p.OFG_REG_STATUS_CNT, "STATUS_CNT"), (p.OFG_REG_STATUS, "STATUS")):
        outcomes = {}
        for offset in ENTRY_OFFSETS:
            release = await walk_reset(tb, port)
            tag = await ring_walk_unmap(tb)
            await until_edge(port, release + WALK_ENTRY + offset - 1)
            word, _resp = await raw_read(tb, register)
            entry = port.last_read_of(register) - release - WALK_ENTRY
            await ClockCycles(dut.clk, 10)
            rest = await pop_all(tb)
            if register == p.OFG_REG_STATUS:
                first = host.Status.decode(word)
                found = first.valid
                words = ([first] if found else []) + rest
            else:
                found = word == 1
                words = rest
            outcomes[entry] = found
            tb.log.info("%s read at R + %d: %#x", name, WALK_ENTRY + entry, word)
            expect(tb, [(status.tag, status.code) for status in words]
                   == [(tag, p.OFG_ST_NOT_MAPPED)],
                   f"{name} read at R + {WALK_ENTRY + entry}: words {words}")
            expect(tb, word == 0 or found, f"{name} read at R + {WALK_ENTRY + entry} "
                                           f"returned {word:#x}")
            if entry < 0:
                expect(tb, not found, f"{name} read at R + {WALK_ENTRY + entry} found the "
                                      "word before its entry")
            else:
                expect(tb, found == (entry > 0),
                       f"{name} read at R + {WALK_ENTRY + entry} returned {word:#x}")
        expect(tb, 0 in outcomes, f"{name}: no read at the entry edge among "
                                  f"{sorted(outcomes)}")
    tb.count_check = False
    await tb.finish()


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_status_words_of_two_units(dut):
    """A refused command of csr, trg or mdl is rung so that its word enters
    the status FIFO around the edge at which a walk-held map word enters,
    one step placing both words on that edge by the idle latencies of the
    Interface Specification, section 9.1. As the doorbell moves by one cycle
    at a time the order of the two words flips. Both words arrive with their
    own tag and code at every step, and counter 40 counts each."""
    tb = Testbench(dut, seed=8107, strict=False, watchdog=400_000)
    port = HostPort(dut)
    await ClockCycles(dut.clk, 2)
    for name, (opcode, code, latency) in SECOND_COMMANDS.items():
        orders = []
        for lead in SECOND_LEADS:
            release = await walk_reset(tb, port)
            before, _resp = await tb.read(p.OFG_REG_STATS + 4 * WORD_FAILED)
            first_tag = await ring_walk_unmap(tb)
            second_tag = tb.next_tag()
            await tb.write(p.OFG_REG_DESC0, opcode | second_tag << p.OFG_CMD_TAG_LSB)
            await until_edge(port, release + WALK_ENTRY - lead - 2)
            await raw_write(tb, p.OFG_REG_DOORBELL, 1)
            doorbell = port.response_rises[-1] - 1 - release
            await ClockCycles(dut.clk, 20)
            words = await pop_all(tb)
            after, _resp = await tb.read(p.OFG_REG_STATS + 4 * WORD_FAILED)
            seen = sorted((status.tag, status_op(status), status.code) for status in words)
            wanted = sorted([(first_tag, p.OFG_OP_INST_UNMAP, p.OFG_ST_NOT_MAPPED),
                             (second_tag, opcode, code)])
            expect(tb, seen == wanted, f"{name} rung at R + {doorbell}: words {words}")
            counted = (after - before) & 0xFFFF_FFFF
            expect(tb, counted == 2, f"{name} rung at R + {doorbell}: counter 40 rose by "
                                     f"{counted}")
            if len(words) == 2:
                orders.append((doorbell, "map first" if words[0].tag == first_tag
                               else f"{name} first"))
        tb.log.info("%s doorbell edge against the map word: %s", name,
                    ", ".join(f"R + {edge} {order}" for edge, order in orders))
        flips = {order for _edge, order in orders}
        expect(tb, len(flips) == 2, f"{name}: the order never flipped ({flips})")
        meet = WALK_ENTRY - latency
        expect(tb, meet in [edge for edge, _order in orders],
               f"{name}: no doorbell at R + {meet}, whose word meets the map word")
    tb.count_check = False
    await tb.finish()


# ============================================================================
# Status word latency on an idle block
# ============================================================================
LATENCY_READS = range(0, 12)
LATENCY_KEY = 0x00C8_0001
LOAD_LENGTH = 0x11


def latency_commands():
    """Descriptors with the code each must answer and the edge, after the
    doorbell response edge, at which its word enters the status FIFO."""
    return [
        ("bad_opcode", lambda tag: [BAD_OPCODE | tag << p.OFG_CMD_TAG_LSB] + [0] * 7,
         p.OFG_ST_BAD_OPCODE, 1),
        ("inst_unmap absent", lambda tag: host.inst_unmap(tag, ABSENT_KEY), p.OFG_ST_NOT_MAPPED,
         5),
        ("inst_map present", lambda tag: host.inst_map(tag, LATENCY_KEY, 21, 5), p.OFG_ST_OK, 5),
        ("reg_set", lambda tag: host.reg_set(tag, 5, 4, 1, 8), p.OFG_ST_OK, 4),
        ("reg_set refused", lambda tag: host.reg_set(tag, 65, 4, 1, 8), p.OFG_ST_REG_ARG, 4),
        ("mdl_rollback refused", host.mdl_rollback, p.OFG_ST_NO_PREVIOUS, 4),
        ("mdl_commit refused", lambda tag: host.mdl_commit(tag, 1, None, True),
         p.OFG_ST_NOT_CLEAN, 4),
        ("mdl_load refused", lambda tag: host.mdl_load(tag, 1, 0x1000, 64, 0), LOAD_LENGTH, 4),
    ]


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_status_latency(dut):
    """Each command is rung on an idle block with STATUS_CNT read at a swept
    edge after the rise of the doorbell's BVALID. The first read that finds
    the word gives the edge of its entry, which must be the one the
    Interface Specification, section 9.1, gives for an idle block. Every word
    arrives once."""
    tb = Testbench(dut, seed=8108, strict=False, watchdog=400_000)
    await tb.start()
    await ClockCycles(dut.clk, WALK_CYCLES)
    port = HostPort(dut)
    await tb.inst_map(LATENCY_KEY, 21, 5)

    # write and read latencies of the directly driven port
    await RisingEdge(dut.clk)
    begin = port.cycle
    await raw_write(tb, p.OFG_REG_UDP_PORT, 0)
    write_lead = port.response_rises[-1] - 1 - begin
    await RisingEdge(dut.clk)
    begin = port.cycle
    await raw_read(tb, p.OFG_REG_STATUS_CNT)
    read_lead = port.last_read_of(p.OFG_REG_STATUS_CNT) - begin
    tb.log.info("doorbell response edge %d cycles after the start, read handshake %d",
                write_lead, read_lead)
    await tb.configure()

    for name, words_of, code, wanted in latency_commands():
        entries = set()
        found_at = {}
        for reads in LATENCY_READS:
            tag = tb.next_tag()
            await stage(tb, words_of(tag))
            await RisingEdge(dut.clk)
            write_task = cocotb.start_soon(raw_write(tb, p.OFG_REG_DOORBELL, 1))
            delay = write_lead + reads - read_lead
            read_task = cocotb.start_soon(raw_read(tb, p.OFG_REG_STATUS_CNT, max(0, delay)))
            await write_task
            count, _resp = await read_task
            doorbell = port.response_rises[-1] - 1
            edge = port.last_read_of(p.OFG_REG_STATUS_CNT) - doorbell
            await ClockCycles(dut.clk, 30)
            statuses = await pop_all(tb)
            expect(tb, [(status.tag, status.code) for status in statuses] == [(tag, code)],
                   f"{name}: words {statuses}, expected tag {tag} code {code:#04x}")
            found_at[edge] = count
        seen = sorted(edge for edge, count in found_at.items() if count)
        missed = sorted(edge for edge, count in found_at.items() if not count)
        if seen and (not missed or max(missed) < min(seen)):
            entries.add(min(seen) - 1)
        expect(tb, entries == {wanted}, f"{name}: STATUS_CNT by read edge {found_at}, "
                                        f"expected the word from edge {wanted}")
        tb.log.info("%s: word enters %s edges after the doorbell response edge (reads %s)",
                    name, sorted(entries), found_at)
    tb.count_check = False
    await tb.finish()


# ============================================================================
# Effect cycle of reg_set
# ============================================================================
# With the group closed, a reg_set to sigma 255 and rho 1 gives its first token
# at the start of the second cycle after its effect cycle. Moving the doorbell
# one cycle at a time against a steady stream of buy decisions, the first
# trigger jumps to the next decision when that cycle passes a decision.
EFFECT_KEY = 0x00C9_0001
EFFECT_MESSAGES = 24
EFFECT_BASE = 40
EFFECT_OFFSETS = range(0, 10)
EFFECT_WAIT = 600
EFFECT_CYCLE = 2


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_reg_set_effect_cycle(dut):
    """A closed group regulator is opened by a reg_set rung at a swept cycle
    during a datagram of buy decisions on that group. The first trigger
    gives the first cycle with a token, from which the effect cycle of the
    reg_set is found. It must be the second cycle after the first cycle of
    its doorbell's BVALID (Interface Specification, section 7.1)."""
    tb = Testbench(dut, seed=8109, strict=False, watchdog=400_000)
    await tb.start()
    profile = all_buy_profile(2, seed=8109)
    await engine_light(tb, profile, [EFFECT_KEY])
    await first_switch(tb, profile, [EFFECT_KEY])
    await pop_all(tb)

    # the scoreboard cannot follow reg_set doorbells that the model never sees
    starts = []
    tb._frame_started = lambda timing: starts.append(timing.start_cycle)
    tb._record_seen = lambda record: None
    frame = tb.datagram(0x900, tb.bodies(profile, [EFFECT_KEY] * EFFECT_MESSAGES))

    # calibrate the lead of a doorbell driven by hand
    await stage(tb, host.reg_set(tb.next_tag(), 0, 0, 1, 1))
    await RisingEdge(dut.clk)
    begin = tb.cycle
    await raw_write(tb, p.OFG_REG_DOORBELL, 1)
    write_lead = tb.bvalid_rise - begin
    await ClockCycles(dut.clk, 20)
    await pop_all(tb)

    runs = []
    for offset in EFFECT_OFFSETS:
        await stage(tb, host.reg_set(tb.next_tag(), 0, 255, 1, 1))
        first_record = len(tb.records)
        tb.send(frame)
        await tb.wait_until(lambda: len(starts) > len(runs), 3000, "frame start")
        start = starts[-1]
        while tb.cycle < start + EFFECT_BASE + offset - write_lead:
            await RisingEdge(dut.clk)
        await raw_write(tb, p.OFG_REG_DOORBELL, 1)
        bvalid = tb.bvalid_rise - start
        await ClockCycles(dut.clk, EFFECT_WAIT)
        triggers = [record for record in tb.records[first_record:]
                    if record.kind == p.OFG_REC_TRIGGER]
        words = await pop_all(tb)
        expect(tb, [status.code for status in words] == [p.OFG_ST_OK],
               f"reg_set at offset {offset}: words {words}")
        admitted = triggers[0].valid_cycle - 1 - start if triggers else None
        runs.append((bvalid, admitted, len(triggers)))
        tb.log.info("BVALID from cycle S + %d: first trigger admitted in S + %s, %d triggers",
                    bvalid, admitted, len(triggers))

        # close the group again and let the bucket empty
        await stage(tb, host.reg_set(tb.next_tag(), 0, 0, 1, 1))
        await tb.write(p.OFG_REG_DOORBELL, 1)
        await ClockCycles(dut.clk, 20)
        await pop_all(tb)

    # a jump of the first admission marks a reg_set whose token came exactly
    # at a decision
    effects = set()
    for (bvalid, admitted, _count), (later, next_admitted, _next) in zip(runs, runs[1:]):
        expect(tb, admitted is not None and later == bvalid + 1,
               f"runs {runs} do not step by one cycle")
        if admitted is not None and next_admitted is not None and next_admitted > admitted + 1:
            effects.add(admitted - 2 - bvalid)
    tb.log.info("effect cycle, counted from the first cycle of BVALID: %s", sorted(effects))
    expect(tb, effects == {EFFECT_CYCLE}, f"effect cycles {sorted(effects)} from {runs}, "
                                          f"expected {EFFECT_CYCLE}")
    assert not tb.board.errors, f"{len(tb.board.errors)} errors, first: {tb.board.errors[0]}"


# ============================================================================
# LOG_SIZE write against the end of the last log burst
# ============================================================================
LOG_KEYS = [0x00CA_0000 + index for index in range(4)]
LOG_RING = 64
LOG_OTHER_RING = 32
BUSY_OFFSETS = range(-2, 5)
BUSY_FALL = 0


async def held_log_burst(tb, profile, seq):
    """Log records written with their write responses held, then logging
    disabled, so LOG_STATUS.busy stays 1 until the responses are released."""
    await tb.write(p.OFG_REG_LOG_SIZE, LOG_RING)
    await tb.write(p.OFG_REG_LOG_CTRL, 1)
    tb.ram.write_if.b_channel.pause = True
    tb.send(tb.datagram(seq, tb.bodies(profile, LOG_KEYS * 2)))
    await tb.drain(100)
    await tb.write(p.OFG_REG_LOG_CTRL, 0)
    busy, _resp = await tb.read(p.OFG_REG_LOG_STATUS)
    expect(tb, busy & 1, f"LOG_STATUS {busy:#x} with write responses held")


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_log_size_meets_busy_end(dut):
    """Logging is disabled while a burst waits for its held write response.
    The response is released, and LOG_STATUS reads swept across the end of
    busy find that it falls at the edge of the last response handshake.
    LOG_SIZE writes swept across that edge are taken only when their BVALID
    rises at a later edge (Interface Specification, section 8.3)."""
    tb = Testbench(dut, seed=8110, strict=False, watchdog=400_000)
    await tb.start()
    profile = all_buy_profile(2, seed=8110)
    await engine_light(tb, profile, LOG_KEYS)
    await first_switch(tb, profile, LOG_KEYS)
    port = HostPort(dut)
    responses = port.memory_responses
    await tb.write(p.OFG_REG_LOG_BASE_LO, LOG_BASE & 0xFFFF_FFFF)
    await tb.write(p.OFG_REG_LOG_BASE_HI, LOG_BASE >> 32)
    seq = 0x1000

    async def release():
        await RisingEdge(dut.clk)
        start = port.cycle
        tb.ram.write_if.b_channel.pause = False
        return start

    # lag from the release to the last response
    await held_log_burst(tb, profile, seq)
    start = await release()
    await ClockCycles(dut.clk, 60)
    lag = responses[-1] - start
    tb.log.info("last write response %d edges after the release", lag)

    # edge at which busy falls
    busy_seen = {}
    for offset in BUSY_OFFSETS:
        seq += 0x100
        await held_log_burst(tb, profile, seq)
        start = await release()
        word, _resp = await raw_read(tb, p.OFG_REG_LOG_STATUS, max(0, lag + offset - 1))
        edge = port.last_read_of(p.OFG_REG_LOG_STATUS) - responses[-1]
        busy_seen[edge] = word & 1
        await ClockCycles(dut.clk, 40)
    tb.log.info("LOG_STATUS.busy by read edge after the last response: %s", busy_seen)
    idle = sorted(edge for edge, busy in busy_seen.items() if not busy)
    held = sorted(edge for edge, busy in busy_seen.items() if busy)
    expect(tb, idle and (not held or max(held) < min(idle)), f"busy by edge {busy_seen}")
    fall = min(idle) - 1 if idle else None
    expect(tb, fall == BUSY_FALL, f"busy falls at edge {fall} after the last response, "
                                  f"expected {BUSY_FALL}")

    # LOG_SIZE writes across that edge
    taken = {}
    for offset in BUSY_OFFSETS:
        seq += 0x100
        await held_log_burst(tb, profile, seq)
        start = await release()
        while port.cycle < start + lag + offset - 2:
            await RisingEdge(dut.clk)
        response = await raw_write(tb, p.OFG_REG_LOG_SIZE, LOG_OTHER_RING)
        edge = port.response_rises[-1] - 1 - responses[-1]
        size, _resp = await tb.read(p.OFG_REG_LOG_SIZE)
        taken[edge] = size == LOG_OTHER_RING
        expect(tb, response == 0, f"LOG_SIZE write at {edge}: bresp {response}")
        await ClockCycles(dut.clk, 40)
    tb.log.info("busy falls at edge %s after the last response, LOG_SIZE taken by write "
                "edge: %s", fall, taken)
    ignored = sorted(edge for edge, took in taken.items() if not took)
    took = sorted(edge for edge, took in taken.items() if took)
    expect(tb, took and (not ignored or max(ignored) < min(took)), f"taken by edge {taken}")
    for edge, took_it in taken.items():
        expect(tb, took_it == (edge > BUSY_FALL),
               f"LOG_SIZE write at edge {edge}, busy falls at {BUSY_FALL}: taken {took_it}")
    tb.count_check = False
    await tb.finish()


# ============================================================================
# Inter-frame gap down to none
# ============================================================================
# Both frames go out as one source frame, so the idle characters between the
# first /T/ and the second /S/ are exactly those placed here. The first frame
# takes Ethernet padding so that the second /S/ falls in the chosen lane.
GAP_IDLES = range(0, 9)
GAP_COUNTERS = {"received": 0, "bad_fcs": 1, "error_char": 2, "length": 3, "admitted": 7,
                "started": 8, "good": 43}
XGMII_TERMINATE = 0xFD
XGMII_IDLE = 0x07


def back_to_back(first, second, idles):
    data = bytearray(PREAMBLE + first)
    control = [0] * len(data)
    data += bytes([XGMII_TERMINATE] + [XGMII_IDLE] * idles + [XGMII_START]) + PREAMBLE[1:]
    control += [1] * (idles + 2) + [0] * (len(PREAMBLE) - 1)
    data += second
    control += [0] * len(second)
    return XgmiiFrame(bytes(data), control)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_short_interframe_gap(dut):
    """Two good frames with 0 to 8 idle characters between the /T/ of the
    first and the /S/ of the second, which falls in lane 0 and in lane 4.
    Both frames are received, good and evaluated against the model at every
    gap (Interface Specification, section 4.1)."""
    tb = Testbench(dut, seed=8111, strict=False, watchdog=400_000)
    await tb.start()
    profile = all_buy_profile(2, seed=8111)
    await engine_light(tb, profile, GAP_KEYS)
    await first_switch(tb, profile, GAP_KEYS)
    seq = 0x2000
    wrong = []
    for idles, lane in [(idles, lane) for idles in GAP_IDLES for lane in (0, 4)]:
        body = udp_frame(build_payload(seq, tb.bodies(profile, GAP_KEYS[:2]), tb.model.feed),
                         tb.model.rx)
        second_start = len(PREAMBLE) + len(with_fcs(body)) + 1 + idles
        first = with_fcs(body + bytes((lane - second_start) % 8))
        second = tb.datagram(seq + 2, tb.bodies(profile, GAP_KEYS[2:]))
        seq += 0x10
        before = await read_counters(tb, list(GAP_COUNTERS.values()))
        tb.pending += [PendingFrame(first), PendingFrame(second)]
        tb.xgmii.send_nowait(back_to_back(first, second, idles))
        await tb.traffic_idle(300)
        delta = counter_delta(before, await read_counters(tb, list(GAP_COUNTERS.values())))
        seen = {name: delta[index] for name, index in GAP_COUNTERS.items()}
        tb.log.info("%d idle characters, second /S/ in lane %d: %s", idles, lane,
                    ", ".join(f"{name} {count}" for name, count in seen.items()))
        wanted = {name: 0 for name in GAP_COUNTERS}
        wanted.update(received=2, good=2, admitted=2, started=4)
        if seen != wanted:
            wrong.append(f"{idles} idle characters, lane {lane}: counters {seen}, expected "
                         f"{wanted}")
    await tb.drain(200)
    assert not wrong, "; ".join(wrong)
    await tb.finish()


# ============================================================================
# Commit at the next message against a frame in progress
# ============================================================================
# A message takes its bank at its type byte. Each run rings a forced commit
# with next set at a swept cycle against a datagram of 32-byte messages, and
# the epoch in the trigger of every message shows which messages took the
# new bank. The data item that carries a type byte is placed on the port
# cycles as the Interface Specification, section 4.5, gives its unstalled
# cycle.
SWITCH_KEYS = [0x00CB_0000 + index for index in range(4)]
SWITCH_MESSAGES = 8
SWITCH_BODY = 32
SWITCH_OFFSETS = range(-6, 14)
UDP_PAYLOAD_AT = 14 + 20 + 8
SWITCH_LEAD = 2


def type_item_cycles(tb, start, lane):
    """Unstalled cycle of the data item that holds each message's type byte."""
    feed = tb.model.feed
    cycles = []
    for index in range(SWITCH_MESSAGES):
        type_byte = feed.header_length + index * (SWITCH_BODY + 2) + 2 + feed.type_offset
        last_of_item = type_byte // 8 * 8 + 7
        word = start + (lane + len(PREAMBLE) + UDP_PAYLOAD_AT + last_of_item) // 8
        cycles.append(word + 1)
    return cycles


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_commit_next_meets_frame(dut):
    """Forced commits with next set, rung at swept cycles against the
    messages of a datagram. A message takes the new bank exactly when the
    framer takes the data item of its type byte in the second cycle after
    the first cycle of the doorbell's BVALID or later (Interface
    Specification, section 11.2)."""
    tb = Testbench(dut, seed=8112, strict=False, watchdog=400_000)
    await tb.start()
    profile = all_buy_profile(2, seed=8112)
    await engine_light(tb, profile, SWITCH_KEYS)
    await first_switch(tb, profile, SWITCH_KEYS)
    await tb.load(1, profile)
    await pop_all(tb)

    # the scoreboard cannot place a commit rung while its frame arrives
    starts = []

    def frame_started(timing):
        tb.pending.pop(0)
        starts.append((timing.start_cycle, timing.lane))

    tb._frame_started = frame_started
    tb._record_seen = lambda record: None
    word, _resp = await tb.read(p.OFG_REG_ENGINE)
    bank, epoch = word >> 2 & 1, word >> 16

    await stage(tb, host.mdl_commit(tb.next_tag(), 1 - bank, None, True))
    await RisingEdge(dut.clk)
    begin = tb.cycle
    tb.send(tb.datagram(0x3000, tb.bodies(profile, SWITCH_KEYS, length=SWITCH_BODY)))
    await raw_write(tb, p.OFG_REG_DOORBELL, 1)
    write_lead = tb.bvalid_rise - begin
    await tb.traffic_idle(200)
    await pop_all(tb)
    bank, epoch = 1 - bank, epoch + 1

    seq = 0x4000
    pairs = []
    for offset in SWITCH_OFFSETS:
        await stage(tb, host.mdl_commit(tb.next_tag(), 1 - bank, None, True))
        keys = [SWITCH_KEYS[index % len(SWITCH_KEYS)] for index in range(SWITCH_MESSAGES)]
        first_record = len(tb.records)
        frames = len(starts)
        tb.send(tb.datagram(seq, tb.bodies(profile, keys, length=SWITCH_BODY)))
        await tb.wait_until(lambda: len(starts) > frames, 3000, "frame start")
        start, lane = starts[-1]
        items = type_item_cycles(tb, start, lane)
        while tb.cycle < items[0] + offset - 1 - write_lead:
            await RisingEdge(dut.clk)
        await raw_write(tb, p.OFG_REG_DOORBELL, 1)
        doorbell = tb.bvalid_rise
        await tb.traffic_idle(300)
        words = await pop_all(tb)
        epochs = {record.seq - seq: record.epoch for record in tb.records[first_record:]
                  if record.kind == p.OFG_REC_TRIGGER}
        expect(tb, sorted(epochs) == list(range(SWITCH_MESSAGES)) and len(words) == 1
               and words[0].code == p.OFG_ST_OK,
               f"offset {offset}: triggers of messages {sorted(epochs)}, words {words}")
        switched = [epochs.get(index) == epoch + 1 for index in range(SWITCH_MESSAGES)]
        expect(tb, switched == sorted(switched) and any(switched),
               f"offset {offset}: new epoch by message {switched} ({epochs})")
        pairs += [(items[index] - doorbell, switched[index]) for index in range(SWITCH_MESSAGES)]
        tb.log.info("BVALID from cycle %+d of the first type item: first new message %s",
                    doorbell - items[0], switched.index(True) if any(switched) else None)
        bank, epoch, seq = 1 - bank, epoch + 1, seq + 0x100

    # one threshold on the lead of the type item over the first BVALID cycle
    old = [lead for lead, new in pairs if not new]
    new = [lead for lead, new in pairs if new]
    tb.log.info("type item lead over the first BVALID cycle: old bank up to %s, new bank "
                "from %s", max(old, default=None), min(new, default=None))
    expect(tb, old and new and max(old) == SWITCH_LEAD - 1 and min(new) == SWITCH_LEAD,
           f"old bank at leads {sorted(set(old))}, new bank at {sorted(set(new))}, expected "
           f"the new bank from a lead of {SWITCH_LEAD}")
    assert not tb.board.errors, f"{len(tb.board.errors)} errors, first: {tb.board.errors[0]}"


# ============================================================================
# Start character outside lanes 0 and 4
# ============================================================================
OTHER_LANES = (1, 2, 3, 5, 6, 7)
OTHER_LANE_IDLES = 12


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_start_in_other_lane(dut):
    """A good frame, then a second frame whose /S/ sits in lane 1, 2, 3, 5, 6
    or 7, then a normal frame. Only lanes 0 and 4 start a frame
    (Interface Specification, section 4.1), so the second frame is neither
    received nor counted, and the receiver takes the third frame as usual."""
    tb = Testbench(dut, seed=8113, strict=False, watchdog=400_000)
    await tb.start()
    profile = all_buy_profile(2, seed=8113)
    await engine_light(tb, profile, GAP_KEYS)
    await first_switch(tb, profile, GAP_KEYS)
    seq = 0x5000
    wrong = []
    for lane in OTHER_LANES:
        body = udp_frame(build_payload(seq, tb.bodies(profile, GAP_KEYS[:2]), tb.model.feed),
                         tb.model.rx)
        second_start = len(PREAMBLE) + len(with_fcs(body)) + 1 + OTHER_LANE_IDLES
        first = with_fcs(body + bytes((lane - second_start) % 8))
        second = tb.datagram(seq + 2, tb.bodies(profile, GAP_KEYS[2:]))
        third = tb.datagram(seq + 4, tb.bodies(profile, GAP_KEYS[:2]))
        seq += 0x10
        before = await read_counters(tb, list(GAP_COUNTERS.values()))
        tb.pending.append(PendingFrame(first))
        tb.xgmii.send_nowait(back_to_back(first, second, OTHER_LANE_IDLES))
        tb.send(third)
        await tb.traffic_idle(300)
        delta = counter_delta(before, await read_counters(tb, list(GAP_COUNTERS.values())))
        seen = {name: delta[index] for name, index in GAP_COUNTERS.items()}
        tb.log.info("/S/ in lane %d: %s", lane,
                    ", ".join(f"{name} {count}" for name, count in seen.items()))
        wanted = {name: 0 for name in GAP_COUNTERS}
        wanted.update(received=2, good=2, admitted=2, started=4)
        if seen != wanted:
            wrong.append(f"/S/ in lane {lane}: counters {seen}, expected {wanted}")
    await tb.drain(200)
    assert not wrong, "; ".join(wrong)
    await tb.finish()
