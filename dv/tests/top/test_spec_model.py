# ============================================================================
# test_spec_model.py
# Model bank commands, load checks and status words
# ============================================================================

import struct

import cocotb
from cocotb.triggers import ClockCycles

from ofgmodel import host
from ofgmodel.canary import (VECTOR_BYTES, CanaryRun, Vector, passing_vectors, spoil,
                             vector_memory)
from ofgmodel.corrupt import bad_images
from ofgmodel.engine import Bank
from ofgmodel.image import build_image, image_crc, load_code
from ofgmodel.profiles import (all_buy_profile, byte_fields_profile, standard_profile,
                               wide_depth4_profile)
from ofgmodel.vectors import canary_rows
from ofgtb import Testbench
from tbx_host import (DECERR, SLVERR, ErrorWindow, Ports, SlowReads, canary, canary_command,
                      check_accounting, check_canary_registers, expect_written, load_address,
                      map_keys, post, rollback_command)
from tbx_profiles import twin_profiles
from test_spec_receive import PortRules

# ----------------------------------------------------------------------------
# Registers, opcodes and codes (Interface Specification, sections 8 and 9)
# ----------------------------------------------------------------------------
REG_IRQ_STATUS = 0x0010
REG_ENGINE = 0x0020
REG_BANKS = 0x0024
REG_CANARY_INDEX = 0x0030
REG_CANARY_EXPECTED = 0x0034
REG_CANARY_SCORE = 0x0038
REG_CANARY_CHECKED = 0x003C
REG_CREDIT = 0x0124
REG_STATUS = 0x0128
REG_STATUS_CNT = 0x012C

OP_LOAD = 1
OP_CANARY = 2
OP_COMMIT = 3
OP_ROLLBACK = 4

OK = 0x00
BUSY = 0x01
BAD_ARG = 0x03
LD_CRC = 0x10
LD_LENGTH = 0x11
LD_HEADER = 0x12
LD_THRESHOLD = 0x13
LD_TYPES = 0x14
LD_TEMPLATE = 0x15
LD_QUANT = 0x16
LD_DIRECTORY = 0x17
LD_COVERAGE = 0x18
LD_LEAVES = 0x19
LD_DELIVERY = 0x1A
LD_SLVERR = 0x1B
LD_DECERR = 0x1C
LD_OVERLAP = 0x1D
LD_DRIVING = 0x1E
LD_RUN_SUM = 0x1F
NOT_CLEAN = 0x20
NO_CANARY = 0x21
SUPERSEDED = 0x22
ACTIVE = 0x23
MISMATCH = 0x24
STOPPED = 0x25
NO_PREVIOUS = 0x30

# load checks in the order of precedence of their table
CHECK_ORDER = [LD_LENGTH, LD_SLVERR, LD_CRC, LD_HEADER, LD_THRESHOLD, LD_TYPES, LD_TEMPLATE,
               LD_QUANT, LD_DIRECTORY, LD_OVERLAP, LD_RUN_SUM, LD_DRIVING, LD_COVERAGE,
               LD_LEAVES, LD_DELIVERY]

IRQ_LOAD = 2
IRQ_SWITCH = 3
IRQ_CANARY = 4

# image layout
IMAGE_BYTES = 29_824
HDR_VERSION = 4
HDR_SHAPE = 6
HDR_FLAGS = 7
HDR_BUY = 8
HDR_SELL = 12
HDR_EWMA_K = 16
HEADER_BYTES = 64
TYPES_AT = 0x0040
RESERVED_AT = 0x0060
QUANT_AT = 0x0080
TEMPLATE_AT = 0x0480
DIRECTORY_AT = 0x0C80
LEAVES_AT = 0x3480

BANK_CLEAN = 0x01
BANK_CANARY = 0x02
BANK_ACTIVE = 0x04
BANK_LOADING = 0x10
BANK_INTACT = 0x20
BANK_RUNNING = 0x40

MASK = 0xFFFF_FFFF
FAR = 0x4000_0000
CANARY_AT = 0x6_4000_0000
CANARY_BASE_HELD = 0x6_8000_0000
CANARY_STRIDE = 0x10_0000


# ----------------------------------------------------------------------------
# Descriptors and status words
# ----------------------------------------------------------------------------
def descriptor(op, tag, bank=0, force=False, next_message=False, words=(), spare0=0):
    first = op | (tag << 8) | (bank << 16) | (int(force) << 17) | (int(next_message) << 18)
    words = [first | spare0] + [word & MASK for word in words]
    return words + [0] * (8 - len(words))


def decode_status(word):
    return host.Status(valid=bool(word >> 31), op=(word >> 24) & 0xF, tag=(word >> 16) & 0xFF,
                       code=(word >> 8) & 0xFF, detail=word & 0xFF)


def keep_raw_words(tb):
    """STATUS polled through the field positions of the specification, with
    every raw word kept for the field check at the end of a test."""
    tb.raw_words = []

    async def poll():
        word, _resp = await tb.read(REG_STATUS)
        status = decode_status(word)
        if status.valid:
            tb.raw_words.append(word)
            tb.statuses[status.tag] = status
            tb.status_log.append((tb.cycle, status))
        return status
    tb.poll_status = poll


def check_raw_words(tb):
    if not tb.raw_words:
        tb.board.error("no status word was read through the raw poll")
    for word in tb.raw_words:
        status = decode_status(word)
        if (word >> 28) & 0x7:
            tb.board.error(f"status word {word:#010x} has reserved bits 30:28 set")
        if status.op in (OP_LOAD, OP_CANARY, OP_COMMIT, OP_ROLLBACK) and \
                status.code not in (MISMATCH, STOPPED) and status.detail:
            tb.board.error(f"status word {word:#010x}: detail {status.detail} on code "
                           f"{status.code:#04x}")


async def bench(dut, seed, watchdog):
    tb = Testbench(dut, seed=seed, watchdog=watchdog)
    keep_raw_words(tb)
    await tb.start()
    return tb


async def expect(tb, words, code, what):
    """Doorbell of a command whose status word comes at once."""
    tag = (words[0] >> 8) & 0xFF
    op = words[0] & 0xFF
    await tb.doorbell(words)
    status = await tb.wait_status(tag)
    if (status.op, status.code) != (op, code):
        tb.board.error(f"{what}: op {status.op} code {status.code:#04x}, expected op {op} "
                       f"code {code:#04x}")
    return status


# ----------------------------------------------------------------------------
# Bank state against the model
# ----------------------------------------------------------------------------
def model_banks(model):
    word = 0
    for bank in (0, 1):
        flags = (BANK_CLEAN * model.banks[bank].clean | BANK_CANARY * model.banks[bank].canary
                 | BANK_ACTIVE * (model.active == bank) | BANK_INTACT * (model.previous == bank))
        word |= flags << (8 * bank)
    return word


def model_engine(model):
    return (int(model.halted) | int(model.active is not None) << 1 | (model.active or 0) << 2
            | int(model.armed is not None) << 3 | model.epoch << 16)


async def check_state(tb, what):
    """BANKS and ENGINE of an idle engine against the model."""
    banks, _resp = await tb.read(REG_BANKS)
    engine, _resp = await tb.read(REG_ENGINE)
    wanted = (model_banks(tb.model), model_engine(tb.model))
    if (banks, engine) != wanted:
        tb.board.error(f"{what}: BANKS {banks:#06x} ENGINE {engine:#010x}, model gives "
                       f"BANKS {wanted[0]:#06x} ENGINE {wanted[1]:#010x}")
    return banks, engine


