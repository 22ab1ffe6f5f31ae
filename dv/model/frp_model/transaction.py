# =============================================================================
# transaction.py : transaction layer rules for the top-level tests
# =============================================================================

from . import tlp as tlpmod
from .config import Config

AXI_OKAY = 0
AXI_EXOKAY = 1
AXI_SLVERR = 2
AXI_DECERR = 3

PAGE = 4096
BEAT_BYTES = 128

# Error numbers of the register map
ERR_BAD_TLP = 0
ERR_BAD_DLLP = 1
ERR_REPLAY_TO = 2
ERR_REPLAY_ROLL = 3
ERR_DUP_TLP = 4
ERR_SURPRISE = 6
ERR_RX_OVERFLOW = 8
ERR_MALFORMED = 10
ERR_POISONED = 12
ERR_UR = 13
ERR_UNEXP_CPL = 14
ERR_CPL_TIMEOUT = 15
ERR_MSG_COR = 19
ERR_MSG_NONFATAL = 20
ERR_MSG_FATAL = 21
ERR_NULLIFIED = 22

# Register offsets
REG_CTRL = 0x010
REG_ROOT_ID = 0x014
REG_LINK_STATUS = 0x018
REG_CTM_COUNT = 0x01C
REG_REPLAY_TIMEOUT = 0x024
REG_CPL_TIMEOUT = 0x034
REG_QUARANTINE = 0x038
REG_MSI_BASE_LO = 0x078
REG_MSI_BASE_HI = 0x07C
REG_MSI_LIMIT_LO = 0x080
REG_MSI_LIMIT_HI = 0x084
REG_ERR_STATUS = 0x100
REG_ERR_MASK = 0x104
REG_ROOT_STATUS = 0x10C
REG_PME_STATUS = 0x114
REG_INTX_STATUS = 0x118
REG_ERR_COUNT = 0x180
REG_FW = 0x200
FW_STRIDE = 32

CTRL_TAG10 = 1 << 0
CTRL_FATAL_MSG_CONTAIN = 1 << 5
CTRL_MRRS_SHIFT = 8
CTRL_RESET = 0x0000221F

TICK_CYCLES = 1024

# Message codes and routing
MSG_ROUTE_RC = 0b000
MSG_ROUTE_ADDRESS = 0b001
MSG_ROUTE_ID = 0b010
MSG_ROUTE_BROADCAST = 0b011
MSG_ROUTE_LOCAL = 0b100
MSG_ROUTE_GATHER = 0b101
MSG_LTR = 0x10
MSG_PM_PME = 0x18
MSG_PME_TURN_OFF = 0x19
MSG_PME_TO_ACK = 0x1B
MSG_ASSERT_INTA = 0x20
MSG_DEASSERT_INTA = 0x24
MSG_ERR_COR = 0x30
MSG_ERR_NONFATAL = 0x31
MSG_ERR_FATAL = 0x33
MSG_SET_SLOT_POWER = 0x50
MSG_VENDOR_TYPE0 = 0x7E
MSG_VENDOR_TYPE1 = 0x7F

# Messages a root port takes from below, and the routings it accepts
MSG_TAKEN = {MSG_LTR, MSG_PM_PME, MSG_PME_TO_ACK, MSG_ERR_COR, MSG_ERR_NONFATAL, MSG_ERR_FATAL,
             *range(MSG_ASSERT_INTA, MSG_ASSERT_INTA + 4), *range(MSG_DEASSERT_INTA, MSG_DEASSERT_INTA + 4)}
MSG_ROUTES_TAKEN = {MSG_ROUTE_RC, MSG_ROUTE_BROADCAST, MSG_ROUTE_LOCAL, MSG_ROUTE_GATHER}

ATTR_RO = 0b010
ATTR_IDO = 0b100


class RuleError(AssertionError):
    pass


# =============================================================================
# Encoders for TLPs sent by the partner
# =============================================================================

