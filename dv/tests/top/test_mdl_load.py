# ============================================================================
# test_mdl_load.py
# Loads under traffic, refusals, image and AXI errors
# ============================================================================

import struct
from dataclasses import replace

import cocotb
from cocotb.triggers import RisingEdge

from ofgmodel import host
from ofgmodel import params as p
from ofgmodel.corrupt import bad_images
from ofgmodel.ensemble import dealt_ensemble, even_deal
from ofgmodel.feed import FeedConfig, build_payload
from ofgmodel.frames import udp_frame, with_fcs
from ofgmodel.image import build_image, encode_entry, image_crc, load_code, record_offset
from ofgmodel.profile import (KIND_CONST, KIND_DERIVED, KIND_FIELD, ROLE_KEY, ROLE_PRICE,
                              TEMPLATE_ENTRIES, MessageType)
from ofgmodel.profiles import BYTE_QUANTIZER, all_buy_profile, throughput_profile
from ofgtb import Testbench
from tbx_host import (DECERR, SLVERR, ErrorWindow, bank_flags, counter_delta, engine_light,
                      first_switch, frame_summary, load_address, load_expect, measure,
                      model_load_failed, read_counters, ring, stage)
from tbx_profiles import make_profile, tiled_fields

KEYS = [0x00B0_0000 + index for index in range(8)]
PAYLOAD = 1472
MESSAGES = 42


# ----------------------------------------------------------------------------
# Line-rate traffic
# ----------------------------------------------------------------------------
class LineRate:
    """Back-to-back 1,500-byte datagrams of 42 messages until stopped."""

    def __init__(self, tb, profile, seq):
        self.tb = tb
        self.profile = profile
        self.seq = seq
        self.sent = 0
        self.running = True
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        tb = self.tb
        while self.running:
            if tb.xgmii.queue_occupancy_frames < 2:
                keys = [tb.rng.choice(KEYS) for _ in range(MESSAGES)]
                payload = build_payload(self.seq, tb.bodies(self.profile, keys), tb.model.feed)
                payload += bytes(PAYLOAD - len(payload))
                tb.send(with_fcs(udp_frame(payload, tb.model.rx)))
                self.seq += MESSAGES
                self.sent += 1
            await RisingEdge(tb.dut.clk)

    async def stop(self):
        self.running = False
        await self.task


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_load_under_line_rate(dut):
    tb = Testbench(dut, seed=451, watchdog=150_000)
    tb.model.feed = FeedConfig(header_length=20)
    await tb.start()
    first = throughput_profile(seed=451)
    second = throughput_profile(seed=452)
    await engine_light(tb, first, KEYS)
    before = await read_counters(tb)

    traffic = LineRate(tb, first, 0x1000)
    await tb.wait_until(lambda: len(tb.frame_results) >= 2, 2000, "traffic")
    image, _placement = build_image(second)
    address = load_address(tb)
    tb.ram.write(address, image)
    expected = tb.model.load(1, image)
    tag = tb.next_tag()
    started = tb.cycle
    await tb.doorbell(host.mdl_load(tag, 1, address, len(image), image_crc(image)))
    status = await tb.wait_status(tag, cycles=400_000)
    took = tb.cycle - started
    await traffic.stop()
    await tb.drain()
    delta = counter_delta(before, await read_counters(tb))
    for line in frame_summary(tb):
        tb.log.info("%s", line)
    measure(tb, "load_under_traffic", cycles=took, datagrams=traffic.sent,
            admit_drops=delta[6])
    assert status.code == expected, f"load status {status.code:#04x}"
    assert delta[6] == 0, f"{delta[6]} datagrams dropped by admission during the load"
    assert delta[7] == traffic.sent, f"{delta[7]} of {traffic.sent} datagrams admitted"
    assert (await bank_flags(tb, 1)).clean, "bank 1 not clean after its load"

    # the new bank serves traffic after the commit
    await tb.commit(1)
    for index in range(2):
        tb.send(tb.datagram(0x9000 + 42 * index, tb.bodies(second, KEYS * 5)))
    await tb.drain()
    await tb.check_deferred()
    await tb.finish()


# ============================================================================
# Refusals: active, armed and draining banks
# ============================================================================
SLOW_TYPE = 0x5A
SLOW_FIELDS = 32
SLOW_LATE = [28, 29, 30, 31]


def slow_profile(seed):
    """32 one-byte fields, no key, every node on the four fields that end the
    message, so each lane evaluates four records after the last word."""
    fields, _end = tiled_fields(1, [dict(width=1, feature=feature)
                                    for feature in range(SLOW_FIELDS)])

    def counts(_group, _rng):
        return {feature: 32 - (index == 3) for index, feature in enumerate(SLOW_LATE)}
    ensemble = dealt_ensemble(3, seed, even_deal(SLOW_LATE, counts), thresholds=(-100, 100))
    quantizers = [BYTE_QUANTIZER] * SLOW_FIELDS + [(0, 0)] * 32
    return make_profile(ensemble, [MessageType(SLOW_TYPE, fields)], quantizers)


