# ============================================================================
# test_ist_move.py
# Key map moves under traffic through the host port
# ============================================================================

import copy
import logging
import random

import cocotb
from cocotb.triggers import ClockCycles

from ofgmodel import host
from ofgmodel import params as p
from ofgmodel.instruments import (MAP, Crowding, InstrumentMap, MapEdit, hash0, hash1, key_for,
                                  pair_keys, partners)
from ofgmodel.profiles import all_buy_profile
from ofgtb import Testbench
from tbx_host import first_switch, open_groups
from tbx_replay import FrameLog
from test_log import LogHost, check_records

FULL_SEED = 8776
TRAFFIC_KEYS = 16
BATCH = 12
UNMAPPED = [0x0DEA_0000 + index for index in range(4)]
LOG_BASE = 0x7_2000_0000
LOG_SIZE = 1024
LINE_DATAGRAMS = 4
PER_DATAGRAM = 40
REPLAY_PER_DATAGRAM = 20
WORD = 4


def little(value):
    return int(value).to_bytes(WORD, "little")


class MapCommand:
    def __init__(self, op, key, slot=0, group=0, enable=True, reset_state=False):
        self.op = op
        self.key = key
        self.slot = slot
        self.group = group
        self.enable = enable
        self.reset_state = reset_state

    @property
    def opcode(self):
        return p.OFG_OP_INST_MAP if self.op == MAP else p.OFG_OP_INST_UNMAP

    def words(self, tag):
        if self.op == MAP:
            return host.inst_map(tag, self.key, self.slot, self.group, self.enable,
                                 self.reset_state)
        return host.inst_unmap(tag, self.key)

    def apply(self, table):
        if self.op == MAP:
            return table.edit_map(self.key, self.slot, self.group, self.enable, self.reset_state)
        return MapEdit(table.unmap(self.key))

    def __repr__(self):
        return f"{self.op} {self.key:#010x} slot {self.slot}"


# ----------------------------------------------------------------------------
# Doorbells rung back to back
# ----------------------------------------------------------------------------
async def ring_all(tb, commands):
    """Stage and ring every command without waiting, the model applied in ring order.

    Writes are queued on the AXI4-Lite master, which keeps their order, so a
    batch reaches the command queue in one burst of register traffic.
    """
    for index in range(3, host.DESCRIPTOR_WORDS):
        tb.axil.init_write(p.OFG_REG_DESC0 + WORD * index, little(0))
    events = []
    expected = []
    for command in commands:
        tag = tb.next_tag()
        for index, word in enumerate(command.words(tag)[:3]):
            tb.axil.init_write(p.OFG_REG_DESC0 + WORD * index, little(word))
        events.append(tb.axil.init_write(p.OFG_REG_DOORBELL, little(1)))
        expected.append((tag, command, command.apply(tb.model.map)))
    for (tag, _command, _want), event in zip(expected, events):
        await event.wait()
        if int(event.data.resp) != 0:
            tb.board.error(f"doorbell of tag {tag} refused (bresp {int(event.data.resp)})")
    return expected


async def check_statuses(tb, expected):
    for tag, command, want in expected:
        status = await tb.wait_status(tag)
        seen = (status.op, status.code, status.detail)
        if seen != (command.opcode, want.code, want.detail):
            tb.board.error(f"{command!r}: status (op, code, detail) {seen}, expected "
                           f"{(command.opcode, want.code, want.detail)}")


async def run_edits(tb, commands):
    """Commands in batches that the credits always accept, every status checked."""
    results = []
    for start in range(0, len(commands), BATCH):
        expected = await ring_all(tb, commands[start:start + BATCH])
        await check_statuses(tb, expected)
        results += [want for _tag, _command, want in expected]
    return results


def shaping(crowding):
    return [MapCommand(op, key, slot, slot & 63, reset_state=True)
            for op, key, slot in crowding.edits]


def mapped_keys(table):
    return [entry[0] for way in table.ways for bucket in way for entry in bucket if entry]


async def unmap_all(tb):
    await run_edits(tb, [MapCommand("unmap", key) for key in mapped_keys(tb.model.map)])


async def engine_open(tb, profile):
    """Profile loaded and committed at the next message, every group open."""
    await tb.load(0, profile)
    await open_groups(tb, range(64))
    await tb.commit(0)


def line_datagrams(tb, profile, seq, keys, count=LINE_DATAGRAMS, per=PER_DATAGRAM):
    """Datagrams queued at once, so they leave back to back."""
    for _ in range(count):
        tb.send(tb.datagram(seq, tb.bodies(profile, [tb.rng.choice(keys) for _ in range(per)])))
        seq += per
    return seq