async def bank_byte(tb, bank):
    word, _resp = await tb.read(REG_BANKS)
    return (word >> (8 * bank)) & 0xFF


async def cause_after(tb, cause, action):
    """Clears one interrupt cause, runs action and returns whether it came back."""
    await tb.write(REG_IRQ_STATUS, 1 << cause)
    result = await action()
    await ClockCycles(tb.dut.clk, 6)
    value, _resp = await tb.read(REG_IRQ_STATUS)
    return result, bool((value >> cause) & 1)


# ----------------------------------------------------------------------------
# Profiles, traffic and canary vectors
# ----------------------------------------------------------------------------
KEYS = [0x00A7_0000 + index for index in range(4)]


async def messages(tb, profile, seq, count=4):
    keys = [KEYS[index % len(KEYS)] for index in range(count)]
    tb.send(tb.datagram(seq, tb.bodies(profile, keys)))
    await tb.drain(100)
    return (seq + count) & MASK


def epochs(tb, seq, count):
    # the model's epochs, which the scoreboard holds every trigger record to
    by_seq = {message.seq: message for message in tb.board.order}
    return [by_seq[(seq + index) & MASK].epoch for index in range(count)]


def vectors_for(tb, profile, count):
    return passing_vectors(profile, canary_rows(profile, tb.rng, count))


def canary_words(tb, bank, source, count, spare0=0, extra=()):
    return descriptor(OP_CANARY, tb.next_tag(), bank, words=[source, source >> 32, count, *extra],
                      spare0=spare0)


def load_words(tb, bank, source, length, crc, spare0=0, extra=()):
    return descriptor(OP_LOAD, tb.next_tag(), bank,
                      words=[source, source >> 32, length, crc, *extra], spare0=spare0)


# ============================================================================
# Reset state and refusals with no active bank
# ============================================================================
@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_refusals_without_active_bank(dut):
    tb = await bench(dut, 3201, 120_000)
    first, second = twin_profiles(3, 3201)

    # reset values of the bank and canary registers
    wanted = {REG_ENGINE: 0, REG_BANKS: 0, REG_CANARY_INDEX: 0, REG_CANARY_EXPECTED: 0,
              REG_CANARY_SCORE: 0, REG_CANARY_CHECKED: 0, REG_STATUS_CNT: 0, REG_CREDIT: 16}
    for address, value in wanted.items():
        seen, _resp = await tb.read(address)
        if seen != value:
            tb.board.error(f"register {address:#06x} after reset {seen:#x}, expected {value:#x}")

    # empty banks: tags 0xff and 0x00 round trip
    tb.tag = 0xFD
    vectors = vectors_for(tb, first, 2)
    await expect(tb, descriptor(OP_COMMIT, tb.next_tag(), 0, force=True, next_message=True),
                 NOT_CLEAN, "forced commit of an empty bank")
    await expect(tb, descriptor(OP_COMMIT, tb.next_tag(), 1, next_message=True), NOT_CLEAN,
                 "commit of an empty bank")
    await expect(tb, descriptor(OP_ROLLBACK, tb.next_tag()), NO_PREVIOUS, "rollback after reset")
    await canary(tb, 0, vectors, NOT_CLEAN)
    await canary(tb, 1, vectors, BAD_ARG, count=0)
    await check_state(tb, "after refusals from reset")

    # bank 0 clean, bank 1 failed, bank 0 armed far ahead with no bank active
    await tb.load(0, first)
    image, _placement = build_image(second)
    await tb.load(1, image=image, crc=image_crc(image) ^ 0x8000_0000)
    await check_state(tb, "bank 0 clean, bank 1 failed")
    await map_keys(tb, KEYS)
    await tb.commit(0, at_seq=FAR)
    await check_state(tb, "commit armed with no bank active")

    # canary: arguments, then clean, then the armed switch
    await canary(tb, 1, vectors, NOT_CLEAN)
    await canary(tb, 1, vectors, BAD_ARG, source=CANARY_AT + 4)
    await canary(tb, 0, vectors, BUSY)

    # commit and rollback refusals leave the armed commit, loads are busy
    await tb.commit(1)
    await tb.rollback()
    await tb.load(0, first)
    await tb.load(1, second)
    await check_state(tb, "refusals while armed")

    # Messages below the target find no bank, and the switch at next supersedes it.
    seq = await messages(tb, first, 0x100)
    await check_state(tb, "after messages with no bank")
    await tb.commit(0)
    await tb.check_deferred()
    seq = await messages(tb, first, seq)
    await tb.check_deferred()
    if epochs(tb, seq - 4, 4) != [1] * 4:
        tb.board.error(f"epochs after the first switch {epochs(tb, seq - 4, 4)}")

    # first switch leaves no previous bank
    await tb.rollback()
    await check_state(tb, "after the first switch")
    await check_accounting(tb)
    check_raw_words(tb)
    await tb.finish()


# ============================================================================
# Load refusals in their order, and the bank state they leave
# ============================================================================
async def serve_with_canaries(tb, seed):
    """Bank 1 active and bank 0 the intact previous bank, both clean with a
    passed canary."""
    first, second = twin_profiles(2, seed)
    await map_keys(tb, KEYS)
    await tb.load(0, first)
    await canary(tb, 0, vectors_for(tb, first, 3), OK)
    await tb.commit(0, force=False)
    seq = await messages(tb, first, 0x100)
    await tb.load(1, second)
    await canary(tb, 1, vectors_for(tb, second, 3), OK, slot=1)
    await tb.commit(1, force=False)
    seq = await messages(tb, second, seq)
    await tb.check_deferred()
    return first, second, seq


