# ============================================================================
# tbx_host.py
# Counters, bank flags, raw commands and AXI error injection
# ============================================================================

from dataclasses import dataclass

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge
from cocotbext.axi.constants import AxiResp

from ofgmodel import host
from ofgmodel import params as p
from ofgmodel.engine import Bank, Command
from ofgmodel.ensemble import shape_trees

COUNTER_NAMES = {
    0: "frames", 1: "bad_fcs", 2: "error_char", 3: "length", 4: "header", 5: "filter",
    6: "admit_drop", 7: "admitted", 8: "started", 9: "unknown", 10: "aborted",
    11: "no_bank", 12: "zero_prefix", 13: "framed", 14: "spill", 15: "stalled",
    16: "triggers", 17: "sup_halted", 18: "sup_disabled", 19: "sup_group", 20: "sup_global",
    21: "sup_busy", 22: "sup_table", 23: "cancels",
}


# ----------------------------------------------------------------------------
# Statistics counters
# ----------------------------------------------------------------------------
async def read_counters(tb, indices=None):
    indices = sorted(COUNTER_NAMES) if indices is None else indices
    values = {}
    for index in indices:
        values[index], _resp = await tb.read(p.OFG_REG_STATS + 4 * index)
    return values


def counter_delta(before, after):
    return {index: (after[index] - before[index]) & 0xFFFF_FFFF for index in after}


def describe(delta):
    return " ".join(f"{COUNTER_NAMES.get(index, index)}={value}"
                    for index, value in sorted(delta.items()) if value)


# ----------------------------------------------------------------------------
# Bank and engine registers
# ----------------------------------------------------------------------------
@dataclass
class BankFlags:
    clean: bool
    canary: bool
    active: bool
    draining: bool
    loading: bool
    intact: bool

    @classmethod
    def decode(cls, byte):
        return cls(*(bool((byte >> bit) & 1) for bit in range(6)))


async def bank_flags(tb, bank):
    word, _resp = await tb.read(p.OFG_REG_BANKS)
    return BankFlags.decode((word >> (8 * bank)) & 0xFF)


async def engine_word(tb):
    word, _resp = await tb.read(p.OFG_REG_ENGINE)
    return {"halted": word & 1, "valid": (word >> 1) & 1, "bank": (word >> 2) & 1,
            "armed": (word >> 3) & 1, "epoch": word >> 16}


# ----------------------------------------------------------------------------
# Commands whose outcome the model cannot give
# ----------------------------------------------------------------------------
async def stage(tb, words):
    for index, word in enumerate(words):
        await tb.write(p.OFG_REG_DESC0 + 4 * index, word)


async def ring(tb):
    return await tb.write(p.OFG_REG_DOORBELL, 1)


async def load_expect(tb, bank, image, expected, address=None, length=None, crc=None):
    """mdl_load with the status code given by the test."""
    from ofgmodel.image import image_crc

    length = len(image) if length is None else length
    crc = image_crc(image) if crc is None else crc
    if address is None:
        address = load_address(tb)
    tb.ram.write(address, image)
    tag = tb.next_tag()
    status = await tb.command(host.mdl_load(tag, bank, address, length, crc), expected,
                              p.OFG_OP_MDL_LOAD)
    return status


def load_address(tb):
    from ofgtb import IMAGE_BASE, IMAGE_STRIDE

    address = IMAGE_BASE + IMAGE_STRIDE * tb.image_slot
    tb.image_slot = (tb.image_slot + 1) % 8
    return address


def model_load_failed(model, bank):
    """Model state after a load that ended with an error."""
    model.banks[bank] = Bank()
    if model.previous == bank:
        model.previous = None


# ----------------------------------------------------------------------------
# Host memory returning error responses
# ----------------------------------------------------------------------------
class ErrorWindow:
    """Read responses of one address range replaced by SLVERR or DECERR.

    The RAM model only knows SLVERR (from an exception in its read hook), so
    the response is rewritten on its way into the R channel instead.
    """

    def __init__(self, ram, start, end, response):
        self.read_if = ram.read_if
        self.start = start
        self.end = end
        self.response = response
        self.hits = 0
        self._flag = False
        self._read = self.read_if._read
        self._send = self.read_if.r_channel.send
        self.read_if._read = self._hooked_read
        self.read_if.r_channel.send = self._hooked_send

    async def _hooked_read(self, address, length):
        self._flag = self.start <= address < self.end
        return await self._read(address, length)

    async def _hooked_send(self, transaction):
        if self._flag:
            transaction.rresp = int(self.response)
            self.hits += 1
            self._flag = False
        return await self._send(transaction)

    def remove(self):
        self.read_if._read = self._read
        self.read_if.r_channel.send = self._send


