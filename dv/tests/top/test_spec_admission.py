# ============================================================================
# test_spec_admission.py
# Admission in the decision cycle, measured at the ports
# ============================================================================

import random

import cocotb
from cocotb.triggers import RisingEdge

from ofgmodel import params as p
from ofgmodel.ensemble import Ensemble, Tree, random_ensemble
from ofgmodel.feed import FeedConfig, Quote, build_body
from ofgmodel.frames import PREAMBLE
from ofgmodel.profile import (ROLE_KEY, ROLE_PRICE, ROLE_SIZE, MessageType, derived_entry,
                              field_entry, message_features)
from ofgmodel.profiles import (PRICE_BASE, SELL_NEVER, _quantizers, random_template,
                               standard_profile)
from ofgmodel.vectors import random_quote
from ofgtb import Testbench
from tbx_frames import send_alone
from tbx_host import bit, engine_light, first_switch, latency_limit, measure
from tbx_profiles import KEY_FEATURE, make_profile
from test_log import LogHost

STAMP_MASK = (1 << p.OFG_STAMP_W) - 1
WORD_BYTES = 8
LOG_BASE = 0x7_E000_0000
LOG_SLOTS = 1024

# A decision counts as one whose key lookup has returned when the word with
# the key's last byte came at least this many cycles before it. The key lands
# about five cycles after that word and the lookup takes a few map stages
# more, so the margin leaves a few cycles of slack.
KEY_MARGIN = 12


# ----------------------------------------------------------------------------
# Decision cycles against the cycles of the ports
# ----------------------------------------------------------------------------
class CycleProbe:
    """Address handshakes of CYCLE_LO reads by rising edge, counted from the
    testbench's own start, so they compare with its record cycles."""

    def __init__(self, tb):
        self.tb = tb
        self.edge = 0
        self.reads = []
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.tb.dut
        while True:
            await RisingEdge(dut.clk)
            self.edge += 1
            if bit(dut.s_axil_arvalid) and bit(dut.s_axil_arready):
                if int(dut.s_axil_araddr.value) & 0xFFFC == p.OFG_REG_CYCLE_LO:
                    self.reads.append(self.edge)

    async def calibrate(self):
        """Edge that ends the cycle of a given count: a CYCLE_LO read whose
        address handshake is at edge e returns the count of the cycle that
        edge ends (Interface Specification, section 8.1)."""
        value, _resp = await self.tb.read(p.OFG_REG_CYCLE_LO)
        edge = self.reads[-1]
        if self.edge != self.tb.cycle:
            raise AssertionError(f"setup: probe at edge {self.edge}, testbench at "
                                 f"{self.tb.cycle}")
        return lambda count: edge + ((count - value) & 0xFFFF_FFFF)


def word_of(tb, message, byte):
    """Cycle of the XGMII word carrying body byte byte of a message."""
    result, timing = tb.board.frames[message.stamp & STAMP_MASK]
    frame_byte = len(PREAMBLE) + result.payload_at + message.body_at + byte
    return timing.start_cycle + (timing.lane + frame_byte) // WORD_BYTES


class Admission:
    """Trigger cycles against decision cycles from the log."""

    def __init__(self, tb, probe, host, edge_of):
        self.tb = tb
        self.probe = probe
        self.host = host
        self.edge_of = edge_of
        self.wrong = []
        self.rows = []

    async def check(self):
        """Every trigger of a decision whose key has long arrived must be
        presented in the cycle after its decision."""
        tb = self.tb
        await self.host.collect()
        decided = {record.seq: self.edge_of(record.cycle) for record, _phase in self.host.records}
        for entry in tb.board.triggers.values():
            message, trigger = entry.message, entry.trigger
            if message.order < self.host.first or message.seq in {row[0] for row in self.rows}:
                continue
            edge = decided.get(message.seq)
            if edge is None:
                self.wrong.append(f"seq {message.seq:#x}: trigger with no log record")
                continue
            key_word = word_of(tb, message, message.key_byte)
            row = (message.seq, edge, trigger.valid_cycle, key_word, trigger.early)
            self.rows.append(row)
            if edge - key_word >= KEY_MARGIN and trigger.valid_cycle != edge + 1:
                self.wrong.append(f"seq {message.seq:#x}: decided in cycle {edge} with the key "
                                  f"in cycle {key_word}, TVALID in cycle "
                                  f"{trigger.valid_cycle}, expected {edge + 1}")

    def checked(self):
        return [row for row in self.rows if row[1] - row[3] >= KEY_MARGIN]


