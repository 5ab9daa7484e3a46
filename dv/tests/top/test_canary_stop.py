# ============================================================================
# test_canary_stop.py
# Urgent commands stopping a running canary
# ============================================================================

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from ofgmodel import params as p
from ofgmodel.canary import VECTOR_BYTES, passing_vectors, spoil
from ofgmodel.ensemble import random_ensemble
from ofgmodel.image import build_image
from ofgmodel.profiles import all_buy_profile
from ofgmodel.vectors import canary_rows
from ofgtb import Testbench
from tbx_host import (Ports, SlowReads, bank_flags, canary_command, check_accounting,
                      check_canary_registers, commit_command, descriptor, engine_light,
                      expect_written, first_switch, load_command, post, rollback_command, stage)
from tbx_profiles import with_ensemble

KEYS = [0x00E4_0000 + index for index in range(6)]
MASK = 0xFFFF_FFFF
CANARY_RUNNING_BIT = 6
IMAGE_WINDOW = 0x20_0000
VERSION_WITH_STOP = 0x0002_0100

# Canary stop timing (Interface Specification, section 11.4). A canary's status
# word enters the status FIFO STATUS_OFFSET cycles after its last comparison,
# and an urgent command with no load ahead reaches mdl within STOP_BOUND cycles
# of its stop cycle.
STATUS_OFFSET = 3
STOP_BOUND = 137

# A cause is set at most four cycles after its event, and irq rises in the
# cycle after the cause, so a status word entering the FIFO in cycle e
# raises irq in one of the cycles e + 1 to e + 5.
IRQ_EARLIEST = 1
IRQ_LATEST = 5


# ----------------------------------------------------------------------------
# Setup and traffic
# ----------------------------------------------------------------------------
def family(shape, seed):
    """Three all-buy profiles with the same templates and different trees."""
    first = all_buy_profile(shape, seed=seed)
    features = sorted(first.ensemble.used_features())
    return (first, with_ensemble(first, random_ensemble(shape, seed + 1000, features)),
            with_ensemble(first, random_ensemble(shape, seed + 2000, features)))


async def serve(tb, seed, shape=2):
    """Bank 0 active with the first profile and no previous bank, the second
    profile loaded clean in bank 1."""
    version, _resp = await tb.read(p.OFG_REG_VERSION)
    assert version == VERSION_WITH_STOP, f"VERSION {version:#010x}"
    profiles = family(shape, seed)
    await engine_light(tb, profiles[0], KEYS)
    await first_switch(tb, profiles[0], KEYS)
    await tb.load(1, profiles[1])
    tb.model.take_written()
    return profiles


def vectors_for(tb, profile, count):
    return passing_vectors(profile, canary_rows(profile, tb.rng, count))


class Feed:
    """Datagrams queued back to back, so rx never idles long enough for a vector."""

    def __init__(self, tb, profile, seq, messages=12, keys=KEYS):
        self.tb = tb
        self.profile = profile
        self.seq = seq
        self.keys = list(keys)
        self.messages = messages
        self.running = True
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        tb = self.tb
        while self.running:
            if tb.xgmii.count() < 2:
                keys = [tb.rng.choice(self.keys) for _ in range(self.messages)]
                tb.send(tb.datagram(self.seq, tb.bodies(self.profile, keys)))
                self.seq = (self.seq + self.messages) & MASK
            await RisingEdge(tb.dut.clk)

    async def stop(self):
        self.running = False
        await self.task
        await self.tb.drain(100)


async def datagram(tb, profile, seq, count=6):
    keys = [tb.rng.choice(KEYS) for _ in range(count)]
    tb.send(tb.datagram(seq, tb.bodies(profile, keys)))
    await tb.drain(100)
    return (seq + count) & MASK


async def canary_running(tb, bank):
    word, _resp = await tb.read(p.OFG_REG_BANKS)
    return (word >> (8 * bank + CANARY_RUNNING_BIT)) & 1