class WriteErrors:
    """SLVERR on writes into one address range (the RAM answers an exception
    in its write hook with SLVERR)."""

    def __init__(self, ram, start, end):
        self.write_if = ram.write_if
        self.start = start
        self.end = end
        self.hits = 0
        self._write = self.write_if._write
        self.write_if._write = self._hooked

    async def _hooked(self, address, data):
        if self.start <= address < self.end:
            self.hits += 1
            raise ValueError("injected write error")
        return await self._write(address, data)

    def remove(self):
        self.write_if._write = self._write


SLVERR = AxiResp.SLVERR
DECERR = AxiResp.DECERR


# ----------------------------------------------------------------------------
# Measured figures
# ----------------------------------------------------------------------------
def latency_limit(shape):
    return 16 if shape_trees(shape) <= 32 else 20


def measure(tb, name, **fields):
    text = " ".join(f"{key}={value}" for key, value in fields.items())
    line = f"MEASURE {name} {text}"
    tb.log.info(line)
    print(line, flush=True)
    return line


# ----------------------------------------------------------------------------
# Setups
# ----------------------------------------------------------------------------
GLOBAL_REGULATOR = 64
STATUS_BATCH = 12


async def open_groups(tb, groups):
    """Open the global regulator and only the listed groups.

    Opening all 65 regulators costs several thousand cycles of register
    traffic, which dominates short tests on the full design.
    """
    indices = sorted(set(groups)) + [GLOBAL_REGULATOR]
    for start in range(0, len(indices), STATUS_BATCH):
        tags = [await tb.reg_set(index, 255, 255, 255, wait=False)
                for index in indices[start:start + STATUS_BATCH]]
        for tag in tags:
            status = await tb.wait_status(tag)
            assert status.code == p.OFG_ST_OK, f"reg_set tag {tag}: code {status.code:#04x}"


async def map_keys(tb, keys):
    """Map keys to slots 1.. in groups 0.., opening only the regulators those
    groups use."""
    await open_groups(tb, [slot % 64 for slot in range(len(keys))])
    for slot, key in enumerate(keys):
        await tb.inst_map(key, slot + 1, slot % 64)


async def engine_light(tb, profile, keys, bank=0, image=None):
    """Load and commit a profile (or an image built from it) and map keys as
    map_keys does, like engine_with but opening only the regulators those
    groups use."""
    await tb.load(bank, profile, image=image)
    await map_keys(tb, keys)
    await tb.commit(bank)


async def first_switch(tb, profile, keys, seq=0x10):
    """Send one datagram so the commit armed by the setup takes effect."""
    tb.send(tb.datagram(seq, tb.bodies(profile, list(keys)[:2])))
    await tb.drain(100)
    await tb.check_deferred()


# ----------------------------------------------------------------------------
# Per-frame summary for failure reports
# ----------------------------------------------------------------------------
def frame_summary(tb):
    """One line per frame: messages, candidates, triggers and wrong scores."""
    lines = []
    for result in tb.frame_results:
        candidates = [message for message in result.messages if message.candidate]
        seen = [tb.board.triggers[message.key] for message in candidates
                if message.key in tb.board.triggers]
        wrong = [entry for entry in seen if entry.trigger.score != entry.message.score]
        first = result.messages[0].seq if result.messages else None
        lines.append(f"frame {result.frame}: first seq {first if first is None else hex(first)}, "
                     f"{len(result.messages)} messages, {len(candidates)} candidates, "
                     f"{len(seen)} triggers, {len(wrong)} wrong scores")
    return lines


