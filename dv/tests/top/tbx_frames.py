# ============================================================================
# tbx_frames.py
# Frame variants and control characters for receive tests
# ============================================================================

import struct

from cocotb.triggers import ClockCycles, RisingEdge
from cocotbext.eth import XgmiiFrame

from ofgmodel.engine import FrameResult
from ofgmodel.frames import DROP_FILTER, PREAMBLE, TPID, fcs, received, rx_check, with_fcs
from ofgtb import PendingFrame

XGMII_IDLE = 0x07
XGMII_ERROR = 0xFE
XGMII_SEQUENCE = 0x9C
ETH_HEADER = 14
VLAN_TAG = 4
IP_HEADER = 20
UDP_HEADER = 8


# ----------------------------------------------------------------------------
# Header patches
# ----------------------------------------------------------------------------
def ip_at(frame):
    tagged = struct.unpack_from(">H", frame, 12)[0] == TPID
    return ETH_HEADER + (VLAN_TAG if tagged else 0)


def udp_at(frame):
    start = ip_at(frame)
    return start + (frame[start] & 0xF) * 4


def patch_udp_length(frame, delta):
    data = bytearray(frame)
    at = udp_at(data) + 4
    struct.pack_into(">H", data, at, (struct.unpack_from(">H", data, at)[0] + delta) & 0xFFFF)
    return bytes(data)


def patch_ethertype(frame, ethertype):
    data = bytearray(frame)
    struct.pack_into(">H", data, ip_at(data) - 2, ethertype)
    return bytes(data)


def padded_fcs(frame, fill):
    """Frame padded to 60 bytes with fill bytes, then its FCS."""
    frame = bytes(frame)
    if len(frame) < 60:
        frame += bytes(fill[index % len(fill)] for index in range(60 - len(frame)))
    return frame + fcs(frame)


def payload_offset(frame):
    return udp_at(frame) + UDP_HEADER


# ----------------------------------------------------------------------------
# One frame from an idle source
# ----------------------------------------------------------------------------
async def send_alone(tb, frame, lane4=False, gap=30):
    """Queue a frame once the source is idle and gap more cycles have passed.

    The source starts in lane 4 by itself when inter-frame gap is left over,
    so the start lane is only under control after an idle cycle.
    """
    while not tb.xgmii.empty() or tb.xgmii.active:
        await RisingEdge(tb.dut.clk)
    await ClockCycles(tb.dut.clk, gap)
    tb.send(frame, lane4=lane4)


# ----------------------------------------------------------------------------
# Control characters inside a frame
# ----------------------------------------------------------------------------
def send_with_controls(tb, frame, controls, lane4=False, note=""):
    """Queue a frame (no FCS) with control characters at frame byte offsets,
    and return the bytes the receiver takes as the frame.

    The byte under each control character is set to the character's code
    before the FCS is computed, so the model and the design read the same
    octet and only the control flag makes the frame bad. A code other than
    /E/ ends the frame, and the model gets the bytes before it.
    """
    data = bytearray(frame)
    for offset, code in controls.items():
        if offset < len(data):
            data[offset] = code
    full = bytearray(with_fcs(bytes(data)))
    for offset, code in controls.items():
        full[offset] = code
    wire = bytearray(PREAMBLE + bytes(full))
    control = [0] * len(wire)
    for offset in controls:
        control[len(PREAMBLE) + offset] = 1
    taken, error = received(full, controls)
    tb.pending.append(PendingFrame(taken, error, note))
    tb.xgmii.force_offset_start = lane4
    tb.xgmii.send_nowait(XgmiiFrame(wire, control))
    return taken


# ----------------------------------------------------------------------------
# VLAN filter in front of the model
# ----------------------------------------------------------------------------
def vlan_register(untagged, tagged, vid=None):
    value = int(untagged) | (int(tagged) << 1)
    if vid is not None:
        value |= (1 << 2) | ((vid & 0xFFF) << 16)
    return value


def frame_vid(frame):
    if len(frame) >= 16 and struct.unpack_from(">H", frame, 12)[0] == TPID:
        return struct.unpack_from(">H", frame, 14)[0] & 0xFFF
    return None


def install_vlan_filter(tb, untagged, tagged, vid=None):
    """Apply the VLAN register rules ahead of the model's own receive check.

    The model knows the tagged and untagged acceptance bits but not the VID
    match, so a tagged frame with another VID is counted here as filtered.
    """
    model = tb.model
    model.rx.accept_untagged = untagged
    model.rx.accept_tagged = tagged
    original = model.__class__.frame.__get__(model)

    def frame(data, stamp, error_character=False):
        tag = frame_vid(bytes(data))
        if vid is not None and tag is not None and tag != vid and tagged:
            number = model.frames
            model.frames += 1
            good = rx_check(bytes(data), model.rx, error_character).ok
            return FrameResult(number, stamp, good, DROP_FILTER)
        return original(data, stamp, error_character)

    model.frame = frame
    return vlan_register(untagged, tagged, vid)

