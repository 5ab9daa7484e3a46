# ============================================================================
# test_spec_audit_output.py
# Register strobes, canary count and threshold limits
# ============================================================================

import cocotb
from cocotb.triggers import ClockCycles

from ofgmodel import host
from ofgmodel.canary import spoil
from ofgmodel.image import build_image
from ofgmodel.log import RECORD_BYTES, LogRecord
from ofgmodel.profiles import all_buy_profile
from ofgtb import Testbench
from tbx_host import bank_flags, canary, stage
from test_canary_stop import vectors_for
from test_spec_gaps import hold_valid, raw_read

OKAY, SLVERR = 0, 2

# ----------------------------------------------------------------------------
# Register map values
# ----------------------------------------------------------------------------
ID_VALUE          = 0x4F46_4731
VERSION_VALUE     = 0x0002_0100
REG_ID            = 0x0000
REG_VERSION       = 0x0004
REG_UNLISTED      = 0x0008
REG_IRQ_STATUS    = 0x0010
REG_IRQ_MASK      = 0x0014
REG_CANARY_INDEX  = 0x0030
REG_CHECKED       = 0x003C
REG_DESC0         = 0x0100
REG_DESC2         = 0x0108
REG_DESC7         = 0x011C
REG_DOORBELL      = 0x0120
REG_CREDIT        = 0x0124
REG_STATUS_CNT    = 0x012C
REG_UDP_PORT      = 0x0204
REG_VLAN          = 0x0208
REG_GROUP0        = 0x0220
REG_LOG_CTRL      = 0x0300
REG_LOG_STATUS    = 0x0304
REG_LOG_BASE_LO   = 0x0308
REG_LOG_BASE_HI   = 0x030C
REG_LOG_SIZE      = 0x0310
REG_LOG_WR_INDEX  = 0x0314
REG_LOG_RD_INDEX  = 0x0318

# name, address, bits the register table names
STROBED_REGISTERS = [
    ("DESC2",    REG_DESC2,    0xFFFF_FFFF),
    ("GROUP0",   REG_GROUP0,   0xFFFF_FFFF),
    ("VLAN",     REG_VLAN,     0x0FFF_0007),
    ("UDP_PORT", REG_UDP_PORT, 0x0000_FFFF),
    ("IRQ_MASK", REG_IRQ_MASK, 0x0000_007F),
]

CREDITS          = 16
REFUSED_CAUSE    = 1 << 1
CREDIT_REFUSED   = 1 << 8
OP_REG_SET       = 7
STATUS_OK        = 0x00
LOG_BASE         = 0x7_6000_0000
LOG_RING         = 32
FIRST_MESSAGES   = 5
SECOND_MESSAGES  = 2
KEYS             = [0x00A7_0000 + index for index in range(FIRST_MESSAGES)]

CANARY_BANK      = 1
CANARY_VECTORS   = 40
FIRST_SPOILED    = 17
SECOND_SPOILED   = 25
MISMATCH         = 0x24
THRESHOLD_ERROR  = 0x13
HEADER_BUY       = 8
HEADER_SELL      = 12

# buy threshold, sell threshold, load status
THRESHOLD_CASES = [
    ( (1 << 23) - 1,  -(1 << 23),     STATUS_OK),
    ( 1 << 23,        0,              THRESHOLD_ERROR),
    ( 5,              5,              THRESHOLD_ERROR),
    ( 5,              4,              STATUS_OK),
    (-(1 << 23) + 1,  -(1 << 23),     STATUS_OK),
    (-(1 << 23),      -(1 << 23),     THRESHOLD_ERROR),
]


def merged(old, new, strobe):
    value = old
    for lane in range(4):
        if strobe >> lane & 1:
            mask = 0xFF << (8 * lane)
            value = (value & ~mask) | (new & mask)
    return value


async def strobed_write(tb, address, value, strobe):
    """One AXI4-Lite write with the given wstrb, response from the B sink."""
    dut = tb.dut
    dut.s_axil_awaddr.value = address
    dut.s_axil_awprot.value = 0
    dut.s_axil_wdata.value = value
    dut.s_axil_wstrb.value = strobe
    address_task = cocotb.start_soon(hold_valid(dut, dut.s_axil_awvalid, dut.s_axil_awready, 0))
    data_task = cocotb.start_soon(hold_valid(dut, dut.s_axil_wvalid, dut.s_axil_wready, 0))
    await address_task
    await data_task
    response = await tb.axil.write_if.b_channel.recv()
    dut.s_axil_wstrb.value = 0xF
    return int(response.bresp)