async def service(tb, profile, keys):
    """Engine, log and cycle calibration for one profile."""
    probe = CycleProbe(tb)
    await tb.start()
    await engine_light(tb, profile, keys)
    await first_switch(tb, profile, keys)
    host = LogHost(tb, LOG_BASE, LOG_SLOTS)
    await host.start()
    edge_of = await probe.calibrate()
    return Admission(tb, probe, host, edge_of)


# ============================================================================
# Key early, price late, derived feature unused (Interface Specification, sections 6.3 and 7.2)
# ============================================================================
LATE_KEYS = [0x00A2_0000 + index for index in range(4)]
LATE_LENGTH = 150
LATE_FIELDS = [0, 1, 2, 3]
LATE_DERIVED = 8
LATE_PRICE_AT = 146
LATE_MESSAGES = 12


def late_price_profile(seed, early):
    """16 trees of depth 7, tree i testing only feature i mod 4 (A to D,
    508 nodes each). A to D are 2-byte fields at body bytes 5 to 12 behind a
    key at bytes 1 to 4, a derived entry of select 3 lands E, which no node
    tests, and the price is at bytes 146 to 149. The buy threshold is one
    above the sum of the minimum leaves."""
    rng = random.Random(seed)
    trees = []
    for index in range(16):
        feature = LATE_FIELDS[index % len(LATE_FIELDS)]
        thresholds = [0] + [rng.randint(-20000, 20000) for _ in range(127)]
        leaves = [rng.randint(-3000, 3000) for _ in range(128)]
        trees.append(Tree(7, [0] + [feature] * 127, thresholds, leaves))
    ensemble = Ensemble(3, trees)
    entries = [field_entry(1, 4, feature=KEY_FEATURE, land=False, role=ROLE_KEY)]
    entries += [field_entry(5 + 2 * index, 2, feature=feature, signed=True)
                for index, feature in enumerate(LATE_FIELDS)]
    entries.append(derived_entry(3, LATE_DERIVED))
    entries.append(field_entry(LATE_PRICE_AT, 4, feature=KEY_FEATURE - 1, land=False,
                               role=ROLE_PRICE, signed=True))
    message_type = MessageType(0x5A, entries)
    quantizers = _quantizers(rng, [message_type])
    profile = make_profile(ensemble, [message_type], quantizers,
                           buy=sum(tree.minimum for tree in trees) + 1, sell=SELL_NEVER)
    profile.early = early
    return profile