# ----------------------------------------------------------------------------
# Counters against the model at the end of a test
# ----------------------------------------------------------------------------
ALL_COUNTERS = range(p.OFG_STAT_USED)
OTHER_OUTCOMES = (p.OFG_STAT_TRIGGER, p.OFG_STAT_SUP_DISABLED, p.OFG_STAT_SUP_GROUP,
                  p.OFG_STAT_SUP_GLOBAL, p.OFG_STAT_SUP_BUSY, p.OFG_STAT_SUP_TABLE)


async def check_counters(tb):
    """Counters the model fixes, against the frames, messages and stream records.

    The model applies every message, so message counters are left out once
    admission has dropped a datagram.
    """
    from ofgmodel import stats

    seen = await read_counters(tb, ALL_COUNTERS)
    frames = [result for result, _timing in tb.board.frames.values()]
    expected = stats.frame_counts(frames, seen[6])
    if seen[6] == 0:
        expected.update(stats.message_counts(tb.board.order))
    expected.update(stats.stream_counts(tb.records))
    expected[p.OFG_STAT_EPOCH] = stats.exact(len(tb.model.switches))

    # After a halt every offer is sent, withdrawn or refused, and counter 17
    # takes what the others leave. Canary decisions are left out of the
    # retire stream, so a test that ran one is not checked.
    offers = stats.offered(tb.board.order) if seen[6] == 0 else None
    canaries = any(op == p.OFG_OP_MDL_CANARY for _tag, op, _response in tb.rung)
    if tb.board.halt_cycle is not None and offers is not None and not canaries:
        others = sum(seen[index] for index in OTHER_OUTCOMES)
        expected[p.OFG_STAT_SUP_HALTED] = stats.exact(offers - others)
    for line in stats.compare(expected, seen):
        tb.board.error(line)
    return seen


# ----------------------------------------------------------------------------
# Interrupts
# ----------------------------------------------------------------------------
async def irq_status(tb):
    value, _resp = await tb.read(p.OFG_REG_IRQ_STATUS)
    return value


def irq_pin(tb):
    value = tb.dut.irq.value
    return int(value) if value.is_resolvable else None


# ----------------------------------------------------------------------------
# Canary
# ----------------------------------------------------------------------------
CANARY_BASE = 0x6_0000_0000
CANARY_STRIDE = 0x10_0000


async def canary(tb, bank, vectors, expected=None, count=None, source=None, wait=True,
                 slot=0):
    """mdl_canary over vectors placed in host memory, checked against the model.

    Returns the tag, or the status word when wait is set.
    """
    from ofgmodel.canary import vector_memory

    source = CANARY_BASE + CANARY_STRIDE * slot if source is None else source
    tb.ram.write(source & ~0xF, vector_memory(vectors))
    code, mismatch = tb.model.canary(bank, vectors, count, source)
    if expected is not None and code != expected:
        tb.board.error(f"canary on bank {bank}: model gives code {code:#04x}, test expects "
                       f"{expected:#04x}")
    tb.canary_expected = (code, mismatch)
    tag = tb.next_tag()
    words = host.mdl_canary(tag, bank, source, len(vectors) if count is None else count)
    if not wait:
        await tb.command(words, code, p.OFG_OP_MDL_CANARY, wait=False)
        return tag
    status = await tb.command(words, code, p.OFG_OP_MDL_CANARY)
    await check_canary_result(tb, status)
    return status


async def check_canary_result(tb, status):
    """Detail byte and the CANARY_* registers against the model's first mismatch."""
    code, mismatch = tb.canary_expected
    if code not in (p.OFG_ST_OK, p.OFG_ST_MISMATCH):
        return
    index, _resp = await tb.read(p.OFG_REG_CANARY_INDEX)
    expected_word, _resp = await tb.read(p.OFG_REG_CANARY_EXPECTED)
    score_word, _resp = await tb.read(p.OFG_REG_CANARY_SCORE)
    if mismatch is None:
        wanted = (0, 0, 0, 0)
    else:
        wanted = (mismatch.index & 0xFF, 0x8000_0000 | mismatch.index,
                  mismatch.expected & 0xFFFF_FFFF, mismatch.score & 0xFFFF_FFFF)
    seen = (status.detail, index, expected_word, score_word)
    if seen != wanted:
        tb.board.error("canary result (detail, CANARY_INDEX, CANARY_EXPECTED, CANARY_SCORE) "
                       f"{tuple(hex(value) for value in seen)}, expected "
                       f"{tuple(hex(value) for value in wanted)}")


