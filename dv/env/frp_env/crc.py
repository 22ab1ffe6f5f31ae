# =============================================================================
# crc.py : LCRC and DLLP CRC for the link models
# =============================================================================

import struct
import zlib

from cocotbext.pcie.core.dllp import crc16

DLLP_CRC_RESIDUE = 0x556F


# =============================================================================
# LCRC
# =============================================================================

def seq_bytes(seq):
    return bytes([(seq >> 8) & 0x0F, seq & 0xFF])


def lcrc(seq, tlp):
    return zlib.crc32(seq_bytes(seq) + bytes(tlp)) & 0xFFFFFFFF


def frame_tlp(seq, tlp, nullify=False):
    """Sequence DW, TLP and LCRC DW in transmission order."""
    if len(tlp) % 4:
        raise ValueError("TLP length must be a whole number of DWs")
    crc = lcrc(seq, tlp)
    if nullify:
        crc ^= 0xFFFFFFFF
    return seq_bytes(seq) + b"\x00\x00" + bytes(tlp) + struct.pack("<L", crc)


def unframe_tlp(frame):
    """Split a framed TLP into (seq, tlp, lcrc_ok, inverted)."""
    frame = bytes(frame)
    if len(frame) < 12 or len(frame) % 4:
        return None, b"", False, False
    seq = ((frame[0] & 0x0F) << 8) | frame[1]
    tlp = frame[4:-4]
    got, = struct.unpack("<L", frame[-4:])
    want = lcrc(seq, tlp)
    return seq, tlp, got == want, got == want ^ 0xFFFFFFFF


# =============================================================================
# DLLP CRC
# =============================================================================

def dllp_crc(body):
    return (~crc16(bytes(body))) & 0xFFFF


def frame_dllp(body):
    """Four DLLP bytes, CRC16 low byte first, two zero bytes."""
    body = bytes(body)
    if len(body) != 4:
        raise ValueError("a DLLP body is four bytes")
    return body + struct.pack("<H", dllp_crc(body)) + b"\x00\x00"


def dllp_ok(frame):
    frame = bytes(frame)
    return len(frame) == 8 and crc16(frame[:6]) == DLLP_CRC_RESIDUE
