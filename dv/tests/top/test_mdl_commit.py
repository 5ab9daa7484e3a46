# ============================================================================
# test_mdl_commit.py
# Commit targets, epochs at the switch and superseded commits
# ============================================================================

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from ofgmodel import params as p
from ofgmodel.ensemble import random_ensemble
from ofgmodel.feed import FeedConfig, build_payload
from ofgmodel.frames import udp_frame, with_fcs
from ofgtb import Testbench
from tbx_host import bank_flags, engine_light, engine_word
from tbx_profiles import make_profile, tiny_types, twin_profiles, with_ensemble

KEYS = [0x00C0_0000 + index for index in range(8)]
HALF = 1 << 31
MASK = 0xFFFF_FFFF


def epochs_of(tb, first_seq, count):
    by_seq = {}
    for message in tb.board.order:
        by_seq[message.seq] = message
    return [by_seq[(first_seq + index) & MASK].epoch for index in range(count)]


async def run_datagram(tb, profile, seq, count=12):
    keys = [tb.rng.choice(KEYS) for _ in range(count)]
    tb.send(tb.datagram(seq, tb.bodies(profile, keys)))
    await tb.drain(100)
    return (seq + count) & MASK


# ============================================================================
# Targets: ahead, next, passed, across the wrap, skipped, half the space
# ============================================================================
@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_commit_targets(dut):
    tb = Testbench(dut, seed=461, watchdog=150_000)
    await tb.start()
    first, second = twin_profiles(2, 461)
    await tb.load(1, second)
    await engine_light(tb, first, KEYS)
    await run_datagram(tb, first, 0x100)
    await tb.check_deferred()

    # banks alternate 1, 0, 1, ... and each switch adds one to the epoch
    cases = [
        ("ahead, mid-datagram", 0x1000, lambda seq: seq + 5, [1] * 5 + [2] * 7),
        ("next message", 0x2000, None, [3] * 12),
        ("already passed", 0x3000, lambda seq: seq - 100, [4] * 12),
        ("across the wrap", 0xFFFF_FFF8, lambda seq: 2, [4] * 10 + [5] * 2),
        ("just under half behind", 0x5000, lambda seq: seq - (HALF - 1), [6] * 12),
    ]
    bank = 1
    for name, seq, target, epochs in cases:
        at_seq = None if target is None else target(seq) & MASK
        await tb.commit(bank, at_seq=at_seq)
        assert (await engine_word(tb))["armed"], f"{name}: ENGINE shows no armed commit"
        await run_datagram(tb, first, seq)
        seen = epochs_of(tb, seq, 12)
        tb.log.info("%-24s target %s: epochs %s", name,
                    "next" if at_seq is None else f"{at_seq:#x}", seen)
        assert seen == epochs, f"{name}: epochs {seen}, expected {epochs}"
        await tb.check_deferred()
        bank ^= 1

    # skipped by a gap: the target falls between two datagrams
    await tb.commit(bank, at_seq=0x6010)
    await run_datagram(tb, first, 0x6000)
    await run_datagram(tb, first, 0x6100)
    assert epochs_of(tb, 0x6000, 12) == [6] * 12, "switch before the gap"
    assert epochs_of(tb, 0x6100, 12) == [7] * 12, "no switch after the gap"
    await tb.check_deferred()
    bank ^= 1

    # exactly half the sequence space ahead is not reached
    await tb.commit(bank, at_seq=(0x7000 + HALF) & MASK)
    await run_datagram(tb, first, 0x7000)
    assert epochs_of(tb, 0x7000, 12) == [7] * 12
    assert (await engine_word(tb))["armed"], "commit half the space ahead switched"
    await run_datagram(tb, first, (0x7000 + HALF) & MASK)
    assert epochs_of(tb, (0x7000 + HALF) & MASK, 12) == [8] * 12
    await tb.check_deferred()
    assert not (await engine_word(tb))["armed"]
    await tb.finish()