async def refused_load(tb, ports, bank, image, code, what, length=IMAGE_BYTES, offset=0):
    """mdl_load refused at once: no read issued, the load-done cause set and
    the bank state of the model kept."""
    address = load_address(tb)
    tb.ram.write(address, image)
    model_code = tb.model.load(bank, image, length, image_crc(image), address + offset)
    if model_code != code:
        tb.board.error(f"{what}: model gives {model_code:#04x}, specification {code:#04x}")
    words = load_words(tb, bank, address + offset, length, image_crc(image))
    reads = len(ports.reads)
    _status, raised = await cause_after(tb, IRQ_LOAD, lambda: expect(tb, words, code, what))
    await ClockCycles(tb.dut.clk, 20)
    if len(ports.reads) != reads:
        tb.board.error(f"{what}: {len(ports.reads) - reads} reads issued by a refused load")
    if not raised:
        tb.board.error(f"{what}: load-done cause not set by the refusal")
    await check_state(tb, what)


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_load_refusal_order(dut):
    tb = await bench(dut, 3202, 200_000)
    ports = Ports(tb)
    first, second, seq = await serve_with_canaries(tb, 3202)
    await check_state(tb, "setup")
    image, _placement = build_image(first)

    # idle intact bank: length ahead of alignment, length in all 32 bits
    cases = [(IMAGE_BYTES + 16, 4, LD_LENGTH, "length over, source off the grid"),
             (0, 0, LD_LENGTH, "length 0"),
             (IMAGE_BYTES - 1, 0, LD_LENGTH, "length one short"),
             (IMAGE_BYTES + (1 << 16), 0, LD_LENGTH, "length with bit 16"),
             (IMAGE_BYTES | (1 << 31), 0, LD_LENGTH, "length with bit 31"),
             (IMAGE_BYTES, 4, BAD_ARG, "source 4 off the grid"),
             (IMAGE_BYTES, 8, BAD_ARG, "source 8 off the grid")]
    for length, offset, code, what in cases:
        await refused_load(tb, ports, 0, image, code, f"bank 0, {what}", length, offset)

    # active bank: length and alignment ahead of BUSY
    await refused_load(tb, ports, 1, image, LD_LENGTH, "active bank, length", IMAGE_BYTES + 16)
    await refused_load(tb, ports, 1, image, BAD_ARG, "active bank, source off the grid",
                       offset=1)
    await refused_load(tb, ports, 1, image, BUSY, "active bank")

    # an armed rollback makes the idle bank busy
    await tb.rollback()
    await refused_load(tb, ports, 0, image, BUSY, "rollback armed")
    await refused_load(tb, ports, 0, image, LD_LENGTH, "rollback armed, length", IMAGE_BYTES - 16)
    await refused_load(tb, ports, 0, image, BAD_ARG, "rollback armed, source", offset=2)
    await canary(tb, 0, vectors_for(tb, first, 2), BUSY)
    await canary(tb, 1, vectors_for(tb, second, 2), ACTIVE)
    seq = await messages(tb, first, seq)
    await tb.check_deferred()
    await check_state(tb, "after the rollback")
    if epochs(tb, seq - 4, 4) != [3] * 4:
        tb.board.error(f"epochs after the rollback {epochs(tb, seq - 4, 4)}")

    # a load that starts clears every flag of its bank until it ends
    address = load_address(tb)
    tb.ram.write(address, image)
    code = tb.model.load(1, image)
    words = load_words(tb, 1, address, IMAGE_BYTES, image_crc(image))
    tag = (words[0] >> 8) & 0xFF
    await tb.doorbell(words)
    during = None
    for _ in range(100):
        during = await bank_byte(tb, 1)
        if during & BANK_LOADING:
            break
    status = await tb.wait_status(tag)
    after = await bank_byte(tb, 1)
    tb.log.info("bank 1 during its load %#04x, after %#04x", during, after)
    if during != BANK_LOADING:
        tb.board.error(f"bank 1 during its load {during:#04x}, expected {BANK_LOADING:#04x}")
    if (status.code, after) != (code, BANK_CLEAN):
        tb.board.error(f"bank 1 after its load: code {status.code:#04x} flags {after:#04x}")
    await tb.rollback()
    await tb.commit(1, force=False)
    await check_state(tb, "after the reload")
    await check_accounting(tb)
    check_raw_words(tb)
    await tb.finish()


# ============================================================================
# Commit refusals, the armed switch they leave, and descriptor bits
# ============================================================================
SPARE0 = 0xFFE0_0000 | (1 << 19) | (1 << 20)
JUNK = [0xA5A5_5A5A, 0x1234_5678, 0xFFFF_FFFF, 0x8000_0001, 0x0F0F_0F0F, 0xDEAD_BEEF]


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_commit_refusal_order(dut):
    tb = await bench(dut, 3203, 200_000)
    first, second = twin_profiles(1, 3203)
    await map_keys(tb, KEYS)
    await tb.load(0, first)
    await tb.commit(0)
    seq = await messages(tb, first, 0x200)
    await tb.check_deferred()

    # active bank: NO_CANARY ahead of ACTIVE, then unclean ahead of NO_CANARY
    await tb.commit(0, force=False)
    await tb.commit(0)
    image, _placement = build_image(second)
    await tb.load(1, image=image, crc=image_crc(image) ^ 1)
    await tb.commit(1, force=False)
    await check_state(tb, "after the refusals")

    # refused commits keep the armed one
    await tb.load(1, second)
    await tb.commit(1, at_seq=FAR)
    await tb.commit(0)
    await tb.commit(0, force=False)
    await tb.commit(1, force=False)
    await check_state(tb, "armed commit after refusals")
    seq = await messages(tb, first, seq)
    await check_state(tb, "armed commit short of its target")

    # next wins over a target far ahead in DESC1
    tag = tb.next_tag()
    if tb.model.commit(1, tag, None, True) is not None:
        tb.board.error("setup: model refuses the commit at next")
    await tb.doorbell(descriptor(OP_COMMIT, tag, 1, force=True, next_message=True,
                                 words=[seq + 0x1000_0000]))
    await ClockCycles(dut.clk, 64)
    seq = await messages(tb, second, seq)
    await tb.check_deferred()
    if epochs(tb, seq - 4, 4) != [2] * 4:
        tb.board.error(f"commit at next with a far DESC1: epochs {epochs(tb, seq - 4, 4)}")

    # a target in the middle of a datagram, with every spare bit set
    tag = tb.next_tag()
    target = (seq + 5) & MASK
    tb.model.commit(0, tag, target, True)
    await tb.doorbell(descriptor(OP_COMMIT, tag, 0, force=True, words=[target, *JUNK],
                                 spare0=SPARE0))
    await ClockCycles(dut.clk, 64)
    seq = await messages(tb, first, seq, 12)
    await tb.check_deferred()
    if epochs(tb, seq - 12, 12) != [2] * 5 + [3] * 7:
        tb.board.error(f"commit with spare bits: epochs {epochs(tb, seq - 12, 12)}")

    # rollback ignores bank, force, next and every other word
    tag = tb.next_tag()
    tb.model.rollback(tag)
    await tb.doorbell(descriptor(OP_ROLLBACK, tag, 0, force=True, words=[seq + FAR, *JUNK],
                                 spare0=SPARE0))
    await ClockCycles(dut.clk, 64)
    seq = await messages(tb, second, seq)
    await tb.check_deferred()
    if epochs(tb, seq - 4, 4) != [4] * 4 or tb.model.active != 1:
        tb.board.error(f"rollback with spare bits: epochs {epochs(tb, seq - 4, 4)}")
    await check_state(tb, "after the rollback")
    await check_accounting(tb)
    check_raw_words(tb)
    await tb.finish()


