# ============================================================================
# test_swap_safety.py
# Commits under full line-rate load
# ============================================================================

import os

import cocotb
from cocotb.triggers import RisingEdge

from ofgmodel import host
from ofgmodel import params as p
from ofgmodel.canary import passing_vectors
from ofgmodel.ensemble import random_ensemble
from ofgmodel.frames import PREAMBLE
from ofgmodel.profiles import BUY_ALWAYS, SELL_NEVER, standard_profile
from ofgmodel.vectors import canary_rows
from ofgtb import Testbench
from scoreboard import Scoreboard
from tbx_host import canary, map_keys, read_counters
from tbx_profiles import with_ensemble

KEYS = [0x00E8_0000 + index for index in range(8)]
MASK = 0xFFFF_FFFF
COMMITS = int(os.environ.get("OFG_SWAP_COMMITS", "40"))
MESSAGES = 8
QUEUED_FRAMES = 2
LEAD_DATAGRAMS = 3
TAKE_SLACK = 64
START_SLACK = 8
KINDS = ("next", "ahead", "behind", "wrap", "gap")


def serial_reached(seq, target):
    return ((seq - target) & MASK) < (1 << 31)


# ----------------------------------------------------------------------------
# Scoreboard that takes the epoch from each trigger
# ----------------------------------------------------------------------------
class SwapBoard(Scoreboard):
    """The switch point of a commit at next depends on when the command is
    taken, so each trigger's epoch names the bank (odd epochs bank 0, even
    bank 1) and the expected score is the message's score under that bank."""

    profiles = None
    epochs = None

    def _trigger(self, record):
        message = self.messages.get(record.key)
        if message is not None and message.key not in self.triggers:
            bank = (record.epoch + 1) % 2
            message.epoch = record.epoch
            message.bank = bank
            message.score = self.profiles[bank].ensemble.score(message.values)
            self.epochs[message.key] = record.epoch
        super()._trigger(record)


# ----------------------------------------------------------------------------
# Line-rate feed with sequence jumps
# ----------------------------------------------------------------------------
class Feed:
    def __init__(self, tb, profile, seq):
        self.tb = tb
        self.profile = profile
        self.seq = seq
        self.skip = None
        self.running = True
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        tb = self.tb
        while self.running:
            while tb.xgmii.count() < QUEUED_FRAMES:
                if self.skip is not None and not serial_reached(self.seq, self.skip) \
                        and serial_reached((self.seq + MESSAGES) & MASK, self.skip):
                    self.seq = (self.skip + 777) & MASK
                    self.skip = None
                keys = [tb.rng.choice(KEYS) for _ in range(MESSAGES)]
                tb.send(tb.datagram(self.seq, tb.bodies(self.profile, keys)))
                self.seq = (self.seq + MESSAGES) & MASK
            await RisingEdge(tb.dut.clk)

    async def wait_started(self, seq):
        """Until a frame whose first message is seq has started."""
        while not any(message.seq == seq for message in self.tb.board.order[-4 * MESSAGES:]):
            await RisingEdge(self.tb.dut.clk)

    async def stop(self):
        self.running = False
        await self.task


def message_start(board, message):
    result, timing = board.frames[message.key[0]]
    byte = timing.lane + len(PREAMBLE) + result.payload_at + message.body_at
    return timing.start_cycle + byte // 8