async def wait_draining(tb, bank, cycles):
    for _ in range(cycles):
        if (await bank_flags(tb, bank)).draining:
            return True
    return False


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_load_refused_active_armed_draining(dut):
    tb = Testbench(dut, seed=452, watchdog=150_000)
    await tb.start()
    slow = slow_profile(452)
    normal = all_buy_profile(3, seed=453)
    slow_image, _placement = build_image(slow)
    await tb.load(1, normal)
    await engine_light(tb, slow, KEYS, image=slow_image)
    await first_switch(tb, slow, KEYS)

    # the active bank refuses a load and a second commit
    await tb.load(0, image=slow_image)
    await tb.commit(0)
    flags = await bank_flags(tb, 0)
    assert flags.active and flags.clean, f"bank 0 after refusals: {flags}"

    # an armed commit refuses loads into either bank
    seq = 0x4000
    await tb.commit(1, at_seq=seq + 20)
    await tb.load(1, normal)
    await tb.load(0, image=slow_image)

    # twenty slow messages on bank 0, the switch at the twenty-first
    bodies = [bytes([SLOW_TYPE]) + bytes(tb.rng.getrandbits(8) for _ in range(SLOW_FIELDS))
              for _ in range(20)]
    bodies += tb.bodies(normal, [tb.rng.choice(KEYS) for _ in range(20)])
    address = load_address(tb)
    tb.ram.write(address, slow_image)
    load_tag = tb.next_tag()
    await stage(tb, host.mdl_load(load_tag, 0, address, len(slow_image), image_crc(slow_image)))
    tb.send(tb.datagram(seq, bodies))
    seen = await wait_draining(tb, 0, 2000)
    assert seen, "setup: bank 0 never seen draining"
    await ring(tb)
    still = (await bank_flags(tb, 0)).draining
    status = await tb.wait_status(load_tag)
    tb.log.info("load rung while draining (still draining after the doorbell: %s): %#04x",
                still, status.code)
    assert status.code == p.OFG_ST_BUSY, f"load into a draining bank: status {status.code:#04x}"
    await tb.drain()
    await tb.check_deferred()

    # drained: the load goes through
    flags = await bank_flags(tb, 0)
    assert not flags.draining and not flags.active, f"bank 0 after the drain: {flags}"
    await tb.load(0, normal)
    await tb.finish()


# ============================================================================
# Image errors and AXI error responses
# ============================================================================
async def refused_image(tb, bank, name, code, image, length=None, crc=None, address=None):
    status = await load_expect(tb, bank, image, code, address=address, length=length, crc=crc)
    model_load_failed(tb.model, bank)
    flags = await bank_flags(tb, bank)
    tb.log.info("%-22s status %#04x, bank %d clean=%d", name, status.code, bank, flags.clean)
    assert not flags.clean, f"{name}: bank {bank} still clean"
    tag = tb.next_tag()
    await tb.command(host.mdl_commit(tag, bank, None, True), p.OFG_ST_NOT_CLEAN,
                     p.OFG_OP_MDL_COMMIT)


async def errors_setup(tb, seed):
    profile = all_buy_profile(3, seed=seed)
    await engine_light(tb, profile, KEYS)
    await first_switch(tb, profile, KEYS)
    await tb.load(1, profile)
    assert (await bank_flags(tb, 1)).clean
    return profile


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_load_range_errors(dut):
    tb = Testbench(dut, seed=454, watchdog=250_000)
    await tb.start()
    profile = await errors_setup(tb, 454)
    image, _placement = build_image(profile)

    # one fault per loader check, codes from the model
    for fault in bad_images(image, profile):
        await tb.load(1, image=fault.image, length=fault.length, crc=fault.crc)
        flags = await bank_flags(tb, 1)
        tb.log.info("%-22s bank 1 clean=%d", fault.name, flags.clean)
        assert not flags.clean, f"{fault.name}: bank 1 still clean"
        await tb.commit(1)
    await tb.finish()


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_load_axi_errors(dut):
    tb = Testbench(dut, seed=457, watchdog=150_000)
    await tb.start()
    profile = await errors_setup(tb, 457)
    image, _placement = build_image(profile)

    # Read errors alone and ahead of a CRC error. Length is checked before any read.
    for response, code in ((SLVERR, p.OFG_LD_SLVERR), (DECERR, p.OFG_LD_DECERR)):
        for crc in (None, image_crc(image) ^ 1):
            address = load_address(tb)
            window = ErrorWindow(tb.ram, address + 0x4000, address + 0x4010, response)
            await refused_image(tb, 1, f"{response.name} crc={'bad' if crc else 'good'}", code,
                                image, crc=crc, address=address)
            assert window.hits >= 1, "the error beat was never read"
            window.remove()
    address = load_address(tb)
    window = ErrorWindow(tb.ram, address, address + len(image), SLVERR)
    await refused_image(tb, 1, "length and SLVERR", p.OFG_LD_LENGTH, image,
                        length=len(image) + 16, address=address)
    assert window.hits == 0, f"{window.hits} beats read before the length check"
    window.remove()

    # a clean load still works and takes traffic
    await tb.load(1, profile)
    await tb.commit(1)
    tb.send(tb.datagram(0x100, tb.bodies(profile, KEYS * 2)))
    await tb.drain()
    await tb.check_deferred()
    await tb.finish()