# ============================================================================
# Commits under continuous traffic
# ============================================================================
class Feed:
    """Datagrams of 20 messages back to back at line rate, until stopped."""

    def __init__(self, tb, profile, seq, gap=0):
        self.tb = tb
        self.profile = profile
        self.seq = seq
        self.gap = gap
        self.running = True
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        tb = self.tb
        while self.running:
            keys = [tb.rng.choice(KEYS) for _ in range(20)]
            payload = build_payload(self.seq, tb.bodies(self.profile, keys), tb.model.feed)
            tb.send(with_fcs(udp_frame(payload, tb.model.rx)))
            self.seq = (self.seq + 20) & MASK
            while not tb.xgmii.empty() or tb.xgmii.active:
                await RisingEdge(tb.dut.clk)
            if self.gap:
                await ClockCycles(tb.dut.clk, self.gap)

    async def stop(self):
        self.running = False
        await self.task


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_commits_under_traffic(dut):
    tb = Testbench(dut, seed=462, watchdog=150_000)
    await tb.start()
    first, second = twin_profiles(2, 462)
    await tb.load(1, second)
    await engine_light(tb, first, KEYS)

    # targets at least two datagrams past the last one built
    feed = Feed(tb, first, 0x10_0000)
    await tb.wait_until(lambda: tb.model.armed is None, 5000, "first switch")
    await tb.check_deferred()
    bank = 1
    switches = []
    for _ in range(10):
        target = (feed.seq + 50 + tb.rng.randint(0, 19)) & MASK
        await tb.commit(bank, at_seq=target, settle=1)
        await tb.wait_until(lambda: tb.model.armed is None, 20000, f"switch at {target:#x}")
        await tb.check_deferred()
        switches.append(target)
        bank ^= 1
    await feed.stop()
    await tb.drain()

    # epochs never step back in message order, and each switch lands on its target
    previous = 0
    for message in tb.board.order:
        assert message.epoch >= previous, f"epoch steps back at seq {message.seq:#x}"
        previous = message.epoch
    by_seq = {message.seq: message for message in tb.board.order}
    for index, target in enumerate(switches):
        assert by_seq[target].epoch == index + 2, f"switch {index} not at {target:#x}"
        assert by_seq[(target - 1) & MASK].epoch == index + 1, f"switch {index} early"
    tb.log.info("%d switches over %d messages", len(switches), len(tb.board.order))
    await tb.finish()


# ============================================================================
# Superseded commit and loads refused while armed
# ============================================================================
@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_armed_commit_superseded(dut):
    tb = Testbench(dut, seed=463, watchdog=150_000)
    await tb.start()
    first, second = twin_profiles(3, 463)
    await tb.load(1, second)
    await engine_light(tb, first, KEYS)

    await run_datagram(tb, first, 0x100)
    await tb.check_deferred()

    # The target is far ahead, and the feed restarts at 1 and never reaches it.
    await tb.commit(1, at_seq=88412730)
    await run_datagram(tb, first, 1, 12)
    assert epochs_of(tb, 1, 12) == [1] * 12
    assert (await engine_word(tb))["armed"], "ENGINE shows no armed commit"

    # loads into either bank are refused while armed
    await tb.load(1, second)
    await tb.load(0, first)
    flags = await bank_flags(tb, 1)
    assert flags.clean, f"refused load touched bank 1: {flags}"

    # a later commit replaces the armed one, which answers SUPERSEDED
    await tb.commit(1)
    await run_datagram(tb, second, 13, 12)
    assert epochs_of(tb, 13, 12) == [2] * 12
    await tb.check_deferred()
    word = await engine_word(tb)
    assert not word["armed"] and word["epoch"] == 2 and word["bank"] == 1, f"ENGINE {word}"

    # armed again, superseded by a commit of the other bank, then loads succeed
    await tb.commit(0, at_seq=0x4000_0000)
    await tb.commit(0, at_seq=30)
    await run_datagram(tb, first, 25, 12)
    assert epochs_of(tb, 25, 12) == [2] * 5 + [3] * 7
    await tb.check_deferred()
    await tb.load(1, second)
    await tb.finish()


# ============================================================================
# Switch at next with message starts in consecutive cycles
# ============================================================================
@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_commit_next_back_to_back_starts(dut):
    tb = Testbench(dut, seed=464, watchdog=150_000)
    tb.model.feed = FeedConfig(header_length=4)
    await tb.start()
    message_type = tiny_types()
    first = make_profile(random_ensemble(3, 464, [0, 1, 2, 3]), [message_type])
    second = with_ensemble(first, random_ensemble(3, 465, [0, 1, 2, 3]))
    await tb.load(1, second)
    await engine_light(tb, first, KEYS)

    def tiny_bodies(count):
        return [bytes([message_type.code]) + tb.rng.choice(KEYS).to_bytes(4, "big")
                for _ in range(count)]

    tb.send(tb.datagram(0x10, tiny_bodies(4)))
    await tb.drain(100)
    await tb.check_deferred()

    # seven-byte messages start one per cycle
    seq = 0x100
    for bank in (1, 0, 1):
        await tb.commit(bank)
        tb.send(tb.datagram(seq, tiny_bodies(30)))
        await tb.drain(100)
        epochs = epochs_of(tb, seq, 30)
        assert len(set(epochs)) == 1, f"commit to bank {bank}: epochs {epochs}"
        await tb.check_deferred()
        left, _resp = await tb.read(p.OFG_REG_STATUS_CNT)
        assert left == 0, f"{left} extra status words after one switch"
        seq += 30
    assert epochs_of(tb, 0x100, 90)[-1] == 4
    await tb.finish()
