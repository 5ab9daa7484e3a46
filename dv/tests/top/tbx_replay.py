# ============================================================================
# tbx_replay.py
# Model replays for racing edits and dropped datagrams
# ============================================================================

import copy
import logging

from scoreboard import Scoreboard


class FrameLog:
    """Model snapshot plus every frame the model sees after it."""

    def __init__(self, tb):
        self.tb = tb
        self.snapshot = copy.deepcopy(tb.model)
        self.frames = []
        self.first_record = len(tb.records)
        self._original = tb.model.frame

        def frame(data, stamp, error_character=False):
            self.frames.append((bytes(data), stamp, error_character))
            return self._original(data, stamp, error_character)

        tb.model.frame = frame

    def stop(self):
        self.tb.model.frame = self._original

    def dropped(self):
        """Frames that had candidates and got no trigger, taken as dropped whole."""
        indices = set()
        live = self.tb.board
        for index, (_data, stamp, _error) in enumerate(self.frames):
            result, _timing = live.frames[stamp & ((1 << 39) - 1)]
            candidates = [message for message in result.messages if message.candidate]
            if candidates and not any(message.key in live.triggers for message in candidates):
                indices.add(index)
        return indices

    def judge_without_drops(self):
        """Replace the live verdict by one that knows which datagrams were dropped.

        The model cannot see admission drops, and a dropped datagram leaves
        slot state behind that the design never wrote, so every later score
        would differ. Returns the number of dropped frames.
        """
        skip = self.dropped()
        if skip:
            errors, _engine, _results = self.replay(skip=skip)
            self.tb.board.errors[:] = errors
            for text in errors[:5]:
                self.tb.log.error("with drops accounted for: %s", text)
            self.adopt(skip=skip)
            for index in skip:
                result, _timing = self.tb.board.frames[self.frames[index][1] & ((1 << 39) - 1)]
                for message in result.messages:
                    message.candidate = False
        return len(skip)

    def message_count(self):
        engine = copy.deepcopy(self.snapshot)
        return sum(len(engine.frame(*entry).messages) for entry in self.frames)

    def replay(self, cut=None, edit=None, skip=()):
        """Scoreboard errors of the recorded stream when edit lands before message
        cut and the frames listed in skip never reached the evaluator."""
        engine = copy.deepcopy(self.snapshot)
        original = engine._message
        count = [0]

        def message(number, stamp, raw):
            if count[0] == cut:
                edit(engine)
            count[0] += 1
            return original(number, stamp, raw)

        engine._message = message
        quiet = logging.getLogger("cocotb.tb.replay")
        quiet.setLevel(logging.CRITICAL)
        board = Scoreboard(quiet, strict=True)
        live = self.tb.board.frames
        results = []
        for index, (data, stamp, error_character) in enumerate(self.frames):
            if index in skip:
                continue
            result = engine.frame(data, stamp, error_character)
            _result, timing = live[stamp & ((1 << 39) - 1)]
            board.add_frame(result, timing)
            results.append(result)
        if edit is not None and count[0] <= cut:
            edit(engine)
        for record in self.tb.records[self.first_record:]:
            board.record(record)
        board.check_complete()
        return board.errors, engine, results

    def consistent_cuts(self, edit):
        cuts = []
        first_errors = None
        total = self.message_count()
        for cut in range(total + 1):
            errors, _engine, _results = self.replay(cut, edit)
            if not errors:
                cuts.append(cut)
            elif first_errors is None:
                first_errors = errors
        return cuts, total, first_errors

    def adopt(self, cut=None, edit=None, skip=()):
        """Carry the model and the live scoreboard forward from this replay."""
        _errors, engine, results = self.replay(cut, edit, skip)
        for result in results:
            for message in result.messages:
                live = self.tb.board.messages.get(message.key)
                if live is not None:
                    order = live.order
                    live.__dict__.update(message.__dict__)
                    live.order = order
        self.stop()
        self.tb.model.__dict__.update(engine.__dict__)
        self.tb.model.__dict__.pop("frame", None)
        self.tb.model.__dict__.pop("_message", None)
