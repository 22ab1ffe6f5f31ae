# =============================================================================
# outbound.py : AXI slave accesses to expected TLPs
# =============================================================================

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

def decode_window(cfg: Config, address):
    """Which outbound window an AXI address falls in."""
    if cfg.ecam_base <= address < cfg.ecam_base + (cfg.ecam_buses << 20):
        return "cfg"
    if cfg.io_base <= address <= cfg.io_limit:
        return "io"
    if cfg.mem_base <= address <= cfg.mem_limit:
        return "mem"
    return None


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