# ============================================================================
# Rollbacks and commits superseding each other
# ============================================================================
@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_rollback_superseded(dut):
    tb = await bench(dut, 3204, 150_000)
    first, second = twin_profiles(2, 3204)
    await map_keys(tb, KEYS)
    await tb.load(1, second)
    await tb.load(0, first)
    await tb.commit(0)
    seq = await messages(tb, first, 0x300)
    await tb.commit(1)
    seq = await messages(tb, second, seq)
    await tb.check_deferred()
    await check_state(tb, "setup")

    # rollback, rollback, commit, rollback: each answers SUPERSEDED when replaced
    await tb.write(REG_IRQ_STATUS, 1 << IRQ_SWITCH)
    await tb.rollback()
    await tb.rollback()
    await tb.check_deferred()
    await tb.commit(0, at_seq=FAR)
    await tb.check_deferred()
    await tb.rollback()
    await tb.check_deferred()

    # the armed rollback refuses a canary and a load, and outlives a refused commit
    await canary(tb, 0, vectors_for(tb, first, 2), BUSY)
    await tb.load(0, first)
    await tb.commit(1)
    await check_state(tb, "rollback armed")
    value, _resp = await tb.read(REG_IRQ_STATUS)
    if (value >> IRQ_SWITCH) & 1:
        tb.board.error(f"switch cause set with no switch: IRQ_STATUS {value:#x}")

    seq = await messages(tb, first, seq)
    await tb.check_deferred()
    if epochs(tb, seq - 4, 4) != [3] * 4:
        tb.board.error(f"after the rollback: epochs {epochs(tb, seq - 4, 4)}")
    await ClockCycles(dut.clk, 6)
    value, _resp = await tb.read(REG_IRQ_STATUS)
    if not (value >> IRQ_SWITCH) & 1:
        tb.board.error(f"switch cause not set by the rollback: IRQ_STATUS {value:#x}")
    await check_state(tb, "after the rollback")
    await check_accounting(tb)
    check_raw_words(tb)
    await tb.finish()


# ============================================================================
# Canary flag: set by a pass, cleared only by a load or canary that starts
# ============================================================================
async def canary_registers(tb):
    values = []
    for address in (REG_CANARY_INDEX, REG_CANARY_EXPECTED, REG_CANARY_SCORE, REG_CANARY_CHECKED):
        value, _resp = await tb.read(address)
        values.append(value)
    return values


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_canary_flag_lifetime(dut):
    tb = await bench(dut, 3205, 250_000)
    first, second = twin_profiles(1, 3205)
    await map_keys(tb, KEYS)

    # load and canary with every spare descriptor bit set
    image, _placement = build_image(first)
    address = load_address(tb)
    tb.ram.write(address, image)
    tb.model.load(0, image)
    await expect(tb, load_words(tb, 0, address, IMAGE_BYTES, image_crc(image),
                                spare0=SPARE0 | (3 << 17), extra=JUNK[:3]), OK, "load, spare bits")
    vectors = vectors_for(tb, first, 3)
    tb.ram.write(CANARY_AT, vector_memory(vectors))
    tb.model.canary(0, vectors)
    await expect(tb, canary_words(tb, 0, CANARY_AT, 3, spare0=SPARE0 | (3 << 17),
                                  extra=JUNK[:4]), OK, "canary, spare bits")
    await tb.commit(0, force=False)
    seq = await messages(tb, first, 0x400)
    await tb.check_deferred()
    await check_state(tb, "bank 0 on line by its canary")

    # mismatch, pass, then refusals that leave the flag set
    await tb.load(1, second)
    good = vectors_for(tb, second, 4)
    await canary(tb, 1, spoil(good, 1, 5), MISMATCH, slot=1)
    await canary(tb, 1, good, OK, slot=2)
    for count in (0x1_0000, 0x1_0001, 0xFFFF_FFFF):
        _status, raised = await cause_after(
            tb, IRQ_CANARY, lambda count=count: canary(tb, 1, good, BAD_ARG, count=count, slot=2))
        if not raised:
            tb.board.error(f"canary count {count:#x}: canary-done cause not set by the refusal")
    await canary(tb, 1, good, BAD_ARG, source=CANARY_AT + CANARY_STRIDE * 2 + 2)
    await check_state(tb, "bank 1 after refused canaries")

    # a refused canary leaves the registers of the last mismatch
    await canary(tb, 1, spoil(good, 0, 9), MISMATCH, slot=3)
    before = await canary_registers(tb)
    await canary(tb, 1, good, BAD_ARG, count=0x1_0000, slot=2)
    after = await canary_registers(tb)
    if after != before:
        tb.board.error(f"refused canary changed CANARY_* from {before} to {after}")
    await canary(tb, 1, good, OK, slot=2)

    # the flags outlive switches: bank 0 commits again without force
    await tb.commit(1, force=False)
    seq = await messages(tb, second, seq)
    await tb.check_deferred()
    await check_state(tb, "bank 1 on line")
    await tb.commit(0, force=False)
    seq = await messages(tb, first, seq)
    await tb.check_deferred()
    await check_state(tb, "bank 0 back without force")

    # a mismatch on the previous bank clears its flag and keeps its mark
    await canary(tb, 1, spoil(good, 2, -4), MISMATCH, slot=3)
    await check_state(tb, "previous bank after a mismatch")
    await tb.commit(1, force=False)
    await tb.rollback()
    seq = await messages(tb, second, seq)
    await tb.check_deferred()
    await check_state(tb, "rolled back to bank 1")

    # a load queued behind a passing canary clears the flag it set
    tag = await canary(tb, 0, vectors_for(tb, first, 3), OK, wait=False, slot=4)
    await tb.load(0, first)
    status = await tb.wait_status(tag)
    if status.code != OK:
        tb.board.error(f"canary ahead of the load: code {status.code:#04x}")
    await check_state(tb, "bank 0 after canary and load")
    await check_accounting(tb)
    check_raw_words(tb)
    await tb.finish()


# ============================================================================
# Canary vector reads answered SLVERR or DECERR
# ============================================================================
@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_canary_read_errors(dut):
    tb = await bench(dut, 3206, 200_000)
    ports = Ports(tb)
    first, second = twin_profiles(2, 3206)
    await map_keys(tb, KEYS)
    await tb.load(0, first)
    await tb.commit(0)
    seq = await messages(tb, first, 0x500)
    await tb.check_deferred()
    await tb.load(1, second)
    await canary(tb, 1, vectors_for(tb, second, 3), OK)

    # An error on the first, a middle or the last of four vectors with every
    # score right. A spoiled vector 0 below an error on vector 3 gives the
    # mismatch.
    cases = [(SLVERR, LD_SLVERR, 0, None), (DECERR, LD_DECERR, 0, None),
             (SLVERR, LD_SLVERR, 3, None), (DECERR, LD_DECERR, 2, None),
             (SLVERR, LD_SLVERR, 1, None), (DECERR, LD_DECERR, 3, 0)]
    for number, (response, error_code, index, spoiled) in enumerate(cases):
        vectors = vectors_for(tb, second, 4)
        if spoiled is not None:
            vectors = spoil(vectors, spoiled)
        outcome = CanaryRun.of(second, vectors, 1, None).read_failed(index, error_code)
        code = outcome.code
        source = CANARY_AT + CANARY_STRIDE * (number + 1)
        tb.ram.write(source, vector_memory(vectors))
        start = source + VECTOR_BYTES * index
        window = ErrorWindow(tb.ram, start, start + 16, response)
        tb.model.banks[1].canary = False
        words = canary_words(tb, 1, source, len(vectors))
        what = f"{response.name} on vector {index}"
        status, raised = await cause_after(tb, IRQ_CANARY, lambda: expect(tb, words, code, what))
        owed = ports.beats_owed()
        window.remove()
        registers = await canary_registers(tb)
        tb.log.info("%s: code %#04x, CANARY_* %s, error beats %d", what, status.code,
                    [hex(value) for value in registers], window.hits)
        if window.hits < 1 and outcome.mismatch is None:
            tb.board.error(f"{what}: the error beat was never read")
        if owed:
            tb.board.error(f"{what}: {owed} beats still owed at the status word")
        if outcome.mismatch is None:
            if registers[:3] != [0, 0, 0]:
                tb.board.error(f"{what}: mismatch registers {registers[:3]} with no mismatch")
            if registers[3] not in outcome.checked_counts():
                tb.board.error(f"{what}: CANARY_CHECKED {registers[3]}, expected one of "
                               f"{sorted(outcome.checked_counts())}")
        else:
            mismatch = outcome.mismatch
            wanted = [0x8000_0000 | mismatch.index, mismatch.expected & MASK,
                      mismatch.score & MASK]
            if registers[:3] != wanted or status.detail != mismatch.index:
                tb.board.error(f"{what}: detail {status.detail}, mismatch registers "
                               f"{[hex(value) for value in registers[:3]]}, expected "
                               f"{[hex(value) for value in wanted]}")
            if registers[3] not in (mismatch.index + 1, mismatch.index + 2):
                tb.board.error(f"{what}: CANARY_CHECKED {registers[3]} after a mismatch at "
                               f"{mismatch.index}")
        if not raised:
            tb.board.error(f"{what}: canary-done cause not set")
        await check_state(tb, what)

    # the next canary reads its own vectors and passes
    await canary(tb, 1, vectors_for(tb, second, 5), OK, slot=7)
    await tb.commit(1, force=False)
    seq = await messages(tb, second, seq)
    await tb.check_deferred()
    await check_state(tb, "after the errors")
    await check_accounting(tb)
    check_raw_words(tb)
    await tb.finish()


