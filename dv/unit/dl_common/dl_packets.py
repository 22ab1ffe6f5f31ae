# =============================================================================
# dl_packets.py : TLP and DLLP framing for the data link testbenches
# =============================================================================

import struct
import zlib

from cocotbext.pcie.core.dllp import Dllp, DllpType, FcScale, crc16

BEAT_DWS = 32
SEQ_MOD = 4096
MASK32 = 0xFFFFFFFF

# err_e indices
ERR_BAD_TLP = 0
ERR_BAD_DLLP = 1
ERR_DUP_TLP = 4
ERR_NULLIFIED = 22

# dl_state_e
DL_INACTIVE = 0
DL_INIT1 = 1
DL_INIT2 = 2
DL_ACTIVE = 3

# fc_kind_e, bits [7:6] of the type byte
FC_KIND_UPDATE = 0b10
FC_KIND_INIT1 = 0b01
FC_KIND_INIT2 = 0b11


# =============================================================================
# Words and bytes
# =============================================================================

def dws_of(data):
    """Transmission bytes to datapath DWs, byte 0 in bits [7:0]."""
    data = bytes(data) + bytes(-len(data) % 4)
    return [int.from_bytes(data[i:i + 4], "little") for i in range(0, len(data), 4)]


def bytes_of(dws):
    return b"".join(dw.to_bytes(4, "little") for dw in dws)


def beat_words(value):
    return [(value >> (32 * i)) & MASK32 for i in range(BEAT_DWS)]


def beat_value(words):
    value = 0
    for i, dw in enumerate(words):
        value |= (dw & MASK32) << (32 * i)
    return value


# =============================================================================
# TLPs
# =============================================================================

# (fmt, type) pairs of the PCI Express Base Specification, Fmt and Type fields
TLP_KINDS = {
    "mrd32": (0b000, 0b00000),
    "mrd64": (0b001, 0b00000),
    "mwr32": (0b010, 0b00000),
    "mwr64": (0b011, 0b00000),
    "cpl": (0b000, 0b01010),
    "cpld": (0b010, 0b01010),
    "msg": (0b001, 0b10100),
}


def tlp_body(rng, payload_dws=None, kind=None):
    """A TLP header and payload as DWs, with a Length field that matches."""
    if kind is None:
        kind = rng.choice(list(TLP_KINDS))
    fmt, kind_code = TLP_KINDS[kind]
    has_data = bool(fmt & 0b010)
    four_dw = bool(fmt & 0b001)
    if has_data:
        length = payload_dws if payload_dws is not None else rng.randint(1, 64)
    else:
        length = rng.randint(1, 64) if kind.startswith("mrd") else 0
    header = bytearray(16 if four_dw else 12)
    header[0] = (fmt << 5) | kind_code
    header[2] = (length >> 8) & 0x3
    header[3] = length & 0xFF
    for i in range(4, len(header)):
        header[i] = rng.getrandbits(8)
    if kind.startswith("mrd") or kind.startswith("mwr"):
        header[-1] &= 0xFC
    payload = bytes(rng.getrandbits(8) for _ in range(4 * length)) if has_data else b""
    return dws_of(bytes(header) + payload)


def header_is_4dw(first_dw):
    return bool((first_dw >> 5) & 1)


def seq_dw(seq):
    return ((seq >> 8) & 0xF) | ((seq & 0xFF) << 8)


def lcrc(seq, body):
    return zlib.crc32(bytes([(seq >> 8) & 0xF, seq & 0xFF]) + bytes_of(body)) & MASK32


def framed_tlp(seq, body, nullified=False, bad=False):
    """Sequence DW, TLP and LCRC DW as the LPHY carries them."""
    crc = lcrc(seq, body)
    if nullified:
        crc ^= MASK32
    if bad:
        crc ^= 1 << (seq * 7 % 32)
    return [seq_dw(seq)] + list(body) + [crc]


def seq_of_dw(dw):
    return ((dw & 0xF) << 8) | ((dw >> 8) & 0xFF)


# =============================================================================
# DLLPs
# =============================================================================

def dllp_bytes(dllp):
    data = dllp.pack()
    return data + struct.pack("<H", (~crc16(data)) & 0xFFFF)


def framed_dllp(dllp=None, raw=None, bad=False):
    """Two DWs: the four DLLP bytes, then the inverted CRC16 in bytes 0 and 1."""
    data = raw if raw is not None else dllp.pack()
    crc = (~crc16(data)) & 0xFFFF
    if bad:
        crc ^= 0x0100
    return [int.from_bytes(data, "little"), crc]


def ack(seq):
    return Dllp.create_ack(seq)


def nak(seq):
    return Dllp.create_nak(seq)


def fc_dllp(kind, fc_type, hdr, data, vc=0):
    base = {FC_KIND_INIT1: DllpType.INIT_FC1_P, FC_KIND_INIT2: DllpType.INIT_FC2_P,
            FC_KIND_UPDATE: DllpType.UPDATE_FC_P}[kind]
    dllp = Dllp()
    dllp.type = DllpType(base | (fc_type << 4))
    dllp.vc = vc
    dllp.hdr_scale = FcScale(0)
    dllp.data_scale = FcScale(0)
    dllp.hdr_fc = hdr
    dllp.data_fc = data
    return dllp


def parse_dllp(dws):
    """Decode two LPHY DWs with Dllp.unpack_crc; raises on a bad CRC."""
    data = bytes_of(dws)
    if data[6:8] != b"\x00\x00":
        raise ValueError("DLLP bytes 6 and 7 not zero")
    return Dllp.unpack_crc(data[:6])