async def late_price(dut, early, seed):
    tb = Testbench(dut, seed=seed, watchdog=200_000)
    profile = late_price_profile(seed, early)
    admission = await service(tb, profile, LATE_KEYS)
    first = len(tb.board.latencies)
    seq = 0x5A00
    for number in range(LATE_MESSAGES):
        quote = Quote(LATE_KEYS[number % len(LATE_KEYS)],
                      price=PRICE_BASE + tb.rng.randint(-2_000_000, 2_000_000))
        body = build_body(tb.rng, profile, 0, LATE_LENGTH, quote, tb.model.feed)
        await send_alone(tb, tb.datagram(seq, [body]))
        seq += 1
    await tb.drain(100)
    await admission.check()

    # latency from the word with the last byte the decision needs
    limit = latency_limit(profile.shape)
    latencies = [latency for latency, _message in tb.board.latencies[first:]]
    for row in admission.rows:
        seq, edge, valid, key_word, early_bit = row
        message = next(message for message in tb.board.order if message.seq == seq)
        needed = word_of(tb, message, message.needed_byte)
        tb.log.info("seq %#x from the word of the last needed byte: key %d, decision %d, "
                    "TVALID %d, early %d", seq, key_word - needed, edge - needed,
                    valid - needed, early_bit)
    measure(tb, "admission_late_price", early=int(early), triggers=len(admission.rows),
            checked=len(admission.checked()), worst=max(latencies, default=None), limit=limit)
    if len(admission.rows) != LATE_MESSAGES or len(latencies) != LATE_MESSAGES:
        admission.wrong.append(f"setup: {len(admission.rows)} triggers and "
                               f"{len(latencies)} latencies for {LATE_MESSAGES} messages")
    if len(admission.checked()) != LATE_MESSAGES:
        admission.wrong.append(f"setup: {len(admission.checked())} decisions with the key "
                               f"{KEY_MARGIN} cycles ahead")
    slow = [latency for latency in latencies if latency > limit]
    if slow:
        admission.wrong.append(f"{len(slow)} triggers later than {limit} cycles after the "
                               f"word with the last needed byte, worst {max(slow)}")
    for line in admission.wrong:
        tb.board.error(line)
    await tb.finish()


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_late_price_decision_on_score(dut):
    await late_price(dut, False, 7201)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_late_price_decision_early(dut):
    await late_price(dut, True, 7202)


# ============================================================================
# Ordinary templates with selects 3 and 4, early decisions (Interface Specification, section 7.2)
# ============================================================================
ORDINARY_KEYS = [0x00A3_0000 + index for index in range(8)]
ORDINARY_FIELDS = list(range(6))
ORDINARY_DERIVED = [(select, 8 + select) for select in range(6)]
ORDINARY_TESTED = ORDINARY_FIELDS[1:]
ORDINARY_LENGTH = 120
ORDINARY_DATAGRAMS = 16
ORDINARY_PER_DATAGRAM = 8
PRICE_WIDTH = 4
# the price lands three cycles after its word at the earliest, and the
# derived features three cycles after the price
DERIVED_AFTER_PRICE = 6


def price_last_template(rng, code):
    """Key behind the type byte, then the fields, with the price as the last
    four body bytes and the derived entries of selects 0 to 5 behind it."""
    entries = [field_entry(1, 4, feature=KEY_FEATURE, land=False, role=ROLE_KEY)]
    position = 5
    for feature in ORDINARY_FIELDS[1:]:
        width = rng.randint(1, 4)
        entries.append(field_entry(position, width, feature=feature,
                                   role=ROLE_SIZE if feature == 1 else 0,
                                   signed=rng.random() < 0.5))
        position += width
    entries.append(field_entry(ORDINARY_LENGTH - PRICE_WIDTH, PRICE_WIDTH,
                               feature=ORDINARY_FIELDS[0], role=ROLE_PRICE, signed=True))
    entries += [derived_entry(select, feature) for select, feature in ORDINARY_DERIVED]
    return MessageType(code, entries)