async def quiet_window(tb, edit, action):
    """Run action with the live scoreboard muted, then find where edit landed.

    The live scoreboard expects the state before the edit, so its complaints
    inside the window are dropped and a replay of every cut judges the records.
    """
    errors_before = len(tb.board.errors)
    board_log = tb.board.log
    tb.board.log = logging.getLogger("cocotb.tb.move")
    tb.board.log.setLevel(logging.CRITICAL)
    log = FrameLog(tb)
    await action()
    await tb.drain()
    cuts, total, first_errors = log.consistent_cuts(edit)
    del tb.board.errors[errors_before:]
    tb.board.log = board_log
    assert cuts, "no single point in the message stream explains the records, first " \
                 f"mismatch with the edit ahead of every message: {first_errors[:2]}"
    log.adopt(cuts[0], edit)
    return cuts, total


# ============================================================================
# 4,096 random keys mapped while datagrams run
# ============================================================================
@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_full_set_under_traffic(dut):
    tb = Testbench(dut, seed=1801, watchdog=400_000)
    await tb.start()
    profile = all_buy_profile(3, seed=1801)
    keys = random.Random(FULL_SEED).sample(range(1 << 32), 4096)
    commands = [MapCommand(MAP, key, slot, slot & 63, reset_state=True)
                for slot, key in enumerate(keys)]
    scratch = InstrumentMap()
    moves = [command.apply(scratch).move for command in commands]
    moved = [move.resident for move in moves if move is not None]
    new_keys = [keys[index] for index, move in enumerate(moves) if move is not None]
    tb.log.info("seed %d: moves of %s for %s", FULL_SEED, [hex(key) for key in moved],
                [hex(key) for key in new_keys])
    assert len(moved) == 2

    await engine_open(tb, profile)
    await run_edits(tb, commands[:TRAFFIC_KEYS])
    await first_switch(tb, profile, keys[:TRAFFIC_KEYS])

    # Traffic carries only keys whose edits have returned, so no message races
    # its own key's insert, and the residents that later move are always among
    # them once mapped.
    settled = list(keys[:TRAFFIC_KEYS])
    running = [True]

    async def traffic(seq):
        while running[0]:
            pool = settled[-64:] + [key for key in moved if key in settled]
            chosen = [tb.rng.choice(pool) for _ in range(10)] + [tb.rng.choice(UNMAPPED)]
            tb.send(tb.datagram(seq, tb.bodies(profile, chosen)))
            seq += len(chosen)
            await tb.traffic_idle(600)

    sender = cocotb.start_soon(traffic(0x1000))
    for start in range(TRAFFIC_KEYS, len(commands), BATCH):
        batch = commands[start:start + BATCH]
        await check_statuses(tb, await ring_all(tb, batch))
        settled += [command.key for command in batch]
    running[0] = False
    await sender
    await tb.drain()

    # every key that moved or made room, looked up after the set is in
    tb.send(tb.datagram(0x9000, tb.bodies(profile, moved + new_keys + keys[-8:] + UNMAPPED)))
    await tb.drain()
    assert [tb.model.map.lookup(key) for key in keys] == list(range(len(keys)))
    await tb.finish()


# ============================================================================
# The moving key and the new key in traffic while a move runs
# ============================================================================
@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_moving_key_at_line_rate(dut):
    tb = Testbench(dut, seed=1802, watchdog=300_000)
    await tb.start()
    profile = all_buy_profile(3, seed=1802)
    await engine_open(tb, profile)
    log_host = LogHost(tb, LOG_BASE, LOG_SIZE)
    await log_host.start()
    following = [True]
    follower = cocotb.start_soon(log_host.follow(lambda: not following[0]))
    seq = 0x100

    # the moving key and its neighbours, the new key kept out of the traffic
    crowding = Crowding(0x0042_D2F4, {1: (2,)}, seed=1802)
    await run_edits(tb, shaping(crowding))
    await first_switch(tb, profile, crowding.keys())
    resident, slot, _other = crowding.residents[1]
    target = crowding.target
    assert tb.model.map.plan_move(target).resident == resident
    frames = len(tb.frame_results)
    seq = line_datagrams(tb, profile, seq, [resident, resident, crowding.keys()[0]])
    await tb.wait_until(lambda: len(tb.frame_results) > frames, 20000, "first datagram")
    await ClockCycles(dut.clk, 30)
    expected = await ring_all(tb, [MapCommand(MAP, target, 2001, 17, reset_state=True)])
    assert expected[0][2].move.resident == resident
    await check_statuses(tb, expected)
    await tb.drain()
    assert tb.model.map.lookup(resident) == slot

    # a second crowd, with the new key itself in the traffic
    await unmap_all(tb)
    crowding = Crowding(0x0043_D2F4, {6: (0, 1)}, seed=1803)
    await run_edits(tb, shaping(crowding))
    resident, slot, _other = crowding.residents[6]
    target = crowding.target
    command = MapCommand(MAP, target, 2002, 18, reset_state=True)

    async def action():
        nonlocal seq
        scratch = copy.deepcopy(tb.model.map)
        want = command.apply(scratch)
        assert want.move.resident == resident
        tag = tb.next_tag()
        frames = len(tb.frame_results)
        seq = line_datagrams(tb, profile, seq, [resident, target, crowding.keys()[7]],
                             per=REPLAY_PER_DATAGRAM)
        await tb.wait_until(lambda: len(tb.frame_results) > frames, 20000, "first datagram")
        await ClockCycles(dut.clk, 10)
        response = await tb.doorbell(command.words(tag))
        assert response == 0, "doorbell refused"
        status = await tb.wait_status(tag)
        seen = (status.op, status.code, status.detail)
        assert seen == (command.opcode, want.code, want.detail), f"status {seen}"

    cuts, total = await quiet_window(tb, lambda engine: command.apply(engine.map), action)
    tb.log.info("move of %#x for %#x: consistent before message %s of %d", resident, target,
                cuts[:4], total)
    assert 0 < cuts[0] < total, f"move outside the traffic (cut {cuts[0]} of {total})"
    assert tb.model.map.lookup(target) == 2002 and tb.model.map.lookup(resident) == slot

    following[0] = False
    await follower
    check_records(tb, log_host, tb.board.order[log_host.first:])
    await tb.finish()


