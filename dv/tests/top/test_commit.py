# ============================================================================
# test_commit.py
# Commits, epochs, load refusals and command credit
# ============================================================================

import os

import cocotb
from cocotb.triggers import ClockCycles

from ofgmodel import host
from ofgmodel import params as p
from ofgmodel.corrupt import bad_images
from ofgmodel.image import build_image, image_crc
from ofgmodel.profiles import all_buy_profile
from ofgtb import Testbench
from tbx_host import load_address, open_groups

KEYS = [0x0007_0000 + index for index in range(6)]
LONG_RUN = os.environ.get("OFG_LONG", "0") == "1"

# every fault but the length one streams the whole image, so a plain run takes a few
QUICK_FAULTS = ("length", "crc", "missing_node", "feature_not_delivered")


async def frame_run(tb, profile, seq, count):
    keys = [tb.rng.choice(KEYS) for _ in range(count)]
    tb.send(tb.datagram(seq, tb.bodies(profile, keys)))
    await tb.traffic_idle(150)
    await tb.check_engine()
    return (seq + count) & 0xFFFF_FFFF


def epochs_of(tb, first_seq, count):
    by_seq = {message.seq: message for message in tb.board.order}
    return [by_seq[(first_seq + index) & 0xFFFF_FFFF].epoch for index in range(count)]


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_commit_at_sequence(dut):
    tb = Testbench(dut, seed=51)
    await tb.start()
    first = all_buy_profile(3, seed=51)
    second = all_buy_profile(3, seed=52)
    await tb.load(1, second)
    await tb.engine_with(first, KEYS)

    # wrap: target 3 armed while the feed runs up to 0xffffffff
    await frame_run(tb, first, 0xFFFF_FFF0, 8)
    await tb.commit(1, at_seq=3)
    await tb.check_engine()
    await frame_run(tb, first, 0xFFFF_FFFC, 10)
    assert epochs_of(tb, 0xFFFF_FFFC, 10) == [1] * 7 + [2] * 3
    await tb.check_deferred()

    # gap: target 20 skipped, switch at 40
    await tb.commit(0, at_seq=20)
    await frame_run(tb, second, 10, 4)
    await frame_run(tb, first, 40, 4)
    assert epochs_of(tb, 10, 4) == [2] * 4 and epochs_of(tb, 40, 4) == [3] * 4
    await tb.check_deferred()

    # target already passed: switch at the next message
    await tb.commit(1, at_seq=5)
    await frame_run(tb, second, 44, 3)
    assert epochs_of(tb, 44, 3) == [4] * 3
    await tb.check_deferred()

    # a later commit supersedes an armed one
    await tb.commit(0, at_seq=0x1000)
    await tb.commit(0)
    await frame_run(tb, first, 47, 3)
    assert epochs_of(tb, 47, 3) == [5] * 3
    await tb.check_deferred()
    await tb.drain()
    await tb.finish()


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_load_refusals_and_errors(dut):
    tb = Testbench(dut, seed=53, watchdog=200_000 if LONG_RUN else 60_000)
    await tb.start()
    profile = all_buy_profile(0, seed=53)
    await tb.engine_with(profile, KEYS)

    await frame_run(tb, profile, 0x400, 2)
    await tb.check_deferred()

    # active bank, missing canary, unclean bank
    await tb.load(0, profile)
    await tb.load(1, profile)
    await tb.commit(1, force=False)
    image, _placement = build_image(profile)
    for fault in bad_images(image, profile):
        if fault.name not in QUICK_FAULTS and not LONG_RUN:
            continue
        tb.log.info("loading bad image: %s", fault.name)
        await tb.load(1, image=fault.image, length=fault.length, crc=fault.crc)
        await tb.commit(1)

    # traffic still runs on bank 0
    await frame_run(tb, profile, 0x500, 6)
    await tb.drain()
    await tb.finish()


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_credit_exhaustion_then_halt(dut):
    tb = Testbench(dut, seed=54, strict=False)
    await tb.start()
    profile = all_buy_profile(3, seed=54)
    await tb.load(1, profile)
    await tb.engine_with(profile, KEYS)
    await frame_run(tb, profile, 0x10, 2)
    await tb.check_deferred()

    # one armed commit and fifteen unread status words use every credit
    await tb.commit(1, at_seq=0x4000_0000)
    tags = []
    for index in range(15):
        tags.append(await tb.reg_set(10 + index, 4, 1, 2, wait=False))
    await ClockCycles(dut.clk, 100)
    credit, _resp = await tb.read(p.OFG_REG_CREDIT)
    credit &= 0x1F
    count, _resp = await tb.read(p.OFG_REG_STATUS_CNT)
    tb.log.info("credit %d, unread status words %d", credit, count)
    assert credit == 0, f"credit register {credit} with 16 commands held"
    assert count == 15, f"{count} unread status words"

    irq_before, _resp = await tb.read(p.OFG_REG_IRQ_STATUS)
    refused_tag = tb.next_tag()
    await tb.doorbell(host.reg_set(refused_tag, 30, 4, 1, 2))
    irq_after, _resp = await tb.read(p.OFG_REG_IRQ_STATUS)
    credit_after, _resp = await tb.read(p.OFG_REG_CREDIT)
    assert not (irq_before >> p.OFG_IRQ_REFUSED) & 1, "refused flag set before the refusal"
    assert (irq_after >> p.OFG_IRQ_REFUSED) & 1, "IRQ_STATUS bit 1 not set by the refusal"
    assert (credit_after >> 8) & 1, "CREDIT bit 8 not set by the refusal"
    await tb.write(p.OFG_REG_CREDIT, 1 << 8)
    irq_cleared, _resp = await tb.read(p.OFG_REG_IRQ_STATUS)
    assert not (irq_cleared >> p.OFG_IRQ_REFUSED) & 1, "refused flag not cleared"

    # eng_halt still acts at its doorbell
    tb.send(tb.datagram(0x100, tb.bodies(profile, KEYS * 6)))
    await ClockCycles(dut.clk, 60)
    assert await tb.halt() == 0, "eng_halt refused"
    halted_at = tb.cycle
    await tb.drain()
    late = [entry.trigger for entry in tb.board.triggers.values()
            if entry.trigger.valid_cycle > halted_at + 2]
    assert not late, f"trigger after eng_halt: {late[0]}"

    # every accepted command returns exactly one status word
    for tag in tags:
        status = await tb.wait_status(tag)
        assert status.code == p.OFG_ST_OK, f"reg_set tag {tag} code {status.code:#x}"
    assert refused_tag not in tb.statuses
    tb.send(tb.datagram(0x4000_0000, tb.bodies(profile, KEYS)))
    await tb.traffic_idle()
    await tb.check_deferred()
    count, _resp = await tb.read(p.OFG_REG_STATUS_CNT)
    assert count == 0 and not tb.statuses, f"{count} status words left, eng_halt writes none"
    await tb.drain()
    await tb.finish()


