# ============================================================================
# profile.py
# Profiles, templates, quantizers and message features
# ============================================================================

from dataclasses import dataclass, field

from .ensemble import INT16_MAX, INT16_MIN, Ensemble
from .instruments import ZERO_STATE, sext

KIND_UNUSED = 0
KIND_FIELD = 1
KIND_DERIVED = 2
KIND_CONST = 3

ROLE_NONE = 0
ROLE_KEY = 1
ROLE_PRICE = 2
ROLE_SIZE = 3

FEATURES = 64
TYPES = 16
TEMPLATE_ENTRIES = 32


def sat16(value):
    return max(INT16_MIN, min(INT16_MAX, value))


def quantize(raw, offset, shift):
    return sat16((raw - offset) >> shift)


# ----------------------------------------------------------------------------
# Template entries
# ----------------------------------------------------------------------------
@dataclass
class Entry:
    kind: int
    feature: int = 0
    land: bool = True
    role: int = ROLE_NONE
    signed: bool = False
    little: bool = False
    width: int = 1
    arg: int = 0

    @property
    def last_byte(self):
        return self.arg + self.width - 1

    def extract(self, body):
        """Field bytes extended to 64 bits and read as a signed 64-bit value."""
        raw = bytes(body[self.arg:self.arg + self.width])
        value = int.from_bytes(raw, "little" if self.little else "big")
        value = sext(value, 8 * self.width) if self.signed else value
        return sext(value, 64)


def field_entry(offset, width, feature=0, land=True, role=ROLE_NONE, signed=False, little=False):
    return Entry(KIND_FIELD, feature, land, role, signed, little, width, offset)


def derived_entry(select, feature):
    return Entry(KIND_DERIVED, feature, True, arg=select)


def constant_entry(value, feature):
    return Entry(KIND_CONST, feature, True, arg=value & 0xFFFF)


@dataclass
class MessageType:
    code: int
    entries: list


@dataclass
class Profile:
    ensemble: Ensemble
    types: list = field(default_factory=list)
    quantizers: list = field(default_factory=lambda: [(0, 0)] * FEATURES)
    buy: int = 0
    sell: int = -1
    early: bool = False
    ewma_k: int = 0
    lists: list = field(default=None, repr=False, compare=False)

    @property
    def shape(self):
        return self.ensemble.shape

    def find_type(self, code):
        for index, message_type in enumerate(self.types):
            if message_type is not None and message_type.code == code:
                return index, message_type
        return None, None


# ----------------------------------------------------------------------------
# Message features
# ----------------------------------------------------------------------------
@dataclass
class Features:
    values: dict = field(default_factory=dict)
    ready: dict = field(default_factory=dict)
    key: int = None
    key_byte: int = None
    price: int = None
    size: int = None
    update_byte: int = None
    aborted: bool = False
    abort_byte: int = None
    refused: bool = False
    landed_by_msg: int = 0
    landed_by_ist: int = 0


def template_roles(entries):
    roles = {}
    for entry in entries:
        if entry.kind == KIND_FIELD and entry.role != ROLE_NONE:
            roles[entry.role] = entry
    return roles


def template_extent(entries):
    """Body bytes the template's fields need."""
    return max((entry.arg + entry.width for entry in entries if entry.kind == KIND_FIELD),
               default=0)


def message_features(profile, entries, body, length, state, time):
    """Landed feature values of one message.

    body holds the bytes received, fewer than length when the frame ended
    inside the message. A template reaching past length refuses the message
    before anything lands. ready gives, per feature, the body byte whose
    arrival completes it (-1 for a constant). state is the slot state before
    this message, or the zero state for an unmapped key.
    """
    result = Features()
    if template_extent(entries) > length:
        result.aborted = True
        result.refused = True
        result.abort_byte = 0
        return result
    received = len(body)
    if received < length:
        result.aborted = True
        result.abort_byte = received
    roles = template_roles(entries)

    def available(entry):
        return entry.last_byte < received

    for role, entry in roles.items():
        if not available(entry):
            continue
        raw = entry.extract(body)
        if role == ROLE_KEY:
            result.key = raw & 0xFFFF_FFFF
            result.key_byte = entry.last_byte
        elif role == ROLE_PRICE:
            result.price = raw
        else:
            result.size = raw
    if roles and all(available(entry) for entry in roles.values()):
        result.update_byte = max(entry.last_byte for entry in roles.values())

    # fields and constants, constants with the first beat
    for entry in entries:
        if entry.kind == KIND_FIELD:
            if not entry.land or not available(entry):
                continue
            offset, shift = profile.quantizers[entry.feature]
            result.values[entry.feature] = quantize(entry.extract(body), offset, shift)
            result.ready[entry.feature] = entry.last_byte
            result.landed_by_msg += 1
        elif entry.kind == KIND_CONST:
            result.values[entry.feature] = sext(entry.arg, 16)
            result.ready[entry.feature] = -1
            result.landed_by_msg += 1

    # Derived features land together once the key is in, and the price too
    # when a select needs it. Their values come from the state before this
    # message.
    derived = [entry for entry in entries if entry.kind == KIND_DERIVED]
    needs = [roles.get(ROLE_KEY)]
    if any(entry.arg in (3, 4) for entry in derived):
        needs.append(roles.get(ROLE_PRICE))
    if any(need is None or not available(need) for need in needs):
        derived = []
    source = ZERO_STATE if state is None else state
    for entry in derived:
        price = result.price if result.price is not None else 0
        raw = sext(source.derived(entry.arg, price, time), 64)
        offset, shift = profile.quantizers[entry.feature]
        result.values[entry.feature] = quantize(raw, offset, shift)
        result.ready[entry.feature] = max(need.last_byte for need in needs)
        result.landed_by_ist += 1
    return result


# ----------------------------------------------------------------------------
# Random templates
# ----------------------------------------------------------------------------
def random_quantizer(rng, width, signed):
    """Offset and shift that spread a field of this width over int16."""
    if width <= 2:
        shift = 0
    else:
        shift = max(0, 8 * width - 16 - rng.randint(0, 2))
    span = 1 << (8 * width)
    centre = 0 if signed or width == 8 else span // 2
    offset = centre + rng.randint(-span // 64, span // 64)
    return offset, shift


def value_for_quantized(rng, offset, shift, width, signed):
    """A raw field value near the quantizer's range, sometimes saturating."""
    low = -(1 << (8 * width - 1)) if signed or width == 8 else 0
    high = (1 << (8 * width - 1)) - 1 if signed or width == 8 else (1 << (8 * width)) - 1
    spread = min(40000 << shift, (high - low + 1) // 2)
    value = offset + rng.randint(-spread, spread)
    return max(low, min(high, value))