def mem_read(address, length, requester_id=0x0100, tag=0, attr=0, tc=0):
    """A memory read of any byte range that does not cross 4 KiB."""
    first_pad = address % 4
    end = address + length
    last_pad = (-end) % 4
    dws = (first_pad + length + last_pad) // 4
    first_be = (0xF << first_pad) & 0xF
    last_be = 0xF >> last_pad
    if dws == 1:
        first_be &= last_be
        last_be = 0
    fmt = tlpmod.FMT_4DW if address >= 1 << 32 else tlpmod.FMT_3DW
    return tlpmod.encode_request(fmt, tlpmod.TYPE_MEM, requester_id, tag, address & ~3,
                                 dws & 0x3FF, first_be, last_be, attr=attr, tc=tc)


def message(code, routing, requester_id=0x0100, tag=0, data=b""):
    """A message, with data (MsgD) when given, 4-DW header, address fields zero."""
    raw = bytearray(16)
    fmt = tlpmod.FMT_4DW_DATA if data else tlpmod.FMT_4DW
    dws = len(data) // 4
    raw[0] = (fmt << 5) | 0x10 | routing
    raw[2] = (dws >> 8) & 3
    raw[3] = dws & 0xFF
    raw[4:6] = requester_id.to_bytes(2, "big")
    raw[6] = tag & 0xFF
    raw[7] = code
    return bytes(raw) + bytes(data)


def message_outcome(raw):
    """"taken", "unsupported" or "silent" for a message received from below.

    A Vendor-Defined Type 1 message is dropped without an error. Any other
    message is unsupported when its routing is not one a root port accepts,
    its code is not one it takes from below, or it carries data.
    """
    routing = raw[0] & 0x7
    code = raw[7]
    has_data = bool(raw[0] >> 6 & 1)
    if routing not in MSG_ROUTES_TAKEN:
        return "unsupported"
    if code == MSG_VENDOR_TYPE1:
        return "silent"
    if code not in MSG_TAKEN or has_data:
        return "unsupported"
    return "taken"


def completion(completer_id, status, byte_count, requester_id, tag, lower_address,
               data=b"", ep=False, attr=0, tc=0):
    """A completion in transmission byte order, with data when given."""
    dws = len(data) // 4
    fmt = tlpmod.FMT_3DW_DATA if data else tlpmod.FMT_3DW
    raw = bytearray(12)
    raw[0] = (fmt << 5) | tlpmod.TYPE_CPL
    raw[1] = ((tag >> 9) & 1) << 7 | (tc & 7) << 4 | ((tag >> 8) & 1) << 3 | ((attr >> 2) & 1) << 2
    raw[2] = (0x40 if ep else 0) | ((attr & 3) << 4) | ((dws >> 8) & 3)
    raw[3] = dws & 0xFF
    raw[4:6] = completer_id.to_bytes(2, "big")
    raw[6] = (status << 5) | ((byte_count >> 8) & 0xF)
    raw[7] = byte_count & 0xFF
    raw[8:10] = requester_id.to_bytes(2, "big")
    raw[10] = tag & 0xFF
    raw[11] = lower_address & 0x7F
    return bytes(raw) + bytes(data)