# ============================================================================
# Result registers past 256 vectors and while a canary runs
# ============================================================================
@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_canary_result_registers(dut):
    tb = await bench(dut, 3207, 250_000)
    first, second = twin_profiles(0, 3207)
    await tb.load(1, second)
    await map_keys(tb, KEYS)
    await tb.load(0, first)
    await tb.commit(0)
    await messages(tb, first, 0x600)
    await tb.check_deferred()

    # mismatch at index 299, expected score the most negative one
    vectors = vectors_for(tb, second, 300)
    spoiled = list(vectors)
    lowest = -(1 << 23)
    if spoiled[299].expected == lowest:
        spoiled = spoil(spoiled, 299, 1)
    else:
        spoiled[299] = Vector(spoiled[299].values, lowest)
    status = await canary(tb, 1, spoiled, MISMATCH)
    registers = await canary_registers(tb)
    wanted = [0x8000_0000 | 299, spoiled[299].expected & MASK, vectors[299].expected & MASK, 300]
    if [status.detail] + registers != [299 & 0xFF] + wanted:
        tb.board.error(f"mismatch at 299: detail {status.detail} CANARY_* "
                       f"{[hex(value) for value in registers]}, expected detail {299 & 0xFF} "
                       f"{[hex(value) for value in wanted]}")

    # a running canary reads 0 until its first comparison
    held = vectors_for(tb, second, 4)
    slow = SlowReads(tb, CANARY_AT, CANARY_AT + 16, delay=1500)
    tb.ram.write(CANARY_AT, vector_memory(held))
    code, _mismatch = tb.model.canary(1, held, None, CANARY_AT)
    words = canary_words(tb, 1, CANARY_AT, len(held))
    tag = (words[0] >> 8) & 0xFF
    await tb.doorbell(words)
    running = 0
    for _ in range(100):
        running = await bank_byte(tb, 1)
        if running & BANK_RUNNING:
            break
    registers = await canary_registers(tb)
    if not running & BANK_RUNNING or registers != [0, 0, 0, 0]:
        tb.board.error(f"canary held by its first read: bank 1 {running:#04x}, CANARY_* "
                       f"{[hex(value) for value in registers]}")
    status = await tb.wait_status(tag)
    slow.remove()
    registers = await canary_registers(tb)
    if (status.code, registers) != (code, [0, 0, 0, 4]):
        tb.board.error(f"held canary: code {status.code:#04x} CANARY_* {registers}")

    # a pass over 260 vectors counts them all
    status = await canary(tb, 1, vectors_for(tb, second, 260), OK, slot=1)
    registers = await canary_registers(tb)
    if (status.detail, registers) != (0, [0, 0, 0, 260]):
        tb.board.error(f"pass of 260: detail {status.detail} CANARY_* {registers}")
    await check_state(tb, "after the canaries")
    await check_accounting(tb)
    check_raw_words(tb)
    await tb.finish()


# ============================================================================
# STOPPED past 256 compared vectors, reads crossing 4 KB
# ============================================================================
@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_canary_stopped_past_256(dut):
    tb = await bench(dut, 3212, 250_000)
    ports = Ports(tb)
    rules = PortRules(tb)
    first, second = twin_profiles(0, 3212)
    await tb.load(1, second)
    await map_keys(tb, KEYS)
    await tb.load(0, first)
    await tb.commit(0)
    await messages(tb, first, 0x700)
    await tb.check_deferred()
    tb.model.take_written()

    # vector 300 held in host memory, so exactly 300 are compared at the stop
    command = canary_command(tb, 1, vectors_for(tb, second, 310), slot=5)
    held = command.source + VECTOR_BYTES * 300
    slow = SlowReads(tb, held, held + 16, delay=3000)
    await post(tb, command, ports=ports)
    checked = 0
    for _ in range(1000):
        checked, _resp = await tb.read(REG_CANARY_CHECKED)
        if checked >= 300:
            break
        await ClockCycles(dut.clk, 16)
    await ClockCycles(dut.clk, 100)
    settled, _resp = await tb.read(REG_CANARY_CHECKED)
    if (checked, settled) != (300, 300):
        tb.board.error(f"setup: CANARY_CHECKED {checked} then {settled} with vector 300 held")

    # a rollback with no previous bank stops it all the same
    await post(tb, rollback_command(tb), compared=300, ports=ports)
    await expect_written(tb)
    await check_canary_registers(tb, 1)
    if slow.hits != 1:
        tb.board.error(f"setup: {slow.hits} held reads")
    slow.remove()
    if ports.beats_owed():
        tb.board.error(f"{ports.beats_owed()} beats owed after the STOPPED word")
    await check_state(tb, "after the stop")

    # the next canary passes on its own data
    await canary(tb, 1, vectors_for(tb, second, 40), OK, slot=6)
    tb.log.info("%d read bursts, at most %d in flight", rules.reads, rules.most)
    for line in rules.errors:
        tb.board.error(line)
    await check_state(tb, "after the second canary")
    await check_accounting(tb)
    check_raw_words(tb)
    await tb.finish()


# ============================================================================
# Canary under early decision: full scores, no trigger, no log record
# ============================================================================
REG_LOG_CTRL = 0x0300
REG_LOG_BASE_LO = 0x0308
REG_LOG_BASE_HI = 0x030C
REG_LOG_SIZE = 0x0310
REG_LOG_WR_INDEX = 0x0314
REG_TRIGGERS = 0x0400 + 4 * 16
LOG_RING = 0x7_8000_0000