# ============================================================================
# Map, unmap and a second map of the same buckets queued behind a move
# ============================================================================
@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_edits_queued_behind_move(dut):
    tb = Testbench(dut, seed=1804, watchdog=300_000)
    await tb.start()
    profile = all_buy_profile(3, seed=1804)
    await engine_open(tb, profile)
    log_host = LogHost(tb, LOG_BASE, LOG_SIZE)
    await log_host.start()
    following = [True]
    follower = cocotb.start_soon(log_host.follow(lambda: not following[0]))

    crowding = Crowding(0x0044_D2F4, {2: (3,)}, seed=1804)
    await run_edits(tb, shaping(crowding))
    await first_switch(tb, profile, crowding.keys())
    table = tb.model.map
    resident, slot, other = crowding.residents[2]
    target = crowding.target
    assert table.used(*other) == 3

    # a way-0 bucket full of keys that can move, paired with the bucket the
    # move fills, so a key of that pair would take the move's entry
    rng = random.Random(1804)
    bucket = rng.choice([b for b in partners(other[1], 1) if table.used(0, b) == 0])
    blockers = pair_keys(bucket, rng.choice([b for b in partners(bucket, 0)
                                             if table.used(1, b) == 0]), 8, rng)
    await run_edits(tb, [MapCommand(MAP, key, 3000 + index, 1) for index, key in
                         enumerate(blockers)])
    await run_edits(tb, [MapCommand("unmap", key) for key in blockers
                         if table.placement(key)[0] == 1])
    crowder = key_for(bucket, other[1])
    assert copy.deepcopy(table).edit_map(crowder, 1, 0, True, False).detail == 1
    second = pair_keys(hash0(target), hash1(target), 2, rng)[1]

    # traffic on every key the queued edits leave found with the same slot
    steady = [key for key in mapped_keys(table) if key != resident]
    frames = len(tb.frame_results)
    seq = line_datagrams(tb, profile, 0x100, steady)
    await tb.wait_until(lambda: len(tb.frame_results) > frames, 20000, "first datagram")
    commands = [
        MapCommand(MAP, target, 3100, 10, reset_state=True),
        MapCommand(MAP, crowder, 3101, 11, reset_state=True),
        MapCommand("unmap", resident),
        MapCommand(MAP, second, 3102, 12, reset_state=True),
        MapCommand(MAP, resident, slot, 13),
    ]
    expected = await ring_all(tb, commands)
    await check_statuses(tb, expected)
    tb.log.info("queued behind the move: %s", [(repr(command), hex(want.code), want.detail)
                                                for _tag, command, want in expected])
    assert expected[0][2].move.resident == resident
    await tb.drain()

    # every key once more, found where the model holds it
    keys = mapped_keys(table) + [target, crowder, second, resident] + UNMAPPED
    for start in range(0, len(keys), PER_DATAGRAM):
        tb.send(tb.datagram(seq, tb.bodies(profile, keys[start:start + PER_DATAGRAM])))
        seq += PER_DATAGRAM
    await tb.drain()
    following[0] = False
    await follower
    check_records(tb, log_host, tb.board.order[log_host.first:])
    await tb.finish()
