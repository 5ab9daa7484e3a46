# ============================================================================
# ofgtb.py
# Top-level testbench for ofg_top
# ============================================================================

import logging
import os
import random
from dataclasses import dataclass

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, Timer
from cocotbext.axi import (AxiBus, AxiLiteBus, AxiLiteMaster, AxiRam, AxiStreamBus,
                           AxiStreamSink)
from cocotbext.eth import XgmiiFrame, XgmiiSource

from ofgmodel import host
from ofgmodel import params as p
from ofgmodel.engine import Engine
from ofgmodel.feed import build_body, build_payload
from ofgmodel.frames import PREAMBLE, RxConfig, udp_frame, with_fcs
from ofgmodel.image import build_image, image_crc
from ofgmodel.vectors import random_quote
from scoreboard import Record, Scoreboard

CLOCK_PS = 2560
TOD_BASE = (1 << 32) - 40_000
XGMII_START = 0xFB
XGMII_ERROR = 0xFE
UNKNOWN_TYPE = 0x7F
IMAGE_BASE = 0x4_8000_0000
IMAGE_STRIDE = 0x20_0000
HOST_MEMORY = 1 << 40
WATCHDOG_CYCLES = int(os.environ.get("OFG_WATCHDOG", "60000"))
DRAIN_LIMIT = 20_000
STATUS_BATCH = 12
STATS_NAMES = ("frames", "bad_fcs", "error_char", "length", "header", "filtered",
               "admit_drop", "admitted", "msg8", "msg9", "msg10", "msg11", "msg12",
               "msg13", "msg14", "msg15", "trigger_sent", "halted", "disabled",
               "no_group_token", "no_global_token", "output_busy", "table_full",
               "cancel_sent")
DRAIN_COUNTERS = (p.OFG_STAT_FRAME, p.OFG_STAT_ADMIT_DROP, p.OFG_STAT_ADMITTED,
                  p.OFG_STAT_FRAMED, p.OFG_STAT_MSG_STARTED, p.OFG_STAT_RETIRED,
                  p.OFG_STAT_LOG_WRITTEN, p.OFG_STAT_LOG_ERROR)


def tod_at(cycle):
    return TOD_BASE + cycle * CLOCK_PS // 1000


@dataclass
class FrameTiming:
    start_cycle: int
    lane: int
    tod: int
    end_cycle: int = 0


@dataclass
class PendingFrame:
    frame: bytes
    error_character: bool = False
    note: str = ""


