# ============================================================================
# frames.py
# Ethernet, IPv4 and UDP frames and receive checks
# ============================================================================

import struct
import zlib
from dataclasses import dataclass, field

PREAMBLE = bytes([0x55] * 7 + [0xD5])
ETH_MIN = 64
ETH_MAX = 1518
TPID = 0x8100
ETHERTYPE_IPV4 = 0x0800
PROTO_UDP = 17
XGMII_ERROR = 0xFE

DROP_NONE = None
DROP_HEADER = "header"
DROP_FILTER = "filter"


@dataclass
class RxConfig:
    udp_port: int = 30001
    groups: list = field(default_factory=lambda: ["239.1.1.1"])
    group_enable: int = 1
    accept_untagged: bool = True
    accept_tagged: bool = True

    def group_accepted(self, address):
        for index, group in enumerate(self.groups):
            if (self.group_enable >> index) & 1 and group == address:
                return True
        return False


@dataclass
class RxResult:
    ok: bool
    drop: str = None
    payload: bytes = b""
    payload_at: int = 0
    declared: int = 0
    cut: bool = False
    tagged: bool = False
    length_ok: bool = True
    reason: str = ""


def fcs(data):
    return struct.pack("<I", zlib.crc32(data) & 0xFFFF_FFFF)


def with_fcs(frame, corrupt=False):
    """Frame padded to 60 bytes, with its FCS (or a wrong one)."""
    frame = bytes(frame)
    if len(frame) < 60:
        frame += bytes(60 - len(frame))
    check = bytearray(fcs(frame))
    if corrupt:
        check[0] ^= 0x01
    return frame + bytes(check)


def ipv4_checksum(header):
    total = 0
    for index in range(0, len(header), 2):
        total += (header[index] << 8) | header[index + 1]
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return total


def _address(raw):
    return ".".join(str(byte) for byte in raw)


def rx_check(frame, config, error_character=False):
    """Receive outcome of one frame (no preamble, FCS included).

    frame holds the bytes that arrived before the frame's end, which is its
    /T/ or the first other control character that is not /E/ (see received).
    error_character marks a frame with /E/ or one ended by such a character.
    payload_at is the frame byte offset of the first UDP payload byte. A frame
    that ends before its IP total length plus the four FCS bytes is bad, and
    every byte up to its end is payload up to the IP total length, the four
    bytes taken as its FCS included, because cut-through has forwarded them
    before the end is seen.
    """
    frame = bytes(frame)
    size = len(frame)
    good_fcs = size >= 4 and frame[-4:] == fcs(frame[:-4])
    tagged = size >= 14 and struct.unpack_from(">H", frame, 12)[0] == TPID
    limit = ETH_MAX + (4 if tagged else 0)
    length_ok = ETH_MIN <= size <= limit
    ok = good_fcs and not error_character and length_ok
    result = RxResult(ok=ok, tagged=tagged, length_ok=length_ok)

    def drop(kind, reason):
        result.drop = kind
        result.reason = reason
        return result

    # no datagram checks before the last byte of the UDP length field, whose
    # place takes an IHL below 5 as 5
    ip_at = 18 if tagged else 14
    if size <= ip_at:
        return drop(DROP_HEADER, "short")
    version_ihl = frame[ip_at]
    ihl = (version_ihl & 0xF) * 4
    if size < ip_at + max(ihl, 20) + 6:
        return drop(DROP_HEADER, "short")

    # the first failing check in the order of the interface table decides
    if tagged and not config.accept_tagged or not tagged and not config.accept_untagged:
        return drop(DROP_FILTER, "vlan")
    if struct.unpack_from(">H", frame, ip_at - 2)[0] != ETHERTYPE_IPV4:
        return drop(DROP_HEADER, "ethertype")
    if version_ihl >> 4 != 4 or ihl < 20:
        return drop(DROP_HEADER, "version")
    header = frame[ip_at:ip_at + ihl]
    if ipv4_checksum(header) != 0xFFFF:
        return drop(DROP_HEADER, "checksum")
    total = struct.unpack_from(">H", header, 2)[0]
    flags_offset = struct.unpack_from(">H", header, 6)[0]
    if flags_offset & 0x3FFF:
        return drop(DROP_HEADER, "fragment")
    if header[9] != PROTO_UDP:
        return drop(DROP_HEADER, "protocol")
    if total < ihl + 8:
        return drop(DROP_HEADER, "total length")
    udp_at = ip_at + ihl
    udp_length = struct.unpack_from(">H", frame, udp_at + 4)[0]
    if udp_length != total - ihl:
        return drop(DROP_HEADER, "udp length")
    if struct.unpack_from(">H", frame, udp_at + 2)[0] != config.udp_port:
        return drop(DROP_FILTER, "port")
    if not config.group_accepted(_address(header[16:20])):
        return drop(DROP_FILTER, "group")

    result.payload_at = udp_at + 8
    result.declared = udp_length - 8
    end = ip_at + total
    if end > size - 4:
        result.ok = False
        result.cut = True
        end = min(end, size)
    result.payload = frame[result.payload_at:end]
    return result


def received(frame, controls):
    """Bytes taken as the frame, and whether a control character makes it bad.

    controls maps frame byte offsets to the control codes sent there in place
    of the bytes. The frame ends at the first code other than /E/, and every
    /E/ before it stays in the frame as one byte of value 0xFE.
    """
    data = bytearray(frame)
    ends = [offset for offset, code in controls.items() if code != XGMII_ERROR]
    size = min([len(data)] + ends)
    errors = [offset for offset in controls if offset < size]
    for offset in errors:
        data[offset] = XGMII_ERROR
    return bytes(data[:size]), bool(ends or errors)


# ----------------------------------------------------------------------------
# Frame builder
# ----------------------------------------------------------------------------
def udp_frame(payload, config, vlan=None, group=None, port=None, source="10.0.0.1",
              src_mac="02:00:00:00:00:01", udp=True, **ip_fields):
    """Ethernet frame (no FCS) carrying one datagram, built with scapy.

    ip_fields go to the IPv4 header (chksum, flags, frag, proto, len) to make
    header errors.
    """
    from scapy.layers.inet import IP, UDP
    from scapy.layers.l2 import Dot1Q, Ether
    from scapy.packet import Raw

    group = group or config.groups[0]
    octets = [int(part) for part in group.split(".")]
    dst_mac = "01:00:5e:%02x:%02x:%02x" % (octets[1] & 0x7F, octets[2], octets[3])
    packet = Ether(dst=dst_mac, src=src_mac)
    if vlan is not None:
        packet = packet / Dot1Q(vlan=vlan)
    fields = {"src": source, "dst": group, "ttl": 8, "flags": "DF"}
    fields.update(ip_fields)
    ip = IP(**fields)
    if udp:
        ip = ip / UDP(sport=40000, dport=config.udp_port if port is None else port)
    return bytes(packet / ip / Raw(bytes(payload)))


def no_padding_fcs(frame):
    """FCS appended without padding, for runt frames."""
    return bytes(frame) + fcs(bytes(frame))


def truncated(frame, drop):
    """Frame cut by drop bytes before its FCS, with a good FCS over the rest."""
    body = bytes(frame)[:-4 - drop]
    return body + fcs(body)
