# ============================================================================
# host.py
# Command descriptors, status words and feed registers
# ============================================================================

from dataclasses import dataclass

from . import params as p

DESCRIPTOR_WORDS = p.OFG_DESC_WORDS


@dataclass
class Status:
    valid: bool
    op: int
    tag: int
    code: int
    detail: int

    @classmethod
    def decode(cls, word):
        return cls(valid=bool((word >> p.OFG_STS_VALID_BIT) & 1),
                   op=(word >> p.OFG_STS_OP_LSB) & 0xF,
                   tag=(word >> p.OFG_STS_TAG_LSB) & 0xFF,
                   code=(word >> p.OFG_STS_CODE_LSB) & 0xFF,
                   detail=(word >> p.OFG_STS_DETAIL_LSB) & 0xFF)


def _word0(op, tag, bank=0, force=False, next_message=False, enable=False, reset_state=False):
    return ((op << p.OFG_CMD_OP_LSB) | ((tag & 0xFF) << p.OFG_CMD_TAG_LSB)
            | (bank << p.OFG_CMD_BANK_BIT) | (int(force) << p.OFG_CMD_FORCE_BIT)
            | (int(next_message) << p.OFG_CMD_NEXT_BIT) | (int(enable) << p.OFG_CMD_ENABLE_BIT)
            | (int(reset_state) << p.OFG_CMD_RESET_BIT))


def _pad(words):
    return list(words) + [0] * (DESCRIPTOR_WORDS - len(words))


# ----------------------------------------------------------------------------
# Descriptors, eight 32-bit words each
# ----------------------------------------------------------------------------
def mdl_load(tag, bank, source, length, crc):
    return _pad([_word0(p.OFG_OP_MDL_LOAD, tag, bank), source & 0xFFFF_FFFF, source >> 32,
                 length, crc])


def mdl_canary(tag, bank, source, count):
    return _pad([_word0(p.OFG_OP_MDL_CANARY, tag, bank), source & 0xFFFF_FFFF, source >> 32,
                 count])


def mdl_commit(tag, bank, at_seq=None, force=False):
    return _pad([_word0(p.OFG_OP_MDL_COMMIT, tag, bank, force=force, next_message=at_seq is None),
                 0 if at_seq is None else at_seq & 0xFFFF_FFFF])


def mdl_rollback(tag):
    return _pad([_word0(p.OFG_OP_MDL_ROLLBACK, tag)])


def inst_map(tag, key, slot, group, enable=True, reset_state=True):
    return _pad([_word0(p.OFG_OP_INST_MAP, tag, enable=enable, reset_state=reset_state), key,
                 (slot & 0xFFF) | ((group & 0x3F) << 16)])


def inst_unmap(tag, key):
    return _pad([_word0(p.OFG_OP_INST_UNMAP, tag), key])


def reg_set(tag, index, sigma, num, den):
    return _pad([_word0(p.OFG_OP_REG_SET, tag), index, sigma | (num << 8) | (den << 16)])


def eng_halt(tag):
    return _pad([_word0(p.OFG_OP_ENG_HALT, tag)])


def eng_resume(tag):
    return _pad([_word0(p.OFG_OP_ENG_RESUME, tag)])


# ----------------------------------------------------------------------------
# Feed configuration registers
# ----------------------------------------------------------------------------
def feed_register(feed):
    return (feed.header_length | (feed.seq_offset << 8) | ((feed.seq_width & 0xF) << 16)
            | (feed.type_offset << 24))


def ipv4_word(address):
    value = 0
    for part in address.split("."):
        value = (value << 8) | int(part)
    return value