async def wait_running(tb, bank, cycles=20000):
    for _ in range(cycles // 16):
        if await canary_running(tb, bank):
            return
        await ClockCycles(tb.dut.clk, 8)
    raise AssertionError(f"no canary running on bank {bank} within {cycles} cycles")


async def await_seen(tb, tag, cycles=30000):
    """Polls until the status word of tag has been read, leaving it unchecked."""
    for _ in range(cycles // 8):
        if tag in tb.statuses:
            return tb.statuses[tag]
        await tb.poll_status()
        if tag in tb.statuses:
            return tb.statuses[tag]
        await ClockCycles(tb.dut.clk, 4)
    raise AssertionError(f"no status for command tag {tag}")


async def status_timed(tb, tag, cycles=30000):
    """Reads STATUS back to back until tag's word comes; returns the cycle
    that read returned and the longest read seen."""
    longest = 0
    start = tb.cycle
    while tag not in tb.statuses:
        if tb.cycle - start > cycles:
            raise AssertionError(f"no status for command tag {tag}")
        begin = tb.cycle
        await tb.poll_status()
        longest = max(longest, tb.cycle - begin)
    return tb.cycle, longest


async def status_count(tb):
    count, _resp = await tb.read(p.OFG_REG_STATUS_CNT)
    return count


def epochs_after(tb, seq):
    return sorted({(message.bank, message.epoch) for message in tb.board.order
                   if ((message.seq - seq) & MASK) < (1 << 31)})


async def wait_drained(tb, bank, cycles=5000):
    for _ in range(cycles // 16):
        if not (await bank_flags(tb, bank)).draining:
            return
        await ClockCycles(tb.dut.clk, 8)
    raise AssertionError(f"bank {bank} still draining after {cycles} cycles")


def beat_cycle(ports, index):
    return ports.beats[index][0]


def check_reads_after(tb, ports, later, what):
    """Every beat of the reads ahead of the first read in later returned before it."""
    order = sorted(ports.reads)
    owed = 0
    first_later = None
    for cycle, address, length in order:
        if later[0] <= address < later[1]:
            first_later = cycle
            break
        owed += length
    if first_later is None:
        tb.board.error(f"{what}: no read seen")
        return
    if owed and beat_cycle(ports, owed - 1) >= first_later:
        tb.board.error(f"{what}: first read at cycle {first_later}, beat {owed - 1} of the "
                       f"reads before it returned at cycle {beat_cycle(ports, owed - 1)}")


async def finish(tb):
    await check_accounting(tb)
    await tb.check_engine()
    await tb.finish()


# ============================================================================
# Load, canary, commit and a rollback queued under line-rate traffic
# ============================================================================
@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_rollback_stops_canary_under_traffic(dut):
    """The canary on bank 1 makes no progress under traffic, with the commit
    waiting behind it. The rollback stops it: the canary answers STOPPED with
    no vector compared, the commit finds the flag clear (NO_CANARY), and the
    rollback, whose load ahead left no previous bank, is answered NO_PREVIOUS
    within the stop bound. Traffic stays on bank 0 throughout."""
    tb = Testbench(dut, seed=1801, watchdog=400_000)
    await tb.start()
    ports = Ports(tb)
    first, _second, third = await serve(tb, 1801)
    feed = Feed(tb, first, 0x1000)
    await ClockCycles(dut.clk, 200)
    seq = feed.seq

    image, _placement = build_image(third)
    await post(tb, load_command(tb, 1, image), ports=ports)
    canary = canary_command(tb, 1, vectors_for(tb, third, 4))
    await post(tb, canary, ports=ports)
    await post(tb, commit_command(tb, 1, force=False), ports=ports)
    await expect_written(tb)
    await wait_running(tb, 1)
    await ClockCycles(dut.clk, 600)
    assert await status_count(tb) == 0, "status word while the canary is held by traffic"
    checked, _resp = await tb.read(p.OFG_REG_CANARY_CHECKED)
    assert checked & 0xFFFF == 0, f"CANARY_CHECKED {checked} under line-rate traffic"

    rollback = rollback_command(tb)
    stop = await post(tb, rollback, compared=0, ports=ports) + 1
    arrived, longest = await status_timed(tb, rollback.tag)
    await expect_written(tb)
    tb.log.info("rollback status read %d cycles after the stop cycle (reads take up to %d)",
                arrived - stop, longest)

    # a message start may cost each of the two commands ahead one cycle, and
    # the word can enter just after a read has sampled the FIFO
    if arrived - stop > STOP_BOUND + 2 + 2 * longest:
        tb.board.error(f"rollback status read {arrived - stop} cycles after the stop cycle, "
                       f"bound {STOP_BOUND}, two message starts and two reads of {longest}")
    await check_canary_registers(tb, 1)

    await ClockCycles(dut.clk, 400)
    await feed.stop()
    assert epochs_after(tb, seq) == [(0, 1)], f"banks and epochs {epochs_after(tb, seq)}"
    await finish(tb)


# ============================================================================
# Forced commit of the canary's bank with slow reads in flight
# ============================================================================
@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_forced_commit_with_reads_in_flight(dut):
    """Host memory holds every vector read for 400 cycles. A forced commit of
    the canary's own bank stops the canary before any vector returns: no
    further read is issued, the late beats are taken and dropped, and the
    canary answers STOPPED with no vector compared. After the switch, a load
    into the drained bank must pass its CRC, and a canary on it must pass."""
    tb = Testbench(dut, seed=1802, watchdog=500_000)
    await tb.start()
    ports = Ports(tb)
    first, second, third = await serve(tb, 1802)

    vectors = vectors_for(tb, second, 6)
    canary = canary_command(tb, 1, vectors, slot=1)
    window = (canary.source, canary.source + VECTOR_BYTES * len(vectors))
    slow = SlowReads(tb, *window, delay=400)
    await post(tb, canary, ports=ports)
    await tb.wait_until(lambda: ports.reads_in(*window), 3000, "first vector read")
    await ClockCycles(dut.clk, 30)
    owed = ports.beats_owed()
    assert owed > 0, "no vector beat outstanding at the stop"

    stop = await post(tb, commit_command(tb, 1, force=True), compared=0, ports=ports) + 1
    await expect_written(tb)
    late = [read for read in ports.reads_in(*window) if read[0] > stop]
    if late:
        tb.board.error(f"vector reads issued after the stop cycle {stop}: {late}")
    if ports.beats_owed():
        tb.board.error(f"{ports.beats_owed()} beats still owed when the canary answered")
    await check_canary_registers(tb, 1)
    tb.log.info("stop with %d beats owed, %d slow bursts, canary reads %d", owed, slow.hits,
                len(ports.reads_in(*window)))
    slow.remove()

    # switch to bank 1, then reload bank 0 once it has drained
    seq = await datagram(tb, first, 0x2000)
    await expect_written(tb)
    await tb.check_engine()
    await wait_drained(tb, 0)
    image, _placement = build_image(third)
    load = load_command(tb, 0, image)
    await post(tb, load, ports=ports)
    await expect_written(tb)
    check_reads_after(tb, ports, (load.source, load.source + IMAGE_WINDOW),
                      "load after the stopped canary")

    third_vectors = vectors_for(tb, third, 5)
    after = canary_command(tb, 0, third_vectors, slot=2)
    await post(tb, after, ports=ports)
    tb.model.canary_ends()
    await expect_written(tb)
    await check_canary_registers(tb, 0)

    # bank 0 back on line without force, scored with the reloaded profile
    await post(tb, commit_command(tb, 0, force=False), ports=ports)
    await ClockCycles(dut.clk, 64)
    seq = await datagram(tb, second, seq, 8)
    await expect_written(tb)
    assert epochs_after(tb, seq - 8) == [(0, 3)], f"after the commit {epochs_after(tb, seq - 8)}"
    await finish(tb)


# ============================================================================
# Commit without force behind a canary that passes
# ============================================================================
@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_commit_waits_behind_passing_canary(dut):
    """With no urgent command queued, the commit rung right behind the canary
    waits for it through bursts of traffic and is then accepted."""
    tb = Testbench(dut, seed=1803, watchdog=300_000)
    await tb.start()
    ports = Ports(tb)
    first, second, _third = await serve(tb, 1803)

    canary = canary_command(tb, 1, vectors_for(tb, second, 6))
    await post(tb, canary, ports=ports)
    commit = commit_command(tb, 1, force=False)
    await post(tb, commit, ports=ports)
    seq = 0x3000
    for _ in range(3):
        tb.send(tb.datagram(seq, tb.bodies(first, [tb.rng.choice(KEYS) for _ in range(4)])))
        seq += 4
        await ClockCycles(dut.clk, 30)
    await tb.traffic_idle(20)
    await await_seen(tb, canary.tag)
    tb.model.canary_ends()
    await ClockCycles(dut.clk, 64)
    assert commit.tag not in tb.statuses, "commit answered before its switch"
    await tb.check_engine()
    await expect_written(tb)
    await check_canary_registers(tb, 1)

    seq = await datagram(tb, second, seq, 6)
    await expect_written(tb)
    assert epochs_after(tb, seq - 6) == [(1, 2)], f"after the commit {epochs_after(tb, seq - 6)}"
    await finish(tb)


# ============================================================================
# Stop one cycle before, at and after the last comparison
# ============================================================================
COUNT = 6


async def ring_plain(tb, ports, command, at=None):
    """Doorbell that the model does not see; returns the cycle BVALID rose."""
    await stage(tb, descriptor(command))
    if at is not None:
        while tb.cycle < at - ports.write_latency:
            await RisingEdge(tb.dut.clk)
    begin = tb.cycle
    response = await tb.write(p.OFG_REG_DOORBELL, 1)
    tb.rung.append((command.tag, command.op, response))
    ports.write_latency = ports.bvalid_rises[-1] - begin
    return ports.bvalid_rises[-1]


async def timed_canary(tb, ports, vectors, stop=None, compared=None, model=True):
    """One canary on bank 1, with a rollback staged behind it and rung so
    that its stop cycle is stop cycles after the canary's BVALID (not rung
    when stop is None). Returns the canary's BVALID cycle, the first irq rise
    after it, the stop cycle and the canary's status word."""
    await tb.write(p.OFG_REG_IRQ_STATUS, 1 << p.OFG_IRQ_CANARY)
    await ClockCycles(tb.dut.clk, 200)
    rises = len(ports.irq_rises)
    canary = canary_command(tb, 1, vectors)
    rollback = rollback_command(tb)
    if model:
        rung = await post(tb, canary, ports=ports)
    else:
        rung = await ring_plain(tb, ports, canary)
    stopped_at = None
    if stop is None:
        await stage(tb, descriptor(rollback))
        if model:
            tb.model.canary_ends()
    elif model:
        stopped_at = await post(tb, rollback, compared=compared, at=rung + stop - 1,
                                ports=ports) + 1
    else:
        stopped_at = await ring_plain(tb, ports, rollback, at=rung + stop - 1) + 1
    status = await await_seen(tb, canary.tag)
    if not model:
        tb.statuses.pop(canary.tag)
        if stop is not None:
            await await_seen(tb, rollback.tag)
            tb.statuses.pop(rollback.tag)
    await ClockCycles(tb.dut.clk, 20)
    irq = ports.irq_rises[rises] if len(ports.irq_rises) > rises else None
    stopped_at = None if stopped_at is None else stopped_at - rung
    if stop is not None and stopped_at != stop:
        tb.board.error(f"stop cycle at doorbell + {stopped_at}, wanted {stop}")
    return rung, irq, stopped_at, status


async def last_comparison(tb, ports, vectors):
    """Cycle of the canary's last comparison, counted from its BVALID.

    The unstopped run fixes it to a window of five cycles through irq, and a
    sweep of the stop over the window, one cycle either side, finds the one
    flip from STOPPED to the kept result. The sweep runs are not posted to the
    model, and their words are checked for the two outcomes only.
    """
    await tb.write(p.OFG_REG_IRQ_MASK, 1 << p.OFG_IRQ_CANARY)
    rung, irq, _stop, _status = await timed_canary(tb, ports, vectors)
    await expect_written(tb)
    assert irq is not None, "no irq for the canary status word"
    lead = irq - rung
    earliest = lead - IRQ_LATEST - STATUS_OFFSET
    latest = lead - IRQ_EARLIEST - STATUS_OFFSET
    tb.log.info("unstopped canary: irq at doorbell + %d, last comparison from %d to %d",
                lead, earliest, latest)

    results = []
    for stop in range(earliest - 1, latest + 2):
        _rung, _irq, seen, status = await timed_canary(tb, ports, vectors, stop, model=False)
        kept = (status.code, status.detail) == (p.OFG_ST_OK, 0)
        stopped = (status.code, status.detail) == (p.OFG_ST_STOPPED, len(vectors) - 1)
        tb.log.info("stop at doorbell + %s: code %#04x detail %d", seen, status.code,
                    status.detail)
        if not (kept or stopped):
            tb.board.error(f"stop at doorbell + {seen}: code {status.code:#04x} detail "
                           f"{status.detail}, expected OK or STOPPED with {len(vectors) - 1}")
        results.append((stop, kept))
    await tb.write(p.OFG_REG_IRQ_MASK, 0)
    flips = [index for index in range(1, len(results))
             if results[index][1] != results[index - 1][1]]
    assert len(flips) == 1 and results[flips[0]][1], f"stop results over the window {results}"
    return results[flips[0]][0]


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_stop_at_last_comparison(dut):
    """With c the last comparison found by the sweep, a stop at c - 1 ends
    STOPPED with five of six vectors compared and the flag clear, and stops
    at c and c + 1 keep the pass. Each canary writes exactly one word."""
    tb = Testbench(dut, seed=1804, watchdog=900_000)
    await tb.start()
    ports = Ports(tb)
    _first, second, _third = await serve(tb, 1804)
    vectors = vectors_for(tb, second, COUNT)
    last = await last_comparison(tb, ports, vectors)

    for delta, compared in ((-1, COUNT - 1), (0, COUNT), (1, COUNT)):
        await timed_canary(tb, ports, vectors, last + delta, compared)
        await expect_written(tb)
        await check_canary_registers(tb, 1)
    await finish(tb)


# ============================================================================
# Refused rollback during a canary
# ============================================================================
@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_refused_rollback_stops_canary(dut):
    """First with no previous bank at all, then with an intact previous bank
    that a load queued ahead of the rollback overwrites: both rollbacks are
    refused with NO_PREVIOUS, and both stop the canary held by traffic."""
    tb = Testbench(dut, seed=1805, watchdog=500_000)
    await tb.start()
    ports = Ports(tb)
    first, second, third = await serve(tb, 1805)

    feed = Feed(tb, first, 0x4000)
    await ClockCycles(dut.clk, 200)
    await post(tb, canary_command(tb, 1, vectors_for(tb, second, 4)), ports=ports)
    await wait_running(tb, 1)
    await ClockCycles(dut.clk, 300)
    await post(tb, rollback_command(tb), compared=0, ports=ports)
    await expect_written(tb)
    await check_canary_registers(tb, 1)
    await feed.stop()

    # bank 1 on line by force, bank 0 becomes the intact previous bank
    await post(tb, commit_command(tb, 1, force=True), ports=ports)
    await ClockCycles(dut.clk, 64)
    seq = await datagram(tb, first, feed.seq)
    await expect_written(tb)
    assert (await bank_flags(tb, 0)).intact, "bank 0 not the intact previous bank"
    await wait_drained(tb, 0)

    feed = Feed(tb, second, seq)
    await ClockCycles(dut.clk, 200)
    await post(tb, canary_command(tb, 0, vectors_for(tb, first, 4), slot=1), ports=ports)
    image, _placement = build_image(third)
    await post(tb, load_command(tb, 0, image), ports=ports)
    await wait_running(tb, 0)
    await ClockCycles(dut.clk, 300)
    await post(tb, rollback_command(tb), compared=0, ports=ports)
    await expect_written(tb)
    await check_canary_registers(tb, 0)
    await feed.stop()
    assert not (await bank_flags(tb, 0)).intact
    await finish(tb)


# ============================================================================
# Canary behind an urgent command against one ahead of it
# ============================================================================
@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_canary_behind_and_ahead_of_urgent(dut):
    """Behind: a load, a rollback its load makes refused, and a canary, rung
    back to back; the canary runs once mdl has taken the rollback and
    passes. Ahead: under traffic a canary runs, a second waits behind it and a
    forced commit of the active bank (refused ACTIVE) is rung; the running
    canary stops and the waiting one ends at once, both STOPPED with no
    vector compared. A canary rung once traffic stops then passes."""
    tb = Testbench(dut, seed=1806, watchdog=500_000)
    await tb.start()
    ports = Ports(tb)
    first, second, third = await serve(tb, 1806)

    # rollback while bank 1 is the intact previous bank, reloaded ahead of it
    await post(tb, commit_command(tb, 1, force=True), ports=ports)
    await ClockCycles(dut.clk, 64)
    seq = await datagram(tb, second, 0x5000)
    await post(tb, commit_command(tb, 0, force=True), ports=ports)
    await ClockCycles(dut.clk, 64)
    seq = await datagram(tb, first, seq)
    await expect_written(tb)
    await wait_drained(tb, 1)
    assert (await bank_flags(tb, 1)).intact
    image, _placement = build_image(third)
    await post(tb, load_command(tb, 1, image), ports=ports)
    await post(tb, rollback_command(tb), ports=ports)
    behind = canary_command(tb, 1, vectors_for(tb, third, 4))
    await post(tb, behind, ports=ports)
    tb.model.canary_ends()
    await expect_written(tb)
    await check_canary_registers(tb, 1)

    feed = Feed(tb, first, seq)
    await ClockCycles(dut.clk, 200)
    await post(tb, canary_command(tb, 1, vectors_for(tb, third, 4), slot=1), ports=ports)
    await wait_running(tb, 1)
    await post(tb, canary_command(tb, 1, vectors_for(tb, third, 3), slot=2), ports=ports)
    await ClockCycles(dut.clk, 300)
    await post(tb, commit_command(tb, 0, force=True), compared=0, ports=ports)
    await expect_written(tb)
    await check_canary_registers(tb, 1)
    await feed.stop()

    await post(tb, canary_command(tb, 1, vectors_for(tb, third, 3), slot=3), ports=ports)
    tb.model.canary_ends()
    await expect_written(tb)
    await check_canary_registers(tb, 1)
    await finish(tb)


# ============================================================================
# Protocol model counterexamples
# ============================================================================
@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_stopped_reads_then_canary(dut):
    """A canary status written before its read had ended let the next canary
    take the old beats as its first vector. Here the stopped canary's reads
    are slow, a refused rollback stops it, and a canary with other vectors
    rung right behind the rollback must pass on its own data, with its first
    read issued after the last old beat."""
    tb = Testbench(dut, seed=1807, watchdog=500_000)
    await tb.start()
    ports = Ports(tb)
    _first, second, _third = await serve(tb, 1807)

    old = canary_command(tb, 1, spoil(vectors_for(tb, second, 6), 0, 5), slot=1)
    window = (old.source, old.source + VECTOR_BYTES * 6)
    slow = SlowReads(tb, *window, delay=300)
    await post(tb, old, ports=ports)
    await tb.wait_until(lambda: ports.reads_in(*window), 3000, "first vector read")
    await ClockCycles(dut.clk, 10)
    assert ports.beats_owed() > 0, "no vector beat outstanding at the stop"
    await post(tb, rollback_command(tb), compared=0, ports=ports)
    new = canary_command(tb, 1, vectors_for(tb, second, 4), slot=2)
    await post(tb, new, ports=ports)
    tb.model.canary_ends()
    await expect_written(tb)
    await check_canary_registers(tb, 1)
    check_reads_after(tb, ports, (new.source, new.source + VECTOR_BYTES * 4),
                      "canary after the stopped one")
    slow.remove()
    if ports.beats_owed():
        tb.board.error(f"{ports.beats_owed()} beats owed at the end")
    await finish(tb)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_stop_mid_vector_then_load(dut):
    """A canary status written at the stop, before its vector contexts had
    returned, let a load overwrite the bank a vector still used. The stop
    here falls six cycles ahead of the last comparison, with the last vector
    landing or in the evaluator, and a load of the canary's bank waits right
    behind the refused rollback. The load, a canary on the new image and traffic on it
    are checked against the model."""
    tb = Testbench(dut, seed=1808, watchdog=600_000)
    await tb.start()
    ports = Ports(tb)
    first, second, third = await serve(tb, 1808)
    vectors = vectors_for(tb, second, COUNT)
    last = await last_comparison(tb, ports, vectors)

    # the last vector is landing or in the evaluator, five compared
    canary = canary_command(tb, 1, vectors)
    rung = await post(tb, canary, ports=ports)
    await post(tb, rollback_command(tb), compared=COUNT - 1, at=rung + last - 7, ports=ports)
    image, _placement = build_image(third)
    await post(tb, load_command(tb, 1, image), ports=ports)
    await expect_written(tb)
    await check_canary_registers(tb, 1)

    await post(tb, canary_command(tb, 1, vectors_for(tb, third, 4), slot=1), ports=ports)
    tb.model.canary_ends()
    await expect_written(tb)
    await post(tb, commit_command(tb, 1, force=False), ports=ports)
    await ClockCycles(dut.clk, 64)
    seq = await datagram(tb, first, 0x6000, 8)
    await expect_written(tb)
    assert epochs_after(tb, seq - 8) == [(1, 2)], f"after the commit {epochs_after(tb, seq - 8)}"
    await finish(tb)