async def outputs(tb):
    index, _resp = await tb.read(REG_LOG_WR_INDEX)
    triggers, _resp = await tb.read(REG_TRIGGERS)
    return len(tb.records), index, triggers


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_canary_with_early_decision(dut):
    tb = await bench(dut, 3216, 150_000)
    live = all_buy_profile(1, seed=3216, early=True)
    tuned = standard_profile(2, 3216, early=True)
    await tb.write(REG_LOG_BASE_LO, LOG_RING & MASK)
    await tb.write(REG_LOG_BASE_HI, LOG_RING >> 32)
    await tb.write(REG_LOG_SIZE, 64)
    await tb.write(REG_LOG_CTRL, 1)
    await map_keys(tb, KEYS)
    await tb.load(0, live)
    await tb.commit(0)
    seq = await messages(tb, live, 0xB00)
    await tb.check_deferred()
    before = await outputs(tb)
    if before[0] == 0 or before[1] != 4:
        tb.board.error(f"setup: records, log index and triggers {before} after four messages")

    # full scores of an early profile, then of an all-buy one on the same bank
    await tb.load(1, tuned)
    await canary(tb, 1, spoil(vectors_for(tb, tuned, 24), 17, -1), MISMATCH)
    await canary(tb, 1, vectors_for(tb, tuned, 24), OK, slot=1)
    await tb.load(1, all_buy_profile(2, seed=3216, early=True))
    vectors = vectors_for(tb, tb.model.banks[1].profile, 24)
    await canary(tb, 1, spoil(vectors, 0, 1), MISMATCH, slot=2)
    await canary(tb, 1, vectors, OK, slot=3)
    await ClockCycles(dut.clk, 100)
    after = await outputs(tb)
    if after != before:
        tb.board.error(f"canary vectors moved records, log index or triggers from {before} to "
                       f"{after}")

    # live messages on the canary's bank still trigger and log
    await tb.commit(1, force=False)
    seq = await messages(tb, live, seq)
    await tb.check_deferred()
    final = await outputs(tb)
    if final[1] != 8:
        tb.board.error(f"log index {final[1]} after eight live messages")
    await tb.write(REG_LOG_CTRL, 0)
    await check_state(tb, "after the canaries")
    await check_accounting(tb)
    check_raw_words(tb)
    await tb.finish()


# ============================================================================
# Urgent doorbells refused for credit while a canary runs
# ============================================================================
@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_refused_urgent_doorbell(dut):
    tb = await bench(dut, 3215, 150_000)
    first, second = twin_profiles(2, 3215)
    await map_keys(tb, KEYS)
    await tb.load(0, first)
    await tb.commit(0)
    seq = await messages(tb, first, 0xA00)
    await tb.check_deferred()
    await tb.load(1, second)

    # the running canary and fifteen unread words hold every credit
    vectors = vectors_for(tb, second, 4)
    slow = SlowReads(tb, CANARY_BASE_HELD, CANARY_BASE_HELD + 16, delay=1500)
    tag = await canary(tb, 1, vectors, OK, wait=False, source=CANARY_BASE_HELD)
    await wait_flag(tb, 1, BANK_RUNNING, "canary running")
    tags = [await tb.reg_set(8 + index, 4, 1, 2, wait=False) for index in range(15)]
    await ClockCycles(dut.clk, 100)
    credit, _resp = await tb.read(REG_CREDIT)
    if credit != 0:
        tb.board.error(f"setup: CREDIT {credit:#x} with a canary and 15 words held")

    # a rollback and a forced commit are refused and stop nothing
    await tb.write(REG_CREDIT, 1 << 8)
    for words in (descriptor(OP_ROLLBACK, 0xE1), descriptor(OP_COMMIT, 0xE2, 1, force=True,
                                                               next_message=True)):
        await tb.write(0x0100, words[0])
        await tb.write(0x0120, 1)
        credit, _resp = await tb.read(REG_CREDIT)
        if credit != 1 << 8:
            tb.board.error(f"urgent doorbell with no credit: CREDIT {credit:#x}")
        await tb.write(REG_CREDIT, 1 << 8)
    running = await bank_byte(tb, 1)
    for reg_tag in tags:
        status = await tb.wait_status(reg_tag)
        if status.code != OK:
            tb.board.error(f"reg_set tag {reg_tag}: code {status.code:#04x}")
    status = await tb.wait_status(tag)
    slow.remove()
    checked, _resp = await tb.read(REG_CANARY_CHECKED)
    tb.log.info("canary after refused urgent doorbells: bank 1 %#04x, code %#04x, checked %d",
                running, status.code, checked)
    if (running & BANK_RUNNING, status.code, status.detail, checked) != (BANK_RUNNING, OK, 0, 4):
        tb.board.error(f"canary after refused urgent doorbells: code {status.code:#04x} "
                       f"detail {status.detail} CANARY_CHECKED {checked}")
    for refused in (0xE1, 0xE2):
        if refused in tb.statuses:
            tb.board.error(f"status word for the refused doorbell of tag {refused:#x}")

    # the passed canary takes bank 1 on line without force
    await tb.commit(1, force=False)
    seq = await messages(tb, second, seq)
    await tb.check_deferred()
    await check_state(tb, "after the canary")
    await check_accounting(tb)
    check_raw_words(tb)
    await tb.finish()


# ============================================================================
# Reset in the middle of a canary and of a load
# ============================================================================
RESET_VALUES = {REG_IRQ_STATUS: 0, REG_ENGINE: 0, REG_BANKS: 0, REG_CANARY_INDEX: 0,
                REG_CANARY_EXPECTED: 0, REG_CANARY_SCORE: 0, REG_CANARY_CHECKED: 0,
                REG_STATUS_CNT: 0, REG_CREDIT: 16}


async def check_reset_values(tb, what):
    for address, value in RESET_VALUES.items():
        seen, _resp = await tb.read(address)
        if seen != value:
            tb.board.error(f"{what}: register {address:#06x} reads {seen:#x}, "
                           f"reset value {value:#x}")


async def wait_flag(tb, bank, flag, what):
    for _ in range(200):
        if await bank_byte(tb, bank) & flag:
            return
    tb.board.error(f"setup: {what} never seen in BANKS")


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_reset_mid_canary_and_load(dut):
    tb = await bench(dut, 3213, 200_000)
    first, second = twin_profiles(1, 3213)
    await map_keys(tb, KEYS)
    await tb.load(0, first)
    await tb.commit(0)
    await messages(tb, first, 0x800)
    await tb.check_deferred()
    await tb.load(1, second)
    await canary(tb, 1, spoil(vectors_for(tb, second, 3), 1, 2), MISMATCH, slot=1)

    # canary held by its first read
    vectors = vectors_for(tb, second, 4)
    tb.ram.write(CANARY_AT, vector_memory(vectors))
    slow = SlowReads(tb, CANARY_AT, CANARY_AT + 16, delay=2000)
    await tb.doorbell(canary_words(tb, 1, CANARY_AT, len(vectors)))
    await wait_flag(tb, 1, BANK_RUNNING, "canary running")
    await tb.reset()
    slow.remove()
    await check_reset_values(tb, "reset in a canary")

    # load in flight
    image, _placement = build_image(first)
    address = load_address(tb)
    tb.ram.write(address, image)
    await tb.doorbell(load_words(tb, 0, address, IMAGE_BYTES, image_crc(image)))
    await wait_flag(tb, 0, BANK_LOADING, "load running")
    await ClockCycles(dut.clk, 300)
    await tb.reset()
    await check_reset_values(tb, "reset in a load")

    # both banks load, pass and serve again
    await tb.configure()
    await map_keys(tb, KEYS)
    await tb.load(0, first)
    await canary(tb, 0, vectors_for(tb, first, 3), OK, slot=2)
    await tb.commit(0, force=False)
    seq = await messages(tb, first, 0x900)
    await tb.check_deferred()
    if epochs(tb, seq - 4, 4) != [1] * 4:
        tb.board.error(f"first switch after the reset: epochs {epochs(tb, seq - 4, 4)}")
    await tb.rollback()
    await check_state(tb, "after the resets")
    await check_accounting(tb)
    check_raw_words(tb)
    await tb.finish()