class Testbench:
    def __init__(self, dut, seed=1, strict=True, watchdog=WATCHDOG_CYCLES):
        self.dut = dut
        self.log = logging.getLogger("cocotb.tb")
        self.rng = random.Random(seed)
        self.cycle = 0
        self.bvalid_seen = 0
        self.bvalid_rise = None
        self.tod = tod_at(0)
        self.tag = 0
        self.statuses = {}
        self.pending = []
        self.timings = {}
        self.records = []
        self.valid_since = None
        self.image_slot = 0
        self.frame_results = []
        self.count_check = True
        self.canary_expected = None
        self.status_log = []
        self.rung = []

        self.model = Engine(rx=RxConfig())
        self.board = Scoreboard(self.log, strict=strict)

        dut.rst_n.value = 1
        dut.clk.value = 0
        cocotb.start_soon(self._clock())
        dut.tod_ns.value = self.tod
        dut.xgmii_rxd.value = 0x0707070707070707
        dut.xgmii_rxc.value = 0xFF
        self.xgmii = XgmiiSource(dut.xgmii_rxd, dut.xgmii_rxc, dut.clk)
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst_n,
                                  reset_active_level=False)
        self.ram = AxiRam(AxiBus.from_prefix(dut, "m_axi"), dut.clk, dut.rst_n,
                          reset_active_level=False, size=HOST_MEMORY)
        self.sink = AxiStreamSink(AxiStreamBus.from_prefix(dut, "m_axis"), dut.clk, dut.rst_n,
                                  reset_active_level=False)
        for name in ("cocotb.tb.s_axil", "cocotb.tb.m_axi", "cocotb.tb.m_axis"):
            logging.getLogger(name).setLevel(logging.WARNING)
        self.xgmii.log.setLevel(logging.WARNING)
        self.axil.write_if.log.setLevel(logging.WARNING)
        self.axil.read_if.log.setLevel(logging.WARNING)
        self.sink.log.setLevel(logging.WARNING)
        self.ram.write_if.log.setLevel(logging.WARNING)
        self.ram.read_if.log.setLevel(logging.WARNING)

        self._monitor_task = cocotb.start_soon(self._monitor())
        self._watchdog_task = cocotb.start_soon(self._watchdog(watchdog))

    # ========================================================================
    # Clock, time of day and port monitors
    # ========================================================================
    async def _monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1

            control = int(dut.xgmii_rxc.value)
            data = int(dut.xgmii_rxd.value)
            for lane in (0, 4):
                if (control >> lane) & 1 and (data >> (8 * lane)) & 0xFF == XGMII_START:
                    self._frame_started(FrameTiming(self.cycle, lane, self.tod))

            valid = int(dut.m_axis_tvalid.value) if dut.m_axis_tvalid.value.is_resolvable else 0
            ready = int(dut.m_axis_tready.value) if dut.m_axis_tready.value.is_resolvable else 0
            if valid and self.valid_since is None:
                self.valid_since = self.cycle
            if valid and ready:
                record = Record.decode(int(dut.m_axis_tdata.value), self.valid_since, self.cycle)
                self.valid_since = None
                self.records.append(record)
                self._record_seen(record)

            # the halt acts from the first cycle of its doorbell's bvalid
            bvalid = int(dut.s_axil_bvalid.value) if dut.s_axil_bvalid.value.is_resolvable else 0
            if bvalid and not self.bvalid_seen:
                self.bvalid_rise = self.cycle
            self.bvalid_seen = bvalid

            self.tod = tod_at(self.cycle)
            dut.tod_ns.value = self.tod

    async def _clock(self):
        # rst_n is low before the first clock edge. In simulation the unit flops are
        # cleared at once only when the synchronized reset starts high, and one that
        # starts low reaches them at the first edge.
        await Timer(CLOCK_PS // 2, unit="ps")
        self.dut.rst_n.value = 0
        await Timer(CLOCK_PS // 2, unit="ps")
        await Clock(self.dut.clk, CLOCK_PS, unit="ps").start()

    async def _watchdog(self, cycles):
        await ClockCycles(self.dut.clk, cycles)
        raise AssertionError(f"watchdog: test still running after {cycles} cycles")

    async def wait_until(self, condition, cycles, what):
        for _ in range(cycles):
            if condition():
                return
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"{what} not seen within {cycles} cycles")

    def _frame_started(self, timing):
        if not self.pending:
            self.board.error(f"/S/ at cycle {timing.start_cycle} with no frame queued")
            return
        pending = self.pending.pop(0)
        wire_bytes = timing.lane + len(PREAMBLE) + len(pending.frame)
        timing.end_cycle = timing.start_cycle + wire_bytes // 8
        result = self.model.frame(pending.frame, timing.tod, pending.error_character)
        self.timings[timing.tod & ((1 << 39) - 1)] = timing
        self.board.add_frame(result, timing)
        self.frame_results.append(result)

    def _record_seen(self, record):
        self.log.debug("stream: %s", record)
        if record.kind == p.OFG_REC_TRIGGER:
            self._measure_latency(record)
        self.board.record(record)

    def _measure_latency(self, record):
        message = self.board.messages.get(record.key)
        timing = self.timings.get(record.stamp)
        if message is None or timing is None or message.needed_byte is None:
            return
        result, _timing = self.board.frames[record.stamp]
        frame_byte = len(PREAMBLE) + result.payload_at + message.body_at + message.needed_byte
        cycle = timing.start_cycle + (timing.lane + frame_byte) // 8
        self.board.latencies.append((record.valid_cycle - cycle, message))

    # ========================================================================
    # Reset
    # ========================================================================
    def forget(self):
        """Drop the expectations and observations that a reset of the block clears."""
        self.model.reset()
        self.board.reset()
        self.statuses.clear()
        self.status_log.clear()
        self.rung.clear()
        self.records.clear()
        self.valid_since = None

    async def reset(self, cycles=8):
        self.dut.rst_n.value = 0
        await ClockCycles(self.dut.clk, cycles)
        self.dut.rst_n.value = 1
        self.forget()
        await ClockCycles(self.dut.clk, 4)

    async def start(self):
        await self.reset()
        await self.configure()

    # ========================================================================
    # Registers and commands
    # ========================================================================
    async def write(self, address, value):
        response = await self.axil.write(address, int(value).to_bytes(4, "little"))
        return int(response.resp)

    async def read(self, address):
        response = await self.axil.read(address, 4)
        return int.from_bytes(response.data, "little"), int(response.resp)

    async def configure(self):
        rx = self.model.rx
        await self.write(p.OFG_REG_UDP_PORT, rx.udp_port)
        for index, group in enumerate(rx.groups):
            await self.write(p.OFG_REG_GROUP0 + 4 * index, host.ipv4_word(group))
        await self.write(p.OFG_REG_GROUP_EN, rx.group_enable)
        await self.write(p.OFG_REG_FEED, host.feed_register(self.model.feed))

    def next_tag(self):
        self.tag = (self.tag + 1) & 0xFF
        return self.tag

    async def doorbell(self, words):
        for index, word in enumerate(words):
            await self.write(p.OFG_REG_DESC0 + 4 * index, word)
        response = await self.write(p.OFG_REG_DOORBELL, 1)
        self.rung.append((words[0] >> p.OFG_CMD_TAG_LSB & 0xFF, words[0] & 0xFF, response))
        return response

    async def poll_status(self):
        word, _resp = await self.read(p.OFG_REG_STATUS)
        status = host.Status.decode(word)
        if status.valid:
            self.statuses[status.tag] = status
            self.status_log.append((self.cycle, status))
        return status

    async def wait_status(self, tag, cycles=12000):
        for _ in range(cycles // 16):
            if tag in self.statuses:
                return self.statuses.pop(tag)
            await self.poll_status()
            if tag in self.statuses:
                return self.statuses.pop(tag)
            await ClockCycles(self.dut.clk, 8)
        raise AssertionError(f"no status for command tag {tag}")

    async def command(self, words, expected, op, wait=True):
        tag = words[0] >> p.OFG_CMD_TAG_LSB & 0xFF
        response = await self.doorbell(words)
        if response != 0:
            self.board.error(f"doorbell of tag {tag} refused (bresp {response})")
        if not wait:
            return tag
        status = await self.wait_status(tag)
        if (status.op, status.code) != (op, expected):
            self.board.error(f"status of tag {tag}: op {status.op} code {status.code:#04x}, "
                             f"expected op {op} code {expected:#04x}")
        return status

    async def load(self, bank, profile=None, image=None, length=None, crc=None):
        if image is None:
            image, _placement = build_image(profile)
        length = len(image) if length is None else length
        crc = image_crc(image) if crc is None else crc
        address = IMAGE_BASE + IMAGE_STRIDE * self.image_slot
        self.image_slot = (self.image_slot + 1) % 8
        self.ram.write(address, image)
        expected = self.model.load(bank, image, length, crc)
        words = host.mdl_load(self.next_tag(), bank, address, length, crc)
        return await self.command(words, expected, p.OFG_OP_MDL_LOAD)

    async def commit(self, bank, at_seq=None, force=True, settle=64):
        tag = self.next_tag()
        expected = self.model.commit(bank, tag, at_seq, force)
        words = host.mdl_commit(tag, bank, at_seq, force)
        if expected is not None:
            await self.command(words, expected, p.OFG_OP_MDL_COMMIT)
        else:
            await self.command(words, None, p.OFG_OP_MDL_COMMIT, wait=False)
            await ClockCycles(self.dut.clk, settle)
        return tag

    async def rollback(self, settle=64):
        tag = self.next_tag()
        expected = self.model.rollback(tag)
        words = host.mdl_rollback(tag)
        if expected is not None:
            await self.command(words, expected, p.OFG_OP_MDL_ROLLBACK)
        else:
            await self.command(words, None, p.OFG_OP_MDL_ROLLBACK, wait=False)
            await ClockCycles(self.dut.clk, settle)
        return tag

    async def check_deferred(self):
        """Status words the model wrote at a switch or supersession."""
        for tag, code in self.model.take_deferred().items():
            status = await self.wait_status(tag)
            if status.op not in (p.OFG_OP_MDL_COMMIT, p.OFG_OP_MDL_ROLLBACK) or status.code != code:
                self.board.error(f"switch tag {tag}: op {status.op} code {status.code:#04x}, "
                                 f"expected code {code:#04x}")

    async def check_engine(self):
        """ENGINE register against the model: epoch, active bank, halt."""
        value, _resp = await self.read(p.OFG_REG_ENGINE)
        model = self.model
        expected = (int(model.halted), int(model.active is not None), model.active or 0,
                    int(model.armed is not None), model.epoch)
        seen = (value & 1, (value >> 1) & 1, (value >> 2) & 1, (value >> 3) & 1, value >> 16)
        if seen != expected:
            self.board.error(f"ENGINE {value:#010x}: (halted, valid, bank, armed, epoch) {seen}, "
                             f"expected {expected}")

    async def inst_map(self, key, slot, group, enable=True, reset_state=True):
        expected = self.model.inst_map(key, slot, group, enable, reset_state)
        words = host.inst_map(self.next_tag(), key, slot, group, enable, reset_state)
        status = await self.command(words, expected, p.OFG_OP_INST_MAP)
        placement = self.model.map.placement(key)
        if expected == p.OFG_ST_OK and status.detail & 1 != placement[0]:
            self.board.error(f"inst_map {key:#010x}: way {status.detail & 1}, expected "
                             f"{placement[0]}")
        return status

    async def inst_unmap(self, key):
        expected = self.model.inst_unmap(key)
        return await self.command(host.inst_unmap(self.next_tag(), key), expected,
                                  p.OFG_OP_INST_UNMAP)

    async def reg_set(self, index, sigma, num, den, wait=True):
        expected = self.model.reg_set(index, sigma, num, den)
        words = host.reg_set(self.next_tag(), index, sigma, num, den)
        return await self.command(words, expected, p.OFG_OP_REG_SET, wait=wait)

    async def open_regulators(self, indices=range(65)):
        """sigma 255 and rho 255/255 on these regulators (64 is the global one)."""
        indices = list(indices)
        tags = []
        for count, index in enumerate(indices):
            tags.append(await self.reg_set(index, 255, 255, 255, wait=False))
            if len(tags) == STATUS_BATCH or count == len(indices) - 1:
                for tag in tags:
                    status = await self.wait_status(tag)
                    if status.code != p.OFG_ST_OK:
                        self.board.error(f"reg_set tag {tag}: code {status.code:#04x}")
                tags = []

    async def halt(self):
        """eng_halt; it writes no status word and acts at the doorbell."""
        self.model.halt()
        response = await self.doorbell(host.eng_halt(self.next_tag()))
        self.board.halted(self.bvalid_rise)
        return response

    async def resume(self):
        self.model.resume()
        response = await self.doorbell(host.eng_resume(self.next_tag()))
        self.board.resumed(self.bvalid_rise)
        return response

    # ========================================================================
    # Traffic
    # ========================================================================
    def send(self, frame, error_at=None, lane4=False, note=""):
        """Queue one Ethernet frame (FCS included) on XGMII."""
        data = bytearray(PREAMBLE + bytes(frame))
        control = [0] * len(data)
        if error_at is not None:
            data[len(PREAMBLE) + error_at] = XGMII_ERROR
            control[len(PREAMBLE) + error_at] = 1
        self.pending.append(PendingFrame(bytes(frame), error_at is not None, note))
        self.xgmii.force_offset_start = lane4
        self.xgmii.send_nowait(XgmiiFrame(data, control))

    def bodies(self, profile, keys, length=32, types=None):
        types = types or [index for index, entry in enumerate(profile.types) if entry]
        return [build_body(self.rng, profile, self.rng.choice(types), length,
                           random_quote(self.rng, key), self.model.feed) for key in keys]

    def unknown_body(self, length, rng=None):
        """A message of a type no profile uses, which keeps its frame open."""
        rng = rng or self.rng
        body = bytearray(rng.getrandbits(8) for _ in range(length))
        body[self.model.feed.type_offset] = UNKNOWN_TYPE
        return bytes(body)

    def datagram(self, seq, bodies, corrupt=False, vlan=None, **options):
        payload = build_payload(seq, bodies, self.model.feed)
        return with_fcs(udp_frame(payload, self.model.rx, vlan=vlan, **options), corrupt=corrupt)

    async def traffic_idle(self, extra=200):
        while not self.xgmii.empty() or self.xgmii.active or self.pending:
            await ClockCycles(self.dut.clk, 16)
        await ClockCycles(self.dut.clk, extra)

    async def placement(self):
        """Counters and log state that show where the messages sent have gone."""
        values = {}
        for index in DRAIN_COUNTERS:
            values[index], _resp = await self.read(p.OFG_REG_STATS + 4 * index)
        log_status, _resp = await self.read(p.OFG_REG_LOG_STATUS)
        values["log_busy"] = log_status & 1
        return values

    def unplaced(self, now, before):
        """Why some message sent is not yet accounted for, or None once all are."""
        if now[p.OFG_STAT_ADMITTED] != now[p.OFG_STAT_FRAMED]:
            return (f"{now[p.OFG_STAT_ADMITTED]} datagrams admitted and "
                    f"{now[p.OFG_STAT_FRAMED]} framed")
        if now[p.OFG_STAT_MSG_STARTED] != now[p.OFG_STAT_RETIRED]:
            return (f"{now[p.OFG_STAT_MSG_STARTED]} messages started and "
                    f"{now[p.OFG_STAT_RETIRED]} retired")

        # A busy log that wrote nothing and took no error response for a whole
        # window is held by the host memory, and waiting longer does not help.
        if now["log_busy"]:
            progress = (p.OFG_STAT_LOG_WRITTEN, p.OFG_STAT_LOG_ERROR)
            if before is None or any(now[index] != before[index] for index in progress):
                return "log records still queued or waiting for their write response"

        # The model gives the exact message count unless admission dropped a
        # datagram or the test does not hold the design to the model's counters.
        if self.count_check and now[p.OFG_STAT_ADMIT_DROP] == 0:
            expected = len(self.board.order)
            if now[p.OFG_STAT_RETIRED] < expected:
                return f"{now[p.OFG_STAT_RETIRED]} of {expected} messages retired"
            return None
        if now[p.OFG_STAT_FRAME] < len(self.board.frames):
            return f"{now[p.OFG_STAT_FRAME]} of {len(self.board.frames)} frames counted"
        if now != before:
            return "receive and retire counters still moving"
        return None

    async def drain(self, cycles=400, limit=DRAIN_LIMIT):
        """Wait until every message sent is retired, the log has written or
        dropped its records unless the host memory holds them, and the stream
        has been quiet for cycles."""
        await self.traffic_idle(cycles)
        start = self.cycle
        before = None
        quiet_from = None
        while True:
            window = self.cycle
            now = await self.placement()
            reason = self.unplaced(now, before)
            before = now
            if reason is None and quiet_from == len(self.records):
                return
            if self.cycle - start > limit:
                reason = reason or f"stream records still leaving ({len(self.records)} so far)"
                raise AssertionError(f"drain: not finished {limit} cycles after the receive "
                                     f"side went idle: {reason}")

            # the register reads are part of the stream window
            quiet_from = len(self.records) if reason is None else None
            await ClockCycles(self.dut.clk, max(1, cycles - (self.cycle - window)))

    # ========================================================================
    # Setups shared by tests
    # ========================================================================
    async def engine_with(self, profile, keys, bank=0, groups=None):
        """Load and commit a profile, map instruments, open their regulators."""
        groups = groups or [slot % 64 for slot in range(len(keys))]
        await self.load(bank, profile)
        await self.open_regulators(sorted(set(groups)) + [64])
        for slot, key in enumerate(keys):
            await self.inst_map(key, slot + 1, groups[slot])
        await self.commit(bank)

    async def stats(self):
        values = {}
        for index, name in enumerate(STATS_NAMES):
            values[name], _resp = await self.read(p.OFG_REG_STATS + 4 * index)
        return values

    async def finish(self):
        self.board.check_complete()
        stats = await self.stats()
        if self.count_check:
            from tbx_host import check_counters
            await check_counters(self)
        engine, _resp = await self.read(p.OFG_REG_ENGINE)
        banks, _resp = await self.read(p.OFG_REG_BANKS)
        self.log.info("ENGINE %#010x BANKS %#010x, statistics: %s", engine, banks,
                      ", ".join(f"{name} {value}" for name, value in stats.items() if value))
        triggers = sum(1 for record in self.records if record.kind == p.OFG_REC_TRIGGER)
        cancels = sum(1 for record in self.records if record.kind == p.OFG_REC_CANCEL)
        if (stats["trigger_sent"], stats["cancel_sent"]) != (triggers, cancels):
            self.board.error(f"counters trigger_sent {stats['trigger_sent']} cancel_sent "
                             f"{stats['cancel_sent']}, stream carried {triggers} and {cancels}")
        if self.board.latencies:
            worst, message = max(self.board.latencies, key=lambda item: item[0])
            self.log.info("trigger latency: worst %d cycles (seq %#x), %d measured", worst,
                          message.seq, len(self.board.latencies))
        self.log.info("records: %d, confirms %d, cancels %d", len(self.records),
                      self.board.confirms, self.board.cancels)
        assert not self.board.errors, f"{len(self.board.errors)} scoreboard errors, first: " \
                                      f"{self.board.errors[0]}"