# ----------------------------------------------------------------------------
# Queued model commands, posted to the model at their doorbell
# ----------------------------------------------------------------------------
def load_command(tb, bank, image, crc=None):
    from ofgmodel.image import image_crc

    address = load_address(tb)
    tb.ram.write(address, image)
    crc = image_crc(image) if crc is None else crc
    return Command(p.OFG_OP_MDL_LOAD, tb.next_tag(), bank=bank, image=image, length=len(image),
                   crc=crc, source=address)


def canary_command(tb, bank, vectors, slot=0, count=None):
    from ofgmodel.canary import vector_memory

    source = CANARY_BASE + CANARY_STRIDE * slot
    tb.ram.write(source, vector_memory(vectors))
    return Command(p.OFG_OP_MDL_CANARY, tb.next_tag(), bank=bank, vectors=list(vectors),
                   count=count, source=source)


def commit_command(tb, bank, force, at_seq=None):
    return Command(p.OFG_OP_MDL_COMMIT, tb.next_tag(), bank=bank, force=force, at_seq=at_seq)


def rollback_command(tb):
    return Command(p.OFG_OP_MDL_ROLLBACK, tb.next_tag())


def descriptor(command):
    op, tag, bank = command.op, command.tag, command.bank
    if op == p.OFG_OP_MDL_LOAD:
        return host.mdl_load(tag, bank, command.source, command.length, command.crc)
    if op == p.OFG_OP_MDL_CANARY:
        count = len(command.vectors) if command.count is None else command.count
        return host.mdl_canary(tag, bank, command.source, count)
    if op == p.OFG_OP_MDL_COMMIT:
        return host.mdl_commit(tag, bank, command.at_seq, command.force)
    return host.mdl_rollback(tag)


async def post(tb, command, compared=0, at=None, ports=None):
    """Stage, then ring a model command; the model takes it at the doorbell.

    compared is the number of vectors the running canary has compared by the
    stop cycle, when the command is urgent. With at given, BVALID of the
    doorbell is timed to rise in that cycle. Returns the cycle BVALID rose.
    """
    words = descriptor(command)
    await stage(tb, words)
    if at is not None:
        start = at - ports.write_latency
        if tb.cycle > start:
            tb.board.error(f"doorbell of tag {command.tag} wanted at cycle {at}, too late")
        while tb.cycle < start:
            await RisingEdge(tb.dut.clk)
    tb.model.post(command, compared)
    begin = tb.cycle
    response = await tb.write(p.OFG_REG_DOORBELL, 1)
    tb.rung.append((command.tag, command.op, response))
    if response != 0:
        tb.board.error(f"doorbell of tag {command.tag} answered bresp {response}")
    if ports is None:
        return None
    rise = ports.bvalid_rises[-1]
    ports.write_latency = rise - begin
    return rise


async def expect_written(tb, cycles=30000):
    """Every status word the model has written since the last call, by tag."""
    seen = []
    for item in tb.model.take_written():
        status = await tb.wait_status(item.tag, cycles)
        if (status.op, status.code, status.detail) != (item.op, item.code, item.detail):
            tb.board.error(f"status of tag {item.tag}: op {status.op} code {status.code:#04x} "
                           f"detail {status.detail}, model gives op {item.op} code "
                           f"{item.code:#04x} detail {item.detail}")
        seen.append(status)
    return seen


async def check_canary_registers(tb, bank):
    """CANARY_* registers and the bank's canary flag against the model."""
    wanted = tb.model.canary_registers()
    seen = []
    for address in (p.OFG_REG_CANARY_CHECKED, p.OFG_REG_CANARY_INDEX,
                    p.OFG_REG_CANARY_EXPECTED, p.OFG_REG_CANARY_SCORE):
        value, _resp = await tb.read(address)
        seen.append(value)
    seen[0] &= 0xFFFF
    outcome = tb.model.canary_outcome
    for name, want, value in zip(("CHECKED", "INDEX", "EXPECTED", "SCORE"), wanted, seen):
        if want is None:
            # after a mismatch the context behind it may still be compared
            low = outcome.mismatch.index + 1
            if not low <= value <= low + 1:
                tb.board.error(f"CANARY_{name} {value}, expected {low} or {low + 1}")
        elif value != want:
            tb.board.error(f"CANARY_{name} {value:#x}, model gives {want:#x}")
    flags = await bank_flags(tb, bank)
    if flags.canary != tb.model.banks[bank].canary:
        tb.board.error(f"bank {bank} canary flag {flags.canary}, model gives "
                       f"{tb.model.banks[bank].canary}")
    return seen


