# =============================================================================
# tlp.py : TLP header build and decode
# =============================================================================

from dataclasses import dataclass, field

FMT_3DW = 0b000
FMT_4DW = 0b001
FMT_3DW_DATA = 0b010
FMT_4DW_DATA = 0b011

TYPE_MEM = 0b00000
TYPE_IO = 0b00010
TYPE_CFG0 = 0b00100
TYPE_CFG1 = 0b00101
TYPE_CPL = 0b01010

CPL_SC = 0
CPL_UR = 1
CPL_CRS = 2
CPL_CA = 4


@dataclass
class Header:
    fmt: int = 0
    kind: int = 0
    tc: int = 0
    attr: int = 0
    ep: bool = False
    td: bool = False
    length: int = 0
    requester_id: int = 0
    tag: int = 0
    first_be: int = 0
    last_be: int = 0
    address: int = 0
    completer_id: int = 0
    status: int = 0
    bcm: bool = False
    byte_count: int = 0
    lower_address: int = 0
    data: bytes = field(default=b"", repr=False)

    @property
    def has_data(self):
        return bool(self.fmt & 0b010)

    @property
    def four_dw(self):
        return bool(self.fmt & 0b001)

    @property
    def is_mem(self):
        return self.kind == TYPE_MEM

    @property
    def is_cpl(self):
        return self.kind == TYPE_CPL

    @property
    def is_posted(self):
        return (self.kind == TYPE_MEM and self.has_data) or (self.kind & 0x18) == 0x10

    @property
    def dw_length(self):
        return self.length or 1024


def decode(raw):
    """Decode a TLP in transmission byte order."""
    raw = bytes(raw)
    head = Header()
    head.fmt = raw[0] >> 5
    head.kind = raw[0] & 0x1F
    head.tc = (raw[1] >> 4) & 0x7
    head.attr = ((raw[1] >> 2) & 0x1) << 2 | ((raw[2] >> 4) & 0x3)
    head.td = bool(raw[2] & 0x80)
    head.ep = bool(raw[2] & 0x40)
    head.length = ((raw[2] & 0x3) << 8) | raw[3]
    tag_hi = ((raw[1] >> 7) & 1) << 9 | ((raw[1] >> 3) & 1) << 8
    if head.is_cpl:
        head.completer_id = int.from_bytes(raw[4:6], "big")
        head.status = raw[6] >> 5
        head.bcm = bool(raw[6] & 0x10)
        head.byte_count = ((raw[6] & 0xF) << 8) | raw[7]
        head.requester_id = int.from_bytes(raw[8:10], "big")
        head.tag = tag_hi | raw[10]
        head.lower_address = raw[11] & 0x7F
        hdr_bytes = 12
    else:
        head.requester_id = int.from_bytes(raw[4:6], "big")
        head.tag = tag_hi | raw[6]
        head.last_be = raw[7] >> 4
        head.first_be = raw[7] & 0xF
        if head.kind in (TYPE_CFG0, TYPE_CFG1):
            head.completer_id = int.from_bytes(raw[8:10], "big")
            head.address = int.from_bytes(raw[10:12], "big") & 0xFFC
            hdr_bytes = 12
        elif head.four_dw:
            head.address = int.from_bytes(raw[8:16], "big") & ~0x3
            hdr_bytes = 16
        else:
            head.address = int.from_bytes(raw[8:12], "big") & ~0x3
            hdr_bytes = 12
    if head.has_data:
        head.data = raw[hdr_bytes:hdr_bytes + 4 * head.dw_length]
    return head


def encode_request(fmt, kind, requester_id, tag, address, length_dw, first_be, last_be,
                   data=b"", tc=0, attr=0, ep=False, completer_id=0):
    """Build a request TLP in transmission byte order."""
    raw = bytearray(4)
    raw[0] = (fmt << 5) | kind
    raw[1] = ((tag >> 9) & 1) << 7 | (tc & 7) << 4 | ((tag >> 8) & 1) << 3 | ((attr >> 2) & 1) << 2
    raw[2] = (0x40 if ep else 0) | ((attr & 3) << 4) | ((length_dw >> 8) & 3)
    raw[3] = length_dw & 0xFF
    raw += requester_id.to_bytes(2, "big") + bytes([tag & 0xFF, (last_be << 4) | first_be])
    if kind in (TYPE_CFG0, TYPE_CFG1):
        raw += completer_id.to_bytes(2, "big") + (address & 0xFFC).to_bytes(2, "big")
    elif fmt & 1:
        raw += (address & ~3).to_bytes(8, "big")
    else:
        raw += (address & 0xFFFF_FFFC).to_bytes(4, "big")
    return bytes(raw) + bytes(data)


def mem_write(address, data, requester_id=0x0100, tag=0, ep=False, attr=0, tc=0):
    """A memory write of whole or partial DWs at any byte address."""
    first_pad = address % 4
    end = address + len(data)
    last_pad = (-end) % 4
    dws = (first_pad + len(data) + last_pad) // 4
    first_be = (0xF << first_pad) & 0xF
    last_be = 0xF >> last_pad
    if dws == 1:
        first_be &= last_be
        last_be = 0
    body = bytes(first_pad) + bytes(data) + bytes(last_pad)
    fmt = FMT_4DW_DATA if address >= 1 << 32 else FMT_3DW_DATA
    return encode_request(fmt, TYPE_MEM, requester_id, tag, address & ~3, dws & 0x3FF,
                          first_be, last_be, body, ep=ep, attr=attr, tc=tc)


def _enabled_offsets(head):
    """Byte offsets from the address that First and Last DW BE enable, in order."""
    dws = head.dw_length
    for k in range(dws):
        if k == 0:
            be = head.first_be
        elif k == dws - 1:
            be = head.last_be
        else:
            be = 0xF
        for b in range(4):
            if be >> b & 1:
                yield 4 * k + b


def enabled_bytes(head):
    """(address, value) of every enabled byte of a memory write, in order."""
    return [(head.address + offset, head.data[offset]) for offset in _enabled_offsets(head)]


def requested_bytes(head):
    """Byte addresses a memory read asks for, in order."""
    return [head.address + offset for offset in _enabled_offsets(head)]
