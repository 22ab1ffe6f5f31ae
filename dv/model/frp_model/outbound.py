# =============================================================================
# outbound.py : AXI slave accesses to expected TLPs
# =============================================================================

from dataclasses import dataclass

from . import tlp as tlpmod
from .config import Config

AXI_OKAY = 0
AXI_SLVERR = 2
AXI_DECERR = 3

# Completion buffer of VC0 in granules of 16 bytes
GRANULE_BYTES = 16
CPL_RING_GRANULES = 32768 // GRANULE_BYTES


# =============================================================================
# Window decode
# =============================================================================

WINDOWS = ("mem", "io", "cfg")
ADDRESS_MASK = (1 << 64) - 1


def window_range(cfg: Config, window):
    """[first, last] AXI address of a window, or None when it is empty."""
    if window == "mem":
        first, last = cfg.mem_base, cfg.mem_limit
    elif window == "io":
        first, last = cfg.io_base, cfg.io_limit
    else:
        first, last = cfg.ecam_base, cfg.ecam_base + (cfg.ecam_buses << 20) - 1
    return (first, last) if first <= last else None


def windows_holding(cfg: Config, address):
    """Every outbound window that holds an address, highest priority first."""
    out = []
    for window in WINDOWS:
        span = window_range(cfg, window)
        if span is not None and span[0] <= address <= span[1]:
            out.append(window)
    return out


def decode_window(cfg: Config, address):
    """Which outbound window an AXI address falls in: memory, then I/O, then ECAM."""
    held = windows_holding(cfg, address)
    return held[0] if held else None


def decode_burst(cfg: Config, first, last):
    """Window of a burst by its first and last byte, None for DECERR.

    The burst goes to the highest priority window that holds both bytes.
    """
    both = [w for w in windows_holding(cfg, first) if w in windows_holding(cfg, last)]
    return both[0] if both else None


def decode_burst_settled(cfg: Config, first, last):
    """False when the two readings of overlapping windows disagree for a burst.

    One reading takes the window that holds both bytes, the other decodes
    each byte by priority and compares the two windows.
    """
    per_byte = decode_window(cfg, first)
    if per_byte != decode_window(cfg, last):
        per_byte = None
    return per_byte == decode_burst(cfg, first, last)


def immediate_response(link_up, contain, window, incr=True):
    """Response of a request answered at its decode, or None when it goes to the link.

    link_up is false when DL_Up was low at the decode or at any time since
    the address handshake. DL_Up low, containment and a burst that is not
    INCR rank above an address outside every window.
    """
    if not link_up or contain or not incr:
        return AXI_SLVERR
    if window is None:
        return AXI_DECERR
    return None


# =============================================================================
# Write decode and payload limit
# =============================================================================

QUEUED_BURSTS = 2


def write_decode_earliest(aw_cycles, last_w_cycles):
    """Earliest decode cycle of each write, in AW order.

    Two decoded writes wait behind the write taking W beats, so write n is
    decoded one cycle after its AW, but not before write n - 3 has taken its
    last W beat. last_w_cycles gives that cycle, or a lower bound of it, for
    every write that has one.
    """
    ahead = QUEUED_BURSTS + 1
    out = []
    for n, aw in enumerate(aw_cycles):
        earliest = aw + 1
        if n >= ahead:
            earliest = max(earliest, last_w_cycles[n - ahead] + 1)
        out.append(earliest)
    return out


def write_decoded_at_once(aw_cycles, last_w_cycles, n):
    """True when write n is decoded exactly one cycle after its AW."""
    ahead = QUEUED_BURSTS + 1
    return n < ahead or last_w_cycles[n - ahead] < aw_cycles[n]


def axi_write_bytes(address, beats, strobes, size=7):
    """(address, value) of every enabled byte of an INCR write burst."""
    width = 1 << size
    out = []
    beat_address = address
    for data, strobe in zip(beats, strobes):
        lane_base = beat_address & ~(128 - 1)
        start = beat_address & (128 - 1)
        aligned = start & ~(width - 1)
        for lane in range(aligned, aligned + width):
            if lane >= start and strobe >> lane & 1:
                out.append((lane_base + lane, data[lane]))
        beat_address = (beat_address & ~(width - 1)) + width
    return out