# ============================================================================
# One image per load check not covered by the fault set of the model
# ============================================================================
def edited(image, *edits):
    data = bytearray(image)
    for offset, form, value in edits:
        struct.pack_into(form, data, offset, value)
    return bytes(data)


def word_at(image, offset, form="<I"):
    return struct.unpack_from(form, image, offset)[0]


def template_word(type_index, entry):
    return TEMPLATE_AT + 128 * type_index + 4 * entry


def find_entry(profile, kind, role=None, land=None):
    for position, entry in enumerate(profile.types[0].entries):
        if entry.kind == kind and (role is None or entry.role == role) and \
                (land is None or entry.land == land):
            return position, entry
    raise ValueError("no such entry in type 0")


def leaf_offset(group, index):
    return LEAVES_AT + 8 * (128 * group + index)


def single_faults(image, profile):
    """(name, image, code of the specification) for checks the model's set skips."""
    faults = []
    depth = 4 + profile.ensemble.shape

    def add(name, data, code):
        faults.append((name, data, code))

    add("version 3", edited(image, (HDR_VERSION, "<H", 3)), LD_HEADER)
    add("shape 4", edited(image, (HDR_SHAPE, "<B", 4)), LD_HEADER)
    add("flags bit 1", edited(image, (HDR_FLAGS, "<B", 2)), LD_HEADER)
    add("reserved byte 0x60", edited(image, (RESERVED_AT, "<B", 1)), LD_HEADER)
    add("last header byte", edited(image, (HEADER_BYTES - 1, "<B", 1)), LD_HEADER)
    add("sell below 24 bits", edited(image, (HDR_SELL, "<i", -(1 << 23) - 1)), LD_THRESHOLD)
    add("sell above buy", edited(image, (HDR_BUY, "<i", -(1 << 23)),
                                 (HDR_SELL, "<i", -(1 << 23) + 1)), LD_THRESHOLD)
    add("buy above 24 bits, sell low", edited(image, (HDR_BUY, "<i", 1 << 30)), LD_THRESHOLD)

    word = word_at(image, TYPES_AT, "<H")
    add("type count 33", edited(image, (TYPES_AT, "<H", (word & ~0x3F00) | (33 << 8))), LD_TYPES)
    spare_type = next(index for index, entry in enumerate(profile.types) if entry is None)
    spare_at = TYPES_AT + 2 * spare_type
    add("count 33 in an invalid type", edited(image, (spare_at, "<H", 33 << 8)), LD_TYPES)
    add("type bit 14 in an invalid type", edited(image, (spare_at, "<H", 1 << 14)), LD_TYPES)

    # templates of type 0
    count = len(profile.types[0].entries)
    position, _entry = find_entry(profile, 1, role=0, land=True)
    offset = template_word(0, position)
    word = word_at(image, offset)
    add("price role twice", edited(image, (offset, "<I", word | (2 << 21))), LD_TEMPLATE)
    add("kind 0 below the count", edited(image, (offset, "<I", word & 0x3FFF_FFFF)), LD_TEMPLATE)
    constant, _entry = find_entry(profile, 3)
    constant_offset = template_word(0, constant)
    field_feature = (word >> 24) & 0x3F
    add("feature id twice",
        edited(image, (constant_offset, "<I",
                       (word_at(image, constant_offset) & ~(0x3F << 24)) | (field_feature << 24))),
        LD_TEMPLATE)
    add("entry past the count", edited(image, (template_word(0, count), "<I", word)), LD_TEMPLATE)
    derived, _entry = find_entry(profile, 2)
    derived_offset = template_word(0, derived)
    add("derived select 6",
        edited(image, (derived_offset, "<I", (word_at(image, derived_offset) & ~0xFFFF) | 6)),
        LD_TEMPLATE)
    add("derived width 2",
        edited(image, (derived_offset, "<I", word_at(image, derived_offset) | (1 << 16))),
        LD_TEMPLATE)
    add("constant with land 0",
        edited(image, (constant_offset, "<I", word_at(image, constant_offset) & ~(1 << 23))),
        LD_TEMPLATE)
    add("entry in an invalid type's template",
        edited(image, (template_word(spare_type, 0), "<I", word)), LD_TEMPLATE)

    add("quantizer byte 15", edited(image, (QUANT_AT + 16 * 20 + 15, "<B", 1)), LD_QUANT)

    # an empty directory entry with a start
    empty = next(DIRECTORY_AT + 2 * index for index in range(1024)
                 if word_at(image, DIRECTORY_AT + 2 * index, "<H") == 0)
    add("empty run with a start", edited(image, (empty, "<H", 5)), LD_DIRECTORY)

    # leaves of tree 0 in group 0
    first = leaf_offset(0, 0)
    add("leaf bits 63:48", edited(image, (first, "<Q", word_at(image, first, "<Q") | 1 << 63)),
        LD_LEAVES)
    for name, shift in (("minimum", 16), ("maximum", 32)):
        if any((word_at(image, leaf_offset(0, leaf), "<Q") >> shift) & 0xFFFF == 0xFFFF
               for leaf in range(1 << depth)):
            raise ValueError("setup: a leaf distance of tree 0 is at its limit")
        edits = [(leaf_offset(0, leaf), "<Q", word_at(image, leaf_offset(0, leaf), "<Q")
                  + (1 << shift)) for leaf in range(1 << depth)]
        add(f"smallest distance to the {name} 1", edited(image, *edits), LD_LEAVES)
    return faults