@cocotb.test(timeout_time=int(os.environ.get("OFG_SWAP_TIMEOUT_MS", "40")), timeout_unit="ms")
async def test_swap_under_line_rate(dut):
    """Commits alternate between two canary-passed banks holding different
    models, at next and at targets ahead, behind, across the wrap and skipped
    by a sequence gap, while frames run back to back. Every trigger's epoch
    and score must belong to one bank, epochs never step back in message
    order, targeted switches land on their message, and every admitted
    datagram triggers every message exactly once. OFG_SWAP_COMMITS sets the
    number of commits (1,000 in the swap make target)."""
    tb = Testbench(dut, seed=1601, strict=False, watchdog=400 * COMMITS + 200_000)
    board = SwapBoard(tb.log)
    tb.board = board
    await tb.start()
    first = standard_profile(2, 1601, buy=BUY_ALWAYS, sell=SELL_NEVER, derived_count=0)
    features = sorted(first.ensemble.used_features())
    second = with_ensemble(first, random_ensemble(2, 2601, features))
    board.profiles = (first, second)
    board.epochs = {}

    # both banks loaded and canary-passed, bank 0 committed without force
    await tb.load(1, second)
    await canary(tb, 1, passing_vectors(second, canary_rows(second, tb.rng, 4)), p.OFG_ST_OK)
    await tb.load(0, first)
    await canary(tb, 0, passing_vectors(first, canary_rows(first, tb.rng, 4)), p.OFG_ST_OK,
                 slot=1)
    await map_keys(tb, KEYS)
    await tb.commit(0, force=False)
    before = await read_counters(tb, [6, 16, p.OFG_STAT_EPOCH])

    feed = Feed(tb, first, 0x10_0000)
    await tb.wait_until(lambda: tb.model.armed is None, 5000, "first switch")
    await tb.check_deferred()
    switches = []
    bank = 1
    for index in range(COMMITS):
        kind = KINDS[index % len(KINDS)]
        target = None
        if kind == "ahead":
            target = (feed.seq + LEAD_DATAGRAMS * MESSAGES + tb.rng.randint(0, MESSAGES)) & MASK
        elif kind == "behind":
            target = (feed.seq - tb.rng.randint(1, 1 << 20)) & MASK
        elif kind == "wrap":
            low = (-LEAD_DATAGRAMS * MESSAGES - tb.rng.randint(0, 40)) & MASK
            feed.seq = low
            await feed.wait_started(low)
            target = tb.rng.randint(0, 2 * MESSAGES)
        elif kind == "gap":
            target = (feed.seq + LEAD_DATAGRAMS * MESSAGES + tb.rng.randint(0, MESSAGES)) & MASK
            feed.skip = target
        # tags repeat every 256 commands, so a word left over from an earlier one must go
        tag = tb.next_tag()
        tb.statuses.pop(tag, None)
        rung = tb.cycle
        await tb.doorbell(host.mdl_commit(tag, bank, target, force=False))
        taken = tb.cycle
        status = await tb.wait_status(tag)
        assert (status.op, status.code) == (p.OFG_OP_MDL_COMMIT, p.OFG_ST_OK), \
            f"commit {index} ({kind}): op {status.op} code {status.code:#04x}"
        switches.append((kind, target, rung, taken, index + 2))
        bank ^= 1
    await feed.stop()
    await tb.drain()
    after = await read_counters(tb, [6, 16, p.OFG_STAT_EPOCH])

    # epochs in message order and the switch points
    triggered = [message for message in board.order if message.key in board.epochs]
    previous = 0
    for message in triggered:
        assert message.epoch >= previous, f"epoch steps back at seq {message.seq:#x}"
        previous = message.epoch
    first_of = {}
    for position, message in enumerate(triggered):
        first_of.setdefault(message.epoch, position)
    for kind, target, rung, taken, epoch in switches:
        if epoch not in first_of:
            continue
        position = first_of[epoch]
        message = triggered[position]
        earlier = triggered[position - 1] if position else None
        if kind in ("ahead", "wrap", "gap"):
            assert serial_reached(message.seq, target), \
                f"{kind} switch to epoch {epoch} at seq {message.seq:#x}, target {target:#x}"
            assert earlier is None or not serial_reached(earlier.seq, target), \
                f"{kind} switch to epoch {epoch} late: seq {earlier.seq:#x} reached {target:#x}"
        else:
            assert message_start(board, message) + START_SLACK >= rung, \
                f"{kind} switch to epoch {epoch} at a message that started before the doorbell"
            assert earlier is None or message_start(board, earlier) <= taken + TAKE_SLACK, \
                f"{kind} switch to epoch {epoch} later than the command could be taken"

    # datagrams are admitted whole or dropped whole, and nothing is lost
    frames = {}
    for message in board.order:
        frames.setdefault(message.key[0], []).append(message.key in board.triggers)
    partial = [stamp for stamp, seen in frames.items() if any(seen) and not all(seen)]
    dropped = sum(1 for seen in frames.values() if not any(seen))
    admission = (after[6] - before[6]) & MASK
    tb.log.info("%d commits, %d messages, %d triggers, %d datagrams dropped by admission, "
                "epoch counter +%d", COMMITS, len(board.order), len(board.triggers), admission,
                (after[p.OFG_STAT_EPOCH] - before[p.OFG_STAT_EPOCH]) & MASK)
    assert not partial, f"{len(partial)} datagrams with messages missing their trigger"
    assert dropped == admission, f"{dropped} datagrams without triggers, {admission} dropped"
    assert (after[p.OFG_STAT_EPOCH] - before[p.OFG_STAT_EPOCH]) & MASK == COMMITS + 1
    assert len(first_of) >= COMMITS, f"only {len(first_of)} epochs carried triggers"
    tb.count_check = False
    await tb.finish()