async def check_accounting(tb, cycles=20000):
    """Exactly one status word per credited doorbell, and every credit back.

    Status words are read until the FIFO is empty, so this runs once every
    command of the test has ended.
    """
    from collections import Counter

    for _ in range(cycles // 16):
        count, _resp = await tb.read(p.OFG_REG_STATUS_CNT)
        if count == 0:
            break
        await tb.poll_status()
    credit, _resp = await tb.read(p.OFG_REG_CREDIT)
    silent = (p.OFG_OP_ENG_HALT, p.OFG_OP_ENG_RESUME)
    rung = Counter(tag for tag, op, _response in tb.rung if op not in silent)
    seen = Counter(status.tag for _cycle, status in tb.status_log)
    if rung != seen:
        missing = sorted((rung - seen).elements())
        extra = sorted((seen - rung).elements())
        tb.board.error(f"status words against doorbells: tags without a word {missing}, "
                       f"tags with extra words {extra}")
    if credit & 0x1F != 16 or (credit >> 8) & 1:
        tb.board.error(f"CREDIT {credit:#x} after every command ended, expected 0x10")
    if tb.statuses:
        tb.board.error(f"status words never checked: {sorted(tb.statuses)}")


# ----------------------------------------------------------------------------
# Port monitors and slow host memory
# ----------------------------------------------------------------------------
def bit(signal):
    value = signal.value
    return int(value) if value.is_resolvable else 0


class Ports:
    """Read bursts and beats on m_axi, read address handshakes on s_axil,
    BVALID and irq rises, by cycle."""

    def __init__(self, tb):
        self.tb = tb
        self.reads = []
        self.beats = []
        self.address_reads = []
        self.bvalid_rises = []
        self.irq_rises = []
        self.write_latency = 0
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.tb.dut
        bvalid = irq = 0
        while True:
            await RisingEdge(dut.clk)
            cycle = self.tb.cycle
            if bit(dut.m_axi_arvalid) and bit(dut.m_axi_arready):
                self.reads.append((cycle, int(dut.m_axi_araddr.value),
                                   int(dut.m_axi_arlen.value) + 1))
            if bit(dut.m_axi_rvalid) and bit(dut.m_axi_rready):
                self.beats.append((cycle, bit(dut.m_axi_rlast)))
            if bit(dut.s_axil_arvalid) and bit(dut.s_axil_arready):
                self.address_reads.append(cycle)
            now = bit(dut.s_axil_bvalid)
            if now and not bvalid:
                self.bvalid_rises.append(cycle)
            bvalid = now
            now = bit(dut.irq)
            if now and not irq:
                self.irq_rises.append(cycle)
            irq = now

    def reads_in(self, start, end):
        return [read for read in self.reads if start <= read[1] < end]

    def beats_owed(self):
        """Beats asked for on AR and not yet returned on R."""
        return sum(length for _cycle, _address, length in self.reads) - len(self.beats)


class SlowReads:
    """Bursts into one address range answered late: the first beat of every
    burst that starts on a stride boundary waits delay cycles. The memory
    model serves bursts in order, so later bursts wait behind it."""

    def __init__(self, tb, start, end, delay, stride=144):
        self.read_if = tb.ram.read_if
        self.clock = tb.dut.clk
        self.start = start
        self.end = end
        self.delay = delay
        self.stride = stride
        self.hits = 0
        self._read = self.read_if._read
        self.read_if._read = self._hooked

    async def _hooked(self, address, length):
        if self.start <= address < self.end and (address - self.start) % self.stride == 0:
            self.hits += 1
            await ClockCycles(self.clock, self.delay)
        return await self._read(address, length)

    def remove(self):
        self.read_if._read = self._read