async def expect_status(tb, tag, detail, wrong, what):
    status = await tb.wait_status(tag)
    seen = (status.op, status.code, status.detail)
    if seen != (OP_REG_SET, STATUS_OK, detail):
        wrong.append(f"{what}: status (op, code, detail) {seen}, expected "
                     f"{(OP_REG_SET, STATUS_OK, detail)}")


async def log_idle(tb):
    for _ in range(100):
        status, _resp = await tb.read(REG_LOG_STATUS)
        if not status & 1:
            return
        await ClockCycles(tb.dut.clk, 16)
    raise AssertionError(f"LOG_STATUS {status:#x} still busy with logging off")


# ============================================================================
# Only the strobed bytes change
# ============================================================================
@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_write_strobes_select_bytes(dut):
    tb = Testbench(dut, seed=4101, watchdog=60_000)
    await tb.start()
    wrong = []

    # every strobe pattern on registers with and without reserved bits
    for name, address, named in STROBED_REGISTERS:
        current, _resp = await tb.read(address)
        for strobe in range(16):
            value = (0x9E37_79B9 * (strobe + 7)) & 0xFFFF_FFFF
            response = await strobed_write(tb, address, value, strobe)
            current = merged(current, value, strobe) & named
            seen, _resp = await tb.read(address)
            if (response, seen) != (OKAY, current):
                wrong.append(f"{name} write {value:#010x} wstrb {strobe:#x}: resp {response}, "
                             f"read {seen:#010x}, expected {current:#010x}")

    # a command staged in part takes the merged descriptor
    await tb.write(REG_IRQ_MASK, 0)
    await tb.write(REG_VLAN, 0x0000_0003)
    await tb.configure()
    staged = host.reg_set(0x21, 5, 4, 1, 2)
    await stage(tb, staged)
    await strobed_write(tb, REG_DESC0, 0xFFFF_5A99, 0b0010)
    await strobed_write(tb, REG_DESC2, 0xFFFF_FF09, 0b0001)
    tb.model.reg_set(5, 9, 1, 2)
    response = await tb.write(REG_DOORBELL, 1)
    if response != OKAY:
        wrong.append(f"doorbell of the merged descriptor: resp {response}")
    await expect_status(tb, 0x5A, 5, wrong, "merged descriptor")

    assert not wrong, f"{len(wrong)} strobe rules broken: {wrong}"
    await tb.finish()


# ============================================================================
# DOORBELL and the LOG_SIZE restart with no strobe set
# ============================================================================
@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_doorbell_and_ring_restart_without_strobes(dut):
    tb = Testbench(dut, seed=4102, watchdog=80_000)
    await tb.start()
    profile = all_buy_profile(3, seed=4102)
    wrong = []

    # the push takes place with wstrb 0
    await stage(tb, host.reg_set(0x31, 6, 4, 1, 2))
    tb.model.reg_set(6, 4, 1, 2)
    response = await strobed_write(tb, REG_DOORBELL, 0, 0)
    if response != OKAY:
        wrong.append(f"DOORBELL with wstrb 0: resp {response}")
    await expect_status(tb, 0x31, 6, wrong, "doorbell with wstrb 0")

    # records from messages without an active bank
    await tb.write(REG_LOG_BASE_LO, LOG_BASE & 0xFFFF_FFFF)
    await tb.write(REG_LOG_BASE_HI, LOG_BASE >> 32)
    await tb.write(REG_LOG_SIZE, LOG_RING)
    await tb.write(REG_LOG_RD_INDEX, 0)
    await tb.write(REG_LOG_CTRL, 1)
    tb.send(tb.datagram(0x100, tb.bodies(profile, KEYS)))
    await tb.drain(100)
    await tb.write(REG_LOG_CTRL, 0)
    await log_idle(tb)
    written, _resp = await tb.read(REG_LOG_WR_INDEX)
    if written != FIRST_MESSAGES:
        wrong.append(f"setup: LOG_WR_INDEX {written} after {FIRST_MESSAGES} messages")
    await tb.write(REG_LOG_RD_INDEX, 3)

    # the ring restarts with wstrb 0 and LOG_SIZE keeps its value
    response = await strobed_write(tb, REG_LOG_SIZE, 0x00FF_FFFF, 0)
    size, _resp = await tb.read(REG_LOG_SIZE)
    write_index, _resp = await tb.read(REG_LOG_WR_INDEX)
    read_index, _resp = await tb.read(REG_LOG_RD_INDEX)
    if (response, size, write_index, read_index) != (OKAY, LOG_RING, 0, 0):
        wrong.append(f"LOG_SIZE with wstrb 0: resp {response}, LOG_SIZE {size}, "
                     f"LOG_WR_INDEX {write_index}, LOG_RD_INDEX {read_index}, expected "
                     f"{(OKAY, LOG_RING, 0, 0)}")

    # the next records go to slot 0 on, with phase 1
    first = len(tb.board.order)
    await tb.write(REG_LOG_CTRL, 1)
    tb.send(tb.datagram(0x200, tb.bodies(profile, KEYS[:SECOND_MESSAGES])))
    await tb.drain(100)
    await tb.write(REG_LOG_CTRL, 0)
    await log_idle(tb)
    written, _resp = await tb.read(REG_LOG_WR_INDEX)
    sequences = [message.seq for message in tb.board.order[first:]]
    records = [LogRecord.decode(tb.ram.read(LOG_BASE + RECORD_BYTES * slot, RECORD_BYTES))
               for slot in range(SECOND_MESSAGES)]
    seen = [(record.seq, record.phase) for record in records]
    expected = [(seq, 1) for seq in sequences]
    if written != SECOND_MESSAGES or seen != expected:
        wrong.append(f"after the restart: LOG_WR_INDEX {written}, slots 0 and 1 hold "
                     f"(seq, phase) {seen}, expected {expected}")

    assert not wrong, f"{len(wrong)} strobe rules broken: {wrong}"
    await tb.finish()