# ============================================================================
# Commands queued behind a busy unit
# ============================================================================
QUEUE_KEY = 0x0007_0100
QUEUE_SLOT = 9
QUEUE_GROUP = 5


async def read_statuses(tb, tags, cycles=20_000):
    """Every status word popped until each tag has been seen, in arrival order."""
    seen = []
    for _ in range(cycles // 16):
        word, _resp = await tb.read(p.OFG_REG_STATUS)
        status = host.Status.decode(word)
        if status.valid:
            seen.append(status)
        elif set(tags) <= {status.tag for status in seen}:
            break
        else:
            await ClockCycles(tb.dut.clk, 8)
    return seen


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_commands_behind_busy_unit(dut):
    tb = Testbench(dut, seed=55)
    await tb.start()
    first = all_buy_profile(3, seed=55)
    second = all_buy_profile(3, seed=56)
    await open_groups(tb, [])

    # two loads and a commit for the model unit, then a map edit and a regulator
    expected = {}
    load_tags = []
    model = tb.model
    for bank, profile in ((0, first), (1, second)):
        image, _placement = build_image(profile)
        address = load_address(tb)
        tb.ram.write(address, image)
        tag = tb.next_tag()
        load_tags.append(tag)
        expected[tag] = (p.OFG_OP_MDL_LOAD, model.load(bank, image, len(image), image_crc(image)))
        await tb.doorbell(host.mdl_load(tag, bank, address, len(image), image_crc(image)))
    commit_tag = tb.next_tag()
    assert model.commit(1, commit_tag, None, True) is None, "setup: commit not armed"
    await tb.doorbell(host.mdl_commit(commit_tag, 1, None, True))
    tag = tb.next_tag()
    expected[tag] = (p.OFG_OP_INST_MAP, model.inst_map(QUEUE_KEY, QUEUE_SLOT, QUEUE_GROUP, True,
                                                       True))
    await tb.doorbell(host.inst_map(tag, QUEUE_KEY, QUEUE_SLOT, QUEUE_GROUP))
    tag = tb.next_tag()
    expected[tag] = (p.OFG_OP_REG_SET, model.reg_set(QUEUE_GROUP, 16, 1, 1))
    await tb.doorbell(host.reg_set(tag, QUEUE_GROUP, 16, 1, 1))

    # one status per command, the other units ahead of the second load
    seen = await read_statuses(tb, expected)
    tb.log.info("statuses in arrival order: %s",
                ", ".join(f"tag {status.tag} op {status.op} code {status.code:#04x}"
                          for status in seen))
    got = {}
    for status in seen:
        assert status.tag not in got, f"second status for tag {status.tag}"
        got[status.tag] = (status.op, status.code)
    assert got == expected, f"statuses {got}, expected {expected}"
    assert seen[-1].tag == load_tags[1], "map edit or reg_set held behind the second load"

    # the commit switches to the second bank, and its messages use the new map entry
    tb.send(tb.datagram(0x700, tb.bodies(second, [QUEUE_KEY] * 8)))
    await tb.drain()
    await tb.check_deferred()
    assert all(message.epoch == 1 and message.slot == QUEUE_SLOT for message in tb.board.order)
    assert len(tb.board.triggers) == 8, f"{len(tb.board.triggers)} triggers for 8 buys"
    await tb.finish()
