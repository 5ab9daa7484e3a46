# ============================================================================
# test_cover_host.py
# Host ports held, log FIFO full, image reads pending
# ============================================================================

import cocotb
from cocotb.triggers import ClockCycles

from ofgmodel import params as p
from ofgmodel.profiles import all_buy_profile
from ofgtb import Testbench
from tbx_host import counter_delta, read_counters
from test_log import LOG_BASE, LOG_COUNTERS, LogHost, check_records, mixed_datagram, mixed_engine

FIFO_RECORDS = 128
DATAGRAMS = 5
MESSAGES = 40
READ_STALL = 400
SLVERR = 2
KEYS = [0x000D_0000 + index for index in range(4)]


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_log_fifo_full(dut):
    """With W held low the record FIFO fills, later records are dropped as FIFO
    full while the feed runs on, and the first record after the stall carries
    the gap bit."""
    tb = Testbench(dut, seed=1601, watchdog=400_000)
    await tb.start()
    profile = await mixed_engine(tb, 1601)
    host = LogHost(tb, LOG_BASE + 0x4_0000, 1024)
    await host.start()
    before = await read_counters(tb, LOG_COUNTERS + [6])

    # stalled write data channel
    tb.ram.write_if.w_channel.pause = True
    seq = 0x900
    for _ in range(DATAGRAMS):
        tb.send(mixed_datagram(tb, profile, seq, MESSAGES))
        seq += MESSAGES
    await tb.drain(200)
    total = len(tb.board.order) - host.first
    stalled = counter_delta(before, await read_counters(tb, LOG_COUNTERS + [6]))
    tb.log.info("stalled: %d messages, counters %s", total, stalled)
    assert stalled[6] == 0, f"{stalled[6]} datagrams dropped by admission"
    assert total > FIFO_RECORDS, f"only {total} messages"
    assert stalled[p.OFG_STAT_LOG_WRITTEN] == 0, "records written while W was held"
    assert stalled[p.OFG_STAT_LOG_RING_FULL] == 0, "ring-full drops in a ring of 1,024"
    dropped = stalled[p.OFG_STAT_LOG_FIFO_FULL]
    kept = total - dropped
    assert kept >= FIFO_RECORDS, f"{kept} records kept, the FIFO holds {FIFO_RECORDS}"

    # the stall ends, the kept records land and the next one says records were lost
    tb.ram.write_if.w_channel.pause = False
    await tb.drain(200)
    first = len(tb.board.order)
    tb.send(mixed_datagram(tb, profile, seq, 4))
    await tb.drain(200)
    await host.collect()
    messages = tb.board.order[host.first:host.first + kept] + tb.board.order[first:]
    check_records(tb, host, messages, gaps=(kept,))
    after = counter_delta(before, await read_counters(tb, LOG_COUNTERS + [6]))
    assert after[p.OFG_STAT_LOG_FIFO_FULL] == dropped, "drops after the stall ended"
    await tb.finish()


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_image_reads_held(dut):
    """R held low at the start of a load, so the reader reaches its limit of
    sixteen bursts in flight, and the image still loads and scores exactly."""
    tb = Testbench(dut, seed=1602)
    await tb.start()
    profile = all_buy_profile(2, seed=1602)

    # the memory model takes up to 16 read addresses while it sends no data
    tb.ram.read_if.ar_channel.queue_occupancy_limit = 16
    tb.ram.read_if.r_channel.pause = True
    load = cocotb.start_soon(tb.load(0, profile))
    await ClockCycles(dut.clk, READ_STALL)
    tb.ram.read_if.r_channel.pause = False
    status = await load
    assert status.code == p.OFG_ST_OK, f"load status {status.code:#04x}"

    await tb.open_regulators(list(range(len(KEYS))) + [64])
    for slot, key in enumerate(KEYS):
        await tb.inst_map(key, slot + 1, slot)
    await tb.commit(0)
    tb.send(tb.datagram(0x700, tb.bodies(profile, KEYS * 3)))
    await tb.drain()
    assert len(tb.board.triggers) == 3 * len(KEYS), f"{len(tb.board.triggers)} triggers"
    await tb.finish()


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_unknown_opcodes(dut):
    """Opcodes outside 1 to 9 are answered BAD_OPCODE with the opcode byte as detail."""
    tb = Testbench(dut, seed=1603)
    await tb.start()
    for opcode in (0x00, 0x0A, 0x0F, 0x5A, 0xFF):
        tag = tb.next_tag()
        words = [opcode << p.OFG_CMD_OP_LSB | tag << p.OFG_CMD_TAG_LSB] + [0] * 7
        response = await tb.doorbell(words)
        assert response == 0, f"opcode {opcode:#04x}: doorbell bresp {response}"
        status = await tb.wait_status(tag)
        seen = (status.op, status.code, status.detail)
        assert seen == (opcode & 0xF, p.OFG_ST_BAD_OPCODE, opcode), \
            f"opcode {opcode:#04x}: status (op, code, detail) {seen}"
    await tb.finish()


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_unlisted_address(dut):
    """An access to an unlisted address answers SLVERR and a read of it returns 0."""
    tb = Testbench(dut, seed=1604)
    await tb.start()
    for address in (0x8000, 0xFFFC):
        response = await tb.write(address, 0xA5A5_A5A5)
        assert response == SLVERR, f"write of {address:#06x}: bresp {response}"
        value, response = await tb.read(address)
        assert (value, response) == (0, SLVERR), \
            f"read of {address:#06x}: {value:#x}, rresp {response}"
    await tb.finish()