# ============================================================================
# Address bits 1:0 are ignored
# ============================================================================
@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_address_low_bits_ignored(dut):
    tb = Testbench(dut, seed=4103, watchdog=60_000)
    await tb.start()
    wrong = []

    # reads
    for low in range(4):
        for address, value in ((REG_ID, ID_VALUE), (REG_VERSION, VERSION_VALUE),
                               (REG_UNLISTED, 0)):
            expected = (value, SLVERR if address == REG_UNLISTED else OKAY)
            seen = await raw_read(tb, address | low)
            if seen != expected:
                wrong.append(f"read of {address | low:#06x}: (data, resp) {seen}, "
                             f"expected {expected}")

    # writes
    for low in range(1, 4):
        value = 0x11 * low
        response = await strobed_write(tb, REG_IRQ_MASK | low, value, 0xF)
        seen, _resp = await tb.read(REG_IRQ_MASK)
        if (response, seen) != (OKAY, value):
            wrong.append(f"write of {value:#x} to {REG_IRQ_MASK | low:#06x}: resp {response}, "
                         f"IRQ_MASK {seen:#x}")
        value = 0x0123_4567 * low
        response = await strobed_write(tb, REG_DESC7 | low, value, 0xF)
        seen, _resp = await tb.read(REG_DESC7)
        if (response, seen) != (OKAY, value):
            wrong.append(f"write of {value:#x} to {REG_DESC7 | low:#06x}: resp {response}, "
                         f"DESC7 {seen:#x}")
        response = await strobed_write(tb, REG_UNLISTED | low, 0xFFFF_FFFF, 0xF)
        if response != SLVERR:
            wrong.append(f"write to unlisted {REG_UNLISTED | low:#06x}: resp {response}")
    await tb.write(REG_IRQ_MASK, 0)
    await tb.write(REG_DESC7, 0)

    # the doorbell at an unaligned address pushes
    await stage(tb, host.reg_set(0x41, 7, 4, 1, 2))
    tb.model.reg_set(7, 4, 1, 2)
    response = await strobed_write(tb, REG_DOORBELL | 3, 1, 0xF)
    if response != OKAY:
        wrong.append(f"DOORBELL at {REG_DOORBELL | 3:#06x}: resp {response}")
    await expect_status(tb, 0x41, 7, wrong, "doorbell at an unaligned address")
    count, _resp = await tb.read(REG_STATUS_CNT)
    if count != 0:
        wrong.append(f"STATUS_CNT {count} after the one status word was read")

    assert not wrong, f"{len(wrong)} address rules broken: {wrong}"
    await tb.finish()


