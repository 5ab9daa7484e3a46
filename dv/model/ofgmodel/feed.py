# ============================================================================
# feed.py
# Feed header, length-prefixed messages and datagram payloads
# ============================================================================

from dataclasses import dataclass, field

from .profile import KIND_FIELD, ROLE_KEY, ROLE_PRICE, ROLE_SIZE, value_for_quantized


@dataclass
class FeedConfig:
    header_length: int = 16
    seq_offset: int = 0
    seq_width: int = 4
    type_offset: int = 0

    @property
    def seq_bytes(self):
        return self.seq_width or 8


@dataclass
class RawMessage:
    index: int
    seq: int
    prefix_at: int
    length: int
    body: bytes
    overrun: bool = False

    @property
    def cut(self):
        return len(self.body) < self.length

    @property
    def body_at(self):
        return self.prefix_at + 2


def split_datagram(payload, config, declared=None):
    """Messages of one UDP payload, cut ones included.

    payload holds the bytes received and declared the UDP payload length of
    the headers, longer when the frame ended early. A message whose prefix
    runs past the declared payload is marked overrun. A message whose length
    prefix is incomplete at the end is not returned, because no context is
    allocated for it.
    """
    payload = bytes(payload)
    declared = len(payload) if declared is None else declared
    if len(payload) < config.header_length:
        return None, []
    # only the bytes of the field inside the header count
    start = min(config.seq_offset, config.header_length)
    end = min(config.seq_offset + config.seq_bytes, config.header_length)
    header_seq = int.from_bytes(payload[start:end], "big") & 0xFFFF_FFFF
    messages = []
    position = config.header_length
    while position + 2 <= len(payload):
        length = int.from_bytes(payload[position:position + 2], "big")
        if length == 0:
            break
        body = payload[position + 2:position + 2 + length]
        seq = (header_seq + len(messages)) & 0xFFFF_FFFF
        overrun = position + 2 + length > declared
        messages.append(RawMessage(len(messages), seq, position, length, body, overrun))
        position += 2 + length
    return header_seq, messages


# ----------------------------------------------------------------------------
# Message and datagram builders
# ----------------------------------------------------------------------------
@dataclass
class Quote:
    key: int
    price: int = 0
    size: int = 0
    fill: dict = field(default_factory=dict)


def build_body(rng, profile, type_index, length, quote, config):
    """Body bytes of one message of a profile type, roles set from quote."""
    message_type = profile.types[type_index]
    body = bytearray(rng.getrandbits(8) for _ in range(length))
    body[config.type_offset] = message_type.code
    for entry in message_type.entries:
        if entry.kind != KIND_FIELD:
            continue
        if entry.role == ROLE_KEY:
            value = quote.key
        elif entry.role == ROLE_PRICE:
            value = quote.price
        elif entry.role == ROLE_SIZE:
            value = quote.size
        elif entry.feature in quote.fill:
            value = quote.fill[entry.feature]
        else:
            offset, shift = profile.quantizers[entry.feature]
            value = value_for_quantized(rng, offset, shift, entry.width, entry.signed)
        raw = (value & ((1 << (8 * entry.width)) - 1)).to_bytes(
            entry.width, "little" if entry.little else "big")
        body[entry.arg:entry.arg + entry.width] = raw
    body[config.type_offset] = message_type.code
    return bytes(body)


def build_payload(seq, bodies, config, tail=b"", lengths=None):
    """UDP payload: feed header, then each body behind its length prefix.

    lengths overrides a prefix (for messages cut by the datagram end).
    """
    header = bytearray(config.header_length)
    start = config.seq_offset
    header[start:start + config.seq_bytes] = (seq & ((1 << (8 * config.seq_bytes)) - 1)).to_bytes(
        config.seq_bytes, "big")
    payload = bytearray(header)
    for index, body in enumerate(bodies):
        length = len(body) if lengths is None or lengths[index] is None else lengths[index]
        payload += length.to_bytes(2, "big") + body
    return bytes(payload + tail)