async def load_refused_image(tb, name, image, code, crc=None):
    model_code = load_code(image, None, crc)
    if model_code != code:
        tb.board.error(f"{name}: model gives {model_code:#04x}, specification {code:#04x}")
    status = await tb.load(1, image=image, crc=crc)
    tb.log.info("%-34s status %#04x", name, status.code)
    await check_state(tb, name)


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_load_header_faults(dut):
    tb = await bench(dut, 3208, 150_000)
    profile = all_buy_profile(3, seed=3208)
    image, _placement = build_image(profile)
    await tb.load(1, profile)
    for name, data, code in single_faults(image, profile):
        if code < LD_TEMPLATE:
            await load_refused_image(tb, name, data, code)
    await check_accounting(tb)
    check_raw_words(tb)
    await tb.finish()


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_load_table_faults(dut):
    tb = await bench(dut, 3211, 150_000)
    profile = all_buy_profile(3, seed=3211)
    image, _placement = build_image(profile)
    for name, data, code in single_faults(image, profile):
        if code > LD_TEMPLATE:
            await load_refused_image(tb, name, data, code)

    # read errors on the first and the last beat of the image
    for response, code, offset in ((SLVERR, LD_SLVERR, IMAGE_BYTES - 16), (DECERR, LD_DECERR, 0)):
        address = load_address(tb)
        window = ErrorWindow(tb.ram, address + offset, address + offset + 16, response)
        tb.ram.write(address, image)
        words = load_words(tb, 1, address, IMAGE_BYTES, image_crc(image))
        await expect(tb, words, code, f"{response.name} at image byte {offset:#x}")
        window.remove()
        tb.model.banks[1] = Bank()
        if window.hits != 1:
            tb.board.error(f"{response.name} at byte {offset:#x}: {window.hits} error beats")
        await check_state(tb, f"{response.name} at byte {offset:#x}")

    # SLVERR and DECERR in one burst: the first in beat order gives the code
    for first, second, code in ((SLVERR, DECERR, LD_SLVERR), (DECERR, SLVERR, LD_DECERR)):
        address = load_address(tb)
        tb.ram.write(address, image)
        windows = [ErrorWindow(tb.ram, address + 0x30, address + 0x40, first),
                   ErrorWindow(tb.ram, address + 0x60, address + 0x70, second)]
        words = load_words(tb, 1, address, IMAGE_BYTES, image_crc(image))
        what = f"{first.name} at byte 0x30, {second.name} at byte 0x60"
        await expect(tb, words, code, what)
        for window in reversed(windows):
            window.remove()
        tb.model.banks[1] = Bank()
        if [window.hits for window in windows] != [1, 1]:
            tb.board.error(f"{what}: error beats {[window.hits for window in windows]}")
        await check_state(tb, what)
    await check_accounting(tb)
    check_raw_words(tb)
    await tb.finish()


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_load_template_faults(dut):
    tb = await bench(dut, 3214, 150_000)
    profile = all_buy_profile(3, seed=3214)
    image, _placement = build_image(profile)
    for name, data, code in single_faults(image, profile):
        if code == LD_TEMPLATE:
            await load_refused_image(tb, name, data, code)

    # a field that does not land may share its feature id with one that does
    await tb.load(1, profile)
    key, _entry = find_entry(profile, 1, land=False)
    landing, _entry = find_entry(profile, 1, land=True)
    key_word = word_at(image, template_word(0, key))
    shared = (key_word & ~(0x3F << 24)) | (word_at(image, template_word(0, landing)) & (0x3F << 24))
    data = edited(image, (template_word(0, key), "<I", shared))
    if load_code(data) != OK:
        tb.board.error(f"setup: model refuses the shared feature id with {load_code(data):#04x}")
    await tb.load(1, image=data)
    await check_state(tb, "feature id of a field that does not land")

    # every field at its limit loads clean
    wide = byte_fields_profile(0, 3214, types=2)
    limits, _placement = build_image(wide)
    used = wide.ensemble.used_features()
    spare = next(feature for feature in range(64) if feature not in used)
    type_words = [word_at(limits, TYPES_AT + 2 * index, "<H") for index in range(2)]
    limits = edited(limits, (HDR_BUY, "<i", (1 << 23) - 1), (HDR_SELL, "<i", -(1 << 23)),
                    (HDR_EWMA_K, "<B", 15), (7, "<B", 1),
                    (QUANT_AT + 16 * spare, "<q", -(1 << 63)), (QUANT_AT + 16 * spare + 8, "<B", 63),
                    (TYPES_AT, "<H", type_words[0] & ~0xFF),
                    (TYPES_AT + 2, "<H", type_words[1] | 0xFF))
    counts = [(word >> 8) & 0x3F for word in type_words]
    if counts != [32, 32]:
        tb.board.error(f"setup: limit image type counts {counts}")
    if load_code(limits) != OK:
        tb.board.error(f"setup: model refuses the limit image with {load_code(limits):#04x}")
    await tb.load(1, image=limits)
    await check_state(tb, "limit image")
    await check_accounting(tb)
    check_raw_words(tb)
    await tb.finish()


# ============================================================================
# Two faults in one image: the check listed first gives the status
# ============================================================================
def merged(base, *images):
    data = bytearray(base)
    touched = set()
    for image in images:
        changed = {index for index in range(len(base)) if image[index] != base[index]}
        if changed & touched:
            raise ValueError("faults overlap")
        touched |= changed
        for index in changed:
            data[index] = image[index]
    return bytes(data)


def fault_tables(seed):
    """Base images, their faults by name and every fault's code."""
    profile = all_buy_profile(3, seed=seed)
    image, _placement = build_image(profile)
    largest = wide_depth4_profile(seed=seed)
    wide_image, _placement = build_image(largest)
    faults = {name: data for name, data, _code in single_faults(image, profile)}
    faults.update({fault.name: fault.image for fault in bad_images(image, profile)})
    wide = {fault.name: fault.image for fault in bad_images(wide_image, largest)}
    codes = {fault.name: fault.code for fault in bad_images(wide_image, largest)}
    codes.update({fault.name: fault.code for fault in bad_images(image, profile)})
    codes.update({name: code for name, _data, code in single_faults(image, profile)})
    return profile, (image, faults), (wide_image, wide), codes


async def load_pairs(tb, pairs, codes):
    for (base, table), early, late in pairs:
        code = min(codes[early], codes[late], key=CHECK_ORDER.index)
        data = merged(base, table[early], table[late])
        await load_refused_image(tb, f"{early} with {late}", data, code)


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_load_check_order(dut):
    tb = await bench(dut, 3209, 150_000)
    profile, standard, _wide, codes = fault_tables(3209)
    pairs = [(standard, "header_reserved", "buy_range"),
             (standard, "sell above buy", "type count 33"),
             (standard, "type_code_twice", "price role twice"),
             (standard, "kind 0 below the count", "quantizer byte 15"),
             (standard, "quantizer byte 15", "empty run with a start")]
    await tb.load(1, profile)
    await load_pairs(tb, pairs, codes)

    # CRC ahead of a header fault, and a read error ahead of both
    data = standard[1]["magic"]
    await load_refused_image(tb, "CRC with magic", data, LD_CRC, crc=image_crc(data) ^ 4)
    address = load_address(tb)
    window = ErrorWindow(tb.ram, address + 0x2000, address + 0x2010, DECERR)
    tb.ram.write(address, data)
    words = load_words(tb, 1, address, IMAGE_BYTES, image_crc(data) ^ 4)
    await expect(tb, words, LD_DECERR, "DECERR with CRC and magic")
    window.remove()
    tb.model.banks[1] = Bank()
    if window.hits < 1:
        tb.board.error("DECERR with CRC and magic: the error beat was never read")
    await check_state(tb, "after the read error")
    await check_accounting(tb)
    check_raw_words(tb)
    await tb.finish()


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_load_list_check_order(dut):
    tb = await bench(dut, 3210, 150_000)
    profile, _standard, wide, codes = fault_tables(3210)
    pairs = [(wide, "run_past_list", "runs_overlap"),
             (wide, "runs_overlap", "run_lengths"),
             (wide, "run_lengths", "driving_33"),
             (wide, "driving_33", "missing_position"),
             (wide, "doubled_position", "leaf_distance"),
             (wide, "leaf_distance", "feature_not_delivered")]
    await tb.load(1, profile)
    await load_pairs(tb, pairs, codes)
    await check_state(tb, "after the pairs")
    await check_accounting(tb)
    check_raw_words(tb)
    await tb.finish()
