# ============================================================================
# canary.py
# Canary vectors in host memory and their scores
# ============================================================================

from dataclasses import dataclass

from . import params as p

VECTOR_BYTES = 144
FEATURES = 64
SCORE_BYTES = 3
SCORE_AT = 128
SCORE_MASK = (1 << 24) - 1


@dataclass
class Mismatch:
    index: int
    expected: int
    score: int


def signed24(value):
    value &= SCORE_MASK
    return value - (1 << 24) if value >> 23 else value


def vector_score(profile, values):
    return signed24(profile.ensemble.score(dict(enumerate(values))))


def encode_vector(values, expected, filler=0):
    """One 144-byte vector; filler goes into the reserved bytes."""
    data = bytearray(VECTOR_BYTES)
    for feature, value in enumerate(values):
        data[2 * feature:2 * feature + 2] = (value & 0xFFFF).to_bytes(2, "little")
    data[SCORE_AT:SCORE_AT + SCORE_BYTES] = (expected & SCORE_MASK).to_bytes(SCORE_BYTES, "little")
    data[SCORE_AT + SCORE_BYTES:] = bytes([filler & 0xFF]) * (VECTOR_BYTES - SCORE_AT - SCORE_BYTES)
    return bytes(data)


@dataclass
class Vector:
    values: list
    expected: int

    def encode(self, filler=0):
        return encode_vector(self.values, self.expected, filler)


def vector_memory(vectors, filler=0xA5):
    return b"".join(vector.encode(filler) for vector in vectors)


def passing_vectors(profile, rows):
    """Vectors whose expected score is the profile's own score."""
    return [Vector(list(row), vector_score(profile, row)) for row in rows]


def spoil(vectors, index, delta=1):
    """Copy with vector index's expected score off by delta."""
    spoiled = list(vectors)
    vector = spoiled[index]
    spoiled[index] = Vector(vector.values, signed24(vector.expected + delta))
    return spoiled


def first_mismatch(profile, vectors):
    for index, vector in enumerate(vectors):
        score = vector_score(profile, vector.values)
        if score != signed24(vector.expected):
            return Mismatch(index, signed24(vector.expected), score)
    return None


# ----------------------------------------------------------------------------
# Canary run and its stop
# ----------------------------------------------------------------------------
@dataclass
class Outcome:
    code: int
    detail: int
    checked: int
    mismatch: Mismatch = None
    spread: int = 0

    def checked_counts(self):
        """The CANARY_CHECKED values the outcome allows, None when open."""
        if self.checked is None:
            return None
        return set(range(self.checked, self.checked + self.spread + 1))

    @property
    def passed(self):
        return self.code == p.OFG_ST_OK


@dataclass
class CanaryRun:
    """A canary that passed its checks, with its result fixed by the vectors.

    The run has not ended until it is finished or stopped. The number of
    vectors compared by the stop cycle is not a transaction-level fact, so the
    stop takes it from the caller.
    """
    bank: int
    tag: int
    count: int
    mismatch: Mismatch = None

    @classmethod
    def of(cls, profile, vectors, bank, tag):
        return cls(bank, tag, len(vectors), first_mismatch(profile, vectors))

    def finished(self):
        if self.mismatch is not None:
            return Outcome(p.OFG_ST_MISMATCH, self.mismatch.index & 0xFF, None, self.mismatch)
        return Outcome(p.OFG_ST_OK, 0, self.count)

    def known_after(self, compared):
        """True when compared vectors fix the result: all of them, or a mismatch."""
        if self.mismatch is not None and self.mismatch.index < compared:
            return True
        return compared >= self.count

    def read_failed(self, failed, code):
        """Outcome of a read error on vector failed, None when it is open.

        Every vector below failed - 1 has ended before that read starts and is
        compared. Vector failed - 1 is compared only when it had started by the
        end of the failing read, so it may or may not count, and a mismatch
        there may or may not be found.
        """
        if not 0 <= failed < self.count:
            raise ValueError(f"read error on vector {failed} of {self.count}")
        if self.mismatch is not None and self.mismatch.index < failed - 1:
            return self.finished()
        if self.mismatch is not None and self.mismatch.index == failed - 1:
            return None
        return Outcome(code, 0, max(failed - 1, 0), None, 1 if failed else 0)

    def stopped(self, compared):
        """Outcome of a stop once compared vectors have been compared."""
        if not 0 <= compared <= self.count:
            raise ValueError(f"{compared} vectors compared of {self.count}")
        if self.known_after(compared):
            return self.finished()
        return Outcome(p.OFG_ST_STOPPED, compared & 0xFF, compared)

