# ============================================================================
# rx_model.py
# Expected payload items and their unstalled cycles
# ============================================================================

from dataclasses import dataclass

from ofgmodel.feed import FeedConfig, build_payload
from ofgmodel.frames import PREAMBLE, RxConfig, rx_check, udp_frame, with_fcs

# item kinds
KIND_DATA = 0
KIND_START = 1
KIND_END = 2
KIND_NAMES = {KIND_DATA: "data", KIND_START: "start", KIND_END: "end"}

LANES = 8
ITEM_BYTES = 8
STAMP_BITS = 48
STAMP_MASK = (1 << STAMP_BITS) - 1
TAG_MASK = 0xFF
UDP_PAYLOAD = 1472
FEED_HEADER = 20
MESSAGE_LENGTH = 32

# unstalled cycle after the reference word of each kind
START_DELAY = 1
DATA_DELAY = 1
END_DELAY = 4
END_DELAY_LANE4_LATE = 5


# ----------------------------------------------------------------------------
# Items
# ----------------------------------------------------------------------------
@dataclass
class Item:
    kind: int
    data: int = 0
    count: int = 0
    last: int = 0
    frame: int = 0
    ok: int = 0
    datagram: int = None
    reference: int = None
    due: int = None
    presented: int = None
    taken: int = None

    def fields(self):
        """The fields the item format defines for this kind."""
        if self.kind == KIND_START:
            return (self.kind, self.frame, self.data, self.count, self.last, self.ok)
        if self.kind == KIND_END:
            return (self.kind, self.frame, self.count, self.last, self.ok)
        mask = (1 << (8 * min(self.count, ITEM_BYTES))) - 1
        return (self.kind, self.frame, self.data & mask, self.count, self.last, self.ok)

    def port_values(self):
        return (self.kind, self.data, self.count, self.last, self.frame, self.ok)

    def __str__(self):
        name = KIND_NAMES.get(self.kind, f"kind{self.kind}")
        return (f"{name} tag={self.frame} data={self.data:#018x} bytes={self.count} "
                f"last={self.last} ok={self.ok}")


@dataclass
class Arrival:
    """A frame as it was seen on XGMII, with the cycle of its /S/ word.

    frame holds the bytes before the frame's end (ofgmodel.frames.received),
    so the end is /T/ or the control character that cut the frame.
    """

    frame: bytes
    start_cycle: int
    lane: int
    stamp: int
    error_character: bool = False

    def position(self, offset):
        """Lane count from the /S/ word to frame byte offset (0 follows the SFD)."""
        return self.lane + len(PREAMBLE) + offset

    def cycle_of(self, offset):
        return self.start_cycle + self.position(offset) // LANES

    @property
    def terminate_lane(self):
        return self.position(len(self.frame)) % LANES

    @property
    def terminate_cycle(self):
        return self.cycle_of(len(self.frame))


def frame_items(arrival, datagram, tag, config):
    """Items of one admitted datagram with their unstalled cycles, or None for
    a frame that gives no datagram."""
    result = rx_check(arrival.frame, config, arrival.error_character)
    if result.drop is not None:
        return None
    payload = result.payload
    at = result.payload_at

    # the start item carries the declared payload length, also for a cut frame
    start_word = arrival.cycle_of(at - 1)
    items = [Item(KIND_START, data=(result.declared << STAMP_BITS) | (arrival.stamp & STAMP_MASK),
                  frame=tag, reference=start_word, due=start_word + START_DELAY)]

    # the last item's window closes eight bytes after its start, past the payload
    for first in range(0, len(payload), ITEM_BYTES):
        chunk = payload[first:first + ITEM_BYTES]
        word = arrival.cycle_of(at + first + ITEM_BYTES - 1)
        items.append(Item(KIND_DATA, data=int.from_bytes(chunk, "little"), count=len(chunk),
                          last=int(first + ITEM_BYTES >= len(payload)), frame=tag,
                          reference=word, due=word + DATA_DELAY))

    end_word = arrival.terminate_cycle
    late = arrival.lane == 4 and arrival.terminate_lane >= 5
    items.append(Item(KIND_END, frame=tag, ok=int(result.ok), reference=end_word,
                      due=end_word + (END_DELAY_LANE4_LATE if late else END_DELAY)))
    for item in items:
        item.datagram = datagram
    return items


def expected_items(arrivals, config):
    """Items of every frame in arrival order; tags count admitted datagrams."""
    items = []
    admitted = 0
    for arrival in arrivals:
        frame = frame_items(arrival, admitted, admitted & TAG_MASK, config)
        if frame is not None:
            items += frame
            admitted += 1
    return items, admitted


# ----------------------------------------------------------------------------
# Traffic
# ----------------------------------------------------------------------------
def feed_config():
    return FeedConfig(header_length=FEED_HEADER)


def rx_config():
    return RxConfig()


def feed_datagram(rng, seq, config, feed, payload_bytes=UDP_PAYLOAD, length=MESSAGE_LENGTH):
    """Frame with FCS whose UDP payload is a feed header and back-to-back
    messages of one length, zero filled to payload_bytes."""
    count = max(0, (payload_bytes - feed.header_length) // (length + 2))
    bodies = [bytes(rng.getrandbits(8) for _ in range(length)) for _ in range(count)]
    payload = build_payload(seq, bodies, feed)[:payload_bytes]
    payload += bytes(payload_bytes - len(payload))
    return with_fcs(udp_frame(payload, config)), count