def write_spans(start, end, limit):
    """[start, end) of a write with contiguous strobes cut into TLPs.

    Cuts fall at every multiple of the payload limit, which holds every
    4 KiB boundary too.
    """
    spans = []
    while start < end:
        stop = min(end, (start // limit + 1) * limit)
        spans.append((start, stop))
        start = stop
    return spans


# =============================================================================
# Checks of the TLPs the block sent
# =============================================================================

class OutboundError(AssertionError):
    pass


def check_mem_write_tlps(cfg: Config, expected_bytes, tlps, tc=0):
    """The TLPs must carry exactly the enabled bytes, in order, by the rules.

    Every TLP must carry the TC of the AXI writes, and the payload limit is
    that of the TC's VC.
    """
    seen = []
    vc = cfg.vc_of(tc) or 0
    limit = cfg.posted_limit_of(vc)
    for raw in tlps:
        head = tlpmod.decode(raw)
        if head.kind != tlpmod.TYPE_MEM or not head.has_data:
            raise OutboundError(f"expected a memory write, got {head}")
        _check_request_common(cfg, head, tc)
        size = 4 * head.dw_length
        if size > limit:
            raise OutboundError(f"write of {size} bytes exceeds the payload limit {limit}")
        if (head.address & 0xFFF) + size > 0x1000:
            raise OutboundError(f"write at {head.address:#x} of {size} bytes crosses 4 KiB")
        _check_be(head)
        if len(head.data) != size:
            raise OutboundError("payload length disagrees with Length")
        seen.extend(tlpmod.enabled_bytes(head))
    pcie = [(address - cfg.mem_offset, value) for address, value in expected_bytes]
    if seen != pcie:
        raise OutboundError(_first_difference(pcie, seen))


def check_mem_read_tlps(cfg: Config, address, length, tlps, tc=0):
    """Reads must ask for exactly [address, address + length) by the rules."""
    seen = []
    for raw in tlps:
        head = tlpmod.decode(raw)
        if head.kind != tlpmod.TYPE_MEM or head.has_data:
            raise OutboundError(f"expected a memory read, got {head}")
        _check_request_common(cfg, head, tc)
        size = 4 * head.dw_length
        if size > cfg.mrrs:
            raise OutboundError(f"read of {size} bytes exceeds MRRS {cfg.mrrs}")
        if (head.address & 0xFFF) + size > 0x1000:
            raise OutboundError(f"read at {head.address:#x} of {size} bytes crosses 4 KiB")
        _check_be(head)
        seen.extend(tlpmod.requested_bytes(head))
    want = list(range(address - cfg.mem_offset, address - cfg.mem_offset + length))
    if seen != want:
        raise OutboundError(f"read covers {len(seen)} bytes, expected {len(want)}")


def check_tag(cfg: Config, tag, outstanding):
    if cfg.tag10:
        if tag >> 8 == 0 or tag >= 1 << 10:
            raise OutboundError(f"10-bit tag {tag:#x} has Tag[9:8] = 00 or is out of range")
    elif tag >= 1 << 8:
        raise OutboundError(f"8-bit tag {tag:#x} out of range")
    if tag in outstanding:
        raise OutboundError(f"tag {tag:#x} reused while outstanding")


def _check_request_common(cfg, head, tc=0):
    if head.requester_id != cfg.root_id:
        raise OutboundError(f"requester ID {head.requester_id:#06x}, expected {cfg.root_id:#06x}")
    if head.tc != tc:
        raise OutboundError(f"TC{head.tc} on a request of TC{tc}")
    if head.ep or head.td:
        raise OutboundError("EP or TD set on an outbound request")
    wants_4dw = head.address >= 1 << 32
    if head.four_dw != wants_4dw:
        raise OutboundError(f"{'4' if head.four_dw else '3'}-DW header for address {head.address:#x}")


def _check_be(head):
    if head.dw_length == 1:
        if head.last_be != 0:
            raise OutboundError("Last BE must be zero for a one-DW request")
    elif head.first_be == 0 or head.last_be == 0:
        raise OutboundError("first or last BE zero on a multi-DW request")


def _first_difference(want, seen):
    for index, (a, b) in enumerate(zip(want, seen)):
        if a != b:
            return f"byte {index}: expected {a[0]:#x}={a[1]:#04x}, got {b[0]:#x}={b[1]:#04x}"
    return f"{len(seen)} bytes written, expected {len(want)}"


def read_granules(address, length, mrrs):
    """Completion buffer granules of an outbound read of length bytes.

    The read is split into TLPs at MRRS and 4 KiB boundaries. A TLP of n
    DWs holds ceil(n / 4) granules, and one more when it does not start on
    a 16-byte boundary.
    """
    granules = 0
    end = address + length
    while address < end:
        step = min(end, (address // mrrs + 1) * mrrs, (address // 0x1000 + 1) * 0x1000)
        first = address & ~3
        span = ((step + 3) & ~3) - first
        granules += -(-span // GRANULE_BYTES) + (1 if first % GRANULE_BYTES else 0)
        address = step
    return granules


# =============================================================================
# Requests of a decoded burst
# =============================================================================

@dataclass(frozen=True)
class Request:
    """One outbound request TLP in the terms the tests compare.

    address is the DW address of a memory or I/O request and the register
    offset of a configuration request. data holds (address, value) of every
    enabled byte of a write.
    """

    kind: str
    address: int
    dws: int
    first_be: int
    last_be: int
    four_dw: bool
    target: int = 0
    tc: int = 0
    data: tuple = ()


_KINDS = {tlpmod.TYPE_MEM: ("MRd", "MWr"), tlpmod.TYPE_IO: ("IORd", "IOWr"),
          tlpmod.TYPE_CFG0: ("CfgRd0", "CfgWr0"), tlpmod.TYPE_CFG1: ("CfgRd1", "CfgWr1")}


def request_of(head):
    """The Request that a decoded TLP header carries."""
    names = _KINDS.get(head.kind, ("other", "other"))
    kind = names[1] if head.has_data else names[0]
    target = head.completer_id if head.kind in (tlpmod.TYPE_CFG0, tlpmod.TYPE_CFG1) else 0
    data = tuple(tlpmod.enabled_bytes(head)) if head.has_data else ()
    return Request(kind, head.address, head.dw_length, head.first_be, head.last_be,
                   head.four_dw, target, head.tc, data)


def axi_write_beat_bytes(address, beats, strobes, size=7):
    """(address, value) of the enabled bytes of each beat of an INCR write burst."""
    width = 1 << size
    out = []
    beat_address = address
    for data, strobe in zip(beats, strobes):
        lane_base = beat_address & ~(128 - 1)
        start = beat_address & (128 - 1)
        aligned = start & ~(width - 1)
        out.append([(lane_base + lane, data[lane]) for lane in range(max(aligned, start), aligned + width)
                    if strobe >> lane & 1])
        beat_address = (beat_address & ~(width - 1)) + width
    return out


def burst_last_byte(address, beats, size=7):
    """Last byte of an INCR burst, the end of the lanes of its last beat."""
    width = 1 << size
    return (address & ~(width - 1)) + beats * width - 1


def _masks(addresses):
    masks = {}
    for address in addresses:
        masks[address >> 2] = masks.get(address >> 2, 0) | 1 << (address & 3)
    return masks


def _contiguous(mask):
    low = mask & -mask
    return mask and (mask + low) & mask == 0


def _mem_request(kind, pairs, tc):
    """A memory request of the bytes of pairs, which lie in one run or one DW."""
    masks = _masks(a for a, _ in pairs)
    dws = sorted(masks)
    first, last = dws[0], dws[-1]
    count = last - first + 1
    first_be = masks[first]
    last_be = masks[last] if count > 1 else 0
    data = tuple(pairs) if kind == "MWr" else ()
    return Request(kind, first << 2, count, first_be, last_be, first << 2 >= 1 << 32, 0, tc, data)


def _dw_request(cfg: Config, window, dw_address, mask, write, data):
    """An I/O or configuration request of one DW, at DW-aligned window bases."""
    if window == "io":
        offset = (dw_address - cfg.io_base) & 0xFFFF_FFFC
        pairs = tuple(((a - cfg.io_base) & 0xFFFF_FFFF, v) for a, v in data)
        return Request("IOWr" if write else "IORd", offset, 1, mask, 0, False, 0, 0, pairs)
    offset = dw_address - cfg.ecam_base
    bus = (offset >> 20) & 0xFF
    target = (bus << 8) | ((offset >> 15) & 0x1F) << 3 | ((offset >> 12) & 0x7)
    register = offset & 0xFFC
    pairs = tuple((register + (a & 3), v) for a, v in data)
    kind = ("CfgWr" if write else "CfgRd") + ("0" if bus == cfg.secondary_bus else "1")
    return Request(kind, register, 1, mask, 0, False, target, 0, pairs)


def read_requests(cfg: Config, window, address, beats, size=7, tc=0):
    """The requests of an INCR read burst decoded to a window, in order.

    A memory read asks for every byte from the address to the end of the
    last beat, cut at MRRS-aligned addresses. I/O and configuration reads
    ask for each DW alone.
    """
    end = burst_last_byte(address, beats, size) + 1
    if window == "mem":
        offset = cfg.mem_offset & ~0xFFF
        start = (address + offset) & ADDRESS_MASK
        stop = start + (end - address)
        out = []
        while start < stop:
            cut = min(stop, (start // cfg.mrrs + 1) * cfg.mrrs)
            out.append(_mem_request("MRd", [(a, 0) for a in range(start, cut)], tc))
            start = cut
        return out
    masks = _masks(range(address, end))
    return [_dw_request(cfg, window, dw << 2, masks[dw], False, ()) for dw in sorted(masks)]


def write_requests(cfg: Config, window, beat_bytes, size=7, tc=0):
    """The requests of an INCR write burst decoded to a window, in order.

    A burst of beats of one or two bytes makes one request per beat in
    every window. beat_bytes holds the enabled (address, value) pairs of
    each beat, as axi_write_beat_bytes gives them.
    """
    flat = [pair for beat in beat_bytes for pair in beat]
    masks = _masks(a for a, _ in flat)
    if window != "mem" and size <= 1:
        return [_dw_request(cfg, window, beat[0][0] & ~3, sum(1 << (a & 3) for a, _ in beat), True,
                            beat) for beat in beat_bytes if beat]
    if window != "mem":
        return [_dw_request(cfg, window, dw << 2, masks[dw], True,
                            [(a, v) for a, v in flat if a >> 2 == dw]) for dw in sorted(masks)]

    # contiguous runs, a DW of scattered bytes alone, one run per narrow beat
    if size <= 1:
        groups = [beat for beat in beat_bytes if beat]
    else:
        groups = []
        key = None
        for address, value in flat:
            dw = address >> 2
            lone = not _contiguous(masks[dw])
            follows = groups and groups[-1][-1][0] + 1 == address
            if lone and key != ("lone", dw) or not lone and (key != "run" or not follows):
                groups.append([])
                key = ("lone", dw) if lone else "run"
            groups[-1].append((address, value))

    # PCI addresses, cut at the payload limit
    offset = cfg.mem_offset & ~0xFFF
    limit = cfg.posted_limit_of(cfg.vc_of(tc) or 0)
    out = []
    for group in groups:
        piece = []
        for address, value in group:
            pci = (address + offset) & ADDRESS_MASK
            if piece and pci % limit == 0:
                out.append(_mem_request("MWr", piece, tc))
                piece = []
            piece.append((pci, value))
        out.append(_mem_request("MWr", piece, tc))
    return out