def ordinary_profile(seed):
    """Two types over one feature set: the usual layout with the price right
    behind the key, and the same fields with the price last. Both land the
    derived features of selects 0 to 5. 32 trees of depth 6 test the fields
    other than the price, early decisions are on, and the thresholds make
    about a third of the messages buy and a third sell."""
    rng = random.Random(seed)
    derived = list(ORDINARY_DERIVED)
    types = [random_template(rng, 0x41, ORDINARY_LENGTH, ORDINARY_FIELDS, derived),
             price_last_template(rng, 0x42)]
    quantizers = _quantizers(rng, types)
    ensemble = random_ensemble(2, seed * 7919 + 2, ORDINARY_TESTED)
    profile = make_profile(ensemble, types, quantizers)
    profile.early = True
    scores = []
    for _ in range(300):
        message_type = rng.choice(types)
        body = build_body(rng, profile, types.index(message_type), ORDINARY_LENGTH,
                          random_quote(rng, rng.getrandbits(32)), FeedConfig())
        values = message_features(profile, message_type.entries, body, ORDINARY_LENGTH, None,
                                  0).values
        scores.append(ensemble.score(values))
    scores.sort()
    profile.buy = scores[2 * len(scores) // 3]
    profile.sell = min(scores[len(scores) // 3], profile.buy - 1)
    return profile


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_ordinary_templates_early(dut):
    """Datagrams of eight 120-byte messages back to back at line rate, on both
    types. A buy or sell decided while its derived beat is still held by the
    passes of earlier messages or by a late price must leave in the cycle
    after its decision all the same, once its key has arrived."""
    tb = Testbench(dut, seed=7203, watchdog=200_000)
    profile = ordinary_profile(7203)
    admission = await service(tb, profile, ORDINARY_KEYS)
    seq = 0x5B00
    for _ in range(ORDINARY_DATAGRAMS):
        keys = [tb.rng.choice(ORDINARY_KEYS) for _ in range(ORDINARY_PER_DATAGRAM)]
        bodies = tb.bodies(profile, keys, length=ORDINARY_LENGTH)
        tb.send(tb.datagram(seq, bodies))
        seq += len(bodies)
    await tb.drain(100)
    await admission.check()

    # decisions taken before their derived beat could land
    by_seq = {message.seq: message for message in tb.board.order}
    ahead = 0
    for seq, edge, _valid, _key_word, _early in admission.checked():
        message = by_seq[seq]
        price = next(entry for entry in message.plan.entries
                     if entry.kind == 1 and entry.role == ROLE_PRICE)
        ahead += edge < word_of(tb, message, price.last_byte) + DERIVED_AFTER_PRICE
    late = [row for row in admission.checked() if row[2] != row[1] + 1]
    measure(tb, "admission_ordinary", triggers=len(admission.rows),
            checked=len(admission.checked()), ahead_of_derived=ahead, late=len(late))
    if not ahead:
        admission.wrong.append("setup: no checked decision ahead of its derived beat")
    if len(admission.checked()) < len(admission.rows) // 2:
        admission.wrong.append(f"setup: only {len(admission.checked())} of "
                               f"{len(admission.rows)} triggers with the key {KEY_MARGIN} "
                               f"cycles ahead of the decision")
    for line in admission.wrong:
        tb.board.error(line)
    await tb.finish()


# ============================================================================
# Standard templates, short messages at line rate (Interface Specification, section 7.2)
# ============================================================================
STANDARD_KEYS = [0x00A5_0000 + index for index in range(8)]
STANDARD_DATAGRAMS = 6
STANDARD_PER_DATAGRAM = 30


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_standard_templates_line_rate(dut):
    """The standard profile (price behind the key, derived selects 0 to 5)
    with early decisions, in datagrams of thirty 32-byte messages at line
    rate, where the passes of earlier messages hold derived beats. Every buy
    or sell whose key has long arrived leaves in the cycle after its
    decision."""
    tb = Testbench(dut, seed=7204, watchdog=200_000)
    profile = standard_profile(2, 7204, early=True)
    admission = await service(tb, profile, STANDARD_KEYS)
    seq = 0x5C00
    for _ in range(STANDARD_DATAGRAMS):
        keys = [tb.rng.choice(STANDARD_KEYS) for _ in range(STANDARD_PER_DATAGRAM)]
        tb.send(tb.datagram(seq, tb.bodies(profile, keys)))
        seq += len(keys)
    await tb.drain(100)
    await admission.check()
    late = [row for row in admission.checked() if row[2] != row[1] + 1]
    measure(tb, "admission_standard", triggers=len(admission.rows),
            checked=len(admission.checked()), late=len(late))
    if not admission.checked():
        admission.wrong.append(f"setup: no trigger with the key {KEY_MARGIN} cycles ahead of "
                               f"the decision")
    for line in admission.wrong:
        tb.board.error(line)
    await tb.finish()