# ============================================================================
# The doorbell-refused flag clears only through a strobed byte
# ============================================================================
async def refused_flags(tb):
    cause, _resp = await tb.read(REG_IRQ_STATUS)
    credit, _resp = await tb.read(REG_CREDIT)
    return bool(cause & REFUSED_CAUSE), bool(credit & CREDIT_REFUSED)


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_refused_flag_clear_follows_strobes(dut):
    tb = Testbench(dut, seed=4104, watchdog=60_000)
    await tb.start()
    wrong = []

    # sixteen unread words hold every credit
    tags = [await tb.reg_set(index, 4, 1, 2, wait=False) for index in range(CREDITS)]

    # clear attempts, each after a fresh refusal when the flag is down
    attempts = [
        ("IRQ_STATUS wstrb 0",      REG_IRQ_STATUS, REFUSED_CAUSE,  0b0000, True),
        ("IRQ_STATUS wstrb 1110",   REG_IRQ_STATUS, REFUSED_CAUSE,  0b1110, True),
        ("CREDIT wstrb 0001",       REG_CREDIT,     CREDIT_REFUSED, 0b0001, True),
        ("CREDIT wstrb 1101",       REG_CREDIT,     CREDIT_REFUSED, 0b1101, True),
        ("CREDIT wstrb 0010",       REG_CREDIT,     CREDIT_REFUSED, 0b0010, False),
        ("IRQ_STATUS wstrb 0001",   REG_IRQ_STATUS, REFUSED_CAUSE,  0b0001, False),
    ]
    for name, address, value, strobe, kept in attempts:
        if await refused_flags(tb) != (True, True):
            await tb.doorbell(host.reg_set(tb.next_tag(), 9, 4, 1, 2))
            flags = await refused_flags(tb)
            if flags != (True, True):
                wrong.append(f"before {name}: (IRQ_STATUS bit 1, CREDIT bit 8) {flags} after a "
                             f"refused doorbell")
                continue
        response = await strobed_write(tb, address, value, strobe)
        flags = await refused_flags(tb)
        if (response, flags) != (OKAY, (kept, kept)):
            wrong.append(f"{name}: resp {response}, (IRQ_STATUS bit 1, CREDIT bit 8) {flags}, "
                         f"expected {(kept, kept)}")

    for tag in tags:
        await expect_status(tb, tag, tag - tags[0], wrong, f"reg_set tag {tag}")
    assert not wrong, f"{len(wrong)} clear rules broken: {wrong}"
    await tb.finish()


# ============================================================================
# CANARY_CHECKED after a mismatch in the middle of a run
# ============================================================================
@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_canary_checked_after_mismatch(dut):
    tb = Testbench(dut, seed=4105, watchdog=150_000)
    await tb.start()
    profile = all_buy_profile(3, seed=4105)
    await tb.load(CANARY_BANK, profile)
    wrong = []

    # two spoiled vectors, only the first is reported
    vectors = spoil(spoil(vectors_for(tb, profile, CANARY_VECTORS), SECOND_SPOILED, 5),
                    FIRST_SPOILED, -3)
    status = await canary(tb, CANARY_BANK, vectors, MISMATCH)
    index, _resp = await tb.read(REG_CANARY_INDEX)
    checked, _resp = await tb.read(REG_CHECKED)
    flags = await bank_flags(tb, CANARY_BANK)
    if (status.code, status.detail, index) != (MISMATCH, FIRST_SPOILED,
                                               0x8000_0000 | FIRST_SPOILED):
        wrong.append(f"status code {status.code:#04x} detail {status.detail}, CANARY_INDEX "
                     f"{index:#x}, expected MISMATCH at {FIRST_SPOILED}")
    if checked not in (FIRST_SPOILED + 1, FIRST_SPOILED + 2):
        wrong.append(f"CANARY_CHECKED {checked} after a mismatch at {FIRST_SPOILED}")
    if flags.canary or not flags.clean:
        wrong.append(f"bank {CANARY_BANK} flags after the mismatch: {flags}")

    assert not wrong, f"{len(wrong)} canary rules broken: {wrong}"
    await tb.finish()


# ============================================================================
# Threshold check at the ends of its range
# ============================================================================
@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_threshold_check_limits(dut):
    tb = Testbench(dut, seed=4106, watchdog=200_000)
    await tb.start()
    profile = all_buy_profile(3, seed=4106)
    image, _placement = build_image(profile)
    wrong = []

    for buy, sell, code in THRESHOLD_CASES:
        edited = bytearray(image)
        edited[HEADER_BUY:HEADER_BUY + 4] = buy.to_bytes(4, "little", signed=True)
        edited[HEADER_SELL:HEADER_SELL + 4] = sell.to_bytes(4, "little", signed=True)
        status = await tb.load(0, image=bytes(edited))
        if status.code != code:
            wrong.append(f"B {buy} S {sell}: load status {status.code:#04x}, expected "
                         f"{code:#04x}")

    assert not wrong, f"{len(wrong)} threshold rules broken: {wrong}"
    await tb.finish()