# ============================================================================
# Image missing one node record
# ============================================================================
def with_record(image, offset, word):
    data = bytearray(image)
    struct.pack_into("<I", data, offset, word)
    return bytes(data)


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_load_missing_node(dut):
    tb = Testbench(dut, seed=455, watchdog=150_000)
    await tb.start()
    active = all_buy_profile(3, seed=455)
    await engine_light(tb, active, KEYS)
    await first_switch(tb, active, KEYS)
    pruned = all_buy_profile(0, seed=456)
    image, placement = build_image(pruned)

    # heap node 12 of tree 2 in group 3
    position = (2 << 4) | 12
    index = placement.record_index(3, position)
    offset = record_offset(3, index)
    (word,) = struct.unpack_from("<I", image, offset)
    await tb.load(1, image=with_record(image, offset, word & 0xFFFF))
    await tb.commit(1)

    # the same record twice in its group
    other = record_offset(3, (index + 1) % 120)
    await tb.load(1, image=with_record(image, other, word))
    await tb.commit(1)

    # reserved record bits set, and a record past the node count
    await tb.load(1, image=with_record(image, offset, word | (1 << 24)))
    await tb.commit(1)
    await tb.load(1, image=with_record(image, record_offset(3, 120), word))
    await tb.commit(1)

    # the active bank keeps running, and the intact image loads clean
    tb.send(tb.datagram(0x200, tb.bodies(active, KEYS * 2)))
    await tb.drain()
    await tb.load(1, image=image)
    await tb.commit(1)
    tb.send(tb.datagram(0x300, tb.bodies(pruned, KEYS * 2)))
    await tb.drain()
    await tb.check_deferred()
    await tb.finish()


# ============================================================================
# Derived template entries
# ============================================================================
def with_template(image, type_index, entries):
    data = bytearray(image)
    base = p.OFG_IMG_TEMPLATE + type_index * 4 * TEMPLATE_ENTRIES
    for position, entry in enumerate(entries):
        struct.pack_into("<I", data, base + 4 * position, encode_entry(entry))
    return bytes(data)


def derived_faults(profile):
    """(name, entries) of one template, each breaking one derived-entry rule."""
    entries = profile.types[0].entries

    def derived(select):
        return next(index for index, entry in enumerate(entries)
                    if entry.kind == KIND_DERIVED and entry.arg == select)

    def role(wanted):
        return next(index for index, entry in enumerate(entries)
                    if entry.kind == KIND_FIELD and entry.role == wanted)

    def changed(*edits):
        copy = list(entries)
        for index, entry in edits:
            copy[index] = entry
        return copy

    key = role(ROLE_KEY)
    price = role(ROLE_PRICE)
    no_key = replace(entries[key], role=0, land=True)
    no_price = replace(entries[price], role=0)

    def constant(select):
        return derived(select), replace(entries[derived(select)], kind=KIND_CONST, arg=0)
    return [
        ("select_twice", changed((derived(1), replace(entries[derived(1)], arg=0)))),
        ("derived_without_key", changed((key, no_key))),
        ("price_difference_without_price", changed((price, no_price), constant(4))),
        ("ewma_difference_without_price", changed((price, no_price), constant(3))),
    ]


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_load_derived_entry_errors(dut):
    tb = Testbench(dut, seed=458, watchdog=100_000)
    await tb.start()
    profile = all_buy_profile(3, seed=458)
    image, _placement = build_image(profile)

    # each fault refused with the template code, and the bank left unclean
    for name, entries in derived_faults(profile):
        fault = with_template(image, 0, entries)
        assert load_code(fault) == p.OFG_LD_TEMPLATE, f"{name}: not a template fault"
        status = await tb.load(1, image=fault)
        flags = await bank_flags(tb, 1)
        tb.log.info("%-32s status %#04x, bank 1 clean=%d", name, status.code, flags.clean)
        assert not flags.clean, f"{name}: bank 1 clean"

    # a derived entry ahead of the key field is legal
    entries = list(profile.types[0].entries)
    first = next(index for index, entry in enumerate(entries) if entry.kind == KIND_DERIVED)
    entries.insert(0, entries.pop(first))
    moved = with_template(image, 0, entries)
    assert load_code(moved) == p.OFG_ST_OK
    await tb.load(1, image=moved)
    assert (await bank_flags(tb, 1)).clean, "derived entry ahead of the key: bank 1 not clean"
    await tb.finish()