def completions_for_read(head, memory, completer_id, chunk=64, ep_last=False, tc=None):
    """Completions that answer a memory read, each ending on a chunk boundary.

    They carry the read's TC unless tc is given.
    """
    tc = head.tc if tc is None else tc
    wanted = tlpmod.requested_bytes(head)
    address = wanted[0]
    remaining = len(wanted)
    out = []
    while remaining:
        end = min(address + remaining, (address // chunk + 1) * chunk)
        count = end - address
        dw_start = address & ~3
        data = bytes(memory(dw_start, ((end + 3) & ~3) - dw_start))
        last = count == remaining
        out.append(completion(completer_id, tlpmod.CPL_SC, remaining % 4096, head.requester_id,
                              head.tag, address & 0x7F, data, ep=ep_last and last, tc=tc))
        address = end
        remaining -= count
    return out


# =============================================================================
# AXI bursts
# =============================================================================

def axi_read_bytes(address, beats, size=7):
    """Byte addresses an INCR read burst transfers, in order."""
    width = 1 << size
    out = []
    beat_address = address
    for _ in range(beats):
        lane_end = (beat_address & ~(width - 1)) + width
        out.extend(range(beat_address, lane_end))
        beat_address = lane_end
    return out


def axi_read_span(address, length, size=7):
    """Bytes an AXI manager read of length bytes covers once rounded to whole beats."""
    width = 1 << size
    beats = ((address % width) + length + width - 1) // width
    return axi_read_bytes(address, beats, size)


def check_axi_burst(kind, address, length, size, burst):
    """An AXI master burst must be INCR and must not cross 4 KiB."""
    if burst != 1:
        raise RuleError(f"{kind} burst type {burst} at {address:#x}, expected INCR")
    width = 1 << size
    end = (address & ~(width - 1)) + (length + 1) * width - 1
    if address // PAGE != end // PAGE:
        raise RuleError(f"{kind} burst at {address:#x} of {length + 1} beats crosses 4 KiB")


# =============================================================================
# Outbound requests
# =============================================================================

def be_legal(head):
    """Byte enables as the PCI Express rules allow for a memory request."""
    dws = head.dw_length
    if dws == 1:
        return head.last_be == 0
    if head.first_be == 0 or head.last_be == 0:
        return False
    if dws == 2 and head.address % 8 == 0:
        return True
    return head.first_be in (0xF, 0xE, 0xC, 0x8) and head.last_be in (0xF, 0x7, 0x3, 0x1)


def check_write_tlp(cfg: Config, head, tc=0):
    size = 4 * head.dw_length
    limit = cfg.posted_limit_of(cfg.vc_of(tc) or 0)
    if head.requester_id != cfg.root_id or head.tc != tc or head.attr or head.ep:
        raise RuleError(f"write header fields {head}")
    if head.four_dw != (head.address >= 1 << 32):
        raise RuleError(f"write at {head.address:#x} uses the wrong header size")
    if size > limit:
        raise RuleError(f"write at {head.address:#x} of {size} bytes exceeds the payload limit "
                        f"{limit}")
    if head.address // PAGE != (head.address + size - 1) // PAGE:
        raise RuleError(f"write at {head.address:#x} of {size} bytes crosses 4 KiB")
    if not be_legal(head):
        raise RuleError(f"write at {head.address:#x}: byte enables "
                        f"{head.first_be:#x}/{head.last_be:#x} for {head.dw_length} DWs")


def check_read_tlp(cfg: Config, head, mrrs=None, tc=0):
    size = 4 * head.dw_length
    if head.requester_id != cfg.root_id or head.tc != tc or head.attr or head.ep:
        raise RuleError(f"read header fields {head}")
    if head.four_dw != (head.address >= 1 << 32):
        raise RuleError(f"read at {head.address:#x} uses the wrong header size")
    if size > (mrrs or cfg.mrrs):
        raise RuleError(f"read at {head.address:#x} of {size} bytes exceeds MRRS")
    if head.address // PAGE != (head.address + size - 1) // PAGE:
        raise RuleError(f"read at {head.address:#x} of {size} bytes crosses 4 KiB")
    if not be_legal(head):
        raise RuleError(f"read at {head.address:#x}: byte enables "
                        f"{head.first_be:#x}/{head.last_be:#x} for {head.dw_length} DWs")


class TagModel:
    """Tag rules of outbound requests: range, generation order and reuse."""

    def __init__(self, tag10):
        self.tag10 = tag10
        self.outstanding = set()
        self.last_generation = {}
        self.errors = []

    def issued(self, tag):
        if self.tag10:
            generation, index = tag >> 8, tag & 0xFF
            if generation == 0:
                self.errors.append(f"10-bit tag {tag:#x} with generation 00")
            previous = self.last_generation.get(index)
            if previous is not None and generation != previous % 3 + 1:
                self.errors.append(f"index {index}: generation {generation} after {previous}")
            self.last_generation[index] = generation
        elif tag >= 256:
            self.errors.append(f"8-bit tag {tag:#x} out of range")
        if tag in self.outstanding:
            self.errors.append(f"tag {tag:#x} issued while outstanding")
        self.outstanding.add(tag)

    def retired(self, tag):
        self.outstanding.discard(tag)

    def restart(self):
        """The containment clear: every request has had its outcome, generations restart at 01."""
        self.outstanding.clear()
        self.last_generation.clear()


# =============================================================================
# Inbound reads and their completions
# =============================================================================

def check_completions(cfg: Config, request, completions, memory, rcb=64, exact=False):
    """Completions of an inbound read against the request and the memory model.

    Every completion carries the root ID, status SC, the request's ID and tag,
    Byte Count of the bytes left and Lower Address of its first byte. Every one
    but the last ends on an RCB boundary and none exceeds MPS. With exact set,
    each one ends at the next address aligned to the completion payload limit
    or at the end of the read, so the split shows which limit the read took.
    """
    wanted = tlpmod.requested_bytes(request)
    address = wanted[0]
    remaining = len(wanted)
    limit = cfg.cpl_limit_of(cfg.vc_of(request.tc) or 0)
    for n, raw in enumerate(completions):
        head = tlpmod.decode(raw)
        where = f"completion {n} of read {request.address:#x}+{len(wanted)} tag {request.tag:#x}"
        if not head.is_cpl or head.status != tlpmod.CPL_SC:
            raise RuleError(f"{where}: status {head.status}")
        if head.completer_id != cfg.root_id:
            raise RuleError(f"{where}: completer ID {head.completer_id:#06x}")
        if head.requester_id != request.requester_id or head.tag != request.tag:
            raise RuleError(f"{where}: requester {head.requester_id:#06x} tag {head.tag:#x}")
        if head.tc != request.tc:
            raise RuleError(f"{where}: TC{head.tc} on a read of TC{request.tc}")
        if head.byte_count != remaining % 4096:
            raise RuleError(f"{where}: Byte Count {head.byte_count}, expected {remaining}")
        if head.lower_address != address & 0x7F:
            raise RuleError(f"{where}: Lower Address {head.lower_address:#x}, "
                            f"expected {address & 0x7F:#x}")
        size = 4 * head.dw_length
        if size > limit:
            raise RuleError(f"{where}: {size} bytes exceeds the completion payload limit "
                            f"{limit}")
        dw_start = address & ~3
        count = min(dw_start + size - address, remaining)
        end = address + count
        if count < remaining and end % rcb:
            raise RuleError(f"{where}: ends at {end:#x}, not on the RCB")
        split_end = min((address // limit + 1) * limit, address + remaining)
        if exact and end != split_end:
            raise RuleError(f"{where}: ends at {end:#x}, the split at {limit} bytes ends it at {split_end:#x}")
        if (end + 3) & ~3 != dw_start + size:
            raise RuleError(f"{where}: Length {head.dw_length} DWs does not fit the bytes left")
        want = bytes(memory(address, count))
        got = head.data[address - dw_start:address - dw_start + count]
        if got != want:
            raise RuleError(f"{where}: data differs from memory")
        address = end
        remaining -= count
    if remaining:
        raise RuleError(f"read {request.address:#x} tag {request.tag:#x}: {remaining} bytes never completed")


class FenceModel:
    """Inbound ordering at the AXI master, from its handshakes.

    Writes go out in order on one ID, so the n-th B answers the n-th AW. An MSI
    AW may not be issued before every earlier AW has its B. A read AR of a
    request received after k posted writes may not be issued before the bursts
    of those writes all have their B. The counts have no bound, however many
    posted writes pass a waiting read.
    """

    def __init__(self):
        self.aw = []
        self.b_count = 0
        self.errors = []

    def aw_issued(self, cycle, address, is_msi):
        if is_msi and self.b_count < len(self.aw):
            self.errors.append(f"cycle {cycle}: MSI AW at {address:#x} with "
                               f"{len(self.aw) - self.b_count} earlier writes still without B")
        self.aw.append((cycle, address))

    def b_received(self):
        self.b_count += 1

    def ar_issued(self, cycle, address, bursts_before):
        if self.b_count < bursts_before:
            self.errors.append(f"cycle {cycle}: AR at {address:#x} after {self.b_count} B "
                               f"responses, {bursts_before} earlier write bursts owed")


def cpl_may_pass_write(cpl_attr, completer_id, write_requester_id):
    """True when a completion may go ahead of an older posted write.

    RO on the completion allows it, and so does IDO on the completion when
    its Completer ID differs from the write's Requester ID.
    """
    if cpl_attr & ATTR_RO:
        return True
    return bool(cpl_attr & ATTR_IDO) and completer_id != write_requester_id


class InboundCplOrder:
    """R data on the AXI slave against the inbound posted writes received before its completion.

    The link order gives, for each completion, the write bursts received
    ahead of it. The first R beat carrying its data may not come until all
    of those have their B, unless the completion has RO set. B cycles are
    given as a list, and only a B in an earlier cycle counts.
    """

    def __init__(self):
        self.bursts = 0
        self.fence = {}
        self.relaxed = {}
        self.errors = []
        self.checked = 0

    def write_received(self, address, length):
        self.bursts += write_bursts(address, length)

    def cpl_received(self, key, attr):
        # the first completion of a read sets the fence of its first R beat
        if key not in self.fence:
            self.fence[key] = self.bursts
            self.relaxed[key] = bool(attr & ATTR_RO)

    def r_data(self, cycle, key, b_cycles):
        if key not in self.fence:
            self.errors.append(f"cycle {cycle}: R data of read {key:#x} before any completion of it")
            return
        self.checked += 1
        if self.relaxed[key]:
            return
        retired = sum(1 for b in b_cycles if b < cycle)
        if retired < self.fence[key]:
            self.errors.append(f"cycle {cycle}: R data of read {key:#x} after {retired} B responses, "
                               f"{self.fence[key]} write bursts received ahead of its completion")


class OutboundCplOrder:
    """Outbound completions on the link against the posted writes queued before them.

    A posted write is in the transmit queue by its B on the AXI slave. A
    completion enters it only after the first R beat of its read on the AXI
    master. Every write with its B in an earlier cycle than that beat must
    therefore be on the link ahead of the completion, unless the completion
    may pass it.
    """

    def __init__(self):
        self.write_b = {}
        self.read_first_r = {}
        self.errors = []
        self.checked = 0
        self.required = 0

    def write_queued(self, address, cycle):
        self.write_b.setdefault(address, cycle)

    def read_data(self, address, cycle):
        self.read_first_r.setdefault(address, cycle)

    def expected_before(self, read_address):
        """Addresses of the writes that must precede every completion of a read."""
        first_r = self.read_first_r[read_address]
        return {address for address, b in self.write_b.items() if b < first_r}

    def check_link(self, link, read_of):
        """link: (address, head) of each posted write and completion, in link order.

        read_of maps a completion's head to the AXI master address of its
        read. A write missing from the link has no Requester ID to compare,
        so no completion may pass it.
        """
        requester = {address: head.requester_id for address, head in link if not head.is_cpl}
        sent = set()
        needed = {}
        for address, head in link:
            if not head.is_cpl:
                sent.add(address)
                continue
            read = read_of(head)
            if read not in self.read_first_r:
                self.errors.append(f"completion of read {read:#x} on the link with no R beat of it seen")
                continue
            if read not in needed:
                needed[read] = self.expected_before(read)
            self.checked += 1
            self.required += len(needed[read])
            late = sorted(write for write in needed[read] - sent
                          if write not in requester
                          or not cpl_may_pass_write(head.attr, head.completer_id, requester[write]))
            if late:
                self.errors.append(f"completion of read {read:#x} tag {head.tag:#x} sent ahead of "
                                   f"{len(late)} posted writes queued before it, the first at {late[0]:#x}")
        return self.errors


def write_bursts(address, length):
    """Number of AXI write bursts an inbound write of length bytes takes."""
    first_page = address // PAGE
    last_page = (address + length - 1) // PAGE
    return last_page - first_page + 1
